// Code packer. A piece is appended below the bits already held in a 128-bit
// accumulator whose oldest bit is bit 127, and a word leaves from the top in
// every cycle that holds 32 bits, counting the piece that arrives. A good end flushes the rest as a last word
// padded with zeros before the end leaves; a drop end discards the rest. A
// tile never gets more than 99 words: the words after that are dropped and
// its end reports the cut.
module mlg_cmp_packer (
    clk,
    rst_n,
    cod_piece_valid,
    cod_piece_data,
    cod_piece_len,
    cod_end_valid,
    cod_end_drop,
    cod_end_poison,
    cod_end_desc,
    cod_end_crc,
    pck_piece_ready,
    pck_word_valid,
    pck_word_data,
    pck_end_valid,
    pck_end_drop,
    pck_end_poison,
    pck_end_words,
    pck_end_bits,
    pck_end_desc,
    pck_end_crc,
    pck_overrun_event,
    pck_busy
);

  `include "mlg_cmp_params.vh"

  localparam ACC_W = 2 * CMP_PIECE_W;
  localparam FILL_W = 8;
  localparam LEN_W = CMP_PIECE_LEN_W;
  localparam [FILL_W-1:0] WORD_BITS = CMP_WORD_W;
  localparam [FILL_W-1:0] READY_LIMIT = ACC_W - CMP_PIECE_W;
  localparam [FILL_W-1:0] ACC_BITS = ACC_W;
  localparam [CMP_TILE_WORDS_W-1:0] WORD_LIMIT = CMP_TILE_MAX_WORDS;
  localparam [CMP_CODE_BITS_W-1:0] CUT_BITS = CMP_CUT_CODE_BITS;
  localparam [CMP_CODE_BITS_W-1:0] BITS_MAX = {CMP_CODE_BITS_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire cod_piece_valid;
  input wire [CMP_PIECE_W-1:0] cod_piece_data;
  input wire [CMP_PIECE_LEN_W-1:0] cod_piece_len;
  input wire cod_end_valid;
  input wire cod_end_drop;
  input wire cod_end_poison;
  input wire [CMP_DESC_W-1:0] cod_end_desc;
  input wire [CMP_CRC_W-1:0] cod_end_crc;
  output wire pck_piece_ready;
  output wire pck_word_valid;
  output wire [CMP_WORD_W-1:0] pck_word_data;
  output wire pck_end_valid;
  output wire pck_end_drop;
  output wire pck_end_poison;
  output wire [CMP_TILE_WORDS_W-1:0] pck_end_words;
  output wire [CMP_CODE_BITS_W-1:0] pck_end_bits;
  output wire [CMP_DESC_W-1:0] pck_end_desc;
  output wire [CMP_CRC_W-1:0] pck_end_crc;
  output wire pck_overrun_event;
  output wire pck_busy;

  // Accumulator and tile state
  reg [ACC_W-1:0] pck_acc_q;
  reg [FILL_W-1:0] pck_fill_q;
  reg [CMP_CODE_BITS_W-1:0] pck_bits_q;
  reg [CMP_TILE_WORDS_W-1:0] pck_words_q;
  reg pck_cut_q;
  reg pck_flush_q;
  reg pck_open_q;
  reg pck_poison_q;
  reg [CMP_DESC_W-1:0] pck_desc_q;
  reg [CMP_CRC_W-1:0] pck_crc_q;

  // Outputs
  reg pck_word_valid_q;
  reg [CMP_WORD_W-1:0] pck_word_data_q;
  reg pck_end_valid_q;
  reg pck_end_drop_q;
  reg pck_end_poison_q;
  reg [CMP_TILE_WORDS_W-1:0] pck_end_words_q;
  reg [CMP_CODE_BITS_W-1:0] pck_end_bits_q;
  reg [CMP_DESC_W-1:0] pck_end_desc_q;
  reg [CMP_CRC_W-1:0] pck_end_crc_q;
  reg pck_overrun_q;

  // Piece in below the held bits
  wire pck_ready = ~pck_flush_q & (pck_fill_q <= READY_LIMIT);
  wire pck_take_piece = pck_ready & cod_piece_valid;
  wire pck_take_end = pck_ready & cod_end_valid;
  wire [CMP_PIECE_W-1:0] pck_piece_mask = ~({CMP_PIECE_W{1'b1}} << cod_piece_len);
  wire [FILL_W-1:0] pck_fill_with = pck_fill_q + {1'b0, cod_piece_len};
  wire [FILL_W-1:0] pck_place = ACC_BITS - pck_fill_with;
  wire [ACC_W-1:0] pck_piece_placed = {{CMP_PIECE_W{1'b0}}, cod_piece_data & pck_piece_mask} << pck_place;
  wire [FILL_W-1:0] pck_fill_in = pck_take_piece ? pck_fill_with : pck_fill_q;
  wire [ACC_W-1:0] pck_acc_in = pck_take_piece ? pck_acc_q | pck_piece_placed : pck_acc_q;
  wire [CMP_CODE_BITS_W:0] pck_bits_sum = {1'b0, pck_bits_q} + {{(CMP_CODE_BITS_W + 1 - LEN_W) {1'b0}}, cod_piece_len};
  wire [CMP_CODE_BITS_W-1:0] pck_bits_next = ~pck_take_piece ? pck_bits_q :
      (pck_bits_sum[CMP_CODE_BITS_W] ? BITS_MAX : pck_bits_sum[CMP_CODE_BITS_W-1:0]);

  // Tile ends; a good end flushes from the cycle it is taken
  wire pck_drop_now = pck_take_end & cod_end_drop;
  wire pck_good_now = pck_take_end & ~cod_end_drop;
  wire pck_flushing = pck_flush_q | pck_good_now;

  // Word out of the top, the new piece included
  wire pck_word_due = (pck_fill_in >= WORD_BITS) | (pck_flushing & (pck_fill_in != {FILL_W{1'b0}}));
  wire pck_word_room = (pck_words_q != WORD_LIMIT) & ~pck_cut_q;
  wire pck_word_write = pck_word_due & pck_word_room & ~pck_drop_now;
  wire pck_cut_now = pck_word_due & ~pck_word_room;
  wire [ACC_W-1:0] pck_acc_next = pck_word_due ? pck_acc_in << CMP_WORD_W : pck_acc_in;
  wire [FILL_W-1:0] pck_fill_next = ~pck_word_due ? pck_fill_in :
      ((pck_fill_in >= WORD_BITS) ? pck_fill_in - WORD_BITS : {FILL_W{1'b0}});

  wire pck_flush_done = pck_flushing & (pck_fill_in <= WORD_BITS);
  wire pck_tile_done = pck_drop_now | pck_flush_done;
  wire pck_cut_tile = pck_cut_q | pck_cut_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_acc_q    <= {ACC_W{1'b0}};
      pck_fill_q   <= {FILL_W{1'b0}};
      pck_bits_q   <= {CMP_CODE_BITS_W{1'b0}};
      pck_words_q  <= {CMP_TILE_WORDS_W{1'b0}};
      pck_cut_q    <= 1'b0;
      pck_flush_q  <= 1'b0;
      pck_open_q   <= 1'b0;
      pck_poison_q <= 1'b0;
    end else if (pck_tile_done) begin
      pck_acc_q    <= {ACC_W{1'b0}};
      pck_fill_q   <= {FILL_W{1'b0}};
      pck_bits_q   <= {CMP_CODE_BITS_W{1'b0}};
      pck_words_q  <= {CMP_TILE_WORDS_W{1'b0}};
      pck_cut_q    <= 1'b0;
      pck_flush_q  <= 1'b0;
      pck_open_q   <= 1'b0;
      pck_poison_q <= 1'b0;
    end else begin
      pck_acc_q  <= pck_acc_next;
      pck_fill_q <= pck_fill_next;
      if (pck_take_piece) begin
        pck_bits_q <= pck_bits_next;
        pck_open_q <= 1'b1;
      end
      if (pck_word_write) begin
        pck_words_q <= pck_words_q + 1'b1;
      end
      if (pck_cut_now) begin
        pck_cut_q <= 1'b1;
      end
      if (pck_good_now) begin
        pck_flush_q  <= 1'b1;
        pck_poison_q <= cod_end_poison;
      end
    end
  end

  always @(posedge clk) begin
    if (pck_good_now) begin
      pck_desc_q <= cod_end_desc;
      pck_crc_q  <= cod_end_crc;
    end
  end

  // Registered outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_word_valid_q <= 1'b0;
      pck_word_data_q  <= {CMP_WORD_W{1'b0}};
      pck_end_valid_q  <= 1'b0;
      pck_end_drop_q   <= 1'b0;
      pck_end_poison_q <= 1'b0;
      pck_end_words_q  <= {CMP_TILE_WORDS_W{1'b0}};
      pck_end_bits_q   <= {CMP_CODE_BITS_W{1'b0}};
      pck_end_desc_q   <= {CMP_DESC_W{1'b0}};
      pck_end_crc_q    <= {CMP_CRC_W{1'b0}};
      pck_overrun_q    <= 1'b0;
    end else begin
      pck_word_valid_q <= pck_word_write;
      pck_word_data_q <= pck_acc_in[ACC_W-1-:CMP_WORD_W];
      pck_end_valid_q <= pck_tile_done;
      pck_end_drop_q <= pck_drop_now;
      pck_end_poison_q <= pck_flush_done & ((pck_flush_q ? pck_poison_q : cod_end_poison) | pck_cut_tile);
      pck_end_words_q <= pck_words_q + {{(CMP_TILE_WORDS_W - 1) {1'b0}}, pck_word_write};
      pck_end_bits_q <= pck_cut_tile ? CUT_BITS : pck_bits_next;
      pck_end_desc_q <= pck_flush_q ? pck_desc_q : cod_end_desc;
      pck_end_crc_q <= pck_flush_q ? pck_crc_q : cod_end_crc;
      pck_overrun_q <= pck_flush_done & pck_cut_tile;
    end
  end

  assign pck_piece_ready = pck_ready;
  assign pck_word_valid = pck_word_valid_q;
  assign pck_word_data = pck_word_data_q;
  assign pck_end_valid = pck_end_valid_q;
  assign pck_end_drop = pck_end_drop_q;
  assign pck_end_poison = pck_end_poison_q;
  assign pck_end_words = pck_end_words_q;
  assign pck_end_bits = pck_end_bits_q;
  assign pck_end_desc = pck_end_desc_q;
  assign pck_end_crc = pck_end_crc_q;
  assign pck_overrun_event = pck_overrun_q;
  assign pck_busy = pck_open_q | pck_flush_q | pck_word_valid_q | pck_end_valid_q;

endmodule
