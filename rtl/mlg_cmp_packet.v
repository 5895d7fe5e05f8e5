// Packet unit: the ring of code words with SECDED, the packet queue with the
// admission room, and the packetizer. The packer writes code words through
// the ring's write port, which the walk's write-backs use in the cycles the
// packer leaves free. The read port serves the packetizer first and the walk
// otherwise.
module mlg_cmp_packet #(
    parameter RING_ADDR_W = 9,
    parameter TILE_WORDS  = 99
) (
    clk,
    rst_n,
    pck_word_valid,
    pck_word_data,
    pck_end_valid,
    pck_end_drop,
    pck_end_poison,
    pck_end_words,
    pck_end_bits,
    pck_end_desc,
    pck_end_crc,
    ing_admit,
    cfg_apid,
    pkt_tready,
    pkt_room,
    pkt_tdata,
    pkt_tuser,
    pkt_tlast,
    pkt_tvalid,
    pkt_seq_count,
    pkt_word_sent,
    pkt_packet_sent,
    pkt_corrected_event,
    pkt_uncorrectable_event,
    pkt_poisoned_event,
    pkt_parity_event,
    pkt_tmr_fix,
    pkt_busy
);

  `include "mlg_cmp_params.vh"

  localparam PTR_W = RING_ADDR_W + 1;
  localparam QUEUE_FIX_W = 11;
  localparam SEND_FIX_W = 5;
  localparam PKT_TMR_W = QUEUE_FIX_W + SEND_FIX_W;

  input wire clk;
  input wire rst_n;
  input wire pck_word_valid;
  input wire [CMP_WORD_W-1:0] pck_word_data;
  input wire pck_end_valid;
  input wire pck_end_drop;
  input wire pck_end_poison;
  input wire [CMP_TILE_WORDS_W-1:0] pck_end_words;
  input wire [CMP_CODE_BITS_W-1:0] pck_end_bits;
  input wire [CMP_DESC_W-1:0] pck_end_desc;
  input wire [CMP_CRC_W-1:0] pck_end_crc;
  input wire ing_admit;
  input wire [CMP_CHANNELS * CMP_APID_W-1:0] cfg_apid;
  input wire pkt_tready;
  output wire pkt_room;
  output wire [CMP_WORD_W-1:0] pkt_tdata;
  output wire pkt_tuser;
  output wire pkt_tlast;
  output wire pkt_tvalid;
  output wire [CMP_CHANNELS * CMP_SEQ_W-1:0] pkt_seq_count;
  output wire pkt_word_sent;
  output wire pkt_packet_sent;
  output wire pkt_corrected_event;
  output wire pkt_uncorrectable_event;
  output wire pkt_poisoned_event;
  output wire pkt_parity_event;
  output wire [PKT_TMR_W-1:0] pkt_tmr_fix;
  output wire pkt_busy;

  // Queue and ring write pointer
  wire                        pkt_take;
  wire                        pkt_release;
  wire [     RING_ADDR_W-1:0] pkt_wr_addr;
  wire [           PTR_W-1:0] pkt_tile_start;
  wire                        pkt_pending;
  wire [   CMP_CHANNEL_W-1:0] pkt_next_channel;
  wire [           PTR_W-1:0] pkt_next_start;
  wire [CMP_TILE_WORDS_W-1:0] pkt_next_words;
  wire [      CMP_DESC_W-1:0] pkt_next_desc;
  wire [ CMP_CODE_BITS_W-1:0] pkt_next_bits;
  wire [       CMP_CRC_W-1:0] pkt_next_crc;
  wire                        pkt_next_poison;
  wire                        pkt_next_parity_error;
  wire                        pkt_queue_busy;
  wire                        pkt_sending;

  mlg_cmp_queue #(
      .RING_ADDR_W(RING_ADDR_W),
      .TILE_WORDS (TILE_WORDS)
  ) u_queue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pck_word_valid       (pck_word_valid),
      .pck_end_valid        (pck_end_valid),
      .pck_end_drop         (pck_end_drop),
      .pck_end_poison       (pck_end_poison),
      .pck_end_bits         (pck_end_bits),
      .pck_end_desc         (pck_end_desc),
      .pck_end_crc          (pck_end_crc),
      .ing_admit            (ing_admit),
      .pkt_take             (pkt_take),
      .pkt_release          (pkt_release),
      .pkt_room             (pkt_room),
      .pkt_wr_addr          (pkt_wr_addr),
      .pkt_tile_start       (pkt_tile_start),
      .pkt_pending          (pkt_pending),
      .pkt_next_channel     (pkt_next_channel),
      .pkt_next_start       (pkt_next_start),
      .pkt_next_words       (pkt_next_words),
      .pkt_next_desc        (pkt_next_desc),
      .pkt_next_bits        (pkt_next_bits),
      .pkt_next_crc         (pkt_next_crc),
      .pkt_next_poison      (pkt_next_poison),
      .pkt_next_parity_error(pkt_next_parity_error),
      .pkt_queue_busy       (pkt_queue_busy),
      .pkt_queue_tmr_fix    (pkt_tmr_fix[QUEUE_FIX_W-1:0])
  );

  // Ring write port: packer words, or a write-back when the packer is idle
  wire                        pkt_wb_en;
  wire [     RING_ADDR_W-1:0] pkt_wb_addr;
  wire [      CMP_WORD_W-1:0] pkt_wb_data;
  wire                        ram_wr_en = pck_word_valid | pkt_wb_en;
  wire [     RING_ADDR_W-1:0] ram_wr_addr = pck_word_valid ? pkt_wr_addr : pkt_wb_addr;
  wire [      CMP_WORD_W-1:0] ram_wr_word = pck_word_valid ? pck_word_data : pkt_wb_data;
  wire [CMP_RING_CHECK_W-1:0] ram_wr_check;
  wire                        ram_rd_en;
  wire [     RING_ADDR_W-1:0] ram_rd_addr;
  wire [ CMP_RING_CODE_W-1:0] ram_rd_data;

  mlg_secded_enc #(
      .DATA_W (CMP_WORD_W),
      .CHECK_W(CMP_RING_CHECK_W)
  ) u_ring_check (
      .enc_data (ram_wr_word),
      .enc_check(ram_wr_check)
  );

  // Tests upset ring words through u_ring.mem
  mlg_ram_2p #(
      .DEPTH (1 << RING_ADDR_W),
      .WIDTH (CMP_RING_CODE_W),
      .ADDR_W(RING_ADDR_W)
  ) u_ring (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data({ram_wr_check, ram_wr_word}),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  // Packetizer, correction and walk
  mlg_cmp_send #(
      .RING_ADDR_W(RING_ADDR_W)
  ) u_send (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_apid               (cfg_apid),
      .pkt_tready             (pkt_tready),
      .pck_word_valid         (pck_word_valid),
      .pkt_pending            (pkt_pending),
      .pkt_next_channel       (pkt_next_channel),
      .pkt_next_start         (pkt_next_start),
      .pkt_next_words         (pkt_next_words),
      .pkt_next_desc          (pkt_next_desc),
      .pkt_next_bits          (pkt_next_bits),
      .pkt_next_crc           (pkt_next_crc),
      .pkt_next_poison        (pkt_next_poison),
      .pkt_next_parity_error  (pkt_next_parity_error),
      .pkt_tile_start         (pkt_tile_start),
      .pkt_take               (pkt_take),
      .pkt_release            (pkt_release),
      .ram_rd_en              (ram_rd_en),
      .ram_rd_addr            (ram_rd_addr),
      .ram_rd_data            (ram_rd_data),
      .pkt_wb_en              (pkt_wb_en),
      .pkt_wb_addr            (pkt_wb_addr),
      .pkt_wb_data            (pkt_wb_data),
      .pkt_tdata              (pkt_tdata),
      .pkt_tuser              (pkt_tuser),
      .pkt_tlast              (pkt_tlast),
      .pkt_tvalid             (pkt_tvalid),
      .pkt_seq_count          (pkt_seq_count),
      .pkt_word_sent          (pkt_word_sent),
      .pkt_packet_sent        (pkt_packet_sent),
      .pkt_corrected_event    (pkt_corrected_event),
      .pkt_uncorrectable_event(pkt_uncorrectable_event),
      .pkt_poisoned_event     (pkt_poisoned_event),
      .pkt_parity_event       (pkt_parity_event),
      .pkt_sending            (pkt_sending),
      .pkt_send_tmr_fix       (pkt_tmr_fix[QUEUE_FIX_W+:SEND_FIX_W])
  );

  assign pkt_busy = pkt_queue_busy | pkt_sending;

endmodule
