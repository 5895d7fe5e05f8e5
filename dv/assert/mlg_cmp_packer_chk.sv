// Assertions for the code packer: accumulator bounds, bit order, the 99-word limit and the end fields

module mlg_cmp_packer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cod_piece_valid,
    input logic [ 63:0] cod_piece_data,
    input logic [  6:0] cod_piece_len,
    input logic         cod_end_valid,
    input logic         cod_end_drop,
    input logic         pck_piece_ready,
    input logic         pck_word_valid,
    input logic [ 31:0] pck_word_data,
    input logic         pck_end_valid,
    input logic         pck_end_drop,
    input logic         pck_end_poison,
    input logic [  6:0] pck_end_words,
    input logic [ 15:0] pck_end_bits,
    input logic         pck_overrun_event,
    input logic         pck_busy,
    input logic [127:0] pck_acc_q,
    input logic [  7:0] pck_fill_q,
    input logic         pck_flush_q,
    input logic         pck_tile_done
);

  localparam int ACC_BITS = 128;
  localparam int MAX_WORDS = 99;
  localparam int CUT_BITS = 3168;
  localparam int CMP_PIECE_BITS = 64;

  // Code bits of the tile at the input, MSB first, and of the finished tile
  // whose end has not left yet. Bits past the cut are not kept.
  localparam int KEPT_BITS = 32 * MAX_WORDS;
  logic        stream       [0:KEPT_BITS-1];
  int unsigned taken;
  int unsigned done_bits;
  logic        done_pending;
  int unsigned out_words;
  int unsigned piece_bits;
  assign piece_bits = (cod_piece_valid && pck_piece_ready) ? int'(cod_piece_len) : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken        <= 0;
      done_bits    <= 0;
      done_pending <= 1'b0;
      out_words    <= 0;
    end else begin
      if (pck_tile_done) begin
        taken        <= 0;
        done_bits    <= taken + piece_bits;
        done_pending <= 1'b1;
      end else begin
        taken <= taken + piece_bits;
        if (pck_end_valid) done_pending <= 1'b0;
      end
      if (pck_end_valid) out_words <= 0;
      else if (pck_word_valid) out_words <= out_words + 1;
    end
  end

  // A word of a finished tile reads the stream before the next tile's first
  // piece lands, because both happen at the same edge
  always_ff @(posedge clk) begin
    for (int i = 0; i < CMP_PIECE_BITS; i++) begin
      if (i < piece_bits && taken + i < KEPT_BITS)
        stream[taken+i] <= cod_piece_data[piece_bits-1-i];
    end
  end

  // Expected word: the tile's bits in order, zeros past its code
  int unsigned word_bits;
  logic [31:0] expected_word;
  assign word_bits = done_pending ? done_bits : taken;

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      int unsigned position;
      position = 32 * out_words + 31 - j;
      expected_word[j] = (position < word_bits && position < KEPT_BITS) ? stream[position] : 1'b0;
    end
  end

  // Words since the last end
  int unsigned words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= 0;
    end else if (pck_end_valid) begin
      words <= 0;
    end else if (pck_word_valid) begin
      words <= words + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Accumulator
  a_fill_range :
  assert property (pck_fill_q <= ACC_BITS);
  a_low_bits_clear :
  assert property (pck_fill_q < ACC_BITS |-> (pck_acc_q << pck_fill_q) == '0);
  a_no_piece_in_flush :
  assert property (pck_flush_q |-> !pck_piece_ready);
  a_room_for_piece :
  assert property (pck_piece_ready |-> pck_fill_q <= ACC_BITS - 64);

  // Words and ends of a tile
  a_word_limit :
  assert property (pck_word_valid |-> words < MAX_WORDS);
  a_end_words :
  assert property (pck_end_valid && !pck_end_drop |-> pck_end_words == words + pck_word_valid);
  a_end_bits :
  assert property (pck_end_valid && !pck_end_drop && !pck_end_poison |->
      pck_end_bits > 32 * (pck_end_words - 1) && pck_end_bits <= 32 * pck_end_words);
  a_cut_end :
  assert property (pck_overrun_event |-> pck_end_valid && !pck_end_drop && pck_end_poison &&
      pck_end_bits == CUT_BITS && pck_end_words == MAX_WORDS);
  a_drop_not_poisoned :
  assert property (pck_end_valid && pck_end_drop |-> !pck_end_poison && !pck_overrun_event);
  a_word_bits :
  assert property (pck_word_valid |-> pck_word_data == expected_word);
  a_end_code_bits :
  assert property (pck_end_valid && !pck_end_drop && done_bits <= CUT_BITS |->
      pck_end_bits == done_bits && pck_end_words == (done_bits + 31) / 32 && !pck_overrun_event);
  a_end_of_finished_tile :
  assert property (pck_end_valid |-> done_pending);
  a_busy_with_output :
  assert property (pck_word_valid || pck_end_valid || pck_flush_q |-> pck_busy);

endmodule

bind mlg_cmp_packer mlg_cmp_packer_chk u_packer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cod_piece_valid  (cod_piece_valid),
    .cod_piece_data   (cod_piece_data),
    .cod_piece_len    (cod_piece_len),
    .cod_end_valid    (cod_end_valid),
    .cod_end_drop     (cod_end_drop),
    .pck_piece_ready  (pck_piece_ready),
    .pck_word_valid   (pck_word_valid),
    .pck_word_data    (pck_word_data),
    .pck_end_valid    (pck_end_valid),
    .pck_end_drop     (pck_end_drop),
    .pck_end_poison   (pck_end_poison),
    .pck_end_words    (pck_end_words),
    .pck_end_bits     (pck_end_bits),
    .pck_overrun_event(pck_overrun_event),
    .pck_busy         (pck_busy),
    .pck_acc_q        (pck_acc_q),
    .pck_fill_q       (pck_fill_q),
    .pck_flush_q      (pck_flush_q),
    .pck_tile_done    (pck_tile_done)
);
