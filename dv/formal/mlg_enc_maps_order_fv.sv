// Order of the pooled-map writes and conv2 reads of one channel
//
// The encoder runs with its real frame tracking, slot, pacing, start rule
// and result queue, the real pooled-map memory port and conv2 control, and
// the real weight memory control, on free legal pixel timing, aborts,
// disables and downstream ready, with frames 1 to 3 tiles wide. The front
// end below is replaced by free map writes that keep its contract, and the
// SRAM arrays are removed, so all read data is free.
//
// We give every tile row a tag when its first pixel is taken, pick tags that
// no live row holds, and keep for one symbolic map word (half, tile, word)
// the tag of its last write and whether it is pending, that is written by a
// finished row and not read yet. A pending word is never written, and conv2
// reads only pending words of the row and tile it works on. The lemmas
// beneath this say that every tile reads each of its four words exactly
// once, within READ_BOUND cycles of its start and before its result, that
// tiles start in column order only once their row is ready, and that the
// encoder reports an overrun exactly when a row ends while the previous
// row's last tile has not started. Each property carries the invariants
// that make it inductive, so PDR only has to close the remaining gap.
module mlg_enc_front #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cfg_enable,
    input  logic [143:0] cfg_conv1_kernels,
    input  logic [335:0] cfg_conv1_thresh,
    input  logic         fe_pix_valid,
    input  logic [ 11:0] fe_pix_data,
    input  logic         fe_pix_sat,
    input  logic [  9:0] fe_pix_x,
    input  logic [  3:0] fe_pix_line,
    input  logic         fe_pix_row_bit,
    output logic         fe_map_wr_valid,
    output logic [  5:0] fe_map_wr_tile,
    output logic [  1:0] fe_map_wr_word,
    output logic [ 48:0] fe_map_wr_data,
    output logic         fe_busy
);
  // The proof drives the outputs
endmodule

module mlg_enc_maps_order_fv (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic       cfg_enable,
    input logic [6:0] cfg_width_tiles,

    // Pixels and aborts from ingest
    input logic        ing_pix_valid,
    input logic [11:0] ing_pix_data,
    input logic        ing_pix_sat,
    input logic        ing_pix_sof,
    input logic        ing_pix_eol,
    input logic        ing_pix_eof,
    input logic [53:0] ing_frame_cfg,
    input logic        ing_abort,
    input logic [ 2:0] ing_abort_flags,

    // Tile stream
    input logic enc_out_ready,

    // The watched map word, at address {half, tile, word}
    input logic       fv_half,
    input logic [1:0] fv_tile,
    input logic [1:0] fv_word,

    // Front-end outputs
    input logic        fv_wr_valid,
    input logic [ 5:0] fv_wr_tile,
    input logic [ 1:0] fv_wr_word,
    input logic [48:0] fv_wr_data,
    input logic        fv_busy
);

  localparam int FRONT_DELAY = 16;
  localparam int TILES = 3;
  localparam int WORDS = 4;
  localparam int SLOTS = TILES * WORDS;
  localparam int SEQ_W = 2;

  logic enc_overrun;
  logic enc_weight_busy;

  mlg_encoder u_encoder (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_enable        (cfg_enable),
      .cfg_width_tiles   (cfg_width_tiles),
      .cfg_conv1_kernels ('0),
      .cfg_conv1_thresh  ('0),
      .cfg_weight_seed   ('0),
      .ing_pix_valid     (ing_pix_valid),
      .ing_pix_data      (ing_pix_data),
      .ing_pix_sat       (ing_pix_sat),
      .ing_pix_sof       (ing_pix_sof),
      .ing_pix_eol       (ing_pix_eol),
      .ing_pix_eof       (ing_pix_eof),
      .ing_frame_cfg     (ing_frame_cfg),
      .ing_abort         (ing_abort),
      .ing_abort_flags   (ing_abort_flags),
      .hst_wcmd_write    (1'b0),
      .hst_wcmd_read     (1'b0),
      .hst_wcmd_fill     (1'b0),
      .hst_wrow          ('0),
      .hst_wdata         ('0),
      .enc_out_valid     (),
      .enc_out_ready     (enc_out_ready),
      .enc_out_kind      (),
      .enc_out_sig       (),
      .enc_out_bright    (),
      .enc_out_satcnt    (),
      .enc_out_col       (),
      .enc_out_row       (),
      .enc_out_cfg       (),
      .enc_out_flags     (),
      .enc_out_invalid   (),
      .enc_overrun       (enc_overrun),
      .enc_busy          (),
      .enc_wread_done    (),
      .enc_wread_data    (),
      .enc_wread_error   (),
      .enc_weight_busy   (enc_weight_busy),
      .enc_weight_error  (),
      .enc_wcorrected_evt(),
      .enc_wuncorr_evt   (),
      .enc_parity_evt    (),
      .enc_tmr_fix       ()
  );

  // Free front end
  assign u_encoder.u_front.fe_map_wr_valid = fv_wr_valid;
  assign u_encoder.u_front.fe_map_wr_tile  = fv_wr_tile;
  assign u_encoder.u_front.fe_map_wr_word  = fv_wr_word;
  assign u_encoder.u_front.fe_map_wr_data  = fv_wr_data;
  assign u_encoder.u_front.fe_busy         = fv_busy;

  // Map port and conv2
  logic       fe_wr;
  logic [5:0] fe_tile;
  logic [1:0] fe_word;
  logic       ram_ce;
  logic       ram_we;
  logic [8:0] ram_addr;
  logic       tile_start;
  logic [5:0] tile_col;
  logic       res_valid;
  assign fe_wr      = fv_wr_valid;
  assign fe_tile    = fv_wr_tile;
  assign fe_word    = fv_wr_word;
  assign ram_ce     = u_encoder.u_maps.u_map_ram.ram_ce;
  assign ram_we     = u_encoder.u_maps.u_map_ram.ram_we;
  assign ram_addr   = u_encoder.u_maps.u_map_ram.ram_addr;
  assign tile_start = u_encoder.u_conv2.cv2_tile_start;
  assign tile_col   = u_encoder.u_conv2.cv2_tile_col;
  assign res_valid  = u_encoder.u_conv2.cv2_res_valid;

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Configuration: the width is locked while the channel is enabled, and
  // the enable is refused while the weight memory is busy
  logic       enable_q;
  logic       weight_busy_q;
  logic [6:0] width_q;
  always_ff @(posedge clk) begin
    enable_q      <= cfg_enable;
    weight_busy_q <= enc_weight_busy;
    width_q       <= cfg_width_tiles;
  end
  always_comb begin
    assume (cfg_width_tiles >= 7'd1 && cfg_width_tiles <= 7'(TILES));
    if (!fv_first && enable_q) assume (cfg_width_tiles == width_q);
    if (!fv_first && cfg_enable && !enable_q) assume (!weight_busy_q);
    if (fv_first) assume (!cfg_enable);
  end

  // Ingest: frames of whole lines and whole tile rows, as the encoder counts
  // them. A pixel outside the encoder's frame starts one, an abort ends the
  // frame in progress, and a SOF pixel in the cycle of an abort starts the
  // next frame. Pixels that the encoder drops after an overrun change
  // nothing, so they are left out.
  logic       enc_in_frame;
  logic [9:0] x_now;
  logic [3:0] line_now;
  logic       take;
  assign enc_in_frame = u_encoder.enc_in_frame;
  assign x_now        = u_encoder.enc_x;
  assign line_now     = u_encoder.enc_line;
  assign take         = u_encoder.enc_take;

  int unsigned last_x;
  assign last_x = 16 * int'(cfg_width_tiles) - 1;

  always_comb begin
    if (!cfg_enable) assume (!ing_pix_valid && !ing_abort);
    if (ing_abort) assume (enc_in_frame);
    if (ing_pix_valid && !ing_pix_sof) assume (enc_in_frame && !ing_abort);
    if (ing_pix_valid) assume (ing_pix_eol == (int'(x_now) == last_x));
    if (ing_pix_valid && ing_pix_eof) assume (ing_pix_eol && line_now == 4'd15);
  end

  // Rows: the one being taken, and the one whose last writes may still land
  logic             cur_open_q;
  logic [SEQ_W-1:0] cur_seq_q;
  logic [SLOTS-1:0] cur_avail_q;
  logic [SLOTS-1:0] cur_written_q;
  logic             close_open_q;
  logic             close_finished_q;
  logic [SEQ_W-1:0] close_seq_q;
  logic [SLOTS-1:0] close_avail_q;
  logic [SLOTS-1:0] close_written_q;
  logic [      4:0] close_age_q;

  // Finished row whose tiles conv2 has not all started, and the tile in conv2
  logic             slot_pending_q;
  logic [SEQ_W-1:0] slot_seq_q;
  logic [      6:0] slot_width_q;
  logic [      5:0] slot_next_q;
  logic [      4:0] slot_age_q;
  logic             work_busy_q;
  logic [SEQ_W-1:0] work_seq_q;
  logic [      5:0] work_col_q;
  logic [WORDS-1:0] work_read_q;

  // The watched map word
  logic             word_valid_q;
  logic             word_pending_q;
  logic [SEQ_W-1:0] word_seq_q;
  logic             overrun_q;

  // Row end and overrun by the rule
  logic             row_done;
  logic             overrun_now;
  logic             install;
  assign row_done    = take && ing_pix_eol && line_now == 4'd15;
  assign overrun_now = row_done && slot_pending_q;
  assign install     = row_done && !slot_pending_q;

  // Words of the tile row that the taken pixels have completed: pooled row
  // i of tile t once pixel (16t + 15, 4i + 7) is in, and the sums word with
  // the tile's last pixel
  logic [SLOTS-1:0] avail_now;
  always_comb begin
    avail_now = '0;
    if (take && x_now[3:0] == 4'd15) begin
      case (line_now)
        4'd7: avail_now[x_now[5:4]*WORDS+0] = 1'b1;
        4'd11: avail_now[x_now[5:4]*WORDS+1] = 1'b1;
        4'd15: begin
          avail_now[x_now[5:4]*WORDS+2] = 1'b1;
          avail_now[x_now[5:4]*WORDS+3] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Row events of this cycle
  logic             row_begin;
  logic             row_end;
  logic             row_keeps;
  logic [SEQ_W-1:0] new_seq;
  logic             seq_found;
  assign row_begin = take && x_now == 10'd0 && line_now == 4'd0;
  assign row_end   = cur_open_q && (row_done || ing_abort || (take && ing_pix_sof));
  assign row_keeps = row_end && (cur_avail_q != '0 || avail_now != '0);

  always_comb begin
    seq_found = 1'b0;
    new_seq   = '0;
    for (int s = 2 ** SEQ_W - 1; s >= 0; s--) begin
      if (!(slot_pending_q && slot_seq_q == s) && !(work_busy_q && work_seq_q == s) &&
          !(close_open_q && close_seq_q == s) && !(row_keeps && cur_seq_q == s)) begin
        seq_found = 1'b1;
        new_seq   = SEQ_W'(s);
      end
    end
  end

  // Front-end writes: only words that the taken pixels have completed, once
  // each, of the current row or, for FRONT_DELAY cycles after its last
  // pixel, of the row that has just ended. Every word is written within
  // FRONT_DELAY cycles of the pixel that completed it, as the front end's
  // pipeline does, so a finished row has every word written when it is
  // ready. Words are completed at least 16 pixels apart, so one timer from
  // the last completing pixel is enough.
  int unsigned             wr_slot;
  logic        [SLOTS-1:0] wr_bit;
  logic                    due_open_q;
  logic        [      4:0] due_age_q;
  logic                    due_last;
  logic        [SLOTS-1:0] owner_avail;
  logic        [SLOTS-1:0] owner_written;
  assign wr_slot       = int'(fe_tile) * WORDS + int'(fe_word);
  assign wr_bit        = fe_wr ? SLOTS'(1) << wr_slot : '0;
  assign due_last      = due_open_q && due_age_q == 5'(FRONT_DELAY - 1);
  assign owner_avail   = close_open_q ? close_avail_q : cur_avail_q;
  assign owner_written = close_open_q ? close_written_q : cur_written_q;

  always_comb begin
    if (fe_wr) begin
      assume (cfg_enable && rst_n && !fv_first);
      assume (int'(fe_tile) < int'(cfg_width_tiles));
      if (close_open_q) begin
        assume (close_avail_q[wr_slot] && !close_written_q[wr_slot]);
      end else begin
        assume (cur_open_q && cur_avail_q[wr_slot] && !cur_written_q[wr_slot]);
      end
    end
    if (due_last) assume ((owner_written | wr_bit) == owner_avail);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      due_open_q <= 1'b0;
      due_age_q  <= '0;
    end else if (cur_open_q && avail_now != '0) begin
      due_open_q <= 1'b1;
      due_age_q  <= '0;
    end else if (due_open_q) begin
      due_age_q <= due_age_q + 5'd1;
      if (due_last) due_open_q <= 1'b0;
    end
  end

  // The watched word stays the same, in a tile of the frame
  logic       half_q;
  logic [1:0] tile_q;
  logic [1:0] word_q;
  always_ff @(posedge clk) begin
    half_q <= fv_half;
    tile_q <= fv_tile;
    word_q <= fv_word;
  end
  always_comb begin
    assume (int'(fv_tile) < TILES);
    if (!fv_first) assume (fv_half == half_q && fv_tile == tile_q && fv_word == word_q);
  end

  // Model state
  logic map_read;
  logic map_write;
  logic watched;
  assign map_read  = ram_ce && !ram_we;
  assign map_write = ram_ce && ram_we;
  assign watched   = ram_addr == {fv_half, 4'd0, fv_tile, fv_word};

  always_ff @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      cur_open_q       <= 1'b0;
      cur_seq_q        <= '0;
      cur_avail_q      <= '0;
      cur_written_q    <= '0;
      close_open_q     <= 1'b0;
      close_finished_q <= 1'b0;
      close_seq_q      <= '0;
      close_avail_q    <= '0;
      close_written_q  <= '0;
      close_age_q      <= '0;
      slot_pending_q   <= 1'b0;
      slot_seq_q       <= '0;
      slot_width_q     <= '0;
      slot_next_q      <= '0;
      slot_age_q       <= '0;
      work_busy_q      <= 1'b0;
      work_seq_q       <= '0;
      work_col_q       <= '0;
      work_read_q      <= '0;
      word_valid_q     <= 1'b0;
      word_pending_q   <= 1'b0;
      word_seq_q       <= '0;
      overrun_q        <= 1'b0;
    end else begin
      overrun_q <= overrun_now;

      // Map writes and reads
      if (map_write && watched) begin
        word_valid_q   <= 1'b1;
        word_seq_q     <= close_open_q ? close_seq_q : cur_seq_q;
        word_pending_q <= close_open_q && close_finished_q;
      end
      if (map_read) work_read_q[ram_addr[1:0]] <= 1'b1;
      if (map_read && watched) word_pending_q <= 1'b0;

      // A finished row's words become pending
      if (install && ((word_valid_q && word_seq_q == cur_seq_q) || (map_write && watched && !close_open_q))) begin
        word_pending_q <= 1'b1;
      end

      // Words of the tag given to a new row are stale
      if (row_begin && word_seq_q == new_seq && !(map_write && watched)) word_valid_q <= 1'b0;

      // Rows being taken and written
      if (close_open_q) begin
        close_written_q <= close_written_q | wr_bit;
        close_age_q     <= close_age_q + 5'd1;
        if (close_age_q == FRONT_DELAY - 1) close_open_q <= 1'b0;
      end
      if (cur_open_q) begin
        cur_avail_q <= cur_avail_q | avail_now;
        if (!close_open_q) cur_written_q <= cur_written_q | wr_bit;
      end
      if (row_end) begin
        cur_open_q    <= 1'b0;
        cur_avail_q   <= '0;
        cur_written_q <= '0;
        if (row_keeps) begin
          close_open_q     <= 1'b1;
          close_finished_q <= install;
          close_seq_q      <= cur_seq_q;
          close_avail_q    <= cur_avail_q | avail_now;
          close_written_q  <= close_open_q ? cur_written_q : (cur_written_q | wr_bit);
          close_age_q      <= '0;
        end
      end
      if (row_begin) begin
        cur_open_q    <= 1'b1;
        cur_seq_q     <= new_seq;
        cur_avail_q   <= '0;
        cur_written_q <= '0;
      end

      // Slot and conv2
      if (slot_pending_q && slot_age_q < FRONT_DELAY) slot_age_q <= slot_age_q + 5'd1;
      if (install) begin
        slot_pending_q <= 1'b1;
        slot_seq_q     <= cur_seq_q;
        slot_width_q   <= cfg_width_tiles;
        slot_next_q    <= '0;
        slot_age_q     <= '0;
      end
      if (res_valid) work_busy_q <= 1'b0;
      if (tile_start) begin
        slot_next_q <= slot_next_q + 6'd1;
        if ({1'b0, slot_next_q} == slot_width_q - 7'd1) slot_pending_q <= 1'b0;
        work_busy_q <= 1'b1;
        work_seq_q  <= slot_seq_q;
        work_col_q  <= tile_col;
        work_read_q <= '0;
      end
    end
  end

  // Properties. The tile discipline of conv2 and the overrun rule are
  // lemmas: the lemma task proves them, and the order task assumes them.
`ifdef FV_ASSUME_LEMMAS
  `define FV_LEMMA assume
`else
  `define FV_LEMMA assert
`endif
`ifdef FV_LEMMAS_ONLY
  `define FV_ORDER(check) begin end
`else
  `define FV_ORDER(check) assert (check);
`endif

  // Cycles since the start of the tile in conv2
  localparam int READ_BOUND = 10;
  logic [3:0] start_age_q;
  always_ff @(posedge clk) begin
    if (!rst_n || !cfg_enable || tile_start) start_age_q <= '0;
    else if (start_age_q != '1) start_age_q <= start_age_q + 4'd1;
  end

  // A word completed since the tile in conv2 started
  logic comp_in_tile_q;
  always_ff @(posedge clk) begin
    if (!rst_n || !cfg_enable || tile_start) comp_in_tile_q <= 1'b0;
    else if (cur_open_q && avail_now != '0) comp_in_tile_q <= 1'b1;
  end

  // Design state that the lemmas need
  logic       slot_valid_r;
  logic       slot_ready_r;
  logic [6:0] slot_tiles_r;
  logic [4:0] ready_cnt_r;
  logic       in_frame_r;
  logic [9:0] x_r;
  logic [3:0] line_r;
  logic [5:0] next_col_q;
  logic       busy_r;
  logic       res_valid_r;
  logic [5:0] work_col_r;
  logic       req_active_r;
  logic [1:0] req_word_r;
  logic       stream_r;
  logic [5:0] row_r;
  assign slot_valid_r = u_encoder.enc_slot_valid_r;
  assign slot_ready_r = u_encoder.enc_slot_ready_r;
  assign slot_tiles_r = u_encoder.enc_slot_tiles_r;
  assign ready_cnt_r  = u_encoder.enc_ready_cnt_r;
  assign in_frame_r   = u_encoder.enc_in_frame;
  assign x_r          = u_encoder.enc_x_r;
  assign line_r       = u_encoder.enc_line_r;
  assign next_col_q   = u_encoder.u_conv2.cv2_next_col_q;
  assign busy_r       = u_encoder.u_conv2.cv2_busy_r;
  assign res_valid_r  = u_encoder.u_conv2.cv2_res_valid_r;
  assign work_col_r   = u_encoder.u_conv2.cv2_work_col_r;
  assign req_active_r = u_encoder.u_conv2.cv2_req_active_r;
  assign req_word_r   = u_encoder.u_conv2.cv2_req_word_r;
  assign stream_r     = u_encoder.u_conv2.cv2_stream_r;
  assign row_r        = u_encoder.u_conv2.cv2_row_r;

  logic tmr_agree;
  assign tmr_agree =
      u_encoder.u_trow_tmr.u_copy0.copy_q_r == u_encoder.u_trow_tmr.u_copy1.copy_q_r &&
      u_encoder.u_trow_tmr.u_copy0.copy_q_r == u_encoder.u_trow_tmr.u_copy2.copy_q_r &&
      u_encoder.u_half_tmr.u_copy0.copy_q_r == u_encoder.u_half_tmr.u_copy1.copy_q_r &&
      u_encoder.u_half_tmr.u_copy0.copy_q_r == u_encoder.u_half_tmr.u_copy2.copy_q_r &&
      u_encoder.u_conv2.u_tile_tmr.u_copy0.copy_q_r == u_encoder.u_conv2.u_tile_tmr.u_copy1.copy_q_r &&
      u_encoder.u_conv2.u_tile_tmr.u_copy0.copy_q_r == u_encoder.u_conv2.u_tile_tmr.u_copy2.copy_q_r &&
      u_encoder.u_conv2.u_row_tmr.u_copy0.copy_q_r == u_encoder.u_conv2.u_row_tmr.u_copy1.copy_q_r &&
      u_encoder.u_conv2.u_row_tmr.u_copy0.copy_q_r == u_encoder.u_conv2.u_row_tmr.u_copy2.copy_q_r;

  // Lemmas, each with the invariants that make it inductive
  logic        [SLOTS-1:0] outstanding;
  int unsigned             outstanding_count;
  int unsigned             blocked;
  assign outstanding       = owner_avail & ~owner_written;
  assign outstanding_count = $countones(outstanding);
  assign blocked           = int'(start_age_q) - int'(req_word_r);

  logic lemma_reads;
  logic lemma_starts;
  logic lemma_overrun;
  logic inv_slot;
  logic inv_conv2;
  logic inv_budget;
  logic inv_rows;
  logic lemma_ok;

  always_comb begin
    lemma_reads = 1'b1;
    if (map_read && !(work_busy_q && ram_addr[7:2] == work_col_q && !work_read_q[ram_addr[1:0]]))
      lemma_reads = 1'b0;
    if (work_busy_q && start_age_q >= READ_BOUND && work_read_q != '1) lemma_reads = 1'b0;
    if (res_valid && !(work_busy_q && work_read_q == '1)) lemma_reads = 1'b0;

    lemma_starts = !tile_start ||
        (slot_pending_q && slot_age_q >= FRONT_DELAY && tile_col == slot_next_q && (!work_busy_q || res_valid));
    lemma_overrun = enc_overrun == overrun_q;

    // Slot and ready delay against the encoder
    inv_slot = slot_pending_q == slot_valid_r && slot_age_q <= FRONT_DELAY && tmr_agree;
    if (slot_pending_q) begin
      if (slot_width_q != slot_tiles_r || {1'b0, slot_next_q} >= slot_width_q) inv_slot = 1'b0;
      if (slot_age_q < FRONT_DELAY) begin
        if (ready_cnt_r != 5'(FRONT_DELAY) - slot_age_q || slot_ready_r) inv_slot = 1'b0;
      end else begin
        if (ready_cnt_r != '0 || !slot_ready_r || next_col_q != slot_next_q) inv_slot = 1'b0;
      end
    end else if (slot_ready_r || ready_cnt_r != '0) begin
      inv_slot = 1'b0;
    end

    // Conv2 against the tile model: reads in word order, then the stream
    inv_conv2 = work_busy_q == (busy_r || res_valid_r) && (!busy_r || work_col_q == work_col_r);
    if (req_active_r) begin
      if (!busy_r || work_read_q != 4'((1 << req_word_r) - 1)) inv_conv2 = 1'b0;
      if (u_encoder.u_conv2.cv2_pop_last_p1 || u_encoder.u_conv2.cv2_pop_last_p2 || res_valid_r)
        inv_conv2 = 1'b0;
      if (stream_r && int'(row_r) > int'(start_age_q)) inv_conv2 = 1'b0;
    end else if (busy_r && work_read_q != '1) begin
      inv_conv2 = 1'b0;
    end
    if (!busy_r && (stream_r || u_encoder.u_conv2.cv2_pop_valid_p1 || u_encoder.u_conv2.cv2_pop_valid_p2 ||
                    u_encoder.u_conv2.cv2_w_start_r))
      inv_conv2 = 1'b0;

    // Reads wait only for front-end writes, of which at most four fall in
    // the reads of one tile: two words outstanding and two of the next
    // completing pixel, which is at least 16 pixels away
    inv_budget = outstanding_count <= 2 && (due_open_q || outstanding == '0);
    if (due_open_q && in_frame_r && {1'b0, x_r[3:0]} > due_age_q) inv_budget = 1'b0;
    if (req_active_r) begin
      if (blocked + outstanding_count + (comp_in_tile_q ? 0 : 2) > 4) inv_budget = 1'b0;
      if (comp_in_tile_q && !(due_open_q && due_age_q <= {1'b0, start_age_q})) inv_budget = 1'b0;
    end

    // Rows: one is open while a frame is, and a new row is on its first
    // line while the last one's writes may still land
    inv_rows = (!cur_open_q || in_frame_r) && (!in_frame_r || cur_open_q || (x_r == '0 && line_r == '0));
    if (close_open_q && cur_open_q &&
        int'(line_r) * 16 * int'(cfg_width_tiles) + int'(x_r) > int'(close_age_q) + 1)
      inv_rows = 1'b0;
    if (close_open_q && cur_open_q && (cur_avail_q != '0 || cur_written_q != '0)) inv_rows = 1'b0;
    if (cur_open_q && (x_r >= 10'(16 * int'(cfg_width_tiles)))) inv_rows = 1'b0;

    lemma_ok = lemma_reads && lemma_starts && lemma_overrun && inv_slot && inv_conv2 && inv_budget && inv_rows;
  end

  // Order of the watched word, with the invariants that make it inductive
  logic        acc_half;
  int unsigned watched_slot;
  logic        watched_unread;
  logic        watched_in_slot;
  logic        order_target;
  logic        inv_tags;
  logic        inv_word;
  logic        order_ok;
  assign acc_half        = u_encoder.enc_acc_half;
  assign watched_slot    = int'(fv_tile) * WORDS + int'(fv_word);
  assign watched_unread  = work_busy_q && {4'd0, fv_tile} == work_col_q && !work_read_q[fv_word];
  assign watched_in_slot = {5'd0, fv_tile} < slot_width_q;

  always_comb begin
    order_target = 1'b1;
    if (map_write && watched && word_pending_q) order_target = 1'b0;
    if (map_read && watched && !(word_valid_q && word_seq_q == work_seq_q && word_pending_q))
      order_target = 1'b0;
    if (row_keeps && close_open_q) order_target = 1'b0;
    if (row_begin && !(seq_found && !(word_pending_q && word_seq_q == new_seq)))
      order_target = 1'b0;

    // Tags of the live rows
    inv_tags = 1'b1;
    if (cur_open_q && ((slot_pending_q && cur_seq_q == slot_seq_q) || (work_busy_q && cur_seq_q == work_seq_q) ||
                       (close_open_q && cur_seq_q == close_seq_q)))
      inv_tags = 1'b0;
    if (slot_pending_q && slot_age_q < FRONT_DELAY) begin
      if (!(close_open_q && close_finished_q && close_seq_q == slot_seq_q && close_age_q == slot_age_q &&
            due_open_q && due_age_q == slot_age_q))
        inv_tags = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        if (close_avail_q[i] != ((i / WORDS) < int'(slot_width_q))) inv_tags = 1'b0;
      end
    end
    if (close_open_q && close_finished_q && !(slot_pending_q && slot_seq_q == close_seq_q))
      inv_tags = 1'b0;
    if (close_open_q && !close_finished_q &&
        ((slot_pending_q && close_seq_q == slot_seq_q) || (work_busy_q && close_seq_q == work_seq_q)))
      inv_tags = 1'b0;
    if (work_busy_q && slot_pending_q && work_seq_q != slot_seq_q && req_active_r && slot_age_q > {1'b0, start_age_q})
      inv_tags = 1'b0;
    if (work_busy_q && slot_pending_q && work_seq_q == slot_seq_q && {1'b0, work_col_q} + 7'd1 != {1'b0, slot_next_q})
      inv_tags = 1'b0;

    // The watched word against the rows
    inv_word = !word_pending_q || word_valid_q;
    if (word_pending_q && !((slot_pending_q && word_seq_q == slot_seq_q) || (work_busy_q && word_seq_q == work_seq_q)))
      inv_word = 1'b0;
    if (word_pending_q && slot_pending_q && word_seq_q == slot_seq_q) begin
      if (!watched_in_slot || fv_half != (slot_age_q < FRONT_DELAY ? acc_half : !acc_half))
        inv_word = 1'b0;
      if (!({4'd0, fv_tile} >= slot_next_q || (work_seq_q == slot_seq_q && watched_unread)))
        inv_word = 1'b0;
      if (slot_age_q < FRONT_DELAY && !close_written_q[watched_slot]) inv_word = 1'b0;
    end
    if (word_pending_q && work_busy_q && word_seq_q == work_seq_q && !(slot_pending_q && slot_seq_q == work_seq_q)) begin
      if (!(watched_unread && req_active_r && fv_half == !acc_half)) inv_word = 1'b0;
    end
    if (slot_pending_q && slot_age_q >= FRONT_DELAY && fv_half == !acc_half && watched_in_slot &&
        ({4'd0, fv_tile} >= slot_next_q || (work_seq_q == slot_seq_q && watched_unread)) &&
        !(word_valid_q && word_pending_q && word_seq_q == slot_seq_q))
      inv_word = 1'b0;
    if (slot_pending_q && slot_age_q < FRONT_DELAY && fv_half == acc_half && watched_in_slot) begin
      if (close_written_q[watched_slot] != (word_valid_q && word_seq_q == slot_seq_q))
        inv_word = 1'b0;
      if (close_written_q[watched_slot] && !word_pending_q) inv_word = 1'b0;
    end
    if (work_busy_q && req_active_r && !(slot_pending_q && slot_seq_q == work_seq_q) && fv_half == !acc_half &&
        watched_unread && !(word_valid_q && word_pending_q && word_seq_q == work_seq_q))
      inv_word = 1'b0;
    if (cur_open_q && word_valid_q && word_seq_q == cur_seq_q &&
        !(fv_half == acc_half && !word_pending_q && cur_written_q[watched_slot]))
      inv_word = 1'b0;
    if (cur_open_q && !close_open_q && cur_written_q[watched_slot] && fv_half == acc_half &&
        !(word_valid_q && word_seq_q == cur_seq_q))
      inv_word = 1'b0;
    if (close_open_q && !close_finished_q && word_valid_q && word_seq_q == close_seq_q && word_pending_q)
      inv_word = 1'b0;

    order_ok = order_target && inv_tags && inv_word;
  end

  always_comb begin
    if (rst_n && !fv_first && cfg_enable) begin
      // Conv2 reads each word of its tile once and within READ_BOUND cycles
      // of the tile's start, starts tiles in column order once the row is
      // ready and the previous tile has its result, which comes after all
      // four reads, and the encoder overruns exactly by the rule
      `FV_LEMMA(lemma_ok);

      // No pending word is overwritten, conv2 reads only pending words of
      // its own row, and a new row's tag is free with no pending word
      // carrying it. Rows with completed words are at least eight lines
      // apart, so their write windows never overlap.
      `FV_ORDER(order_ok)
    end
  end

  // Reachability. The corners lie hundreds of cycles deep, beyond a cover
  // run, so each reach task asserts that its corner never happens and
  // expects PDR to refute that with a trace.
  logic corner;
  always_comb begin
    corner = 1'b0;
`ifdef FV_REACH_READ
    // Conv2 reads the watched word of a finished row
    corner = map_read && watched && word_pending_q;
`endif
`ifdef FV_REACH_WAIT
    // The next row writes while a finished row's word waits in the other half
    corner = map_write && word_pending_q && slot_pending_q && word_seq_q == slot_seq_q && ram_addr[8] != fv_half;
`endif
`ifdef FV_REACH_CLOSE
    // A row ends while conv2 still reads the previous row's last tile
    corner = slot_pending_q && slot_age_q == '0 && req_active_r && work_seq_q != slot_seq_q;
`endif
`ifdef FV_REACH_OVERRUN
    // An overrun
    corner = enc_overrun;
`endif
  end

`ifdef FV_REACH
  always_comb begin
    if (rst_n && !fv_first && cfg_enable) assert (!corner);
  end
`endif

endmodule
