// Unit test of the packet unit against a packet builder of its own
module tb;

  localparam RING_DEPTH = 512;
  localparam QUEUE_DEPTH = 8;
  localparam MAX_WORDS = 99;
  localparam MAX_TILES = 4096;
  localparam MAX_PACKET = 104;
  localparam LATENCY_MAX = 6;
  localparam ROOM_DELAY_MAX = 4;
  localparam REHIT_SPACING = 1500;
  localparam WATCHDOG_CYCLES = 600000;
  localparam TMR_REGS = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Packer and ingest side
  reg pck_word_valid = 1'b0;
  reg [31:0] pck_word_data = '0;
  reg pck_end_valid = 1'b0;
  reg pck_end_drop = 1'b0;
  reg pck_end_poison = 1'b0;
  reg [6:0] pck_end_words = '0;
  reg [15:0] pck_end_bits = '0;
  reg [31:0] pck_end_desc = '0;
  reg [15:0] pck_end_crc = '0;
  reg ing_admit = 1'b0;
  reg [43:0] cfg_apid = {11'h7E3, 11'h7E2, 11'h7E1, 11'h7E0};
  reg pkt_tready = 1'b0;

  wire pkt_room;
  wire [31:0] pkt_tdata;
  wire pkt_tuser;
  wire pkt_tlast;
  wire pkt_tvalid;
  wire [55:0] pkt_seq_count;
  wire pkt_word_sent;
  wire pkt_packet_sent;
  wire pkt_corrected_event;
  wire pkt_uncorrectable_event;
  wire pkt_poisoned_event;
  wire pkt_parity_event;
  wire [15:0] pkt_tmr_fix;
  wire pkt_busy;

  always #5 clk = ~clk;

  mlg_cmp_packet u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pck_word_valid         (pck_word_valid),
      .pck_word_data          (pck_word_data),
      .pck_end_valid          (pck_end_valid),
      .pck_end_drop           (pck_end_drop),
      .pck_end_poison         (pck_end_poison),
      .pck_end_words          (pck_end_words),
      .pck_end_bits           (pck_end_bits),
      .pck_end_desc           (pck_end_desc),
      .pck_end_crc            (pck_end_crc),
      .ing_admit              (ing_admit),
      .cfg_apid               (cfg_apid),
      .pkt_tready             (pkt_tready),
      .pkt_room               (pkt_room),
      .pkt_tdata              (pkt_tdata),
      .pkt_tuser              (pkt_tuser),
      .pkt_tlast              (pkt_tlast),
      .pkt_tvalid             (pkt_tvalid),
      .pkt_seq_count          (pkt_seq_count),
      .pkt_word_sent          (pkt_word_sent),
      .pkt_packet_sent        (pkt_packet_sent),
      .pkt_corrected_event    (pkt_corrected_event),
      .pkt_uncorrectable_event(pkt_uncorrectable_event),
      .pkt_poisoned_event     (pkt_poisoned_event),
      .pkt_parity_event       (pkt_parity_event),
      .pkt_tmr_fix            (pkt_tmr_fix),
      .pkt_busy               (pkt_busy)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_cmp_packet: cycle %0d: %s", cycle, reason);
  endtask

  // CRC-16, one byte at a time
  function automatic [15:0] crc_byte(input [15:0] crc_in, input [7:0] data);
    reg [15:0] crc;
    crc = crc_in;
    for (int position = 7; position >= 0; position--) begin
      if (crc[15] ^ data[position]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
      else crc = {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  // SECDED columns: the i-th 7-bit value of weight 3 in increasing order
  reg [6:0] column[32];

  function automatic [6:0] check_of(input [31:0] data);
    reg [6:0] check;
    check = '0;
    for (int position = 0; position < 32; position++) begin
      if (data[position]) check ^= column[position];
    end
    return check;
  endfunction

  // Tiles
  reg [31:0] t_desc[MAX_TILES];
  int t_words[MAX_TILES];
  reg [15:0] t_bits[MAX_TILES];
  reg [15:0] t_crc[MAX_TILES];
  bit t_drop[MAX_TILES];
  int t_target[MAX_TILES];
  bit t_poison[MAX_TILES];
  int t_start[MAX_TILES];
  reg [31:0] t_data[MAX_TILES][MAX_WORDS];
  reg [31:0] t_expect[MAX_TILES][MAX_WORDS];
  int tiles = 0;

  // Packets with a good end, in order
  int good_ids[MAX_TILES];
  int good_count = 0;
  int released = 0;
  int presented = -1;

  // Stimulus settings, set per phase
  int admit_percent = 60;
  int ready_percent = 80;
  int drop_percent = 10;
  int poison_percent = 3;
  int packer_gap_max = 20;
  int word_percent = 85;
  bit hold_off = 1'b0;
  bit stop_admit = 1'b0;
  bit check_latency = 1'b1;
  bit admit_short = 1'b0;

  // Room model
  int open_tiles = 0;
  int queued_words = 0;
  int queued_count = 0;
  int room_for = 0;

  // Packer model
  int pack_queue[$];
  longint admit_cycle[MAX_TILES];
  int cur_tile = -1;
  int cur_wait = 0;
  int cur_emitted = 0;
  int ring_wr = 0;

  // Output monitor
  reg [31:0] pkt_expect[MAX_PACKET];
  int pkt_length = 0;
  int pkt_index = 0;
  bit pkt_open = 1'b0;
  int seq_model[4] = '{0, 0, 0, 0};
  reg [43:0] apid_at_load;
  longint end_seen_cycle[MAX_TILES];
  bit latency_armed[MAX_TILES];
  int worst_latency = 0;
  int latency_samples = 0;

  // Expected and seen events
  int exp_corrected = 0;
  int exp_uncorrectable = 0;
  int exp_poisoned = 0;
  int exp_parity = 0;
  int exp_words = 0;
  int exp_packets = 0;
  int exp_fix[TMR_REGS];
  int seen_corrected = 0;
  int seen_uncorrectable = 0;
  int seen_poisoned = 0;
  int seen_parity = 0;
  int seen_words = 0;
  int seen_packets = 0;
  int seen_fix[TMR_REGS];
  int walk_fixes = 0;

  // Upset bookkeeping per ring address
  int hit_tile[RING_DEPTH];
  longint hit_cycle[RING_DEPTH];
  bit hit_double[RING_DEPTH];

  function automatic [31:0] random_desc();
    reg [31:0] desc;
    desc = $urandom;
    desc[31:30] = 2'b00;
    return desc;
  endfunction

  // Build the whole expected packet when its first word is presented
  task automatic build_packet(input int id);
    int channel;
    int words;
    reg [15:0] crc;
    reg [10:0] apid;
    channel = t_desc[id][29:28];
    words = t_words[id];
    apid = apid_at_load[channel*11+:11];
    pkt_expect[0] = {5'b00001, apid, 2'b11, seq_model[channel][13:0]};
    pkt_expect[1] = {16'(4 * (5 + words) - 7), t_desc[id][31:16]};
    pkt_expect[2] = {t_desc[id][15:0], t_bits[id]};
    pkt_expect[3] = {t_crc[id], 16'h0000};
    for (int word = 0; word < words; word++) pkt_expect[4+word] = t_expect[id][word];
    crc = 16'hFFFF;
    for (int word = 0; word < 4 + words; word++) begin
      for (int byte_index = 3; byte_index >= 0; byte_index--) begin
        crc = crc_byte(crc, pkt_expect[word][byte_index*8+:8]);
      end
    end
    pkt_expect[4+words] = {16'h0000, crc} ^ {32{t_poison[id]}};
    pkt_length = 5 + words;
    seq_model[channel] = (seq_model[channel] + 1) % 16384;
  endtask

  function automatic bit model_room(input int extra);
    return (queued_words + MAX_WORDS * (open_tiles + extra) <= RING_DEPTH) &&
        (queued_count + open_tiles + extra <= QUEUE_DEPTH);
  endfunction

  // One process runs every model at the rising edge, from the values before it
  always @(posedge clk) begin
    if (!rst_n) begin
      ing_admit      <= 1'b0;
      pck_word_valid <= 1'b0;
      pck_end_valid  <= 1'b0;
      pkt_tready     <= 1'b0;
    end else begin
      cycle++;

      // Events from the unit
      seen_corrected += pkt_corrected_event;
      seen_uncorrectable += pkt_uncorrectable_event;
      seen_poisoned += pkt_poisoned_event;
      seen_parity += pkt_parity_event;
      seen_words += pkt_word_sent;
      seen_packets += pkt_packet_sent;
      for (int fix = 0; fix < TMR_REGS; fix++) seen_fix[fix] += pkt_tmr_fix[fix];
      if (u_dut.u_send.pkt_wb_en) walk_fixes++;

      // Room: never more than the model allows, and given back within four cycles
      if (pkt_room && !model_room(1)) fail("room shown without room");
      room_for = (model_room(1) && !ing_admit) ? room_for + 1 : 0;
      if (room_for > ROOM_DELAY_MAX && !pkt_room) begin
        fail($sformatf(
             "room not shown within four cycles: words %0d open %0d queued %0d, unit start %0d free %0d open %0d",
             queued_words,
             open_tiles,
             queued_count,
             u_dut.u_queue.pkt_start_ptr,
             u_dut.u_queue.pkt_free_ptr,
             u_dut.u_queue.pkt_open_q
             ));
      end

      // Output stream
      if (pkt_open && !pkt_tvalid) fail("tvalid fell inside a packet");
      if (pkt_tvalid && !pkt_open) begin
        if (!pkt_tuser) fail("a packet began without tuser");
        presented++;
        if (presented >= good_count) begin
          fail("a packet that was never queued");
          presented = good_count - 1;
        end else begin
          build_packet(good_ids[presented]);
          if (latency_armed[good_ids[presented]]) begin
            int latency;
            latency = int'(cycle - end_seen_cycle[good_ids[presented]]);
            latency_samples++;
            if (latency > worst_latency) worst_latency = latency;
            if (latency > LATENCY_MAX) fail($sformatf("first word after %0d cycles", latency));
          end
        end
        pkt_open  = 1'b1;
        pkt_index = 0;
      end
      if (pkt_tvalid && pkt_tready) begin
        exp_words++;
        if (pkt_tdata !== pkt_expect[pkt_index])
          fail($sformatf(
               "packet %0d word %0d: %h, expected %h",
               presented,
               pkt_index,
               pkt_tdata,
               pkt_expect[pkt_index]
               ));
        if (pkt_tuser !== (pkt_index == 0))
          fail($sformatf("tuser %0b at word %0d", pkt_tuser, pkt_index));
        if (pkt_tlast !== (pkt_index == pkt_length - 1))
          fail($sformatf("tlast %0b at word %0d of %0d", pkt_tlast, pkt_index, pkt_length));
        pkt_index++;
        if (pkt_tlast) begin
          int id;
          id = good_ids[presented];
          pkt_open = 1'b0;
          exp_packets++;
          if (t_poison[id]) exp_poisoned++;
          released++;
          queued_count--;
          queued_words -= t_words[id];
        end
      end

      // Ends and words given this cycle
      if (pck_word_valid) ring_wr = (ring_wr + 1) % RING_DEPTH;
      if (pck_end_valid) begin
        open_tiles--;
        if (pck_end_drop) begin
          ring_wr = t_start[cur_tile];
        end else begin
          latency_armed[cur_tile] = check_latency && !pkt_tvalid && !pkt_open &&
              (presented == good_count - 1);
          end_seen_cycle[cur_tile] = cycle;
          good_ids[good_count++] = cur_tile;
          queued_count++;
          queued_words += t_words[cur_tile];
        end
        cur_tile = -1;
      end

      // Admission, as ingest does it: the descriptor is taken when there is room
      ing_admit <= 1'b0;
      if (pkt_room && tiles < MAX_TILES && (admit_short || (!stop_admit && $urandom_range(
              1, 100
          ) <= admit_percent))) begin
        int id;
        id = tiles++;
        t_desc[id] = random_desc();
        t_words[id] = $urandom_range(2, MAX_WORDS);
        t_bits[id] = 16'(t_words[id] * 32 - $urandom_range(0, 31));
        if (t_bits[id] < 33) t_bits[id] = 33;
        t_crc[id] = $urandom;
        t_drop[id] = $urandom_range(1, 100) <= drop_percent;
        t_target[id] = t_drop[id] ? $urandom_range(0, t_words[id]) : t_words[id];
        t_poison[id] = !t_drop[id] && $urandom_range(1, 100) <= poison_percent;
        if (t_poison[id] && $urandom_range(0, 1)) t_bits[id] = 16'd3168;
        if (admit_short) begin
          t_words[id]  = 2;
          t_bits[id]   = 16'd40;
          t_drop[id]   = 1'b0;
          t_target[id] = 2;
          t_poison[id] = 1'b0;
          admit_short  = 1'b0;
        end
        for (int word = 0; word < t_words[id]; word++) begin
          t_data[id][word]   = $urandom;
          t_expect[id][word] = t_data[id][word];
        end
        admit_cycle[id] = cycle;
        pack_queue.push_back(id);
        open_tiles++;
        ing_admit <= 1'b1;
      end

      // Packer: one tile at a time, in admission order
      pck_word_valid <= 1'b0;
      pck_end_valid  <= 1'b0;
      if (cur_tile < 0 && pack_queue.size() != 0 && cycle - admit_cycle[pack_queue[0]] >= 2) begin
        cur_tile = pack_queue.pop_front();
        cur_wait = $urandom_range(0, packer_gap_max);
        cur_emitted = 0;
        t_start[cur_tile] = ring_wr;
      end
      if (cur_tile >= 0) begin
        if (cur_wait > 0) begin
          cur_wait--;
        end else begin
          bit word_now;
          word_now = cur_emitted < t_target[cur_tile] && $urandom_range(1, 100) <= word_percent;
          if (word_now) begin
            pck_word_valid <= 1'b1;
            pck_word_data  <= t_data[cur_tile][cur_emitted];
            cur_emitted++;
          end
          if (cur_emitted == t_target[cur_tile] && (!word_now || $urandom_range(0, 1))) begin
            pck_end_valid  <= 1'b1;
            pck_end_drop   <= t_drop[cur_tile];
            pck_end_poison <= t_poison[cur_tile];
            pck_end_words  <= 7'(t_target[cur_tile]);
            pck_end_bits   <= t_bits[cur_tile];
            pck_end_desc   <= t_desc[cur_tile];
            pck_end_crc    <= t_crc[cur_tile];
            cur_emitted = cur_emitted + 1000;
          end
        end
      end

      // Output handshake and settings
      apid_at_load = cfg_apid;
      pkt_tready <= !hold_off && $urandom_range(1, 100) <= ready_percent;
      if ($urandom_range(1, 300) == 1) cfg_apid <= {$urandom, $urandom} & {44{1'b1}};
    end
  end

  // Upsets, made between edges
  function automatic int waiting_packet();
    int first;
    first = presented + 2;
    if (first >= good_count) return -1;
    return good_ids[$urandom_range(first, good_count-1)];
  endfunction

  task automatic upset_single(input bit rehit);
    int id;
    int word;
    int addr;
    int bit_index;
    id = waiting_packet();
    if (id < 0) return;
    word = $urandom_range(0, t_words[id] - 1);
    addr = (t_start[id] + word) % RING_DEPTH;
    if (hit_tile[addr] == id && (hit_double[addr] || !rehit || cycle - hit_cycle[addr] < REHIT_SPACING))
      return;
    bit_index = $urandom_range(0, 38);
    u_dut.u_ring.mem[addr][bit_index] = ~u_dut.u_ring.mem[addr][bit_index];
    hit_tile[addr] = id;
    hit_cycle[addr] = cycle;
    hit_double[addr] = 1'b0;
    exp_corrected++;
  endtask

  task automatic upset_double();
    int id;
    int word;
    int addr;
    int first;
    int second;
    id = waiting_packet();
    if (id < 0) return;
    word = $urandom_range(0, t_words[id] - 1);
    addr = (t_start[id] + word) % RING_DEPTH;
    if (hit_tile[addr] == id) return;
    first = $urandom_range(0, 38);
    second = (first + $urandom_range(1, 38)) % 39;
    u_dut.u_ring.mem[addr][first] = ~u_dut.u_ring.mem[addr][first];
    u_dut.u_ring.mem[addr][second] = ~u_dut.u_ring.mem[addr][second];
    hit_tile[addr] = id;
    hit_cycle[addr] = cycle;
    hit_double[addr] = 1'b1;
    t_expect[id][word] = u_dut.u_ring.mem[addr][31:0];
    if (!t_poison[id]) t_poison[id] = 1'b1;
    exp_uncorrectable++;
  endtask

  task automatic upset_parity();
    int ordinal;
    int id;
    ordinal = presented + 2;
    if (ordinal >= good_count) return;
    ordinal = $urandom_range(ordinal, good_count - 1);
    id = good_ids[ordinal];
    if (t_poison[id]) return;
    u_dut.u_queue.pkt_entry_parity_r[ordinal%QUEUE_DEPTH] =
        ~u_dut.u_queue.pkt_entry_parity_r[ordinal%QUEUE_DEPTH];
    t_poison[id] = 1'b1;
    exp_parity++;
  endtask

  `define FLIP_COPY(path) \
  case (copy) \
    0: path.u_copy0.copy_q_r[bit_index % $bits(path.u_copy0.copy_q_r)] = \
        ~path.u_copy0.copy_q_r[bit_index % $bits(path.u_copy0.copy_q_r)]; \
    1: path.u_copy1.copy_q_r[bit_index % $bits(path.u_copy1.copy_q_r)] = \
        ~path.u_copy1.copy_q_r[bit_index % $bits(path.u_copy1.copy_q_r)]; \
    default: path.u_copy2.copy_q_r[bit_index % $bits(path.u_copy2.copy_q_r)] = \
        ~path.u_copy2.copy_q_r[bit_index % $bits(path.u_copy2.copy_q_r)]; \
  endcase

  // One copy of one TMR register; fix bit order as in the unit
  task automatic upset_tmr();
    int register;
    int copy;
    int bit_index;
    register = $urandom_range(0, TMR_REGS - 1);
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 63);
    case (register)
      0: `FLIP_COPY(u_dut.u_queue.u_ring_ptrs)
      1: `FLIP_COPY(u_dut.u_queue.u_open)
      2: `FLIP_COPY(u_dut.u_queue.u_queue_ptrs)
      3: `FLIP_COPY(u_dut.u_queue.g_entry[0].u_entry)
      4: `FLIP_COPY(u_dut.u_queue.g_entry[1].u_entry)
      5: `FLIP_COPY(u_dut.u_queue.g_entry[2].u_entry)
      6: `FLIP_COPY(u_dut.u_queue.g_entry[3].u_entry)
      7: `FLIP_COPY(u_dut.u_queue.g_entry[4].u_entry)
      8: `FLIP_COPY(u_dut.u_queue.g_entry[5].u_entry)
      9: `FLIP_COPY(u_dut.u_queue.g_entry[6].u_entry)
      10: `FLIP_COPY(u_dut.u_queue.g_entry[7].u_entry)
      11: `FLIP_COPY(u_dut.u_send.u_read_ptr)
      12: `FLIP_COPY(u_dut.u_send.g_seq[0].u_seq)
      13: `FLIP_COPY(u_dut.u_send.g_seq[1].u_seq)
      14: `FLIP_COPY(u_dut.u_send.g_seq[2].u_seq)
      default: `FLIP_COPY(u_dut.u_send.g_seq[3].u_seq)
    endcase
    exp_fix[register]++;
  endtask

  // Every waiting word clean and holding its data, after a walk
  task automatic check_ring_clean();
    int checked;
    checked = 0;
    for (int ordinal = presented + 2; ordinal < good_count; ordinal++) begin
      int id;
      id = good_ids[ordinal];
      for (int word = 0; word < t_words[id]; word++) begin
        int addr;
        reg [38:0] stored;
        addr   = (t_start[id] + word) % RING_DEPTH;
        stored = u_dut.u_ring.mem[addr];
        checked++;
        if (hit_tile[addr] == id && hit_double[addr]) continue;
        if (stored !== {check_of(t_data[id][word]), t_data[id][word]})
          fail($sformatf("ring word %0d not repaired by the walk: %h", addr, stored));
      end
    end
    if (checked < 200) fail($sformatf("only %0d waiting words after the hold-off", checked));
  endtask

  task automatic run_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    int guard;
    stop_admit = 1'b1;
    guard = 0;
    while ((released < good_count || tiles != good_count + dropped_count() || pkt_busy) &&
           guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 20000) fail("packets left after draining");
    run_cycles(4);
    stop_admit = 1'b0;
  endtask

  function automatic int dropped_count();
    int count;
    count = 0;
    for (int id = 0; id < tiles; id++) count += t_drop[id];
    return count;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cmp_packet: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    int found;
    reg [15:0] crc;
    string check_string;

    // Columns of the ring code
    found = 0;
    for (int value = 0; value < 128 && found < 32; value++) begin
      if ($countones(value) == 3) column[found++] = 7'(value);
    end

    // The reference CRC itself
    check_string = "123456789";
    crc = 16'hFFFF;
    for (int index = 0; index < check_string.len(); index++)
    crc = crc_byte(crc, check_string[index]);
    if (crc !== 16'h29B1) fail($sformatf("reference CRC of 123456789 is %h", crc));

    for (int addr = 0; addr < RING_DEPTH; addr++) hit_tile[addr] = -1;
    for (int fix = 0; fix < TMR_REGS; fix++) begin
      exp_fix[fix]  = 0;
      seen_fix[fix] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Traffic with random backpressure, drops and poisoned ends
    run_cycles(30000);
    drain();
    $display("tb_cmp_packet: %0d packets after plain traffic, worst latency %0d over %0d",
             released, worst_latency, latency_samples);

    // Fast producer, output always ready
    ready_percent  = 100;
    packer_gap_max = 2;
    word_percent   = 100;
    run_cycles(10000);
    drain();

    // Single and double upsets in waiting words under traffic
    ready_percent  = 60;
    packer_gap_max = 20;
    word_percent   = 85;
    repeat (300) begin
      run_cycles($urandom_range(20, 80));
      if ($urandom_range(1, 4) == 1) upset_double();
      else upset_single(1'b0);
    end
    drain();

    // A long hold-off with upsets, some hitting a word again after the walk
    hold_off = 1'b1;
    run_cycles(2000);
    repeat (60) begin
      run_cycles(100);
      upset_single(1'b1);
    end
    run_cycles(2000);
    check_ring_clean();
    hold_off = 1'b0;
    drain();
    $display("tb_cmp_packet: %0d write-backs by the walk", walk_fixes);
    if (walk_fixes == 0) fail("the walk corrected nothing during the hold-off");

    // One short packet held off: the walk rereads its one waiting word, and
    // the reads behind a found word must not count it again
    stop_admit = 1'b1;
    hold_off = 1'b1;
    admit_short = 1'b1;
    wait (pkt_open);
    run_cycles(20);
    begin
      int id;
      int addr;
      id   = good_ids[presented];
      addr = (t_start[id] + 1) % RING_DEPTH;
      if (u_dut.u_send.pkt_span != 10'd1)
        fail($sformatf("walk span %0d, expected 1", u_dut.u_send.pkt_span));
      u_dut.u_ring.mem[addr][5] = ~u_dut.u_ring.mem[addr][5];
      exp_corrected++;
      run_cycles(60);
      if (u_dut.u_ring.mem[addr] !== {check_of(t_data[id][1]), t_data[id][1]})
        fail("short packet word not repaired");
    end
    hold_off = 1'b0;
    drain();

    // Queue entry parity and TMR copies under traffic
    repeat (200) begin
      run_cycles($urandom_range(10, 60));
      if ($urandom_range(1, 5) == 1) upset_parity();
      else upset_tmr();
    end
    drain();

    // Reset in the middle of a packet, then traffic from a clean start
    wait (pkt_open && pkt_index > 3);
    hold_off = 1'b1;
    run_cycles(3);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (pkt_tvalid) fail("tvalid in reset");
    end
    tiles = 0;
    good_count = 0;
    released = 0;
    presented = -1;
    open_tiles = 0;
    queued_words = 0;
    queued_count = 0;
    room_for = 0;
    pack_queue.delete();
    cur_tile  = -1;
    ring_wr   = 0;
    pkt_open  = 1'b0;
    seq_model = '{0, 0, 0, 0};
    for (int addr = 0; addr < RING_DEPTH; addr++) hit_tile[addr] = -1;
    hold_off = 1'b0;
    rst_n = 1'b1;
    if (pkt_seq_count !== '0) fail("sequence counts not cleared by reset");
    run_cycles(8000);
    drain();

    // Totals
    for (int channel = 0; channel < 4; channel++) begin
      if (pkt_seq_count[channel*14+:14] !== 14'(seq_model[channel]))
        fail($sformatf(
             "sequence count %0d: %0d, expected %0d",
             channel,
             pkt_seq_count[channel*14+:14],
             seq_model[channel]
             ));
    end
    if (seen_corrected != exp_corrected)
      fail($sformatf("%0d corrected events, expected %0d", seen_corrected, exp_corrected));
    if (seen_uncorrectable != exp_uncorrectable)
      fail($sformatf("%0d uncorrectable events, expected %0d", seen_uncorrectable, exp_uncorrectable
           ));
    if (seen_poisoned != exp_poisoned)
      fail($sformatf("%0d poisoned events, expected %0d", seen_poisoned, exp_poisoned));
    if (seen_parity != exp_parity)
      fail($sformatf("%0d parity events, expected %0d", seen_parity, exp_parity));
    if (seen_words != exp_words)
      fail($sformatf("%0d word events, expected %0d", seen_words, exp_words));
    if (seen_packets != exp_packets)
      fail($sformatf("%0d packet events, expected %0d", seen_packets, exp_packets));
    for (int fix = 0; fix < TMR_REGS; fix++) begin
      if (seen_fix[fix] != exp_fix[fix])
        fail($sformatf("TMR register %0d: %0d fixes, expected %0d", fix, seen_fix[fix], exp_fix[fix]
             ));
    end
    if (exp_corrected < 100 || exp_uncorrectable < 20 || exp_parity < 10)
      fail($sformatf(
           "too few upsets: %0d single, %0d double, %0d parity",
           exp_corrected,
           exp_uncorrectable,
           exp_parity
           ));
    if (latency_samples < 20) fail($sformatf("only %0d latency samples", latency_samples));

    $display(
        "tb_cmp_packet: %0d packets, %0d words, %0d corrected, %0d uncorrectable, %0d poisoned",
        exp_packets, exp_words, exp_corrected, exp_uncorrectable, exp_poisoned);
    if (errors == 0) begin
      $display("PASS tb_cmp_packet");
      $finish;
    end else begin
      $display("FAIL tb_cmp_packet: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
