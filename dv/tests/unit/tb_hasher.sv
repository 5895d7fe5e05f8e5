// Unit test of mlg_hasher and mlg_prng_step against a model of the hash rules
module tb;

  localparam int NUM_CHANNELS = 1;
  localparam int BANK_DEPTH = 4096;
  localparam int MAX_BANDS = 8;
  localparam int IDX_W = 11;
  localparam int POS_W = 24;
  localparam int FCFG_W = 54;
  localparam int KEY_W = 68;
  localparam int TILE_LATENCY = 12;
  localparam logic [1:0] KIND_TILE = 2'd0;
  localparam logic [1:0] KIND_END = 2'd1;
  localparam logic [1:0] KIND_ABORT = 2'd2;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ITEMS_PER_SETTING = 24;

  typedef struct packed {
    logic [1:0]        kind;
    logic [63:0]       sig;
    logic [3:0]        bright;
    logic [8:0]        satcnt;
    logic [5:0]        col;
    logic [5:0]        row;
    logic [FCFG_W-1:0] cfg;
    logic [2:0]        flags;
    logic              invalid;
  } item_t;

  typedef struct packed {
    item_t                      item;
    logic [MAX_BANDS*IDX_W-1:0] idx;
    logic [MAX_BANDS*POS_W-1:0] pos;
    logic [15:0]                stamp;
    int                         accept_cycle;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cfg_enable = 1'b0;
  logic [31:0] cfg_hash_seed = 32'h0;
  logic [3:0] cfg_bands = 4'd8;
  logic [2:0] cfg_part_size = 3'd0;
  logic [15:0] core_time = 16'h0;

  logic enc_out_valid = 1'b0;
  logic enc_out_ready;
  item_t in_item = '0;
  logic hsh_out_valid;
  logic hsh_out_ready = 1'b0;
  logic [1:0] hsh_out_kind;
  logic [MAX_BANDS*IDX_W-1:0] hsh_out_idx;
  logic [MAX_BANDS*POS_W-1:0] hsh_out_pos;
  logic [3:0] hsh_out_bright;
  logic [8:0] hsh_out_satcnt;
  logic [5:0] hsh_out_col;
  logic [5:0] hsh_out_row;
  logic [FCFG_W-1:0] hsh_out_cfg;
  logic [2:0] hsh_out_flags;
  logic hsh_out_invalid;
  logic [15:0] hsh_out_stamp;

  int cycle = 0;
  int errors = 0;
  int tiles_checked = 0;
  int markers_checked = 0;
  int invalid_checked = 0;
  int worst_latency = 0;
  int stalls_seen = 0;
  int bubble_pct = 30;
  int ready_pct = 70;
  expect_t expected[$];
  item_t source[$];
  int head_first_valid = -1;
  bit done = 1'b0;

  always #5 clk = ~clk;

  mlg_hasher #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_hash_seed  (cfg_hash_seed),
      .cfg_bands      (cfg_bands),
      .cfg_part_size  (cfg_part_size),
      .core_time      (core_time),
      .enc_out_valid  (enc_out_valid),
      .enc_out_ready  (enc_out_ready),
      .enc_out_kind   (in_item.kind),
      .enc_out_sig    (in_item.sig),
      .enc_out_bright (in_item.bright),
      .enc_out_satcnt (in_item.satcnt),
      .enc_out_col    (in_item.col),
      .enc_out_row    (in_item.row),
      .enc_out_cfg    (in_item.cfg),
      .enc_out_flags  (in_item.flags),
      .enc_out_invalid(in_item.invalid),
      .hsh_out_valid  (hsh_out_valid),
      .hsh_out_ready  (hsh_out_ready),
      .hsh_out_kind   (hsh_out_kind),
      .hsh_out_idx    (hsh_out_idx),
      .hsh_out_pos    (hsh_out_pos),
      .hsh_out_bright (hsh_out_bright),
      .hsh_out_satcnt (hsh_out_satcnt),
      .hsh_out_col    (hsh_out_col),
      .hsh_out_row    (hsh_out_row),
      .hsh_out_cfg    (hsh_out_cfg),
      .hsh_out_flags  (hsh_out_flags),
      .hsh_out_invalid(hsh_out_invalid),
      .hsh_out_stamp  (hsh_out_stamp)
  );

  // Generator steps of every depth
  logic [63:0] step_in = 64'h1;
  logic [63:0] step_out[1:8];

  for (genvar steps = 1; steps <= 8; steps++) begin : g_steps
    mlg_prng_step #(
        .STEPS(steps)
    ) u_step (
        .prng_in (step_in),
        .prng_out(step_out[steps])
    );
  end

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $display("tb_hasher: cycle %0d: %s", cycle, reason);
  endtask

  // Reference model
  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] s;
    s = state;
    s = s ^ (s << 13);
    s = s ^ (s >> 7);
    s = s ^ (s << 17);
    return s;
  endfunction

  function automatic logic [63:0] band_hash(input logic [31:0] seed, input logic [63:0] sig,
                                            input logic [3:0] bright, input int n, input int b);
    logic [KEY_W-1:0] key;
    logic [63:0] row;
    logic [63:0] hash;
    key = '0;
    for (int m = 0; b + m * n < 8; m++) key[8*m+:8] = sig[8*(b+m*n)+:8];
    key[67:64] = bright;
    row = {~seed, seed};
    hash = '0;
    for (int i = 0; i < KEY_W; i++) begin
      row = xorshift(row);
      if (key[i]) hash ^= row;
    end
    return hash;
  endfunction

  function automatic expect_t model(input item_t item, input logic [31:0] seed, input int n,
                                    input int part_size, input logic [15:0] stamp,
                                    input int accept_cycle);
    expect_t e;
    logic [63:0] hash;
    logic [IDX_W-1:0] mask;
    e = '0;
    e.item = item;
    e.stamp = stamp;
    e.accept_cycle = accept_cycle;
    mask = IDX_W'((64 << part_size) - 1);
    if (item.kind == KIND_TILE) begin
      for (int b = 0; b < n; b++) begin
        hash = band_hash(seed, item.sig, item.bright, n, b);
        e.idx[b*IDX_W+:IDX_W] = hash[10:0] & mask;
        for (int m = 0; m < 4; m++) e.pos[b*POS_W+6*m+:6] = hash[16+6*m+:6];
      end
    end
    return e;
  endfunction

  // Stimulus
  function automatic item_t random_item(input int kind_mix);
    item_t item;
    int pattern;
    item = '0;
    item.kind = ($urandom_range(0, 99) < kind_mix) ?
        (($urandom_range(0, 1) != 0) ? KIND_END : KIND_ABORT) : KIND_TILE;
    pattern = $urandom_range(0, 9);
    case (pattern)
      0: item.sig = '0;
      1: item.sig = '1;
      2: item.sig = 64'h1 << $urandom_range(0, 63);
      3: item.sig = {56'h0, 8'($urandom)} << (8 * $urandom_range(0, 7));
      default: item.sig = {$urandom, $urandom};
    endcase
    item.bright = 4'($urandom);
    item.satcnt = 9'($urandom_range(0, 256));
    item.col = 6'($urandom);
    item.row = 6'($urandom);
    item.cfg = {22'($urandom), $urandom};
    item.flags = 3'($urandom);
    item.invalid = (item.kind == KIND_TILE) && ($urandom_range(0, 3) == 0);
    return item;
  endfunction

  // Drive on the falling edge, sample on the rising edge
  logic enc_out_ready_seen = 1'b0;
  logic in_taken;
  logic out_taken;
  assign in_taken  = enc_out_valid && enc_out_ready;
  assign out_taken = hsh_out_valid && hsh_out_ready;

  // Source and sink
  always @(negedge clk) begin
    if (!rst_n) begin
      enc_out_valid <= 1'b0;
    end else if (!enc_out_valid || enc_out_ready_seen) begin
      if (source.size() > 0 && $urandom_range(0, 99) >= bubble_pct) begin
        in_item <= source.pop_front();
        enc_out_valid <= 1'b1;
      end else begin
        enc_out_valid <= 1'b0;
        in_item <= random_item(50);
      end
    end
    hsh_out_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // Scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    core_time <= core_time + 16'd1;
    enc_out_ready_seen <= in_taken;
    if (!rst_n) begin
      expected.delete();
      head_first_valid <= -1;
    end else begin
      if (hsh_out_valid && head_first_valid < 0) head_first_valid <= cycle;
      if (out_taken) begin
        if (expected.size() == 0) begin
          fail("output without an accepted item");
        end else begin
          expect_t e;
          int first;
          e = expected.pop_front();
          first = (head_first_valid < 0) ? cycle : head_first_valid;
          if (hsh_out_kind !== e.item.kind)
            fail($sformatf("kind %0d, expected %0d", hsh_out_kind, e.item.kind));
          if ({hsh_out_bright, hsh_out_satcnt, hsh_out_col, hsh_out_row, hsh_out_cfg, hsh_out_flags} !==
              {e.item.bright, e.item.satcnt, e.item.col, e.item.row, e.item.cfg, e.item.flags}) begin
            fail("passed fields differ");
          end
          if (hsh_out_invalid !== e.item.invalid)
            fail($sformatf("invalid %b, expected %b", hsh_out_invalid, e.item.invalid));
          if (e.item.invalid) invalid_checked++;
          if (hsh_out_stamp !== e.stamp)
            fail($sformatf("stamp %h, expected %h", hsh_out_stamp, e.stamp));
          if (e.item.kind == KIND_TILE) begin
            if (hsh_out_idx !== e.idx) fail($sformatf("idx %h, expected %h", hsh_out_idx, e.idx));
            if (hsh_out_pos !== e.pos) fail($sformatf("pos %h, expected %h", hsh_out_pos, e.pos));
            if (first - e.accept_cycle > TILE_LATENCY) begin
              fail($sformatf("tile latency %0d", first - e.accept_cycle));
            end
            if (first - e.accept_cycle > worst_latency) worst_latency = first - e.accept_cycle;
            if (cycle > first) stalls_seen++;
            tiles_checked++;
          end else begin
            markers_checked++;
          end
        end
        head_first_valid <= -1;
      end
      if (in_taken && cfg_enable) begin
        expected.push_back(
            model(in_item, cfg_hash_seed, int'(cfg_bands), int'(cfg_part_size), core_time, cycle));
      end
      if (!cfg_enable) begin
        expected.delete();
        head_first_valid <= -1;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES && !done) begin
      $display("FAIL tb_hasher: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic wait_drained();
    int limit;
    limit = 0;
    while ((source.size() > 0 || expected.size() > 0 || enc_out_valid) && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    if (limit >= 20000) fail("stream did not drain");
  endtask

  task automatic set_config(input logic [31:0] seed, input int n, input int part_size);
    @(negedge clk);
    cfg_enable = 1'b0;
    @(negedge clk);
    cfg_hash_seed = seed;
    cfg_bands = 4'(n);
    cfg_part_size = 3'(part_size);
    @(negedge clk);
    cfg_enable = 1'b1;
  endtask

  task automatic run_items(input int count, input int kind_mix);
    for (int i = 0; i < count; i++) source.push_back(random_item(kind_mix));
    wait_drained();
  endtask

  // Generator check against the model
  task automatic check_steps();
    logic [63:0] state;
    for (int trial = 0; trial < 200; trial++) begin
      step_in = (trial == 0) ? 64'h1 : (trial == 1) ? '1 : {$urandom, $urandom};
      #1;
      state = step_in;
      for (int steps = 1; steps <= 8; steps++) begin
        state = xorshift(state);
        if (step_out[steps] !== state) fail($sformatf("prng_step %0d steps of %h", steps, step_in));
      end
    end
  endtask

  logic [31:0] seeds[5] = '{
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'h4A5B_0000,
      32'h1234_5678,
      32'h8000_0001
  };

  initial begin
    check_steps();

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Every band count and partition size, several seeds
    for (int n = 1; n <= MAX_BANDS; n++) begin
      for (int part_size = 0; part_size <= 5; part_size++) begin
        set_config(seeds[(n+part_size)%5], n, part_size);
        run_items(ITEMS_PER_SETTING, 15);
      end
    end
    for (int s = 0; s < 5; s++) begin
      set_config(seeds[s], 8, 5);
      run_items(40, 15);
      set_config(seeds[s] ^ 32'h0000_0100, 1, 2);
      run_items(40, 15);
    end

    // Full rate: no bubbles and no backpressure, then heavy backpressure
    bubble_pct = 0;
    ready_pct  = 100;
    set_config($urandom, 5, 3);
    run_items(60, 20);
    ready_pct = 10;
    run_items(60, 40);
    bubble_pct = 30;
    ready_pct  = 70;

    // Markers only, back to back
    set_config($urandom, 3, 1);
    run_items(40, 100);

    // Disable with a tile in flight, then carry on
    set_config(32'hCAFE_F00D, 8, 4);
    for (int trial = 0; trial < 20; trial++) begin
      source.push_back(random_item(0));
      repeat ($urandom_range(1, 14)) @(posedge clk);
      @(negedge clk);
      cfg_enable = 1'b0;
      source.delete();
      repeat (2) @(negedge clk);
      cfg_enable = 1'b1;
      run_items(4, 20);
    end

    // Reset in mid-traffic
    for (int trial = 0; trial < 10; trial++) begin
      for (int i = 0; i < 10; i++) source.push_back(random_item(20));
      repeat ($urandom_range(5, 60)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      source.delete();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      set_config($urandom, $urandom_range(1, 8), $urandom_range(0, 5));
      run_items(10, 20);
    end

    done = 1'b1;
    if (tiles_checked < 1000) fail($sformatf("only %0d tiles checked", tiles_checked));
    if (markers_checked < 100) fail($sformatf("only %0d markers checked", markers_checked));
    if (invalid_checked < 200) fail($sformatf("only %0d invalid tiles checked", invalid_checked));
    if (stalls_seen == 0) fail("output never stalled");
    $display("tb_hasher: %0d tiles (%0d invalid), %0d markers, worst latency %0d cycles",
             tiles_checked, invalid_checked, markers_checked, worst_latency);
    if (errors == 0) begin
      $display("PASS tb_hasher");
      $finish;
    end else begin
      $display("FAIL tb_hasher: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
