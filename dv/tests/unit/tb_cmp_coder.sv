// Unit test of mlg_cmp_coder and mlg_cmp_packer against an encoder written from the specification
module tb;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int MAX_IN_FLIGHT = 8;
  localparam int VALUES = 16;
  localparam int BLOCKS = 16;
  localparam int BEATS = 128;
  localparam int MAX_WORDS = 99;
  localparam int CUT_BITS = 3168;
  localparam int OPTION_SE = 0;
  localparam int OPTION_NC = 15;
  localparam int LATENCY_LIMIT = 16;
  localparam int BLOCK_CYCLES = 8;

  // Block content classes
  typedef enum int {
    CLASS_ZERO,
    CLASS_ONES,
    CLASS_SMOOTH,
    CLASS_SPARSE,
    CLASS_SE_TIE,
    CLASS_BAND,
    CLASS_NOISE,
    CLASS_SPIKES,
    CLASS_PAIR_EDGE,
    CLASS_FULL,
    CLASS_MAX,
    CLASS_RANDOM
  } content_t;

  class tile_c;
    int id;
    logic [11:0] delta[BLOCKS][VALUES];
    logic [11:0] ref_sample;
    logic [31:0] desc;
    logic [15:0] crc;
    int drop_beats;  // beats sent before a drop, -1 for a good tile
    bit drop_with_item;
    int drop_gap;  // idle cycles before a drop end that comes alone
    int flip_block;  // block whose stored value is upset, -1 for none
    int flip_column;
    int flip_bit;
    bit expect_poison;
    int expect_bits;
    logic [31:0] expect_words[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Coder inputs
  logic prd_valid = 1'b0;
  logic [23:0] prd_delta = '0;
  logic [6:0] prd_index = '0;
  logic [11:0] prd_ref = '0;
  logic prd_end_valid = 1'b0;
  logic prd_end_drop = 1'b0;
  logic [31:0] prd_end_desc = '0;
  logic [15:0] prd_end_crc = '0;

  // Fields that carry no item are not the driver's: they hold junk, either
  // drawn anew every cycle or held from the last item as the predictor does
  bit junk_hold = 1'b0;
  logic [23:0] junk_delta = 24'($urandom);
  logic [6:0] junk_index = 7'($urandom);
  logic [11:0] junk_ref = 12'($urandom);
  logic junk_end_drop = 1'($urandom);
  logic [31:0] junk_end_desc = $urandom;
  logic [15:0] junk_end_crc = 16'($urandom);

  wire [23:0] in_delta = prd_valid ? prd_delta : junk_delta;
  wire [6:0] in_index = prd_valid ? prd_index : junk_index;
  wire [11:0] in_ref = prd_valid ? prd_ref : junk_ref;
  wire in_end_drop = prd_end_valid ? prd_end_drop : junk_end_drop;
  wire [31:0] in_end_desc = prd_end_valid ? prd_end_desc : junk_end_desc;
  wire [15:0] in_end_crc = prd_end_valid ? prd_end_crc : junk_end_crc;

  wire cod_piece_valid;
  wire [63:0] cod_piece_data;
  wire [6:0] cod_piece_len;
  wire cod_end_valid;
  wire cod_end_drop;
  wire cod_end_poison;
  wire [31:0] cod_end_desc;
  wire [15:0] cod_end_crc;
  wire cod_parity_event;
  wire [1:0] cod_tmr_fix;
  wire cod_busy;
  wire pck_piece_ready;
  wire pck_word_valid;
  wire [31:0] pck_word_data;
  wire pck_end_valid;
  wire pck_end_drop;
  wire pck_end_poison;
  wire [6:0] pck_end_words;
  wire [15:0] pck_end_bits;
  wire [31:0] pck_end_desc;
  wire [15:0] pck_end_crc;
  wire pck_overrun_event;
  wire pck_busy;

  // Packer driven directly
  logic dir_piece_valid = 1'b0;
  logic [63:0] dir_piece_data = '0;
  logic [6:0] dir_piece_len = '0;
  logic dir_end_valid = 1'b0;
  logic dir_end_drop = 1'b0;
  logic dir_end_poison = 1'b0;
  logic [31:0] dir_end_desc = '0;
  logic [15:0] dir_end_crc = '0;
  wire dir_ready;
  wire dir_word_valid;
  wire [31:0] dir_word_data;
  wire dir_out_end_valid;
  wire dir_out_end_drop;
  wire dir_out_end_poison;
  wire [6:0] dir_out_end_words;
  wire [15:0] dir_out_end_bits;
  wire [31:0] dir_out_end_desc;
  wire [15:0] dir_out_end_crc;
  wire dir_overrun_event;
  wire dir_busy;

  // Second extension index driven directly
  logic [11:0] gamma_left = '0;
  logic [11:0] gamma_right = '0;
  wire [9:0] gamma_value;
  wire gamma_big;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (junk_hold) begin
      if (prd_valid) begin
        junk_delta <= prd_delta;
        junk_index <= prd_index;
        junk_ref   <= prd_ref;
      end
      if (prd_end_valid) begin
        junk_end_drop <= prd_end_drop;
        junk_end_desc <= prd_end_desc;
        junk_end_crc  <= prd_end_crc;
      end
    end else begin
      junk_delta <= 24'($urandom);
      junk_index <= 7'($urandom);
      junk_ref <= 12'($urandom);
      junk_end_drop <= 1'($urandom);
      junk_end_desc <= $urandom;
      junk_end_crc <= 16'($urandom);
    end
  end

  mlg_cmp_coder u_coder (
      .clk             (clk),
      .rst_n           (rst_n),
      .prd_valid       (prd_valid),
      .prd_delta       (in_delta),
      .prd_index       (in_index),
      .prd_ref         (in_ref),
      .prd_end_valid   (prd_end_valid),
      .prd_end_drop    (in_end_drop),
      .prd_end_desc    (in_end_desc),
      .prd_end_crc     (in_end_crc),
      .pck_piece_ready (pck_piece_ready),
      .cod_piece_valid (cod_piece_valid),
      .cod_piece_data  (cod_piece_data),
      .cod_piece_len   (cod_piece_len),
      .cod_end_valid   (cod_end_valid),
      .cod_end_drop    (cod_end_drop),
      .cod_end_poison  (cod_end_poison),
      .cod_end_desc    (cod_end_desc),
      .cod_end_crc     (cod_end_crc),
      .cod_parity_event(cod_parity_event),
      .cod_tmr_fix     (cod_tmr_fix),
      .cod_busy        (cod_busy)
  );

  mlg_cmp_packer u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .cod_piece_valid  (cod_piece_valid),
      .cod_piece_data   (cod_piece_data),
      .cod_piece_len    (cod_piece_len),
      .cod_end_valid    (cod_end_valid),
      .cod_end_drop     (cod_end_drop),
      .cod_end_poison   (cod_end_poison),
      .cod_end_desc     (cod_end_desc),
      .cod_end_crc      (cod_end_crc),
      .pck_piece_ready  (pck_piece_ready),
      .pck_word_valid   (pck_word_valid),
      .pck_word_data    (pck_word_data),
      .pck_end_valid    (pck_end_valid),
      .pck_end_drop     (pck_end_drop),
      .pck_end_poison   (pck_end_poison),
      .pck_end_words    (pck_end_words),
      .pck_end_bits     (pck_end_bits),
      .pck_end_desc     (pck_end_desc),
      .pck_end_crc      (pck_end_crc),
      .pck_overrun_event(pck_overrun_event),
      .pck_busy         (pck_busy)
  );

  mlg_cmp_packer u_packer_direct (
      .clk              (clk),
      .rst_n            (rst_n),
      .cod_piece_valid  (dir_piece_valid),
      .cod_piece_data   (dir_piece_data),
      .cod_piece_len    (dir_piece_len),
      .cod_end_valid    (dir_end_valid),
      .cod_end_drop     (dir_end_drop),
      .cod_end_poison   (dir_end_poison),
      .cod_end_desc     (dir_end_desc),
      .cod_end_crc      (dir_end_crc),
      .pck_piece_ready  (dir_ready),
      .pck_word_valid   (dir_word_valid),
      .pck_word_data    (dir_word_data),
      .pck_end_valid    (dir_out_end_valid),
      .pck_end_drop     (dir_out_end_drop),
      .pck_end_poison   (dir_out_end_poison),
      .pck_end_words    (dir_out_end_words),
      .pck_end_bits     (dir_out_end_bits),
      .pck_end_desc     (dir_out_end_desc),
      .pck_end_crc      (dir_out_end_crc),
      .pck_overrun_event(dir_overrun_event),
      .pck_busy         (dir_busy)
  );

  mlg_cmp_gamma u_gamma_direct (
      .gam_left (gamma_left),
      .gam_right(gamma_right),
      .gam_value(gamma_value),
      .gam_big  (gamma_big)
  );

  int errors = 0;
  longint cycles = 0;
  int next_id = 0;
  int tiles_started = 0;
  int ends_seen = 0;
  int good_tiles = 0;
  int dropped_tiles = 0;
  int parity_expected = 0;
  int parity_seen = 0;
  int tmr_flips[2] = '{0, 0};
  int tmr_fixes[2] = '{0, 0};
  int max_latency = 0;
  int max_wait = 0;
  int max_busy = 0;
  bit store_half = 1'b0;
  realtime last_beat_time = 0;
  tile_c in_flight[$];
  logic [31:0] words_seen[$];

  // Coverage of the encoder's decisions
  int option_count[16];
  int tie_count[16];
  int run_at_block[BLOCKS + 1];
  int run_at_end[BLOCKS + 1];
  int k10_nc_ties = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_cmp_coder: %0t %s", $time, reason);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cmp_coder: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // Encoder from the specification

  function automatic int gamma(input int u, input int v);
    return (u + v) * (u + v + 1) / 2 + v;
  endfunction

  // Bits of an option for one block, -1 when it is not a candidate
  function automatic int option_bits(input int option, input int values[VALUES]);
    int bits;
    if (option == OPTION_NC) return 196;
    if (option == OPTION_SE) begin
      bits = 5;
      for (int pair = 0; pair < VALUES / 2; pair++) begin
        if (values[2*pair] + values[2*pair+1] >= 32) return -1;
        bits += gamma(values[2*pair], values[2*pair+1]) + 1;
      end
      return bits;
    end
    bits = 4 + 16 * (option - 1);
    foreach (values[i]) bits += (values[i] >> (option - 1)) + 1;
    return bits;
  endfunction

  function automatic int choose(input int values[VALUES], input bit count);
    int best = -1;
    int best_bits = 0;
    int options[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 15};
    int bits[16];
    bit tie = 1'b0;
    foreach (options[i]) begin
      bits[options[i]] = option_bits(options[i], values);
      if (bits[options[i]] >= 0 && (best < 0 || bits[options[i]] < best_bits)) begin
        best = options[i];
        best_bits = bits[options[i]];
      end
    end
    foreach (options[i]) begin
      if (options[i] != best && bits[options[i]] == best_bits) tie = 1'b1;
    end
    if (count) begin
      option_count[best]++;
      if (tie) tie_count[best]++;
      if (best == 11 && bits[OPTION_NC] == best_bits) k10_nc_ties++;
    end
    return best;
  endfunction

  function automatic void put(ref bit code[$], input int value, input int width);
    for (int position = width - 1; position >= 0; position--) begin
      code.push_back(bit'((value >> position) & 1));
    end
  endfunction

  function automatic void put_fs(ref bit code[$], input int count);
    repeat (count) code.push_back(1'b0);
    code.push_back(1'b1);
  endfunction

  function automatic void put_block(ref bit code[$], input int option, input int values[VALUES]);
    if (option == OPTION_SE) begin
      put(code, 1, 5);
      for (int pair = 0; pair < VALUES / 2; pair++) begin
        put_fs(code, gamma(values[2*pair], values[2*pair+1]));
      end
    end else if (option == OPTION_NC) begin
      put(code, 15, 4);
      foreach (values[i]) put(code, values[i], 12);
    end else begin
      put(code, option, 4);
      foreach (values[i]) put_fs(code, values[i] >> (option - 1));
      foreach (values[i]) put(code, values[i], option - 1);
    end
  endfunction

  function automatic void encode(tile_c tile, input bit count);
    bit code[$];
    int run = 0;
    int values[VALUES];
    int stored[VALUES];
    int option;
    bit zero;
    put(code, tile.ref_sample, 12);
    for (int block = 0; block < BLOCKS; block++) begin
      zero = 1'b1;
      for (int column = 0; column < VALUES; column++) begin
        values[column] = tile.delta[block][column];
        if (values[column] != 0) zero = 1'b0;
      end
      if (zero) begin
        run++;
        continue;
      end
      if (run > 0) begin
        put(code, 0, 5);
        put_fs(code, run - 1);
        if (count) run_at_block[run]++;
        run = 0;
      end
      option = choose(values, count);
      if (block == tile.flip_block) begin
        stored = values;
        if (tile.flip_bit < 12) stored[tile.flip_column] ^= 1 << tile.flip_bit;
        put_block(code, OPTION_NC, stored);
      end else begin
        put_block(code, option, values);
      end
    end
    if (run > 0) begin
      put(code, 0, 5);
      put_fs(code, run - 1);
      if (count) run_at_end[run]++;
    end
    tile.expect_bits   = code.size();
    tile.expect_poison = tile.flip_block >= 0;
    while (code.size() % 32 != 0) code.push_back(1'b0);
    tile.expect_words.delete();
    for (int word = 0; word < code.size() / 32; word++) begin
      logic [31:0] value = '0;
      for (int position = 0; position < 32; position++) begin
        value = {value[30:0], code[32*word+position]};
      end
      tile.expect_words.push_back(value);
    end
  endfunction

  // Tile content

  function automatic int band_value(input int k);
    int low = (3 << k) >> 1;
    int high = (2 << k) - 1;
    if (high > 4095) high = 4095;
    return $urandom_range(high, low);
  endfunction

  function automatic void fill_block(tile_c tile, input int block, input content_t content);
    int width = $urandom_range(12, 0);
    int k = $urandom_range(10, 1);
    for (int column = 0; column < VALUES; column++) begin
      int value;
      case (content)
        CLASS_ZERO: value = 0;
        CLASS_ONES: value = 1;
        CLASS_SMOOTH: value = $urandom_range(2, 0);
        CLASS_SPARSE: value = ($urandom_range(7, 0) == 0) ? 1 : 0;
        CLASS_SE_TIE: value = (column == 0) ? 4 : (column == 2) ? 2 : 0;
        CLASS_BAND: value = band_value(k);
        CLASS_NOISE: value = $urandom_range((1 << width) - 1, 0);
        CLASS_SPIKES: value = ($urandom_range(11, 0) == 0) ? $urandom_range(4095, 100) : 0;
        CLASS_PAIR_EDGE: value = ($urandom_range(7, 0) == 0) ? 1 : 0;
        CLASS_FULL: value = $urandom_range(4095, 0);
        CLASS_MAX: value = 4095;
        default: value = $urandom_range(3, 0) << $urandom_range(10, 0);
      endcase
      tile.delta[block][column] = value[11:0];
    end
    // One pair of small values that sum to 31, 32 or 33, around the exclusion
    if (content == CLASS_PAIR_EDGE) begin
      int sum = $urandom_range(33, 31);
      int left = $urandom_range(31, sum - 31);
      tile.delta[block][2] = left[11:0];
      tile.delta[block][3] = 12'(sum - left);
    end
  endfunction

  function automatic tile_c new_tile();
    tile_c tile = new();
    tile.id = next_id++;
    tile.ref_sample = 12'($urandom);
    tile.desc = $urandom;
    tile.crc = 16'($urandom);
    tile.drop_beats = -1;
    tile.drop_with_item = 1'b0;
    tile.drop_gap = $urandom_range(2, 0);
    tile.flip_block = -1;
    for (int block = 0; block < BLOCKS; block++) fill_block(tile, block, CLASS_ZERO);
    return tile;
  endfunction

  function automatic void fix_reference(tile_c tile);
    tile.delta[0][0] = '0;
  endfunction

  // Driver

  task automatic wait_room();
    while (tiles_started - ends_seen >= MAX_IN_FLIGHT) @(negedge clk);
  endtask

  task automatic idle(input int count);
    prd_valid = 1'b0;
    prd_end_valid = 1'b0;
    repeat (count) @(negedge clk);
  endtask

  task automatic upset_store(tile_c tile, input bit half);
    int entry = 16 * half + tile.flip_column;
    u_coder.u_store.store_q[entry][tile.flip_bit] = ~u_coder.u_store.store_q[entry][tile.flip_bit];
  endtask

  // Sends one tile; bubble_pct is the chance of an empty cycle before a beat
  task automatic send_tile(tile_c tile, input int bubble_pct);
    int beats = (tile.drop_beats < 0) ? BEATS : tile.drop_beats;
    bit flip_half = 1'b0;
    bit flip_due = 1'b0;
    wait_room();
    fix_reference(tile);
    if (tile.drop_beats < 0) encode(tile, 1'b1);
    in_flight.push_back(tile);
    tiles_started++;
    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(99, 0) < bubble_pct) idle(1);
      prd_valid = 1'b1;
      prd_index = beat[6:0];
      prd_delta = {tile.delta[beat/8][2*(beat%8)+1], tile.delta[beat/8][2*(beat%8)]};
      prd_ref = (beat == 0) ? tile.ref_sample : 12'($urandom);
      prd_end_valid = 1'b0;
      prd_end_drop = 1'b0;
      prd_end_desc = $urandom;
      prd_end_crc = 16'($urandom);
      if (beat == beats - 1 && tile.drop_with_item) begin
        prd_end_valid = 1'b1;
        prd_end_drop  = 1'b1;
      end else if (beat == BEATS - 1 && tile.drop_beats < 0) begin
        prd_end_valid = 1'b1;
        prd_end_desc  = tile.desc;
        prd_end_crc   = tile.crc;
      end
      if (beat % 8 == 7 && beat / 8 == tile.flip_block) begin
        flip_half = store_half;
        flip_due  = 1'b1;
      end
      if (beat % 8 == 7) store_half = ~store_half;
      @(negedge clk);
      if (beat == BEATS - 1 && tile.drop_beats < 0) last_beat_time = $realtime;
      if (flip_due) begin
        upset_store(tile, flip_half);
        flip_due = 1'b0;
      end
    end
    if (tile.drop_beats >= 0 && !tile.drop_with_item) begin
      if (tile.drop_beats > 0) idle(tile.drop_gap);
      prd_valid = 1'b0;
      prd_end_valid = 1'b1;
      prd_end_drop = 1'b1;
      @(negedge clk);
    end
    prd_valid = 1'b0;
    prd_end_valid = 1'b0;
    prd_end_drop = 1'b0;
    // The next tile's first beat comes after its descriptor beat
    if (tile.drop_beats < 0) @(negedge clk);
  endtask

  task automatic send_drop(tile_c tile, input int bubble_pct);
    tile.drop_beats = $urandom_range(BEATS - 1, 0);
    tile.drop_with_item = (tile.drop_beats > 0) && ($urandom_range(1, 0) == 1);
    send_tile(tile, bubble_pct);
  endtask

  // Monitors

  always @(posedge clk) begin
    if (rst_n && pck_word_valid) words_seen.push_back(pck_word_data);
    if (rst_n && pck_end_valid) check_end();
    if (rst_n && cod_parity_event) parity_seen++;
    if (rst_n) begin
      for (int copy = 0; copy < 2; copy++) if (cod_tmr_fix[copy]) tmr_fixes[copy]++;
    end
    if (rst_n && pck_overrun_event) fail("overrun event from the coder's packer");
  end

  task automatic check_end();
    tile_c tile;
    int latency;
    ends_seen++;
    if (in_flight.size() == 0) begin
      fail("end marker with no tile in flight");
      return;
    end
    tile = in_flight.pop_front();
    if (tile.drop_beats >= 0) begin
      dropped_tiles++;
      if (!pck_end_drop) fail($sformatf("tile %0d: good end for a dropped tile", tile.id));
      words_seen.delete();
      return;
    end
    good_tiles++;
    // Edges from the one that takes beat 127 to the one that sees the end
    latency = int'(($realtime - last_beat_time + 5) / 10);
    if (latency > max_latency) max_latency = latency;
    if (pck_end_drop) fail($sformatf("tile %0d: drop end for a good tile", tile.id));
    if (pck_end_poison !== tile.expect_poison)
      fail($sformatf("tile %0d: poison %b, expected %b", tile.id, pck_end_poison, tile.expect_poison
           ));
    if (pck_end_bits != tile.expect_bits)
      fail($sformatf(
           "tile %0d: code length %0d, expected %0d", tile.id, pck_end_bits, tile.expect_bits));
    if (pck_end_words != tile.expect_words.size())
      fail($sformatf(
           "tile %0d: %0d words, expected %0d", tile.id, pck_end_words, tile.expect_words.size()));
    if (pck_end_desc != tile.desc || pck_end_crc != tile.crc)
      fail($sformatf("tile %0d: descriptor or CRC", tile.id));
    if (words_seen.size() != tile.expect_words.size()) begin
      fail($sformatf(
           "tile %0d: %0d words written, expected %0d",
           tile.id,
           words_seen.size(),
           tile.expect_words.size()
           ));
    end else begin
      foreach (words_seen[i]) begin
        if (words_seen[i] != tile.expect_words[i]) begin
          fail($sformatf(
               "tile %0d word %0d: %h, expected %h", tile.id, i, words_seen[i], tile.expect_words[i]
               ));
          break;
        end
      end
    end
    words_seen.delete();
  endtask

  // Per block job: cycles in the former and cycles spent waiting for the packer
  int job_cycles = 0;
  int job_waits = 0;
  bit job_block = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_coder.u_form.frm_active_q) job_cycles++;
      if (cod_piece_valid && !pck_piece_ready) job_waits++;
      if (u_coder.u_form.frm_pop) begin
        if (job_block) begin
          if (job_cycles > max_busy) max_busy = job_cycles;
          if (job_waits > max_wait) max_wait = job_waits;
        end
        job_block  = u_coder.u_form.job_block & ~u_coder.u_form.job_drop;
        job_cycles = 0;
        job_waits  = 0;
      end
    end
  end

  // Upsets of one TMR copy of the option registers
  task automatic upset_option(input int register, input int copy, input int bit_index);
    if (register == 0) begin
      case (copy)
        0:
        u_coder.u_select.u_option.u_copy0.copy_q_r[bit_index] = ~u_coder.u_select.u_option.u_copy0.copy_q_r[bit_index];
        1:
        u_coder.u_select.u_option.u_copy1.copy_q_r[bit_index] = ~u_coder.u_select.u_option.u_copy1.copy_q_r[bit_index];
        default:
        u_coder.u_select.u_option.u_copy2.copy_q_r[bit_index] = ~u_coder.u_select.u_option.u_copy2.copy_q_r[bit_index];
      endcase
    end else begin
      case (copy)
        0:
        u_coder.u_form.u_option.u_copy0.copy_q_r[bit_index] = ~u_coder.u_form.u_option.u_copy0.copy_q_r[bit_index];
        1:
        u_coder.u_form.u_option.u_copy1.copy_q_r[bit_index] = ~u_coder.u_form.u_option.u_copy1.copy_q_r[bit_index];
        default:
        u_coder.u_form.u_option.u_copy2.copy_q_r[bit_index] = ~u_coder.u_form.u_option.u_copy2.copy_q_r[bit_index];
      endcase
    end
    tmr_flips[register]++;
  endtask

  bit tmr_storm = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (tmr_storm && $urandom_range(19, 0) == 0) begin
        upset_option($urandom_range(1, 0), $urandom_range(2, 0), $urandom_range(3, 0));
        repeat (3) @(negedge clk);
      end
    end
  end

  // Directed and random tiles

  task automatic tile_of_class(input content_t content, input int bubble_pct);
    tile_c tile = new_tile();
    for (int block = 0; block < BLOCKS; block++) fill_block(tile, block, content);
    send_tile(tile, bubble_pct);
  endtask

  task automatic random_tile(input int bubble_pct);
    tile_c tile = new_tile();
    for (int block = 0; block < BLOCKS; block++) begin
      fill_block(tile, block, content_t'($urandom_range(CLASS_RANDOM, 1)));
    end
    send_tile(tile, bubble_pct);
  endtask

  // A tile dropped after a given number of beats, its end alone or with the
  // last beat, and a coded tile right behind it
  task automatic drop_then_tile(input int beats, input bit with_item);
    tile_c tile = new_tile();
    for (int block = 0; block < BLOCKS; block++) fill_block(tile, block, CLASS_RANDOM);
    tile.drop_beats = beats;
    tile.drop_with_item = with_item;
    tile.drop_gap = 0;
    send_tile(tile, 0);
    random_tile(0);
  endtask

  task automatic run_tiles();
    tile_c tile;

    // Coded tiles straight after reset
    repeat (3) random_tile(0);

    // Drops at every beat position, with the idle fields held as the
    // predictor holds them and then drawn at random
    for (int hold = 1; hold >= 0; hold--) begin
      junk_hold = hold[0];
      for (int beats = 0; beats <= BEATS; beats++) begin
        if (beats < BEATS) drop_then_tile(beats, 1'b0);
        if (beats > 0) drop_then_tile(beats, 1'b1);
      end
    end
    junk_hold = 1'b0;
    $display("tb_cmp_coder: drops at every beat done at cycle %0d", cycles);

    // Flat tile, then runs ending at a block and at the tile end
    tile = new_tile();
    send_tile(tile, 0);
    for (int length = 1; length < BLOCKS; length++) begin
      int starts[2] = '{0, $urandom_range(BLOCKS - 1 - length, 0)};
      foreach (starts[i]) begin
        tile = new_tile();
        for (int block = 0; block < BLOCKS; block++) begin
          if (block >= starts[i] && block < starts[i] + length) begin
            fill_block(tile, block, CLASS_ZERO);
          end else begin
            fill_block(tile, block, CLASS_RANDOM);
            tile.delta[block][$urandom_range(15, 1)] = 12'd1;
          end
        end
        send_tile(tile, 0);
      end
    end
    for (int length = 1; length <= BLOCKS; length++) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS - length; block++) begin
        fill_block(tile, block, CLASS_NOISE);
        tile.delta[block][$urandom_range(15, 1)] = 12'd3;
      end
      send_tile(tile, $urandom_range(30, 0));
    end
    $display("tb_cmp_coder: runs done at cycle %0d", cycles);

    // One class per tile
    for (int content = CLASS_ZERO; content <= CLASS_RANDOM; content++) begin
      repeat (3) tile_of_class(content_t'(content), 0);
    end
    for (int k = 1; k <= 10; k++) begin
      repeat (2) begin
        tile = new_tile();
        for (int block = 0; block < BLOCKS; block++) begin
          for (int column = 0; column < VALUES; column++)
          tile.delta[block][column] = 12'(band_value(k));
        end
        send_tile(tile, 0);
      end
    end
    $display("tb_cmp_coder: classes done at cycle %0d", cycles);

    // Worst case for the packer: runs before raw blocks at full rate
    repeat (6) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) begin
        fill_block(tile, block, (block % 2 == 0) ? CLASS_ZERO : CLASS_MAX);
      end
      send_tile(tile, 0);
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) fill_block(tile, block, CLASS_FULL);
      send_tile(tile, 0);
    end

    // Random mixes, with drops
    repeat (300) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) begin
        fill_block(tile, block, content_t'($urandom_range(CLASS_RANDOM, 0)));
      end
      if ($urandom_range(4, 0) == 0) send_drop(tile, $urandom_range(20, 0));
      else send_tile(tile, ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(40, 0));
    end
    $display("tb_cmp_coder: random mix done at cycle %0d", cycles);

    // Drop storms, tiles with no beats among them
    repeat (40) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) fill_block(tile, block, CLASS_FULL);
      tile.drop_beats = ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(24, 1);
      tile.drop_with_item = (tile.drop_beats > 0) && ($urandom_range(1, 0) == 1);
      send_tile(tile, 0);
      if ($urandom_range(3, 0) == 0) begin
        tile = new_tile();
        for (int block = 0; block < BLOCKS; block++) begin
          fill_block(tile, block, content_t'($urandom_range(CLASS_RANDOM, 0)));
        end
        send_tile(tile, 0);
      end
    end
    $display("tb_cmp_coder: drop storms done at cycle %0d", cycles);

    // Parity upsets in the block store
    repeat (40) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) begin
        fill_block(tile, block, content_t'($urandom_range(CLASS_RANDOM, 0)));
      end
      fix_reference(tile);
      tile.flip_block = $urandom_range(BLOCKS - 1, 0);
      tile.delta[tile.flip_block][$urandom_range(15, 1)] |= 12'd1;
      tile.flip_column = $urandom_range(15, 0);
      tile.flip_bit = $urandom_range(12, 0);
      parity_expected++;
      send_tile(tile, $urandom_range(20, 0));
    end
    $display("tb_cmp_coder: parity upsets done at cycle %0d", cycles);

    // Upsets of the option registers under traffic
    tmr_storm = 1'b1;
    repeat (60) begin
      tile = new_tile();
      for (int block = 0; block < BLOCKS; block++) begin
        fill_block(tile, block, content_t'($urandom_range(CLASS_RANDOM, 0)));
      end
      if ($urandom_range(5, 0) == 0) send_drop(tile, 10);
      else send_tile(tile, $urandom_range(10, 0));
    end
    tmr_storm = 1'b0;
    $display("tb_cmp_coder: option upsets done at cycle %0d", cycles);
  endtask

  // Packer driven directly: random pieces, drops and cut codes

  bit direct_code[$];
  logic [31:0] direct_words[$];
  int direct_ends = 0;

  logic direct_end_drop;
  logic direct_end_poison;
  logic [6:0] direct_end_words;
  logic [15:0] direct_end_bits;
  logic [31:0] direct_end_desc;
  logic [15:0] direct_end_crc;

  always @(posedge clk) begin
    if (rst_n && dir_word_valid) direct_words.push_back(dir_word_data);
    if (rst_n && dir_out_end_valid) begin
      direct_ends++;
      direct_end_drop   = dir_out_end_drop;
      direct_end_poison = dir_out_end_poison;
      direct_end_words  = dir_out_end_words;
      direct_end_bits   = dir_out_end_bits;
      direct_end_desc   = dir_out_end_desc;
      direct_end_crc    = dir_out_end_crc;
    end
  end

  task automatic direct_piece(input int length);
    logic [63:0] data = {$urandom, $urandom};
    for (int position = length - 1; position >= 0; position--)
      direct_code.push_back(data[position]);
    // Bits above the length must not matter
    dir_piece_valid = 1'b1;
    dir_piece_data  = data;
    dir_piece_len   = length[6:0];
    wait_taken();
    dir_piece_valid = 1'b0;
    if ($urandom_range(3, 0) == 0) @(negedge clk);
  endtask

  // Called at a falling edge; the ready seen there holds until the next rising edge
  task automatic wait_taken();
    bit taken;
    do begin
      taken = dir_ready;
      @(negedge clk);
    end while (!taken);
  endtask

  task automatic direct_end(input bit drop, input bit poison);
    dir_end_valid  = 1'b1;
    dir_end_drop   = drop;
    dir_end_poison = poison;
    dir_end_desc   = $urandom;
    dir_end_crc    = 16'($urandom);
    wait_taken();
    dir_end_valid = 1'b0;
  endtask

  task automatic direct_tile(input int target_bits, input bit drop);
    int ends_before = direct_ends;
    int expect_words;
    int expect_bits;
    bit cut;
    logic [31:0] desc;
    logic [15:0] crc;
    direct_code.delete();
    direct_words.delete();
    while (direct_code.size() < target_bits) begin
      int length = $urandom_range(64, 1);
      if (direct_code.size() + length > target_bits) length = target_bits - direct_code.size();
      direct_piece(length);
    end
    direct_end(drop, 1'b0);
    desc = dir_end_desc;
    crc  = dir_end_crc;
    while (direct_ends == ends_before) @(negedge clk);
    if (drop) begin
      if (!direct_end_drop) fail("direct packer: good end for a drop");
      return;
    end
    cut = target_bits > CUT_BITS;
    expect_bits = cut ? CUT_BITS : target_bits;
    expect_words = (expect_bits + 31) / 32;
    while (direct_code.size() % 32 != 0) direct_code.push_back(1'b0);
    if (direct_end_drop) fail("direct packer: drop end for a good tile");
    if (direct_end_words != expect_words)
      fail($sformatf("direct packer: %0d words, expected %0d", direct_end_words, expect_words));
    if (direct_end_bits != expect_bits)
      fail($sformatf("direct packer: %0d bits, expected %0d", direct_end_bits, expect_bits));
    if (direct_end_poison != cut)
      fail($sformatf("direct packer: poison %b with cut %b", direct_end_poison, cut));
    if (direct_end_desc != desc || direct_end_crc != crc) fail("direct packer: descriptor or CRC");
    if (direct_words.size() != expect_words)
      fail($sformatf(
           "direct packer: %0d words written, expected %0d", direct_words.size(), expect_words));
    foreach (direct_words[i]) begin
      logic [31:0] value = '0;
      for (int position = 0; position < 32; position++) begin
        value = {value[30:0], direct_code[32*i+position]};
      end
      if (i < expect_words && direct_words[i] != value) begin
        fail($sformatf("direct packer word %0d: %h, expected %h", i, direct_words[i], value));
        break;
      end
    end
  endtask

  int direct_overruns = 0;
  always @(posedge clk) if (rst_n && dir_overrun_event) direct_overruns++;

  task automatic run_direct();
    int overruns_expected = 0;
    // Lengths around the cut, then random ones
    int lengths[$] = '{33, 3148, 3167, 3168, 3169, 3200, 3500, 40, 4000, 100};
    foreach (lengths[i]) begin
      direct_tile(lengths[i], 1'b0);
      if (lengths[i] > CUT_BITS) overruns_expected++;
    end
    repeat (40) begin
      int length = $urandom_range(3400, 1);
      bit drop = $urandom_range(4, 0) == 0;
      direct_tile(length, drop);
      if (!drop && length > CUT_BITS) overruns_expected++;
    end
    repeat (2) @(negedge clk);
    if (direct_overruns != overruns_expected)
      fail($sformatf(
           "direct packer: %0d overrun events, expected %0d", direct_overruns, overruns_expected));
  endtask

  // Index driven directly. The coder only chooses the second extension for
  // blocks of small pairs, so a wrong index of a larger pair never reaches
  // its output and is checked here. The pairs are every one below 64, then
  // a fixed spread over the full range, to leave the random stream alone.
  task automatic check_gamma(input int u, input int v);
    gamma_left  = u;
    gamma_right = v;
    @(negedge clk);
    if (gamma_big != (u + v >= 32))
      fail($sformatf("direct gamma (%0d, %0d): big %b", u, v, gamma_big));
    else if (!gamma_big && gamma_value != gamma(u, v))
      fail($sformatf("direct gamma (%0d, %0d): %0d, expected %0d", u, v, gamma_value, gamma(u, v)));
  endtask

  task automatic run_gamma();
    for (int u = 0; u < 64; u++) begin
      for (int v = 0; v < 64; v++) check_gamma(u, v);
    end
    for (int i = 0; i < 1024; i++) check_gamma((i * 1103 + 7) % 4096, (i * 2011 + 13) % 4096);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      run_tiles();
      run_direct();
      run_gamma();
    join

    // Drain
    while (ends_seen < tiles_started && cycles < WATCHDOG_CYCLES) @(negedge clk);
    repeat (20) @(negedge clk);
    if (cod_busy || pck_busy) fail("coder or packer busy after the last tile");

    // Results
    if (parity_seen != parity_expected)
      fail($sformatf("%0d parity events, expected %0d", parity_seen, parity_expected));
    for (int register = 0; register < 2; register++) begin
      if (tmr_fixes[register] != tmr_flips[register])
        fail($sformatf(
             "option register %0d: %0d TMR fixes for %0d upsets",
             register,
             tmr_fixes[register],
             tmr_flips[register]
             ));
      if (tmr_flips[register] == 0) fail($sformatf("option register %0d never upset", register));
    end
    for (int option = 0; option <= 11; option++) begin
      if (option_count[option] == 0) fail($sformatf("option %0d never chosen", option));
    end
    if (option_count[OPTION_NC] == 0) fail("no compression never chosen");
    if (tie_count[OPTION_SE] == 0 || tie_count[1] == 0 || k10_nc_ties == 0)
      fail("ties not all reached");
    for (int k = 2; k <= 10; k++) begin
      if (tie_count[k] == 0) fail($sformatf("no tie won by option %0d", k));
    end
    for (int length = 1; length <= BLOCKS; length++) begin
      if (length < BLOCKS && run_at_block[length] == 0)
        fail($sformatf("no run of %0d ending at a block", length));
      if (run_at_end[length] == 0) fail($sformatf("no run of %0d ending at the tile end", length));
    end
    if (max_latency > LATENCY_LIMIT) fail($sformatf("latency %0d cycles", max_latency));
    if (max_busy > BLOCK_CYCLES) fail($sformatf("a block took %0d cycles in the former", max_busy));

    $display("tb_cmp_coder: %0d good tiles, %0d dropped, %0d parity upsets, TMR upsets %0d and %0d",
             good_tiles, dropped_tiles, parity_expected, tmr_flips[0], tmr_flips[1]);
    $display(
        "tb_cmp_coder: options SE %0d FS %0d k1-10 %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d NC %0d",
        option_count[0], option_count[1], option_count[2], option_count[3], option_count[4],
        option_count[5], option_count[6], option_count[7], option_count[8], option_count[9],
        option_count[10], option_count[11], option_count[15]);
    $display(
        "tb_cmp_coder: latency after the last beat at most %0d cycles, former at most %0d cycles and %0d waits per block",
        max_latency, max_busy, max_wait);
    if (errors == 0) begin
      $display("PASS tb_cmp_coder");
      $finish;
    end else begin
      $display("FAIL tb_cmp_coder: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
