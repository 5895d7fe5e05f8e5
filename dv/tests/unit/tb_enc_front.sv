// Unit test of mlg_enc_front and mlg_enc_maps against a model written from the specification
module tb;

  localparam NUM_CHANNELS = 4;
  localparam BANK_DEPTH = 4096;
  `include "mlg_params.vh"

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int TILES_MAX = MAX_WIDTH_PIX / TILE_SIZE;
  localparam int PIX_MAX = (1 << PIX_W) - 1;

  // Image kinds
  localparam int IMG_RANDOM = 0;
  localparam int IMG_FLAT = 1;
  localparam int IMG_RAMP = 2;
  localparam int IMG_NOISY = 3;
  localparam int IMG_BLOCKS = 4;
  localparam int IMG_FULL = 5;
  localparam int IMG_EDGES = 6;
  localparam int IMG_KINDS = 7;

  // Parity upsets, by the field they hit
  localparam int UPSET_NONE = 0;
  localparam int UPSET_PAIR = 1;
  localparam int UPSET_OLD = 2;
  localparam int UPSET_NEW = 3;
  localparam int UPSET_OLD_UNUSED = 4;
  localparam int UPSET_NEW_UNUSED = 5;
  localparam int UPSET_SUMS = 6;
  localparam int UPSET_POOL = 7;
  localparam int UPSET_KINDS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic cfg_enable = 1'b0;
  logic [CONV1_KERNELS_W-1:0] cfg_conv1_kernels = CONV1_KERNELS_RESET;
  logic [CONV1_THRESH_W-1:0] cfg_conv1_thresh = '0;
  logic fe_pix_valid = 1'b0;
  logic [PIX_W-1:0] fe_pix_data = '0;
  logic fe_pix_sat = 1'b0;
  logic [PIX_COORD_W-1:0] fe_pix_x = '0;
  logic [3:0] fe_pix_line = '0;
  logic fe_pix_row_bit = 1'b0;
  logic enc_acc_half = 1'b0;
  logic cv2_map_rd_req = 1'b0;
  logic [TILE_COORD_W-1:0] cv2_map_rd_tile = '0;
  logic [MAP_WORD_SEL_W-1:0] cv2_map_rd_word = '0;

  wire fe_map_wr_valid;
  wire [TILE_COORD_W-1:0] fe_map_wr_tile;
  wire [MAP_WORD_SEL_W-1:0] fe_map_wr_word;
  wire [MAP_WORD_W-1:0] fe_map_wr_data;
  wire fe_busy;
  wire map_rd_grant;
  wire map_rd_valid;
  wire [MAP_WORD_W-1:0] map_rd_data;

  mlg_enc_front #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_conv1_kernels(cfg_conv1_kernels),
      .cfg_conv1_thresh (cfg_conv1_thresh),
      .fe_pix_valid     (fe_pix_valid),
      .fe_pix_data      (fe_pix_data),
      .fe_pix_sat       (fe_pix_sat),
      .fe_pix_x         (fe_pix_x),
      .fe_pix_line      (fe_pix_line),
      .fe_pix_row_bit   (fe_pix_row_bit),
      .fe_map_wr_valid  (fe_map_wr_valid),
      .fe_map_wr_tile   (fe_map_wr_tile),
      .fe_map_wr_word   (fe_map_wr_word),
      .fe_map_wr_data   (fe_map_wr_data),
      .fe_busy          (fe_busy)
  );

  mlg_enc_maps #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_maps (
      .clk            (clk),
      .rst_n          (rst_n),
      .enc_acc_half   (enc_acc_half),
      .fe_map_wr_valid(fe_map_wr_valid),
      .fe_map_wr_tile (fe_map_wr_tile),
      .fe_map_wr_word (fe_map_wr_word),
      .fe_map_wr_data (fe_map_wr_data),
      .cv2_map_rd_req (cv2_map_rd_req),
      .cv2_map_rd_tile(cv2_map_rd_tile),
      .cv2_map_rd_word(cv2_map_rd_word),
      .map_rd_grant   (map_rd_grant),
      .map_rd_valid   (map_rd_valid),
      .map_rd_data    (map_rd_data)
  );

  // Bookkeeping

  longint cyc = 0;
  int errors = 0;
  string first_error = "";

  always @(posedge clk) cyc <= cyc + 1;

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= 20) $error("cycle %0d: %s", cyc, reason);
  endfunction

  // Coverage of what was checked
  int n_rows = 0;
  int n_tiles = 0;
  int n_words = 0;
  int n_ones = 0;
  int n_zeros = 0;
  int n_invalid_seen = 0;
  int n_upsets[UPSET_KINDS];
  int n_reads = 0;
  int n_aborts = 0;
  int n_disables = 0;
  int n_back_to_back = 0;
  int n_wide = 0;
  int max_latency = 0;
  int n_store_checks = 0;

  // Row under test
  int pix[TILE_SIZE][MAX_WIDTH_PIX];
  bit sat[TILE_SIZE][MAX_WIDTH_PIX];
  logic [MAP_WORD_W-1:0] exp_word[TILES_MAX][MAP_WORDS_PER_TILE];
  bit exp_invalid[TILES_MAX];
  bit skip_pool[TILES_MAX];
  bit skip_sums[TILES_MAX];
  logic [LINE_WORD_W-1:0] exp_line[LINE_DEPTH];
  logic [POOL_ROW_W:0] exp_pending_pool[TILES_MAX];
  logic [SUMS_PARITY_BIT:0] exp_pending_sums[TILES_MAX];

  // What each map half holds, for the conv2 reads
  logic [MAP_WORD_W-1:0] half_word[2][TILES_MAX][MAP_WORDS_PER_TILE];
  bit half_skip[2][TILES_MAX];
  int half_tiles[2] = '{0, 0};

  // Upset planned for the row: flip at pixel (line, x) of the row
  int upset_kind = UPSET_NONE;
  int upset_line = -1;
  int upset_x = -1;
  int upset_index = 0;
  int upset_bit = 0;

  // Model

  function automatic bit parity_tag(input int u, input bit v);
    logic [TILE_COORD_W-1:0] tile;
    tile = u[TILE_COORD_W-1:0];
    return (^tile) ^ v;
  endfunction

  function automatic void model_row(input int tiles, input bit v);
    longint block[BLOCKS_PER_TILE][BLOCKS_PER_TILE];
    logic [POOL_ROW_W-1:0] rows[POOL_POSITIONS];
    int weight[CONV1_TAPS];
    bit conv[CONV1_POSITIONS][CONV1_POSITIONS];
    longint sw;
    longint resp_a;
    longint resp_s;
    longint resp;
    longint thresh;
    longint tile_sum;
    int sat_count;
    logic [TILESUM_W-1:0] sum_field;
    logic [SAT_COUNT_W-1:0] sat_field;
    logic [SUMS_PARITY_BIT-1:0] sums;
    logic [PAIR_SUM_W-1:0] pair_field;
    logic [BLOCK_SUM_W-1:0] old_field;
    logic [BLOCK_SUM_W-1:0] new_field;
    logic [POOL_ROW_W-1:0] last_even;
    longint pending_sum;
    int pending_sat;
    for (int u = 0; u < tiles; u++) begin
      for (int i = 0; i < BLOCKS_PER_TILE; i++) begin
        for (int j = 0; j < BLOCKS_PER_TILE; j++) begin
          block[i][j] = pix[2*i][16*u+2*j] + pix[2*i][16*u+2*j+1] +
              pix[2*i+1][16*u+2*j] + pix[2*i+1][16*u+2*j+1];
        end
      end
      // Line memory after line 15: pair sum of line 14, block rows 6 and 7
      for (int j = 0; j < BLOCKS_PER_TILE; j++) begin
        pair_field = PAIR_SUM_W'(pix[14][16*u+2*j] + pix[14][16*u+2*j+1]);
        old_field = BLOCK_SUM_W'(block[6][j]);
        new_field = BLOCK_SUM_W'(block[7][j]);
        exp_line[8*u+j] = {
          (^new_field) ^ parity_tag(u, v),
          new_field,
          (^old_field) ^ parity_tag(u, v),
          old_field,
          (^pair_field) ^ parity_tag(u, v),
          pair_field
        };
      end
      for (int w = 0; w < POOL_POSITIONS; w++) rows[w] = '0;
      last_even = '0;
      for (int f = 0; f < CONV1_FILTERS; f++) begin
        sw = 0;
        for (int k = 0; k < CONV1_TAPS; k++) begin
          weight[k] = cfg_conv1_kernels[CONV1_TAPS*f+k] ? 1 : -1;
          sw += weight[k];
        end
        thresh = longint'($signed(cfg_conv1_thresh[CONV1_RESP_W*f+:CONV1_RESP_W]));
        for (int r = 0; r < CONV1_POSITIONS; r++) begin
          for (int c = 0; c < CONV1_POSITIONS; c++) begin
            resp_a = 0;
            resp_s = 0;
            for (int dr = 0; dr < 3; dr++) begin
              for (int dc = 0; dc < 3; dc++) begin
                resp_a += weight[3*dr+dc] * block[r+dr][c+dc];
                resp_s += block[r+dr][c+dc];
              end
            end
            resp = 9 * resp_a - sw * resp_s;
            if (resp > 655200 || resp < -655200)
              fail($sformatf("model response %0d out of range", resp));
            conv[r][c] = (resp >= thresh);
          end
        end
        for (int pj = 0; pj < POOL_POSITIONS; pj++) begin
          last_even[16*pj+f] = conv[4][2*pj] | conv[4][2*pj+1];
        end
        for (int pi = 0; pi < POOL_POSITIONS; pi++) begin
          for (int pj = 0; pj < POOL_POSITIONS; pj++) begin
            rows[pi][16*pj+f] = conv[2*pi][2*pj] | conv[2*pi][2*pj+1] |
                conv[2*pi+1][2*pj] | conv[2*pi+1][2*pj+1];
          end
        end
      end
      for (int w = 0; w < POOL_POSITIONS; w++) begin
        exp_word[u][w] = {(^rows[w]) ^ parity_tag(u, v), rows[w]};
      end
      exp_pending_pool[u] = {(^last_even) ^ parity_tag(u, v), last_even};
      tile_sum = 0;
      sat_count = 0;
      for (int y = 0; y < TILE_SIZE; y++) begin
        if (y == TILE_SIZE - 1) begin
          pending_sum = tile_sum;
          pending_sat = sat_count;
        end
        for (int x = 16 * u; x < 16 * u + 16; x++) begin
          tile_sum += pix[y][x];
          sat_count += sat[y][x];
        end
      end
      sums = {1'b0, pending_sat[SAT_COUNT_W-1:0], pending_sum[TILESUM_W-1:0]};
      exp_pending_sums[u] = {(^sums) ^ parity_tag(u, v), sums};
      sum_field = tile_sum[TILESUM_W-1:0];
      sat_field = sat_count[SAT_COUNT_W-1:0];
      sums = {exp_invalid[u], sat_field, sum_field};
      exp_word[u][MAP_SUMS_WORD] = {
        {(MAP_WORD_W - SUMS_PARITY_BIT - 1) {1'b0}}, (^sums) ^ parity_tag(u, v), sums
      };
    end
  endfunction

  // Images

  function automatic void make_image(input int tiles, input int kind);
    int base;
    int amp;
    int sat_pct;
    base = $urandom_range(PIX_MAX);
    amp = $urandom_range(1, 400);
    sat_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 20);
    for (int y = 0; y < TILE_SIZE; y++) begin
      for (int x = 0; x < TILE_SIZE * tiles; x++) begin
        case (kind)
          IMG_RANDOM: pix[y][x] = $urandom_range(PIX_MAX);
          IMG_FLAT: pix[y][x] = base;
          IMG_RAMP: pix[y][x] = (base + 37 * x + 91 * y) % (PIX_MAX + 1);
          IMG_NOISY: begin
            pix[y][x] = base + $urandom_range(amp) - amp / 2;
            if (pix[y][x] < 0) pix[y][x] = 0;
            if (pix[y][x] > PIX_MAX) pix[y][x] = PIX_MAX;
          end
          IMG_BLOCKS: pix[y][x] = (((x / 3) + (y / 5)) % 2 == 1) ? PIX_MAX - base / 4 : base / 4;
          IMG_EDGES: pix[y][x] = ((((x / 2) % 3) == 0) || (((y / 2) % 4) == 1)) ? PIX_MAX : 0;
          default: pix[y][x] = PIX_MAX;
        endcase
        sat[y][x] = (pix[y][x] == PIX_MAX) || ($urandom_range(99) < sat_pct);
      end
    end
  endfunction

  // Configuration

  task automatic set_config(input int kind);
    logic [CONV1_RESP_W-1:0] t1;
    int range;
    // Changed only while disabled, as the registers require
    @(posedge clk);
    #1;
    cfg_enable = 1'b0;
    case (kind)
      0: begin
        cfg_conv1_kernels = CONV1_KERNELS_RESET;
        cfg_conv1_thresh  = '0;
      end
      default: begin
        for (int f = 0; f < CONV1_FILTERS; f++) begin
          case ($urandom_range(
              9
          ))
            0: cfg_conv1_kernels[CONV1_TAPS*f+:CONV1_TAPS] = '1;
            1: cfg_conv1_kernels[CONV1_TAPS*f+:CONV1_TAPS] = '0;
            default: cfg_conv1_kernels[CONV1_TAPS*f+:CONV1_TAPS] = $urandom;
          endcase
          range = 0;
          case ($urandom_range(
              9
          ))
            0: t1 = '0;
            1: t1 = 21'h0F_FFFF;
            2: t1 = 21'h10_0000;
            3: t1 = 21'd1;
            4: t1 = -21'sd1;
            5: range = 2000;
            6: range = 200000;
            default: range = 40000;
          endcase
          if (range != 0) t1 = CONV1_RESP_W'($urandom_range(2 * range) - range);
          cfg_conv1_thresh[CONV1_RESP_W*f+:CONV1_RESP_W] = t1;
        end
      end
    endcase
    repeat (3) begin
      @(posedge clk);
      #1;
    end
    cfg_enable = 1'b1;
  endtask

  // Memory contents that no row may depend on

  task automatic scramble_memories();
    for (int a = 0; a < LINE_DEPTH; a++) u_front.u_line_ram.mem[a] = {$urandom, $urandom};
    for (int a = 0; a < TILES_MAX; a++) begin
      u_front.u_pend_ram.mem[a] = {$urandom, $urandom, $urandom};
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) begin
        u_maps.u_map_ram.mem[{
          enc_acc_half, a[TILE_COORD_W-1:0], w[MAP_WORD_SEL_W-1:0]
        }] = {
          $urandom, $urandom
        };
      end
    end
  endtask

  // Upsets

  function automatic void plan_upset(input int tiles, input int kind);
    int u;
    upset_kind = kind;
    u = $urandom_range(tiles - 1);
    upset_index = 8 * u + $urandom_range(7);
    case (kind)
      UPSET_PAIR: begin
        upset_line = 2 * $urandom_range(7) + 1;
        upset_bit  = LINE_PAIR_LSB + $urandom_range(PAIR_SUM_W);
      end
      UPSET_OLD: begin
        upset_line = 2 * $urandom_range(2, 7) + 1;
        upset_bit  = LINE_OLD_LSB + $urandom_range(BLOCK_SUM_W);
      end
      UPSET_NEW: begin
        upset_line = 2 * $urandom_range(2, 7) + 1;
        upset_bit  = LINE_NEW_LSB + $urandom_range(BLOCK_SUM_W);
      end
      UPSET_OLD_UNUSED: begin
        // Block row 1 shifts the old row out without reading it
        upset_line = 3;
        upset_bit  = LINE_OLD_LSB + $urandom_range(BLOCK_SUM_W);
      end
      UPSET_NEW_UNUSED: begin
        // Block row 0 moves this field to the old row, which block row 1 drops
        upset_line = 1;
        upset_bit  = LINE_NEW_LSB + $urandom_range(BLOCK_SUM_W);
      end
      UPSET_SUMS: begin
        upset_index = u;
        upset_line  = $urandom_range(1, 15);
        upset_bit   = $urandom_range(SUMS_PARITY_BIT);
      end
      UPSET_POOL: begin
        upset_index = u;
        upset_line  = 4 * $urandom_range(1, 3) + 2;
        upset_bit   = $urandom_range(POOL_ROW_W);
      end
      default: upset_line = -1;
    endcase
    // Flip before the pixel that reads the entry, after the last write to it
    case (kind)
      UPSET_SUMS: upset_x = 16 * u + 14;
      UPSET_POOL: upset_x = 16 * u + 14;
      default: upset_x = 2 * upset_index;
    endcase
    if (kind == UPSET_NONE) return;
    if (kind != UPSET_OLD_UNUSED && kind != UPSET_NEW_UNUSED) begin
      exp_invalid[u] = 1'b1;
      skip_pool[u]   = 1'b1;
      if (kind == UPSET_SUMS) skip_sums[u] = 1'b1;
    end
    n_upsets[kind]++;
  endfunction

  task automatic apply_upset(input int line, input int x);
    if (upset_kind == UPSET_NONE || line != upset_line || x != upset_x) return;
    case (upset_kind)
      UPSET_SUMS:
      u_front.u_pend_ram.mem[upset_index][PENDING_SUMS_LSB+upset_bit] =
          ~u_front.u_pend_ram.mem[upset_index][PENDING_SUMS_LSB+upset_bit];
      UPSET_POOL:
      u_front.u_pend_ram.mem[upset_index][PENDING_POOL_LSB+upset_bit] =
          ~u_front.u_pend_ram.mem[upset_index][PENDING_POOL_LSB+upset_bit];
      default:
      u_front.u_line_ram.mem[upset_index][upset_bit] = ~u_front.u_line_ram.mem[upset_index][upset_bit];
    endcase
  endtask

  // Pixels

  longint last_pix_cyc = -1;

  task automatic send_pixel(input int line, input int x, input bit v);
    apply_upset(line, x);
    fe_pix_valid = 1'b1;
    fe_pix_data = pix[line][x][PIX_W-1:0];
    fe_pix_sat = sat[line][x];
    fe_pix_x = x[PIX_COORD_W-1:0];
    fe_pix_line = line[3:0];
    fe_pix_row_bit = v;
    last_pix_cyc = cyc;
    @(posedge clk);
    #1;
    fe_pix_valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Map check, ENC_FRONT_DELAY cycles after the edge that took the last pixel.
  // The expected words are copied before the next row's model overwrites them.
  bit check_done = 1'b1;
  logic [MAP_WORD_W-1:0] words[TILES_MAX][MAP_WORDS_PER_TILE];
  bit invalid[TILES_MAX];
  bit no_pool[TILES_MAX];
  bit no_sums[TILES_MAX];
  logic [LINE_WORD_W-1:0] check_line[LINE_DEPTH];
  logic [POOL_ROW_W:0] check_pending_pool[TILES_MAX];
  logic [SUMS_PARITY_BIT:0] check_pending_sums[TILES_MAX];
  int check_slot;
  string check_upset;

  // Map writes counted per row. A row's count starts ENC_FRONT_DELAY cycles
  // after its first pixel, when the previous row's writes are all in.
  int wr_count[2][TILES_MAX][MAP_WORDS_PER_TILE];
  int wr_slot = 0;
  int wr_next_slot = 0;
  longint wr_switch_cyc = 0;

  always @(posedge clk) begin
    if (cyc >= wr_switch_cyc) wr_slot = wr_next_slot;
    if (rst_n && fe_map_wr_valid) wr_count[wr_slot][fe_map_wr_tile][fe_map_wr_word]++;
  end

  task automatic check_row(input int tiles, input bit v, input longint pix_cyc);
    logic [MAP_WORD_W-1:0] seen;
    logic [PENDING_WORD_W-1:0] pending;
    bit busy[ENC_FRONT_DELAY+1];
    bit wrote[ENC_FRONT_DELAY+1];
    int last;
    last = 0;
    for (int k = 1; k <= ENC_FRONT_DELAY; k++) begin
      @(posedge clk);
      busy[k]  = fe_busy;
      wrote[k] = fe_map_wr_valid;
      if (fe_map_wr_valid) last = k;
      #1;
    end
    if (last > max_latency) max_latency = last;
    for (int k = 1; k <= last; k++) begin
      if (!busy[k])
        fail($sformatf("busy low %0d cycles after the last pixel, before the last write", k));
    end
    if (last_pix_cyc == pix_cyc && fe_busy)
      fail("busy after the row's last write without new pixels");

    // Every word of the row written exactly once
    for (int u = 0; u < TILES_MAX; u++) begin
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) begin
        if (wr_count[check_slot][u][w] != ((u < tiles) ? 1 : 0)) begin
          fail($sformatf(
               "row %0d tile %0d word %0d written %0d times",
               n_rows,
               u,
               w,
               wr_count[check_slot][u][w]
               ));
        end
      end
    end

    // Line memory and pending stores as the row leaves them, unless the next
    // row has started on them
    if (last_pix_cyc == pix_cyc) begin
      n_store_checks++;
      for (int u = 0; u < tiles; u++) begin
        if (no_pool[u] || no_sums[u]) continue;
        for (int j = 0; j < BLOCKS_PER_TILE; j++) begin
          if (u_front.u_line_ram.mem[8*u+j] !== check_line[8*u+j]) begin
            fail($sformatf(
                 "line memory entry %0d: seen %h, expected %h",
                 8 * u + j,
                 u_front.u_line_ram.mem[8*u+j],
                 check_line[8*u+j]
                 ));
          end
        end
        pending = u_front.u_pend_ram.mem[u];
        if (pending[PENDING_POOL_LSB+:POOL_ROW_W+1] !== check_pending_pool[u]) begin
          fail($sformatf(
               "pending pooled bits of tile %0d: seen %h, expected %h",
               u,
               pending[PENDING_POOL_LSB+:POOL_ROW_W+1],
               check_pending_pool[u]
               ));
        end
        if (pending[PENDING_SUMS_LSB+:SUMS_PARITY_BIT+1] !== check_pending_sums[u]) begin
          fail($sformatf(
               "pending sums of tile %0d: seen %h, expected %h",
               u,
               pending[PENDING_SUMS_LSB+:SUMS_PARITY_BIT+1],
               check_pending_sums[u]
               ));
        end
      end
    end
    for (int u = 0; u < tiles; u++) begin
      n_tiles++;
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) begin
        seen = u_maps.u_map_ram.mem[{enc_acc_half, u[TILE_COORD_W-1:0], w[MAP_WORD_SEL_W-1:0]}];
        if (w == MAP_SUMS_WORD) begin
          if (seen[SUMS_INVALID_BIT] !== invalid[u]) begin
            fail($sformatf(
                 "tile %0d invalid bit %b, expected %b (%s)",
                 u,
                 seen[SUMS_INVALID_BIT],
                 invalid[u],
                 check_upset
                 ));
          end
          if (seen[SUMS_INVALID_BIT] === 1'b1) n_invalid_seen++;
          if (no_sums[u]) begin
            if (^{seen, parity_tag(u, v)} !== 1'b0) fail($sformatf("tile %0d sums word parity", u));
            if (seen[MAP_WORD_W-1:SUMS_PARITY_BIT+1] !== '0)
              fail($sformatf("tile %0d sums word high bits", u));
            continue;
          end
        end else if (no_pool[u]) begin
          continue;
        end
        n_words++;
        if (seen !== words[u][w]) begin
          fail($sformatf(
               "row %0d tile %0d word %0d: seen %h, expected %h", n_rows, u, w, seen, words[u][w]));
        end
        if (w != MAP_SUMS_WORD) begin
          for (int b = 0; b < POOL_ROW_W; b++) begin
            if (words[u][w][b]) n_ones++;
            else n_zeros++;
          end
        end
      end
    end
    // The finished row becomes the half that conv2 reads
    for (int u = 0; u < tiles; u++) begin
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) half_word[enc_acc_half][u][w] = words[u][w];
      half_skip[enc_acc_half][u] = no_pool[u] | no_sums[u];
    end
    half_tiles[enc_acc_half] = tiles;
    enc_acc_half = ~enc_acc_half;
    half_tiles[enc_acc_half] = 0;
    n_rows++;
    check_done = 1'b1;
  endtask

  // One tile row. A stop line of -1 runs it whole; otherwise the pixels stop
  // before (stop_line, stop_x) and the row is not checked.
  task automatic run_row(input int tiles, input bit v, input int gap_pct, input int stop_line,
                         input int stop_x, input int upset, input bit wait_idle);
    int row_slot;
    for (int u = 0; u < tiles; u++) begin
      exp_invalid[u] = 1'b0;
      skip_pool[u]   = 1'b0;
      skip_sums[u]   = 1'b0;
    end
    upset_kind = UPSET_NONE;
    if (stop_line < 0) plan_upset(tiles, upset);
    model_row(tiles, v);
    if (wait_idle) begin
      wait (check_done);
      while (fe_busy) idle(1);
      idle($urandom_range(1, 4));
      scramble_memories();
    end else begin
      n_back_to_back++;
    end
    row_slot = 1 - wr_next_slot;
    for (int u = 0; u < TILES_MAX; u++) begin
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) wr_count[row_slot][u][w] = 0;
    end
    wr_next_slot  = row_slot;
    wr_switch_cyc = cyc + ENC_FRONT_DELAY;
    for (int line = 0; line < TILE_SIZE; line++) begin
      for (int x = 0; x < TILE_SIZE * tiles; x++) begin
        if (line == stop_line && x == stop_x) begin
          n_aborts++;
          upset_kind = UPSET_NONE;
          return;
        end
        while ($urandom_range(99) < gap_pct) idle(1);
        send_pixel(line, x, v);
      end
    end
    wait (check_done);
    check_done = 1'b0;
    for (int u = 0; u < tiles; u++) begin
      for (int w = 0; w < MAP_WORDS_PER_TILE; w++) words[u][w] = exp_word[u][w];
      invalid[u] = exp_invalid[u];
      no_pool[u] = skip_pool[u];
      no_sums[u] = skip_sums[u];
      check_pending_pool[u] = exp_pending_pool[u];
      check_pending_sums[u] = exp_pending_sums[u];
      for (int j = 0; j < BLOCKS_PER_TILE; j++) check_line[8*u+j] = exp_line[8*u+j];
    end
    check_slot = row_slot;
    check_upset = $sformatf(
        "upset kind %0d at line %0d x %0d, entry %0d bit %0d",
        upset_kind,
        upset_line,
        upset_x,
        upset_index,
        upset_bit
    );
    fork
      check_row(tiles, v, last_pix_cyc);
    join_none
  endtask

  // Conv2 reads of the other half, checked against the rows the model wrote there

  typedef struct {
    longint due;
    bit known;
    logic [MAP_WORD_W-1:0] data;
    int tile;
    int word;
  } read_item_t;

  read_item_t read_q[$];
  int read_pct = 30;

  always begin
    read_item_t item;
    int h;
    @(posedge clk);
    if (rst_n) begin
      if (cv2_map_rd_req && map_rd_grant) begin
        if (fe_map_wr_valid) fail("conv2 read granted in a cycle with a front-end write");
        h = enc_acc_half ? 0 : 1;
        item.due = cyc + 2;
        item.tile = cv2_map_rd_tile;
        item.word = cv2_map_rd_word;
        item.known = (item.tile < half_tiles[h]) && !half_skip[h][item.tile];
        item.data = half_word[h][item.tile][item.word];
        read_q.push_back(item);
      end
      if (cv2_map_rd_req && !fe_map_wr_valid && !map_rd_grant)
        fail("conv2 read refused on a free port");
      if (cv2_map_rd_req && fe_map_wr_valid && map_rd_grant)
        fail("conv2 read granted over a write");
      if (map_rd_valid) begin
        if (read_q.size() == 0) begin
          fail("map read data without a grant");
        end else begin
          item = read_q.pop_front();
          if (item.due != cyc)
            fail($sformatf("map read valid %0d cycles after the grant", cyc - item.due + 2));
          if (item.known) begin
            n_reads++;
            if (map_rd_data !== item.data) begin
              fail($sformatf(
                   "conv2 read of tile %0d word %0d: seen %h, expected %h",
                   item.tile,
                   item.word,
                   map_rd_data,
                   item.data
                   ));
            end
          end
        end
      end else if (read_q.size() != 0 && read_q[0].due <= cyc) begin
        fail("map read valid missing two cycles after the grant");
        void'(read_q.pop_front());
      end
    end
    #1;
    if (cv2_map_rd_req && map_rd_grant) cv2_map_rd_req = 1'b0;
    if (!cv2_map_rd_req && rst_n && $urandom_range(99) < read_pct) begin
      h = enc_acc_half ? 0 : 1;
      cv2_map_rd_req = 1'b1;
      cv2_map_rd_tile = (half_tiles[h] > 0 && $urandom_range(7) != 0) ?
          TILE_COORD_W'($urandom_range(half_tiles[h] - 1)) : TILE_COORD_W'($urandom);
      cv2_map_rd_word = MAP_WORD_SEL_W'($urandom);
    end
  end

  // Every map write goes to a legal word, and the sums word keeps its high bits zero
  always @(posedge clk) begin
    if (rst_n && fe_map_wr_valid && fe_map_wr_word == MAP_SUMS_WORD &&
        fe_map_wr_data[MAP_WORD_W-1:SUMS_PARITY_BIT+1] !== '0) begin
      fail("sums word written with high bits set");
    end
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_enc_front: watchdog after %0d cycles", cyc);
    $fatal(1, "watchdog");
  end

  // Sequence

  task automatic run_frame(input int tiles, input int rows, input int gap_pct,
                           input bit back_to_back);
    int kind;
    int upset;
    for (int r = 0; r < rows; r++) begin
      kind = $urandom_range(IMG_KINDS - 1);
      make_image(tiles, kind);
      upset = ($urandom_range(3) == 0) ? $urandom_range(1, UPSET_KINDS - 1) : UPSET_NONE;
      run_row(tiles, r[0], gap_pct, -1, 0, upset, !(back_to_back && r > 0));
    end
  endtask

  int tiles;
  int stop_line;

  initial begin
    for (int k = 0; k < UPSET_KINDS; k++) n_upsets[k] = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(2);
    cfg_enable = 1'b1;
    idle(2);

    // First row on memories that hold no defined value
    make_image(2, IMG_RANDOM);
    run_row(2, 1'b0, 0, -1, 0, UPSET_NONE, 1'b0);

    // Reset kernels and thresholds
    run_frame(1, 3, 0, 1'b1);
    run_frame(3, 2, 30, 1'b0);
    run_frame(5, 4, 0, 1'b1);

    // Every tile column, at full rate
    make_image(TILES_MAX, IMG_RANDOM);
    run_row(TILES_MAX, 1'b1, 0, -1, 0, UPSET_PAIR, 1'b1);
    n_wide++;

    // Programmed kernels and thresholds
    for (int cfg = 0; cfg < 8; cfg++) begin
      wait (check_done);
      while (fe_busy) idle(1);
      set_config(1);
      for (int frame = 0; frame < 3; frame++) begin
        tiles = $urandom_range(1, 8);
        run_frame(tiles, $urandom_range(1, 4), ($urandom_range(2) == 0) ? 0 : $urandom_range(60),
                  $urandom_range(1));
      end
    end

    // Upsets of every kind
    for (int k = 1; k < UPSET_KINDS; k++) begin
      for (int n = 0; n < 4; n++) begin
        tiles = $urandom_range(1, 6);
        make_image(tiles, $urandom_range(IMG_KINDS - 1));
        run_row(tiles, n[0], $urandom_range(20), -1, 0, k, 1'b1);
      end
    end

    // Rows cut short by an abort or a disable, each followed by a whole row
    for (int n = 0; n < 12; n++) begin
      tiles = $urandom_range(1, 5);
      make_image(tiles, IMG_RANDOM);
      stop_line = $urandom_range(15);
      run_row(tiles, 1'b1, $urandom_range(30), stop_line, $urandom_range(TILE_SIZE * tiles - 1),
              UPSET_NONE, 1'b1);
      if (n % 3 == 1) begin
        idle($urandom_range(3));
        cfg_enable = 1'b0;
        idle($urandom_range(1, 5));
        cfg_enable = 1'b1;
        n_disables++;
      end
      make_image(tiles, $urandom_range(IMG_KINDS - 1));
      run_row(tiles, 1'b0, $urandom_range(30), -1, 0, UPSET_NONE, 1'b0);
    end

    // Back to the reset configuration, wide rows with gaps
    wait (check_done);
    while (fe_busy) idle(1);
    set_config(0);
    make_image(TILES_MAX, IMG_NOISY);
    run_row(TILES_MAX, 1'b0, 25, -1, 0, UPSET_SUMS, 1'b1);
    n_wide++;
    make_image(TILES_MAX, IMG_BLOCKS);
    run_row(TILES_MAX, 1'b1, 0, -1, 0, UPSET_NONE, 1'b0);
    n_wide++;

    wait (check_done);
    idle(20);

    $display("rows %0d, tiles %0d, words %0d, pooled ones %0d zeros %0d, invalid tiles %0d",
             n_rows, n_tiles, n_words, n_ones, n_zeros, n_invalid_seen);
    $display("upsets pair %0d old %0d new %0d old-unused %0d new-unused %0d sums %0d pool %0d",
             n_upsets[UPSET_PAIR], n_upsets[UPSET_OLD], n_upsets[UPSET_NEW],
             n_upsets[UPSET_OLD_UNUSED], n_upsets[UPSET_NEW_UNUSED], n_upsets[UPSET_SUMS],
             n_upsets[UPSET_POOL]);
    $display(
        "reads %0d, aborts %0d, disables %0d, back-to-back rows %0d, wide rows %0d, store checks %0d",
        n_reads, n_aborts, n_disables, n_back_to_back, n_wide, n_store_checks);
    $display("last map write %0d cycles after the edge that took the last pixel (limit %0d)",
             max_latency, ENC_FRONT_DELAY);

    // The run must have exercised what it claims to check
    if (n_ones < 1000 || n_zeros < 1000) fail("pooled bits too one-sided to check conv1");
    if (n_reads < 1000) fail("too few conv2 reads checked");
    if (n_invalid_seen == 0) fail("no invalid tile seen");
    if (max_latency == 0) fail("no map write seen");
    if (n_store_checks < 20) fail("too few rows with the line memory checked");

    if (errors == 0) begin
      $display("PASS tb_enc_front");
      $finish;
    end else begin
      $display("FAIL tb_enc_front: %s", first_error);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
