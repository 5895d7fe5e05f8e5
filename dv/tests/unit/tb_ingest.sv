// Unit test of mlg_ingest and its watchdog against a model of the frame, dead-pixel and watchdog rules
module tb;

  localparam int NUM_CHANNELS = 1;
  localparam int BANK_DEPTH = 4096;
  localparam int FCFG_W = 54;
  localparam int FCFG_SWAP = 2;
  localparam int DEAD_ENTRIES = 16;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int WDG_W = 24;
  // Pipeline latency of a pixel or an abort, and of a frame end decision
  localparam int PIX_LATENCY = 3;
  localparam int DECISION_DELAY = 2;
  // An error report leaves two cycles after its pixel, or one more behind another
  localparam int ERR_EARLIEST = 2;
  localparam int ERR_LATEST = 3;
  localparam int SOF_EARLIEST = 1;
  localparam int SOF_LATEST = 3;
  // The watchdog's fire leaves its register one cycle after its firing cycle
  localparam int WDG_LATENCY = 1;
  localparam int IMG_MAX = 64;

  localparam logic [2:0] MAL_SOF_IN_FRAME = 3'd0;
  localparam logic [2:0] MAL_SHORT_LINE = 3'd1;
  localparam logic [2:0] MAL_LONG_LINE = 3'd2;
  localparam logic [2:0] MAL_EARLY_EOF = 3'd3;
  localparam logic [2:0] MAL_LATE_EOF = 3'd4;
  localparam logic [2:0] MAL_MISSING_SOF = 3'd5;
  localparam logic [2:0] FLAG_WATCHDOG = 3'b010;
  localparam logic [2:0] FLAG_INGEST = 3'b100;

  typedef enum int {
    M_IDLE,
    M_FRAME,
    M_DROP
  } mstate_t;

  // An idle beat holds pix_tvalid low for one cycle
  typedef struct packed {
    logic        idle;
    logic [15:0] data;
    logic        sof;
    logic        eol;
    logic        eof;
  } beat_t;

  typedef struct packed {
    int                due;
    logic              is_abort;
    logic [2:0]        flags;
    logic [11:0]       data;
    logic              sat;
    logic              sof;
    logic              eol;
    logic              eof;
    logic [FCFG_W-1:0] cfg;
  } out_t;

  typedef struct packed {
    int         cycle;
    logic [2:0] kind;
  } err_t;

  // DUT signals
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [15:0] pix_tdata = '0;
  logic [1:0] pix_tuser = '0;
  logic pix_tlast = 1'b0;
  logic pix_tvalid = 1'b0;
  logic pix_tready;
  logic cfg_enable = 1'b0;
  logic [6:0] cfg_width_tiles = 7'd2;
  logic [6:0] cfg_height_tiles = 7'd2;
  logic [11:0] cfg_sat_level = 12'hFFF;
  logic [11:0] cfg_fill = 12'h000;
  logic [DEAD_ENTRIES*32-1:0] cfg_dead_table = '0;
  logic [FCFG_W-1:0] cfg_frame_cfg = '0;
  logic [WDG_W-1:0] cfg_wdg_limit = '0;
  logic hst_wdg_fire;
  logic wdg_fire;
  logic tb_wdg_fire = 1'b0;
  logic tlm_frame_done = 1'b0;
  logic ing_pix_valid;
  logic [11:0] ing_pix_data;
  logic ing_pix_sat;
  logic ing_pix_sof;
  logic ing_pix_eol;
  logic ing_pix_eof;
  logic [FCFG_W-1:0] ing_frame_cfg;
  logic ing_abort;
  logic [2:0] ing_abort_flags;
  logic ing_frame_end;
  logic ing_err_valid;
  logic [2:0] ing_err_kind;
  logic ing_sof_taken;
  logic ing_in_frame;
  logic ing_pix_accepted;
  logic ing_overload;

  mlg_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pix_tdata       (pix_tdata),
      .pix_tuser       (pix_tuser),
      .pix_tlast       (pix_tlast),
      .pix_tvalid      (pix_tvalid),
      .pix_tready      (pix_tready),
      .cfg_enable      (cfg_enable),
      .cfg_width_tiles (cfg_width_tiles),
      .cfg_height_tiles(cfg_height_tiles),
      .cfg_sat_level   (cfg_sat_level),
      .cfg_fill        (cfg_fill),
      .cfg_dead_table  (cfg_dead_table),
      .cfg_frame_cfg   (cfg_frame_cfg),
      .hst_wdg_fire    (hst_wdg_fire),
      .tlm_frame_done  (tlm_frame_done),
      .ing_pix_valid   (ing_pix_valid),
      .ing_pix_data    (ing_pix_data),
      .ing_pix_sat     (ing_pix_sat),
      .ing_pix_sof     (ing_pix_sof),
      .ing_pix_eol     (ing_pix_eol),
      .ing_pix_eof     (ing_pix_eof),
      .ing_frame_cfg   (ing_frame_cfg),
      .ing_abort       (ing_abort),
      .ing_abort_flags (ing_abort_flags),
      .ing_frame_end   (ing_frame_end),
      .ing_err_valid   (ing_err_valid),
      .ing_err_kind    (ing_err_kind),
      .ing_sof_taken   (ing_sof_taken),
      .ing_in_frame    (ing_in_frame),
      .ing_pix_accepted(ing_pix_accepted),
      .ing_overload    (ing_overload)
  );

  // The watchdog as the host wires it, beside fire pulses of the testbench's own
  mlg_watchdog #(
      .LIMIT_W(WDG_W)
  ) u_watchdog (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_wdg_limit   (cfg_wdg_limit),
      .ing_in_frame    (ing_in_frame),
      .ing_pix_accepted(ing_pix_accepted),
      .hst_wdg_fire    (wdg_fire)
  );

  assign hst_wdg_fire = wdg_fire | tb_wdg_fire;

  always #5 clk = ~clk;

  // Test state
  int cycle = 0;
  int errors = 0;
  bit done = 1'b0;
  beat_t source[$];
  int bubble_pct = 0;
  bit hold_source = 1'b0;
  bit churn_cfg = 1'b0;
  bit hold_swap = 1'b0;
  int wdg_request = 0;
  int wdg_random_pct = 0;
  // Fire of the testbench in the current cycle, on the port one cycle later
  logic wdg_pulse = 1'b0;
  int enable_stable = 0;

  // Model state
  mstate_t m_state = M_IDLE;
  int m_x = 0;
  int m_y = 0;
  logic [11:0] m_prev_out = '0;
  out_t exp_out[$];
  int exp_frame_end[$];
  err_t exp_err[$];
  int exp_sof[$];
  bit m_held_last = 1'b0;
  int m_wdg_count = 0;
  bit m_wdg_due = 1'b0;
  bit m_wdg_fire_last = 1'b0;
  bit accepted_last = 1'b0;
  bit rst_last = 1'b0;
  int m_flight = 0;
  int exp_overload = 0;

  // Telemetry stand-in: each frame end's record is taken a little later,
  // unless the test holds the records back
  localparam int FLIGHT_LIMIT = 4;
  int done_due[$];
  bit hold_done = 1'b0;

  // Event counts of the DUT, for the directed checks
  int n_err[6];
  int n_frame_end = 0;
  int n_abort = 0;
  int n_abort_wdg = 0;
  int n_pix = 0;
  int n_sof_taken = 0;
  int n_accepted = 0;
  int n_overload = 0;
  int n_wdg_fire = 0;
  int total_frame_end = 0;
  int total_pix = 0;
  int total_err = 0;
  int total_kind[6];
  int total_wdg = 0;
  int total_wdg_fire = 0;

  // Output image of the last frame, for the spot checks
  logic [11:0] img_data[IMG_MAX][IMG_MAX];
  logic img_sat[IMG_MAX][IMG_MAX];
  int img_x = 0;
  int img_y = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_ingest: cycle %0d: %s", cycle, reason);
  endtask

  function automatic int width_pix();
    return 16 * int'(cfg_width_tiles);
  endfunction

  function automatic int height_pix();
    return 16 * int'(cfg_height_tiles);
  endfunction

  // Dead-pixel rule
  function automatic bit is_dead(input int x, input int y);
    logic [31:0] entry;
    for (int e = 0; e < DEAD_ENTRIES; e++) begin
      entry = cfg_dead_table[32*e+:32];
      if (entry[31] && x == int'(entry[9:0]) && (entry[30] || y == int'(entry[25:16]))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Model actions
  task automatic m_abort(input logic [2:0] flags, input int now);
    out_t o;
    o = '0;
    o.due = now + PIX_LATENCY;
    o.is_abort = 1'b1;
    o.flags = flags;
    exp_out.push_back(o);
    if (m_y >= 16) exp_frame_end.push_back(now + DECISION_DELAY);
    m_state = M_DROP;
  endtask

  task automatic m_error(input logic [2:0] kind, input int now);
    err_t e;
    e.cycle = now;
    e.kind  = kind;
    exp_err.push_back(e);
  endtask

  task automatic m_pixel(input beat_t b, input int now);
    bit first;
    bit x_last;
    bit frame_last;
    logic [2:0] kind;
    bit bad;
    out_t o;
    int w;
    int h;
    w = width_pix();
    h = height_pix();
    first = 1'b0;

    if (m_state == M_FRAME && b.sof) begin
      m_error(MAL_SOF_IN_FRAME, now);
      m_abort(FLAG_INGEST, now);
    end
    if (m_state != M_FRAME) begin
      if (!b.sof) begin
        if (m_state == M_IDLE) begin
          m_error(MAL_MISSING_SOF, now);
          m_state = M_DROP;
        end
        return;
      end
      first = 1'b1;
      m_x   = 0;
      m_y   = 0;
    end

    x_last = (m_x == w - 1);
    frame_last = x_last && (m_y == h - 1);
    bad = 1'b1;
    if (b.eol && !x_last) kind = MAL_SHORT_LINE;
    else if (x_last && !b.eol) kind = MAL_LONG_LINE;
    else if (b.eof && !frame_last) kind = MAL_EARLY_EOF;
    else if (frame_last && !b.eof) kind = MAL_LATE_EOF;
    else bad = 1'b0;

    if (bad) begin
      m_error(kind, now);
      if (first) m_state = M_DROP;
      else m_abort(FLAG_INGEST, now);
      return;
    end

    // Frame limit at the pixel that would give the frame its record
    if (x_last && m_y == 15) begin
      if (m_flight >= FLIGHT_LIMIT) begin
        exp_overload++;
        m_abort(FLAG_INGEST, now);
        return;
      end
      m_flight++;
    end

    o = '0;
    o.due = now + PIX_LATENCY;
    if (is_dead(m_x, m_y)) begin
      o.data = (m_x == 0) ? cfg_fill : m_prev_out;
      o.sat  = 1'b0;
    end else begin
      o.data = b.data[11:0];
      o.sat  = (b.data[11:0] >= cfg_sat_level);
    end
    m_prev_out = o.data;
    o.sof = first;
    o.eol = x_last;
    o.eof = frame_last;
    o.cfg = first ? cfg_frame_cfg : '0;
    exp_out.push_back(o);
    if (first) begin
      // only a frame that sampled a pending swap request reports taking it
      if (cfg_frame_cfg[FCFG_SWAP]) exp_sof.push_back(now);
      m_state = M_FRAME;
    end
    if (frame_last) begin
      exp_frame_end.push_back(now + DECISION_DELAY);
      m_state = M_IDLE;
    end else if (x_last) begin
      m_x = 0;
      m_y++;
    end else begin
      m_x++;
    end
  endtask

  // Watchdog rule: count the cycles in which a partial frame is held and no
  // pixel is accepted, restart at every pixel, and fire in the cycle after
  // the count reaches the limit
  task automatic m_watchdog_count(input bit held, input bit accepted);
    if (held && !accepted && cfg_wdg_limit != 0) begin
      m_wdg_count++;
      if (m_wdg_count == int'(cfg_wdg_limit)) begin
        m_wdg_due   = 1'b1;
        m_wdg_count = 0;
      end
    end else begin
      m_wdg_count = 0;
    end
  endtask

  task automatic m_reset();
    m_state = M_IDLE;
    m_flight = 0;
    m_wdg_count = 0;
    m_wdg_due = 1'b0;
    m_wdg_fire_last = 1'b0;
    m_held_last = 1'b0;
    m_x = 0;
    m_y = 0;
    exp_out.delete();
    exp_frame_end.delete();
    exp_err.delete();
    exp_sof.delete();
  endtask

  // Compare the DUT outputs of this cycle with the model
  task automatic check_outputs();
    bit   abort_due;
    bit   pix_due;
    out_t abort_exp;
    out_t pix_exp;
    abort_due = 1'b0;
    pix_due   = 1'b0;
    while (exp_out.size() > 0 && exp_out[0].due <= cycle) begin
      out_t o;
      o = exp_out.pop_front();
      if (o.due < cycle) fail("missed an expected output");
      else if (o.is_abort) begin
        if (abort_due || pix_due) fail("model order: two aborts or abort after pixel");
        abort_due = 1'b1;
        abort_exp = o;
      end else begin
        if (pix_due) fail("model order: two pixels in a cycle");
        pix_due = 1'b1;
        pix_exp = o;
      end
    end

    if (ing_abort !== abort_due) fail($sformatf("abort %b, expected %b", ing_abort, abort_due));
    else if (abort_due && ing_abort_flags !== abort_exp.flags) begin
      fail($sformatf("abort flags %b, expected %b", ing_abort_flags, abort_exp.flags));
    end
    if (ing_pix_valid !== pix_due)
      fail($sformatf("pixel valid %b, expected %b", ing_pix_valid, pix_due));
    else if (pix_due) begin
      if ({ing_pix_data, ing_pix_sat, ing_pix_sof, ing_pix_eol, ing_pix_eof} !==
          {pix_exp.data, pix_exp.sat, pix_exp.sof, pix_exp.eol, pix_exp.eof}) begin
        fail($sformatf(
             "pixel %h sat %b sof %b eol %b eof %b, expected %h %b %b %b %b",
             ing_pix_data,
             ing_pix_sat,
             ing_pix_sof,
             ing_pix_eol,
             ing_pix_eof,
             pix_exp.data,
             pix_exp.sat,
             pix_exp.sof,
             pix_exp.eol,
             pix_exp.eof
             ));
      end
      if (pix_exp.sof && ing_frame_cfg !== pix_exp.cfg) begin
        fail($sformatf("frame cfg %h, expected %h", ing_frame_cfg, pix_exp.cfg));
      end
    end

    // Frame end decision, exact cycle
    if (exp_frame_end.size() > 0 && exp_frame_end[0] < cycle) begin
      fail("missed a frame end");
      void'(exp_frame_end.pop_front());
    end
    if (exp_frame_end.size() > 0 && exp_frame_end[0] == cycle) begin
      if (!ing_frame_end) fail("frame end expected");
      void'(exp_frame_end.pop_front());
    end else if (ing_frame_end) begin
      fail("unexpected frame end");
    end

    // Error reports, in order, within their window
    if (ing_err_valid) begin
      if (exp_err.size() == 0) fail($sformatf("unexpected error kind %0d", ing_err_kind));
      else begin
        err_t e;
        e = exp_err.pop_front();
        if (ing_err_kind !== e.kind)
          fail($sformatf("error kind %0d, expected %0d", ing_err_kind, e.kind));
        if (cycle < e.cycle + ERR_EARLIEST || cycle > e.cycle + ERR_LATEST)
          fail("error report out of its window");
      end
    end
    if (exp_err.size() > 0 && exp_err[0].cycle + ERR_LATEST < cycle) begin
      fail($sformatf("missed error kind %0d", exp_err[0].kind));
      void'(exp_err.pop_front());
    end

    // Start of frame taken
    if (ing_sof_taken) begin
      if (exp_sof.size() == 0) fail("unexpected sof_taken");
      else begin
        int c;
        c = exp_sof.pop_front();
        if (cycle < c + SOF_EARLIEST || cycle > c + SOF_LATEST) fail("sof_taken out of its window");
      end
    end
    if (exp_sof.size() > 0 && exp_sof[0] + SOF_LATEST < cycle) begin
      fail("missed sof_taken");
      void'(exp_sof.pop_front());
    end

    // Status, and the watchdog's fire, exact cycle
    if (ing_pix_accepted !== accepted_last) fail("pix_accepted differs");
    if (enable_stable >= 3 && ing_in_frame !== m_held_last) begin
      fail($sformatf("in_frame %b, expected %b", ing_in_frame, m_held_last));
    end
    if (wdg_fire !== m_wdg_fire_last) begin
      fail($sformatf("watchdog fire %b, expected %b", wdg_fire, m_wdg_fire_last));
    end
  endtask

  // Count DUT events and collect the output image
  task automatic count_outputs();
    if (ing_err_valid) begin
      n_err[ing_err_kind]++;
      total_kind[ing_err_kind]++;
      total_err++;
    end
    if (ing_frame_end) begin
      n_frame_end++;
      total_frame_end++;
    end
    if (ing_abort) begin
      n_abort++;
      if (ing_abort_flags == FLAG_WATCHDOG) begin
        n_abort_wdg++;
        total_wdg++;
      end
    end
    if (ing_sof_taken) n_sof_taken++;
    if (ing_overload) n_overload++;
    if (wdg_fire) begin
      n_wdg_fire++;
      total_wdg_fire++;
    end
    if (ing_pix_valid) begin
      n_pix++;
      total_pix++;
      if (ing_pix_sof) begin
        img_x = 0;
        img_y = 0;
      end
      if (img_x < IMG_MAX && img_y < IMG_MAX) begin
        img_data[img_y][img_x] = ing_pix_data;
        img_sat[img_y][img_x]  = ing_pix_sat;
      end
      if (ing_pix_eol) begin
        img_x = 0;
        img_y++;
      end else begin
        img_x++;
      end
    end
  endtask

  // Scoreboard and model, on the rising edge with the values of the ending cycle
  always @(posedge clk) begin
    bit accepted;
    beat_t b;
    accepted = pix_tvalid && pix_tready;
    b.idle = 1'b0;
    b.data = pix_tdata;
    b.sof = pix_tuser[0];
    b.eol = pix_tuser[1];
    b.eof = pix_tlast;

    if (!rst_n) begin
      m_reset();
      if (pix_tready !== 1'b0) fail("ready high in reset");
      if (ing_pix_valid || ing_abort || ing_frame_end || ing_err_valid || ing_sof_taken)
        fail("output active in reset");
      accepted_last <= 1'b0;
    end else begin
      if (rst_last && pix_tready !== 1'b1) fail("ready low out of reset");
      check_outputs();
      count_outputs();
      if (accepted) n_accepted++;

      // The fire of this cycle aborts before its pixel is taken
      m_wdg_fire_last = m_wdg_due;
      if (cfg_enable) begin
        if (tlm_frame_done && m_flight > 0) m_flight--;
        if ((wdg_pulse || m_wdg_due) && m_state == M_FRAME) m_abort(FLAG_WATCHDOG, cycle);
        m_wdg_due   = 1'b0;
        m_held_last = (m_state == M_FRAME);
        m_watchdog_count(m_held_last, accepted);
        if (accepted) m_pixel(b, cycle);
        if (ing_frame_end) done_due.push_back(cycle + $urandom_range(1, 40));
      end else begin
        m_state = M_IDLE;
        m_flight = 0;
        m_wdg_count = 0;
        m_wdg_due = 1'b0;
        m_held_last = 1'b0;
      end
      accepted_last <= accepted;
    end
    rst_last <= rst_n;
    cycle <= cycle + 1;
  end

  // Enable history for the in_frame check
  logic enable_last = 1'b0;
  always @(posedge clk) begin
    if (cfg_enable != enable_last || !rst_n) enable_stable <= 0;
    else if (enable_stable < 100) enable_stable <= enable_stable + 1;
    enable_last <= cfg_enable;
  end

  always @(negedge clk) begin
    tlm_frame_done <= 1'b0;
    if (!rst_n || !cfg_enable) begin
      done_due.delete();
    end else if (!hold_done && done_due.size() > 0 && done_due[0] <= cycle) begin
      void'(done_due.pop_front());
      tlm_frame_done <= 1'b1;
    end
  end

  // Source, watchdog pulses and frame settings, driven on the falling edge
  always @(negedge clk) begin
    bit taken;
    taken = pix_tvalid && pix_tready;
    if (!pix_tvalid || taken) begin
      beat_t b;
      b.idle = 1'b1;
      if (source.size() > 0 && !hold_source && $urandom_range(0, 99) >= bubble_pct) begin
        b = source.pop_front();
      end
      if (!b.idle) begin
        pix_tdata  <= b.data;
        pix_tuser  <= {b.eol, b.sof};
        pix_tlast  <= b.eof;
        pix_tvalid <= 1'b1;
      end else begin
        pix_tvalid <= 1'b0;
        pix_tdata  <= 16'($urandom);
        pix_tuser  <= 2'($urandom);
        pix_tlast  <= 1'($urandom);
      end
    end
    // Our own fire pulses stand in for the watchdog only while it is off,
    // and like its fire they never come in two cycles in a row
    tb_wdg_fire <= wdg_pulse;
    if (wdg_pulse || cfg_wdg_limit != 0) begin
      wdg_pulse <= 1'b0;
    end else if (wdg_request > 0) begin
      wdg_pulse   <= 1'b1;
      wdg_request <= 0;
    end else begin
      wdg_pulse <= ($urandom_range(0, 9999) < wdg_random_pct);
    end
    if (churn_cfg) cfg_frame_cfg <= {22'($urandom), $urandom} | (FCFG_W'(hold_swap) << FCFG_SWAP);
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES && !done) begin
      $display("FAIL tb_ingest: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stream builders
  function automatic beat_t make_beat(input int x, input int y, input int w, input int h);
    beat_t b;
    int pick;
    pick = $urandom_range(0, 9);
    b.idle = 1'b0;
    b.data = (pick < 2) ? {4'($urandom), 12'hFFF} : (pick < 4) ? {4'($urandom), 12'h000} : 16'($urandom);
    b.sof = (x == 0 && y == 0);
    b.eol = (x == w - 1);
    b.eof = (x == w - 1 && y == h - 1);
    return b;
  endfunction

  task automatic push_frame(input int w, input int h);
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) source.push_back(make_beat(x, y, w, h));
  endtask

  task automatic push_idle(input int cycles);
    beat_t b;
    b = '0;
    b.idle = 1'b1;
    repeat (cycles) source.push_back(b);
  endtask

  // A frame with faults: each beat may lose or gain a marker, vanish or repeat
  task automatic push_faulty_frame(input int w, input int h, input int fault_per_mille,
                                   input int cut_at);
    int count;
    count = 0;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        beat_t b;
        b = make_beat(x, y, w, h);
        if (cut_at > 0 && count >= cut_at) return;
        count++;
        if ($urandom_range(0, 999) < fault_per_mille) begin
          case ($urandom_range(
              0, 4
          ))
            0: b.sof = ~b.sof;
            1: b.eol = ~b.eol;
            2: b.eof = ~b.eof;
            3: continue;
            default: source.push_back(b);
          endcase
        end
        source.push_back(b);
      end
    end
  endtask

  task automatic wait_drained();
    int limit;
    limit = 0;
    // A held frame that the watchdog will cut counts as traffic
    while ((source.size() > 0 || pix_tvalid || exp_out.size() > 0 || exp_frame_end.size() > 0 ||
            exp_err.size() > 0 || exp_sof.size() > 0 ||
            (cfg_enable && cfg_wdg_limit != 0 && (m_state == M_FRAME || m_wdg_due))) &&
           limit < 200000) begin
      @(posedge clk);
      limit++;
    end
    repeat (6) @(posedge clk);
    if (limit >= 200000) fail("stream did not drain");
  endtask

  task automatic clear_counts();
    for (int k = 0; k < 6; k++) n_err[k] = 0;
    n_frame_end = 0;
    n_abort = 0;
    n_abort_wdg = 0;
    n_pix = 0;
    n_sof_taken = 0;
    n_accepted = 0;
    n_overload = 0;
    n_wdg_fire = 0;
    exp_overload = 0;
  endtask

  // Hand-derived counts of a directed case
  task automatic expect_counts(input string name, input int pix, input int aborts,
                               input int frame_ends, input int sof_taken, input int err0,
                               input int err1, input int err2, input int err3, input int err4,
                               input int err5);
    wait_drained();
    if (n_overload != exp_overload)
      fail($sformatf(
           "%s: %0d frames dropped at the limit, expected %0d", name, n_overload, exp_overload));
    if (n_pix != pix || n_abort != aborts || n_frame_end != frame_ends || n_sof_taken != sof_taken ||
        n_err[0] != err0 || n_err[1] != err1 || n_err[2] != err2 || n_err[3] != err3 || n_err[4] != err4 ||
        n_err[5] != err5) begin
      fail($sformatf(
           "%s: pix %0d aborts %0d ends %0d sofs %0d errs %0d %0d %0d %0d %0d %0d",
           name,
           n_pix,
           n_abort,
           n_frame_end,
           n_sof_taken,
           n_err[0],
           n_err[1],
           n_err[2],
           n_err[3],
           n_err[4],
           n_err[5]
           ));
    end
    clear_counts();
  endtask

  // Settings that are locked while enabled change with the channel off
  task automatic set_enable(input bit value);
    hold_source = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    cfg_enable  = value;
    hold_source = 1'b0;
    @(negedge clk);
  endtask

  task automatic set_geometry(input int w_tiles, input int h_tiles);
    wait_drained();
    set_enable(1'b0);
    cfg_width_tiles  = 7'(w_tiles);
    cfg_height_tiles = 7'(h_tiles);
    set_enable(1'b1);
  endtask

  function automatic logic [31:0] dead_entry(input int column, input int row, input bit whole,
                                             input bit valid);
    return {valid, whole, 4'b0, 10'(row), 6'b0, 10'(column)};
  endfunction

  task automatic random_dead_table(input int w, input int h);
    for (int e = 0; e < DEAD_ENTRIES; e++) begin
      cfg_dead_table[32*e+:32] = dead_entry(
          $urandom_range(
              0, w
          ),
          $urandom_range(
              0, h - 1
          ),
          $urandom_range(
              0, 5
          ) == 0,
          $urandom_range(
              0, 3) != 0
      );
    end
    // A chain of three along one line, and one in column 0
    cfg_dead_table[0+:32]  = dead_entry(0, $urandom_range(0, h - 1), 1'b0, 1'b1);
    cfg_dead_table[32+:32] = dead_entry(w / 2, 3, 1'b0, 1'b1);
    cfg_dead_table[64+:32] = dead_entry(w / 2 + 1, 3, 1'b0, 1'b1);
    cfg_dead_table[96+:32] = dead_entry(w / 2 + 2, 3, 1'b0, 1'b1);
  endtask

  // Directed cases on a 32x48 frame (2x3 tiles)
  task automatic directed_cases();
    int w;
    int h;
    w = 32;
    h = 48;
    set_geometry(2, 3);
    clear_counts();
    // every frame samples a swap request, so each passed start reports it
    hold_swap = 1'b1;
    cfg_frame_cfg[FCFG_SWAP] = 1'b1;

    // Clean frame
    push_frame(w, h);
    expect_counts("clean", w * h, 0, 1, 1, 0, 0, 0, 0, 0, 0);

    // Short line in line 20, then recovery on the next start of frame
    push_faulty_frame(w, h, 0, 20 * w + 6);
    source[$].eol = 1'b1;
    for (int i = 0; i < 40; i++) source.push_back(make_beat(i % w, 21 + i / w, w, h));
    push_frame(w, h);
    expect_counts("short line", 20 * w + 5 + w * h, 1, 2, 2, 0, 1, 0, 0, 0, 0);

    // Long line in line 3: no record
    push_faulty_frame(w, h, 0, 3 * w + w);
    source[$].eol = 1'b0;
    push_frame(w, h);
    expect_counts("long line", 3 * w + w - 1 + w * h, 1, 1, 2, 0, 0, 1, 0, 0, 0);

    // Missing start of frame from idle
    push_frame(w, h);
    source[source.size()-w*h].sof = 1'b0;
    push_frame(w, h);
    expect_counts("missing sof", w * h, 0, 1, 1, 0, 0, 0, 0, 0, 1);

    // Start of frame in line 17 restarts a frame that then completes
    push_faulty_frame(w, h, 0, 17 * w + 4);
    push_frame(w, h);
    expect_counts("sof in frame", 17 * w + 4 + w * h, 1, 2, 2, 1, 0, 0, 0, 0, 0);

    // Start of frame with end of line: two errors, the new frame passes nothing
    push_faulty_frame(w, h, 0, 2 * w + 4);
    source.push_back(beat_t'{idle: 1'b0, data: 16'h0123, sof: 1'b1, eol: 1'b1, eof: 1'b0});
    source.push_back(make_beat(1, 0, w, h));
    push_frame(w, h);
    expect_counts("sof with eol", 2 * w + 4 + w * h, 1, 1, 2, 1, 1, 0, 0, 0, 0);

    // Early end of frame, then late end of frame
    push_faulty_frame(w, h, 0, 30 * w + 8);
    source[$].eof = 1'b1;
    push_frame(w, h);
    source[$].eof = 1'b0;
    source.push_back(make_beat(3, 0, w, h));
    push_frame(w, h);
    expect_counts("eof errors", 30 * w + 7 + w * h - 1 + w * h, 2, 3, 3, 0, 0, 0, 1, 1, 0);

    // Abort at the last pixel of line 15 has no record, at the first of line 16 it has one
    push_faulty_frame(w, h, 0, 16 * w);
    source[$].eol = 1'b0;
    push_frame(w, h);
    source[source.size()-w*h+16*w].eol = 1'b1;
    expect_counts("record edge", 16 * w - 1 + 16 * w, 2, 1, 2, 0, 1, 1, 0, 0, 0);

    // Watchdog in a frame with and without a record, and while idle or dropping
    push_faulty_frame(w, h, 0, 20 * w + 3);
    wait_drained();
    wdg_request = 1;
    wait_drained();
    push_faulty_frame(w, h, 0, 10 * w + 3);
    wait_drained();
    wdg_request = 1;
    wait_drained();
    wdg_request = 1;
    wait_drained();
    for (int i = 0; i < 5; i++) source.push_back(make_beat(i + 4, 10, w, h));
    push_frame(w, h);
    wait_drained();
    if (n_abort_wdg != 2) fail($sformatf("%0d watchdog aborts", n_abort_wdg));
    expect_counts("watchdog", 30 * w + 6 + w * h, 2, 2, 3, 0, 0, 0, 0, 0, 0);

    // Watchdog in the cycle of a start of frame: the watchdog aborts, the new frame is no error
    push_faulty_frame(w, h, 0, 20 * w + 3);
    wait_drained();
    push_frame(w, h);
    wdg_request = 1;
    wait_drained();
    if (n_abort_wdg != 1) fail($sformatf("%0d watchdog aborts", n_abort_wdg));
    expect_counts("watchdog and sof", 20 * w + 3 + w * h, 1, 2, 2, 0, 0, 0, 0, 0, 0);

    // Disabled channel: accepts and discards, a frame in progress vanishes
    push_faulty_frame(w, h, 0, 20 * w);
    wait_drained();
    set_enable(1'b0);
    push_frame(w, h);
    wait_drained();
    if (n_accepted != 20 * w + w * h) fail("disabled channel did not accept everything");
    set_enable(1'b1);
    push_frame(w, h);
    expect_counts("disabled", 20 * w + w * h, 0, 1, 2, 0, 0, 0, 0, 0, 0);

    // Four records held back: a fifth frame is dropped at the end of its first
    // tile row, a frame after one record is taken passes again
    repeat (50) @(posedge clk);
    hold_done = 1'b1;
    for (int f = 0; f < 5; f++) push_frame(w, h);
    wait_drained();
    if (n_overload != 1) fail($sformatf("%0d frames dropped at the limit, expected 1", n_overload));
    expect_counts("frame limit", 4 * w * h + 16 * w - 1, 1, 4, 5, 0, 0, 0, 0, 0, 0);
    push_frame(w, h);
    expect_counts("frame limit held", 16 * w - 1, 1, 0, 1, 0, 0, 0, 0, 0, 0);
    hold_done = 1'b0;
    repeat (50) @(posedge clk);
    push_frame(w, h);
    expect_counts("frame limit released", w * h, 0, 1, 1, 0, 0, 0, 0, 0, 0);
    hold_swap = 1'b0;
  endtask

  // Watchdog counts of a directed case, by the rule
  task automatic expect_watchdog(input string name, input int fires);
    wait_drained();
    if (n_wdg_fire != fires || n_abort_wdg != fires) begin
      fail($sformatf(
           "%s: %0d watchdog fires and %0d watchdog aborts, expected %0d",
           name,
           n_wdg_fire,
           n_abort_wdg,
           fires
           ));
    end
  endtask

  // A frame of 32x32 pixels cut by the watchdog, followed after a gap by a
  // new frame. The count reaches the limit in the limit-th idle cycle, and
  // the watchdog fires in the next one, so a start of frame after a gap of
  // at least the limit finds the old frame aborted.
  task automatic watchdog_gap_case(input int limit, input int lines, input int gap);
    int w;
    int h;
    int fires;
    string name;
    w = 32;
    h = 32;
    fires = (gap >= limit) ? 1 : 0;
    name = $sformatf("watchdog %0d, %0d lines, gap %0d", limit, lines, gap);
    cfg_wdg_limit = WDG_W'(limit);
    push_faulty_frame(w, h, 0, lines * w);
    push_idle(gap);
    push_frame(w, h);
    expect_watchdog(name, fires);
    expect_counts(name, lines * w + w * h, 1, 2, 0, 1 - fires, 0, 0, 0, 0, 0);
    cfg_wdg_limit = '0;
  endtask

  // A pixel without SOF in the firing cycle is discarded. Line 20 stops at
  // x = 6, and after the gap its last pixel arrives with EOL, which inside
  // the frame would be a short line.
  task automatic watchdog_eol_case(input int limit, input int gap);
    int w;
    int h;
    int fires;
    string name;
    w = 32;
    h = 32;
    fires = (gap >= limit) ? 1 : 0;
    name = $sformatf("watchdog %0d, eol after gap %0d", limit, gap);
    cfg_wdg_limit = WDG_W'(limit);
    push_faulty_frame(w, h, 0, 20 * w + 6);
    push_idle(gap);
    for (int x = w - 1; x < w + 3; x++) source.push_back(make_beat(x % w, 20 + x / w, w, h));
    push_frame(w, h);
    expect_watchdog(name, fires);
    expect_counts(name, 20 * w + 6 + w * h, 1, 2, 0, 0, 1 - fires, 0, 0, 0, 0);
    cfg_wdg_limit = '0;
  endtask

  // The watchdog against the rule, with exact idle gaps around its firing cycle
  task automatic watchdog_cases();
    int w;
    int h;
    w = 32;
    h = 32;
    set_geometry(2, 2);
    clear_counts();

    // Start of frame one cycle early, in the firing cycle, and one cycle late
    watchdog_gap_case(10, 16, 9);
    watchdog_gap_case(10, 16, 10);
    watchdog_gap_case(10, 16, 11);

    // End of line in the firing cycle
    watchdog_eol_case(33, 32);
    watchdog_eol_case(33, 33);

    // The smallest limits, with the next frame close behind or far behind
    for (int limit = 1; limit <= 2; limit++) begin
      watchdog_gap_case(limit, 20, 1);
      watchdog_gap_case(limit, 20, 2);
      watchdog_gap_case(limit, 20, 50);
    end

    // A frame that starts in the firing cycle and stalls at once is cut as well
    cfg_wdg_limit = WDG_W'(1);
    push_faulty_frame(w, h, 0, 20 * w);
    push_idle(1);
    push_faulty_frame(w, h, 0, 2);
    push_idle(1);
    push_frame(w, h);
    expect_watchdog("watchdog 1, second frame cut", 2);
    expect_counts("watchdog 1, second frame cut", 20 * w + 2 + w * h, 2, 2, 0, 0, 0, 0, 0, 0, 0);
    cfg_wdg_limit = '0;
  endtask

  // The smallest frame reaches the limit at its last pixel, and a disable
  // forgets the records in flight
  task automatic frame_limit_cases();
    logic swap_before;
    set_geometry(1, 1);
    swap_before = cfg_frame_cfg[FCFG_SWAP];
    cfg_frame_cfg[FCFG_SWAP] = 1'b0;
    repeat (50) @(posedge clk);
    clear_counts();
    hold_done = 1'b1;
    for (int f = 0; f < 6; f++) push_frame(16, 16);
    wait_drained();
    if (n_overload != 2)
      fail($sformatf("%0d small frames dropped at the limit, expected 2", n_overload));
    expect_counts("small frame limit", 4 * 256 + 2 * 255, 2, 4, 0, 0, 0, 0, 0, 0, 0);
    set_enable(1'b0);
    set_enable(1'b1);
    for (int f = 0; f < 4; f++) push_frame(16, 16);
    expect_counts("limit after disable", 4 * 256, 0, 4, 0, 0, 0, 0, 0, 0, 0);
    hold_done = 1'b0;
    cfg_frame_cfg[FCFG_SWAP] = swap_before;
  endtask

  // Dead pixels and saturation on a 32x32 frame, checked on the output image
  task automatic dead_pixel_cases();
    int w;
    int h;
    logic [11:0] raw[IMG_MAX][IMG_MAX];
    w = 32;
    h = 32;
    set_enable(1'b0);
    cfg_width_tiles = 7'd2;
    cfg_height_tiles = 7'd2;
    cfg_fill = 12'h5A5;
    cfg_sat_level = 12'h800;
    cfg_dead_table = '0;
    cfg_dead_table[0+:32] = dead_entry(0, 2, 1'b0, 1'b1);
    cfg_dead_table[32+:32] = dead_entry(5, 0, 1'b1, 1'b1);
    cfg_dead_table[64+:32] = dead_entry(9, 3, 1'b0, 1'b1);
    cfg_dead_table[96+:32] = dead_entry(10, 3, 1'b0, 1'b1);
    cfg_dead_table[128+:32] = dead_entry(11, 3, 1'b0, 1'b1);
    cfg_dead_table[160+:32] = dead_entry(7, 7, 1'b0, 1'b0);
    cfg_dead_table[192+:32] = dead_entry(0, 0, 1'b1, 1'b1);
    cfg_dead_table[224+:32] = dead_entry(1, 9, 1'b0, 1'b1);
    cfg_dead_table[256+:32] = dead_entry(700, 3, 1'b0, 1'b1);
    set_enable(1'b1);
    clear_counts();
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        beat_t b;
        b = make_beat(x, y, w, h);
        b.data[11:0] = (x == 5 || x == 10) ? 12'hFFF : 12'(x * 64 + y);
        raw[y][x] = b.data[11:0];
        source.push_back(b);
      end
    end
    expect_counts("dead pixels", w * h, 0, 1, 1, 0, 0, 0, 0, 0, 0);
    for (int y = 0; y < h; y++) begin
      if (img_data[y][0] !== 12'h5A5 || img_data[y][1] !== 12'h5A5 && y == 9) fail("column 0 fill");
      if (img_data[y][5] !== img_data[y][4]) fail($sformatf("dead column 5 at line %0d", y));
      if (img_sat[y][5] !== 1'b0) fail("dead pixel flagged saturated");
      if (img_sat[y][6] !== (raw[y][6] >= 12'h800)) fail("saturation flag");
      if (img_data[y][7] !== raw[y][7]) fail("entry without VALID matched");
      if (img_data[y][10] !== ((y == 3) ? img_data[3][8] : raw[y][10]))
        fail("line 3 chain or column 10");
      if (y != 3 && img_sat[y][10] !== 1'b1) fail("saturated pixel not flagged");
    end
    if (img_data[3][9] !== img_data[3][8] || img_data[3][11] !== img_data[3][8])
      fail("chain of dead pixels");
    if (img_data[3][12] !== raw[3][12]) fail("pixel after the chain");
    cfg_dead_table = '0;
  endtask

  // Random traffic: faults, bubbles, watchdog, settings churn, resets, enables
  // A watchdog limit of zero leaves the watchdog off and takes our own fire pulses
  task automatic random_phase(input int w_tiles, input int h_tiles, input int frames,
                              input int fault_per_mille, input int wdg_limit = 0);
    int w;
    int h;
    w = 16 * w_tiles;
    h = 16 * h_tiles;
    wait_drained();
    set_enable(1'b0);
    cfg_width_tiles  = 7'(w_tiles);
    cfg_height_tiles = 7'(h_tiles);
    cfg_sat_level    = 12'($urandom_range(0, 4095));
    cfg_fill         = 12'($urandom);
    random_dead_table(w, h);
    cfg_wdg_limit = WDG_W'(wdg_limit);
    set_enable(1'b1);
    for (int f = 0; f < frames; f++) begin
      int cut;
      cut = ($urandom_range(0, 7) == 0) ? $urandom_range(1, w * h) : 0;
      push_faulty_frame(w, h, fault_per_mille, cut);
      if (cut == 0 && $urandom_range(0, 5) == 0) source[$].eof = 1'b0;
      if ($urandom_range(0, 9) == 0) begin
        for (int i = 0; i < $urandom_range(1, 40); i++) source.push_back(make_beat(1, 1, w, h));
      end
      wait_drained();
    end
    cfg_wdg_limit = '0;
  endtask

  initial begin
    clear_counts();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Nothing is accepted until enabled, but the channel is always ready
    set_enable(1'b1);
    watchdog_cases();
    directed_cases();
    frame_limit_cases();
    dead_pixel_cases();

    // Bubbles, settings churn and random watchdog pulses on the directed set
    bubble_pct = 40;
    churn_cfg  = 1'b1;
    directed_cases();
    wdg_random_pct = 2;
    clear_counts();

    // Smallest frame and a wide frame
    random_phase(1, 1, 200, 0);
    random_phase(64, 1, 3, 0);
    random_phase(64, 2, 2, 2);
    random_phase(1, 1, 300, 8);

    // Random geometry and faults
    for (int round = 0; round < 40; round++) begin
      bubble_pct = $urandom_range(0, 60);
      random_phase($urandom_range(1, 4), $urandom_range(1, 3), 6, $urandom_range(0, 6));
    end

    // The watchdog with short limits on random traffic
    for (int round = 0; round < 20; round++) begin
      bubble_pct = $urandom_range(0, 60);
      random_phase($urandom_range(1, 3), $urandom_range(1, 2), 4, $urandom_range(0, 4),
                   $urandom_range(1, 8));
    end

    // Reset in mid-traffic
    for (int round = 0; round < 8; round++) begin
      push_faulty_frame(32, 32, 2, 0);
      repeat ($urandom_range(20, 900)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      random_phase(2, 2, 2, 1);
    end

    // Enable dropped in the middle of frames
    for (int round = 0; round < 8; round++) begin
      push_faulty_frame(32, 32, 0, $urandom_range(1, 1023));
      wait_drained();
      set_enable(1'b0);
      push_faulty_frame(32, 32, 0, $urandom_range(1, 300));
      wait_drained();
      set_enable(1'b1);
      random_phase(2, 2, 1, 0);
    end

    done = 1'b1;
    wait_drained();
    if (total_frame_end < 200) fail($sformatf("only %0d frame ends", total_frame_end));
    for (int k = 0; k < 6; k++) begin
      if (total_kind[k] < 20) fail($sformatf("only %0d errors of kind %0d", total_kind[k], k));
    end
    if (total_wdg < 10) fail($sformatf("only %0d watchdog aborts", total_wdg));
    if (total_wdg_fire < 30) fail($sformatf("only %0d fires of the watchdog", total_wdg_fire));
    $display(
        "tb_ingest: %0d pixels, %0d frame ends, %0d watchdog aborts, %0d watchdog fires, errors by kind %p",
        total_pix, total_frame_end, total_wdg, total_wdg_fire, total_kind);
    if (errors == 0) begin
      $display("PASS tb_ingest");
      $finish;
    end else begin
      $display("FAIL tb_ingest: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
