// Unit test of mlg_learn with a behavioural memory, clear engine and a transaction model
module tb #(
    parameter int BANK_DEPTH = 4096
);

  localparam int NUM_CHANNELS = 1;
  localparam int NUM_BANKS = 8;
  localparam int ROW_W = (BANK_DEPTH > 1024) ? 12 : 10;
  localparam int PART_UNITS = BANK_DEPTH * NUM_BANKS / 1024;
  localparam int TOTAL_WORDS = BANK_DEPTH * NUM_BANKS;
  localparam int FCFG_W = 54;
  localparam int RSP_LATENCY = 6;
  localparam int LAND_DELAY = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int NUM_PHASES = 48;
  localparam logic [1:0] KIND_TILE = 2'd0;
  localparam logic [1:0] KIND_END = 2'd1;
  localparam logic [1:0] KIND_ABORT = 2'd2;
  localparam logic [63:0] UNC_GARBAGE = 64'hA5C3_0F96_5AA5_C33C;

  // Frame settings fields
  localparam int F_LEARN = 0;
  localparam int F_AGING = 1;
  localparam int F_SWAP = 2;
  localparam int F_LTHRESH = 3;
  localparam int F_SATLIM = 7;
  localparam int F_PERIOD = 46;

  typedef struct packed {
    logic [1:0]   kind;
    logic [87:0]  idx;
    logic [191:0] pos;
    logic [3:0]   bright;
    logic [8:0]   satcnt;
    logic [5:0]   col;
    logic [5:0]   row;
    logic [53:0]  cfg;
    logic [2:0]   flags;
    logic         invalid;
    logic [15:0]  stamp;
  } item_t;

  typedef struct packed {
    logic             rmw;
    logic [ROW_W-1:0] row;
    logic [23:0]      pos;
    logic [1:0]       kcode;
  } req_t;

  typedef struct {
    item_t      it;
    logic [3:0] score;
    logic       invalid;
    logic       insert;
    logic       pulsed;
    logic       active;
    logic       shadow;
    logic       pending;
  } out_t;

  typedef struct {
    int          due;
    logic [63:0] data;
    logic        corrected;
    logic        uncorrectable;
    logic        rmw;
  } rsp_t;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cfg_enable = 1'b0;
  logic [3:0] cfg_bands = 4'd8;
  logic [1:0] cfg_kcode = 2'd3;
  logic [4:0] cfg_part_base = '0;
  logic [2:0] cfg_part_size = '0;
  logic [6:0] cfg_width_tiles = 7'd1;
  logic [6:0] cfg_height_tiles = 7'd1;

  logic hsh_out_valid = 1'b0;
  wire hsh_out_ready;
  item_t drive_item;

  wire [7:0] lrn_req_valid;
  logic [7:0] lrn_req_ready = '0;
  wire [7:0] lrn_req_rmw;
  wire [8*ROW_W-1:0] lrn_req_row;
  wire [8*24-1:0] lrn_req_pos;
  wire [8*2-1:0] lrn_req_kcode;
  logic [7:0] mem_rsp_valid = '0;
  logic [8*64-1:0] mem_rsp_data = '0;
  logic [7:0] mem_rsp_corrected = '0;
  logic [7:0] mem_rsp_uncorrectable = '0;
  logic mem_ch_busy = 1'b0;

  wire lrn_clear_start;
  wire lrn_clear_half;
  logic scb_clear_busy = 1'b0;

  wire lrn_out_valid;
  logic lrn_out_ready = 1'b1;
  wire [1:0] lrn_out_kind;
  wire [3:0] lrn_out_score;
  wire lrn_out_invalid;
  wire [3:0] lrn_out_bright;
  wire [5:0] lrn_out_col;
  wire [5:0] lrn_out_row;
  wire [FCFG_W-1:0] lrn_out_cfg;
  wire [2:0] lrn_out_flags;
  wire [15:0] lrn_out_stamp;

  wire lrn_active_half;
  wire lrn_shadow_on;
  wire lrn_busy;
  wire lrn_insert;
  wire [3:0] lrn_lookup_corr_cnt;
  wire [3:0] lrn_lookup_unc_cnt;
  wire [3:0] lrn_insert_corr_cnt;
  wire [3:0] lrn_insert_unc_cnt;
  wire lrn_swap;
  wire lrn_swap_deferred;
  wire lrn_swap_pending;
  wire lrn_tmr_fix;

  always #5 clk = ~clk;

  mlg_learn #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_enable           (cfg_enable),
      .cfg_bands            (cfg_bands),
      .cfg_kcode            (cfg_kcode),
      .cfg_part_base        (cfg_part_base),
      .cfg_part_size        (cfg_part_size),
      .cfg_width_tiles      (cfg_width_tiles),
      .cfg_height_tiles     (cfg_height_tiles),
      .hsh_out_valid        (hsh_out_valid),
      .hsh_out_ready        (hsh_out_ready),
      .hsh_out_kind         (drive_item.kind),
      .hsh_out_idx          (drive_item.idx),
      .hsh_out_pos          (drive_item.pos),
      .hsh_out_bright       (drive_item.bright),
      .hsh_out_satcnt       (drive_item.satcnt),
      .hsh_out_col          (drive_item.col),
      .hsh_out_row          (drive_item.row),
      .hsh_out_cfg          (drive_item.cfg),
      .hsh_out_flags        (drive_item.flags),
      .hsh_out_invalid      (drive_item.invalid),
      .hsh_out_stamp        (drive_item.stamp),
      .lrn_req_valid        (lrn_req_valid),
      .lrn_req_ready        (lrn_req_ready),
      .lrn_req_rmw          (lrn_req_rmw),
      .lrn_req_row          (lrn_req_row),
      .lrn_req_pos          (lrn_req_pos),
      .lrn_req_kcode        (lrn_req_kcode),
      .mem_rsp_valid        (mem_rsp_valid),
      .mem_rsp_data         (mem_rsp_data),
      .mem_rsp_corrected    (mem_rsp_corrected),
      .mem_rsp_uncorrectable(mem_rsp_uncorrectable),
      .mem_ch_busy          (mem_ch_busy),
      .lrn_clear_start      (lrn_clear_start),
      .lrn_clear_half       (lrn_clear_half),
      .scb_clear_busy       (scb_clear_busy),
      .lrn_out_valid        (lrn_out_valid),
      .lrn_out_ready        (lrn_out_ready),
      .lrn_out_kind         (lrn_out_kind),
      .lrn_out_score        (lrn_out_score),
      .lrn_out_invalid      (lrn_out_invalid),
      .lrn_out_bright       (lrn_out_bright),
      .lrn_out_col          (lrn_out_col),
      .lrn_out_row          (lrn_out_row),
      .lrn_out_cfg          (lrn_out_cfg),
      .lrn_out_flags        (lrn_out_flags),
      .lrn_out_stamp        (lrn_out_stamp),
      .lrn_active_half      (lrn_active_half),
      .lrn_shadow_on        (lrn_shadow_on),
      .lrn_busy             (lrn_busy),
      .lrn_insert           (lrn_insert),
      .lrn_lookup_corr_cnt  (lrn_lookup_corr_cnt),
      .lrn_lookup_unc_cnt   (lrn_lookup_unc_cnt),
      .lrn_insert_corr_cnt  (lrn_insert_corr_cnt),
      .lrn_insert_unc_cnt   (lrn_insert_unc_cnt),
      .lrn_swap             (lrn_swap),
      .lrn_swap_deferred    (lrn_swap_deferred),
      .lrn_swap_pending     (lrn_swap_pending),
      .lrn_tmr_fix          (lrn_tmr_fix)
  );

  int errors = 0;
  int cyc = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 25) $display("tb_learn: %0t %s", $time, reason);
  endtask

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL tb_learn: watchdog after %0d cycles", cyc);
      $fatal(1);
    end
  end

  // Geometry helpers shared by the memory, clear engine and model
  function automatic int part_row();
    return int'(cfg_part_base) * 128;
  endfunction

  function automatic int half_rows();
    return 64 << cfg_part_size;
  endfunction

  function automatic int band_row(input logic half, input item_t it, input int b);
    return part_row() + (half ? half_rows() : 0) + int'(it.idx[b*11+:11]);
  endfunction

  function automatic logic [63:0] set_bits(input logic [63:0] word, input logic [23:0] pos,
                                           input logic [1:0] kcode);
    for (int m = 0; m <= kcode; m++) word[pos[m*6+:6]] = 1'b1;
    return word;
  endfunction

  function automatic logic has_bits(input logic [63:0] word, input logic [23:0] pos,
                                    input logic [1:0] kcode);
    for (int m = 0; m <= kcode; m++) if (!word[pos[m*6+:6]]) return 1'b0;
    return 1'b1;
  endfunction

  // Behavioural memory: effects at the grant, responses a fixed time later
  logic [63:0] tb_mem[TOTAL_WORDS];
  bit tb_poison[TOTAL_WORDS];
  rsp_t rsp_queue[NUM_BANKS][$];
  int land_times[$];
  int ready_pct = 70;
  int stall_left[NUM_BANKS];
  int sent_look_corr = 0;
  int sent_look_unc = 0;
  int sent_ins_corr = 0;
  int sent_ins_unc = 0;
  int seen_look_corr = 0;
  int seen_look_unc = 0;
  int seen_ins_corr = 0;
  int seen_ins_unc = 0;
  int grants_lookup = 0;
  int grants_rmw = 0;

  // Reference memory and model state
  logic [63:0] ref_mem[TOTAL_WORDS];
  bit ref_poison[TOTAL_WORDS];
  req_t exp_req[NUM_BANKS][$];
  int exp_tile[NUM_BANKS][$];
  out_t exp_out[$];
  logic exp_clear_half[$];
  logic m_active;
  logic m_pending;
  int m_since;
  int m_hold;
  logic m_frame_open;
  logic m_shadow;
  logic m_must_wait;
  int accept_count;
  logic clear_expected;
  int clear_last_item;
  int exp_swaps;
  int exp_deferred;
  int seen_swaps;
  int seen_deferred;
  int tiles_checked;
  int inserts_seen;
  int present_bands;
  int invalid_tiles;
  int enc_invalid_tiles;
  int enc_invalid_blocked;
  int waits_for_clear;
  int total_swaps = 0;
  int disables_mid_frame = 0;
  int total_deferred = 0;
  int clear_defers;

  function automatic void mem_reset();
    for (int a = 0; a < TOTAL_WORDS; a++) begin
      tb_mem[a] = '0;
      tb_poison[a] = 1'b0;
      ref_mem[a] = '0;
      ref_poison[a] = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp_queue[b].delete();
      exp_req[b].delete();
      exp_tile[b].delete();
      stall_left[b] = 0;
    end
    land_times.delete();
  endfunction

  function automatic void model_reset();
    exp_out.delete();
    exp_clear_half.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      exp_req[b].delete();
      exp_tile[b].delete();
    end
    m_active = 1'b0;
    m_pending = 1'b0;
    m_since = 0;
    m_hold = 0;
    m_frame_open = 1'b0;
    m_shadow = 1'b0;
    m_must_wait = 1'b0;
    clear_expected = 1'b0;
    exp_swaps = 0;
    exp_deferred = 0;
    seen_swaps = 0;
    seen_deferred = 0;
    sent_look_corr = 0;
    sent_look_unc = 0;
    sent_ins_corr = 0;
    sent_ins_unc = 0;
    seen_look_corr = 0;
    seen_look_unc = 0;
    seen_ins_corr = 0;
    seen_ins_unc = 0;
  endfunction

  function automatic void zero_half(input logic half, input logic model_side);
    int first;
    first = part_row() + (half ? half_rows() : 0);
    for (int r = first; r < first + half_rows(); r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (model_side) begin
          ref_mem[r*8+b] = '0;
          ref_poison[r*8+b] = 1'b0;
        end else begin
          tb_mem[r*8+b] = '0;
          tb_poison[r*8+b] = 1'b0;
        end
      end
    end
  endfunction

  // Hold-off in complete frames, max(1, ceil(P / (W * H)))
  function automatic int hold_frames();
    int part_words;
    int frame_pixels;
    part_words   = 1024 << cfg_part_size;
    frame_pixels = 256 * int'(cfg_width_tiles) * int'(cfg_height_tiles);
    return (part_words <= frame_pixels) ? 1 : (part_words + frame_pixels - 1) / frame_pixels;
  endfunction

  // Model of one accepted item, written from the rules
  function automatic void model_item(input item_t it);
    logic boundary;
    logic due;
    logic holdoff;
    logic clearing;
    int period;
    int n;
    int present_cnt;
    logic band_present[NUM_BANKS];
    logic unc[NUM_BANKS];
    logic [63:0] word;
    out_t o;
    req_t q;
    int addr;

    accept_count++;
    boundary = !m_frame_open;
    if (boundary) begin
      period = it.cfg[F_PERIOD+:8];
      due = it.cfg[F_AGING] && (m_pending || it.cfg[F_SWAP] || (period != 0 && m_since >= period));
      holdoff = (m_hold > 0);
      clearing = clear_expected;
      if (due && !holdoff && !clearing) begin
        exp_clear_half.push_back(m_active);
        zero_half(m_active, 1'b1);
        m_active = !m_active;
        m_pending = 1'b0;
        m_since = 0;
        m_hold = hold_frames();
        clear_expected = 1'b1;
        clear_last_item = accept_count +
            (($urandom_range(0, 2) == 0) ? $urandom_range(0, 14) : $urandom_range(0, 3));
        exp_swaps++;
        total_swaps++;
      end else if (due) begin
        if (!m_pending) begin
          exp_deferred++;
          total_deferred++;
        end
        if (clearing && !holdoff) clear_defers++;
        m_pending = 1'b1;
      end
      m_shadow = it.cfg[F_AGING] && (m_hold == 0);
      m_must_wait = m_shadow && clearing;
      if (m_must_wait) begin
        // This item waits for the clear, so the clear ends while it waits
        waits_for_clear++;
        clear_last_item = accept_count;
      end
    end else begin
      m_must_wait = 1'b0;
    end

    o.it = it;
    o.score = '0;
    o.invalid = 1'b0;
    o.insert = 1'b0;
    o.pulsed = 1'b0;
    o.active = m_active;
    o.shadow = m_shadow;
    o.pending = m_pending;

    if (it.kind != KIND_TILE) begin
      m_since = (m_since >= 255) ? 255 : m_since + 1;
      // Only a frame that ends without an abort counts towards the hold-off
      if (it.kind == KIND_END && m_hold > 0) m_hold--;
      m_frame_open = 1'b0;
      exp_out.push_back(o);
      return;
    end
    m_frame_open = 1'b1;

    // Lookups in the active half
    n = cfg_bands;
    present_cnt = 0;
    for (int b = 0; b < n; b++) begin
      addr = band_row(m_active, it, b) * 8 + b;
      word = ref_poison[addr] ? (ref_mem[addr] ^ UNC_GARBAGE) : ref_mem[addr];
      unc[b] = ref_poison[addr];
      band_present[b] = has_bits(word, it.pos[b*24+:24], cfg_kcode);
      if (band_present[b]) present_cnt++;
      if (unc[b]) o.invalid = 1'b1;
      q.rmw   = 1'b0;
      q.row   = ROW_W'(band_row(m_active, it, b));
      q.pos   = it.pos[b*24+:24];
      q.kcode = cfg_kcode;
      exp_req[b].push_back(q);
      exp_tile[b].push_back(accept_count);
    end
    present_bands += present_cnt;
    // A tile the encoder marked invalid still gets its lookups and score
    if (it.invalid) begin
      enc_invalid_tiles++;
      if (it.cfg[F_LEARN] && !o.invalid && (it.satcnt < it.cfg[F_SATLIM+:9]) &&
          (4'(n - present_cnt) < it.cfg[F_LTHRESH+:4]))
        enc_invalid_blocked++;
      o.invalid = 1'b1;
    end
    if (o.invalid) invalid_tiles++;
    o.score = 4'(n - present_cnt);
    o.insert = it.cfg[F_LEARN] && !o.invalid && (it.satcnt < it.cfg[F_SATLIM+:9]) &&
        (o.score < it.cfg[F_LTHRESH+:4]);

    // Inserts: active word of each missing band, then the shadow word of each band
    if (o.insert) begin
      for (int b = 0; b < n; b++) begin
        q.rmw   = 1'b1;
        q.pos   = it.pos[b*24+:24];
        q.kcode = cfg_kcode;
        if (!band_present[b]) begin
          q.row = ROW_W'(band_row(m_active, it, b));
          exp_req[b].push_back(q);
          exp_tile[b].push_back(accept_count);
          addr = q.row * 8 + b;
          if (!ref_poison[addr]) ref_mem[addr] = set_bits(ref_mem[addr], q.pos, q.kcode);
        end
        if (m_shadow) begin
          q.row = ROW_W'(band_row(!m_active, it, b));
          exp_req[b].push_back(q);
          exp_tile[b].push_back(accept_count);
          addr = q.row * 8 + b;
          if (!ref_poison[addr]) ref_mem[addr] = set_bits(ref_mem[addr], q.pos, q.kcode);
        end
      end
    end
    exp_out.push_back(o);
  endfunction

  // Posedge monitor: grants, acceptances, outputs and events
  logic pending_start = 1'b0;
  logic pending_half = 1'b0;

  always @(posedge clk) begin
    rsp_t r;
    req_t got;
    req_t want;
    out_t o;
    item_t it;
    int addr;
    if (!rst_n) begin
      pending_start = 1'b0;
    end else begin
      // Memory grants
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (lrn_req_valid[b] && lrn_req_ready[b]) begin
          got.rmw   = lrn_req_rmw[b];
          got.row   = lrn_req_row[b*ROW_W+:ROW_W];
          got.pos   = lrn_req_pos[b*24+:24];
          got.kcode = lrn_req_kcode[b*2+:2];
          if (exp_req[b].size() == 0) begin
            fail($sformatf("bank %0d: unexpected grant rmw %b row %0d", b, got.rmw, got.row));
          end else begin
            want = exp_req[b].pop_front();
            void'(exp_tile[b].pop_front());
            if (got !== want)
              fail($sformatf(
                   "bank %0d: grant rmw %b row %0d pos %h k %0d, expected rmw %b row %0d pos %h k %0d",
                   b,
                   got.rmw,
                   got.row,
                   got.pos,
                   got.kcode,
                   want.rmw,
                   want.row,
                   want.pos,
                   want.kcode
                   ));
          end
          addr = int'(got.row) * 8 + b;
          r.due = cyc + RSP_LATENCY;
          r.rmw = got.rmw;
          r.uncorrectable = tb_poison[addr];
          r.corrected = !tb_poison[addr] && ($urandom_range(0, 9) == 0);
          if (got.rmw) begin
            r.data = {$urandom, $urandom};
            if (!tb_poison[addr]) tb_mem[addr] = set_bits(tb_mem[addr], got.pos, got.kcode);
            land_times.push_back(cyc + RSP_LATENCY + LAND_DELAY);
            grants_rmw++;
            sent_ins_corr += r.corrected;
            sent_ins_unc += r.uncorrectable;
          end else begin
            r.data = tb_poison[addr] ? (tb_mem[addr] ^ UNC_GARBAGE) : tb_mem[addr];
            grants_lookup++;
            sent_look_corr += r.corrected;
            sent_look_unc += r.uncorrectable;
          end
          rsp_queue[b].push_back(r);
        end
      end

      // Lookups only after every insert of the tile before has been granted,
      // and not while the frame's first tile waits for a clear
      if ((lrn_req_valid & ~lrn_req_rmw) != '0) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (exp_tile[b].size() != 0 && exp_tile[b][0] < accept_count)
            fail($sformatf("lookup issued before bank %0d's earlier insert", b));
        end
        if (m_must_wait && scb_clear_busy) fail("lookup issued while the clear still runs");
      end

      // Response counts
      seen_look_corr += lrn_lookup_corr_cnt;
      seen_look_unc += lrn_lookup_unc_cnt;
      seen_ins_corr += lrn_insert_corr_cnt;
      seen_ins_unc += lrn_insert_unc_cnt;

      // Insert pulses belong to the result loaded in the same edge
      if (lrn_insert) begin
        inserts_seen++;
        if (exp_out.size() == 0 || !exp_out[0].insert || exp_out[0].pulsed)
          fail("unexpected insert pulse");
        else exp_out[0].pulsed = 1'b1;
      end

      // Results
      if (lrn_out_valid && lrn_out_ready && cfg_enable) begin
        if (exp_out.size() == 0) begin
          fail("unexpected result");
        end else begin
          o = exp_out.pop_front();
          if (lrn_out_kind !== o.it.kind || lrn_out_score !== o.score || lrn_out_invalid !== o.invalid ||
              lrn_out_bright !== o.it.bright || lrn_out_col !== o.it.col || lrn_out_row !== o.it.row ||
              lrn_out_cfg !== o.it.cfg || lrn_out_flags !== o.it.flags || lrn_out_stamp !== o.it.stamp)
            fail($sformatf(
                 "result kind %0d score %0d invalid %b, expected kind %0d score %0d invalid %b",
                 lrn_out_kind,
                 lrn_out_score,
                 lrn_out_invalid,
                 o.it.kind,
                 o.score,
                 o.invalid
                 ));
          if (o.insert && !o.pulsed) fail("inserted tile without insert pulse");
          if (o.it.kind == KIND_TILE) begin
            tiles_checked++;
            if (lrn_active_half !== o.active) fail("active half differs at a tile");
            if (lrn_shadow_on !== o.shadow) fail("shadow-on state differs at a tile");
            if (lrn_swap_pending !== o.pending) fail("pending swap differs at a tile");
          end
        end
      end

      // Swap events and clear starts
      if (lrn_swap) begin
        seen_swaps++;
        if (land_times.size() != 0) fail("swap taken before the old frame's inserts landed");
      end
      if (lrn_swap_deferred) seen_deferred++;
      if (lrn_clear_start) begin
        if (exp_clear_half.size() == 0) fail("unexpected clear start");
        else if (lrn_clear_half !== exp_clear_half.pop_front()) fail("clear of the wrong half");
        pending_start = 1'b1;
        pending_half  = lrn_clear_half;
      end

      // Model steps at acceptance
      if (hsh_out_valid && hsh_out_ready && cfg_enable) begin
        it = drive_item;
        model_item(it);
      end

      if (!cfg_enable) begin
        exp_out.delete();
        for (int b = 0; b < NUM_BANKS; b++) begin
          exp_req[b].delete();
          exp_tile[b].delete();
        end
        m_frame_open = 1'b0;
        m_hold = 0;
      end
    end
  end

  // Negedge: responses, busy, ready and the clear engine
  int   clear_delay = 0;
  logic clear_half_now = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      mem_rsp_valid = '0;
      mem_ch_busy = 1'b0;
      scb_clear_busy = 1'b0;
      lrn_req_ready = '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        mem_rsp_valid[b] = 1'b0;
        mem_rsp_corrected[b] = 1'b0;
        mem_rsp_uncorrectable[b] = 1'b0;
        mem_rsp_data[b*64+:64] = {$urandom, $urandom};
        if (rsp_queue[b].size() != 0 && rsp_queue[b][0].due == cyc + 1) begin
          mem_rsp_valid[b] = 1'b1;
          mem_rsp_data[b*64+:64] = rsp_queue[b][0].data;
          mem_rsp_corrected[b] = rsp_queue[b][0].corrected;
          mem_rsp_uncorrectable[b] = rsp_queue[b][0].uncorrectable;
          void'(rsp_queue[b].pop_front());
        end

        // Grant delays, with now and then a long stall
        if (stall_left[b] > 0) begin
          stall_left[b]--;
          lrn_req_ready[b] = 1'b0;
        end else if ($urandom_range(0, 199) == 0) begin
          stall_left[b] = $urandom_range(8, 24);
          lrn_req_ready[b] = 1'b0;
        end else begin
          lrn_req_ready[b] = ($urandom_range(0, 99) < ready_pct);
        end
      end

      while (land_times.size() != 0 && land_times[0] <= cyc) void'(land_times.pop_front());
      mem_ch_busy = (land_times.size() != 0);
      for (int b = 0; b < NUM_BANKS; b++) if (rsp_queue[b].size() != 0) mem_ch_busy = 1'b1;

      // Clear engine: busy from the cycle after the start until the planned item has been decided
      if (pending_start) begin
        pending_start = 1'b0;
        scb_clear_busy = 1'b1;
        clear_half_now = pending_half;
        clear_delay = $urandom_range(0, 30);
      end else if (scb_clear_busy && (accept_count >= clear_last_item || !cfg_enable)) begin
        if (clear_delay > 0) begin
          clear_delay--;
        end else begin
          scb_clear_busy = 1'b0;
          zero_half(clear_half_now, 1'b0);
          clear_expected = 1'b0;
        end
      end
    end
  end

  // Result backpressure
  int out_stall_pct = 0;
  always @(negedge clk) lrn_out_ready <= ($urandom_range(0, 99) >= out_stall_pct);

  // Item driver
  int gap_max = 3;

  task automatic send_item(input item_t it);
    // Hold the next item while a clear runs that the model expects to see end before it
    int guard;
    guard = 0;
    while (clear_expected && accept_count >= clear_last_item && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 2000) begin
      fail("expected clear never ended");
      clear_expected = 1'b0;
    end
    repeat ($urandom_range(0, gap_max)) @(negedge clk);
    drive_item = it;
    hsh_out_valid = 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(hsh_out_ready && cfg_enable) && cfg_enable && guard < 5000);
    if (guard >= 5000) begin
      $display(
          "FAIL tb_learn: item not accepted after %0d cycles, shadow on %b (model %b), clear wait %b",
          guard, lrn_shadow_on, m_shadow, u_dut.u_aging.lrn_clear_wait_q);
      $fatal(1);
    end
    @(negedge clk);
    hsh_out_valid = 1'b0;
    drive_item = '0;
  endtask

  // Tile generation: bands often reuse an earlier tile's hash so that they are found
  item_t history[$];

  function automatic logic [53:0] frame_cfg(input logic learn, input logic aging, input int period);
    logic [53:0] cfg;
    int choice;
    cfg = 54'({$urandom, $urandom});
    cfg[F_LEARN] = learn;
    cfg[F_AGING] = aging;
    cfg[F_SWAP] = ($urandom_range(0, 9) == 0);
    choice = $urandom_range(0, 5);
    case (choice)
      0: cfg[F_LTHRESH+:4] = 4'd0;
      1: cfg[F_LTHRESH+:4] = 4'($urandom_range(1, 4));
      default: cfg[F_LTHRESH+:4] = 4'($urandom_range(5, 9));
    endcase
    cfg[F_SATLIM+:9] = ($urandom_range(0, 3) == 0) ? 9'($urandom_range(0, 20)) : 9'd256;
    cfg[F_PERIOD+:8] = 8'(period);
    return cfg;
  endfunction

  function automatic item_t make_tile(input logic [53:0] cfg);
    item_t it;
    item_t old;
    int choice;
    it = '0;
    it.kind = KIND_TILE;
    it.cfg = cfg;
    it.bright = 4'($urandom);
    it.col = 6'($urandom);
    it.row = 6'($urandom);
    it.flags = 3'($urandom);
    it.stamp = 16'($urandom);
    it.invalid = ($urandom_range(0, 7) == 0);
    choice = $urandom_range(0, 3);
    case (choice)
      0: it.satcnt = cfg[F_SATLIM+:9];
      1: it.satcnt = cfg[F_SATLIM+:9] - 9'd1;
      2: it.satcnt = 9'($urandom_range(0, 256));
      default: it.satcnt = 9'd0;
    endcase
    for (int b = 0; b < cfg_bands; b++) begin
      if (history.size() != 0 && $urandom_range(0, 9) < 7) begin
        old = history[$urandom_range(0, history.size()-1)];
        it.idx[b*11+:11] = old.idx[b*11+:11];
        it.pos[b*24+:24] = old.pos[b*24+:24];
      end else begin
        it.idx[b*11+:11] = 11'($urandom_range(0, half_rows() - 1));
        it.pos[b*24+:24] = 24'($urandom);
      end
    end
    history.push_back(it);
    if (history.size() > 24) void'(history.pop_front());
    return it;
  endfunction

  function automatic item_t make_marker(input logic [53:0] cfg);
    item_t it;
    it = '0;
    it.kind = ($urandom_range(0, 3) == 0) ? KIND_ABORT : KIND_END;
    it.cfg = cfg;
    it.flags = 3'($urandom);
    it.stamp = 16'($urandom);
    return it;
  endfunction

  // Poison a few words of the active half so that lookups and inserts meet them
  task automatic poison_some(input int count);
    int addr;
    int band;
    item_t it;
    for (int i = 0; i < count && history.size() != 0; i++) begin
      it = history[$urandom_range(0, history.size()-1)];
      band = $urandom_range(0, cfg_bands - 1);
      addr = band_row(m_active, it, band) * 8 + band;
      tb_poison[addr] = 1'b1;
      ref_poison[addr] = 1'b1;
    end
  endtask

  // Disable, wait for the channel to drain and for clears to end, resynchronise the model memory
  task automatic disable_and_drain(input string where);
    int guard;
    cfg_enable = 1'b0;
    hsh_out_valid = 1'b0;
    @(negedge clk);
    if (lrn_out_valid !== 1'b0) fail({where, ": result held while disabled"});
    guard = 0;
    while ((lrn_busy || scb_clear_busy || pending_start) && guard < 400) begin
      @(negedge clk);
      if (lrn_req_valid !== '0) fail({where, ": request while disabled"});
      guard++;
    end
    if (guard >= 400) fail({where, ": channel still busy long after disable"});
    if (exp_clear_half.size() != 0) fail({where, ": a taken swap never started its clear"});
    for (int a = 0; a < TOTAL_WORDS; a++) begin
      ref_mem[a] = tb_mem[a];
      ref_poison[a] = tb_poison[a];
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  task automatic check_memory(input string where);
    int bad;
    bad = 0;
    for (int a = 0; a < TOTAL_WORDS; a++) begin
      if (tb_mem[a] !== ref_mem[a]) begin
        bad++;
        if (bad <= 5) $display("  word %0d: %h, model %h", a, tb_mem[a], ref_mem[a]);
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d memory words differ from the model", where, bad));
  endtask

  task automatic check_counts(input string where);
    repeat (2) @(negedge clk);
    if (seen_look_corr != sent_look_corr || seen_look_unc != sent_look_unc || seen_ins_corr != sent_ins_corr ||
        seen_ins_unc != sent_ins_unc)
      fail($sformatf(
           "%s: response counts %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
           where,
           seen_look_corr,
           seen_look_unc,
           seen_ins_corr,
           seen_ins_unc,
           sent_look_corr,
           sent_look_unc,
           sent_ins_corr,
           sent_ins_unc
           ));
    if (seen_swaps != exp_swaps)
      fail($sformatf("%s: %0d swaps, expected %0d", where, seen_swaps, exp_swaps));
    if (seen_deferred != exp_deferred)
      fail($sformatf("%s: %0d deferrals, expected %0d", where, seen_deferred, exp_deferred));
    if (exp_out.size() != 0) fail($sformatf("%s: %0d results missing", where, exp_out.size()));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    cfg_enable = 1'b0;
    hsh_out_valid = 1'b0;
    mem_reset();
    model_reset();
    #1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One frame of a single tile with the given aging settings
  task automatic aging_frame(input logic aging, input logic swap, input int period);
    logic [53:0] cfg;
    cfg = frame_cfg(1'b1, aging, period);
    cfg[F_SWAP] = swap;
    send_item(make_tile(cfg));
    send_item(make_marker(cfg));
  endtask

  // A frame of the given tiles that ends with the given marker
  task automatic marked_frame(input int tiles, input logic [1:0] kind, input logic swap,
                              input int period);
    logic [53:0] cfg;
    item_t marker;
    cfg = frame_cfg(1'b1, 1'b1, period);
    cfg[F_SWAP] = swap;
    for (int t = 0; t < tiles; t++) send_item(make_tile(cfg));
    marker = make_marker(cfg);
    marker.kind = kind;
    send_item(marker);
  endtask

  // End a running clear before the next item
  task automatic land_clear();
    int guard;
    guard = 0;
    if (clear_expected && clear_last_item > accept_count) clear_last_item = accept_count;
    while (clear_expected && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 400) fail("clear did not land");
  endtask

  task automatic settle();
    int guard;
    guard = 0;
    while ((lrn_busy || pending_start) && guard < 400) begin
      @(negedge clk);
      guard++;
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_aging(input string where, input int swaps, input int deferred,
                              input logic half, input logic pending, input logic shadow);
    if (seen_swaps != swaps || seen_deferred != deferred || lrn_active_half !== half ||
        lrn_swap_pending !== pending || lrn_shadow_on !== shadow)
      fail($sformatf(
           "%s: swaps %0d deferred %0d half %b pending %b shadow %b, expected %0d %0d %b %b %b",
           where,
           seen_swaps,
           seen_deferred,
           lrn_active_half,
           lrn_swap_pending,
           lrn_shadow_on,
           swaps,
           deferred,
           half,
           pending,
           shadow
           ));
  endtask

  // A deferred swap survives a disable and later requests join it, while the
  // hold-off ends at the disable. One tile per frame and the smallest
  // partition give a hold-off of four frames.
  task automatic aging_across_disable();
    int   swaps;
    int   deferred;
    logic half;
    cfg_bands = 4'd4;
    cfg_kcode = 2'd1;
    cfg_part_size = 3'd0;
    cfg_part_base = 5'd0;
    cfg_width_tiles = 7'd1;
    cfg_height_tiles = 7'd1;
    ready_pct = 80;
    out_stall_pct = 0;
    gap_max = 2;
    history.delete();
    repeat (2) @(negedge clk);
    cfg_enable = 1'b1;
    swaps = seen_swaps;
    deferred = seen_deferred;
    half = lrn_active_half;

    aging_frame(1'b1, 1'b1, 0);
    settle();
    expect_aging("swap taken", swaps + 1, deferred, !half, 1'b0, 1'b0);
    aging_frame(1'b1, 1'b1, 0);
    settle();
    expect_aging("swap in the hold-off", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    aging_frame(1'b1, 1'b1, 2);
    settle();
    expect_aging("request and period join the deferred swap", swaps + 1, deferred + 1, !half, 1'b1,
                 1'b0);

    disable_and_drain("disable with a deferred swap");
    expect_aging("deferred swap kept while disabled", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    @(negedge clk);
    cfg_enable = 1'b1;
    aging_frame(1'b1, 1'b0, 0);
    settle();
    expect_aging("deferred swap taken after enable", swaps + 2, deferred + 1, half, 1'b0, 1'b0);
    aging_frame(1'b1, 1'b0, 0);
    settle();
    expect_aging("hold-off after that swap", swaps + 2, deferred + 1, half, 1'b0, 1'b0);

    disable_and_drain("disable in the hold-off");
    @(negedge clk);
    cfg_enable = 1'b1;
    aging_frame(1'b1, 1'b0, 0);
    settle();
    expect_aging("hold-off ended by the disable", swaps + 2, deferred + 1, half, 1'b0, 1'b1);
  endtask

  // Channel settings for the hold-off cases, HOLD = max(1, ceil(P / (W * H)))
  task automatic holdoff_geometry(input int part_size, input int width, input int height);
    disable_and_drain("hold-off geometry");
    cfg_part_size = 3'(part_size);
    cfg_part_base = 5'd0;
    cfg_width_tiles = 7'(width);
    cfg_height_tiles = 7'(height);
    history.delete();
    repeat (2) @(negedge clk);
    cfg_enable = 1'b1;
  endtask

  // Only frames that end without an abort count towards the hold-off, while
  // aborted frames still count for PERIOD
  task automatic aging_aborts();
    int   swaps;
    int   deferred;
    logic half;
    cfg_bands = 4'd4;
    cfg_kcode = 2'd2;
    ready_pct = 80;
    out_stall_pct = 0;
    gap_max = 2;

    // HOLD = 1 and an aborted swap frame
    holdoff_geometry(0, 2, 2);
    swaps = seen_swaps;
    deferred = seen_deferred;
    half = lrn_active_half;
    marked_frame(2, KIND_ABORT, 1'b1, 0);
    settle();
    land_clear();
    expect_aging("aborted swap frame", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(4, KIND_END, 1'b0, 0);
    settle();
    expect_aging("complete frame after an aborted swap frame", swaps + 1, deferred, !half, 1'b0,
                 1'b0);
    marked_frame(2, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("aborted frame after the first complete one", swaps + 1, deferred, !half, 1'b0,
                 1'b1);
    marked_frame(4, KIND_END, 1'b0, 0);
    settle();
    expect_aging("complete frame after the hold-off", swaps + 1, deferred, !half, 1'b0, 1'b1);

    // HOLD = 2 with aborted frames inside the hold-off, a deferred swap and PERIOD
    holdoff_geometry(0, 1, 2);
    swaps = seen_swaps;
    deferred = seen_deferred;
    half = lrn_active_half;
    marked_frame(2, KIND_END, 1'b1, 0);
    settle();
    land_clear();
    expect_aging("complete swap frame", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b1, 0);
    settle();
    expect_aging("swap in an aborted hold-off frame", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("second aborted hold-off frame", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b1, 0);
    settle();
    expect_aging("request joins the deferred swap", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    marked_frame(2, KIND_END, 1'b0, 0);
    settle();
    expect_aging("second complete frame", swaps + 1, deferred + 1, !half, 1'b1, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    land_clear();
    expect_aging("deferred swap taken after the hold-off", swaps + 2, deferred + 1, half, 1'b0,
                 1'b0);
    marked_frame(2, KIND_END, 1'b0, 3);
    settle();
    expect_aging("PERIOD frame two", swaps + 2, deferred + 1, half, 1'b0, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b0, 3);
    settle();
    expect_aging("PERIOD frame three", swaps + 2, deferred + 1, half, 1'b0, 1'b0);
    marked_frame(2, KIND_END, 1'b0, 3);
    settle();
    expect_aging("PERIOD due in the hold-off", swaps + 2, deferred + 2, half, 1'b1, 1'b0);
    marked_frame(2, KIND_END, 1'b0, 0);
    settle();
    land_clear();
    expect_aging("PERIOD swap taken", swaps + 3, deferred + 2, !half, 1'b0, 1'b0);

    // HOLD = 3 with complete and aborted frames mixed
    holdoff_geometry(1, 1, 3);
    swaps = seen_swaps;
    deferred = seen_deferred;
    half = lrn_active_half;
    marked_frame(2, KIND_ABORT, 1'b1, 0);
    settle();
    land_clear();
    expect_aging("HOLD 3, aborted swap frame", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(3, KIND_END, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, complete frame one", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, aborted frame", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(3, KIND_END, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, complete frame two", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(2, KIND_ABORT, 1'b0, 0);
    settle();
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, two more aborted frames", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(3, KIND_END, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, complete frame three", swaps + 1, deferred, !half, 1'b0, 1'b0);
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, frame after the hold-off", swaps + 1, deferred, !half, 1'b0, 1'b1);

    // A disable ends a hold-off that aborted frames keep open
    marked_frame(3, KIND_END, 1'b1, 0);
    settle();
    land_clear();
    marked_frame(2, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("HOLD 3, second swap", swaps + 2, deferred, half, 1'b0, 1'b0);
    disable_and_drain("disable in an aborted hold-off");
    @(negedge clk);
    cfg_enable = 1'b1;
    marked_frame(1, KIND_ABORT, 1'b0, 0);
    settle();
    expect_aging("hold-off ended by the disable", swaps + 2, deferred, half, 1'b0, 1'b1);
  endtask

  // An upset in one copy of the aging register is outvoted and reported once
  task automatic aging_upset();
    int   fixes;
    int   top;
    logic half;
    logic shadow;
    half = lrn_active_half;
    shadow = lrn_shadow_on;
    top = $bits(u_dut.u_aging.u_age_state.u_copy1.copy_q_r) - 1;
    for (int copy = 0; copy < 3; copy++) begin
      for (int bit_index = top; bit_index >= top - 6; bit_index--) begin
        @(negedge clk);
        if (copy == 0) begin
          u_dut.u_aging.u_age_state.u_copy0.copy_q_r[bit_index] ^= 1'b1;
        end else if (copy == 1) begin
          u_dut.u_aging.u_age_state.u_copy1.copy_q_r[bit_index] ^= 1'b1;
        end else begin
          u_dut.u_aging.u_age_state.u_copy2.copy_q_r[bit_index] ^= 1'b1;
        end
        fixes = 0;
        repeat (4) begin
          @(posedge clk);
          if (lrn_tmr_fix) fixes++;
          if (lrn_active_half !== half || lrn_shadow_on !== shadow || lrn_swap_pending !== 1'b0)
            fail($sformatf("upset of copy %0d bit %0d changed the aging state", copy, bit_index));
        end
        if (fixes != 1)
          fail($sformatf("upset of copy %0d bit %0d reported %0d times", copy, bit_index, fixes));
      end
    end
  endtask

  // Phases: a configuration each, frames of a few tiles with random settings
  initial begin
    int frames;
    int tiles;
    logic learn;
    logic aging;
    int period;
    logic [53:0] cfg;
    int num_reset_phase;

    drive_item = '0;
    accept_count = 0;
    tiles_checked = 0;
    inserts_seen = 0;
    present_bands = 0;
    invalid_tiles = 0;
    enc_invalid_tiles = 0;
    enc_invalid_blocked = 0;
    waits_for_clear = 0;
    clear_defers = 0;
    mem_reset();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    num_reset_phase = NUM_PHASES / 2;

    for (int p = 0; p < NUM_PHASES; p++) begin
      // Configuration while disabled: every band count with every k, partitions of several sizes
      cfg_bands = 4'(1 + (p % 8));
      cfg_kcode = 2'((p / 8) % 4);
      cfg_part_size = 3'($urandom_range(0, 2));
      cfg_part_base = 5'($urandom_range(0, (PART_UNITS >> cfg_part_size) - 1) << cfg_part_size);
      cfg_width_tiles = 7'($urandom_range(1, 3));
      cfg_height_tiles = 7'($urandom_range(1, 2));
      ready_pct = $urandom_range(20, 100);
      out_stall_pct = ($urandom_range(0, 2) == 0) ? 60 : 0;
      gap_max = $urandom_range(0, 4);
      aging = (p % 3 != 0);
      period = (p % 4 == 1) ? $urandom_range(2, 4) : 0;
      history.delete();

      // Enabling is a later register access than the settings, as from the host
      repeat (2) @(negedge clk);
      cfg_enable = 1'b1;

      frames = $urandom_range(10, 24);
      for (int f = 0; f < frames; f++) begin
        learn = ($urandom_range(0, 4) != 0);
        cfg   = frame_cfg(learn, aging && ($urandom_range(0, 7) != 0), period);
        tiles = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 6);
        if (f == 3) poison_some(2);
        for (int t = 0; t < tiles; t++) begin
          send_item(make_tile(cfg));

          // Disable in the middle of a tile; the partial frame is gone and a new one starts
          if ($urandom_range(0, 39) == 0) begin
            send_item(make_tile(cfg));
            repeat ($urandom_range(0, 12)) @(negedge clk);
            disable_and_drain("mid-tile disable");
            check_memory("after mid-tile disable");
            @(negedge clk);
            cfg_enable = 1'b1;
            cfg = frame_cfg(learn, aging && ($urandom_range(0, 1) != 0), period);
            cfg[F_SWAP] = ($urandom_range(0, 1) == 0);
            disables_mid_frame++;
          end
        end
        send_item(make_marker(cfg));

        // Reset in mid-traffic
        if (p == num_reset_phase && f == frames / 2) begin
          send_item(make_tile(cfg));
          repeat ($urandom_range(0, 6)) @(negedge clk);
          do_reset();
          history.delete();

          // An item in the first cycle after reset
          cfg_enable = 1'b1;
          gap_max = 0;
          send_item(make_tile(cfg));
          gap_max = $urandom_range(0, 4);
        end
      end

      disable_and_drain("end of phase");
      check_counts($sformatf("phase %0d", p));
      check_memory($sformatf("phase %0d", p));
    end

    aging_across_disable();
    aging_aborts();
    aging_upset();
    disable_and_drain("end of aging across disable");
    check_counts("aging across disable");
    check_memory("aging across disable");

    $display("tb_learn: bank depth %0d", BANK_DEPTH);
    $display(
        "tb_learn: %0d tiles, %0d lookups, %0d insert RMWs, %0d present bands, %0d invalid tiles",
        tiles_checked, grants_lookup, grants_rmw, present_bands, invalid_tiles);
    $display("tb_learn: %0d tiles marked invalid by the encoder, %0d of them kept from an insert",
             enc_invalid_tiles, enc_invalid_blocked);
    $display(
        "tb_learn: %0d swaps, %0d deferrals (%0d for a running clear), %0d clear waits, %0d disables",
        total_swaps, total_deferred, clear_defers, waits_for_clear, disables_mid_frame);
    if (total_swaps < 20) fail("too few swaps");
    if (disables_mid_frame < 5) fail("too few disables in a frame");
    if (total_deferred < 5) fail("too few deferrals");
    if (tiles_checked < 1000) fail("too few tiles checked");
    if (grants_rmw < 500) fail("too few inserts");
    if (present_bands < 200) fail("too few present bands");
    if (invalid_tiles < 3) fail("too few invalid tiles");
    if (enc_invalid_tiles < 100) fail("too few tiles marked invalid by the encoder");
    if (enc_invalid_blocked < 20) fail("too few encoder-invalid tiles that would otherwise insert");
    if (errors == 0) begin
      $display("PASS tb_learn");
      $finish;
    end else begin
      $display("FAIL tb_learn: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule

// The presence checker of the core, here with no host at the memory
bind mlg_learn mlg_presence_chk #(
    .BANK_ADDR_W(BANK_ADDR_W)
) u_presence_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_enable           (cfg_enable),
    .cfg_part_base        (cfg_part_base),
    .cfg_part_size        (cfg_part_size),
    .lrn_req_valid        (lrn_req_valid),
    .lrn_req_ready        (lrn_req_ready),
    .lrn_req_rmw          (lrn_req_rmw),
    .lrn_req_row          (lrn_req_row),
    .lrn_req_pos          (lrn_req_pos),
    .lrn_req_kcode        (lrn_req_kcode),
    .mem_rsp_data         (mem_rsp_data),
    .mem_rsp_uncorrectable(mem_rsp_uncorrectable),
    .lrn_rsp_lookup_valid (lrn_rsp_lookup_valid),
    .lrn_look_wait_r      (lrn_look_wait_r),
    .lrn_active_half      (lrn_active_half),
    .hst_req_ready        (8'd0),
    .hst_req_write        (8'd0),
    .hst_req_row          ('0)
);
