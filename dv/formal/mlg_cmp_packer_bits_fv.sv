// Bit conservation of the code packer
//
// The packer runs on free pieces, ends and drops from the coder, for tiles
// of at most 99 words of code. We watch one code bit position of the tile,
// a free constant, and record its value when the piece that holds it is
// taken. The word of that position must carry the recorded value at its
// place, MSB first, or a zero when the tile's code ends before it, and every
// good end reports the tile's word count and code length. The model keeps
// the packer's fill, bit count, word count and the watched bit's place in
// the accumulator, so the property is inductive on its own.
module mlg_cmp_packer_bits_fv (
    input logic clk,
    input logic rst_n,

    // Coder side
    input logic        cod_piece_valid,
    input logic [63:0] cod_piece_data,
    input logic [ 6:0] cod_piece_len,
    input logic        cod_end_valid,
    input logic        cod_end_drop,
    input logic        cod_end_poison,
    input logic [31:0] cod_end_desc,
    input logic [15:0] cod_end_crc,

    // The watched bit position within a tile
    input logic [11:0] fv_position
);

  localparam int MAX_BITS = 3168;
  localparam int ACC_BITS = 128;

  logic        pck_piece_ready;
  logic        pck_word_valid;
  logic [31:0] pck_word_data;
  logic        pck_end_valid;
  logic        pck_end_drop;
  logic        pck_end_poison;
  logic [ 6:0] pck_end_words;
  logic [15:0] pck_end_bits;
  logic        pck_overrun_event;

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
      .pck_end_desc     (),
      .pck_end_crc      (),
      .pck_overrun_event(pck_overrun_event),
      .pck_busy         ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Packer state
  logic [127:0] acc_q;
  logic [  7:0] fill_q;
  logic [ 15:0] bits_q;
  logic [  6:0] words_q;
  logic         cut_q;
  logic         flush_q;
  logic         poison_q;
  logic         word_valid_q;
  logic [ 31:0] word_data_q;
  assign acc_q        = u_packer.pck_acc_q;
  assign fill_q       = u_packer.pck_fill_q;
  assign bits_q       = u_packer.pck_bits_q;
  assign words_q      = u_packer.pck_words_q;
  assign cut_q        = u_packer.pck_cut_q;
  assign flush_q      = u_packer.pck_flush_q;
  assign poison_q     = u_packer.pck_poison_q;
  assign word_valid_q = u_packer.pck_word_valid_q;
  assign word_data_q  = u_packer.pck_word_data_q;

  // Handshake with the coder
  logic take_piece;
  logic take_end;
  assign take_piece = cod_piece_valid && pck_piece_ready;
  assign take_end   = cod_end_valid && pck_piece_ready;

  // Model of the tile at the input: code bits taken, the watched bit, and a
  // good end whose flush runs
  logic [11:0] taken_q;
  logic        seen_q;
  logic        value_q;
  logic        ended_q;
  logic        end_poison_q;

  // A finished tile whose end has not left yet
  logic        done_q;
  logic        done_drop_q;
  logic [11:0] done_bits_q;
  logic        done_seen_q;
  logic        done_value_q;
  logic        done_poison_q;

  // Words of the tile at the output
  logic [ 6:0] out_words_q;

  // Tiles within 99 words, pieces of 1 to 64 bits, a fixed watched position
  logic [11:0] position_q;
  always_ff @(posedge clk) position_q <= fv_position;
  always_comb begin
    assume (int'(fv_position) < MAX_BITS);
    if (!fv_first) assume (fv_position == position_q);
    if (cod_piece_valid) assume (cod_piece_len >= 7'd1 && cod_piece_len <= 7'd64);
    if (take_piece) assume (int'(taken_q) + int'(cod_piece_len) <= MAX_BITS);
  end

  // The watched bit in the piece taken now
  logic        hit_now;
  int unsigned hit_offset;
  assign hit_offset = int'(fv_position) - int'(taken_q);
  assign hit_now    = take_piece && fv_position >= taken_q && hit_offset < int'(cod_piece_len);

  logic piece_bit;
  assign piece_bit = cod_piece_data[int'(cod_piece_len)-1-hit_offset];

  // Input side events
  logic tile_done;
  assign tile_done = u_packer.pck_tile_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q       <= '0;
      seen_q        <= 1'b0;
      value_q       <= 1'b0;
      ended_q       <= 1'b0;
      end_poison_q  <= 1'b0;
      done_q        <= 1'b0;
      done_drop_q   <= 1'b0;
      done_bits_q   <= '0;
      done_seen_q   <= 1'b0;
      done_value_q  <= 1'b0;
      done_poison_q <= 1'b0;
      out_words_q   <= '0;
    end else begin
      if (tile_done) begin
        taken_q       <= '0;
        seen_q        <= 1'b0;
        value_q       <= 1'b0;
        ended_q       <= 1'b0;
        end_poison_q  <= 1'b0;
        done_q        <= 1'b1;
        done_drop_q   <= !ended_q && !(take_end && !cod_end_drop);
        done_bits_q   <= taken_q + (take_piece ? 12'(cod_piece_len) : 12'd0);
        done_seen_q   <= seen_q || hit_now;
        done_value_q  <= hit_now ? piece_bit : value_q;
        done_poison_q <= ended_q ? end_poison_q : cod_end_poison;
      end else begin
        if (take_piece) taken_q <= taken_q + 12'(cod_piece_len);
        if (hit_now) begin
          seen_q  <= 1'b1;
          value_q <= piece_bit;
        end
        if (take_end && !cod_end_drop) begin
          ended_q      <= 1'b1;
          end_poison_q <= cod_end_poison;
        end
      end
      if (pck_end_valid) begin
        done_q      <= tile_done;
        out_words_q <= '0;
      end else if (pck_word_valid) begin
        out_words_q <= out_words_q + 7'd1;
      end
    end
  end

  // The tile that the output word belongs to
  logic        word_seen;
  logic        word_value;
  logic [11:0] word_bits;
  logic        word_ended;
  assign word_seen  = done_q ? done_seen_q : seen_q;
  assign word_value = done_q ? done_value_q : value_q;
  assign word_bits  = done_q ? done_bits_q : taken_q;
  assign word_ended = done_q ? !done_drop_q : ended_q;

  // Words needed for the code of a finished tile
  logic [6:0] done_words;
  assign done_words = 7'((int'(done_bits_q) + 31) / 32);

  // Properties
  logic        [4:0] bit_place;
  logic        [6:0] word_index;
  logic              target_ok;
  logic              model_ok;
  int unsigned       acc_place;
  assign bit_place  = 5'd31 - fv_position[4:0];
  assign word_index = fv_position[11:5];
  assign acc_place  = ACC_BITS - 1 - (int'(fv_position) - 32 * int'(words_q));

  always_comb begin
    target_ok = 1'b1;

    // The watched position's word carries its bit, or a zero past the code
    if (pck_word_valid && out_words_q == word_index) begin
      if (word_seen) begin
        if (pck_word_data[bit_place] != word_value) target_ok = 1'b0;
      end else if (!(word_ended && fv_position >= word_bits) || pck_word_data[bit_place]) begin
        target_ok = 1'b0;
      end
    end

    // Words and ends
    if (pck_word_valid && out_words_q >= 7'd99) target_ok = 1'b0;
    if (pck_end_valid && !done_q) target_ok = 1'b0;
    if (pck_end_valid && done_q) begin
      if (pck_end_drop != done_drop_q) target_ok = 1'b0;
      if (!done_drop_q) begin
        if (pck_end_words != done_words || out_words_q + 7'(pck_word_valid) != done_words)
          target_ok = 1'b0;
        if (pck_end_bits != 16'(done_bits_q) || pck_end_poison != done_poison_q) target_ok = 1'b0;
      end
    end
    if (pck_overrun_event) target_ok = 1'b0;

    // The packer against the model
    model_ok = !cut_q && int'(taken_q) <= MAX_BITS && bits_q == 16'(taken_q) && flush_q == ended_q && done_q == pck_end_valid;
    if (!done_q && int'(fill_q) + 32 * int'(words_q) != int'(taken_q)) model_ok = 1'b0;
    if (done_q && (fill_q != '0 || taken_q != '0 || bits_q != '0 || words_q != '0 || ended_q || seen_q))
      model_ok = 1'b0;
    if (!done_q && out_words_q + 7'(word_valid_q) != words_q) model_ok = 1'b0;
    if (done_q && !done_drop_q && out_words_q + 7'(word_valid_q) != done_words) model_ok = 1'b0;
    if (done_q && done_drop_q && int'(out_words_q) + int'(word_valid_q) > (int'(done_bits_q) / 32))
      model_ok = 1'b0;
    if (!done_q && seen_q != (fv_position < taken_q)) model_ok = 1'b0;
    if (!done_q && seen_q && int'(fv_position) >= 32 * int'(words_q) && acc_q[acc_place] != value_q)
      model_ok = 1'b0;
    if (int'(fill_q) > ACC_BITS || (fill_q < 8'(ACC_BITS) && (acc_q << fill_q) != '0))
      model_ok = 1'b0;
    if (ended_q && poison_q != end_poison_q) model_ok = 1'b0;
    if (word_valid_q && out_words_q == word_index && word_seen && word_data_q[bit_place] != word_value)
      model_ok = 1'b0;
  end

  always_comb begin
    if (rst_n && !fv_first) begin
      assert (target_ok);
      assert (model_ok);
    end
  end

  // Reachability: the last word of a 99-word tile carries the watched bit
  logic corner;
  assign corner = pck_word_valid && out_words_q == 7'd98 && word_seen && word_value && done_q;
  always_comb begin
    if (rst_n && !fv_first) cover (corner);
  end

endmodule
