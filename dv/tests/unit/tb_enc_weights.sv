// Unit test of mlg_enc_weights against a model of the weight memory built
// from the specification, with its own SECDED columns and xorshift fill
`default_nettype none

module tb;

  localparam NUM_CHANNELS = 4;
  localparam BANK_DEPTH = 4096;
  localparam CHANNEL = 2;
  localparam ROWS = 64;
  localparam ROW_SEL_W = 6;
  localparam MAP_BITS = 144;
  localparam T2_W = 8;
  localparam ROW_W = MAP_BITS + T2_W;
  localparam CHECK_W = 9;
  localparam CODE_W = ROW_W + CHECK_W;
  localparam [T2_W-1:0] FILL_T2 = 8'd72;
  localparam [31:0] RESET_SEED = 32'h3B1D_0000 + CHANNEL;
  localparam CMD_MAX_CYCLES = 8;
  localparam FILL_MAX_CYCLES = 80;
  localparam WALK_MAX_CYCLES = 8192;
  localparam WATCHDOG_CYCLES = 400_000;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CODE_W-1:0] code_t;

  // Commands
  localparam CMD_WRITE = 0;
  localparam CMD_READ = 1;
  localparam CMD_FILL = 2;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [         31:0] cfg_weight_seed = RESET_SEED;
  logic                 hst_wcmd_write = 1'b0;
  logic                 hst_wcmd_read = 1'b0;
  logic                 hst_wcmd_fill = 1'b0;
  logic [ROW_SEL_W-1:0] hst_wrow = '0;
  row_t                 hst_wdata = '0;
  logic                 wt_rd_done;
  row_t                 wt_rd_data;
  logic                 wt_rd_error;
  logic                 wt_busy;
  logic                 wt_error;
  logic                 wt_corrected_evt;
  logic                 wt_uncorr_evt;
  logic                 wt_tmr_fix;
  logic                 cv2_w_start = 1'b0;
  logic                 wt_row_valid;
  row_t                 wt_row_data;
  logic                 wt_row_bad;

  always #5 clk = ~clk;

  mlg_enc_weights #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_weight_seed (cfg_weight_seed),
      .hst_wcmd_write  (hst_wcmd_write),
      .hst_wcmd_read   (hst_wcmd_read),
      .hst_wcmd_fill   (hst_wcmd_fill),
      .hst_wrow        (hst_wrow),
      .hst_wdata       (hst_wdata),
      .wt_rd_done      (wt_rd_done),
      .wt_rd_data      (wt_rd_data),
      .wt_rd_error     (wt_rd_error),
      .wt_busy         (wt_busy),
      .wt_error        (wt_error),
      .wt_corrected_evt(wt_corrected_evt),
      .wt_uncorr_evt   (wt_uncorr_evt),
      .wt_tmr_fix      (wt_tmr_fix),
      .cv2_w_start     (cv2_w_start),
      .wt_row_valid    (wt_row_valid),
      .wt_row_data     (wt_row_data),
      .wt_row_bad      (wt_row_bad)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 30) $display("tb_enc_weights: cycle %0d: %s", cycle, reason);
  endtask

  // ---------------------------------------------------------------------
  // Reference check bits and fill generator
  // ---------------------------------------------------------------------

  logic [CHECK_W-1:0] column[ROW_W];

  function automatic int ones(input int value);
    int count = 0;
    for (int position = 0; position < CHECK_W; position++) count += (value >> position) & 1;
    return count;
  endfunction

  // Weight-3 values in increasing order, then the first weight-5 values
  task automatic build_columns();
    int next = 0;
    for (int value = 0; value < (1 << CHECK_W); value++)
      if (ones(value) == 3) column[next++] = value[CHECK_W-1:0];
    for (int value = 0; value < (1 << CHECK_W) && next < ROW_W; value++)
      if (ones(value) == 5) column[next++] = value[CHECK_W-1:0];
    if (next != ROW_W) fail($sformatf("only %0d columns", next));
  endtask

  function automatic logic [CHECK_W-1:0] check_bits(input row_t data);
    logic [CHECK_W-1:0] check = '0;
    for (int i = 0; i < ROW_W; i++) if (data[i]) check ^= column[i];
    return check;
  endfunction

  function automatic code_t codeword(input row_t data);
    return {check_bits(data), data};
  endfunction

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] s = state;
    s = s ^ (s << 13);
    s = s ^ (s >> 7);
    s = s ^ (s << 17);
    return s;
  endfunction

  task automatic fill_rows(input logic [31:0] seed, output row_t rows[ROWS]);
    logic [63:0] s = {~seed, seed};
    logic [63:0] r1, r2, r3;
    for (int g = 0; g < ROWS; g++) begin
      r1 = xorshift(s);
      r2 = xorshift(r1);
      r3 = xorshift(r2);
      rows[g] = {FILL_T2, r3[15:0], r2, r1};
      s = r3;
    end
  endtask

  // ---------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------

  row_t expected  [ROWS];  // data the host or the fill last wrote
  bit   double_err[ROWS];  // rows given an uncorrectable error

  task automatic load_expected_fill(input logic [31:0] seed);
    fill_rows(seed, expected);
    for (int g = 0; g < ROWS; g++) double_err[g] = 1'b0;
  endtask

  function automatic code_t stored(input int row);
    return u_dut.u_weight_ram.mem[row];
  endfunction

  task automatic flip(input int row, input int position);
    u_dut.u_weight_ram.mem[row][position] = ~u_dut.u_weight_ram.mem[row][position];
  endtask

  task automatic check_memory(input string where);
    for (int g = 0; g < ROWS; g++) begin
      if (!double_err[g] && stored(g) !== codeword(expected[g]))
        fail($sformatf(
             "%s: row %0d stored %h, expected %h", where, g, stored(g), codeword(expected[g])));
    end
  endtask

  // ---------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------

  int corrected_count = 0;
  int uncorr_count = 0;
  int fix_count = 0;
  int read_done_count = 0;
  row_t read_data;
  bit read_error;

  // Streams
  bit streaming = 1'b0;
  longint stream_start = 0;
  int stream_row = 0;
  int stream_latency = -1;
  int streams_done = 0;
  int rows_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (wt_corrected_evt) corrected_count++;
      if (wt_uncorr_evt) uncorr_count++;
      if (wt_tmr_fix) fix_count++;
      if (wt_corrected_evt === 1'bx || wt_uncorr_evt === 1'bx || wt_busy === 1'bx || wt_error === 1'bx ||
          wt_row_valid === 1'bx || wt_rd_done === 1'bx)
        fail("unknown control output");
      if (wt_rd_done) begin
        read_done_count++;
        read_data  = wt_rd_data;
        read_error = wt_rd_error;
      end

      // Rows of the stream in flight, then a new start
      if (wt_row_valid) begin
        rows_seen++;
        if (!streaming) begin
          fail("row outside a stream");
        end else begin
          if (stream_row == 0) begin
            if (stream_latency < 0) stream_latency = int'(cycle - stream_start);
            else if (cycle - stream_start != stream_latency)
              fail($sformatf("stream latency %0d, earlier %0d", cycle - stream_start, stream_latency
                   ));
          end else if (cycle - stream_start != stream_latency + stream_row) begin
            fail($sformatf("stream row %0d at offset %0d", stream_row, cycle - stream_start));
          end
          if (double_err[stream_row]) begin
            if (wt_row_bad !== 1'b1) fail($sformatf("stream row %0d not marked bad", stream_row));
          end else begin
            if (wt_row_bad !== 1'b0) fail($sformatf("stream row %0d marked bad", stream_row));
            if (wt_row_data !== expected[stream_row])
              fail($sformatf(
                   "stream row %0d data %h, expected %h",
                   stream_row,
                   wt_row_data,
                   expected[stream_row]
                   ));
          end
          stream_row++;
          if (stream_row == ROWS) begin
            streaming = 1'b0;
            streams_done++;
          end
        end
      end
      if (hst_wcmd_write || hst_wcmd_read || hst_wcmd_fill) streaming = 1'b0;
      if (cv2_w_start) begin
        streaming = 1'b1;
        stream_start = cycle;
        stream_row = 0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_not_busy();
    #1;
    while (wt_busy) begin
      @(negedge clk);
      #1;
    end
  endtask

  // One command, with its pulse in the first cycle without WEIGHT_BUSY.
  // Counts the busy cycles from the cycle of the pulse and returns in the
  // first cycle after them.
  task automatic command(input int kind, input int row, input row_t data, output int busy_cycles);
    int limit = (kind == CMD_FILL) ? FILL_MAX_CYCLES : CMD_MAX_CYCLES;
    int dones = read_done_count;
    wait_not_busy();
    hst_wrow = row[ROW_SEL_W-1:0];
    hst_wdata = data;
    hst_wcmd_write = (kind == CMD_WRITE);
    hst_wcmd_read = (kind == CMD_READ);
    hst_wcmd_fill = (kind == CMD_FILL);
    busy_cycles = 0;
    #1;
    while (wt_busy && busy_cycles <= 4 * FILL_MAX_CYCLES) begin
      busy_cycles++;
      @(negedge clk);
      hst_wcmd_write = 1'b0;
      hst_wcmd_read  = 1'b0;
      hst_wcmd_fill  = 1'b0;
      #1;
    end
    hst_wcmd_write = 1'b0;
    hst_wcmd_read  = 1'b0;
    hst_wcmd_fill  = 1'b0;
    if (busy_cycles == 0) fail($sformatf("command %0d: not busy in the cycle of the pulse", kind));
    if (busy_cycles > limit) fail($sformatf("command %0d busy for %0d cycles", kind, busy_cycles));
    if (kind == CMD_READ && read_done_count != dones + 1)
      fail($sformatf("READ of row %0d gave %0d results", row, read_done_count - dones));
    if (kind != CMD_READ && read_done_count != dones) fail("read result without a READ");
    if (kind == CMD_WRITE) begin
      expected[row]   = data;
      double_err[row] = 1'b0;
    end
    if (kind == CMD_FILL) load_expected_fill(cfg_weight_seed);
  endtask

  task automatic write_row(input int row, input row_t data);
    int busy_cycles;
    command(CMD_WRITE, row, data, busy_cycles);
  endtask

  task automatic read_row(input int row, output row_t data, output bit error);
    int busy_cycles;
    command(CMD_READ, row, '0, busy_cycles);
    data  = read_data;
    error = read_error;
  endtask

  task automatic fill(input logic [31:0] seed);
    int busy_cycles;
    cfg_weight_seed = seed;
    command(CMD_FILL, 0, '0, busy_cycles);
  endtask

  task automatic expect_read(input int row, input string where);
    row_t data;
    bit   error;
    read_row(row, data, error);
    if (error) fail($sformatf("%s: READ of row %0d uncorrectable", where, row));
    if (data !== expected[row])
      fail($sformatf("%s: READ of row %0d gave %h, expected %h", where, row, data, expected[row]));
  endtask

  // One conv2 stream, started at a negedge, returning after its last row
  task automatic stream();
    int done = streams_done;
    cv2_w_start = 1'b1;
    @(negedge clk);
    cv2_w_start = 1'b0;
    repeat (ROWS + 20) begin
      if (streams_done != done) break;
      @(negedge clk);
    end
    if (streams_done != done + 1) fail("stream did not finish");
  endtask

  function automatic row_t random_row();
    row_t data;
    for (int word = 0; word < (ROW_W + 31) / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  task automatic expect_counts(input string where, input int corrected, input int uncorr);
    if (corrected_count != corrected)
      fail($sformatf("%s: %0d corrected events, expected %0d", where, corrected_count, corrected));
    if (uncorr_count != uncorr)
      fail($sformatf("%s: %0d uncorrectable events, expected %0d", where, uncorr_count, uncorr));
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  int reset_busy_cycles;
  bit busy_in_first_cycle;

  initial begin
    row_t data;
    code_t raw;
    bit error;
    int row;
    int other;
    int position;
    int corrected_base;
    int uncorr_base;
    int busy_cycles;
    int single_rows[$];
    longint injected_at;

    build_columns();
    if (column[0] !== 9'h007 || column[1] !== 9'h00B || column[84] !== 9'h01F || column[85] !== 9'h02F)
      fail("column table does not start as specified");

    // Fill out of reset
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    busy_in_first_cycle = wt_busy;
    reset_busy_cycles   = 0;
    while (wt_busy && reset_busy_cycles <= 4 * FILL_MAX_CYCLES) begin
      reset_busy_cycles++;
      @(posedge clk);
    end
    if (!busy_in_first_cycle) fail("not busy in the first cycle out of reset");
    if (reset_busy_cycles > FILL_MAX_CYCLES)
      fail($sformatf("reset fill took %0d cycles", reset_busy_cycles));
    load_expected_fill(RESET_SEED);
    @(negedge clk);
    check_memory("reset fill");
    if (wt_error) fail("error after the reset fill");
    for (int g = 0; g < ROWS; g++) expect_read(g, "reset fill");
    expect_counts("reset fill", 0, 0);
    stream();

    // FILL command with another seed
    fill(32'hC0FF_EE11);
    check_memory("fill command");
    stream();
    for (int g = 0; g < ROWS; g += 7) expect_read(g, "fill command");
    expect_counts("fill command", 0, 0);

    // Host writes, including all-zero and all-one rows
    write_row(5, '0);
    write_row(6, '1);
    for (int i = 0; i < 12; i++) write_row($urandom_range(0, ROWS - 1), random_row());
    idle(5);
    check_memory("host writes");
    for (int g = 0; g < ROWS; g++) expect_read(g, "host writes");
    stream();
    expect_counts("host writes", 0, 0);

    // Single errors found by READ give corrected data, one event and a rewrite
    for (int i = 0; i < 20; i++) begin
      row = $urandom_range(0, ROWS - 1);
      position = $urandom_range(0, CODE_W - 1);
      corrected_base = corrected_count;
      flip(row, position);
      expect_read(row, $sformatf("single error in bit %0d", position));
      idle(8);
      if (corrected_count != corrected_base + 1)
        fail($sformatf(
             "single error in row %0d bit %0d: %0d events",
             row,
             position,
             corrected_count - corrected_base
             ));
      if (stored(row) !== codeword(expected[row]))
        fail($sformatf("single error in row %0d bit %0d not written back", row, position));
    end
    expect_counts("single errors", 20, 0);

    // Conv2 rereads the row while its write-back waits behind back-to-back
    // streams. The last row is still in flight when the port falls free.
    row = ROWS - 1;
    flip(row, 3);
    corrected_base = corrected_count;
    for (int i = 0; i < 4; i++) begin
      cv2_w_start = 1'b1;
      @(negedge clk);
      cv2_w_start = 1'b0;
      idle(ROWS - 1);
    end
    if (stored(row) === codeword(expected[row]))
      fail("reread: write-back landed during the streams");
    idle(ROWS + 10);
    if (corrected_count != corrected_base + 1)
      fail($sformatf(
           "reread: one error counted %0d times over four streams", corrected_count - corrected_base
           ));
    if (stored(row) !== codeword(expected[row])) fail("reread: row not written back");
    stream();
    if (corrected_count != corrected_base + 1)
      fail("reread: error found again after the write-back");

    // Two rows with single errors. The second waits for the queue and is
    // counted by a later read
    row   = 30;
    other = 40;
    flip(row, 100);
    flip(other, CODE_W - 1);
    corrected_base = corrected_count;
    stream();
    idle(10);
    if (corrected_count != corrected_base + 1)
      fail("second single error counted while the queue was full");
    if (stored(row) !== codeword(expected[row])) fail("first single error not written back");
    if (stored(other) === codeword(expected[other]))
      fail("second single error written back without a queue");
    stream();
    idle(10);
    if (corrected_count != corrected_base + 2)
      fail("second single error not counted by the next read");
    if (stored(other) !== codeword(expected[other])) fail("second single error not written back");

    // A double error is marked bad on the stream, counted once and read raw
    row = 9;
    flip(row, 2);
    flip(row, 140);
    double_err[row] = 1'b1;
    uncorr_base = uncorr_count;
    stream();
    idle(3);
    if (uncorr_count != uncorr_base + 1) fail("double error not counted once");
    if (!wt_error) fail("double error: error flag low");
    stream();
    read_row(row, data, error);
    raw = stored(row);
    if (!error) fail("double error: READ without error");
    if (data !== raw[ROW_W-1:0]) fail("double error: READ did not return the stored data bits");
    idle(3);
    if (uncorr_count != uncorr_base + 1) fail("double error counted again");
    if (stored(row) !== raw) fail($sformatf("double error: row changed %h %h", stored(row), raw));

    // A second bad row sets its own mark
    other = 50;
    flip(other, 0);
    flip(other, 1);
    double_err[other] = 1'b1;
    stream();
    idle(3);
    if (uncorr_count != uncorr_base + 2) fail("second bad row not counted");

    // Rewrite clears each mark, and the error flag falls with the last one
    write_row(row, random_row());
    if (!wt_error) fail("error flag fell with one row still bad");
    write_row(other, random_row());
    if (wt_error) fail("error flag still high after both rows were rewritten");
    expect_read(row, "rewritten bad row");
    stream();
    expect_counts("double errors", corrected_count, uncorr_base + 2);

    // A FILL removes a mark too
    flip(row, 7);
    flip(row, 8);
    double_err[row] = 1'b1;
    stream();
    idle(3);
    if (!wt_error) fail("double error before fill: error flag low");
    fill(32'h1234_5678);
    if (wt_error) fail("fill did not clear the bad-row mark");
    check_memory("fill after a bad row");
    uncorr_base = uncorr_count;

    // A WRITE in the first free cycle after the READ that queued the
    // row's write-back keeps the new row
    row = 22;
    flip(row, 55);
    corrected_base = corrected_count;
    expect_read(row, "writers queue");
    data = random_row();
    write_row(row, data);
    idle(20);
    if (corrected_count != corrected_base + 1) fail("writers: queued error not counted");
    if (stored(row) !== codeword(data)) fail("writers: write-back landed over the host WRITE");
    expect_read(row, "writers new row");

    // A WRITE while the channel's last stream still runs, with the stream's
    // read of the row before, in or after the cycle of the pulse
    for (int offset = 0; offset <= 5; offset++) begin
      row = 10 + offset;
      flip(row, 40 + offset);
      data = random_row();
      cv2_w_start = 1'b1;
      @(negedge clk);
      cv2_w_start = 1'b0;
      idle(row + offset - 1);
      write_row(row, data);
      idle(ROWS + 20);
      if (stored(row) !== codeword(data))
        fail($sformatf("WRITE %0d cycles after the stream read its row lost to a write-back", offset
             ));
      corrected_base = corrected_count;
      stream();
      idle(10);
      if (corrected_count != corrected_base) fail("error found in a rewritten row");
    end

    // A WRITE of another row keeps the queued write-back
    row   = 23;
    other = 24;
    flip(row, 150);
    corrected_base = corrected_count;
    expect_read(row, "writers other row");
    write_row(other, random_row());
    idle(20);
    if (stored(row) !== codeword(expected[row]))
      fail("writers: write-back lost by a WRITE of another row");
    if (stored(other) !== codeword(expected[other])) fail("writers: WRITE of another row lost");
    if (corrected_count != corrected_base + 1) fail("writers other row: count");

    // A FILL right after the READ cancels the write-back
    row = 60;
    flip(row, 20);
    corrected_base = corrected_count;
    expect_read(row, "writers fill");
    fill(32'hDEAD_BEEF);
    idle(20);
    check_memory("writers: fill after a queued write-back");
    if (corrected_count != corrected_base + 1) fail("writers fill: count");
    stream();
    if (corrected_count != corrected_base + 1) fail("writers fill: error found in a filled row");

    // Errors in an idle memory are found and rewritten within the bound
    single_rows.delete();
    corrected_base = corrected_count;
    uncorr_base = uncorr_count;
    for (int i = 0; i < 10; i++) begin
      row = (i * 13 + 3) % ROWS;
      single_rows.push_back(row);
      flip(row, $urandom_range(0, CODE_W - 1));
    end
    row = 1;
    flip(row, 10);
    flip(row, 11);
    double_err[row] = 1'b1;
    injected_at = cycle;
    while (cycle - injected_at < WALK_MAX_CYCLES &&
           (corrected_count < corrected_base + single_rows.size() || uncorr_count < uncorr_base + 1))
    @(negedge clk);
    idle(10);
    expect_counts("walk", corrected_base + single_rows.size(), uncorr_base + 1);
    check_memory("walk");
    if (!wt_error) fail("walk: bad row not marked");
    write_row(row, random_row());

    // Walk between conv2 streams that follow each other closely
    corrected_base = corrected_count;
    for (int i = 0; i < 6; i++) flip((i * 11 + 5) % ROWS, i * 25);
    injected_at = cycle;
    while (cycle - injected_at < WALK_MAX_CYCLES - 200) begin
      cv2_w_start = 1'b1;
      @(negedge clk);
      cv2_w_start = 1'b0;
      idle(ROWS + 5 + $urandom_range(0, 8));
    end
    if (corrected_count != corrected_base + 6)
      fail($sformatf("walk with streams: %0d of 6 errors found", corrected_count - corrected_base));
    check_memory("walk with streams");

    // Streams that start while a walk read or write-back is in flight keep their latency
    for (int i = 0; i < 40; i++) begin
      if (i % 4 == 0) flip(i * 7 % ROWS, $urandom_range(0, CODE_W - 1));
      idle($urandom_range(0, 40));
      stream();
    end
    idle(200);
    check_memory("random stream starts");

    // A new start abandons the stream in progress
    cv2_w_start = 1'b1;
    @(negedge clk);
    cv2_w_start = 1'b0;
    idle(20);
    stream();

    // A command ends an abandoned stream, and no row follows it
    cv2_w_start = 1'b1;
    @(negedge clk);
    cv2_w_start = 1'b0;
    idle(10);
    rows_seen = 0;
    expect_read(33, "read after an abandoned stream");
    if (rows_seen == 0) fail("abandoned stream sent no rows");

    // TMR copy of the bad-row mask
    fix_count = 0;
    u_dut.u_bad_tmr.u_copy1.copy_q_r[12] = ~u_dut.u_bad_tmr.u_copy1.copy_q_r[12];
    idle(3);
    if (fix_count != 1) fail($sformatf("%0d fix pulses after one upset", fix_count));
    if (wt_error) fail("mask upset shows as an error");

    if (stream_latency < 0) fail("no stream row seen");
    $display("tb_enc_weights: stream latency %0d cycles, reset fill %0d cycles", stream_latency,
             reset_busy_cycles);
    if (errors == 0) begin
      $display("PASS tb_enc_weights");
      $finish;
    end else begin
      $display("FAIL tb_enc_weights: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL tb_enc_weights: watchdog");
    $fatal(1);
  end

endmodule

`default_nettype wire
