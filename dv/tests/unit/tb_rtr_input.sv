// Unit test of one router input (ingest and queue) with a ring of its own,
// against an input model written from the specification. RTR_TB_SMALL
// selects the small build's one output and 256-word ring.
module tb;

`ifdef RTR_TB_SMALL
  localparam OUT = 1;
  localparam AW = 8;
  localparam string NAME = "tb_rtr_input_small";
`else
  localparam OUT = 2;
  localparam AW = 9;
  localparam string NAME = "tb_rtr_input";
`endif
  localparam INPUT_INDEX = 2;
  localparam RING_DEPTH = 1 << AW;
  localparam DEPTH = 16;
  localparam MAX_PACKETS = 4000;
  localparam MAX_LEN = 256;
  localparam ROOM_WINDOW = 40;
  localparam LARGEST_HELD = RING_DEPTH / 128;

  // TMR register widths, for upsets
  localparam ROUTE_TMR_W = 2 + OUT;
  localparam RING_TMR_W = 3 * (AW + 1);
  localparam INDICES_TMR_W = (2 + OUT) * 5;
  localparam ENTRY_TMR_W = 1 + AW + 9 + OUT + 1 + OUT;
  localparam WATCHDOG_CYCLES = 3000000;

  // Drop kinds
  localparam NO_START = 0;
  localparam CUT = 1;
  localparam VERSION = 2;
  localparam LENGTH = 3;
  localparam EARLY_LAST = 4;
  localparam MISSING_LAST = 5;
  localparam DISABLED = 6;
  localparam IDLE = 7;
  localparam UNROUTED = 8;
  localparam UNPERMITTED = 9;
  localparam KINDS = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Stream and configuration
  reg [31:0] rin_tdata = '0;
  reg rin_tuser = 1'b0;
  reg rin_tlast = 1'b0;
  reg rin_tvalid = 1'b0;
  wire rin_tready;
  reg cfg_enable = 1'b0;
  reg [8:0] cfg_max_words = 9'd256;
  reg [1:0] cfg_default_route = '0;
  reg [15:0] cfg_route_valid = '0;
  reg [16*11-1:0] cfg_route_apid = '0;
  reg [16*11-1:0] cfg_route_mask = '0;
  reg [16*4-1:0] cfg_route_inputs = '0;
  reg [16*2-1:0] cfg_route_dest = '0;

  // Output side
  reg [OUT-1:0] sch_take = '0;
  reg [OUT-1:0] out_done = '0;
  reg [OUT*4-1:0] out_done_index = '0;
  reg [OUT-1:0] out_closed = '0;
  reg [OUT-1:0] out_poison_set = '0;
  reg [OUT*4-1:0] out_poison_index = '0;
  reg wlk_poison_set = 1'b0;
  reg [3:0] wlk_poison_index = '0;

  // Between the units
  wire que_room;
  wire [AW-1:0] que_wr_addr;
  wire [1:0] ing_reserved;
  wire ing_push;
  wire [8:0] ing_push_length;
  wire [OUT-1:0] ing_push_dest;
  wire ing_rewind;
  wire ing_wr_en;
  wire [AW-1:0] ing_wr_addr;
  wire [71:0] ing_wr_data;
  wire ing_count_packet;
  wire [8:0] ing_count_words;
  wire [KINDS-1:0] ing_drop;
  wire [7:0] ing_tmr_fixes;
  wire [OUT-1:0] que_head_valid;
  wire [OUT*4-1:0] que_head_index;
  wire [OUT*AW-1:0] que_head_start;
  wire [OUT*9-1:0] que_head_length;
  wire [OUT-1:0] que_head_poisoned;
  wire [OUT-1:0] que_head_pending;
  wire [OUT-1:0] que_flushed;
  wire [OUT-1:0] que_flushed_write;
  wire [1:0] que_uncorrectable;
  wire [15:0] que_entry_valid;
  wire [16*AW-1:0] que_entry_start;
  wire [16*9-1:0] que_entry_length;
  wire [15:0] que_entry_poisoned;
  wire [3:0] que_release_index;
  wire que_empty;
  wire [7:0] que_tmr_fixes;

  always #5 clk = ~clk;

  mlg_rtr_ingest #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW),
      .INPUT_INDEX    (INPUT_INDEX)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .rin_tdata        (rin_tdata),
      .rin_tuser        (rin_tuser),
      .rin_tlast        (rin_tlast),
      .rin_tvalid       (rin_tvalid),
      .rin_tready       (rin_tready),
      .cfg_enable       (cfg_enable),
      .cfg_max_words    (cfg_max_words),
      .cfg_default_route(cfg_default_route),
      .cfg_route_valid  (cfg_route_valid),
      .cfg_route_apid   (cfg_route_apid),
      .cfg_route_mask   (cfg_route_mask),
      .cfg_route_inputs (cfg_route_inputs),
      .cfg_route_dest   (cfg_route_dest),
      .que_room         (que_room),
      .que_wr_addr      (que_wr_addr),
      .ing_reserved     (ing_reserved),
      .ing_push         (ing_push),
      .ing_push_length  (ing_push_length),
      .ing_push_dest    (ing_push_dest),
      .ing_rewind       (ing_rewind),
      .ing_wr_en        (ing_wr_en),
      .ing_wr_addr      (ing_wr_addr),
      .ing_wr_data      (ing_wr_data),
      .ing_count_packet (ing_count_packet),
      .ing_count_words  (ing_count_words),
      .ing_drop         (ing_drop),
      .ing_tmr_fixes    (ing_tmr_fixes)
  );

  mlg_rtr_queue #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_max_words     (cfg_max_words),
      .ing_reserved      (ing_reserved),
      .ing_push          (ing_push),
      .ing_push_length   (ing_push_length),
      .ing_push_dest     (ing_push_dest),
      .ing_rewind        (ing_rewind),
      .ing_wr_en         (ing_wr_en),
      .que_room          (que_room),
      .que_wr_addr       (que_wr_addr),
      .sch_take          (sch_take),
      .out_done          (out_done),
      .out_done_index    (out_done_index),
      .out_closed        (out_closed),
      .out_poison_set    (out_poison_set),
      .out_poison_index  (out_poison_index),
      .wlk_poison_set    (wlk_poison_set),
      .wlk_poison_index  (wlk_poison_index),
      .que_head_valid    (que_head_valid),
      .que_head_index    (que_head_index),
      .que_head_start    (que_head_start),
      .que_head_length   (que_head_length),
      .que_head_poisoned (que_head_poisoned),
      .que_head_pending  (que_head_pending),
      .que_flushed       (que_flushed),
      .que_flushed_write (que_flushed_write),
      .que_uncorrectable (que_uncorrectable),
      .que_entry_valid   (que_entry_valid),
      .que_entry_start   (que_entry_start),
      .que_entry_length  (que_entry_length),
      .que_entry_poisoned(que_entry_poisoned),
      .que_release_index (que_release_index),
      .que_empty         (que_empty),
      .que_tmr_fixes     (que_tmr_fixes)
  );

  // Ring, written on port A only
  reg [71:0] ring[RING_DEPTH];

  always @(posedge clk) begin
    if (ing_wr_en) ring[ing_wr_addr] <= ing_wr_data;
  end

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 30) $display("%s: cycle %0d: %s", NAME, cycle, reason);
  endtask

  // SECDED columns: weight-3 values in increasing order, then weight 5
  reg [7:0] column[64];

  task automatic make_columns();
    int bit_index = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256 && bit_index < 64; value++) begin
        if ($countones(8'(value)) == weight) begin
          column[bit_index] = 8'(value);
          bit_index++;
        end
      end
    end
  endtask

  function automatic [7:0] check_of(input [63:0] data);
    reg [7:0] check = '0;
    for (int position = 0; position < 64; position++) begin
      if (data[position]) check ^= column[position];
    end
    return check;
  endfunction

  // Packets ended well at the input, in order
  int p_length[MAX_PACKETS];
  reg [1:0] p_dest[MAX_PACKETS];
  reg [31:0] p_word[MAX_PACKETS][MAX_LEN];
  bit p_pushed[MAX_PACKETS];
  longint p_push_cycle[MAX_PACKETS];
  int p_slot[MAX_PACKETS];
  int p_start[MAX_PACKETS];
  int ring_next = 0;
  bit p_poisoned[MAX_PACKETS];
  bit p_closed_at_push[MAX_PACKETS][OUT];
  bit p_closed_seen[MAX_PACKETS][OUT];
  bit p_long_close[MAX_PACKETS][OUT];
  bit p_finished[MAX_PACKETS][OUT];
  int good_count = 0;
  int push_count = 0;
  int slot_packet[DEPTH];

  // Input model state
  typedef enum {
    M_DISABLED,
    M_WAIT,
    M_IDLE,
    M_PACKET,
    M_DISCARD
  } model_state_t;
  model_state_t m_state = M_DISABLED;
  bit m_enable_before = 1'b0;
  reg [31:0] m_words[MAX_LEN];
  int m_count = 0;
  int m_length = 0;
  bit m_lookup_pending = 1'b0;
  reg [10:0] m_apid = '0;
  bit m_unpermitted = 1'b0;
  reg [1:0] m_dest = '0;
  int exp_drop[KINDS];
  int seen_drop[KINDS];
  int exp_words_in = 0;
  int seen_words_in = 0;
  int seen_packets_in = 0;

  // Route lookup with the table as it is now
  task automatic model_lookup();
    bit found = 1'b0;
    m_unpermitted = 1'b0;
    m_dest = cfg_default_route;
    for (int entry = 0; entry < 16 && !found; entry++) begin
      reg [10:0] value = cfg_route_apid[entry*11+:11];
      reg [10:0] mask = cfg_route_mask[entry*11+:11];
      if (cfg_route_valid[entry] && ((m_apid & mask) == (value & mask))) begin
        found = 1'b1;
        m_unpermitted = !cfg_route_inputs[entry*4+INPUT_INDEX];
        m_dest = cfg_route_dest[entry*2+:2];
      end
    end
    m_dest = m_dest & 2'((1 << OUT) - 1);
  endtask

  task automatic model_drop(input int kind, input bit last);
    exp_drop[kind]++;
    m_state = last ? M_IDLE : M_DISCARD;
  endtask

  task automatic model_good();
    int id = good_count;
    if (id >= MAX_PACKETS) begin
      fail("too many packets for the testbench");
      return;
    end
    p_length[id] = m_length;
    p_start[id] = ring_next;
    ring_next = (ring_next + (m_length + 1) / 2) % RING_DEPTH;
    p_dest[id] = m_dest;
    for (int w = 0; w < m_length; w++) p_word[id][w] = m_words[w];
    p_pushed[id]   = 1'b0;
    p_poisoned[id] = 1'b0;
    for (int o = 0; o < OUT; o++) begin
      p_closed_at_push[id][o] = 1'b0;
      p_closed_seen[id][o] = 1'b0;
      p_long_close[id][o] = 1'b0;
      p_finished[id][o] = !m_dest[o];
    end
    good_count++;
    exp_words_in += m_length;
    m_state = M_IDLE;
  endtask

  // One accepted word, in the state before the edge that accepts it
  task automatic model_word(input [31:0] data, input bit user, input bit last);
    if (user) begin
      if (m_state == M_PACKET) exp_drop[CUT]++;
      m_apid = data[26:16];
      m_words[0] = data;
      m_count = 1;
      if (data[31:29] != 3'd0) model_drop(VERSION, last);
      else if (m_apid == 11'h7FF) model_drop(IDLE, last);
      else if (last) model_drop(EARLY_LAST, 1'b1);
      else begin
        m_state = M_PACKET;
        m_lookup_pending = 1'b1;
      end
      return;
    end
    case (m_state)
      M_IDLE: begin
        exp_drop[NO_START]++;
        m_state = M_WAIT;
      end
      M_DISCARD: if (last) m_state = M_IDLE;
      M_PACKET: begin
        m_words[m_count] = data;
        if (m_count == 1) begin
          int data_length = int'(data[31:16]);
          m_length = (data_length + 7) / 4;
          if ((data_length + 7) % 4 != 0 || m_length < 2 || m_length > int'(cfg_max_words))
            model_drop(LENGTH, last);
          else if (m_unpermitted) model_drop(UNPERMITTED, last);
          else if (m_dest == 2'b00) model_drop(UNROUTED, last);
          else if (m_length == 2 && last) model_good();
          else if (m_length == 2) model_drop(MISSING_LAST, 1'b0);
          else if (last) model_drop(EARLY_LAST, 1'b1);
        end else if (m_count == m_length - 1) begin
          if (last) model_good();
          else model_drop(MISSING_LAST, 1'b0);
        end else if (last) begin
          model_drop(EARLY_LAST, 1'b1);
        end
        m_count++;
      end
      default: begin
      end
    endcase
  endtask

  // Model step at each edge: the lookup of the previous word 0, a change of
  // the enable, then the word accepted at this edge
  task automatic model_edge(input bit accepted, input [31:0] data, input bit user, input bit last);
    if (m_lookup_pending) begin
      model_lookup();
      m_lookup_pending = 1'b0;
    end
    if (m_enable_before && !cfg_enable) begin
      if (m_state == M_PACKET) exp_drop[DISABLED]++;
      m_state = M_DISABLED;
    end else if (!m_enable_before && cfg_enable) begin
      m_state = M_WAIT;
    end
    m_enable_before = cfg_enable;
    if (accepted && cfg_enable) model_word(data, user, last);
  endtask

  // Stream driver
  typedef struct {
    reg [31:0] data;
    bit user;
    bit last;
  } beat_t;
  beat_t beats[$];
  int gap_percent = 0;

  // Build packets of words
  function automatic [31:0] header0(input int version, input int apid);
    return {3'(version), 2'($urandom), 11'(apid), 16'($urandom)};
  endfunction

  function automatic [31:0] header1(input int data_length);
    return {16'(data_length), 16'($urandom)};
  endfunction

  // A packet of L words with its tlast on word last_at (L - 1 when good)
  task automatic send_packet(input int apid, input int length, input int data_length,
                             input int version, input int last_at, input int words);
    for (int w = 0; w < words; w++) begin
      beat_t beat;
      if (w == 0) beat.data = header0(version, apid);
      else if (w == 1) beat.data = header1(data_length);
      else beat.data = $urandom;
      beat.user = (w == 0);
      beat.last = (w == last_at);
      beats.push_back(beat);
    end
  endtask

  task automatic send_good(input int apid, input int length);
    send_packet(apid, length, 4 * length - 7, 0, length - 1, length);
  endtask

  task automatic send_word(input reg [31:0] data, input bit user, input bit last);
    beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    beats.push_back(beat);
  endtask

  // Output model, one per output
  int take_percent[OUT];
  int done_delay_max = 6;
  bit o_busy[OUT];
  int o_packet[OUT];
  int o_wait[OUT];
  int o_next[OUT];
  int o_taken[OUT];
  int o_skipped[OUT];
  int o_flushed[OUT];
  int o_closed_run[OUT];
  int poison_percent = 0;
  int exp_uncorrectable = 0;
  int seen_uncorrectable = 0;

  // Upsets of the staged payload words: each one must reach the ring as a
  // single error against the check bits of the word that arrived
  int stage_flip_percent = 0;
  int stage_flips = 0;
  bit stage_flipped_packet = 1'b0;
  bit stage_singles[int];

  // Ring contents of a taken packet against the words that went in
  task automatic check_ring(input int id, input int start);
    for (int pair = 0; pair < (p_length[id] + 1) / 2; pair++) begin
      reg [31:0] low = p_word[id][2*pair];
      reg [31:0] high = (2 * pair + 1 < p_length[id]) ? p_word[id][2*pair+1] : 32'd0;
      reg [71:0] stored = ring[(start+pair)%RING_DEPTH];
      if (stage_flip_percent > 0 && stored[71:64] === check_of(
              {high, low}
          ) && $countones(
              stored[63:0] ^ {high, low}
          ) == 1) begin
        stage_singles[id*1024+pair] = 1'b1;
        continue;
      end
      if (stored !== {check_of({high, low}), high, low}) begin
        fail($sformatf(
             "packet %0d ring word %0d: %h, expected %h",
             id,
             pair,
             stored,
             {
               check_of({high, low}), high, low
             }
             ));
        return;
      end
    end
  endtask

  // The packet at the head of output o: the first one for o that it has
  // not finished, that a close does not rule out and that has the head's
  // index, ring start and length. The ones before it were flushed.
  task automatic take_head(input int o);
    int index = int'(que_head_index[o*4+:4]);
    int start = int'(que_head_start[o*AW+:AW]);
    int length = int'(que_head_length[o*9+:9]);
    int id = o_next[o];
    while (id < push_count && (!p_dest[id][o] || p_finished[id][o] || p_closed_at_push[id][o] ||
                               p_long_close[id][o] || p_slot[id] != index ||
                               p_start[id] != start || p_length[id] != length)) begin
      if (p_dest[id][o] && !p_finished[id][o]) begin
        if (!p_closed_seen[id][o])
          fail($sformatf("output %0d passed packet %0d without a close", o, id));
        p_finished[id][o] = 1'b1;
        o_skipped[o]++;
      end
      id++;
    end
    o_next[o] = id + 1;
    if (id >= push_count) begin
      fail($sformatf(
           "output %0d head at index %0d, ring word %0d matches no queued packet", o, index, start
           ));
      return;
    end
    if (p_closed_at_push[id][o])
      fail($sformatf("output %0d takes packet %0d that was written while it was closed", o, id));
    if (p_long_close[id][o])
      fail($sformatf("output %0d takes packet %0d after a long close", o, id));
    if (length != p_length[id])
      fail($sformatf("packet %0d head length %0d, expected %0d", id, length, p_length[id]));
    if (que_head_poisoned[o] !== p_poisoned[id])
      fail($sformatf(
           "packet %0d head poisoned %0b, expected %0b", id, que_head_poisoned[o], p_poisoned[id]));
    check_ring(id, start);
    p_finished[id][o] = 1'b1;
    o_busy[o] = 1'b1;
    o_packet[o] = id;
    o_wait[o] = $urandom_range(0, done_delay_max);
    o_taken[o]++;
  endtask

  // Flip one copy of a TMR register
  int flips = 0;
  int seen_fixes = 0;
  int flip_percent = 0;

  task automatic flip_copy();
    int position = $urandom_range(0, 1023);
    int choice = $urandom_range(0, 9);
    case (choice)
      0: u_ingest.u_hold.u_copy1.copy_q_r ^= 1'b1;
      1: u_ingest.u_frame.u_copy0.copy_q_r[position%20] ^= 1'b1;
      2: u_ingest.u_route.u_copy2.copy_q_r[position%ROUTE_TMR_W] ^= 1'b1;
      3: u_ingest.u_stage1.u_copy2.copy_q_r[position%5] ^= 1'b1;
      4: u_ingest.u_stage2.u_copy1.copy_q_r[position%15] ^= 1'b1;
      5: u_queue.u_ring.u_copy1.copy_q_r[position%RING_TMR_W] ^= 1'b1;
      6: u_queue.u_indices.u_copy2.copy_q_r[position%INDICES_TMR_W] ^= 1'b1;
      7: u_queue.g_write[0].u_entry.u_copy0.copy_q_r[position%ENTRY_TMR_W] ^= 1'b1;
      8: u_queue.g_write[7].u_entry.u_copy1.copy_q_r[position%ENTRY_TMR_W] ^= 1'b1;
      default: u_queue.g_write[15].u_entry.u_copy2.copy_q_r[position%ENTRY_TMR_W] ^= 1'b1;
    endcase
    flips++;
  endtask

  // Flip one bit of a payload word in the ingest's word register, or of the
  // low word that waits there for its pair, at most once per packet. Words
  // 0 and 1 are left alone, because their header fields are checked from
  // the same register.
  task automatic flip_stage();
    int position = $urandom_range(0, 31);
    if (!u_ingest.ing_valid_s1 || u_ingest.ing_user_s1 || stage_flipped_packet) return;
    if (u_ingest.ing_state_now != 2'd2 || u_ingest.ing_word_q < 2) return;
    if (u_ingest.ing_word_q[0] && u_ingest.ing_word_q >= 3 && $urandom_range(0, 1) == 1)
      u_ingest.ing_pair_low_r[position] ^= 1'b1;
    else u_ingest.ing_data_s1[position] ^= 1'b1;
    stage_flips++;
    stage_flipped_packet = 1'b1;
  endtask

  // Room as the model sees it, from the packets that ended well. The loose
  // view frees a packet once no output still has to send it, or could have
  // flushed it. The strict view frees packets oldest first, once every
  // output is done with them.
  int room_run = 0;
  int empty_run = 0;
  int oldest_live = 0;

  function automatic bit is_finished(input int id);
    for (int o = 0; o < OUT; o++) begin
      if (!p_finished[id][o]) return 1'b0;
      if (o_busy[o] && o_packet[o] == id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit is_loose(input int id);
    for (int o = 0; o < OUT; o++) begin
      if (o_busy[o] && o_packet[o] == id) return 1'b0;
      if (p_dest[id][o] && !p_finished[id][o] && !(p_pushed[id] && p_closed_seen[id][o]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic model_room(output bit loose_room, output bit strict_room, output int held_entries);
    int half = (int'(cfg_max_words) + 1) / 2;
    int loose_entries = 0;
    int loose_words = 0;
    int strict_entries = 0;
    int strict_words = 0;
    bit held = 1'b0;
    for (int id = oldest_live; id < good_count; id++) begin
      if (!is_loose(id)) begin
        loose_entries++;
        loose_words += (p_length[id] + 1) / 2;
      end
      if (!is_finished(id)) held = 1'b1;
      if (held) begin
        strict_entries++;
        strict_words += (p_length[id] + 1) / 2;
      end
    end
    held_entries = strict_entries;
    loose_room   = (loose_entries < DEPTH) && (loose_words + half <= RING_DEPTH);
    strict_room  = (strict_entries < DEPTH) && (strict_words + half <= RING_DEPTH);
  endtask

  // A packet waits for output o from its write until the output takes it or
  // a close marks it. One written while the output was closed never waits,
  // one seen closed may have been marked already, and one seen through a
  // long close has been.
  int passing_cycles[OUT];

  task automatic check_pending();
    for (int o = 0; o < OUT; o++) begin
      bit must_wait = 1'b0;
      bit may_wait = 1'b0;
      for (int id = o_next[o]; id < push_count; id++) begin
        if (p_dest[id][o] && !p_finished[id][o] && !p_closed_at_push[id][o] &&
            !p_long_close[id][o]) begin
          may_wait = 1'b1;
          if (!p_closed_seen[id][o]) must_wait = 1'b1;
        end
      end
      if (must_wait && !que_head_pending[o])
        fail($sformatf("output %0d: a packet waits but none is pending", o));
      if (que_head_pending[o] && !may_wait)
        fail($sformatf("output %0d: pending with no packet waiting", o));
      if (que_head_valid[o] && !que_head_pending[o])
        fail($sformatf("output %0d: a head that is not pending", o));
      if (que_head_pending[o] && !que_head_valid[o]) passing_cycles[o]++;
    end

    // Poisoned flags of the valid entries
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (que_entry_valid[entry] && que_entry_poisoned[entry] !== p_poisoned[slot_packet[entry]])
        fail($sformatf(
             "entry %0d poisoned %0b, expected %0b",
             entry,
             que_entry_poisoned[entry],
             p_poisoned[slot_packet[entry]]
             ));
    end
  endtask

  // Monitor and drivers
  int written_id = -1;
  bit accepted_now;
  beat_t beat_now;
  bit traffic_on = 1'b1;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      accepted_now = 1'b0;
    end else begin
      accepted_now  = rin_tvalid && rin_tready;
      beat_now.data = rin_tdata;
      beat_now.user = rin_tuser;
      beat_now.last = rin_tlast;
      check_pending();

      // Admission against the model, between packets
      if (cfg_enable && m_enable_before && m_state != M_PACKET) begin
        bit loose_room;
        bit strict_room;
        int held_entries;
        model_room(loose_room, strict_room, held_entries);
        if (rin_tready && !loose_room) fail("ready without room");
        if (strict_room && !accepted_now) room_run++;
        else room_run = 0;
        if (room_run > ROOM_WINDOW && !rin_tready) fail("no ready with room");
        if (held_entries == 0 && push_count == good_count && !accepted_now) empty_run++;
        else empty_run = 0;
        if (empty_run > ROOM_WINDOW && !que_empty) fail("not empty between packets");
      end else begin
        room_run  = 0;
        empty_run = 0;
      end
      if (m_state == M_PACKET && que_empty) fail("empty inside a packet");
      if (cfg_enable && m_state == M_PACKET && !rin_tready) fail("ready low inside a packet");
      if (!cfg_enable && !rin_tready) fail("ready low while disabled");

      // The entry written at the last edge, in arrival order
      if (written_id >= 0) begin
        automatic int slot = written_id % DEPTH;
        if (!que_entry_valid[slot] || int'(que_entry_length[slot*9+:9]) != p_length[written_id] ||
            int'(que_entry_start[slot*AW+:AW]) != p_start[written_id])
          fail($sformatf("packet %0d not written to entry %0d", written_id, slot));
        written_id = -1;
      end

      model_edge(accepted_now, beat_now.data, beat_now.user, beat_now.last);
      if (accepted_now) void'(beats.pop_front());

      // Pushes in order, with the model's length and destination
      if (ing_push) begin
        automatic int id = push_count;
        if (id >= good_count) begin
          fail("push of a packet the model did not end well");
        end else begin
          if (int'(ing_push_length) != p_length[id])
            fail($sformatf("push %0d length %0d, expected %0d", id, ing_push_length, p_length[id]));
          if (ing_push_dest !== p_dest[id])
            fail($sformatf("push %0d destination %b, expected %b", id, ing_push_dest, p_dest[id]));
          written_id = id;
          p_pushed[id] = 1'b1;
          p_push_cycle[id] = cycle;
          p_slot[id] = id % DEPTH;
          slot_packet[id%DEPTH] = id;
          for (int o = 0; o < OUT; o++) p_closed_at_push[id][o] = p_dest[id][o] && out_closed[o];
          push_count++;
        end
      end

      // Close history of queued packets
      for (int o = 0; o < OUT; o++) begin
        if (out_closed[o]) o_closed_run[o]++;
        else o_closed_run[o] = 0;
        for (int id = oldest_live; id < push_count; id++) begin
          if (out_closed[o]) p_closed_seen[id][o] = 1'b1;
          if (o_closed_run[o] >= 20) p_long_close[id][o] = 1'b1;
        end
      end

      // Counters
      for (int kind = 0; kind < KINDS; kind++) seen_drop[kind] += int'(ing_drop[kind]);
      seen_packets_in += int'(ing_count_packet);
      seen_words_in += int'(ing_count_words);
      seen_uncorrectable += int'(que_uncorrectable);
      seen_fixes += int'(ing_tmr_fixes) + int'(que_tmr_fixes);
      for (int o = 0; o < OUT; o++)
      o_flushed[o] += int'(que_flushed[o]) + int'(que_flushed_write[o]);

      // Takes issued for this edge; a take while closed is ignored
      for (int o = 0; o < OUT; o++) begin
        if (sch_take[o] && !out_closed[o]) begin
          if (!que_head_valid[o]) fail($sformatf("take %0d without a head", o));
          else take_head(o);
        end
        if (out_done[o]) o_busy[o] = 1'b0;
      end

      // Poison: the sending output marks its own packet, the walk any valid entry
      for (int o = 0; o < OUT; o++) begin
        if (out_poison_set[o]) begin
          automatic int id = o_packet[o];
          if (!p_poisoned[id]) exp_uncorrectable++;
          p_poisoned[id] = 1'b1;
        end
      end
      if (wlk_poison_set) begin
        automatic int id = slot_packet[wlk_poison_index];
        if (que_entry_valid[wlk_poison_index] && !p_poisoned[id]) begin
          exp_uncorrectable++;
          p_poisoned[id] = 1'b1;
        end
      end

      while (oldest_live < push_count && is_finished(oldest_live)) oldest_live++;
    end
  end

  // Drive at the falling edge
  always @(negedge clk) begin
    if (rst_n && beats.size() > 0 && (rin_tvalid || $urandom_range(1, 100) > gap_percent)) begin
      rin_tvalid <= 1'b1;
      rin_tdata  <= beats[0].data;
      rin_tuser  <= beats[0].user;
      rin_tlast  <= beats[0].last;
    end else begin
      rin_tvalid <= 1'b0;
      rin_tdata  <= $urandom;
      rin_tuser  <= 1'($urandom);
      rin_tlast  <= 1'($urandom);
    end

    sch_take <= '0;
    out_done <= '0;
    out_poison_set <= '0;
    wlk_poison_set <= 1'b0;
    if (rst_n) begin
      for (int o = 0; o < OUT; o++) begin
        if (o_busy[o]) begin
          if (o_wait[o] == 0) begin
            out_done[o] <= 1'b1;
            out_done_index[o*4+:4] <= 4'(p_slot[o_packet[o]]);
          end else begin
            o_wait[o]--;
            if ($urandom_range(1, 100) <= poison_percent) begin
              out_poison_set[o] <= 1'b1;
              out_poison_index[o*4+:4] <= 4'(p_slot[o_packet[o]]);
            end
          end
        end else if (que_head_valid[o] && !out_closed[o] && $urandom_range(
                1, 100
            ) <= take_percent[o]) begin
          sch_take[o] <= 1'b1;
        end
      end
      if ($urandom_range(1, 100) <= poison_percent) begin
        wlk_poison_set   <= 1'b1;
        wlk_poison_index <= 4'($urandom);
      end
      if ($urandom_range(1, 1000) <= flip_percent) flip_copy();
      if (u_ingest.ing_valid_s1 && u_ingest.ing_user_s1) stage_flipped_packet = 1'b0;
      if ($urandom_range(1, 100) <= stage_flip_percent) flip_stage();
    end
  end

  // Phases

  // Steps end just after the falling edge, once the drivers have run
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) step();
  endtask

  task automatic wait_sent();
    int guard = 0;
    while (beats.size() > 0 && guard < 200000) begin
      step();
      guard++;
    end
    if (guard >= 200000) fail("stream stalled");
  endtask

  // Let every output take and finish everything, then compare totals
  task automatic drain(input string phase);
    int guard = 0;
    int flip_setting = flip_percent;
    flip_percent = 0;
    for (int o = 0; o < OUT; o++) take_percent[o] = 100;
    out_closed = '0;
    wait_sent();
    while ((!que_empty || o_busy.or() || que_entry_valid != '0) && guard < 20000) begin
      step();
      guard++;
    end
    run_cycles(8);
    if (!que_empty) fail($sformatf("%s: queue not empty after the drain", phase));
    if (que_entry_valid != '0) fail($sformatf("%s: entries left", phase));
    if (push_count != good_count)
      fail($sformatf("%s: %0d packets pushed, %0d ended well", phase, push_count, good_count));
    for (int o = 0; o < OUT; o++) begin
      for (int id = o_next[o]; id < push_count; id++) begin
        if (p_dest[id][o] && !p_finished[id][o]) begin
          if (!p_closed_seen[id][o])
            fail($sformatf("%s: packet %0d never reached output %0d", phase, id, o));
          p_finished[id][o] = 1'b1;
          o_skipped[o]++;
        end
      end
      o_next[o] = push_count;
      if (o_flushed[o] != o_skipped[o])
        fail($sformatf(
             "%s: output %0d flushed %0d, expected %0d", phase, o, o_flushed[o], o_skipped[o]));
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      if (seen_drop[kind] != exp_drop[kind])
        fail($sformatf(
             "%s: drop kind %0d counted %0d, expected %0d",
             phase,
             kind,
             seen_drop[kind],
             exp_drop[kind]
             ));
    end
    if (seen_packets_in != good_count)
      fail($sformatf("%s: %0d packets counted, expected %0d", phase, seen_packets_in, good_count));
    if (seen_words_in != exp_words_in)
      fail($sformatf("%s: %0d words counted, expected %0d", phase, seen_words_in, exp_words_in));
    if (seen_uncorrectable != exp_uncorrectable)
      fail($sformatf(
           "%s: %0d uncorrectable, expected %0d", phase, seen_uncorrectable, exp_uncorrectable));
    if (seen_fixes != flips)
      fail($sformatf("%s: %0d TMR fixes, expected %0d", phase, seen_fixes, flips));
    if (cfg_enable && !rin_tready) fail($sformatf("%s: no ready when empty", phase));
    $display("%s: %s: %0d good packets, %0d taken, %0d flushed, drops %p", NAME, phase, good_count,
             o_taken.sum(), o_flushed.sum(), exp_drop);
    flip_percent = flip_setting;
  endtask

  task automatic route(input int entry, input bit valid, input int apid, input int mask,
                       input int inputs, input int dest);
    cfg_route_valid[entry] = valid;
    cfg_route_apid[entry*11+:11] = 11'(apid);
    cfg_route_mask[entry*11+:11] = 11'(mask);
    cfg_route_inputs[entry*4+:4] = 4'(inputs);
    cfg_route_dest[entry*2+:2] = 2'(dest);
  endtask

  // Outputs stop taking, so entries stay valid
  task automatic hold_outputs();
    for (int o = 0; o < OUT; o++) take_percent[o] = 0;
  endtask

  function automatic int valid_entries();
    return $countones(que_entry_valid);
  endfunction

  int watchdog = 0;
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog", NAME);
      $fatal(1);
    end
  end

  initial begin
    make_columns();
    for (int addr = 0; addr < RING_DEPTH; addr++) ring[addr] = {$urandom, $urandom, $urandom};
    for (int kind = 0; kind < KINDS; kind++) begin
      exp_drop[kind]  = 0;
      seen_drop[kind] = 0;
    end
    for (int o = 0; o < OUT; o++) begin
      take_percent[o] = 100;
      o_busy[o] = 1'b0;
      o_next[o] = 0;
      o_taken[o] = 0;
      o_skipped[o] = 0;
      o_flushed[o] = 0;
      o_closed_run[o] = 0;
      passing_cycles[o] = 0;
    end

    // Reset from the random start state
    rst_n = 1'b0;
    repeat (3) begin
      step();
      if (rin_tready !== 1'b0) fail("ready in reset");
    end
    rst_n = 1'b1;
    step();
    if (rin_tready !== 1'b1) fail("ready low after reset while disabled");
    if (que_empty !== 1'b1) fail("queue not empty after reset");

    // Route table: APID 0x100 to output 0, 0x200 to output 1, 0x300 to both
    route(0, 1, 'h100, 'h7FF, 'b0100, 'b01);
    route(1, 1, 'h200, 'h7FF, 'b0100, 'b10);
    route(2, 1, 'h300, 'h7FF, 'b0100, 'b11);
    cfg_default_route = 2'b01;
    cfg_enable = 1'b1;
    run_cycles(2);

    // Good packets of every boundary length, back to back
    send_good('h100, 2);
    send_good('h200, 3);
    send_good('h300, 4);
    send_good('h100, 255);
    send_good('h300, 256);
    send_good('h200, 2);
    send_good('h300, 3);
    send_good('h100, 5);
    drain("lengths");

    // Malformed packets of every kind, with good ones between
    send_word(32'h0100_0000, 1'b0, 1'b0);  // no start flag
    send_word(32'h0100_0000, 1'b0, 1'b1);  // same run, not counted again
    send_word(32'h0100_0000, 1'b0, 1'b0);
    send_good('h100, 6);
    send_packet('h100, 6, 17, 0, 5, 3);  // cut by the next start flag
    send_good('h200, 4);
    send_packet('h100, 4, 9, 1, 3, 4);  // version
    send_packet('h100, 1, 0, 2, 0, 1);  // version on a one-word packet
    send_packet('h7FF, 4, 9, 0, 3, 4);  // idle
    send_packet('h7FF, 1, 0, 0, 0, 1);  // idle with tlast
    send_packet('h100, 1, 0, 0, 0, 1);  // tlast on word 0
    send_packet('h100, 4, 10, 0, 3, 4);  // data length not 1 modulo 4
    send_packet('h100, 4, 4 * 257 - 7, 0, 3, 4);  // L above MAX_WORDS
    send_packet('h100, 4, 'hFFFD, 0, 3, 4);  // L of 16385
    send_packet('h100, 6, 17, 0, 3, 6);  // tlast early on word 3
    send_packet('h100, 6, 17, 0, 1, 6);  // tlast early on word 1
    send_packet('h100, 2, 1, 0, 5, 6);  // tlast missing on word 1
    send_packet('h100, 5, 13, 0, 6, 7);  // tlast missing on word 4
    send_good('h300, 7);
    send_packet('h100, 4, 9, 0, 3, 3);  // cut at word 3
    send_packet('h100, 4, 9, 5, 3, 4);  // cut, then version at word 0
    send_good('h100, 2);
    send_good('h100, 2);
    send_word(32'h1234_5678, 1'b0, 1'b1);  // no start after a packet
    send_packet('h100, 4, 9, 0, 1, 4);  // early tlast at word 1, then the rest skipped
    send_good('h200, 9);

    // Drops without tlast hold nothing while the input discards
    send_packet('h100, 4, 9, 1, 9, 3);
    wait_sent();
    run_cycles(60);
    send_packet('h7FF, 4, 9, 0, 9, 3);
    wait_sent();
    run_cycles(60);
    send_packet('h100, 4, 10, 0, 9, 3);
    wait_sent();
    run_cycles(60);
    send_packet('h100, 2, 1, 0, 9, 3);
    wait_sent();
    run_cycles(60);
    send_good('h300, 3);
    drain("malformed");

    // Routes: first match, masks, default route, unpermitted and unrouted
    route(3, 1, 'h123, 'h7FF, 'b0001, 'b01);
    route(4, 1, 'h120, 'h7F0, 'b0100, 'b10);
    route(5, 1, 'h400, 'h700, 'b1111, 'b11);
    route(6, 1, 'h500, 'h7FF, 'b0100, 'b00);
    route(7, 0, 'h600, 'h7FF, 'b0100, 'b10);
    route(8, 1, 'h000, 'h000, 'b0100, 'b10);
    cfg_default_route = 2'b10;
    run_cycles(2);
    send_good('h123, 3);  // entry 3 does not permit input 2: no default route
    send_good('h124, 3);  // entry 4 by its mask
    send_good('h4AB, 4);  // entry 5, multicast
    send_good('h500, 4);  // entry 6 sends nowhere
    send_good('h600, 4);  // entry 7 is not valid, entry 8 matches every APID
    send_packet('h123, 6, 17, 0, 3, 6);  // unpermitted before the early tlast
    send_packet('h500, 2, 1, 0, 5, 6);  // unrouted before the missing tlast
    send_packet('h123, 6, 17, 0, 1, 6);  // unpermitted before the early tlast on word 1
    send_packet('h500, 6, 17, 0, 9, 4);  // unrouted, then discarding
    wait_sent();
    run_cycles(60);
    route(8, 0, 'h000, 'h000, 'b0100, 'b10);
    run_cycles(2);
    send_good('h600, 4);  // default route
    drain("routes");
    cfg_default_route = 2'b00;
    run_cycles(2);
    send_good('h601, 4);  // empty default route
    send_packet('h601, 2, 1, 0, 1, 2);
    drain("default");
    cfg_default_route = 2'b01;

    // Route change under traffic: the table of the cycle after word 0
    for (int offset = 0; offset < 4; offset++) begin
      route(9, 0, 'h700, 'h7FF, 'b0100, 'b10);
      send_good('h700, 8);
      while (!(rin_tvalid && rin_tready && rin_tuser)) step();
      run_cycles(offset);
      route(9, 1, 'h700, 'h7FF, 'b0100, 'b10);
      wait_sent();
    end
    drain("route change");

    // Disable in the middle of a packet, and waiting after the enable
    for (int offset = 0; offset < 6; offset++) begin
      send_good('h100, 6);
      send_good('h200, 4);
      while (beats.size() > 10 - offset) step();
      cfg_enable = 1'b0;
      send_word(32'h0100_0000, 1'b0, 1'b0);
      send_word(32'h0100_0000, 1'b0, 1'b1);
      wait_sent();
      run_cycles(offset);
      cfg_enable = 1'b1;
      send_word(32'h0100_0000, 1'b0, 1'b0);  // waiting: not counted
      send_word(32'h0100_0000, 1'b0, 1'b1);
      send_good('h300, 3);
      wait_sent();
    end
    drain("disable");

    // Full queue: with the outputs held, exactly 16 entries are admitted
    hold_outputs();
    for (int count = 0; count < 18; count++) send_good('h100, 2);
    run_cycles(200);
    if (valid_entries() != DEPTH)
      fail($sformatf("%0d entries valid, expected 16", valid_entries()));
    if (rin_tready) fail("ready with a full queue");
    if (beats.size() != 4) fail($sformatf("%0d words left, expected 4", beats.size()));
    drain("full queue");

    // Back-to-back short packets with 15 entries valid: the second waits
    hold_outputs();
    for (int count = 0; count < 15; count++) send_good('h100, 2);
    wait_sent();
    run_cycles(10);
    if (valid_entries() != 15) fail($sformatf("%0d entries valid, expected 15", valid_entries()));
    send_good('h100, 2);
    send_good('h100, 2);
    while (beats.size() > 2) step();
    repeat (20) begin
      if (rin_tready) fail("second packet admitted with 16 entries held");
      step();
    end
    if (beats.size() != 2) fail("second short packet taken without an entry");
    take_percent[0] = 100;
    run_cycles(60);
    if (beats.size() != 0) fail("second short packet not taken after a release");
    drain("short packets");

    // Output 0 takes the head that both outputs want, and its pointer then
    // passes over packets for output 1 while one for output 0 waits behind
    // them. The packet stays pending all the while.
    if (OUT > 1) begin
      hold_outputs();
      send_good('h300, 4);
      for (int count = 0; count < 6; count++) send_good('h200, 2);
      send_good('h100, 3);
      wait_sent();
      run_cycles(20);
      if (!que_head_valid[0]) fail("no head for output 0 before the take");
      passing_cycles[0] = 0;
      take_percent[0]   = 100;
      run_cycles(40);
      if (passing_cycles[0] == 0) fail("output 0 never passed over packets for output 1");
      if (passing_cycles[0] > 3 * 6)
        fail($sformatf("output 0 took %0d cycles to pass six entries", passing_cycles[0]));
      drain("pending behind another output");
    end

    // Full ring: the ring holds RING_DEPTH / 128 largest packets, the next waits
    hold_outputs();
    for (int count = 0; count <= LARGEST_HELD; count++) send_good('h100, 256);
    run_cycles(2000);
    if (valid_entries() != LARGEST_HELD)
      fail($sformatf("%0d large packets held, expected %0d", valid_entries(), LARGEST_HELD));
    if (beats.size() != 256) fail($sformatf("%0d words left, expected 256", beats.size()));
    drain("full ring");

    // A smaller MAX_WORDS, set while disabled and empty
    cfg_enable = 1'b0;
    run_cycles(4);
    cfg_max_words = 9'd9;
    cfg_enable = 1'b1;
    hold_outputs();
    send_good('h100, 9);
    send_good('h100, 10);
    for (int count = 0; count < 20; count++) send_good('h100, 9);
    run_cycles(400);
    if (valid_entries() != DEPTH)
      fail($sformatf("%0d entries valid, expected 16", valid_entries()));
    drain("small MAX_WORDS");
    cfg_enable = 1'b0;
    run_cycles(4);
    cfg_max_words = 9'd256;
    cfg_enable = 1'b1;

    // Closed outputs at every offset around a packet's last word
    for (int offset = -4; offset <= 4; offset++) begin
      send_good('h300, 5);
      send_good('h300, 2);
      while (beats.size() > 2 + (offset < 0 ? -offset : 0)) step();
      run_cycles(offset > 0 ? offset : 0);
      out_closed[OUT-1] = 1'b1;
      run_cycles(30);
      out_closed[OUT-1] = 1'b0;
      drain("close offset");
    end

    // Poison and TMR flips under random traffic with random closes. Entry 0
    // does not permit this input.
    for (int entry = 0; entry < 16; entry++) route(entry, 0, 0, 0, 0, 0);
    route(0, 1, 'h123, 'h7FF, 'b0001, 'b01);
    route(1, 1, 'h100, 'h700, 'b0100, 'b01);
    route(2, 1, 'h200, 'h700, 'b0100, 'b10);
    route(3, 1, 'h300, 'h700, 'b0100, 'b11);
    cfg_default_route = 2'b00;
    poison_percent = 3;
    flip_percent = 20;
    gap_percent = 20;
    done_delay_max = 20;
    for (int round = 0; round < 40; round++) begin
      for (int o = 0; o < OUT; o++) take_percent[o] = $urandom_range(5, 100);
      repeat (40) begin
        automatic int kind = $urandom_range(1, 100);
        automatic int apid = (($urandom_range(0, 2) + 1) << 8) + $urandom_range(0, 15);
        automatic
        int
        length = ($urandom_range(
            1, 4
        ) == 1) ? $urandom_range(
            2, 256
        ) : $urandom_range(
            2, 12
        );
        if (kind <= 80) send_good(apid, length);
        else if (kind <= 84)
          send_packet(apid, length, 4 * length - 7, 0, $urandom_range(0, length), $urandom_range(
                      1, length + 2));
        else if (kind <= 86) send_packet('h7FF, length, 4 * length - 7, 0, length - 1, length);
        else if (kind <= 88) send_packet(apid, length, 4 * length - 6, 0, length - 1, length);
        else if (kind <= 89) send_packet('h123, length, 4 * length - 7, 0, length - 1, length);
        else if (kind <= 90)
          send_packet('h123, length, 4 * length - 7, 0, $urandom_range(0, length), $urandom_range(
                      1, length + 2));
        else if (kind <= 92) send_packet(apid, length, 4 * length - 7, 3, length - 1, length);
        else if (kind <= 94) send_word($urandom, 1'b0, 1'($urandom));
        else send_packet(apid, length, 4 * length - 7, 0, length - 1, $urandom_range(1, length));
      end
      send_good('h100, 2);
      while (beats.size() > 0) begin
        step();
        if ($urandom_range(1, 400) == 1) out_closed[$urandom_range(0, OUT-1)] ^= 1'b1;
      end
      out_closed = '0;
      if (round % 10 == 9) drain("random");
    end
    drain("random");
    flip_percent = 0;
    poison_percent = 0;

    // Upsets of the staged payload words, on packets that every build routes
    stage_flip_percent = 20;
    for (int count = 0; count < 200; count++)
    send_good($urandom_range(0, 1) ? 'h100 : 'h300, $urandom_range(4, 40));
    drain("stage upsets");
    stage_flip_percent = 0;
    if (stage_flips < 50 || stage_singles.num() != stage_flips)
      fail($sformatf(
           "%0d stage upsets, %0d single errors found in the ring", stage_flips, stage_singles.num()
           ));
    $display("%s: %0d stage upsets, each a single error in the ring", NAME, stage_flips);

    // Every kind of event seen before the reset clears the counts
    for (int kind = 0; kind < KINDS; kind++) begin
      if (exp_drop[kind] == 0) fail($sformatf("no drop of kind %0d", kind));
    end
    if (flips < 100 || exp_uncorrectable < 20 || o_flushed.sum() < 20)
      fail($sformatf(
           "too few events: %0d flips, %0d poisoned, %0d flushed",
           flips,
           exp_uncorrectable,
           o_flushed.sum()
           ));
    $display("%s: %0d TMR flips, %0d packets poisoned", NAME, flips, exp_uncorrectable);

    // Reset in the middle of a packet, then traffic from a clean start
    send_good('h300, 200);
    while (beats.size() > 100) step();
    rst_n = 1'b0;
    cfg_enable = 1'b0;
    repeat (3) begin
      step();
      if (rin_tready !== 1'b0) fail("ready in reset");
    end
    beats.delete();
    good_count = 0;
    push_count = 0;
    ring_next = 0;
    oldest_live = 0;
    m_state = M_DISABLED;
    m_enable_before = 1'b0;
    m_lookup_pending = 1'b0;
    exp_words_in = 0;
    seen_words_in = 0;
    seen_packets_in = 0;
    exp_uncorrectable = 0;
    seen_uncorrectable = 0;
    flips = 0;
    seen_fixes = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      exp_drop[kind]  = 0;
      seen_drop[kind] = 0;
    end
    for (int o = 0; o < OUT; o++) begin
      o_busy[o] = 1'b0;
      o_next[o] = 0;
      o_skipped[o] = 0;
      o_flushed[o] = 0;
    end

    // This release comes from a flip-flop at a clock edge, as the reset
    // synchronizer of the top gives it
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    if (rin_tready !== 1'b1) fail("ready low at the edge that ends the reset");
    step();
    if (que_empty !== 1'b1) fail("queue not empty after the reset");
    cfg_enable = 1'b1;
    run_cycles(2);
    for (int count = 0; count < 100; count++)
    send_good('h100 + ($urandom_range(0, 2) << 8), $urandom_range(2, 40));
    drain("after reset");

    for (int o = 0; o < OUT; o++) begin
      if (o_taken[o] < 300) fail($sformatf("output %0d took only %0d packets", o, o_taken[o]));
    end
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1);
    end
  end

endmodule
