// Unit test of mlg_encoder against the reference network, with tile order,
// markers, pacing, the overrun rule and the weight commands
module tb;

  localparam NUM_CHANNELS = 4;
  localparam BANK_DEPTH = 4096;
  `include "mlg_params.vh"

  localparam int TB_SEED = 20261221;
  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int TILE_PERIOD = 256;
  localparam int TILE_PIXELS = TILE_SIZE * TILE_SIZE;
  localparam int TILE_PIX_BITS = TILE_PIXELS * PIX_W;
  localparam int MAX_TILES = MAX_WIDTH_PIX / TILE_SIZE;
  localparam int MAX_TILE_ROWS = 64;
  localparam int T1_MIN = -(1 << (CONV1_RESP_W - 1));
  localparam int T1_MAX = (1 << (CONV1_RESP_W - 1)) - 1;

  // Bounds of this testbench where the specification gives none: a finished
  // tile reaches the port within OUT_SLACK cycles, conv2 takes a ready row or
  // a finished tile within START_SLACK cycles, and a marker at the head of
  // the stream is offered within MARKER_LAT cycles
  localparam int OUT_SLACK = 4;
  localparam int START_SLACK = 1;
  localparam int MARKER_LAT = 4;
  localparam int MARKER_ROOM = 4;
  localparam int DRAIN_LIMIT = 60_000;
  localparam int IDLE_LIMIT = 2_000;

  localparam int CMD_NONE = -1;
  localparam int CMD_WRITE = 0;
  localparam int CMD_READ = 1;
  localparam int CMD_FILL = 2;

  localparam int PAT_RANDOM = 0;
  localparam int PAT_FLAT = 1;
  localparam int PAT_MAX = 2;
  localparam int PAT_RAMP = 3;
  localparam int PAT_EDGE = 4;
  localparam int PAT_CHECKER = 5;
  localparam int PAT_SPARSE = 6;
  localparam int PAT_NOISE = 7;
  localparam int PAT_STRIPES = 8;
  localparam int NUM_PATTERNS = 9;

  localparam int WEIGHTS_RESET = 0;
  localparam int WEIGHTS_WRITE = 1;
  localparam int WEIGHTS_FILL = 2;

  import "DPI-C" function void tbm_set_conv1(
    input int filter,
    input int kernel,
    input int thresh
  );
  import "DPI-C" function void tbm_fill(input int unsigned seed);
  import "DPI-C" function void tbm_write_row(
    input int row,
    input bit [WEIGHT_ROW_W-1:0] data
  );
  import "DPI-C" function void tbm_read_row(
    input int row,
    output bit [WEIGHT_ROW_W-1:0] data
  );
  import "DPI-C" function void tbm_encode(
    input bit [TILE_PIX_BITS-1:0] pixels,
    input bit [TILE_PIXELS-1:0] sat,
    output bit [SIG_W-1:0] sig,
    output int bright,
    output int satcnt
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic cfg_enable = 1'b0;
  logic [FRAME_TILES_W-1:0] cfg_width_tiles = 7'd1;
  logic [CONV1_KERNELS_W-1:0] cfg_conv1_kernels = CONV1_KERNELS_RESET;
  logic [CONV1_THRESH_W-1:0] cfg_conv1_thresh = '0;
  logic [31:0] cfg_weight_seed = 32'h3B1D_0000;
  logic hst_wcmd_write = 1'b0;
  logic hst_wcmd_read = 1'b0;
  logic hst_wcmd_fill = 1'b0;
  logic [WEIGHT_ROW_SEL_W-1:0] hst_wrow = '0;
  logic [WEIGHT_ROW_W-1:0] hst_wdata = '0;
  logic ing_pix_valid = 1'b0;
  logic [PIX_W-1:0] ing_pix_data = '0;
  logic ing_pix_sat = 1'b0;
  logic ing_pix_sof = 1'b0;
  logic ing_pix_eol = 1'b0;
  logic ing_pix_eof = 1'b0;
  logic [FCFG_W-1:0] ing_frame_cfg = '0;
  logic ing_abort = 1'b0;
  logic [FFLAG_W-1:0] ing_abort_flags = '0;
  logic enc_out_ready = 1'b0;

  wire enc_wread_done;
  wire [WEIGHT_ROW_W-1:0] enc_wread_data;
  wire enc_wread_error;
  wire enc_weight_busy;
  wire enc_weight_error;
  wire enc_wcorrected_evt;
  wire enc_wuncorr_evt;
  wire enc_parity_evt;
  wire enc_tmr_fix;
  wire enc_out_valid;
  wire [KIND_W-1:0] enc_out_kind;
  wire [SIG_W-1:0] enc_out_sig;
  wire [BRIGHT_W-1:0] enc_out_bright;
  wire [SAT_COUNT_W-1:0] enc_out_satcnt;
  wire [TILE_COORD_W-1:0] enc_out_col;
  wire [TILE_COORD_W-1:0] enc_out_row;
  wire [FCFG_W-1:0] enc_out_cfg;
  wire [FFLAG_W-1:0] enc_out_flags;
  wire enc_out_invalid;
  wire enc_overrun;
  wire enc_busy;

  mlg_encoder #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_enable        (cfg_enable),
      .cfg_width_tiles   (cfg_width_tiles),
      .cfg_conv1_kernels (cfg_conv1_kernels),
      .cfg_conv1_thresh  (cfg_conv1_thresh),
      .cfg_weight_seed   (cfg_weight_seed),
      .hst_wcmd_write    (hst_wcmd_write),
      .hst_wcmd_read     (hst_wcmd_read),
      .hst_wcmd_fill     (hst_wcmd_fill),
      .hst_wrow          (hst_wrow),
      .hst_wdata         (hst_wdata),
      .enc_wread_done    (enc_wread_done),
      .enc_wread_data    (enc_wread_data),
      .enc_wread_error   (enc_wread_error),
      .enc_weight_busy   (enc_weight_busy),
      .enc_weight_error  (enc_weight_error),
      .enc_wcorrected_evt(enc_wcorrected_evt),
      .enc_wuncorr_evt   (enc_wuncorr_evt),
      .enc_parity_evt    (enc_parity_evt),
      .enc_tmr_fix       (enc_tmr_fix),
      .ing_pix_valid     (ing_pix_valid),
      .ing_pix_data      (ing_pix_data),
      .ing_pix_sat       (ing_pix_sat),
      .ing_pix_sof       (ing_pix_sof),
      .ing_pix_eol       (ing_pix_eol),
      .ing_pix_eof       (ing_pix_eof),
      .ing_frame_cfg     (ing_frame_cfg),
      .ing_abort         (ing_abort),
      .ing_abort_flags   (ing_abort_flags),
      .enc_out_valid     (enc_out_valid),
      .enc_out_ready     (enc_out_ready),
      .enc_out_kind      (enc_out_kind),
      .enc_out_sig       (enc_out_sig),
      .enc_out_bright    (enc_out_bright),
      .enc_out_satcnt    (enc_out_satcnt),
      .enc_out_col       (enc_out_col),
      .enc_out_row       (enc_out_row),
      .enc_out_cfg       (enc_out_cfg),
      .enc_out_flags     (enc_out_flags),
      .enc_out_invalid   (enc_out_invalid),
      .enc_overrun       (enc_overrun),
      .enc_busy          (enc_busy)
  );

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [KIND_W-1:0] kind;
    logic [SIG_W-1:0] sig;
    logic [BRIGHT_W-1:0] bright;
    logic [SAT_COUNT_W-1:0] satcnt;
    logic [TILE_COORD_W-1:0] col;
    logic [TILE_COORD_W-1:0] row;
    logic [FCFG_W-1:0] cfg;
    logic [FFLAG_W-1:0] flags;
    longint created;
    int j;
    int k;
    int frame_id;
  } item_t;

  item_t exp_q[$];
  longint exp_overrun_q[$];

  longint cyc = 0;
  int errors = 0;
  string first_error = "";

  // Frame state
  bit m_in_frame = 0;
  bit m_record = 0;
  int m_x = 0;
  int m_y = 0;
  logic [FCFG_W-1:0] m_cfg = '0;
  int m_frame_id = 0;
  bit [TILE_PIX_BITS-1:0] m_pix[MAX_TILES];
  bit [TILE_PIXELS-1:0] m_sat[MAX_TILES];

  // Tile stream: ready edge of each tile's row, the edge at which it left,
  // and the latest edge at which conv2 may start it
  longint ts_ready[int];
  longint ts_acc[int];
  longint ts_smax[int];
  int ts_base = 0;
  int ts_count = 0;
  int ts_smax_next = 0;
  int last_row_k = -1;
  longint last_acc = -1;
  longint last_tile_acc = -1;
  bit head_late = 0;

  // A row whose overrun depends on conv2's exact timing waits one cycle for
  // the encoder's overrun pulse
  bit pend_row = 0;
  longint pend_edge = 0;
  int pend_v = 0;
  bit pend_eof = 0;

  // Weight command in progress
  int cmd_kind = CMD_NONE;
  longint cmd_edge = 0;
  bit cmd_done = 0;
  int cmd_row = 0;
  bit [WEIGHT_ROW_W-1:0] cmd_expect = '0;
  bit reset_seen = 1;
  int disabled_edges = 0;
  bit prev_weight_busy = 0;
  int late_hist[int];

  // Coverage of what was checked
  int n_tiles = 0;
  int n_end = 0;
  int n_abort_ingest = 0;
  int n_abort_wdg = 0;
  int n_abort_overrun = 0;
  int n_overrun_pulses = 0;
  int n_ambiguous = 0;
  int n_edge_ok = 0;
  int n_edge_over = 0;
  int n_sig_zero = 0;
  int n_sig_ones = 0;
  int n_sig_mixed = 0;
  int n_full_sat = 0;
  int n_back_to_back = 0;
  int n_exact_due = 0;
  int n_paced_late = 0;
  int n_other_late = 0;
  int n_late_row = 0;
  int n_flushed = 0;
  int n_reads = 0;
  int n_writes = 0;
  int n_fills = 0;
  int n_reset_fills = 0;
  int widths_seen[int];
  int heights_seen[int];

  // Stall of enc_out_ready over [stall_from, stall_to)
  int ready_pct = 100;
  longint stall_from = -1;
  longint stall_to = -1;

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= 30) $error("cycle %0d: %s", cyc, reason);
  endfunction

  function automatic longint max2(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic void push_marker(input logic [KIND_W-1:0] kind,
                                      input logic [FFLAG_W-1:0] flags);
    item_t it;
    int markers;
    it = '0;
    it.kind = kind;
    it.cfg = m_cfg;
    it.flags = flags;
    it.created = cyc;
    it.k = -1;
    exp_q.push_back(it);
    markers = 0;
    foreach (exp_q[i]) if (exp_q[i].kind != KIND_TILE) markers++;
    if (markers > MARKER_ROOM) fail("stimulus: more pending markers than the encoder holds");
  endfunction

  function automatic void flush_model();
    n_flushed += exp_q.size();
    exp_q.delete();
    exp_overrun_q.delete();
    ts_ready.delete();
    ts_acc.delete();
    ts_smax.delete();
    ts_base = ts_count;
    ts_smax_next = ts_count;
    last_row_k = -1;
    last_acc = -1;
    last_tile_acc = -1;
    head_late = 0;
    pend_row = 0;
    m_in_frame = 0;
    m_record = 0;
  endfunction

  // Latest start edge of every tile whose bound is known
  function automatic void advance_start_bounds();
    int k;
    longint bound;
    while (ts_smax_next < ts_count) begin
      k = ts_smax_next;
      bound = ts_ready[k] + START_SLACK;
      if (k - 1 >= ts_base) bound = max2(bound, ts_smax[k-1] + CONV2_MAX_CYCLES + START_SLACK);
      if (k - 2 >= ts_base) begin
        if (!ts_acc.exists(k - 2)) break;
        bound = max2(bound, ts_acc[k-2] + 1);
      end
      ts_smax[k] = bound;
      ts_smax_next++;
    end
  endfunction

  // Overrun of a row whose last pixel is taken at edge last_edge: 0 none,
  // 1 overrun, 2 depends on conv2's timing within its bounds
  function automatic int overrun_decision(input longint last_edge);
    int k;
    longint earliest;
    if (last_row_k < 0) return 0;
    k = last_row_k;
    if (ts_acc.exists(k)) return 0;
    earliest = ts_ready[k];
    if (k - 2 >= ts_base)
      earliest = max2(earliest, ts_acc.exists(k - 2) ? ts_acc[k-2] + 1 : last_edge + 1);
    if (earliest >= last_edge) return 1;
    advance_start_bounds();
    if (ts_smax.exists(k) && ts_smax[k] < last_edge) return 0;
    return 2;
  endfunction

  function automatic void install_row(input longint last_edge, input int v, input bit eof);
    item_t it;
    bit [SIG_W-1:0] sig;
    int bright;
    int satcnt;
    for (int u = 0; u < int'(cfg_width_tiles); u++) begin
      tbm_encode(m_pix[u], m_sat[u], sig, bright, satcnt);
      it = '0;
      it.kind = KIND_TILE;
      it.sig = sig;
      it.bright = BRIGHT_W'(bright);
      it.satcnt = SAT_COUNT_W'(satcnt);
      it.col = TILE_COORD_W'(u);
      it.row = TILE_COORD_W'(v);
      it.cfg = m_cfg;
      it.created = cyc;
      it.j = u;
      it.k = ts_count;
      it.frame_id = m_frame_id;
      ts_ready[ts_count] = last_edge + ENC_FRONT_DELAY;
      ts_count++;
      exp_q.push_back(it);
    end
    last_row_k = ts_count - 1;
    if (eof) begin
      push_marker(KIND_END, '0);
      m_in_frame = 0;
    end
  endfunction

  function automatic void overrun_row(input longint last_edge);
    push_marker(KIND_ABORT, FFLAG_W'(1) << FFLAG_OVERRUN);
    exp_overrun_q.push_back(last_edge + 1);
    m_in_frame = 0;
  endfunction

  function automatic void row_complete(input bit eof);
    int decision;
    int k;
    longint gap;
    m_record = 1;
    decision = overrun_decision(cyc);
    // Tile n - 3 of the held row left two edges or one edge before this pixel
    k = last_row_k;
    if (k >= 0 && k - 2 >= ts_base && ts_acc.exists(k - 2) && !ts_acc.exists(k)) begin
      if (ts_ready[k-2] == ts_ready[k]) begin
        gap = cyc - ts_acc[k-2];
        if (gap == 2 && decision == 0) n_edge_ok++;
        if (gap == 1 && decision == 1) n_edge_over++;
      end
    end
    if (decision == 2) begin
      pend_row = 1;
      pend_edge = cyc;
      pend_v = m_y / TILE_SIZE;
      pend_eof = eof;
      n_ambiguous++;
    end else if (decision == 1) begin
      overrun_row(cyc);
    end else begin
      install_row(cyc, m_y / TILE_SIZE, eof);
    end
  endfunction

  function automatic void resolve_pending_row();
    if (!pend_row) return;
    pend_row = 0;
    if (enc_overrun === 1'b1) overrun_row(pend_edge);
    else install_row(pend_edge, pend_v, pend_eof);
  endfunction

  // Input side, one cycle of ingest signals
  function automatic void model_inputs();
    int w;
    int u;
    int pixel;
    w = TILE_SIZE * int'(cfg_width_tiles);
    if (ing_abort && m_in_frame) begin
      if (m_record) push_marker(KIND_ABORT, ing_abort_flags);
      m_in_frame = 0;
    end
    if (!ing_pix_valid) return;
    if (ing_pix_sof) begin
      m_in_frame = 1;
      m_record = 0;
      m_x = 0;
      m_y = 0;
      m_cfg = ing_frame_cfg;
      m_frame_id++;
    end
    if (!m_in_frame) return;
    u = m_x / TILE_SIZE;
    pixel = TILE_SIZE * (m_y % TILE_SIZE) + m_x % TILE_SIZE;
    m_pix[u][PIX_W*pixel+:PIX_W] = ing_pix_data;
    m_sat[u][pixel] = ing_pix_sat;
    if (ing_pix_eol != (m_x == w - 1)) fail("stimulus: EOL out of place");
    if (ing_pix_eol && (m_y % TILE_SIZE == TILE_SIZE - 1)) row_complete(ing_pix_eof);
    if (ing_pix_eol) begin
      m_x = 0;
      m_y++;
    end else begin
      m_x++;
    end
  endfunction

  // Edge by which the head item must be offered
  function automatic longint head_bound(input item_t it);
    longint bound;
    if (it.kind == KIND_TILE) begin
      bound = ts_ready[it.k] + longint'(TILE_PERIOD) * it.j;
      if (last_acc >= 0) bound = max2(bound, last_acc + 1);
      advance_start_bounds();
      if (ts_smax.exists(it.k)) bound = max2(bound, ts_smax[it.k] + CONV2_MAX_CYCLES + OUT_SLACK);
      else bound = cyc + 1;
    end else begin
      bound = it.created + MARKER_LAT;
      if (last_acc >= 0) bound = max2(bound, last_acc + MARKER_LAT);
    end
    return bound;
  endfunction

  function automatic void check_tile(input item_t it);
    longint due;
    string  where;
    where = $sformatf("tile (%0d,%0d)", it.col, it.row);
    if (enc_out_sig !== it.sig)
      fail($sformatf("%s signature %h, expected %h", where, enc_out_sig, it.sig));
    if (enc_out_bright !== it.bright)
      fail($sformatf("%s brightness %0d, expected %0d", where, enc_out_bright, it.bright));
    if (enc_out_satcnt !== it.satcnt)
      fail($sformatf("%s saturated count %0d, expected %0d", where, enc_out_satcnt, it.satcnt));
    if (enc_out_col !== it.col || enc_out_row !== it.row)
      fail($sformatf("tile (%0d,%0d), expected (%0d,%0d)", enc_out_col, enc_out_row, it.col, it.row
           ));
    if (enc_out_invalid !== 1'b0) fail($sformatf("%s leaves invalid", where));
    if (enc_out_flags !== '0) fail($sformatf("%s carries flags", where));
    due = ts_ready[it.k] + longint'(TILE_PERIOD) * it.j;
    if (cyc < due) fail($sformatf("%s left at %0d before its due edge %0d", where, cyc, due));
    if (it.j > 0 && cyc == due) n_exact_due++;
    if (it.j > 0 && cyc - due < 5) late_hist[int'(cyc-due)] += 1;
    if (last_tile_acc >= 0 && cyc == last_tile_acc + 1) n_back_to_back++;
    if (it.frame_id != m_frame_id && m_in_frame) n_late_row++;
    if (it.sig == '0) n_sig_zero++;
    else if (it.sig == '1) n_sig_ones++;
    else n_sig_mixed++;
    if (it.satcnt == TILE_PIXELS) n_full_sat++;
    ts_acc[it.k]  = cyc;
    last_tile_acc = cyc;
    n_tiles++;
    advance_start_bounds();
  endfunction

  // Output side
  function automatic void model_outputs();
    item_t  it;
    longint bound;
    if (enc_out_valid && exp_q.size() == 0) fail("output offered with nothing expected");
    // A head offered one edge after its bound is counted and reported once
    // at the end, anything later at once
    if (exp_q.size() != 0 && !enc_out_valid && !head_late) begin
      bound = head_bound(exp_q[0]);
      if (cyc == bound && exp_q[0].kind == KIND_TILE && exp_q[0].j > 0) n_paced_late++;
      else if (cyc == bound) n_other_late++;
      else if (cyc > bound) begin
        fail($sformatf(
             "head item (kind %0d, tile %0d of row %0d) not offered by edge %0d",
             exp_q[0].kind,
             exp_q[0].j,
             exp_q[0].row,
             bound
             ));
        head_late = 1;
      end
    end
    if (((exp_q.size() != 0 && exp_q[0].created < cyc) || pend_row) && !enc_busy)
      fail($sformatf(
           "busy low with work pending (%0d items, head kind %0d from edge %0d)",
           exp_q.size(),
           exp_q[0].kind,
           exp_q[0].created
           ));
    if (enc_overrun) begin
      n_overrun_pulses++;
      if (exp_overrun_q.size() == 0 || exp_overrun_q[0] != cyc) fail("unexpected overrun pulse");
      else void'(exp_overrun_q.pop_front());
    end
    if (exp_overrun_q.size() != 0 && exp_overrun_q[0] < cyc) begin
      fail("missing overrun pulse");
      void'(exp_overrun_q.pop_front());
    end
    if (!(enc_out_valid && enc_out_ready) || exp_q.size() == 0) return;

    it = exp_q.pop_front();
    head_late = 0;
    if (enc_out_kind !== it.kind) begin
      fail($sformatf("kind %0d, expected %0d", enc_out_kind, it.kind));
      return;
    end
    if (enc_out_cfg !== it.cfg) fail("frame settings differ");
    if (it.kind == KIND_TILE) begin
      check_tile(it);
    end else begin
      if (enc_out_flags !== it.flags)
        fail($sformatf("marker flags %b, expected %b", enc_out_flags, it.flags));
      if (it.kind == KIND_END) n_end++;
      else if (it.flags[FFLAG_OVERRUN]) n_abort_overrun++;
      else if (it.flags[FFLAG_WATCHDOG]) n_abort_wdg++;
      else n_abort_ingest++;
    end
    last_acc = cyc;
  endfunction

  function automatic int command_limit(input int kind);
    return (kind == CMD_FILL) ? WEIGHT_FILL_MAX_CYCLES : WEIGHT_CMD_MAX_CYCLES;
  endfunction

  // Weight commands: busy from the command edge, done within the bound,
  // and a READ returns the model's row
  function automatic void model_weights();
    int commands;
    commands = int'(hst_wcmd_write) + int'(hst_wcmd_read) + int'(hst_wcmd_fill);
    if (reset_seen) begin
      // first edge out of reset: the fill runs with the reset seed
      reset_seen = 0;
      if (enc_weight_busy !== 1'b1) fail("weight busy low in the first cycle out of reset");
      tbm_fill(cfg_weight_seed);
      cmd_kind = CMD_FILL;
      cmd_edge = cyc - 1;
      cmd_done = 0;
      n_reset_fills++;
      return;
    end
    if (commands > 0) begin
      if (cmd_kind != CMD_NONE || prev_weight_busy) fail("stimulus: command while weight busy");
      if (commands > 1) fail("stimulus: two commands at once");
      if (cfg_enable) fail("stimulus: command while enabled");
      cmd_edge = cyc;
      cmd_done = 0;
      cmd_row  = int'(hst_wrow);
      if (hst_wcmd_write) begin
        cmd_kind = CMD_WRITE;
        tbm_write_row(cmd_row, hst_wdata);
        n_writes++;
      end else if (hst_wcmd_read) begin
        cmd_kind = CMD_READ;
        tbm_read_row(cmd_row, cmd_expect);
      end else begin
        cmd_kind = CMD_FILL;
        tbm_fill(cfg_weight_seed);
        n_fills++;
      end
      return;
    end
    if (enc_wread_done === 1'b1) begin
      if (cmd_kind != CMD_READ || cmd_done) begin
        fail("read result without a READ");
      end else begin
        cmd_done = 1;
        n_reads++;
        if (enc_wread_error !== 1'b0) fail($sformatf("READ of row %0d reports an error", cmd_row));
        if (enc_wread_data !== cmd_expect)
          fail($sformatf(
               "READ of row %0d returned %h, expected %h", cmd_row, enc_wread_data, cmd_expect));
      end
    end
    if (cmd_kind == CMD_NONE) begin
      if (enc_weight_busy !== 1'b0) fail("weight busy with no command or fill");
      return;
    end
    if (cyc == cmd_edge + 1 && enc_weight_busy !== 1'b1)
      fail($sformatf("weight busy low in the cycle after command %0d", cmd_kind));
    if (enc_weight_busy === 1'b0 && cyc > cmd_edge + 1) begin
      if (cmd_kind == CMD_READ && !cmd_done)
        fail($sformatf("READ of row %0d gave no data", cmd_row));
      cmd_kind = CMD_NONE;
    end else if (cyc > cmd_edge + command_limit(cmd_kind) + 1) begin
      fail($sformatf("command %0d still busy after %0d cycles", cmd_kind, cyc - cmd_edge - 1));
      cmd_kind = CMD_NONE;
    end
  endfunction

  function automatic bit ready_now(input longint t);
    if (t >= stall_from && t < stall_to) return 1'b0;
    return ($urandom_range(99) < ready_pct);
  endfunction

  // Monitor: a pending row first, then the inputs of the cycle, so an
  // overrun sees only earlier releases, then the outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_model();
      reset_seen = 1;
      cmd_kind   = CMD_NONE;
    end else begin
      model_weights();
      if (enc_weight_error !== 1'b0) fail("weight error raised");
      if (enc_wcorrected_evt !== 1'b0 || enc_wuncorr_evt !== 1'b0) fail("weight ECC event");
      if (enc_parity_evt !== 1'b0) fail("parity event");
      if (enc_tmr_fix !== 1'b0) fail("TMR fix pulse");
      prev_weight_busy = (enc_weight_busy !== 1'b0);
      if (!cfg_enable) begin
        flush_model();
        if (disabled_edges > 0 && enc_out_valid === 1'b1) fail("output offered while disabled");
        disabled_edges++;
      end else begin
        disabled_edges = 0;
        resolve_pending_row();
        model_inputs();
        model_outputs();
      end
    end
    enc_out_ready <= ready_now(cyc + 1);
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL tb_encoder: watchdog after %0d cycles", cyc);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  int bubble_pct = 0;
  bit pend_abort = 0;
  logic [FFLAG_W-1:0] pend_abort_flags = '0;
  int pattern = PAT_RANDOM;
  int base_level = 0;
  int high_level = 4095;
  int pattern_param = 0;
  int sat_pct = 10;

  // Overrun edge: the stall ends so that tile n - 3 leaves edge_gap edges
  // before the last pixel of the next tile row
  bit edge_armed = 0;
  int edge_gap = 2;
  int write_loads = 0;

  function automatic logic [FCFG_W-1:0] random_cfg();
    logic [63:0] r;
    r = {$urandom, $urandom};
    return r[FCFG_W-1:0];
  endfunction

  task automatic drive_idle();
    @(posedge clk);
    ing_pix_valid <= 1'b0;
    ing_pix_data <= PIX_W'($urandom);
    ing_pix_sat <= 1'($urandom);
    ing_pix_sof <= ($urandom_range(3) == 0);
    ing_pix_eol <= ($urandom_range(3) == 0);
    ing_pix_eof <= ($urandom_range(3) == 0);
    ing_frame_cfg <= random_cfg();
    ing_abort <= 1'b0;
    ing_abort_flags <= '0;
  endtask

  task automatic drive_abort(input logic [FFLAG_W-1:0] flags);
    @(posedge clk);
    ing_pix_valid <= 1'b0;
    ing_abort <= 1'b1;
    ing_abort_flags <= flags;
  endtask

  function automatic int clip_pixel(input int v);
    if (v < 0) return 0;
    if (v > 4095) return 4095;
    return v;
  endfunction

  function automatic int pixel_value(input int x, input int y);
    int lx;
    int ly;
    int shape;
    bit high;
    lx = x % TILE_SIZE;
    ly = y % TILE_SIZE;
    case (pattern)
      PAT_FLAT: return base_level;
      PAT_MAX: return 4095;
      PAT_RAMP:
      return (x * (pattern_param % 17) + y * (pattern_param / 17 % 13) + base_level) % 4096;
      PAT_EDGE: begin
        shape = (x / TILE_SIZE * 7 + y / TILE_SIZE * 3 + pattern_param) % 6;
        case (shape)
          0: high = (lx >= 8);
          1: high = (ly >= 8);
          2: high = (lx > ly);
          3: high = (lx + ly < 15);
          4: high = (lx >= 4 && lx < 12 && ly >= 4 && ly < 12);
          default: high = (lx % 8 < 2);
        endcase
        return high ? high_level : base_level;
      end
      PAT_CHECKER:
      return (((x >> (pattern_param % 4)) ^ (y >> (pattern_param % 4))) & 1) ? high_level : base_level;
      PAT_SPARSE: return ($urandom_range(99) < 8) ? 4095 : base_level;
      PAT_NOISE: return clip_pixel(base_level + $urandom_range(6) - 3);
      PAT_STRIPES: return ((ly / (1 + pattern_param % 3)) % 2) ? high_level : base_level;
      default: return $urandom_range(4095);
    endcase
  endfunction

  task automatic drive_pixel(input int x, input int y, input int w, input int h,
                             input logic [FCFG_W-1:0] cfg);
    int v;
    longint last_edge;
    while ($urandom_range(99) < bubble_pct) drive_idle();
    v = pixel_value(x, y);
    @(posedge clk);
    if (edge_armed && x == w - 1 && y % TILE_SIZE == TILE_SIZE - 1) begin
      // the next row's last pixel comes 16 * w edges later at full rate
      edge_armed = 0;
      last_edge = cyc + 1 + longint'(TILE_SIZE) * w;
      stall_from =
          max2(cyc + 2, cyc + 1 + ENC_FRONT_DELAY + longint'(w - 3 * TILE_SIZE) * TILE_SIZE - 100);
      stall_to = last_edge - edge_gap;
    end
    ing_pix_valid <= 1'b1;
    ing_pix_data  <= PIX_W'(v);
    case (pattern)
      PAT_MAX: ing_pix_sat <= 1'b1;
      PAT_FLAT, PAT_NOISE: ing_pix_sat <= 1'b0;
      default: ing_pix_sat <= ($urandom_range(99) < sat_pct);
    endcase
    ing_pix_sof <= (x == 0 && y == 0);
    ing_pix_eol <= (x == w - 1);
    ing_pix_eof <= (x == w - 1 && y == h - 1);
    ing_frame_cfg <= (x == 0 && y == 0) ? cfg : random_cfg();
    ing_abort <= pend_abort;
    ing_abort_flags <= pend_abort ? pend_abort_flags : '0;
    pend_abort = 0;
  endtask

  // One frame; abort_at is the pixel index whose place the abort takes
  // (-1 for none). With restart set, the abort goes out together with the
  // next frame's first pixel, as ingest does for a start of frame inside a
  // frame.
  task automatic send_frame(input int h_tiles, input int abort_at = -1,
                            input logic [FFLAG_W-1:0] flags = FFLAG_W'(1) << FFLAG_INGEST,
                            input bit restart = 0);
    int w;
    int h;
    logic [FCFG_W-1:0] cfg;
    w = TILE_SIZE * int'(cfg_width_tiles);
    h = TILE_SIZE * h_tiles;
    cfg = random_cfg();
    widths_seen[int'(cfg_width_tiles)] = 1;
    heights_seen[h_tiles] = 1;
    for (int idx = 0; idx < w * h; idx++) begin
      if (idx == abort_at) begin
        if (restart) begin
          pend_abort = 1;
          pend_abort_flags = flags;
        end else begin
          while ($urandom_range(99) < bubble_pct) drive_idle();
          drive_abort(flags);
        end
        return;
      end
      drive_pixel(idx % w, idx / w, w, h, cfg);
    end
  endtask

  task automatic idle(input int n);
    repeat (n) drive_idle();
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until the encoder has released everything expected
  task automatic drain();
    int waited;
    if (pend_abort) begin
      drive_abort(pend_abort_flags);
      pend_abort = 0;
    end
    drive_idle();
    waited = 0;
    while ((exp_q.size() != 0 || pend_row || enc_busy) && waited < DRAIN_LIMIT) begin
      drive_idle();
      waited++;
    end
    if (exp_q.size() != 0) fail($sformatf("%0d items never released", exp_q.size()));
    if (enc_busy) fail("busy after everything was released");
    idle(4);
  endtask

  task automatic wait_weight_idle();
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((!rst_n || reset_seen || enc_weight_busy !== 1'b0 || enc_busy === 1'b1 ||
                cmd_kind != CMD_NONE) && waited < IDLE_LIMIT);
    if (waited >= IDLE_LIMIT) fail("weight memory never idle");
  endtask

  task automatic weight_command(input int kind, input int row,
                                input logic [WEIGHT_ROW_W-1:0] data = '0);
    wait_weight_idle();
    @(posedge clk);
    hst_wrow <= WEIGHT_ROW_SEL_W'(row);
    hst_wdata <= data;
    hst_wcmd_write <= (kind == CMD_WRITE);
    hst_wcmd_read <= (kind == CMD_READ);
    hst_wcmd_fill <= (kind == CMD_FILL);
    @(posedge clk);
    hst_wcmd_write <= 1'b0;
    hst_wcmd_read  <= 1'b0;
    hst_wcmd_fill  <= 1'b0;
    wait_weight_idle();
  endtask

  task automatic disable_channel();
    drain();
    @(posedge clk);
    cfg_enable <= 1'b0;
    idle(3);
  endtask

  task automatic enable_channel();
    wait_weight_idle();
    @(posedge clk);
    cfg_enable <= 1'b1;
    idle(2);
  endtask

  task automatic read_back(input int rows);
    int row;
    for (int i = 0; i < rows; i++) begin
      row = (rows >= WEIGHT_ROWS) ? i : $urandom_range(WEIGHT_ROWS - 1);
      weight_command(CMD_READ, row);
    end
  endtask

  function automatic int random_kernel();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 9'h1FF;
      2: return int'(CONV1_KERNELS_RESET[CONV1_TAPS*$urandom_range(CONV1_FILTERS-1)+:CONV1_TAPS]);
      default: return $urandom_range(511);
    endcase
  endfunction

  function automatic int random_thresh();
    int r;
    case ($urandom_range(
        11
    ))
      0: return 0;
      1: return $urandom_range(1, 2000) * (($urandom_range(1) == 0) ? 1 : -1);
      2, 3, 4: return int'($urandom_range(120_000)) - 60_000;
      5, 6: return int'($urandom_range(400_000)) - 200_000;
      7: return ($urandom_range(1) == 0) ? 655_200 : -655_200;
      8: return ($urandom_range(1) == 0) ? 655_201 : -655_201;
      9: return T1_MIN;
      10: return T1_MAX;
      default: begin
        r = int'($urandom_range(T1_MAX - T1_MIN)) + T1_MIN;
        return r;
      end
    endcase
  endfunction

  // Every few loads, thresholds that fix the signature to all ones or zeros
  function automatic logic [WEIGHT_ROW_W-1:0] random_row(input int load);
    logic [WEIGHT_ROW_W-1:0] row;
    logic [  CONV2_T2_W-1:0] t2;
    row = WEIGHT_ROW_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (load % 6 == 3) begin
      row[WEIGHT_ROW_W-1:MAP_W] = 0;
      return row;
    end
    if (load % 6 == 5) begin
      row[WEIGHT_ROW_W-1:MAP_W] = CONV2_T2_W'($urandom_range(255, MAP_W + 1));
      return row;
    end
    case ($urandom_range(
        15
    ))
      0: row[MAP_W-1:0] = '0;
      1: row[MAP_W-1:0] = '1;
      default: ;
    endcase
    case ($urandom_range(
        15
    ))
      0: t2 = 0;
      1: t2 = 144;
      2: t2 = 145;
      3: t2 = 255;
      4: t2 = 1;
      5: t2 = CONV2_T2_W'($urandom);
      default: t2 = CONV2_T2_W'($urandom_range(84, 60));
    endcase
    row[WEIGHT_ROW_W-1:MAP_W] = t2;
    return row;
  endfunction

  // Conv1 from the ports, conv2 rows from the reset fill, host writes or a
  // FILL with a new seed; the channel must be disabled
  task automatic load_weights(input int mode);
    int kernel;
    int thresh;
    logic [CONV1_KERNELS_W-1:0] kernels;
    logic [CONV1_THRESH_W-1:0] thresholds;
    @(posedge clk);
    // Both vectors are built first and assigned once, because Verilator
    // lost some of the sixteen part-select assignments made in this loop
    for (int f = 0; f < CONV1_FILTERS; f++) begin
      kernel = (mode == WEIGHTS_RESET) ?
          int'(CONV1_KERNELS_RESET[CONV1_TAPS*f+:CONV1_TAPS]) : random_kernel();
      thresh = (mode == WEIGHTS_RESET) ? 0 : random_thresh();
      kernels[CONV1_TAPS*f+:CONV1_TAPS] = CONV1_TAPS'(kernel);
      thresholds[CONV1_RESP_W*f+:CONV1_RESP_W] = CONV1_RESP_W'(thresh);
      tbm_set_conv1(f, kernel, thresh);
    end
    cfg_conv1_kernels <= kernels;
    cfg_conv1_thresh  <= thresholds;
    case (mode)
      WEIGHTS_WRITE: begin
        for (int g = 0; g < WEIGHT_ROWS; g++) weight_command(CMD_WRITE, g, random_row(write_loads));
        write_loads++;
        read_back(8);
      end
      WEIGHTS_FILL: begin
        @(posedge clk);
        cfg_weight_seed <= $urandom;
        weight_command(CMD_FILL, 0);
        read_back(4);
      end
      default: begin
        @(posedge clk);
        cfg_weight_seed <= 32'h3B1D_0000;
        weight_command(CMD_FILL, 0);
      end
    endcase
  endtask

  task automatic reconfigure(input int w_tiles, input int mode = -1);
    disable_channel();
    @(posedge clk);
    cfg_width_tiles <= FRAME_TILES_W'(w_tiles);
    if (mode >= 0) load_weights(mode);
    enable_channel();
  endtask

  task automatic core_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    cfg_enable <= 1'b0;
    hst_wcmd_write <= 1'b0;
    hst_wcmd_read <= 1'b0;
    hst_wcmd_fill <= 1'b0;
    // the registers of the encoder block return to their reset values
    cfg_conv1_kernels <= CONV1_KERNELS_RESET;
    cfg_conv1_thresh <= '0;
    cfg_weight_seed <= 32'h3B1D_0000;
    for (int f = 0; f < CONV1_FILTERS; f++)
      tbm_set_conv1(f, int'(CONV1_KERNELS_RESET[CONV1_TAPS*f+:CONV1_TAPS]), 0);
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_weight_idle();
  endtask

  task automatic run_frames(input int n, input int h_tiles);
    for (int f = 0; f < n; f++) send_frame(h_tiles);
  endtask

  task automatic random_pattern();
    pattern = $urandom_range(NUM_PATTERNS - 1);
    base_level = $urandom_range(4095);
    high_level = $urandom_range(4095);
    pattern_param = $urandom_range(1000);
    sat_pct = $urandom_range(60);
  endtask

  // Tile n - 3 of a row leaves edge_gap edges before the last pixel of the
  // next tile row, in the same frame or as the first row of the next one
  task automatic overrun_edge(input int w_tiles, input int gap, input bit next_frame);
    reconfigure(w_tiles);
    bubble_pct = 0;
    ready_pct  = 100;
    edge_gap   = gap;
    edge_armed = 1;
    if (next_frame) begin
      // an abort in the second row gives a marker, or nothing after an overrun
      send_frame(1);
      send_frame(2, TILE_PIXELS * w_tiles + 5);
    end else begin
      send_frame(3);
    end
    drain();
    stall_from = -1;
    stall_to   = -1;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  int widths[7] = '{1, 2, 3, 5, 16, 63, 64};
  int edge_widths[4] = '{3, 4, 7, 64};
  int edge_runs_ok = 0;
  int edge_runs_over = 0;

  initial begin
    int seed;
    seed = TB_SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_weight_idle();

    // The reset fill, read back whole
    read_back(WEIGHT_ROWS);
    $display("reset fill read back at cycle %0d", cyc);

    // Every width class, reset weights, full rate
    ready_pct  = 100;
    bubble_pct = 0;
    foreach (widths[i]) begin
      reconfigure(widths[i]);
      pattern = PAT_RANDOM;
      run_frames(1, (widths[i] >= 16) ? 1 : 3);
    end
    $display("width sweep done at cycle %0d, %0d tiles", cyc, n_tiles);

    // Heights up to 1,024 lines
    reconfigure(1, WEIGHTS_WRITE);
    random_pattern();
    run_frames(1, MAX_TILE_ROWS);
    reconfigure(3, WEIGHTS_FILL);
    run_frames(1, 32);
    reconfigure(MAX_TILES, WEIGHTS_WRITE);
    random_pattern();
    run_frames(1, MAX_TILE_ROWS);
    $display("height sweep done at cycle %0d, %0d tiles", cyc, n_tiles);

    // Weight sets and patterns, with bubbles and random ready
    for (int s = 0; s < 12; s++) begin
      reconfigure((s % 4 == 3) ? 16 : $urandom_range(1, 6),
                  (s % 3 == 2) ? WEIGHTS_FILL : WEIGHTS_WRITE);
      bubble_pct = (s < 4) ? 0 : $urandom_range(40);
      ready_pct  = (s < 4) ? 100 : $urandom_range(60, 100);
      for (int p = 0; p < NUM_PATTERNS; p++) begin
        random_pattern();
        pattern = p;
        run_frames(1, (int'(cfg_width_tiles) >= 16) ? 1 : 2);
      end
    end
    drain();
    $display("pattern sweep done at cycle %0d, %0d tiles", cyc, n_tiles);

    // The tolerated stall and one cycle past it
    foreach (edge_widths[i]) begin
      for (int next_frame = 0; next_frame < 2; next_frame++) begin
        overrun_edge(edge_widths[i], 2, 1'(next_frame));
        edge_runs_ok++;
        overrun_edge(edge_widths[i], 1, 1'(next_frame));
        edge_runs_over++;
      end
    end
    $display("overrun edge done at cycle %0d, %0d tolerated, %0d overrun", cyc, n_edge_ok,
             n_edge_over);

    // Downstream stalls of random length, some long enough to overrun
    reconfigure(5, WEIGHTS_WRITE);
    bubble_pct = 0;
    ready_pct  = 100;
    for (int k = 0; k < 10; k++) begin
      random_pattern();
      fork
        send_frame(3);
        begin
          wait_cycles(TILE_SIZE * 80 + $urandom_range(1200));
          stall_from = cyc;
          stall_to   = cyc + ((k % 3 == 2) ? $urandom_range(800, 3000) : $urandom_range(50, 700));
        end
      join
      if (k % 2 == 1) drain();
    end
    drain();
    stall_from = -1;
    stall_to   = -1;
    $display("stalls done at cycle %0d, %0d overruns, %0d timing-dependent rows", cyc,
             n_abort_overrun, n_ambiguous);

    // Aborts from ingest at many points of a frame
    reconfigure(2, WEIGHTS_FILL);
    pattern = PAT_RANDOM;
    for (int k = 0; k < 24; k++) begin
      int w;
      int at;
      logic [FFLAG_W-1:0] flags;
      w = 32;
      case (k % 8)
        0: at = 0;
        1: at = w * 5 + 7;
        2: at = w * 15 + w - 1;
        3: at = w * 16;
        4: at = w * 16 + 1;
        5: at = w * 31 + w - 1;
        6: at = w * 40 + 3;
        default: at = w * 48 - 1;
      endcase
      flags = (k % 3 == 1) ? FFLAG_W'(1) << FFLAG_WATCHDOG : FFLAG_W'(1) << FFLAG_INGEST;
      bubble_pct = (k >= 8) ? 25 : 0;
      ready_pct = (k >= 16) ? 50 : 100;
      send_frame(3, at, flags, (k % 2) == 1);
      if (k % 4 == 3) idle($urandom_range(300));
      if (k % 8 == 7) drain();
    end
    drain();
    $display("aborts done at cycle %0d", cyc);

    // Disable in mid row and with tiles pending, then clean frames; the
    // weights stay
    bubble_pct = 10;
    ready_pct  = 80;
    for (int k = 0; k < 4; k++) begin
      reconfigure(3, (k == 0) ? WEIGHTS_WRITE : -1);
      if (k >= 2) begin
        stall_from = cyc + 16 * 48 + 50;
        stall_to   = stall_from + 600;
      end
      fork
        send_frame(2);
        begin
          wait_cycles(16 * 48 + 200 * k + 5 + $urandom_range(20));
          @(posedge clk);
          cfg_enable <= 1'b0;
          wait_cycles(4);
          @(posedge clk);
          cfg_enable <= 1'b1;
        end
      join
      idle(2);
      stall_from = -1;
      stall_to   = -1;
      run_frames(1, 2);
    end
    disable_channel();
    read_back(4);
    enable_channel();

    // Reset in mid traffic: the weights are filled again from the reset seed
    for (int k = 0; k < 2; k++) begin
      reconfigure(2, WEIGHTS_WRITE);
      fork
        send_frame(3);
        begin
          wait_cycles(16 * 32 + 300 * k + 11);
          core_reset();
        end
      join
      read_back(6);
      @(posedge clk);
      cfg_width_tiles <= FRAME_TILES_W'(2);
      enable_channel();
      idle(2);
      run_frames(1, 2);
    end
    drain();
    $display("disable and reset done at cycle %0d", cyc);

    // Random mix
    for (int k = 0; k < 80; k++) begin
      int h_tiles;
      int at;
      if (k % 5 == 0) reconfigure($urandom_range(1, 8), $urandom_range(WEIGHTS_FILL));
      h_tiles = $urandom_range(1, 3);
      random_pattern();
      bubble_pct = $urandom_range(40);
      ready_pct = $urandom_range(50, 100);
      at = ($urandom_range(3) == 0) ?
          $urandom_range(TILE_PIXELS * h_tiles * int'(cfg_width_tiles) - 1) : -1;
      send_frame(h_tiles, at, ($urandom_range(1
                 ) != 0) ? FFLAG_W'(1) << FFLAG_WATCHDOG : FFLAG_W'(1) << FFLAG_INGEST,
                 1'($urandom_range(1)));
      if ($urandom_range(3) == 0) idle($urandom_range(500));
    end
    drain();

    // Everything above must have been exercised for the run to count
    if (n_tiles < 2000) fail($sformatf("only %0d tiles checked", n_tiles));
    if (n_end < 60) fail($sformatf("only %0d end markers", n_end));
    if (n_abort_ingest < 5) fail("too few ingest aborts with a record");
    if (n_abort_wdg < 3) fail("too few watchdog aborts with a record");
    if (n_abort_overrun < edge_runs_over) fail("too few overruns");
    if (n_overrun_pulses != n_abort_overrun) fail("overrun pulses and markers differ");
    if (n_edge_ok != edge_runs_ok)
      fail($sformatf("%0d of %0d rows met the tolerated stall exactly", n_edge_ok, edge_runs_ok));
    if (n_edge_over != edge_runs_over)
      fail($sformatf("%0d of %0d rows met the first overrunning stall", n_edge_over, edge_runs_over
           ));
    if (n_sig_mixed < 500) fail("too few signatures with both bit values");
    if (n_sig_zero < 3 || n_sig_ones < 3) fail("too few all-zero or all-one signatures");
    if (n_full_sat < 5) fail("too few fully saturated tiles");
    if (n_back_to_back < 10) fail("too few tiles released back to back after a stall");
    if (n_paced_late > 0)
      fail($sformatf("%0d paced tiles not offered at their due edge (one edge late)", n_paced_late
           ));
    if (n_other_late > 0)
      fail($sformatf("%0d first tiles or markers offered one edge after their bound", n_other_late
           ));
    if (n_exact_due < 100) fail("too few releases exactly at the due time");
    if (n_late_row < 10) fail("too few releases of a row behind the next frame");
    if (n_flushed < 1) fail("disable or reset flushed nothing");
    if (n_reads < 120) fail("too few weight rows read back");
    if (n_writes < 128 || n_fills < 4 || n_reset_fills < 3) fail("too few weight writes or fills");
    foreach (widths[i]) if (!widths_seen.exists(widths[i])) fail("a width class was not run");
    if (!heights_seen.exists(MAX_TILE_ROWS)) fail("no frame of 1,024 lines");

    $display("checked %0d tiles, %0d end, %0d ingest, %0d watchdog, %0d overrun markers", n_tiles,
             n_end, n_abort_ingest, n_abort_wdg, n_abort_overrun);
    $display("signatures: %0d mixed, %0d zero, %0d all ones; %0d saturated tiles", n_sig_mixed,
             n_sig_zero, n_sig_ones, n_full_sat);
    $display("%0d back to back, %0d on time, %0d late rows, %0d timing-dependent rows",
             n_back_to_back, n_exact_due, n_late_row, n_ambiguous);
    $display("weights: %0d rows read back, %0d written, %0d fills, %0d reset fills", n_reads,
             n_writes, n_fills, n_reset_fills);
    foreach (late_hist[d])
    $display("%0d paced tiles left %0d edges after their due edge", late_hist[d], d);
    if (errors == 0) begin
      $display("PASS tb_encoder");
      $finish;
    end else begin
      $display("FAIL tb_encoder: %s", first_error);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
