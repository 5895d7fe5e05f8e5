// Packetizer of the packet unit. It takes the queue entry at the send pointer
// and issues one slot per cycle: four header words, the code words read from
// the ring at the entry's own start address, and the error control word. Slots
// pass the ring read (two stages) and the SECDED correction into a four-word
// buffer ahead of the output register, which it never lets run dry inside a
// packet. The CRC runs over the words as they are accepted. In cycles that the
// slots leave free, the read port walks the queued code words and a word with
// a single error is written back corrected.
module mlg_cmp_send #(
    parameter RING_ADDR_W = 9
) (
    clk,
    rst_n,
    cfg_apid,
    pkt_tready,
    pck_word_valid,
    pkt_pending,
    pkt_next_channel,
    pkt_next_start,
    pkt_next_words,
    pkt_next_desc,
    pkt_next_bits,
    pkt_next_crc,
    pkt_next_poison,
    pkt_next_parity_error,
    pkt_tile_start,
    pkt_take,
    pkt_release,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data,
    pkt_wb_en,
    pkt_wb_addr,
    pkt_wb_data,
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
    pkt_sending,
    pkt_send_tmr_fix
);

  `include "mlg_cmp_params.vh"

  localparam PTR_W = RING_ADDR_W + 1;
  localparam HALF_W = 16;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_FIRST = 2'd0;
  localparam [KIND_W-1:0] KIND_WORD = 2'd1;
  localparam [KIND_W-1:0] KIND_CODE = 2'd2;
  localparam [KIND_W-1:0] KIND_CHECK = 2'd3;
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_FIRST = 3'd0;
  localparam [PHASE_W-1:0] PHASE_LENGTH = 3'd1;
  localparam [PHASE_W-1:0] PHASE_CODE_BITS = 3'd2;
  localparam [PHASE_W-1:0] PHASE_RAW_CRC = 3'd3;
  localparam [PHASE_W-1:0] PHASE_CODE = 3'd4;
  localparam [PHASE_W-1:0] PHASE_CHECK = 3'd5;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_INDEX_W = 2;
  localparam FIFO_COUNT_W = 3;
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_DEPTH;
  localparam SLOT_W = KIND_W + CMP_WORD_W;
  localparam FIX_READ = 0;
  localparam FIX_SEQ0 = 1;
  localparam [4:0] PRIMARY_ID = 5'b00001;
  localparam [1:0] SEQ_FLAGS = 2'b11;
  localparam [HALF_W-1:0] LENGTH_BASE = 4 * (CMP_HEADER_WORDS + 1) - 7;
  localparam FIRST_POISON_BIT = CMP_CHANNEL_W;
  localparam SEND_FIX_W = FIX_SEQ0 + CMP_CHANNELS;

  input wire clk;
  input wire rst_n;
  input wire [CMP_CHANNELS * CMP_APID_W-1:0] cfg_apid;
  input wire pkt_tready;
  input wire pck_word_valid;
  input wire pkt_pending;
  input wire [CMP_CHANNEL_W-1:0] pkt_next_channel;
  input wire [PTR_W-1:0] pkt_next_start;
  input wire [CMP_TILE_WORDS_W-1:0] pkt_next_words;
  input wire [CMP_DESC_W-1:0] pkt_next_desc;
  input wire [CMP_CODE_BITS_W-1:0] pkt_next_bits;
  input wire [CMP_CRC_W-1:0] pkt_next_crc;
  input wire pkt_next_poison;
  input wire pkt_next_parity_error;
  input wire [PTR_W-1:0] pkt_tile_start;
  output wire pkt_take;
  output wire pkt_release;
  output wire ram_rd_en;
  output wire [RING_ADDR_W-1:0] ram_rd_addr;
  input wire [CMP_RING_CODE_W-1:0] ram_rd_data;
  output wire pkt_wb_en;
  output wire [RING_ADDR_W-1:0] pkt_wb_addr;
  output wire [CMP_WORD_W-1:0] pkt_wb_data;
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
  output wire pkt_sending;
  output wire [SEND_FIX_W-1:0] pkt_send_tmr_fix;

  // CRC-16 of one word, MSB first
  function [CMP_CRC_W-1:0] crc_word;
    input [CMP_CRC_W-1:0] crc_in;
    input [CMP_WORD_W-1:0] data;
    integer position;
    reg [CMP_CRC_W-1:0] crc;
    reg feedback;
    begin
      crc = crc_in;
      for (position = CMP_WORD_W - 1; position >= 0; position = position - 1) begin
        feedback = crc[CMP_CRC_W-1] ^ data[position];
        crc = {crc[CMP_CRC_W-2:0], 1'b0} ^ ({CMP_CRC_W{feedback}} & CMP_CRC_POLY);
      end
      crc_word = crc;
    end
  endfunction

  // Packet context
  reg                        pkt_active_r;
  reg [         PHASE_W-1:0] pkt_phase_r;
  reg [CMP_TILE_WORDS_W-1:0] pkt_left_r;
  reg [   CMP_CHANNEL_W-1:0] pkt_ctx_channel_r;
  reg [CMP_TILE_WORDS_W-1:0] pkt_ctx_words_r;
  reg [      CMP_DESC_W-1:0] pkt_ctx_desc_r;
  reg [ CMP_CODE_BITS_W-1:0] pkt_ctx_bits_r;
  reg [       CMP_CRC_W-1:0] pkt_ctx_crc_r;
  reg                        pkt_ctx_poison_r;
  reg                        pkt_parity_event_r;

  assign pkt_take = ~pkt_active_r & pkt_pending;

  always @(posedge clk) begin
    if (pkt_take) begin
      pkt_ctx_channel_r <= pkt_next_channel;
      pkt_ctx_words_r   <= pkt_next_words;
      pkt_ctx_desc_r    <= pkt_next_desc;
      pkt_ctx_bits_r    <= pkt_next_bits;
      pkt_ctx_crc_r     <= pkt_next_crc;
      pkt_ctx_poison_r  <= pkt_next_poison | pkt_next_parity_error;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_parity_event_r <= 1'b0;
    end else begin
      pkt_parity_event_r <= pkt_take & pkt_next_parity_error;
    end
  end

  // Slot issue. The buffer has room for every slot in flight, so a slot is
  // issued only when the buffer and both read stages hold fewer than four.
  reg pkt_s1_valid_r;
  reg pkt_s2_valid_r;
  reg [FIFO_COUNT_W-1:0] pkt_fifo_count_r;
  wire [  FIFO_COUNT_W-1:0] pkt_in_flight = pkt_fifo_count_r +
      {{(FIFO_COUNT_W - 1) {1'b0}}, pkt_s1_valid_r} + {{(FIFO_COUNT_W - 1) {1'b0}}, pkt_s2_valid_r};
  wire pkt_issue = pkt_active_r & (pkt_in_flight < FIFO_FULL);
  wire pkt_issue_code = pkt_issue & (pkt_phase_r == PHASE_CODE);
  wire [      HALF_W-1:0] pkt_length = LENGTH_BASE + {{(HALF_W - CMP_TILE_WORDS_W - 2) {1'b0}},
      pkt_ctx_words_r, 2'b00};
  wire pkt_no_code = pkt_ctx_words_r == {CMP_TILE_WORDS_W{1'b0}};
  wire pkt_last_code = pkt_left_r == {{(CMP_TILE_WORDS_W - 1) {1'b0}}, 1'b1};
  reg [KIND_W-1:0] pkt_issue_kind;
  reg [CMP_WORD_W-1:0] pkt_issue_word;

  always @(*) begin
    pkt_issue_kind = KIND_WORD;
    pkt_issue_word = {CMP_WORD_W{1'b0}};
    case (pkt_phase_r)
      PHASE_FIRST: begin
        pkt_issue_kind = KIND_FIRST;
        pkt_issue_word[FIRST_POISON_BIT:0] = {pkt_ctx_poison_r, pkt_ctx_channel_r};
      end
      PHASE_LENGTH: pkt_issue_word = {pkt_length, pkt_ctx_desc_r[CMP_DESC_W-1:HALF_W]};
      PHASE_CODE_BITS: pkt_issue_word = {pkt_ctx_desc_r[HALF_W-1:0], pkt_ctx_bits_r};
      PHASE_RAW_CRC: pkt_issue_word = {pkt_ctx_crc_r, {HALF_W{1'b0}}};
      PHASE_CODE: pkt_issue_kind = KIND_CODE;
      default: pkt_issue_kind = KIND_CHECK;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_active_r <= 1'b0;
      pkt_phase_r  <= PHASE_FIRST;
      pkt_left_r   <= {CMP_TILE_WORDS_W{1'b0}};
    end else if (pkt_take) begin
      pkt_active_r <= 1'b1;
      pkt_phase_r  <= PHASE_FIRST;
      pkt_left_r   <= pkt_next_words;
    end else if (pkt_issue) begin
      case (pkt_phase_r)
        PHASE_FIRST: pkt_phase_r <= PHASE_LENGTH;
        PHASE_LENGTH: pkt_phase_r <= PHASE_CODE_BITS;
        PHASE_CODE_BITS: pkt_phase_r <= PHASE_RAW_CRC;
        PHASE_RAW_CRC: pkt_phase_r <= pkt_no_code ? PHASE_CHECK : PHASE_CODE;
        PHASE_CODE: begin
          pkt_left_r <= pkt_left_r - 1'b1;
          if (pkt_last_code) begin
            pkt_phase_r <= PHASE_CHECK;
          end
        end
        default: begin
          pkt_active_r <= 1'b0;
          pkt_phase_r  <= PHASE_FIRST;
        end
      endcase
    end
  end

  // Read pointer, loaded from the entry at every packet start
  wire [PTR_W-1:0] pkt_rd_ptr;

  mlg_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) u_read_ptr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (pkt_take | pkt_issue_code),
      .tmr_wr_data(pkt_take ? pkt_next_start : pkt_rd_ptr + 1'b1),
      .tmr_q      (pkt_rd_ptr),
      .tmr_fix    (pkt_send_tmr_fix[FIX_READ])
  );

  // Walk over the words that wait, from the read pointer to the tile start.
  // A write-back is pending from the edge after a correctable word is found
  // until it is written, or until the packetizer reaches the word, which then
  // counts it instead.
  reg  [     PTR_W-1:0] pkt_walk_ptr_r;
  reg                   pkt_wb_pending_r;
  reg  [     PTR_W-1:0] pkt_wb_addr_r;
  reg                   pkt_wb_addr_parity_r;
  reg  [CMP_WORD_W-1:0] pkt_wb_data_r;
  wire [     PTR_W-1:0] pkt_span = pkt_tile_start - pkt_rd_ptr;
  wire [     PTR_W-1:0] pkt_walk_offset = pkt_walk_ptr_r - pkt_rd_ptr;
  wire                  pkt_walk_inside = pkt_walk_offset < pkt_span;
  wire                  pkt_walk_issue = ~pkt_issue_code & ~pkt_wb_pending_r & pkt_walk_inside;

  assign ram_rd_en = pkt_issue_code | pkt_walk_issue;
  assign ram_rd_addr = pkt_issue_code ? pkt_rd_ptr[RING_ADDR_W-1:0] :
      pkt_walk_ptr_r[RING_ADDR_W-1:0];

  // Read stage 1: the macro is reading
  reg [         KIND_W-1:0] pkt_s1_kind_r;
  reg [     CMP_WORD_W-1:0] pkt_s1_word_r;
  reg                       pkt_s1_walk_r;
  reg [          PTR_W-1:0] pkt_s1_addr_r;
  reg                       pkt_s1_parity_r;

  // Read stage 2: macro output registered with no logic in front
  reg [         KIND_W-1:0] pkt_s2_kind_r;
  reg [     CMP_WORD_W-1:0] pkt_s2_word_r;
  reg                       pkt_s2_walk_r;
  reg [          PTR_W-1:0] pkt_s2_addr_r;
  reg                       pkt_s2_parity_r;
  reg [CMP_RING_CODE_W-1:0] pkt_s2_raw_r;

  always @(posedge clk) begin
    pkt_s2_raw_r <= ram_rd_data;
  end

  // Correction
  wire [CMP_WORD_W-1:0] pkt_s2_data = pkt_s2_raw_r[CMP_WORD_W-1:0];
  wire [CMP_RING_CHECK_W-1:0] pkt_s2_check = pkt_s2_raw_r[CMP_RING_CODE_W-1:CMP_WORD_W];
  wire [CMP_RING_CHECK_W-1:0] pkt_s2_recheck;
  wire [CMP_WORD_W-1:0] pkt_s2_fixed;
  wire pkt_s2_corrected;
  wire pkt_s2_uncorrectable;

  mlg_secded_enc #(
      .DATA_W (CMP_WORD_W),
      .CHECK_W(CMP_RING_CHECK_W)
  ) u_check (
      .enc_data (pkt_s2_data),
      .enc_check(pkt_s2_recheck)
  );

  mlg_secded_dec #(
      .DATA_W (CMP_WORD_W),
      .CHECK_W(CMP_RING_CHECK_W)
  ) u_correct (
      .dec_data         (pkt_s2_data),
      .dec_syndrome     (pkt_s2_recheck ^ pkt_s2_check),
      .dec_fixed_data   (pkt_s2_fixed),
      .dec_corrected    (pkt_s2_corrected),
      .dec_uncorrectable(pkt_s2_uncorrectable)
  );

  wire pkt_s2_code = pkt_s2_valid_r & (pkt_s2_kind_r == KIND_CODE);
  wire pkt_walk_found = pkt_s2_walk_r & ~pkt_wb_pending_r & pkt_s2_corrected;

  // A found word squashes the walk read issued in the same cycle, which can
  // be a reread of it when one word waits. Two walk reads of one word are at
  // least two cycles apart, so no other read in flight can be stale.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_s1_valid_r <= 1'b0;
      pkt_s1_walk_r  <= 1'b0;
      pkt_s2_valid_r <= 1'b0;
      pkt_s2_walk_r  <= 1'b0;
    end else begin
      pkt_s1_valid_r <= pkt_issue;
      pkt_s1_walk_r  <= pkt_walk_issue & ~pkt_walk_found;
      pkt_s2_valid_r <= pkt_s1_valid_r;
      pkt_s2_walk_r  <= pkt_s1_walk_r;
    end
  end

  always @(posedge clk) begin
    pkt_s1_kind_r   <= pkt_issue_kind;
    pkt_s1_word_r   <= pkt_issue_word;
    pkt_s1_addr_r   <= pkt_walk_ptr_r;
    pkt_s1_parity_r <= ^pkt_walk_ptr_r;
    pkt_s2_kind_r   <= pkt_s1_kind_r;
    pkt_s2_word_r   <= pkt_s1_word_r;
    pkt_s2_addr_r   <= pkt_s1_addr_r;
    pkt_s2_parity_r <= pkt_s1_parity_r;
  end

  // Write-back. The port is taken only when the packer leaves it free and no
  // code word is in correction, so one corrected event per cycle suffices.
  wire [PTR_W-1:0] pkt_wb_offset = pkt_wb_addr_r - pkt_rd_ptr;
  wire pkt_wb_reached = pkt_issue_code & (pkt_wb_addr_r == pkt_rd_ptr);
  wire pkt_wb_waiting = (pkt_wb_offset < pkt_span) & ~pkt_wb_reached;
  wire pkt_wb_addr_ok = ~^{pkt_wb_addr_r, pkt_wb_addr_parity_r};
  wire pkt_wb_port_free = ~pck_word_valid & ~pkt_s2_code;
  wire pkt_wb_write = pkt_wb_pending_r & pkt_wb_waiting & pkt_wb_addr_ok & pkt_wb_port_free;
  wire pkt_wb_drop = pkt_wb_pending_r & (~pkt_wb_waiting | ~pkt_wb_addr_ok);
  reg pkt_walk_fixed_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_walk_ptr_r   <= {PTR_W{1'b0}};
      pkt_wb_pending_r <= 1'b0;
      pkt_walk_fixed_r <= 1'b0;
    end else begin
      pkt_walk_fixed_r <= pkt_wb_write;
      if (pkt_walk_found) begin
        pkt_wb_pending_r <= 1'b1;
        pkt_walk_ptr_r   <= pkt_s2_addr_r + 1'b1;
      end else begin
        if (pkt_wb_write | pkt_wb_drop) begin
          pkt_wb_pending_r <= 1'b0;
        end
        if (pkt_walk_issue) begin
          pkt_walk_ptr_r <= pkt_walk_ptr_r + 1'b1;
        end else if (!pkt_walk_inside) begin
          pkt_walk_ptr_r <= pkt_rd_ptr;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pkt_walk_found) begin
      pkt_wb_addr_r        <= pkt_s2_addr_r;
      pkt_wb_addr_parity_r <= pkt_s2_parity_r;
      pkt_wb_data_r        <= pkt_s2_fixed;
    end
  end

  assign pkt_wb_en   = pkt_wb_write;
  assign pkt_wb_addr = pkt_wb_addr_r[RING_ADDR_W-1:0];
  assign pkt_wb_data = pkt_wb_data_r;

  // Poison of the packet in correction, known before its check slot
  reg pkt_poison_r;
  reg pkt_send_fixed_r;
  reg pkt_uncorrectable_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_poison_r        <= 1'b0;
      pkt_send_fixed_r    <= 1'b0;
      pkt_uncorrectable_r <= 1'b0;
    end else begin
      pkt_send_fixed_r    <= pkt_s2_code & pkt_s2_corrected;
      pkt_uncorrectable_r <= pkt_s2_code & pkt_s2_uncorrectable;
      if (pkt_s2_valid_r && pkt_s2_kind_r == KIND_FIRST) begin
        pkt_poison_r <= pkt_s2_word_r[FIRST_POISON_BIT];
      end else if (pkt_s2_code && pkt_s2_uncorrectable) begin
        pkt_poison_r <= 1'b1;
      end
    end
  end

  reg [CMP_WORD_W-1:0] pkt_s2_slot_word;

  always @(*) begin
    case (pkt_s2_kind_r)
      KIND_CODE: pkt_s2_slot_word = pkt_s2_fixed;
      KIND_CHECK: pkt_s2_slot_word = {{(CMP_WORD_W - 1) {1'b0}}, pkt_poison_r};
      default: pkt_s2_slot_word = pkt_s2_word_r;
    endcase
  end

  // Word buffer
  reg [SLOT_W-1:0] pkt_fifo_r[0:FIFO_DEPTH-1];
  reg [FIFO_INDEX_W-1:0] pkt_fifo_wr_r;
  reg [FIFO_INDEX_W-1:0] pkt_fifo_rd_r;
  reg pkt_tvalid_r;
  reg pkt_tuser_r;
  reg pkt_tlast_r;
  reg [CMP_WORD_W-1:0] pkt_tdata_r;
  wire pkt_out_free = ~pkt_tvalid_r | pkt_tready;
  wire pkt_fifo_push = pkt_s2_valid_r;
  wire pkt_fifo_pop = pkt_out_free & (pkt_fifo_count_r != {FIFO_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_fifo_wr_r    <= {FIFO_INDEX_W{1'b0}};
      pkt_fifo_rd_r    <= {FIFO_INDEX_W{1'b0}};
      pkt_fifo_count_r <= {FIFO_COUNT_W{1'b0}};
    end else begin
      if (pkt_fifo_push) begin
        pkt_fifo_wr_r <= pkt_fifo_wr_r + 1'b1;
      end
      if (pkt_fifo_pop) begin
        pkt_fifo_rd_r <= pkt_fifo_rd_r + 1'b1;
      end
      pkt_fifo_count_r <= pkt_fifo_count_r + {{(FIFO_COUNT_W - 1) {1'b0}}, pkt_fifo_push} -
          {{(FIFO_COUNT_W - 1) {1'b0}}, pkt_fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (pkt_fifo_push) begin
      pkt_fifo_r[pkt_fifo_wr_r] <= {pkt_s2_kind_r, pkt_s2_slot_word};
    end
  end

  // Sequence counts, advanced as a first word is presented
  wire [KIND_W-1:0] pkt_head_kind = pkt_fifo_r[pkt_fifo_rd_r][SLOT_W-1:CMP_WORD_W];
  wire [CMP_WORD_W-1:0] pkt_head_word = pkt_fifo_r[pkt_fifo_rd_r][CMP_WORD_W-1:0];
  wire [CMP_CHANNEL_W-1:0] pkt_head_channel = pkt_head_word[CMP_CHANNEL_W-1:0];
  wire pkt_load_first = pkt_fifo_pop & (pkt_head_kind == KIND_FIRST);
  wire [CMP_SEQ_W-1:0] pkt_seq_q[0:CMP_CHANNELS-1];

  // The count advances one cycle after its first word is loaded, which keeps
  // pkt_tready off the count's write enables. The channel's next first word
  // comes a whole packet later.
  reg [CMP_CHANNELS-1:0] pkt_seq_step_r;
  integer step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_seq_step_r <= {CMP_CHANNELS{1'b0}};
    end else begin
      for (step = 0; step < CMP_CHANNELS; step = step + 1) begin
        pkt_seq_step_r[step] <= pkt_load_first & (pkt_head_channel == step[CMP_CHANNEL_W-1:0]);
      end
    end
  end

  genvar channel;
  generate
    for (channel = 0; channel < CMP_CHANNELS; channel = channel + 1) begin : g_seq
      mlg_tmr_reg #(
          .WIDTH      (CMP_SEQ_W),
          .RESET_VALUE({CMP_SEQ_W{1'b0}})
      ) u_seq (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (pkt_seq_step_r[channel]),
          .tmr_wr_data(pkt_seq_q[channel] + 1'b1),
          .tmr_q      (pkt_seq_q[channel]),
          .tmr_fix    (pkt_send_tmr_fix[FIX_SEQ0+channel])
      );

      assign pkt_seq_count[channel*CMP_SEQ_W+:CMP_SEQ_W] = pkt_seq_q[channel];
    end
  endgenerate

  // Error control. The word in the output register is accepted at every edge
  // that loads the next one, so the check word takes its CRC through that word.
  reg [CMP_CRC_W-1:0] pkt_crc_r;
  wire [CMP_CRC_W-1:0] pkt_crc_base = pkt_tuser_r ? CMP_CRC_INIT : pkt_crc_r;
  wire [CMP_CRC_W-1:0] pkt_crc_through = crc_word(pkt_crc_base, pkt_tdata_r);
  wire [CMP_CRC_W-1:0] pkt_crc_final = pkt_tvalid_r ? pkt_crc_through : pkt_crc_r;
  wire pkt_accept = pkt_tvalid_r & pkt_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_crc_r <= CMP_CRC_INIT;
    end else if (pkt_accept) begin
      pkt_crc_r <= pkt_crc_through;
    end
  end

  // Output word
  wire [CMP_APID_W-1:0] pkt_apid = cfg_apid[pkt_head_channel*CMP_APID_W+:CMP_APID_W];
  wire pkt_check_poison = pkt_head_word[0];
  reg [CMP_WORD_W-1:0] pkt_out_word;

  always @(*) begin
    case (pkt_head_kind)
      KIND_FIRST: pkt_out_word = {PRIMARY_ID, pkt_apid, SEQ_FLAGS, pkt_seq_q[pkt_head_channel]};
      KIND_CHECK: pkt_out_word = {{HALF_W{1'b0}}, pkt_crc_final} ^ {CMP_WORD_W{pkt_check_poison}};
      default: pkt_out_word = pkt_head_word;
    endcase
  end

  reg pkt_out_poison_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_tvalid_r     <= 1'b0;
      pkt_tuser_r      <= 1'b0;
      pkt_tlast_r      <= 1'b0;
      pkt_out_poison_r <= 1'b0;
    end else if (pkt_fifo_pop) begin
      pkt_tvalid_r     <= 1'b1;
      pkt_tuser_r      <= pkt_head_kind == KIND_FIRST;
      pkt_tlast_r      <= pkt_head_kind == KIND_CHECK;
      pkt_out_poison_r <= (pkt_head_kind == KIND_CHECK) & pkt_check_poison;
    end else if (pkt_tready) begin
      pkt_tvalid_r <= 1'b0;
      pkt_tuser_r  <= 1'b0;
      pkt_tlast_r  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pkt_fifo_pop) begin
      pkt_tdata_r <= pkt_out_word;
    end
  end

  assign pkt_tdata  = pkt_tdata_r;
  assign pkt_tuser  = pkt_tuser_r;
  assign pkt_tlast  = pkt_tlast_r;
  assign pkt_tvalid = pkt_tvalid_r;

  // Events
  wire pkt_last_accept = pkt_accept & pkt_tlast_r;
  reg  pkt_word_sent_r;
  reg  pkt_packet_sent_r;
  reg  pkt_poisoned_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_word_sent_r   <= 1'b0;
      pkt_packet_sent_r <= 1'b0;
      pkt_poisoned_r    <= 1'b0;
    end else begin
      pkt_word_sent_r   <= pkt_accept;
      pkt_packet_sent_r <= pkt_last_accept;
      pkt_poisoned_r    <= pkt_last_accept & pkt_out_poison_r;
    end
  end

  assign pkt_release = pkt_last_accept;
  assign pkt_word_sent = pkt_word_sent_r;
  assign pkt_packet_sent = pkt_packet_sent_r;
  assign pkt_poisoned_event = pkt_poisoned_r;
  assign pkt_corrected_event = pkt_send_fixed_r | pkt_walk_fixed_r;
  assign pkt_uncorrectable_event = pkt_uncorrectable_r;
  assign pkt_parity_event = pkt_parity_event_r;
  assign pkt_sending = pkt_active_r | pkt_s1_valid_r | pkt_s2_valid_r |
      (pkt_fifo_count_r != {FIFO_COUNT_W{1'b0}}) | pkt_tvalid_r;

endmodule
