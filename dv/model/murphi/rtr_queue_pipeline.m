-- Admission and packet queue of one input with two outputs, cycle by cycle

const
  ENTRIES: 2;
  RING_WORDS: 5;
  MAX_WORDS: 3;                 -- packet words, two ring words
  MAX_RING: 2;
  END_STAGES: 3;                -- last beat to entry write

  -- Ordering rules. Setting one of these to false brings back the
  -- counterexample that the rule was added for.
  CLOSE_LEVEL: true;                     -- an entry written while its output is closed is done at once
  ENTRY_RESERVED_AT_FIRST_WORD: true;    -- otherwise at the end stage
  SWEEP_KEEPS_OUTPUT_CLOSED: true;       -- an output enabled again opens when its sweep ends

type
  output_t: 0..1;
  pointer_t: 0..2 * ENTRIES - 1;
  slot_t: 0..ENTRIES - 1;
  count_t: 0..ENTRIES;
  free_t: 0..RING_WORDS;
  beats_t: 1..MAX_WORDS - 1;
  ring_words_t: 1..MAX_RING;
  stage_t: 1..END_STAGES;
  mask_t: array [output_t] of boolean;
  mode_t: enum {IDLE, SEND, HOLD};
  beat_t: enum {NO_BEAT, FIRST_0, FIRST_1, FIRST_BOTH, MIDDLE, LAST_GOOD, LAST_BAD};
  step_t: enum {STALL, STEP, FLUSH};

  end_t: record
    valid: boolean;
    good: boolean;
    words: ring_words_t;
    dest: mask_t;
  end;

  entry_t: record
    words: ring_words_t;
    dest: mask_t;
    done: mask_t;
  end;

  -- Output 0 is always enabled and is never flushed.
  port_t: record
    enabled: boolean;
    mode: mode_t;
    slot: slot_t;               -- entry on the port (SEND)
    sweep_load: boolean;        -- closed in the previous cycle
    sweeping: boolean;
    sweep_pointer: pointer_t;
    sweep_end: pointer_t;
  end;

var
  open: boolean;
  beats: beats_t;
  open_dest: mask_t;
  stage: array [stage_t] of end_t;

  queue: array [slot_t] of entry_t;
  head: pointer_t;
  count: count_t;
  reserved: count_t;
  free_words: free_t;

  port: array [output_t] of port_t;
  host_done: boolean;           -- no more register writes
  stuck: boolean;               -- output 1 ready stuck low

function slot(p: pointer_t): slot_t;
begin
  return p % ENTRIES;
end;

function age(p: pointer_t): pointer_t;
begin
  return (p + 2 * ENTRIES - head) % (2 * ENTRIES);
end;

function valid(s: slot_t): boolean;
begin
  return (s + ENTRIES - head % ENTRIES) % ENTRIES < count;
end;

function closed(o: output_t): boolean;
begin
  return !port[o].enabled | port[o].mode = HOLD |
         (SWEEP_KEEPS_OUTPUT_CLOSED & (port[o].sweep_load | port[o].sweeping));
end;

function admissible(): boolean;
begin
  return !open & free_words >= MAX_RING & count + reserved < ENTRIES;
end;

-- Oldest entry still waiting for the output, or the tail
function next_to_send(o: output_t): pointer_t;
var p: pointer_t;
begin
  p := head;
  while age(p) < count & queue[slot(p)].done[o] do
    p := (p + 1) % (2 * ENTRIES);
  endwhile;
  return p;
end;

procedure clear_stage(var e: end_t);
begin
  undefine e;
  e.valid := false;
end;

procedure set_done(var e: entry_t; o: output_t);
begin
  e.done[o] := true;
end;

-- Each firing of rule "cycle" is one clock cycle, and its parameters are
-- the port events of that cycle. The body reads the registers as they were
-- at the start of the cycle and writes their next values. A last beat in
-- cycle t reaches the end stage in t + 1 (unused words given back, drop)
-- and its entry is written in t + 3. The choice, ring reads and buffer of
-- an output are folded into SEND, which may last any number of cycles, and
-- a flush may come in any cycle of it.

ruleset beat: beat_t; step_0: boolean; step_1: step_t; toggle: boolean do
  rule "cycle"
    -- input port
    (beat = NO_BEAT |
     (open & (beat = LAST_GOOD | beat = LAST_BAD |
              (beat = MIDDLE & beats < MAX_WORDS - 1))) |
     ((beat = FIRST_0 | beat = FIRST_1 | beat = FIRST_BOTH) & admissible())) &
    -- output ports
    (!step_0 | port[0].mode = SEND) &
    (step_1 = STALL |
     (step_1 = STEP & port[1].mode != IDLE & !stuck) |
     (step_1 = FLUSH & port[1].mode = SEND)) &
    (!toggle | !host_done)
  ==>
  var
    was_closed: mask_t;
    next_head: pointer_t;
    next_count: count_t;
    tail: pointer_t;
    s: slot_t;
    p: pointer_t;
    last: pointer_t;
    words: ring_words_t;
    incoming: end_t;
    choice: array [output_t] of pointer_t;
    release: boolean;
  begin
    for o: output_t do
      was_closed[o] := closed(o);
      choice[o] := next_to_send(o);
    endfor;
    tail := (head + count) % (2 * ENTRIES);
    release := count > 0 &
               forall o: output_t do queue[slot(head)].done[o] endforall;

    -- ingest
    clear_stage(incoming);
    switch beat
    case FIRST_0, FIRST_1, FIRST_BOTH:
      assert free_words >= MAX_RING "free words would go negative";
      free_words := free_words - MAX_RING;
      if ENTRY_RESERVED_AT_FIRST_WORD then
        reserved := reserved + 1;
      endif;
      open := true;
      beats := 1;
      open_dest[0] := beat != FIRST_1;
      open_dest[1] := beat != FIRST_0;
    case MIDDLE:
      beats := beats + 1;
    case LAST_GOOD, LAST_BAD:
      incoming.valid := true;
      incoming.good := beat = LAST_GOOD;
      if beat = LAST_GOOD then
        incoming.words := (beats + 2) / 2;
        incoming.dest := open_dest;
      endif;
      open := false;
      undefine beats;
      undefine open_dest;
    else
    endswitch;

    -- end stage
    if stage[1].valid then
      if stage[1].good then
        free_words := free_words + MAX_RING - stage[1].words;
        if !ENTRY_RESERVED_AT_FIRST_WORD then
          assert count + reserved < ENTRIES "valid and reserved entries exceed the queue";
          reserved := reserved + 1;
        endif;
      else
        free_words := free_words + MAX_RING;
        if ENTRY_RESERVED_AT_FIRST_WORD then
          reserved := reserved - 1;
        endif;
        clear_stage(stage[1]);
      endif;
    endif;

    -- entry write, with the close level of this cycle
    next_count := count;
    if stage[END_STAGES].valid then
      assert count < ENTRIES "a finished packet found no queue entry";
      s := slot(tail);
      undefine queue[s];
      queue[s].words := stage[END_STAGES].words;
      queue[s].dest := stage[END_STAGES].dest;
      for o: output_t do
        queue[s].done[o] := !stage[END_STAGES].dest[o] |
                            (CLOSE_LEVEL & was_closed[o]);
      endfor;
      next_count := next_count + 1;
      reserved := reserved - 1;
    endif;
    for k := END_STAGES to 2 by -1 do
      stage[k] := stage[k - 1];
    endfor;
    stage[1] := incoming;

    -- release at the head
    next_head := head;
    if release then
      s := slot(head);
      for o: output_t do
        assert !(port[o].mode = SEND & port[o].slot = s)
          "an entry was released while an output was sending it";
      endfor;
      free_words := free_words + queue[s].words;
      undefine queue[s];
      next_head := (head + 1) % (2 * ENTRIES);
      next_count := next_count - 1;
    endif;

    -- sweeps, one entry per cycle, passing over the packet on the port
    for o: output_t do
      if port[o].sweep_load then
        p := head;
        last := tail;
      elsif port[o].sweeping then
        p := port[o].sweep_pointer;
        last := port[o].sweep_end;
      else
        p := head;
        last := head;
      endif;
      if p != last then
        s := slot(p);
        if age(p) < count & !(port[o].mode = SEND & port[o].slot = s) &
           !(release & s = slot(head)) then
          set_done(queue[s], o);
        endif;
        p := (p + 1) % (2 * ENTRIES);
      endif;
      port[o].sweep_load := false;
      port[o].sweeping := p != last;
      if port[o].sweeping then
        port[o].sweep_pointer := p;
        port[o].sweep_end := last;
      else
        undefine port[o].sweep_pointer;
        undefine port[o].sweep_end;
      endif;
    endfor;

    -- output ports
    switch port[0].mode
    case IDLE:
      if !was_closed[0] & age(choice[0]) < count then
        port[0].mode := SEND;
        port[0].slot := slot(choice[0]);
      endif;
    case SEND:
      if step_0 then
        set_done(queue[port[0].slot], 0);
        port[0].mode := IDLE;
        undefine port[0].slot;
      endif;
    else
      error "output 0 flushed";
    endswitch;

    switch port[1].mode
    case IDLE:
      if !was_closed[1] & age(choice[1]) < count then
        port[1].mode := SEND;
        port[1].slot := slot(choice[1]);
      endif;
    case SEND:
      if step_1 = STEP then
        set_done(queue[port[1].slot], 1);
        port[1].mode := IDLE;
        undefine port[1].slot;
      elsif step_1 = FLUSH then
        set_done(queue[port[1].slot], 1);
        port[1].mode := HOLD;
        undefine port[1].slot;
      endif;
    case HOLD:
      if step_1 = STEP then
        port[1].mode := IDLE;
      endif;
    endswitch;

    -- host
    if toggle then
      port[1].enabled := !port[1].enabled;
    endif;

    -- a sweep starts in the first closed cycle
    for o: output_t do
      if !was_closed[o] & (!port[o].enabled | port[o].mode = HOLD) then
        port[o].sweep_load := true;
      endif;
    endfor;

    head := next_head;
    count := next_count;
  end;
endruleset;

rule "host stops writing"
  !host_done
==>
begin
  host_done := true;
end;

rule "output 1 ready stuck low"
  !stuck
==>
begin
  stuck := true;
end;

startstate
begin
  open := false;
  undefine beats;
  undefine open_dest;
  for k: stage_t do
    clear_stage(stage[k]);
  endfor;
  undefine queue;
  head := 0;
  count := 0;
  reserved := 0;
  free_words := RING_WORDS;
  for o: output_t do
    undefine port[o];
    port[o].enabled := true;
    port[o].mode := IDLE;
    port[o].sweep_load := false;
    port[o].sweeping := false;
  endfor;
  host_done := false;
  stuck := false;
end;

invariant "valid and reserved entries fit the queue"
  count + reserved <= ENTRIES;

-- Once the host has stopped writing, a disabled or stuck output must not
-- keep the input out.
liveness "the input can be admitted"
  admissible();
