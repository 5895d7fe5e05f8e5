// Packet queue, ring write pointer and admission room of the packet unit.
// Every admitted tile holds one queue place and 99 ring words while it is
// open, and an entry with its own words from its good end until the last word
// of its packet is accepted. Ring pointers carry one wrap bit above the 9-bit
// address, so a ring holding all 512 words is told from an empty one. All
// control state is TMR, and the entry fields that are not carry one parity bit.
module mlg_cmp_queue #(
    parameter RING_ADDR_W = 9,
    parameter TILE_WORDS  = 99
) (
    clk,
    rst_n,
    pck_word_valid,
    pck_end_valid,
    pck_end_drop,
    pck_end_poison,
    pck_end_bits,
    pck_end_desc,
    pck_end_crc,
    ing_admit,
    pkt_take,
    pkt_release,
    pkt_room,
    pkt_wr_addr,
    pkt_tile_start,
    pkt_pending,
    pkt_next_channel,
    pkt_next_start,
    pkt_next_words,
    pkt_next_desc,
    pkt_next_bits,
    pkt_next_crc,
    pkt_next_poison,
    pkt_next_parity_error,
    pkt_queue_busy,
    pkt_queue_tmr_fix
);

  `include "mlg_cmp_params.vh"

  localparam PTR_W = RING_ADDR_W + 1;
  localparam QPTR_W = CMP_QUEUE_INDEX_W + 1;
  localparam OPEN_W = CMP_QUEUE_COUNT_W;
  localparam HELD_W = PTR_W + 2;
  localparam ENTRY_TMR_W = 1 + CMP_CHANNEL_W + PTR_W + CMP_TILE_WORDS_W;
  localparam ENTRY_DATA_W = CMP_DESC_W + CMP_CODE_BITS_W + CMP_CRC_W + 1;
  localparam FIX_RING = 0;
  localparam FIX_OPEN = 1;
  localparam FIX_POINTERS = 2;
  localparam FIX_ENTRY0 = 3;
  localparam [HELD_W-1:0] RING_WORDS = 1 << RING_ADDR_W;
  localparam [HELD_W-1:0] RESERVE_WORDS = TILE_WORDS;
  localparam [QPTR_W:0] QUEUE_PLACES = CMP_QUEUE_DEPTH;
  localparam QUEUE_FIX_W = FIX_ENTRY0 + CMP_QUEUE_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire pck_word_valid;
  input wire pck_end_valid;
  input wire pck_end_drop;
  input wire pck_end_poison;
  input wire [CMP_CODE_BITS_W-1:0] pck_end_bits;
  input wire [CMP_DESC_W-1:0] pck_end_desc;
  input wire [CMP_CRC_W-1:0] pck_end_crc;
  input wire ing_admit;
  input wire pkt_take;
  input wire pkt_release;
  output wire pkt_room;
  output wire [RING_ADDR_W-1:0] pkt_wr_addr;
  output wire [PTR_W-1:0] pkt_tile_start;
  output wire pkt_pending;
  output wire [CMP_CHANNEL_W-1:0] pkt_next_channel;
  output wire [PTR_W-1:0] pkt_next_start;
  output wire [CMP_TILE_WORDS_W-1:0] pkt_next_words;
  output wire [CMP_DESC_W-1:0] pkt_next_desc;
  output wire [CMP_CODE_BITS_W-1:0] pkt_next_bits;
  output wire [CMP_CRC_W-1:0] pkt_next_crc;
  output wire pkt_next_poison;
  output wire pkt_next_parity_error;
  output wire pkt_queue_busy;
  output wire [QUEUE_FIX_W-1:0] pkt_queue_tmr_fix;

  // Ring write pointer and tile start
  wire [2*PTR_W-1:0] pkt_ring_q;
  wire [PTR_W-1:0] pkt_wr_ptr = pkt_ring_q[PTR_W-1:0];
  wire [PTR_W-1:0] pkt_start_ptr = pkt_ring_q[2*PTR_W-1:PTR_W];
  wire pkt_end_good = pck_end_valid & ~pck_end_drop;
  wire pkt_end_drop = pck_end_valid & pck_end_drop;
  wire [PTR_W-1:0] pkt_wr_next = pkt_wr_ptr + {{(PTR_W - 1) {1'b0}}, pck_word_valid};
  wire [CMP_TILE_WORDS_W-1:0] pkt_code_words;
  reg [PTR_W-1:0] pkt_wr_ptr_d;
  reg [PTR_W-1:0] pkt_start_ptr_d;

  // Code words of the open tile, widened on a ring narrower than the count
  generate
    if (PTR_W >= CMP_TILE_WORDS_W) begin : g_words_low
      assign pkt_code_words = pkt_wr_next[CMP_TILE_WORDS_W-1:0] - pkt_start_ptr[CMP_TILE_WORDS_W-1:0];
    end else begin : g_words_all
      assign pkt_code_words = {{(CMP_TILE_WORDS_W - PTR_W) {1'b0}}, pkt_wr_next - pkt_start_ptr};
    end
  endgenerate

  // A drop end rewinds over any word that came with it
  always @(*) begin
    pkt_wr_ptr_d    = pkt_wr_next;
    pkt_start_ptr_d = pkt_start_ptr;
    if (pkt_end_drop) begin
      pkt_wr_ptr_d = pkt_start_ptr;
    end else if (pkt_end_good) begin
      pkt_start_ptr_d = pkt_wr_next;
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (2 * PTR_W),
      .RESET_VALUE({(2 * PTR_W) {1'b0}})
  ) u_ring_ptrs (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (pck_word_valid | pck_end_valid),
      .tmr_wr_data({pkt_start_ptr_d, pkt_wr_ptr_d}),
      .tmr_q      (pkt_ring_q),
      .tmr_fix    (pkt_queue_tmr_fix[FIX_RING])
  );

  assign pkt_wr_addr    = pkt_wr_ptr[RING_ADDR_W-1:0];
  assign pkt_tile_start = pkt_start_ptr;

  // Open tiles: admitted, end not yet seen
  wire [OPEN_W-1:0] pkt_open_q;
  wire [OPEN_W-1:0] pkt_open_d = pkt_open_q + {{(OPEN_W - 1) {1'b0}}, ing_admit} -
      {{(OPEN_W - 1) {1'b0}}, pck_end_valid};

  mlg_tmr_reg #(
      .WIDTH      (OPEN_W),
      .RESET_VALUE({OPEN_W{1'b0}})
  ) u_open (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (ing_admit | pck_end_valid),
      .tmr_wr_data(pkt_open_d),
      .tmr_q      (pkt_open_q),
      .tmr_fix    (pkt_queue_tmr_fix[FIX_OPEN])
  );

  // Queue pointers: release (head), next to send, and push (tail)
  wire [3*QPTR_W-1:0] pkt_qptr_q;
  wire [  QPTR_W-1:0] pkt_head = pkt_qptr_q[QPTR_W-1:0];
  wire [  QPTR_W-1:0] pkt_send = pkt_qptr_q[2*QPTR_W-1:QPTR_W];
  wire [  QPTR_W-1:0] pkt_tail = pkt_qptr_q[3*QPTR_W-1:2*QPTR_W];
  wire [  QPTR_W-1:0] pkt_count = pkt_tail - pkt_head;
  wire [  QPTR_W-1:0] pkt_head_d = pkt_head + {{(QPTR_W - 1) {1'b0}}, pkt_release};
  wire [  QPTR_W-1:0] pkt_send_d = pkt_send + {{(QPTR_W - 1) {1'b0}}, pkt_take};
  wire [  QPTR_W-1:0] pkt_tail_d = pkt_tail + {{(QPTR_W - 1) {1'b0}}, pkt_end_good};

  mlg_tmr_reg #(
      .WIDTH      (3 * QPTR_W),
      .RESET_VALUE({(3 * QPTR_W) {1'b0}})
  ) u_queue_ptrs (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (pkt_release | pkt_take | pkt_end_good),
      .tmr_wr_data({pkt_tail_d, pkt_send_d, pkt_head_d}),
      .tmr_q      (pkt_qptr_q),
      .tmr_fix    (pkt_queue_tmr_fix[FIX_POINTERS])
  );

  // Entries
  wire [ENTRY_DATA_W-1:0] pkt_push_data = {pck_end_desc, pck_end_bits, pck_end_crc, pck_end_poison};
  wire [ENTRY_TMR_W-1:0] pkt_entry_q[0:CMP_QUEUE_DEPTH-1];
  reg [ENTRY_DATA_W-1:0] pkt_entry_data_r[0:CMP_QUEUE_DEPTH-1];
  reg pkt_entry_parity_r[0:CMP_QUEUE_DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < CMP_QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      wire pkt_push_here = pkt_end_good & (pkt_tail[CMP_QUEUE_INDEX_W-1:0] == entry);
      wire pkt_release_here = pkt_release & (pkt_head[CMP_QUEUE_INDEX_W-1:0] == entry);
      wire [ENTRY_TMR_W-2:0] pkt_fields = pkt_entry_q[entry][ENTRY_TMR_W-2:0];
      wire [ENTRY_TMR_W-1:0] pkt_entry_d = pkt_push_here ?
          {1'b1, pck_end_desc[CMP_DESC_CHANNEL_MSB:CMP_DESC_CHANNEL_LSB], pkt_start_ptr,
           pkt_code_words} : {1'b0, pkt_fields};

      // Valid, channel, ring start and word count
      mlg_tmr_reg #(
          .WIDTH      (ENTRY_TMR_W),
          .RESET_VALUE({ENTRY_TMR_W{1'b0}})
      ) u_entry (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (pkt_push_here | pkt_release_here),
          .tmr_wr_data(pkt_entry_d),
          .tmr_q      (pkt_entry_q[entry]),
          .tmr_fix    (pkt_queue_tmr_fix[FIX_ENTRY0+entry])
      );

      // Header fields with parity
      always @(posedge clk) begin
        if (pkt_push_here) begin
          pkt_entry_data_r[entry]   <= pkt_push_data;
          pkt_entry_parity_r[entry] <= ^pkt_push_data;
        end
      end
    end
  endgenerate

  // Entry at the send pointer
  wire [CMP_QUEUE_INDEX_W-1:0] pkt_send_index = pkt_send[CMP_QUEUE_INDEX_W-1:0];
  wire [ENTRY_TMR_W-2:0] pkt_next_entry = pkt_entry_q[pkt_send_index][ENTRY_TMR_W-2:0];
  wire [ENTRY_DATA_W-1:0] pkt_next_data = pkt_entry_data_r[pkt_send_index];

  assign pkt_pending = pkt_tail != pkt_send;
  assign {pkt_next_channel, pkt_next_start, pkt_next_words} = pkt_next_entry;
  assign {pkt_next_desc, pkt_next_bits, pkt_next_crc, pkt_next_poison} = pkt_next_data;
  assign pkt_next_parity_error = ^{pkt_next_data, pkt_entry_parity_r[pkt_send_index]};

  // Room for the next descriptor. Held words are those of complete packets
  // plus 99 per open tile. In the cycle of ing_admit the registered room is
  // one admission behind, so a second flag with room for two more is kept
  // and selected then, which lets back-to-back descriptors see the first.
  wire [CMP_QUEUE_INDEX_W-1:0] pkt_head_index = pkt_head[CMP_QUEUE_INDEX_W-1:0];
  wire [PTR_W-1:0] pkt_head_start = pkt_entry_q[pkt_head_index][CMP_TILE_WORDS_W+:PTR_W];
  wire [PTR_W-1:0] pkt_free_ptr = (pkt_count != {QPTR_W{1'b0}}) ? pkt_head_start : pkt_start_ptr;
  wire [HELD_W-1:0] pkt_committed = {2'b00, pkt_start_ptr - pkt_free_ptr};
  wire [OPEN_W:0] pkt_open_now = {1'b0, pkt_open_q} + {{OPEN_W{1'b0}}, ing_admit};
  wire [HELD_W-1:0] pkt_open_one = {{(HELD_W - OPEN_W - 1) {1'b0}}, pkt_open_now} + 1'b1;
  wire [HELD_W-1:0] pkt_open_two = {{(HELD_W - OPEN_W - 1) {1'b0}}, pkt_open_now} +
      {{(HELD_W - 2) {1'b0}}, 2'd2};
  wire [HELD_W-1:0] pkt_held_one = pkt_committed + RESERVE_WORDS * pkt_open_one;
  wire [HELD_W-1:0] pkt_held_two = pkt_committed + RESERVE_WORDS * pkt_open_two;
  wire [QPTR_W:0] pkt_places_one = {1'b0, pkt_count} + pkt_open_one[QPTR_W:0];
  wire [QPTR_W:0] pkt_places_two = {1'b0, pkt_count} + pkt_open_two[QPTR_W:0];
  reg pkt_room_one_r;
  reg pkt_room_two_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_room_one_r <= 1'b0;
      pkt_room_two_r <= 1'b0;
    end else begin
      pkt_room_one_r <= (pkt_held_one <= RING_WORDS) & (pkt_places_one <= QUEUE_PLACES);
      pkt_room_two_r <= (pkt_held_two <= RING_WORDS) & (pkt_places_two <= QUEUE_PLACES);
    end
  end

  assign pkt_room = ing_admit ? pkt_room_two_r : pkt_room_one_r;
  assign pkt_queue_busy = (pkt_count != {QPTR_W{1'b0}}) | (pkt_open_q != {OPEN_W{1'b0}});

endmodule
