// Simulation forms of the encoder's pooled-map order and weight writer proofs

// Pooled maps: no pending word is overwritten, conv2 reads each word of a
// finished row exactly once, for the tile it works on, in column order once
// the row is ready, and the encoder overruns exactly when a row ends before
// the previous row's last tile has started. Every tile row gets its own
// number when its first pixel is taken. A front-end write belongs to the
// row that ended in the last FRONT_DELAY cycles, if that row completed any
// word, and otherwise to the row being taken. A word is pending from the
// end of the finished row that wrote it until conv2 reads it.
module mlg_enc_maps_order_chk #(
    parameter int TILE_COORD_W   = 6,
    parameter int MAP_WORD_SEL_W = 2,
    parameter int FRAME_TILES_W  = 7,
    parameter int PIX_COORD_W    = 10,
    parameter int FRONT_DELAY    = 16
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 cfg_enable,
    input logic [            FRAME_TILES_W-1:0] cfg_width_tiles,
    input logic                                 enc_take,
    input logic [              PIX_COORD_W-1:0] enc_x,
    input logic [                          3:0] enc_line,
    input logic                                 ing_pix_eol,
    input logic                                 ing_pix_sof,
    input logic                                 ing_abort,
    input logic                                 fe_map_wr_valid,
    input logic [             TILE_COORD_W-1:0] fe_map_wr_tile,
    input logic [           MAP_WORD_SEL_W-1:0] fe_map_wr_word,
    input logic                                 map_ram_ce,
    input logic                                 map_ram_we,
    input logic [TILE_COORD_W+MAP_WORD_SEL_W:0] map_ram_addr,
    input logic                                 cv2_tile_start,
    input logic [             TILE_COORD_W-1:0] cv2_tile_col,
    input logic                                 cv2_res_valid,
    input logic                                 enc_overrun
);

  localparam int TILES = 2 ** TILE_COORD_W;
  localparam int WORDS = 2 ** MAP_WORD_SEL_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !cfg_enable);

  // Rows
  int unsigned             next_row;
  logic                    cur_open;
  int unsigned             cur_row;
  logic                    cur_words;
  logic                    close_open;
  logic                    close_finished;
  int unsigned             close_row;
  int unsigned             close_age;

  // Finished row with tiles still to start, and the tile in conv2
  logic                    slot_pending;
  int unsigned             slot_row;
  int unsigned             slot_width;
  int unsigned             slot_next;
  int unsigned             slot_age;
  logic                    work_busy;
  int unsigned             work_row;
  int unsigned             work_col;
  logic        [WORDS-1:0] work_read;
  logic                    overrun_q;

  // Map words by half, tile and word. The flags are packed vectors indexed
  // like the map address, because Verilator gives every element write of an
  // unpacked array a flag of its own that it tests in every cycle, which
  // took most of the harness run time.
  localparam int MAP_WORDS = 2 * TILES * WORDS;
  localparam int ROW_WORDS = TILES * WORDS;
  logic        [     MAP_WORDS-1:0] word_valid;
  logic        [     MAP_WORDS-1:0] word_pending;
  int unsigned                      word_row     [2][TILES][WORDS];

  // Events of this cycle
  logic                             row_done;
  logic                             row_begin;
  logic                             row_end;
  logic                             install;
  logic                             completes;
  logic                             map_write;
  logic                             map_read;
  logic                             ram_half;
  logic        [  TILE_COORD_W-1:0] ram_tile;
  logic        [MAP_WORD_SEL_W-1:0] ram_word;
  logic                             wr_pending;
  logic                             rd_pending;
  logic                             rd_valid;
  int unsigned                      rd_row;
  assign row_done   = enc_take && ing_pix_eol && enc_line == 4'd15;
  assign install    = row_done && !slot_pending;
  assign row_begin  = enc_take && enc_x == '0 && enc_line == 4'd0;
  assign row_end    = cur_open && (row_done || ing_abort || (enc_take && ing_pix_sof));
  assign completes  = enc_take && enc_x[3:0] == 4'd15 && enc_line[1:0] == 2'd3 && enc_line >= 4'd7;
  assign map_write  = map_ram_ce && map_ram_we;
  assign map_read   = map_ram_ce && !map_ram_we;
  assign ram_half   = map_ram_addr[TILE_COORD_W+MAP_WORD_SEL_W];
  assign ram_tile   = map_ram_addr[MAP_WORD_SEL_W+:TILE_COORD_W];
  assign ram_word   = map_ram_addr[MAP_WORD_SEL_W-1:0];
  assign wr_pending = word_pending[map_ram_addr];
  assign rd_pending = word_pending[map_ram_addr];
  assign rd_valid   = word_valid[map_ram_addr];
  assign rd_row     = word_row[ram_half][ram_tile][ram_word];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row     <= 0;
      cur_open     <= 1'b0;
      close_open   <= 1'b0;
      slot_pending <= 1'b0;
      work_busy    <= 1'b0;
      overrun_q    <= 1'b0;
      word_valid   <= '0;
      word_pending <= '0;
    end else if (!cfg_enable) begin
      cur_open     <= 1'b0;
      close_open   <= 1'b0;
      slot_pending <= 1'b0;
      work_busy    <= 1'b0;
      overrun_q    <= 1'b0;
      word_valid   <= '0;
      word_pending <= '0;
    end else begin
      overrun_q <= row_done && slot_pending;

      // Map writes and reads
      if (map_write) begin
        word_valid[map_ram_addr]               <= 1'b1;
        word_row[ram_half][ram_tile][ram_word] <= close_open ? close_row : cur_row;
        word_pending[map_ram_addr]             <= close_open && close_finished;
      end
      if (map_read) begin
        word_pending[map_ram_addr] <= 1'b0;
        work_read[ram_word]        <= 1'b1;
      end

      // A finished row's words become pending
      if (install) begin
        for (int h = 0; h < 2; h++) begin
          for (int t = 0; t < TILES; t++) begin
            for (int w = 0; w < WORDS; w++) begin
              if (word_valid[(h*TILES+t)*WORDS+w] && word_row[h][t][w] == cur_row)
                word_pending[(h*TILES+t)*WORDS+w] <= 1'b1;
            end
          end
        end
        if (map_write && !close_open) begin
          word_pending[map_ram_addr] <= 1'b1;
        end
      end

      // Write windows
      if (close_open) begin
        close_age <= close_age + 1;
        if (close_age == FRONT_DELAY - 1) close_open <= 1'b0;
      end
      if (cur_open && completes) cur_words <= 1'b1;
      if (row_end) begin
        cur_open <= 1'b0;
        if (cur_words || completes) begin
          close_open     <= 1'b1;
          close_finished <= install;
          close_row      <= cur_row;
          close_age      <= 0;
        end
      end
      if (row_begin) begin
        cur_open  <= 1'b1;
        cur_row   <= next_row;
        cur_words <= 1'b0;
        next_row  <= next_row + 1;
      end

      // Slot and conv2
      if (slot_pending && slot_age < FRONT_DELAY) slot_age <= slot_age + 1;
      if (install) begin
        slot_pending <= 1'b1;
        slot_row     <= cur_row;
        slot_width   <= int'(cfg_width_tiles);
        slot_next    <= 0;
        slot_age     <= 0;
      end
      if (cv2_res_valid) work_busy <= 1'b0;
      if (cv2_tile_start) begin
        slot_next <= slot_next + 1;
        if (slot_next + 1 == slot_width) slot_pending <= 1'b0;
        work_busy <= 1'b1;
        work_row  <= slot_row;
        work_col  <= int'(cv2_tile_col);
        work_read <= '0;
      end
    end
  end

  // Front-end contract that the order proof assumes: a map word is written
  // once per row, only after the pixel that completes it, and within
  // FRONT_DELAY cycles of that pixel
  //
  // The due cycles of the open and the closing row are kept in two halves
  // that swap where the row closes, instead of being copied.
  int unsigned                 now;
  int unsigned                 due           [2][TILES][WORDS];
  logic                        cur_half;
  logic        [ROW_WORDS-1:0] cur_done;
  logic        [ROW_WORDS-1:0] cur_written;
  logic        [ROW_WORDS-1:0] close_done;
  logic        [ROW_WORDS-1:0] close_wrote;
  logic        [ROW_WORDS-1:0] cur_waiting;
  logic        [ROW_WORDS-1:0] close_waiting;
  logic        [ROW_WORDS-1:0] fe_word;
  logic                        wr_allowed;
  logic                        late;
  int unsigned                 comp_tile;
  assign comp_tile = int'(enc_x) / 16;
  assign fe_word = ROW_WORDS'(1) << {fe_map_wr_tile, fe_map_wr_word};
  assign wr_allowed = close_open ? |(close_done & ~close_wrote & fe_word) :
      cur_open && |(cur_done & ~cur_written & fe_word);
  assign cur_waiting = cur_open ? cur_done & ~cur_written : '0;
  assign close_waiting = close_open ? close_done & ~close_wrote : '0;

  always_comb begin
    late = 1'b0;
    if (cur_waiting != '0 || close_waiting != '0) begin
      for (int t = 0; t < TILES; t++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (cur_waiting[t*WORDS+w] && now > due[cur_half][t][w]) late = 1'b1;
          if (close_waiting[t*WORDS+w] && now > due[!cur_half][t][w]) late = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now      <= 0;
      cur_half <= 1'b0;
    end else begin
      now <= now + 1;
      if (!cfg_enable || row_begin) begin
        cur_done    <= '0;
        cur_written <= '0;
      end
      if (!cfg_enable) close_done <= '0;
      if (cfg_enable && row_end && (cur_words || completes)) begin
        close_done  <= cur_done;
        close_wrote <= cur_written | (fe_map_wr_valid && !close_open ? fe_word : '0);
        cur_half    <= !cur_half;
      end
      if (cfg_enable && completes) begin
        for (int w = 0; w < WORDS; w++) begin
          if ((enc_line == 4'd7 && w == 0) || (enc_line == 4'd11 && w == 1) || (enc_line == 4'd15 && w >= 2)) begin
            cur_done[comp_tile*WORDS+w] <= 1'b1;
            due[cur_half][comp_tile][w] <= now + FRONT_DELAY;
            if (row_end) begin
              close_done[comp_tile*WORDS+w] <= 1'b1;
              due[!cur_half][comp_tile][w]  <= now + FRONT_DELAY;
            end
          end
        end
      end
      if (cfg_enable && fe_map_wr_valid) begin
        if (close_open) close_wrote[{fe_map_wr_tile, fe_map_wr_word}] <= 1'b1;
        else cur_written[{fe_map_wr_tile, fe_map_wr_word}] <= 1'b1;
      end
    end
  end

  a_front_writes_completed :
  assert property (fe_map_wr_valid |-> wr_allowed);
  a_front_writes_in_time :
  assert property (!late);

  a_map_no_overwrite :
  assert property (map_write |-> !wr_pending);
  a_map_read_in_tile :
  assert property (map_read |-> work_busy && int'(ram_tile) == work_col && !work_read[ram_word]);
  a_map_read_own_row :
  assert property (map_read |-> rd_valid && rd_pending && rd_row == work_row);
  a_tile_start_order :
  assert property (cv2_tile_start |-> slot_pending && slot_age >= FRONT_DELAY && int'(cv2_tile_col) == slot_next &&
                   (!work_busy || cv2_res_valid));
  a_tile_reads_done :
  assert property (cv2_res_valid |-> work_busy && work_read == '1);
  a_overrun_rule :
  assert property (enc_overrun == overrun_q);

endmodule

// Weight rows: a host WRITE lands in the cycle after its command with the
// SECDED code word of its data, a fill writes every row exactly once, and
// every other write of a row (a write-back) carries the code word that the
// row's last host WRITE or fill put there, so no write-back of an older
// content lands over a newer one. A READ returns the row's data or reports
// it uncorrectable. Testbenches may flip up to two bits of a row between
// its writes.
module mlg_enc_weight_writers_chk #(
    parameter int ROW_SEL_W = 6,
    parameter int DATA_W    = 152,
    parameter int CHECK_W   = 9,
    parameter int FILL_MAX  = 80
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      hst_wcmd_write,
    input logic                      hst_wcmd_read,
    input logic                      hst_wcmd_fill,
    input logic [     ROW_SEL_W-1:0] hst_wrow,
    input logic [        DATA_W-1:0] hst_wdata,
    input logic                      wt_busy,
    input logic                      wt_write,
    input logic [     ROW_SEL_W-1:0] wt_addr,
    input logic [DATA_W+CHECK_W-1:0] wt_wdata,
    input logic                      wt_rd_done,
    input logic [        DATA_W-1:0] wt_rd_data,
    input logic                      wt_rd_error
);

  localparam int ROWS = 2 ** ROW_SEL_W;
  localparam int CODE_W = DATA_W + CHECK_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SECDED columns: weight-3 values, then weight-5 values, in increasing order
  function automatic logic [DATA_W*CHECK_W-1:0] code_columns();
    logic [DATA_W*CHECK_W-1:0] table_bits;
    int next;
    table_bits = '0;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 2 ** CHECK_W; value++) begin
        if ($countones(value) == weight && next < DATA_W) begin
          table_bits[next*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
          next++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam logic [DATA_W*CHECK_W-1:0] COLUMNS = code_columns();

  function automatic logic [CODE_W-1:0] code_word(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) check ^= COLUMNS[i*CHECK_W+:CHECK_W];
    end
    return {check, data};
  endfunction

  // Code word each row must hold, and the fill in progress
  logic                        shadow_valid[ROWS];
  logic        [   CODE_W-1:0] shadow      [ROWS];
  logic                        fill_open;
  int unsigned                 fill_age;
  logic        [     ROWS-1:0] fill_wrote;
  logic                        host_cycle;
  logic        [ROW_SEL_W-1:0] host_row;
  logic        [   CODE_W-1:0] host_code;
  logic        [ROW_SEL_W-1:0] read_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open  <= 1'b1;
      fill_age   <= 0;
      fill_wrote <= '0;
      host_cycle <= 1'b0;
      for (int g = 0; g < ROWS; g++) shadow_valid[g] <= 1'b0;
    end else begin
      host_cycle <= hst_wcmd_write;
      host_row   <= hst_wrow;
      host_code  <= code_word(hst_wdata);
      if (hst_wcmd_read) read_row <= hst_wrow;

      if (wt_write && !fill_open) begin
        shadow_valid[wt_addr] <= 1'b1;
        shadow[wt_addr]       <= wt_wdata;
      end

      if (hst_wcmd_fill) begin
        fill_open  <= 1'b1;
        fill_age   <= 0;
        fill_wrote <= '0;
      end else if (fill_open) begin
        if (wt_write) begin
          fill_wrote[wt_addr]   <= 1'b1;
          shadow_valid[wt_addr] <= 1'b1;
          shadow[wt_addr]       <= wt_wdata;
        end
        // A command pulse also shows that the fill has ended
        if (!wt_busy || hst_wcmd_write || hst_wcmd_read) fill_open <= 1'b0;
        else fill_age <= fill_age + 1;
      end
    end
  end

  logic [CODE_W-1:0] row_shadow;
  logic              row_known;
  logic [CODE_W-1:0] read_shadow;
  logic              read_known;
  assign row_shadow  = shadow[wt_addr];
  assign row_known   = shadow_valid[wt_addr];
  assign read_shadow = shadow[read_row];
  assign read_known  = shadow_valid[read_row];

  a_host_write_lands :
  assert property (host_cycle |-> wt_write && wt_addr == host_row && wt_wdata == host_code);
  a_write_back_current :
  assert property (wt_write && !host_cycle && !fill_open && row_known |-> wt_wdata == row_shadow);
  a_fill_writes_once :
  assert property (wt_write && fill_open |-> !fill_wrote[wt_addr]);
  a_fill_writes_all :
  assert property (fill_open && (!wt_busy || hst_wcmd_write || hst_wcmd_read) |-> fill_wrote == '1);
  a_fill_in_time :
  assert property (fill_open |-> fill_age < FILL_MAX);
  a_read_corrected :
  assert property (wt_rd_done && read_known |-> wt_rd_error || wt_rd_data == read_shadow[DATA_W-1:0]);

endmodule

bind mlg_encoder mlg_enc_maps_order_chk u_enc_maps_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_enable     (cfg_enable),
    .cfg_width_tiles(cfg_width_tiles),
    .enc_take       (enc_take),
    .enc_x          (enc_x),
    .enc_line       (enc_line),
    .ing_pix_eol    (ing_pix_eol),
    .ing_pix_sof    (ing_pix_sof),
    .ing_abort      (ing_abort),
    .fe_map_wr_valid(fe_map_wr_valid),
    .fe_map_wr_tile (fe_map_wr_tile),
    .fe_map_wr_word (fe_map_wr_word),
    .map_ram_ce     (u_maps.map_ram_ce),
    .map_ram_we     (fe_map_wr_valid),
    .map_ram_addr   (u_maps.map_ram_addr),
    .cv2_tile_start (cv2_tile_start),
    .cv2_tile_col   (cv2_tile_col),
    .cv2_res_valid  (cv2_res_valid),
    .enc_overrun    (enc_overrun)
);

bind mlg_enc_weights mlg_enc_weight_writers_chk u_enc_weight_writers_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .hst_wcmd_write(hst_wcmd_write),
    .hst_wcmd_read (hst_wcmd_read),
    .hst_wcmd_fill (hst_wcmd_fill),
    .hst_wrow      (hst_wrow),
    .hst_wdata     (hst_wdata),
    .wt_busy       (wt_busy),
    .wt_write      (wt_fill_write | wt_host_write | wt_wb_write),
    .wt_addr       (wt_addr),
    .wt_wdata      ({wt_wr_check, wt_wr_data}),
    .wt_rd_done    (wt_rd_done),
    .wt_rd_data    (wt_rd_data),
    .wt_rd_error   (wt_rd_error)
);
