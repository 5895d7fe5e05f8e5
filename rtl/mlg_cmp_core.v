// Compressor core: the tile pipeline from the input checks to the packet
// output, and the register file. Tiles flow from ingest through predict and
// the coder to the packer without a ready signal, the coder waits for the
// packer within a block period, and the packet unit always takes the
// packer's words because admission has reserved room for them.
module mlg_cmp_core (
    clk,
    rst_n,
    til_tdata,
    til_tuser,
    til_tlast,
    til_tvalid,
    til_tready,
    pkt_tdata,
    pkt_tuser,
    pkt_tlast,
    pkt_tvalid,
    pkt_tready,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_error,
    irq_event,
    wrp_force
);

  `include "mlg_cmp_params.vh"
  `include "mlg_cmp_regs.vh"

  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;
  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_PIX_W;
  localparam COD_TMR_W = 2;
  localparam PKT_TMR_W = 16;

  input wire clk;
  input wire rst_n;

  // Tile input and packet output
  input wire [CMP_BEAT_W-1:0] til_tdata;
  input wire til_tuser;
  input wire til_tlast;
  input wire til_tvalid;
  output wire til_tready;
  output wire [CMP_WORD_W-1:0] pkt_tdata;
  output wire pkt_tuser;
  output wire pkt_tlast;
  output wire pkt_tvalid;
  input wire pkt_tready;

  // APB and interrupts
  input wire [CMP_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_error;
  output wire irq_event;

  // W_SAFE forcing in force
  input wire wrp_force;

  // Configuration
  wire cfg_enable;
  wire [CMP_CHANNELS-1:0] cfg_channel_mask;
  wire [CMP_CHANNELS*CMP_APID_W-1:0] cfg_apid;

  // Ingest
  wire pkt_room;
  wire ing_admit;
  wire ing_beat_valid;
  wire [PAIR_W-1:0] ing_beat_pixels;
  wire [CMP_BEAT_INDEX_W-1:0] ing_beat_index;
  wire ing_end_valid;
  wire ing_end_drop;
  wire [CMP_DESC_W-1:0] ing_end_desc;
  wire [CMP_CRC_W-1:0] ing_end_crc;
  wire ing_tile_accepted;
  wire [CMP_DROP_KINDS-1:0] ing_drop_event;
  wire ing_busy;

  mlg_cmp_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .til_tdata        (til_tdata),
      .til_tuser        (til_tuser),
      .til_tlast        (til_tlast),
      .til_tvalid       (til_tvalid),
      .til_tready       (til_tready),
      .cfg_enable       (cfg_enable),
      .cfg_channel_mask (cfg_channel_mask),
      .pkt_room         (pkt_room),
      .ing_admit        (ing_admit),
      .ing_beat_valid   (ing_beat_valid),
      .ing_beat_pixels  (ing_beat_pixels),
      .ing_beat_index   (ing_beat_index),
      .ing_end_valid    (ing_end_valid),
      .ing_end_drop     (ing_end_drop),
      .ing_end_desc     (ing_end_desc),
      .ing_end_crc      (ing_end_crc),
      .ing_tile_accepted(ing_tile_accepted),
      .ing_drop_event   (ing_drop_event),
      .ing_busy         (ing_busy)
  );

  // Prediction and mapping
  wire prd_valid;
  wire [PAIR_W-1:0] prd_delta;
  wire [CMP_BEAT_INDEX_W-1:0] prd_index;
  wire [CMP_PIX_W-1:0] prd_ref;
  wire prd_end_valid;
  wire prd_end_drop;
  wire [CMP_DESC_W-1:0] prd_end_desc;
  wire [CMP_CRC_W-1:0] prd_end_crc;
  wire prd_busy;

  mlg_cmp_predict u_predict (
      .clk            (clk),
      .rst_n          (rst_n),
      .ing_beat_valid (ing_beat_valid),
      .ing_beat_pixels(ing_beat_pixels),
      .ing_beat_index (ing_beat_index),
      .ing_end_valid  (ing_end_valid),
      .ing_end_drop   (ing_end_drop),
      .ing_end_desc   (ing_end_desc),
      .ing_end_crc    (ing_end_crc),
      .prd_valid      (prd_valid),
      .prd_delta      (prd_delta),
      .prd_index      (prd_index),
      .prd_ref        (prd_ref),
      .prd_end_valid  (prd_end_valid),
      .prd_end_drop   (prd_end_drop),
      .prd_end_desc   (prd_end_desc),
      .prd_end_crc    (prd_end_crc),
      .prd_busy       (prd_busy)
  );

  // Coder
  wire pck_piece_ready;
  wire cod_piece_valid;
  wire [CMP_PIECE_W-1:0] cod_piece_data;
  wire [CMP_PIECE_LEN_W-1:0] cod_piece_len;
  wire cod_end_valid;
  wire cod_end_drop;
  wire cod_end_poison;
  wire [CMP_DESC_W-1:0] cod_end_desc;
  wire [CMP_CRC_W-1:0] cod_end_crc;
  wire cod_parity_event;
  wire [COD_TMR_W-1:0] cod_tmr_fix;
  wire cod_busy;

  mlg_cmp_coder u_coder (
      .clk             (clk),
      .rst_n           (rst_n),
      .prd_valid       (prd_valid),
      .prd_delta       (prd_delta),
      .prd_index       (prd_index),
      .prd_ref         (prd_ref),
      .prd_end_valid   (prd_end_valid),
      .prd_end_drop    (prd_end_drop),
      .prd_end_desc    (prd_end_desc),
      .prd_end_crc     (prd_end_crc),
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

  // Packer
  wire pck_word_valid;
  wire [CMP_WORD_W-1:0] pck_word_data;
  wire pck_end_valid;
  wire pck_end_drop;
  wire pck_end_poison;
  wire [CMP_TILE_WORDS_W-1:0] pck_end_words;
  wire [CMP_CODE_BITS_W-1:0] pck_end_bits;
  wire [CMP_DESC_W-1:0] pck_end_desc;
  wire [CMP_CRC_W-1:0] pck_end_crc;
  wire pck_overrun_event;
  wire pck_busy;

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

  // Packet ring, queue and output
  wire [CMP_CHANNELS*CMP_SEQ_W-1:0] pkt_seq_count;
  wire pkt_word_sent;
  wire pkt_packet_sent;
  wire pkt_corrected_event;
  wire pkt_uncorrectable_event;
  wire pkt_poisoned_event;
  wire pkt_parity_event;
  wire [PKT_TMR_W-1:0] pkt_tmr_fix;
  wire pkt_busy;

  mlg_cmp_packet u_packet (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pck_word_valid         (pck_word_valid),
      .pck_word_data          (pck_word_data),
      .pck_end_valid          (pck_end_valid),
      .pck_end_drop           (pck_end_drop),
      .pck_end_poison         (pck_end_poison),
      .pck_end_words          (pck_end_words),
      .pck_end_bits           (pck_end_bits),
      .pck_end_desc           (pck_end_desc),
      .pck_end_crc            (pck_end_crc),
      .ing_admit              (ing_admit),
      .cfg_apid               (cfg_apid),
      .pkt_tready             (pkt_tready),
      .pkt_room               (pkt_room),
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
      .pkt_tmr_fix            (pkt_tmr_fix),
      .pkt_busy               (pkt_busy)
  );

  // Registers, counters and interrupts
  // The predictor's two stages count with the ingest for STATUS.IDLE.
  wire core_front_busy = ing_busy | prd_busy;

  mlg_cmp_host #(
      .COD_FIX_W(COD_TMR_W)
  ) u_host (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_paddr              (apb_paddr),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .ing_tile_accepted      (ing_tile_accepted),
      .ing_drop_event         (ing_drop_event),
      .ing_busy               (core_front_busy),
      .cod_parity_event       (cod_parity_event),
      .cod_tmr_fix            (cod_tmr_fix),
      .cod_busy               (cod_busy),
      .pck_overrun_event      (pck_overrun_event),
      .pck_busy               (pck_busy),
      .pkt_word_sent          (pkt_word_sent),
      .pkt_packet_sent        (pkt_packet_sent),
      .pkt_corrected_event    (pkt_corrected_event),
      .pkt_uncorrectable_event(pkt_uncorrectable_event),
      .pkt_poisoned_event     (pkt_poisoned_event),
      .pkt_parity_event       (pkt_parity_event),
      .pkt_tmr_fix            (pkt_tmr_fix),
      .pkt_seq_count          (pkt_seq_count),
      .pkt_busy               (pkt_busy),
      .pkt_tvalid             (pkt_tvalid),
      .pkt_tready             (pkt_tready),
      .wrp_force              (wrp_force),
      .cfg_enable             (cfg_enable),
      .cfg_channel_mask       (cfg_channel_mask),
      .cfg_apid               (cfg_apid),
      .irq_error              (irq_error),
      .irq_event              (irq_event)
  );

endmodule
