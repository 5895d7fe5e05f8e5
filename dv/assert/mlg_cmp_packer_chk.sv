// Assertions for the code packer: accumulator bounds, the 99-word limit and the end fields

module mlg_cmp_packer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cod_piece_valid,
    input logic         cod_end_valid,
    input logic         pck_piece_ready,
    input logic         pck_word_valid,
    input logic         pck_end_valid,
    input logic         pck_end_drop,
    input logic         pck_end_poison,
    input logic [  6:0] pck_end_words,
    input logic [ 15:0] pck_end_bits,
    input logic         pck_overrun_event,
    input logic         pck_busy,
    input logic [127:0] pck_acc_q,
    input logic [  7:0] pck_fill_q,
    input logic         pck_flush_q
);

  localparam int ACC_BITS = 128;
  localparam int MAX_WORDS = 99;
  localparam int CUT_BITS = 3168;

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
  a_busy_with_output :
  assert property (pck_word_valid || pck_end_valid || pck_flush_q |-> pck_busy);

endmodule

bind mlg_cmp_packer mlg_cmp_packer_chk u_packer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cod_piece_valid  (cod_piece_valid),
    .cod_end_valid    (cod_end_valid),
    .pck_piece_ready  (pck_piece_ready),
    .pck_word_valid   (pck_word_valid),
    .pck_end_valid    (pck_end_valid),
    .pck_end_drop     (pck_end_drop),
    .pck_end_poison   (pck_end_poison),
    .pck_end_words    (pck_end_words),
    .pck_end_bits     (pck_end_bits),
    .pck_overrun_event(pck_overrun_event),
    .pck_busy         (pck_busy),
    .pck_acc_q        (pck_acc_q),
    .pck_fill_q       (pck_fill_q),
    .pck_flush_q      (pck_flush_q)
);
