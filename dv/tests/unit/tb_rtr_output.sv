// Unit test of the router's schedulers, outputs and ring walks against
// behavioural queues, ingest and rings
module tb;

  localparam IN = 3;
  localparam OUT = 2;
  localparam AW = 8;
  localparam RING_DEPTH = 1 << AW;
  localparam ENTRIES = 16;
  localparam RING_W = 72;
  localparam MAX_PACKETS = 8192;
  localparam MAX_LEN = 64;
  // Head seen by the scheduler to first word at the port
  localparam LATENCY_MAX = 7;
  // Presented word accepted at the end of a flush to the output opening
  localparam OPEN_DELAY_MAX = 4;
  localparam WATCHDOG_CYCLES = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  // Queue side of the schedulers
  reg [IN-1:0] que_head_valid[OUT];
  reg [IN*4-1:0] que_head_index[OUT];
  reg [IN*AW-1:0] que_head_start[OUT];
  reg [IN*9-1:0] que_head_length[OUT];
  reg [IN-1:0] que_head_poisoned[OUT];
  reg [IN-1:0] que_head_pending[OUT];
  reg [IN*12-1:0] cfg_quantum[OUT];
  wire [IN-1:0] sch_take[OUT];
  wire sch_next_valid[OUT];
  wire [1:0] sch_next_input[OUT];
  wire [3:0] sch_next_index[OUT];
  wire [AW-1:0] sch_next_start[OUT];
  wire [8:0] sch_next_length[OUT];
  wire sch_next_poisoned[OUT];
  wire [7:0] sch_tmr_fixes[OUT];

  // Outputs
  reg slot_phase = 1'b0;
  reg wrp_force = 1'b0;
  reg [OUT-1:0] cfg_out_enable = '0;
  reg [23:0] cfg_holdoff[OUT];
  reg [OUT-1:0] rout_tready = '0;
  wire [OUT-1:0] port_ready;
  wire out_next_take[OUT];
  wire [IN-1:0] out_rd_en[OUT];
  wire [AW-1:0] out_rd_addr[OUT];
  wire [IN-1:0] out_rd_candidate[OUT];
  wire [AW-1:0] out_rd_candidate_addr[OUT];
  wire [IN-1:0] out_fix_en[OUT];
  wire [AW-1:0] out_fix_addr[OUT];
  wire [RING_W-1:0] out_fix_data[OUT];
  wire [3:0] out_fix_index[OUT];
  wire [IN-1:0] out_poison_set[OUT];
  wire [3:0] out_poison_index[OUT];
  wire [IN-1:0] out_done[OUT];
  wire [3:0] out_done_index[OUT];
  wire [OUT-1:0] out_closed;
  wire [31:0] rout_tdata[OUT];
  wire [1:0] rout_tuser[OUT];
  wire [OUT-1:0] rout_tlast;
  wire [OUT-1:0] rout_tvalid;
  wire out_count_packet[OUT];
  wire out_count_word[OUT];
  wire out_count_poisoned[OUT];
  wire out_count_flush[OUT];
  wire [1:0] out_count_flushed[OUT];
  wire [7:0] out_tmr_fixes[OUT];
  wire [IN*RING_W-1:0] ring_rd_data;

  // Rings
  reg ing_wr_en[IN];
  reg [AW-1:0] ing_wr_addr[IN];
  reg [RING_W-1:0] ing_wr_data[IN];
  reg [ENTRIES-1:0] que_entry_valid[IN];
  reg [ENTRIES*AW-1:0] que_entry_start[IN];
  reg [ENTRIES*9-1:0] que_entry_length[IN];
  reg [3:0] que_release_index[IN];
  reg [IN*ENTRIES-1:0] que_entry_poisoned;
  wire ram_wr_en[IN];
  wire [AW-1:0] ram_wr_addr[IN];
  wire [RING_W-1:0] ram_wr_data[IN];
  wire ram_rd_en[IN];
  wire [AW-1:0] ram_rd_addr[IN];
  reg [RING_W-1:0] ram_rd_q[IN];
  wire [1:0] wlk_corrected[IN];
  wire wlk_poison_set[IN];
  wire [3:0] wlk_poison_index[IN];

  genvar g_o;
  genvar g_i;
  generate
    for (g_o = 0; g_o < OUT; g_o++) begin : g_out
      mlg_rtr_sched #(
          .RTR_INPUTS     (IN),
          .RTR_RING_ADDR_W(AW)
      ) u_sched (
          .clk              (clk),
          .rst_n            (rst_n),
          .que_head_valid   (que_head_valid[g_o]),
          .que_head_index   (que_head_index[g_o]),
          .que_head_start   (que_head_start[g_o]),
          .que_head_length  (que_head_length[g_o]),
          .que_head_poisoned(que_head_poisoned[g_o]),
          .que_head_pending (que_head_pending[g_o]),
          .cfg_quantum      (cfg_quantum[g_o]),
          .out_closed       (out_closed[g_o]),
          .out_next_take    (out_next_take[g_o]),
          .sch_take         (sch_take[g_o]),
          .sch_next_valid   (sch_next_valid[g_o]),
          .sch_next_input   (sch_next_input[g_o]),
          .sch_next_index   (sch_next_index[g_o]),
          .sch_next_start   (sch_next_start[g_o]),
          .sch_next_length  (sch_next_length[g_o]),
          .sch_next_poisoned(sch_next_poisoned[g_o]),
          .sch_tmr_fixes    (sch_tmr_fixes[g_o])
      );

      mlg_rtr_output #(
          .RTR_INPUTS     (IN),
          .RTR_RING_ADDR_W(AW),
          .OUTPUT_INDEX   (g_o)
      ) u_output (
          .clk                  (clk),
          .rst_n                (rst_n),
          .slot_phase           (slot_phase),
          .sch_next_valid       (sch_next_valid[g_o]),
          .sch_next_input       (sch_next_input[g_o]),
          .sch_next_index       (sch_next_index[g_o]),
          .sch_next_start       (sch_next_start[g_o]),
          .sch_next_length      (sch_next_length[g_o]),
          .sch_next_poisoned    (sch_next_poisoned[g_o]),
          .out_next_take        (out_next_take[g_o]),
          .que_entry_poisoned   (que_entry_poisoned),
          .out_rd_en            (out_rd_en[g_o]),
          .out_rd_addr          (out_rd_addr[g_o]),
          .out_rd_candidate     (out_rd_candidate[g_o]),
          .out_rd_candidate_addr(out_rd_candidate_addr[g_o]),
          .ring_rd_data         (ring_rd_data),
          .out_fix_en           (out_fix_en[g_o]),
          .out_fix_addr         (out_fix_addr[g_o]),
          .out_fix_data         (out_fix_data[g_o]),
          .out_fix_index        (out_fix_index[g_o]),
          .out_poison_set       (out_poison_set[g_o]),
          .out_poison_index     (out_poison_index[g_o]),
          .out_done             (out_done[g_o]),
          .out_done_index       (out_done_index[g_o]),
          .out_closed           (out_closed[g_o]),
          .wrp_force            (wrp_force),
          .cfg_out_enable       (cfg_out_enable[g_o]),
          .cfg_holdoff          (cfg_holdoff[g_o]),
          .rout_tdata           (rout_tdata[g_o]),
          .rout_tuser           (rout_tuser[g_o]),
          .rout_tlast           (rout_tlast[g_o]),
          .rout_tvalid          (rout_tvalid[g_o]),
          .rout_tready          (port_ready[g_o]),
          .out_count_packet     (out_count_packet[g_o]),
          .out_count_word       (out_count_word[g_o]),
          .out_count_poisoned   (out_count_poisoned[g_o]),
          .out_count_flush      (out_count_flush[g_o]),
          .out_count_flushed    (out_count_flushed[g_o]),
          .out_tmr_fixes        (out_tmr_fixes[g_o])
      );
    end

    for (g_i = 0; g_i < IN; g_i++) begin : g_ring
      mlg_rtr_walk #(
          .RTR_OUTPUTS    (OUT),
          .RTR_RING_ADDR_W(AW)
      ) u_walk (
          .clk                  (clk),
          .rst_n                (rst_n),
          .slot_phase           (slot_phase),
          .ing_wr_en            (ing_wr_en[g_i]),
          .ing_wr_addr          (ing_wr_addr[g_i]),
          .ing_wr_data          (ing_wr_data[g_i]),
          .out_rd_en            ({out_rd_en[1][g_i], out_rd_en[0][g_i]}),
          .out_rd_addr          ({out_rd_addr[1], out_rd_addr[0]}),
          .out_rd_candidate     ({out_rd_candidate[1][g_i], out_rd_candidate[0][g_i]}),
          .out_rd_candidate_addr({out_rd_candidate_addr[1], out_rd_candidate_addr[0]}),
          .out_fix_en           ({out_fix_en[1][g_i], out_fix_en[0][g_i]}),
          .out_fix_addr         ({out_fix_addr[1], out_fix_addr[0]}),
          .out_fix_data         ({out_fix_data[1], out_fix_data[0]}),
          .out_fix_index        ({out_fix_index[1], out_fix_index[0]}),
          .que_entry_valid      (que_entry_valid[g_i]),
          .que_entry_start      (que_entry_start[g_i]),
          .que_entry_length     (que_entry_length[g_i]),
          .que_release_index    (que_release_index[g_i]),
          .ram_wr_en            (ram_wr_en[g_i]),
          .ram_wr_addr          (ram_wr_addr[g_i]),
          .ram_wr_data          (ram_wr_data[g_i]),
          .ram_rd_en            (ram_rd_en[g_i]),
          .ram_rd_addr          (ram_rd_addr[g_i]),
          .ram_rd_data          (ram_rd_q[g_i]),
          .wlk_corrected        (wlk_corrected[g_i]),
          .wlk_poison_set       (wlk_poison_set[g_i]),
          .wlk_poison_index     (wlk_poison_index[g_i])
      );

      assign ring_rd_data[g_i*RING_W+:RING_W] = ram_rd_q[g_i];
    end
  endgenerate

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 30) $display("tb_rtr_output: cycle %0d: %s", cycle, reason);
  endtask

  // SECDED columns: the 8-bit values of weight 3 in increasing order, then
  // those of weight 5
  reg [7:0] column[64];

  function automatic [7:0] check_of(input [63:0] data);
    reg [7:0] check;
    check = '0;
    for (int position = 0; position < 64; position++) begin
      if (data[position]) check ^= column[position];
    end
    return check;
  endfunction

  function automatic [RING_W-1:0] encode(input [63:0] data);
    return {check_of(data), data};
  endfunction

  // Rings, and what every ring word should hold
  reg [RING_W-1:0] ring_mem[IN][RING_DEPTH];
  reg [RING_W-1:0] ring_good[IN][RING_DEPTH];
  int ring_fault[IN][RING_DEPTH];
  int ring_wb_count[IN][RING_DEPTH];

  // Packets
  int p_input[MAX_PACKETS];
  int p_length[MAX_PACKETS];
  int p_dest[MAX_PACKETS];
  reg [31:0] p_data[MAX_PACKETS][MAX_LEN];
  reg [31:0] p_flip[MAX_PACKETS][MAX_LEN];
  bit p_double[MAX_PACKETS];
  bit p_single[MAX_PACKETS];
  bit p_marked[MAX_PACKETS];
  bit p_sent[MAX_PACKETS][OUT];
  bit p_done[MAX_PACKETS][OUT];
  bit p_unsent[MAX_PACKETS][OUT];
  int p_queued[MAX_PACKETS];
  longint p_commit[MAX_PACKETS];
  int packets = 0;

  // Queue model, one per input
  bit q_valid[IN][ENTRIES];
  int q_start[IN][ENTRIES];
  int q_len[IN][ENTRIES];
  int q_dest[IN][ENTRIES];
  bit q_poison[IN][ENTRIES];
  bit q_done[IN][ENTRIES][OUT];
  bit q_taken[IN][ENTRIES][OUT];
  int q_pkt[IN][ENTRIES];
  longint q_time[IN][ENTRIES];
  int q_release[IN];
  int q_send[OUT][IN];
  int q_tail[IN];
  int q_count[IN];
  int head_delay[OUT];
  int head_lag = 1;

  // Ingest model
  int pending[IN][$];
  int ing_pkt[IN];
  int ing_entry[IN];
  int ing_word[IN];
  int ing_gap[IN];
  int ing_commit[IN];
  int ring_wp[IN];
  int ring_used[IN];
  int ingest_gap = 1;

  // Head registers between the model and the schedulers
  reg [IN-1:0] head_valid_p[OUT];
  reg [IN*4-1:0] head_index_p[OUT];
  reg [IN*AW-1:0] head_start_p[OUT];
  reg [IN*9-1:0] head_length_p[OUT];
  reg [IN-1:0] head_poisoned_p[OUT];
  reg [IN-1:0] head_pending_p[OUT];
  reg [IN-1:0] seen_valid[OUT];
  reg [IN-1:0] seen_pending[OUT];
  reg [IN*9-1:0] seen_length[OUT];
  int drr_turn[OUT];
  bit drr_active[OUT];
  int drr_deficit[OUT][IN];
  int drr_turns = 0;
  int drr_mismatches = 0;
  int drr_deficit_worst = 0;
  // Long-run shares of backlogged inputs at output 0
  bit share_on = 1'b0;
  int share_words[IN];
  // MAX_WORDS of each input while the bound and the shares are measured
  int input_max_words[IN];
  // Service bound: the cycle from which input i waits at output 0
  bit bound_on = 1'b0;
  bit bound_armed[IN];
  longint bound_from[IN];
  int bound_pkt[IN];
  int bound_worst = 0;
  int bound_samples = 0;
  int bound_max_words = 0;
  longint drr_busy_until[OUT];
  int drr_switches = 0;

  // Take checks
  int take_expect_entry[OUT];
  int take_expect_input[OUT];

  // Output monitor and hold-off model
  bit mon_open[OUT];
  bit mon_presented[OUT];
  int mon_pkt[OUT];
  int mon_word[OUT];
  int mon_last_pkt[OUT][IN];
  bit mon_stall[OUT];
  reg [31:0] mon_data[OUT];
  reg [1:0] mon_user[OUT];
  bit mon_last[OUT];
  int hold_count[OUT];
  bit tb_flushing[OUT];
  int open_wait[OUT];
  int first_cycle_list[OUT][$];
  int first_length_list[OUT][$];
  int first_packet_list[OUT][$];
  bit record_firsts = 1'b0;

  // Output o holds the last word of packet hold_pkt[o] until it is cleared
  int hold_pkt[OUT] = '{default: -1};
  generate
    for (g_o = 0; g_o < OUT; g_o++) begin : g_hold
      assign port_ready[g_o] = rout_tready[g_o] && !(hold_pkt[g_o] >= 0 && rout_tvalid[g_o] &&
                                                     rout_tlast[g_o] && mon_presented[g_o] &&
                                                     mon_pkt[g_o] == hold_pkt[g_o]);
    end
  endgenerate

  // Latency: the cycle in which a head reached an idle output's scheduler
  longint head_seen[OUT];
  bit head_armed[OUT];
  int worst_latency = 0;
  int latency_samples = 0;

  // Stimulus settings
  int ready_percent[OUT];
  // Destination mask of random packets, or 0 for a random one
  int dest_choice = 0;
  int single_percent = 0;
  int double_percent = 0;
  int min_len = 2;
  int max_len = 40;
  int disable_at[OUT];
  int disable_offset = 0;
  bit disable_armed = 1'b0;
  int force_fault = 0;
  int force_packet = -1;
  int force_pair = 1;
  int fault_addr = -1;
  int fault_ring = -1;
  longint fault_read[OUT];

  // Expected and seen counts
  int exp_packets[OUT];
  int exp_words[OUT];
  int exp_poisoned[OUT];
  int exp_flushes[OUT];
  longint flush_cycle[OUT];
  int seen_packets[OUT];
  int seen_words[OUT];
  int seen_poisoned[OUT];
  int seen_flushes[OUT];
  int seen_out_flushed[OUT];
  int que_flushed[OUT];
  int seen_corrected = 0;
  int seen_uncorrectable = 0;
  int seen_tmr_fixes = 0;
  int exp_tmr_fixes = 0;
  int single_injected = 0;
  int double_injected = 0;
  int write_backs = 0;
  bit exact_counts = 1'b1;

  function automatic bit output_idle(int o);
    return !rout_tvalid[o] && !sch_next_valid[o] && !mon_presented[o];
  endfunction

  // The queue's send pointer of output o stops at an entry destined for o
  // and not done for it, and passes over any other entry, one per cycle. The
  // head is the entry it stops at, shown to output o once old enough.
  function automatic int head_of(int o, int i, bit delayed);
    int e;
    if (q_send[o][i] >= q_count[i]) return -1;
    e = (q_release[i] + q_send[o][i]) % ENTRIES;
    if (!q_valid[i][e] || !q_dest[i][e][o] || q_done[i][e][o] || q_taken[i][e][o]) return -1;
    if (delayed && cycle < q_time[i][e] + head_delay[o]) return -1;
    return e;
  endfunction

  // A packet for output o at or after its send pointer
  function automatic bit pending_of(int o, int i);
    for (int k = q_send[o][i]; k < q_count[i]; k++) begin
      int e;
      e = (q_release[i] + k) % ENTRIES;
      if (q_valid[i][e] && q_dest[i][e][o] && !q_done[i][e][o] && !q_taken[i][e][o]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every input still has packets to queue, so its queue stays full
  function automatic bit backlogged();
    for (int i = 0; i < IN; i++) begin
      if (pending[i].size() == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The oldest packet of input i that waits for output o and is not taken
  function automatic int waiting_packet(int o, int i);
    for (int k = q_send[o][i]; k < q_count[i]; k++) begin
      int e;
      e = (q_release[i] + k) % ENTRIES;
      if (q_valid[i][e] && q_dest[i][e][o] && !q_done[i][e][o] && !q_taken[i][e][o])
        return q_pkt[i][e];
    end
    return -1;
  endfunction

  // Service bound of input i at output 0 with the output always ready: the
  // choice pipeline, four packets already taken and one turn of every other
  // input, with the idle cycle of each odd packet. A turn can send the
  // quantum and what the input kept from its last turn.
  function automatic int service_bound(int i);
    int limit;
    limit = 7 + 4 * (bound_max_words + bound_max_words % 2);
    for (int j = 0; j < IN; j++) begin
      int most;
      most = int'(cfg_quantum[0][12*j+:12]) + bound_max_words - 1;
      if (j != i) limit += most + most / 3;
    end
    return limit;
  endfunction

  // Deficit round robin, as specified, against the heads that the scheduler
  // saw in the cycle before its take. The turn has ended by the time another
  // input takes.
  task automatic check_turn(input int o, input int i, input int length);
    int quantum;
    int grant;
    quantum = cfg_quantum[o][12*i+:12];
    if (drr_active[o] && i == drr_turn[o] && drr_deficit[o][i] >= length) begin
      drr_deficit[o][i] -= length;
    end else begin
      if (drr_active[o])
        fail($sformatf(
             "output %0d: turn of input %0d ended with a head that fits or a packet pending",
             o,
             drr_turn[o]
             ));
      for (int step = 1; step < IN; step++) begin
        int k;
        k = (drr_turn[o] + step) % IN;
        if (k == i) break;
        if (seen_valid[o][k] || seen_pending[o][k])
          fail($sformatf("output %0d: input %0d skipped from input %0d to %0d", o, k, drr_turn[o], i
               ));
      end
      grant = drr_deficit[o][i] + quantum;
      drr_turn[o] = i;
      drr_active[o] = 1'b1;
      drr_deficit[o][i] = grant >= length ? grant - length : 0;
      drr_switches++;
    end
    drr_turns++;
  endtask

  // The scheduler is free to choose once its choice is empty, the output
  // open and a cycle has passed since its last take or closed cycle. Then
  // the turn ends unless the turn input's head fits its deficit or a packet
  // of that input is pending without a head yet. A turn that ends with a
  // packet waiting keeps its deficit, and one with nothing waiting drops it.
  task automatic end_turn(input int o);
    int t;
    bit shown;
    bit waiting;
    bit fits;
    t = drr_turn[o];
    shown = seen_valid[o][t];
    waiting = shown || seen_pending[o][t];
    fits = shown && drr_deficit[o][t] >= int'(seen_length[o][9*t+:9]);
    if (!drr_active[o] || fits || (waiting && !shown)) return;
    drr_active[o] = 1'b0;
    if (!waiting) begin
      drr_deficit[o][t] = 0;
    end else if (bound_on && o == 0 && !bound_armed[t]) begin
      bound_armed[t] = 1'b1;
      bound_from[t]  = cycle;
      bound_pkt[t]   = waiting_packet(o, t);
    end
  endtask

  // Every input's deficit in the scheduler against the one specified
  task automatic compare_deficits();
    for (int i = 0; i < IN; i++) begin
      int held;
      held = int'(g_out[0].u_sched.sch_deficit_q[13*i+:13]);
      if (held != drr_deficit[0][i]) begin
        drr_mismatches++;
        fail($sformatf(
             "output 0: input %0d holds a deficit of %0d, expected %0d", i, held, drr_deficit[0][i]
             ));
      end
      held = int'(g_out[1].u_sched.sch_deficit_q[13*i+:13]);
      if (held != drr_deficit[1][i]) begin
        drr_mismatches++;
        fail($sformatf(
             "output 1: input %0d holds a deficit of %0d, expected %0d", i, held, drr_deficit[1][i]
             ));
      end
      if (bound_on || share_on) begin
        int most;
        most = int'(cfg_quantum[0][12*i+:12]) + input_max_words[i] - 1;
        if (drr_deficit[0][i] > drr_deficit_worst) drr_deficit_worst = drr_deficit[0][i];
        if (drr_deficit[0][i] > most)
          fail($sformatf("output 0: input %0d deficit %0d above %0d", i, drr_deficit[0][i], most));
      end
    end
  endtask

  task automatic new_packet(input int i, input int length, input int dest);
    int p;
    p = packets++;
    p_input[p] = i;
    p_length[p] = length;
    p_dest[p] = dest;
    p_double[p] = 1'b0;
    p_single[p] = 1'b0;
    p_marked[p] = 1'b0;
    for (int k = 0; k < length; k++) begin
      p_data[p][k] = $urandom;
      p_flip[p][k] = '0;
    end
    p_data[p][0] = {8'hA5, 4'(i), 20'(p)};
    for (int o = 0; o < OUT; o++) begin
      p_sent[p][o]   = 1'b0;
      p_done[p][o]   = 1'b0;
      p_unsent[p][o] = 1'b0;
    end
    pending[i].push_back(p);
  endtask

  // Faults in one ring word of a packet, chosen when its entry is written
  task automatic inject(input int i, input int p, input int start, input bit two);
    int pairs;
    int pair;
    int first_bit;
    int second_bit;
    int addr;
    pairs = (p_length[p] + 1) / 2;
    // A double error stays out of word 0, which names the packet
    if (two && pairs < 2) return;
    pair = two ? $urandom_range(1, pairs - 1) : $urandom_range(0, pairs - 1);
    addr = (start + pair) % RING_DEPTH;
    first_bit = $urandom_range(0, RING_W - 1);
    ring_mem[i][addr][first_bit] = ~ring_mem[i][addr][first_bit];
    if (two) begin
      do second_bit = $urandom_range(0, RING_W - 1); while (second_bit == first_bit);
      ring_mem[i][addr][second_bit] = ~ring_mem[i][addr][second_bit];
      for (int b = 0; b < 64; b++) begin
        if ((b == first_bit || b == second_bit) && 2 * pair + b / 32 < p_length[p])
          p_flip[p][2*pair+b/32][b%32] = 1'b1;
      end
      p_double[p] = 1'b1;
      double_injected++;
    end else begin
      p_single[p] = 1'b1;
      single_injected++;
    end
    ring_fault[i][addr] = p;
  endtask

  task automatic inject_at(input int i, input int p, input int start, input int pair,
                           input bit two);
    int addr;
    int first_bit;
    int second_bit;
    addr = (start + pair) % RING_DEPTH;
    first_bit = $urandom_range(0, 63);
    ring_mem[i][addr][first_bit] = ~ring_mem[i][addr][first_bit];
    if (two) begin
      do second_bit = $urandom_range(0, 63); while (second_bit == first_bit);
      ring_mem[i][addr][second_bit] = ~ring_mem[i][addr][second_bit];
      p_flip[p][2*pair+first_bit/32][first_bit%32] = 1'b1;
      p_flip[p][2*pair+second_bit/32][second_bit%32] = 1'b1;
      p_double[p] = 1'b1;
      double_injected++;
    end else begin
      p_single[p] = 1'b1;
      single_injected++;
    end
    fault_ring = i;
    fault_addr = addr;
    for (int o = 0; o < OUT; o++) fault_read[o] = -1;
  endtask

  // Rings: port A write and port B read, read data held until the next read
  always @(posedge clk) begin
    for (int i = 0; i < IN; i++) begin
      if (ram_wr_en[i]) ring_mem[i][ram_wr_addr[i]] <= ram_wr_data[i];
      if (ram_rd_en[i]) ram_rd_q[i] <= ring_mem[i][ram_rd_addr[i]];
    end
  end

  // One process runs every model at the rising edge, from the values before it
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IN; i++) ing_wr_en[i] <= 1'b0;
      slot_phase <= 1'b0;
    end else begin
      cycle++;
      slot_phase <= ~slot_phase;

      // Ring ports
      for (int o = 0; o < OUT; o++) begin
        if (fault_ring >= 0 && out_rd_en[o][fault_ring] && out_rd_addr[o] == fault_addr &&
            fault_read[o] < 0)
          fault_read[o] = cycle;
      end
      for (int i = 0; i < IN; i++) begin
        for (int o = 0; o < OUT; o++) begin
          if (out_rd_en[o][i] && slot_phase != o[0])
            fail($sformatf("output %0d read out of its phase", o));
        end
        if (ram_wr_en[i] && ram_rd_en[i] && ram_wr_addr[i] == ram_rd_addr[i])
          fail($sformatf("ring %0d written and read at %0d in one cycle", i, ram_wr_addr[i]));
        if (ing_wr_en[i] && (!ram_wr_en[i] || ram_wr_addr[i] != ing_wr_addr[i] ||
                             ram_wr_data[i] != ing_wr_data[i]))
          fail($sformatf("ring %0d: the ingest write did not win", i));
        if (ram_wr_en[i] && !ing_wr_en[i]) begin
          write_backs++;
          ring_wb_count[i][ram_wr_addr[i]]++;
          if (ram_wr_data[i] !== ring_good[i][ram_wr_addr[i]])
            fail($sformatf("ring %0d: write-back of a wrong word at %0d", i, ram_wr_addr[i]));
        end
        if (ing_wr_en[i]) begin
          ring_good[i][ing_wr_addr[i]] = ing_wr_data[i];
          ring_wb_count[i][ing_wr_addr[i]] = 0;
          ring_fault[i][ing_wr_addr[i]] = -1;
        end
        seen_corrected += int'(wlk_corrected[i]);
      end

      // Scheduler choices against the entries taken a cycle before
      for (int o = 0; o < OUT; o++) begin
        if (take_expect_entry[o] >= 0) begin
          if (!sch_next_valid[o] || sch_next_index[o] != take_expect_entry[o] ||
              sch_next_input[o] != take_expect_input[o])
            fail($sformatf(
                 "output %0d chose entry %0d of input %0d, the queue gave %0d of %0d",
                 o,
                 sch_next_index[o],
                 sch_next_input[o],
                 take_expect_entry[o],
                 take_expect_input[o]
                 ));
        end
        take_expect_entry[o] = -1;
      end

      // Turn ends in the cycle the scheduler was free to choose
      compare_deficits();
      for (int o = 0; o < OUT; o++) begin
        if (!sch_next_valid[o] && !out_closed[o] && cycle > drr_busy_until[o]) end_turn(o);
        if (|sch_take[o] || out_closed[o]) drr_busy_until[o] = cycle + 1;
      end

      // Takes
      for (int o = 0; o < OUT; o++) begin
        if ($countones(sch_take[o]) > 1) fail("two takes in one cycle");
        for (int i = 0; i < IN; i++) begin
          if (sch_take[o][i]) begin
            int e;
            e = head_of(o, i, 1'b1);
            if (out_closed[o]) fail($sformatf("output %0d took while closed", o));
            if (e < 0) fail($sformatf("output %0d took from input %0d without a head", o, i));
            else begin
              q_taken[i][e][o] = 1'b1;
              q_send[o][i]++;
              take_expect_entry[o] = e;
              take_expect_input[o] = i;
              check_turn(o, i, q_len[i][e]);
            end
          end
        end
      end

      // Done bits, poison and counters
      for (int o = 0; o < OUT; o++) begin
        for (int i = 0; i < IN; i++) begin
          if (out_done[o][i]) begin
            int e;
            int p;
            e = out_done_index[o];
            p = q_pkt[i][e];
            if (!q_valid[i][e] || !q_taken[i][e][o] || q_done[i][e][o])
              fail($sformatf(
                   "output %0d: done for entry %0d of input %0d that it does not hold", o, e, i));
            else begin
              q_done[i][e][o] = 1'b1;
              p_done[p][o] = 1'b1;
              if (!p_sent[p][o]) p_unsent[p][o] = 1'b1;
            end
          end
          if (out_poison_set[o][i]) begin
            int e;
            e = out_poison_index[o];
            if (!q_valid[i][e]) fail("poison for an entry that is not valid");
            if (!q_poison[i][e]) seen_uncorrectable++;
            q_poison[i][e] = 1'b1;
          end
        end
        seen_packets[o] += int'(out_count_packet[o]);
        seen_words[o] += int'(out_count_word[o]);
        seen_poisoned[o] += int'(out_count_poisoned[o]);
        seen_flushes[o] += int'(out_count_flush[o]);
        seen_out_flushed[o] += int'(out_count_flushed[o]);
        seen_tmr_fixes += int'(out_tmr_fixes[o]) + int'(sch_tmr_fixes[o]);
      end
      for (int i = 0; i < IN; i++) begin
        if (wlk_poison_set[i]) begin
          int e;
          e = wlk_poison_index[i];
          if (!q_valid[i][e]) fail("walk poison for an entry that is not valid");
          if (!q_poison[i][e]) seen_uncorrectable++;
          q_poison[i][e] = 1'b1;
        end
      end

      // Send pointers: one step per cycle over entries not waiting for the
      // output, and over every entry while it is closed
      for (int o = 0; o < OUT; o++) begin
        for (int i = 0; i < IN; i++) begin
          if (!sch_take[o][i] && q_send[o][i] < q_count[i]) begin
            int e;
            e = (q_release[i] + q_send[o][i]) % ENTRIES;
            if (q_valid[i][e]) begin
              if (out_closed[o]) begin
                if (q_dest[i][e][o] && !q_done[i][e][o] && !q_taken[i][e][o]) begin
                  q_taken[i][e][o] = 1'b1;
                  q_done[i][e][o] = 1'b1;
                  p_done[q_pkt[i][e]][o] = 1'b1;
                  p_unsent[q_pkt[i][e]][o] = 1'b1;
                  que_flushed[o]++;
                end
                q_send[o][i]++;
              end else if (!q_dest[i][e][o] || q_done[i][e][o] || q_taken[i][e][o]) begin
                q_send[o][i]++;
              end
            end
          end
        end
      end

      // Output ports
      for (int o = 0; o < OUT; o++) begin
        // Closed from the flush until the held word is accepted, then open
        // within a few cycles
        if (tb_flushing[o] && !out_closed[o]) fail($sformatf("output %0d open while flushing", o));
        if (!tb_flushing[o] && cfg_out_enable[o] && out_closed[o]) begin
          open_wait[o]++;
          if (open_wait[o] > OPEN_DELAY_MAX) fail($sformatf("output %0d stays closed", o));
        end else open_wait[o] = 0;

        // Held words
        if (mon_stall[o]) begin
          if (!rout_tvalid[o]) fail($sformatf("output %0d: tvalid fell while stalled", o));
          if (rout_tdata[o] !== mon_data[o] || rout_tuser[o] !== mon_user[o] ||
              rout_tlast[o] !== mon_last[o])
            fail($sformatf("output %0d: presented word changed while stalled", o));
        end
        if (mon_presented[o] && !rout_tvalid[o] && !tb_flushing[o])
          fail($sformatf("output %0d: tvalid fell inside a packet", o));

        if (rout_tvalid[o] && !mon_presented[o]) begin
          int p;
          if (!rout_tuser[o][0])
            fail($sformatf("output %0d: a packet began without its start flag", o));
          p = rout_tdata[o][19:0];
          if (rout_tdata[o][31:24] != 8'hA5 || p >= packets) begin
            fail($sformatf("output %0d: unknown first word %h", o, rout_tdata[o]));
            p = 0;
          end
          if (head_armed[o]) begin
            int latency;
            latency = int'(cycle - head_seen[o]);
            latency_samples++;
            if (latency > worst_latency) worst_latency = latency;
            if (latency > LATENCY_MAX)
              fail($sformatf("output %0d: first word %0d cycles after its head", o, latency));
            head_armed[o] = 1'b0;
          end
          if (record_firsts) begin
            first_cycle_list[o].push_back(int'(cycle));
            first_length_list[o].push_back(p_length[p]);
            first_packet_list[o].push_back(p);
          end
          if (!p_dest[p][o]) fail($sformatf("output %0d: packet %0d is not for it", o, p));
          if (p <= mon_last_pkt[o][p_input[p]])
            fail($sformatf("output %0d: packet %0d of input %0d out of order", o, p, p_input[p]));
          mon_last_pkt[o][p_input[p]] = p;
          if (o == 0 && bound_armed[p_input[p]] && bound_pkt[p_input[p]] == p) begin
            int wait_cycles;
            int limit;
            wait_cycles = int'(cycle - bound_from[p_input[p]]);
            limit = service_bound(p_input[p]);
            bound_samples++;
            if (wait_cycles > bound_worst) bound_worst = wait_cycles;
            if (wait_cycles > limit)
              fail($sformatf(
                   "input %0d waited %0d cycles at output 0, bound %0d",
                   p_input[p],
                   wait_cycles,
                   limit
                   ));
            bound_armed[p_input[p]] = 1'b0;
          end
          mon_pkt[o] = p;
          mon_word[o] = 0;
          mon_presented[o] = 1'b1;
        end

        if (rout_tvalid[o] && port_ready[o]) begin
          int p;
          int k;
          p = mon_pkt[o];
          k = mon_word[o];
          exp_words[o]++;
          if (share_on && o == 0 && backlogged()) share_words[p_input[p]]++;
          if (rout_tdata[o] !== (p_data[p][k] ^ p_flip[p][k]))
            fail($sformatf(
                 "output %0d: packet %0d word %0d is %h, expected %h",
                 o,
                 p,
                 k,
                 rout_tdata[o],
                 p_data[p][k] ^ p_flip[p][k]
                 ));
          if (rout_tuser[o][0] !== (k == 0))
            fail($sformatf("output %0d: start flag on word %0d", o, k));
          if (rout_tlast[o] !== (k == p_length[p] - 1))
            fail($sformatf(
                 "output %0d: tlast %0b on word %0d of %0d", o, rout_tlast[o], k, p_length[p]));
          if (rout_tuser[o][1] !== (rout_tlast[o] && (p_double[p] || p_marked[p])))
            fail($sformatf(
                 "output %0d: poison %0b on word %0d of packet %0d", o, rout_tuser[o][1], k, p));
          mon_word[o]++;
          // A packet whose last word is at the port when the flush starts is
          // not cut, and counts as sent
          if (rout_tlast[o]) begin
            mon_presented[o] = 1'b0;
            p_sent[p][o] = 1'b1;
            exp_packets[o]++;
            if (p_double[p] || p_marked[p]) exp_poisoned[o]++;
          end
          if (tb_flushing[o]) begin
            mon_presented[o] = 1'b0;
            tb_flushing[o] = 1'b0;
            open_wait[o] = 0;
          end
        end

        // Hold-off count and flush, as specified
        if (rout_tvalid[o] && !port_ready[o]) begin
          if (!wrp_force && !tb_flushing[o]) hold_count[o]++;
          if (!tb_flushing[o] && cfg_holdoff[o] != 0 && hold_count[o] >= cfg_holdoff[o]) begin
            tb_flushing[o] = 1'b1;
            exp_flushes[o]++;
            flush_cycle[o] = cycle;
          end
        end else begin
          hold_count[o] = 0;
        end

        mon_stall[o] = rout_tvalid[o] && !port_ready[o];
        mon_data[o]  = rout_tdata[o];
        mon_user[o]  = rout_tuser[o];
        mon_last[o]  = rout_tlast[o];
      end

      // Ingest: one ring word every ingest_gap + 1 cycles, the entry written
      // two cycles after the last one
      for (int i = 0; i < IN; i++) begin
        ing_wr_en[i] <= 1'b0;
        if (ing_commit[i] > 0) begin
          ing_commit[i]--;
          if (ing_commit[i] == 0) begin
            int e;
            int p;
            e = ing_entry[i];
            p = ing_pkt[i];
            q_valid[i][e] = 1'b1;
            q_time[i][e] = cycle;
            p_commit[p] = cycle;
            for (int o = 0; o < OUT; o++) begin
              q_taken[i][e][o] = !p_dest[p][o] || out_closed[o];
              q_done[i][e][o]  = !p_dest[p][o] || out_closed[o];
              if (p_dest[p][o] && out_closed[o]) begin
                p_done[p][o]   = 1'b1;
                p_unsent[p][o] = 1'b1;
                que_flushed[o]++;
              end
            end
            if (bound_on && p_dest[p][0] && !bound_armed[i] && !pending_of(
                    0, i
                ) && drr_turn[0] != i) begin
              bound_armed[i] = 1'b1;
              bound_from[i]  = cycle;
              bound_pkt[i]   = p;
            end
            if (force_fault > 0 && p == force_packet) begin
              inject_at(i, p, q_start[i][e], force_pair, force_fault == 2);
              force_fault = 0;
            end else if ($urandom_range(1, 100) <= double_percent)
              inject(i, p, q_start[i][e], 1'b1);
            else if ($urandom_range(1, 100) <= single_percent) inject(i, p, q_start[i][e], 1'b0);
            ing_pkt[i] = -1;
          end
        end else if (ing_pkt[i] < 0) begin
          if (pending[i].size() > 0 && q_count[i] < ENTRIES) begin
            int p;
            int pairs;
            p = pending[i][0];
            pairs = (p_length[p] + 1) / 2;
            if (ring_used[i] + pairs <= RING_DEPTH) begin
              void'(pending[i].pop_front());
              ing_pkt[i] = p;
              ing_entry[i] = q_tail[i];
              q_tail[i] = (q_tail[i] + 1) % ENTRIES;
              q_count[i]++;
              q_valid[i][ing_entry[i]] = 1'b0;
              q_start[i][ing_entry[i]] = ring_wp[i];
              q_len[i][ing_entry[i]] = p_length[p];
              q_dest[i][ing_entry[i]] = p_dest[p];
              q_poison[i][ing_entry[i]] = 1'b0;
              q_pkt[i][ing_entry[i]] = p;
              p_queued[p] = 1;
              ring_used[i] += pairs;
              ing_word[i] = 0;
              ing_gap[i]  = 0;
            end
          end
        end
        if (ing_pkt[i] >= 0 && ing_commit[i] == 0) begin
          if (ing_gap[i] > 0) ing_gap[i]--;
          else begin
            int p;
            reg [63:0] pair;
            p = ing_pkt[i];
            pair[31:0] = p_data[p][2*ing_word[i]];
            pair[63:32] = (2 * ing_word[i] + 1 < p_length[p]) ? p_data[p][2*ing_word[i]+1] : 32'd0;
            ing_wr_en[i]   <= 1'b1;
            ing_wr_addr[i] <= AW'(ring_wp[i]);
            ing_wr_data[i] <= encode(pair);
            ring_wp[i] = (ring_wp[i] + 1) % RING_DEPTH;
            ing_word[i]++;
            // A fast input writes two ring words in every three cycles
            ing_gap[i] = ingest_gap > 0 ? ingest_gap : ing_word[i] % 2 == 0 ? 1 : 0;
            if (2 * ing_word[i] >= p_length[p]) begin
              ing_commit[i] = 2;
              // The disable test counts from the edge of the last ring word
              if (disable_armed) begin
                disable_at[1] = int'(cycle) + 4 + disable_offset;
                disable_armed = 1'b0;
              end
            end
          end
        end
      end

      // Release: the oldest valid entry with every done bit set
      for (int i = 0; i < IN; i++) begin
        if (q_count[i] > 0 && q_valid[i][q_release[i]]) begin
          int e;
          bit all_done;
          e = q_release[i];
          all_done = 1'b1;
          for (int o = 0; o < OUT; o++) all_done &= q_done[i][e][o] && q_send[o][i] > 0;
          if (all_done) begin
            for (int o = 0; o < OUT; o++) q_send[o][i]--;
            for (int a = 0; a < (q_len[i][e] + 1) / 2; a++) begin
              int addr;
              addr = (q_start[i][e] + a) % RING_DEPTH;
              ring_fault[i][addr] = -1;
            end
            q_valid[i][e] = 1'b0;
            q_release[i]  = (q_release[i] + 1) % ENTRIES;
            q_count[i]--;
            ring_used[i] -= (q_len[i][e] + 1) / 2;
          end
        end
      end

      // Heads and walk view, through head_lag register stages
      for (int o = 0; o < OUT; o++) begin
        reg [IN-1:0] valid_now;
        reg [IN*4-1:0] index_now;
        reg [IN*AW-1:0] start_now;
        reg [IN*9-1:0] length_now;
        reg [IN-1:0] poisoned_now;
        reg [IN-1:0] pending_now;
        for (int i = 0; i < IN; i++) begin
          int e;
          pending_now[i] = pending_of(o, i);
          e = head_of(o, i, 1'b1);
          valid_now[i] = e >= 0;
          if (e < 0) e = 0;
          index_now[4*i+:4] = 4'(e);
          start_now[AW*i+:AW] = AW'(q_start[i][e]);
          length_now[9*i+:9] = 9'(q_len[i][e]);
          poisoned_now[i] = q_poison[i][e];
        end
        head_valid_p[o] <= valid_now;
        head_index_p[o] <= index_now;
        head_start_p[o] <= start_now;
        head_length_p[o] <= length_now;
        head_poisoned_p[o] <= poisoned_now;
        head_pending_p[o] <= pending_now;
        seen_valid[o]   = que_head_valid[o];
        seen_pending[o] = que_head_pending[o];
        seen_length[o]  = que_head_length[o];
        if (head_lag == 1) begin
          que_head_pending[o] <= pending_now;
          que_head_valid[o] <= valid_now;
          que_head_index[o] <= index_now;
          que_head_start[o] <= start_now;
          que_head_length[o] <= length_now;
          que_head_poisoned[o] <= poisoned_now;
        end else begin
          que_head_valid[o] <= head_valid_p[o];
          que_head_index[o] <= head_index_p[o];
          que_head_start[o] <= head_start_p[o];
          que_head_length[o] <= head_length_p[o];
          que_head_poisoned[o] <= head_poisoned_p[o];
          que_head_pending[o] <= head_pending_p[o];
        end

        // A head reaching an idle scheduler arms the latency check
        if (que_head_valid[o] != 0 && !head_armed[o] && output_idle(
                o
            ) && !out_closed[o] && rout_tready[o] && $countones(
                que_head_valid[o]
            ) == 1 && cfg_out_enable[o]) begin
          head_armed[o] = 1'b1;
          head_seen[o]  = cycle;
        end
        if (!rout_tready[o] || out_closed[o]) head_armed[o] = 1'b0;
      end
      for (int i = 0; i < IN; i++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          que_entry_valid[i][e] <= q_valid[i][e];
          que_entry_start[i][AW*e+:AW] <= AW'(q_start[i][e]);
          que_entry_length[i][9*e+:9] <= 9'(q_len[i][e]);
        end
        que_release_index[i] <= 4'(q_release[i]);
        for (int e = 0; e < ENTRIES; e++) que_entry_poisoned[ENTRIES*i+e] <= q_poison[i][e];
      end

      // Backpressure and scheduled disables
      for (int o = 0; o < OUT; o++) begin
        rout_tready[o] <= $urandom_range(1, 100) <= ready_percent[o];
        if (disable_at[o] > 0 && cycle == longint'(disable_at[o])) begin
          cfg_out_enable[o] <= 1'b0;
          disable_at[o] = 0;
        end
      end

      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $display("FAIL tb_rtr_output: %0d errors", errors);
        $fatal(1);
      end
    end
  end

  // Head seen by the scheduler: the model value from one cycle before
  task automatic run_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_quiet();
    for (int i = 0; i < IN; i++) begin
      if (pending[i].size() > 0 || q_count[i] > 0 || ing_pkt[i] >= 0) return 1'b0;
    end
    for (int o = 0; o < OUT; o++) begin
      if (rout_tvalid[o] || sch_next_valid[o]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while (!all_quiet() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_quiet()) fail("traffic did not drain");
    run_cycles(20);
  endtask

  task automatic random_packets(input int count);
    for (int n = 0; n < count; n++) begin
      int dest;
      dest = dest_choice == 0 ? $urandom_range(1, 3) : dest_choice;
      new_packet($urandom_range(0, IN - 1), $urandom_range(min_len, max_len), dest);
    end
  endtask

  // One bit of one copy of output 0's port register
  task automatic flip_copy(input int copy, input int position);
    @(negedge clk);
    case (copy)
      0:
      g_out[0].u_output.u_port.u_copy0.copy_q_r[position] = ~g_out[0].u_output.u_port.u_copy0.copy_q_r[position];
      1:
      g_out[0].u_output.u_port.u_copy1.copy_q_r[position] = ~g_out[0].u_output.u_port.u_copy1.copy_q_r[position];
      default:
      g_out[0].u_output.u_port.u_copy2.copy_q_r[position] = ~g_out[0].u_output.u_port.u_copy2.copy_q_r[position];
    endcase
  endtask

  // Accounting of every packet for every output
  task automatic account();
    for (int p = 0; p < packets; p++) begin
      for (int o = 0; o < OUT; o++) begin
        if (p_dest[p][o]) begin
          if (!p_done[p][o]) fail($sformatf("packet %0d never done for output %0d", p, o));
          if (!p_sent[p][o] && !p_unsent[p][o])
            fail($sformatf("packet %0d neither sent nor released on output %0d", p, o));
        end
      end
    end
    for (int o = 0; o < OUT; o++) begin
      int queued;
      queued = 0;
      for (int p = 0; p < packets; p++) queued += p_dest[p][o];
      if (seen_packets[o] != exp_packets[o])
        fail($sformatf(
             "output %0d: %0d packets counted, expected %0d", o, seen_packets[o], exp_packets[o]));
      if (seen_words[o] != exp_words[o])
        fail($sformatf("output %0d: %0d words counted, expected %0d", o, seen_words[o], exp_words[o]
             ));
      if (seen_poisoned[o] != exp_poisoned[o])
        fail($sformatf(
             "output %0d: %0d poisoned counted, expected %0d", o, seen_poisoned[o], exp_poisoned[o]
             ));
      if (seen_flushes[o] != exp_flushes[o])
        fail($sformatf(
             "output %0d: %0d flushes counted, expected %0d", o, seen_flushes[o], exp_flushes[o]));
      if (seen_packets[o] + seen_out_flushed[o] + que_flushed[o] != queued)
        fail($sformatf(
             "output %0d: %0d sent and %0d plus %0d flushed of %0d queued",
             o,
             seen_packets[o],
             seen_out_flushed[o],
             que_flushed[o],
             queued
             ));
    end
  endtask

  // Gaps between first words of back-to-back packets. A packet whose entry
  // was written at least six cycles before the previous packet's first word
  // was waiting, and then the gap is exact. After a stall the buffer holds
  // words that can fill the idle cycle of an odd packet, so there we check
  // each gap against L and the time since the run began against the sum.
  task automatic check_rates(input int o, input bit exact);
    int checked;
    int budget;
    checked = 0;
    budget  = 0;
    for (int n = 0; n + 1 < first_cycle_list[o].size(); n++) begin
      int length;
      int gap;
      int next;
      length = first_length_list[o][n];
      gap = first_cycle_list[o][n+1] - first_cycle_list[o][n];
      next = first_packet_list[o][n+1];
      budget += length + length % 2;
      if (gap < length)
        fail($sformatf(
             "output %0d: %0d-word packet at %0d took only %0d cycles",
             o,
             length,
             first_cycle_list[o][n],
             gap
             ));
      if (p_commit[next] + 6 <= longint'(first_cycle_list[o][n])) begin
        if (exact && gap != length + length % 2)
          fail($sformatf(
               "output %0d: %0d-word packet at %0d took %0d cycles",
               o,
               length,
               first_cycle_list[o][n],
               gap
               ));
        if (!exact && first_cycle_list[o][n+1] - first_cycle_list[o][0] > budget)
          fail($sformatf(
               "output %0d: %0d packets from %0d took %0d cycles, more than %0d",
               o,
               n + 1,
               first_cycle_list[o][0],
               first_cycle_list[o][n+1] - first_cycle_list[o][0],
               budget
               ));
        checked++;
      end else if (!exact) begin
        break;
      end
    end
    if (checked < 20) fail($sformatf("output %0d: only %0d rate samples", o, checked));
    first_cycle_list[o].delete();
    first_length_list[o].delete();
    first_packet_list[o].delete();
  endtask

  initial begin
    int found;
    int base_corrected;
    int base_writes;
    int base_uncorrectable;
    int base_fixes;

    // Columns of the ring code
    found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value) == weight && found < 64) column[found++] = 8'(value);
      end
    end

    for (int o = 0; o < OUT; o++) begin
      cfg_holdoff[o] = 0;
      cfg_quantum[o] = {IN{12'd64}};
      head_delay[o] = 0;
      ready_percent[o] = 100;
      take_expect_entry[o] = -1;
      disable_at[o] = 0;
      mon_open[o] = 1'b0;
      mon_presented[o] = 1'b0;
      mon_stall[o] = 1'b0;
      tb_flushing[o] = 1'b0;
      hold_count[o] = 0;
      open_wait[o] = 0;
      head_armed[o] = 1'b0;
      exp_packets[o] = 0;
      exp_words[o] = 0;
      exp_poisoned[o] = 0;
      exp_flushes[o] = 0;
      seen_packets[o] = 0;
      seen_words[o] = 0;
      seen_poisoned[o] = 0;
      seen_flushes[o] = 0;
      seen_out_flushed[o] = 0;
      que_flushed[o] = 0;
      que_head_valid[o] = '0;
      que_head_index[o] = '0;
      que_head_start[o] = '0;
      que_head_length[o] = '0;
      que_head_poisoned[o] = '0;
      head_valid_p[o] = '0;
      for (int i = 0; i < IN; i++) begin
        mon_last_pkt[o][i] = -1;
        q_send[o][i] = 0;
      end
      drr_turn[o] = IN - 1;
      drr_active[o] = 1'b0;
      drr_busy_until[o] = 0;
      for (int i = 0; i < IN; i++) begin
        bound_armed[i] = 1'b0;
        drr_deficit[o][i] = 0;
      end
      que_head_pending[o] = '0;
      head_pending_p[o] = '0;
      seen_valid[o] = '0;
      seen_pending[o] = '0;
      seen_length[o] = '0;
    end
    for (int i = 0; i < IN; i++) begin
      q_release[i] = 0;
      q_tail[i] = 0;
      q_count[i] = 0;
      ing_pkt[i] = -1;
      ing_commit[i] = 0;
      ring_wp[i] = $urandom_range(0, RING_DEPTH - 1);
      ring_used[i] = 0;
      que_entry_valid[i] = '0;
      que_entry_start[i] = '0;
      que_entry_length[i] = '0;
      que_release_index[i] = '0;
      for (int e = 0; e < ENTRIES; e++) q_valid[i][e] = 1'b0;
      for (int a = 0; a < RING_DEPTH; a++) begin
        ring_fault[i][a] = -1;
        ring_wb_count[i][a] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    cfg_out_enable = '1;

    // First-word latency, one packet at a time
    for (int n = 0; n < 60; n++) begin
      new_packet($urandom_range(0, IN - 1), $urandom_range(2, 20), $urandom_range(1, 3));
      drain(2000);
      run_cycles($urandom_range(0, 3));
    end
    if (latency_samples < 60) fail($sformatf("only %0d latency samples", latency_samples));
    $display("tb_rtr_output: worst first-word latency %0d cycles over %0d packets", worst_latency,
             latency_samples);

    // Rates with the outputs always ready: three inputs fill the queues
    // faster than an output empties them. Every packet goes to both outputs,
    // so that no queue passes over an entry between two packets.
    dest_choice = 3;
    ingest_gap  = 0;
    for (int round = 0; round < 3; round++) begin
      min_len = round == 0 ? 4 : 2;
      max_len = round == 2 ? 5 : 24;
      record_firsts = 1'b1;
      random_packets(90);
      drain(8000);
      record_firsts = 1'b0;
      check_rates(0, 1'b1);
      check_rates(1, 1'b1);
    end
    ingest_gap = 1;

    // Rates after a stall: queues filled behind stalled outputs, then released
    ready_percent[0] = 0;
    ready_percent[1] = 0;
    min_len = 2;
    max_len = 24;
    dest_choice = 0;
    random_packets(48);
    run_cycles(700);
    record_firsts = 1'b1;
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    drain(5000);
    record_firsts = 1'b0;
    check_rates(0, 1'b0);
    check_rates(1, 1'b0);

    // Random traffic with backpressure and upsets
    min_len = 2;
    max_len = 40;
    ready_percent[0] = 85;
    ready_percent[1] = 70;
    single_percent = 20;
    double_percent = 5;
    for (int o = 0; o < OUT; o++) begin
      for (int i = 0; i < IN; i++) cfg_quantum[o][12*i+:12] <= 12'($urandom_range(40, 100));
    end
    random_packets(800);
    drain(200000);
    account();
    if (seen_corrected != single_injected)
      fail($sformatf("%0d corrected counted, %0d injected", seen_corrected, single_injected));
    if (seen_uncorrectable != double_injected)
      fail($sformatf("%0d uncorrectable counted, %0d injected", seen_uncorrectable, double_injected
           ));
    if (write_backs != single_injected)
      fail($sformatf("%0d write-backs, %0d single upsets", write_backs, single_injected));
    $display(
        "tb_rtr_output: random traffic done, %0d single and %0d double upsets, %0d write-backs",
        single_injected, double_injected, write_backs);
    single_percent = 0;
    double_percent = 0;

    // Service bound at output 0, always ready, with backlogged inputs
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    min_len = 2;
    max_len = 24;
    bound_max_words = max_len;
    for (int i = 0; i < IN; i++) input_max_words[i] = max_len;
    dest_choice = 1;
    for (int i = 0; i < IN; i++) cfg_quantum[0][12*i+:12] <= 12'($urandom_range(24, 60));
    run_cycles(2);
    bound_on = 1'b1;
    for (int burst = 0; burst < 6; burst++) begin
      random_packets(60);
      run_cycles($urandom_range(100, 400));
    end
    drain(40000);
    bound_on = 1'b0;
    dest_choice = 0;
    for (int i = 0; i < IN; i++) bound_armed[i] = 1'b0;
    if (bound_samples < 50) fail($sformatf("only %0d service bound samples", bound_samples));
    $display("tb_rtr_output: longest wait at output 0 %0d cycles over %0d samples", bound_worst,
             bound_samples);

    // Long-run shares at output 0 with every input backlogged and packet
    // lengths that do not divide the quanta. Each input gets its quantum's
    // share of the words within 5 %. In the last round every input sends
    // packets of its own MAX_WORDS only, and the quanta are multiples of the
    // first one, so an input that lost its rest at every turn end would fall
    // well short (input 0 would send 50 words a turn instead of 64).
    ingest_gap = 0;
    for (int round = 0; round < 3; round++) begin
      int total_words;
      int total_quantum;
      int fixed_length  [IN];
      min_len = round == 0 ? 17 : 19;
      max_len = round == 2 ? 50 : 31;
      bound_max_words = max_len;
      fixed_length = '{50, 25, 37};
      for (int i = 0; i < IN; i++) input_max_words[i] = round == 2 ? fixed_length[i] : max_len;
      case (round)
        0: cfg_quantum[0] <= {12'd100, 12'd64, 12'd40};
        1: cfg_quantum[0] <= {12'd33, 12'd45, 12'd90};
        default: cfg_quantum[0] <= {12'd192, 12'd128, 12'd64};
      endcase
      run_cycles(2);
      for (int i = 0; i < IN; i++) share_words[i] = 0;
      share_on = 1'b1;
      for (int n = 0; n < 300; n++) begin
        for (int i = 0; i < IN; i++)
        new_packet(i, round == 2 ? fixed_length[i] : $urandom_range(min_len, max_len), 1);
      end
      drain(60000);
      share_on = 1'b0;
      total_words = 0;
      total_quantum = 0;
      for (int i = 0; i < IN; i++) begin
        total_words += share_words[i];
        total_quantum += int'(cfg_quantum[0][12*i+:12]);
      end
      if (total_words < 5000) fail($sformatf("only %0d words in the share window", total_words));
      for (int i = 0; i < IN; i++) begin
        real expected;
        expected = real'(total_words) * real'(cfg_quantum[0][12*i+:12]) / real'(total_quantum);
        $display("tb_rtr_output: input %0d sent %0d words at output 0, quantum share %0.1f", i,
                 share_words[i], expected);
        if (real'(share_words[i]) > 1.05 * expected || real'(share_words[i]) < 0.95 * expected)
          fail($sformatf(
               "input %0d sent %0d of %0d words, quantum share %0.1f",
               i,
               share_words[i],
               total_words,
               expected
               ));
      end
    end
    ingest_gap = 1;
    $display("tb_rtr_output: largest deficit %0d", drr_deficit_worst);

    // A single error in a multicast word, output 1 behind output 0
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    for (int lag = 0; lag <= 6; lag++) begin
      base_corrected = seen_corrected;
      base_writes = write_backs;
      head_delay[1] = lag;
      force_fault = 1;
      force_pair = $urandom_range(1, 3);
      force_packet = packets;
      new_packet($urandom_range(0, IN - 1), 16, 3);
      drain(2000);
      if (seen_corrected != base_corrected + 1)
        fail($sformatf(
             "multicast single error behind by %0d: counted %0d times",
             lag,
             seen_corrected - base_corrected
             ));
      if (write_backs != base_writes + 1)
        fail($sformatf(
             "multicast single error behind by %0d: written back %0d times",
             lag,
             write_backs - base_writes
             ));
      $display("tb_rtr_output: multicast single error, outputs read it at %0d and %0d",
               fault_read[0], fault_read[1]);
      fault_ring = -1;
    end
    head_delay[1] = 0;

    // A double error in a packet held at a stalled output, walked many times
    base_uncorrectable = seen_uncorrectable;
    ready_percent[0] = 0;
    new_packet(0, 8, 1);
    force_fault  = 2;
    force_pair   = 7;
    force_packet = packets;
    new_packet(0, 16, 1);
    run_cycles(10000);
    if (seen_uncorrectable != base_uncorrectable + 1)
      fail($sformatf("a double error counted %0d times", seen_uncorrectable - base_uncorrectable));
    ready_percent[0] = 100;
    drain(2000);
    fault_ring = -1;

    // Upsets of TMR copies while a word is held at the port
    ready_percent[0] = 0;
    new_packet(1, 12, 1);
    run_cycles(40);
    for (int copy = 0; copy < 3; copy++) begin
      base_fixes = seen_tmr_fixes;
      flip_copy(copy, $urandom_range(0, 35));
      run_cycles(8);
      if (seen_tmr_fixes != base_fixes + 1)
        fail($sformatf(
             "output register copy %0d: %0d fixes counted", copy, seen_tmr_fixes - base_fixes));
    end
    // Another reader's poisoned flag reaches the held packet
    @(negedge clk);
    for (int e = 0; e < ENTRIES; e++) begin
      if (q_valid[1][e] && q_pkt[1][e] == packets - 1) begin
        q_poison[1][e] = 1'b1;
        p_marked[packets-1] = 1'b1;
      end
    end
    if (!p_marked[packets-1]) fail("the held packet has no entry");
    base_fixes = seen_tmr_fixes;
    @(negedge clk);
    g_out[0].u_sched.u_turn.u_copy1.copy_q_r[0] = ~g_out[0].u_sched.u_turn.u_copy1.copy_q_r[0];
    g_out[0].u_sched.g_deficit[1].u_deficit.u_copy2.copy_q_r[3] =
        ~g_out[0].u_sched.g_deficit[1].u_deficit.u_copy2.copy_q_r[3];
    g_out[0].u_output.u_front.u_copy2.copy_q_r[3] = ~g_out[0].u_output.u_front.u_copy2.copy_q_r[3];
    run_cycles(8);
    if (seen_tmr_fixes != base_fixes + 3)
      fail(
          $sformatf(
          "scheduler, deficit and descriptor copies: %0d fixes counted", seen_tmr_fixes - base_fixes
          ));
    ready_percent[0] = 100;
    drain(2000);

    // Hold-off flush of output 0 while output 1 runs, with W_SAFE holding the count for a while
    cfg_holdoff[0] <= 40;
    ready_percent[0] = 0;
    ready_percent[1] = 90;
    min_len = 2;
    max_len = 30;
    random_packets(30);
    run_cycles(30);
    wrp_force <= 1'b1;
    run_cycles(200);
    if (exp_flushes[0] != 0 || seen_flushes[0] != 0) fail("a flush under W_SAFE");
    wrp_force <= 1'b0;
    run_cycles(400);
    if (exp_flushes[0] != 1)
      fail($sformatf("%0d flushes expected after the stall", exp_flushes[0]));
    random_packets(20);
    run_cycles(300);
    ready_percent[0] = 80;
    drain(20000);
    random_packets(30);
    drain(20000);
    cfg_holdoff[0]   = 0;

    // Repeated flushes under random backpressure
    cfg_holdoff[0]   = 6;
    cfg_holdoff[1]   = 4;
    ready_percent[0] = 40;
    ready_percent[1] = 50;
    random_packets(200);
    drain(60000);
    cfg_holdoff[0] <= 0;
    cfg_holdoff[1] <= 0;
    $display("tb_rtr_output: %0d and %0d flushes", exp_flushes[0], exp_flushes[1]);
    if (exp_flushes[0] < 5 || exp_flushes[1] < 5) fail("too few flushes");

    // Hold-off flush with a packet's last word at the port. That packet and
    // the packets behind it, already read or still queued, are marked done
    // for output 0 within 16 cycles of the limit. The held packet keeps its
    // tlast and counts as sent once the word is accepted.
    cfg_holdoff[0] <= 30;
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    for (int n = 0; n < 4; n++) begin
      int held;
      int flushes_before;
      int sent_before;
      int released_before;
      int guard;
      drain(3000);
      held = packets;
      flushes_before = exp_flushes[0];
      sent_before = seen_packets[0];
      released_before = seen_out_flushed[0] + que_flushed[0];
      hold_pkt[0] = held;
      new_packet(0, 6 + n, 1);
      for (int k = 0; k < 4; k++) new_packet(0, $urandom_range(2, 9), 1);
      guard = 0;
      while (exp_flushes[0] == flushes_before && guard < 3000) begin
        @(posedge clk);
        guard++;
      end
      if (exp_flushes[0] == flushes_before) fail("no flush with a last word at the port");
      if (!rout_tvalid[0] || !rout_tlast[0] || mon_pkt[0] != held)
        fail("the flush did not find the held packet's last word at the port");
      run_cycles(18);
      for (int p = held + 1; p < packets; p++) begin
        if (!p_done[p][0]) fail($sformatf("packet %0d behind the held last word not released", p));
      end
      if (!p_done[held][0]) fail("held packet not marked done by the flush");
      if (!rout_tvalid[0] || !rout_tlast[0]) fail("the held last word left the port");
      run_cycles($urandom_range(0, 40));
      @(negedge clk);
      hold_pkt[0] = -1;
      drain(3000);
      if (!p_sent[held][0] || !p_done[held][0]) fail("held packet not sent whole");
      if (seen_packets[0] != sent_before + 1)
        fail($sformatf("held packet: %0d packets counted", seen_packets[0] - sent_before));
      if (seen_out_flushed[0] + que_flushed[0] != released_before + 4)
        fail($sformatf(
             "held packet: %0d packets released behind it, expected 4",
             seen_out_flushed[0] + que_flushed[0] - released_before
             ));
    end
    cfg_holdoff[0] <= 0;

    // Flush of output 1 over the last word of a multicast packet whose
    // receiver never takes it, with output 0 always ready and many packets
    // of the same input behind it
    cfg_holdoff[1] <= 20;
    begin
      int held;
      int behind;
      int sent_before;
      int released_before;
      int sent_behind;
      int guard;
      drain(3000);
      behind = 40;
      held = packets;
      sent_before = seen_packets[1];
      released_before = seen_out_flushed[1] + que_flushed[1];
      flush_cycle[1] = -1;
      hold_pkt[1] = held;
      new_packet(1, 8, 3);
      for (int k = 0; k < behind; k++) new_packet(1, 6, 3);

      // Done for output 1 within 16 cycles of the limit, its word unaccepted
      guard = 0;
      while (flush_cycle[1] < 0 && guard < 3000) begin
        @(negedge clk);
        guard++;
      end
      if (flush_cycle[1] < 0) fail("output 1 did not flush over the held last word");
      if (!rout_tvalid[1] || !rout_tlast[1] || mon_pkt[1] != held)
        fail("the flush of output 1 did not find the held packet's last word at the port");
      while (!p_done[held][1] && cycle < flush_cycle[1] + 16) @(negedge clk);
      if (!p_done[held][1])
        fail("held packet not marked done for output 1 within 16 cycles of the limit");
      if (p_sent[held][1] || !rout_tvalid[1] || !rout_tlast[1] || mon_pkt[1] != held)
        fail("the held last word of output 1 left the port");

      // Its entry leaves, and the input goes on through output 0
      guard = 0;
      while (!p_sent[held+behind][0] && guard < 4000) begin
        @(negedge clk);
        guard++;
      end
      sent_behind = 0;
      for (int p = held + 1; p <= held + behind; p++) sent_behind += int'(p_sent[p][0]);
      if (sent_behind != behind)
        fail($sformatf(
             "input 1 held up behind the dead output: %0d of %0d packets sent on output 0",
             sent_behind,
             behind
             ));
      if (!p_sent[held][0]) fail("held packet not sent on output 0");
      for (int p = held + 1; p <= held + behind; p++) begin
        if (!p_done[p][1]) fail($sformatf("packet %0d behind the held last word not released", p));
      end
      if (!out_closed[1]) fail("output 1 opened before the held last word was accepted");
      if (!rout_tvalid[1] || !rout_tlast[1] || mon_pkt[1] != held)
        fail("the held last word of output 1 left the port");

      // The word is taken at last, counts as a sent packet, and output 1
      // resumes with the packets that arrive after it
      @(negedge clk);
      hold_pkt[1] = -1;
      run_cycles(20);
      if (!p_sent[held][1]) fail("held packet not sent whole on output 1");
      if (seen_packets[1] != sent_before + 1)
        fail($sformatf("held packet: %0d packets counted on output 1", seen_packets[1] - sent_before
             ));
      if (seen_out_flushed[1] + que_flushed[1] != released_before + behind)
        fail($sformatf(
             "held packet: %0d packets released behind it on output 1, expected %0d",
             seen_out_flushed[1] + que_flushed[1] - released_before,
             behind
             ));
      for (int k = 0; k < 3; k++) new_packet(1, 6, 3);
      drain(3000);
      for (int p = held + behind + 1; p < packets; p++) begin
        if (!p_sent[p][1]) fail($sformatf("packet %0d not sent on output 1 after the flush", p));
      end
    end
    cfg_holdoff[1] <= 0;

    // Output 1 disabled at offsets around the last input word of a multicast packet
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    for (int offset = -4; offset <= 4; offset++) begin
      new_packet(0, 20, 3);
      new_packet(1, 9, 3);
      disable_offset = offset;
      disable_armed  = 1'b1;
      new_packet(0, 14, 3);
      new_packet(2, 6, 3);
      run_cycles(150);
      if (cfg_out_enable[1]) fail($sformatf("output 1 not disabled at offset %0d", offset));
      cfg_out_enable[1] <= 1'b1;
      drain(3000);
    end

    // Disable and enable under random traffic
    ready_percent[0] = 80;
    ready_percent[1] = 80;
    random_packets(150);
    for (int n = 0; n < 12; n++) begin
      run_cycles($urandom_range(20, 200));
      cfg_out_enable[n%2] <= 1'b0;
      run_cycles($urandom_range(1, 60));
      cfg_out_enable[n%2] <= 1'b1;
    end
    drain(40000);

    // Every packet accounted for
    account();
    if (seen_corrected != single_injected)
      fail($sformatf("%0d corrected counted in all, %0d injected", seen_corrected, single_injected
           ));
    if (seen_uncorrectable != double_injected)
      fail($sformatf(
           "%0d uncorrectable counted in all, %0d injected", seen_uncorrectable, double_injected));
    if (seen_tmr_fixes != 6) fail($sformatf("%0d TMR fixes counted, 6 upsets", seen_tmr_fixes));
    if (drr_switches < 200) fail($sformatf("only %0d turns checked", drr_switches));
    $display("tb_rtr_output: %0d takes in %0d turns checked", drr_turns, drr_switches);
    $display("tb_rtr_output: %0d packets, %0d and %0d sent, %0d and %0d flushed by the outputs",
             packets, seen_packets[0], seen_packets[1], seen_out_flushed[0], seen_out_flushed[1]);

    if (errors == 0) begin
      $display("PASS tb_rtr_output");
      $finish;
    end else begin
      $display("FAIL tb_rtr_output: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
