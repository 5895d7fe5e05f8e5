-- Packet queue and ring of one input with two outputs, message by message

const
  ENTRIES: 3;
  RING_WORDS: 4;                -- 72-bit words, one moved per beat
  MAX_WORDS: 2;                 -- in ring words, half the ring

  -- Ordering rules. Setting one of these to false brings back the
  -- counterexample that the rule was added for.
  SWEEP_SPARES_PACKET_IN_PROGRESS: true;   -- a disable lets the packet on the port finish
  SEND_POINTER_FOLLOWS_HEAD: true;         -- a release moves a send pointer off the freed entry
  CLOSE_LEVEL: true;                       -- an entry written while its output is closed is done at once

type
  output_t: scalarset(2);
  slot_t: 0..ENTRIES - 1;
  pointer_t: 0..2 * ENTRIES - 1;  -- twice the queue, so full and empty differ
  count_t: 0..ENTRIES;
  address_t: 0..RING_WORDS - 1;
  length_t: 1..MAX_WORDS;
  offset_t: 0..MAX_WORDS - 1;
  free_t: 0..RING_WORDS;
  mode_t: enum {IDLE, SEND, HOLD};
  mask_t: array [output_t] of boolean;

  ring_word_t: record
    owner: slot_t;
    offset: offset_t;
  end;

  entry_t: record
    start: address_t;
    length: length_t;
    dest: mask_t;
    done: mask_t;
  end;

  port_t: record
    enabled: boolean;
    mode: mode_t;
    slot: slot_t;               -- packet on the port (SEND)
    offset: offset_t;           -- word on the port (SEND)
    held_first: boolean;        -- word held after a flush (HOLD)
    held_last: boolean;
    send_pointer: pointer_t;
    in_packet: boolean;         -- receiver saw a start flag and no tlast yet
    cut: boolean;               -- receiver's open packet was flushed
  end;

var
  ring: array [address_t] of ring_word_t;
  queue: array [slot_t] of entry_t;
  head: pointer_t;
  count: count_t;
  reserved: boolean;
  write_pointer: address_t;
  free_words: free_t;
  open: boolean;
  open_dest: mask_t;
  port: array [output_t] of port_t;
  host_done: boolean;           -- no more register writes

-- Queue arithmetic

function slot(p: pointer_t): slot_t;
begin
  return p % ENTRIES;
end;

function age(p: pointer_t): pointer_t;
begin
  return (p + 2 * ENTRIES - head) % (2 * ENTRIES);
end;

function slot_age(s: slot_t): slot_t;
begin
  return (s + ENTRIES - head % ENTRIES) % ENTRIES;
end;

function valid(s: slot_t): boolean;
begin
  return slot_age(s) < count;
end;

function next_slot(): slot_t;
begin
  return (head + count) % ENTRIES;
end;

function owned(a: address_t): boolean;
begin
  for s: slot_t do
    if valid(s) then
      if (a + RING_WORDS - queue[s].start) % RING_WORDS < queue[s].length then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function closed(o: output_t): boolean;
begin
  return !port[o].enabled | port[o].mode = HOLD;
end;

function admissible(): boolean;
begin
  return free_words >= MAX_WORDS & count + (reserved ? 1 : 0) < ENTRIES;
end;

function in_progress(o: output_t; s: slot_t): boolean;
begin
  return port[o].mode = SEND & port[o].slot = s;
end;

-- The send pointer passes entries that are done for its output.
function next_to_send(o: output_t): pointer_t;
var p: pointer_t;
begin
  p := port[o].send_pointer;
  while age(p) < count & queue[slot(p)].done[o] do
    p := (p + 1) % (2 * ENTRIES);
  endwhile;
  return p;
end;

function used_words(): 0..RING_WORDS + MAX_WORDS;
var n: 0..RING_WORDS + MAX_WORDS;
begin
  n := reserved ? MAX_WORDS : 0;
  for s: slot_t do
    if valid(s) then
      n := n + queue[s].length;
    endif;
  endfor;
  return n;
end;

-- Ring

procedure write_word(a: address_t; s: slot_t; k: offset_t);
begin
  assert !owned(a) "a ring word was written while a queue entry owned it";
  ring[a].owner := s;
  ring[a].offset := k;
end;

procedure read_word(o: output_t);
var s: slot_t; a: address_t;
begin
  s := port[o].slot;
  a := (queue[s].start + port[o].offset) % RING_WORDS;
  assert valid(s) "an output read the words of a released entry";
  assert !isundefined(ring[a].owner) "an output read a freed ring word";
  assert ring[a].owner = s & ring[a].offset = port[o].offset
    "an output read a ring word that another packet had written";
end;

-- Queue handlers. Each one checks that the queue expects the message.

procedure first_word(d: mask_t);
begin
  if open | reserved then
    error "first word while a packet is open";
  endif;
  assert admissible() "first word admitted without room";
  assert free_words >= MAX_WORDS "free words would go negative";
  free_words := free_words - MAX_WORDS;
  reserved := true;
  open := true;
  open_dest := d;
end;

procedure good_end(length: length_t);
var s: slot_t;
begin
  if !open | !reserved then
    error "packet end with no packet open";
  endif;
  s := next_slot();
  for k: offset_t do
    if k < length then
      write_word((write_pointer + k) % RING_WORDS, s, k);
    endif;
  endfor;

  undefine queue[s];
  queue[s].start := write_pointer;
  queue[s].length := length;
  queue[s].dest := open_dest;
  for o: output_t do
    queue[s].done[o] := !open_dest[o] | (CLOSE_LEVEL & closed(o));
  endfor;
  count := count + 1;
  reserved := false;

  free_words := free_words + MAX_WORDS - length;
  write_pointer := (write_pointer + length) % RING_WORDS;
  open := false;
  undefine open_dest;
end;

procedure drop(written: 0..MAX_WORDS);
var a: address_t;
begin
  if !open | !reserved then
    error "drop with no packet open";
  endif;
  for k: offset_t do
    if k < written then
      write_word((write_pointer + k) % RING_WORDS, next_slot(), k);
    endif;
  endfor;
  for k: offset_t do
    if k < written then
      a := (write_pointer + k) % RING_WORDS;
      undefine ring[a];
    endif;
  endfor;
  free_words := free_words + MAX_WORDS;
  reserved := false;
  open := false;
  undefine open_dest;
end;

procedure mark_done(o: output_t; s: slot_t);
begin
  if !valid(s) | !queue[s].dest[o] | queue[s].done[o] then
    error "done bit for an entry that does not wait for this output";
  endif;
  queue[s].done[o] := true;
end;

procedure sweep(o: output_t);
begin
  for s: slot_t do
    if valid(s) then
      if !queue[s].done[o] &
         !(SWEEP_SPARES_PACKET_IN_PROGRESS & in_progress(o, s)) then
        queue[s].done[o] := true;
      endif;
    endif;
  endfor;
end;

-- Ingest

ruleset o: output_t; multicast: boolean do
  rule "first word"
    !open & admissible()
  ==>
  var d: mask_t;
  begin
    for p: output_t do
      d[p] := p = o | multicast;
    endfor;
    first_word(d);
  end;
endruleset;

-- The new packet takes over the dropped one's reservations.
ruleset o: output_t; multicast: boolean; written: 0..MAX_WORDS do
  rule "start flag inside a packet"
    open
  ==>
  var d: mask_t;
  begin
    drop(written);
    for p: output_t do
      d[p] := p = o | multicast;
    endfor;
    first_word(d);
  end;
endruleset;

ruleset length: length_t do
  rule "good end"
    open
  ==>
  begin
    good_end(length);
  end;
endruleset;

ruleset written: 0..MAX_WORDS do
  rule "drop"
    open
  ==>
  begin
    drop(written);
  end;
endruleset;

-- Release

rule "release at the head"
  count > 0 &
  forall o: output_t do queue[slot(head)].done[o] endforall
==>
var s: slot_t; a: address_t;
begin
  s := slot(head);
  for k: offset_t do
    if k < queue[s].length then
      a := (queue[s].start + k) % RING_WORDS;
      undefine ring[a];
    endif;
  endfor;
  free_words := free_words + queue[s].length;
  for o: output_t do
    if SEND_POINTER_FOLLOWS_HEAD & port[o].send_pointer = head then
      port[o].send_pointer := (head + 1) % (2 * ENTRIES);
    endif;
  endfor;
  undefine queue[s];
  head := (head + 1) % (2 * ENTRIES);
  count := count - 1;
end;

-- Outputs

ruleset o: output_t do
  rule "send start"
    port[o].mode = IDLE & !closed(o) & age(next_to_send(o)) < count
  ==>
  var s: slot_t;
  begin
    port[o].send_pointer := next_to_send(o);
    s := slot(port[o].send_pointer);
    assert queue[s].dest[o] "an output started a packet not routed to it";
    for t: slot_t do
      if valid(t) & slot_age(t) < slot_age(s) then
        assert queue[t].done[o] "a packet left an output ahead of an older one";
      endif;
    endfor;
    port[o].mode := SEND;
    port[o].slot := s;
    port[o].offset := 0;
    read_word(o);
  end;

  rule "word accepted"
    port[o].mode != IDLE
  ==>
  var first: boolean; last: boolean; s: slot_t;
  begin
    switch port[o].mode
    case SEND:
      s := port[o].slot;
      first := port[o].offset = 0;
      last := port[o].offset = queue[s].length - 1;
    case HOLD:
      first := port[o].held_first;
      last := port[o].held_last;
    else
      error "word accepted with nothing on the port";
    endswitch;

    -- receiver
    if first then
      assert !port[o].in_packet | port[o].cut "a packet was cut without a flush";
      port[o].in_packet := true;
      port[o].cut := false;
    else
      assert port[o].in_packet "a word without a start flag";
    endif;
    if last then
      port[o].in_packet := false;
      port[o].cut := false;
    elsif port[o].mode = HOLD then
      port[o].cut := true;
    endif;

    if port[o].mode = SEND & last then
      mark_done(o, s);
    endif;
    if port[o].mode = SEND & !last then
      port[o].offset := port[o].offset + 1;
      read_word(o);
    else
      port[o].mode := IDLE;
      undefine port[o].slot;
      undefine port[o].offset;
      undefine port[o].held_first;
      undefine port[o].held_last;
    endif;
  end;

  rule "hold-off flush"
    port[o].mode = SEND
  ==>
  var s: slot_t;
  begin
    s := port[o].slot;
    port[o].held_first := port[o].offset = 0;
    port[o].held_last := port[o].offset = queue[s].length - 1;
    port[o].cut := true;
    mark_done(o, s);
    port[o].mode := HOLD;
    undefine port[o].slot;
    undefine port[o].offset;
    sweep(o);
  end;

  rule "output disabled"
    port[o].enabled & !host_done
  ==>
  begin
    port[o].enabled := false;
    sweep(o);
  end;

  rule "output enabled"
    !port[o].enabled & !host_done
  ==>
  begin
    port[o].enabled := true;
  end;
endruleset;

rule "host stops writing"
  !host_done
==>
begin
  host_done := true;
end;

startstate
begin
  undefine ring;
  undefine queue;
  head := 0;
  count := 0;
  reserved := false;
  write_pointer := 0;
  free_words := RING_WORDS;
  open := false;
  undefine open_dest;
  for o: output_t do
    undefine port[o];
    port[o].enabled := true;
    port[o].mode := IDLE;
    port[o].send_pointer := 0;
    port[o].in_packet := false;
    port[o].cut := false;
  endfor;
  host_done := false;
end;

invariant "valid and reserved entries fit the queue"
  count + (reserved ? 1 : 0) <= ENTRIES;

invariant "free words account for every entry and reservation"
  used_words() <= RING_WORDS & free_words = RING_WORDS - used_words();

invariant "a send pointer lies between the head and the tail"
  forall o: output_t do
    age(port[o].send_pointer) <= count
  endforall;

invariant "a packet on the port has its entry"
  forall o: output_t do
    port[o].mode != SEND |
    (valid(port[o].slot) & !queue[port[o].slot].done[o])
  endforall;

-- Once the host has stopped writing, a disabled output must not keep the
-- input out.
liveness "the input can be admitted"
  !open & admissible();
