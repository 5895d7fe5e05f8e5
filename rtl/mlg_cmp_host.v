// Register block of the compressor. Every APB access takes two cycles: the
// setup phase latches the address and the read word, and PREADY rises from a
// flip-flop for the access phase, at whose end a write is performed. The block
// holds the TMR configuration, the saturating counters with their events
// registered first, the interrupt causes and the output hold-off count.
module mlg_cmp_host #(
    parameter COD_FIX_W = 1
) (
    clk,
    rst_n,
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
    ing_tile_accepted,
    ing_drop_event,
    ing_busy,
    cod_parity_event,
    cod_tmr_fix,
    cod_busy,
    pck_overrun_event,
    pck_busy,
    pkt_word_sent,
    pkt_packet_sent,
    pkt_corrected_event,
    pkt_uncorrectable_event,
    pkt_poisoned_event,
    pkt_parity_event,
    pkt_tmr_fix,
    pkt_busy,
    pkt_seq_count,
    pkt_tvalid,
    pkt_tready,
    wrp_force,
    cfg_enable,
    cfg_channel_mask,
    cfg_apid,
    irq_error,
    irq_event
);

  `include "mlg_cmp_params.vh"
  `include "mlg_cmp_regs.vh"

  localparam DATA_W = 32;
  localparam WORD_ADDR_W = CMP_REG_ADDR_W - 2;
  localparam PKT_FIX_W = 16;
  localparam HOST_FIX_W = 9;
  localparam FIX_W = HOST_FIX_W + PKT_FIX_W + COD_FIX_W;
  localparam FIX_SUM_W = 7;
  localparam CNT_LOW_W = 16;
  localparam MASK_W = CMP_CHANNELS;
  localparam [MASK_W-1:0] MASK_RESET = 4'hF;
  localparam STRB_W = 4;
  localparam PROT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [CMP_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DATA_W-1:0] apb_pwdata;
  input wire [STRB_W-1:0] apb_pstrb;
  input wire [PROT_W-1:0] apb_pprot;
  output wire [DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  input wire ing_tile_accepted;
  input wire [CMP_DROP_KINDS-1:0] ing_drop_event;
  input wire ing_busy;
  input wire cod_parity_event;
  input wire [COD_FIX_W-1:0] cod_tmr_fix;
  input wire cod_busy;
  input wire pck_overrun_event;
  input wire pck_busy;
  input wire pkt_word_sent;
  input wire pkt_packet_sent;
  input wire pkt_corrected_event;
  input wire pkt_uncorrectable_event;
  input wire pkt_poisoned_event;
  input wire pkt_parity_event;
  input wire [PKT_FIX_W-1:0] pkt_tmr_fix;
  input wire pkt_busy;
  input wire [CMP_CHANNELS * CMP_SEQ_W-1:0] pkt_seq_count;
  input wire pkt_tvalid;
  input wire pkt_tready;
  input wire wrp_force;
  output wire cfg_enable;
  output wire [MASK_W-1:0] cfg_channel_mask;
  output wire [CMP_CHANNELS * CMP_APID_W-1:0] cfg_apid;
  output wire irq_error;
  output wire irq_event;

  // Counters, in register order from TILES_ACCEPTED, then the drop counters
  localparam CNT_TILES = 0;
  localparam CNT_PACKETS = 1;
  localparam CNT_WORDS = 2;
  localparam CNT_CORRECTED = 3;
  localparam CNT_UNCORRECTABLE = 4;
  localparam CNT_POISONED = 5;
  localparam CNT_PARITY = 6;
  localparam CNT_TMR_FIXES = 7;
  localparam CNT_OVERRUNS = 8;
  localparam CNT_HOLDOFFS = 9;
  localparam CNT_MAIN = 10;
  localparam CNT_DROP0 = CNT_MAIN;
  localparam NUM_COUNTERS = CNT_MAIN + CMP_DROP_KINDS;

  // Own TMR registers, in the order of their fix bits
  localparam FIX_CTRL = 0;
  localparam FIX_MASK = 1;
  localparam FIX_APID0 = 2;
  localparam FIX_HOLDOFF = 6;
  localparam FIX_ERR_ENABLE = 7;
  localparam FIX_EVT_ENABLE = 8;

  // Word addresses
  localparam [WORD_ADDR_W-1:0] WA_ID = CMP_REG_ID[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_CTRL = CMP_REG_CTRL[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_MASK = CMP_REG_CHANNEL_MASK[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_STATUS = CMP_REG_STATUS[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_APID0 = CMP_REG_APID0[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_HOLDOFF = CMP_REG_HOLDOFF_LIMIT[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ERR_STATUS = CMP_REG_IRQ_ERR_STATUS[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ERR_ENABLE = CMP_REG_IRQ_ERR_ENABLE[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_EVT_STATUS = CMP_REG_IRQ_EVT_STATUS[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_EVT_ENABLE = CMP_REG_IRQ_EVT_ENABLE[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_COUNTER0 = CMP_REG_TILES_ACCEPTED[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_DROP0 = CMP_REG_DROP0[CMP_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_SEQ0 = CMP_REG_SEQ_COUNT0[CMP_REG_ADDR_W-1:2];

  // APB phases
  reg                    hst_pready_r;
  reg  [WORD_ADDR_W-1:0] hst_addr_r;
  reg                    hst_aligned_r;
  reg  [     DATA_W-1:0] hst_prdata_r;
  wire                   hst_setup = apb_psel & ~hst_pready_r;
  wire                   hst_write = apb_psel & apb_penable & hst_pready_r & apb_pwrite;
  wire [WORD_ADDR_W-1:0] hst_word_addr = apb_paddr[CMP_REG_ADDR_W-1:2];
  wire                   hst_aligned = apb_paddr[1:0] == 2'b00;
  reg  [     DATA_W-1:0] hst_read_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_pready_r  <= 1'b0;
      hst_addr_r    <= {WORD_ADDR_W{1'b0}};
      hst_aligned_r <= 1'b0;
      hst_prdata_r  <= {DATA_W{1'b0}};
    end else begin
      hst_pready_r <= hst_setup;
      if (hst_setup) begin
        hst_addr_r    <= hst_word_addr;
        hst_aligned_r <= hst_aligned;
        hst_prdata_r  <= (hst_aligned & ~apb_pwrite) ? hst_read_word : {DATA_W{1'b0}};
      end
    end
  end

  // PSLVERR is a constant, because no write is refused
  assign apb_pready  = hst_pready_r;
  assign apb_prdata  = hst_prdata_r;
  assign apb_pslverr = 1'b0;

  // Write strobes of the access phase
  wire hst_write_ok = hst_write & hst_aligned_r;
  wire hst_wr_ctrl = hst_write_ok & (hst_addr_r == WA_CTRL);
  wire hst_wr_mask = hst_write_ok & (hst_addr_r == WA_MASK);
  wire hst_wr_holdoff = hst_write_ok & (hst_addr_r == WA_HOLDOFF);
  wire hst_wr_err_status = hst_write_ok & (hst_addr_r == WA_ERR_STATUS);
  wire hst_wr_err_enable = hst_write_ok & (hst_addr_r == WA_ERR_ENABLE);
  wire hst_wr_evt_status = hst_write_ok & (hst_addr_r == WA_EVT_STATUS);
  wire hst_wr_evt_enable = hst_write_ok & (hst_addr_r == WA_EVT_ENABLE);

  // Configuration
  wire [HOST_FIX_W-1:0] hst_fix;
  wire [CMP_HOLDOFF_W-1:0] hst_holdoff_limit;
  wire [CMP_ERR_CAUSES-1:0] hst_err_enable;
  wire [CMP_EVT_CAUSES-1:0] hst_evt_enable;

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_ctrl),
      .tmr_wr_data(apb_pwdata[0]),
      .tmr_q      (cfg_enable),
      .tmr_fix    (hst_fix[FIX_CTRL])
  );

  mlg_tmr_reg #(
      .WIDTH      (MASK_W),
      .RESET_VALUE(MASK_RESET)
  ) u_channel_mask (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_mask),
      .tmr_wr_data(apb_pwdata[MASK_W-1:0]),
      .tmr_q      (cfg_channel_mask),
      .tmr_fix    (hst_fix[FIX_MASK])
  );

  genvar channel;
  generate
    for (channel = 0; channel < CMP_CHANNELS; channel = channel + 1) begin : g_apid
      localparam [CMP_APID_W-1:0] APID_RESET = CMP_APID_RESET + channel;

      mlg_tmr_reg #(
          .WIDTH      (CMP_APID_W),
          .RESET_VALUE(APID_RESET)
      ) u_apid (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (hst_write_ok & (hst_addr_r == WA_APID0 + channel)),
          .tmr_wr_data(apb_pwdata[CMP_APID_W-1:0]),
          .tmr_q      (cfg_apid[channel*CMP_APID_W+:CMP_APID_W]),
          .tmr_fix    (hst_fix[FIX_APID0+channel])
      );
    end
  endgenerate

  mlg_tmr_reg #(
      .WIDTH      (CMP_HOLDOFF_W),
      .RESET_VALUE({CMP_HOLDOFF_W{1'b0}})
  ) u_holdoff_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_holdoff),
      .tmr_wr_data(apb_pwdata[CMP_HOLDOFF_W-1:0]),
      .tmr_q      (hst_holdoff_limit),
      .tmr_fix    (hst_fix[FIX_HOLDOFF])
  );

  mlg_tmr_reg #(
      .WIDTH      (CMP_ERR_CAUSES),
      .RESET_VALUE({CMP_ERR_CAUSES{1'b0}})
  ) u_err_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_err_enable),
      .tmr_wr_data(apb_pwdata[CMP_ERR_CAUSES-1:0]),
      .tmr_q      (hst_err_enable),
      .tmr_fix    (hst_fix[FIX_ERR_ENABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (CMP_EVT_CAUSES),
      .RESET_VALUE({CMP_EVT_CAUSES{1'b0}})
  ) u_evt_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (hst_wr_evt_enable),
      .tmr_wr_data(apb_pwdata[CMP_EVT_CAUSES-1:0]),
      .tmr_q      (hst_evt_enable),
      .tmr_fix    (hst_fix[FIX_EVT_ENABLE])
  );

  // Hold-off count. It holds while W_SAFE forces the handshakes and stays at
  // the limit once reached, so one hold-off raises one event.
  localparam [CMP_HOLDOFF_W-1:0] HOLDOFF_MAX = {CMP_HOLDOFF_W{1'b1}};
  reg [CMP_HOLDOFF_W-1:0] hst_holdoff_count_r;
  wire hst_stalled = pkt_tvalid & ~pkt_tready;
  wire hst_limit_on = hst_holdoff_limit != {CMP_HOLDOFF_W{1'b0}};
  wire hst_at_limit = hst_limit_on & (hst_holdoff_count_r == hst_holdoff_limit);
  wire                     hst_count_up = ~wrp_force & hst_stalled & ~hst_at_limit &
      (hst_holdoff_count_r != HOLDOFF_MAX);
  wire [CMP_HOLDOFF_W-1:0] hst_holdoff_next = hst_holdoff_count_r + 1'b1;
  wire hst_holdoff_hit = hst_count_up & hst_limit_on & (hst_holdoff_next == hst_holdoff_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_holdoff_count_r <= {CMP_HOLDOFF_W{1'b0}};
    end else if (!wrp_force) begin
      if (!hst_stalled) begin
        hst_holdoff_count_r <= {CMP_HOLDOFF_W{1'b0}};
      end else if (hst_count_up) begin
        hst_holdoff_count_r <= hst_holdoff_next;
      end
    end
  end

  // Events registered ahead of the counters
  wire [FIX_W-1:0] hst_all_fix = {cod_tmr_fix, pkt_tmr_fix, hst_fix};
  wire [FIX_SUM_W-1:0] hst_fix_sum;
  reg [FIX_SUM_W-1:0] hst_fix_sum_r;
  reg [NUM_COUNTERS-1:0] hst_event_r;
  reg hst_parity_both_r;
  wire [NUM_COUNTERS-1:0] hst_event;

  assign hst_event[CNT_TILES] = ing_tile_accepted;
  assign hst_event[CNT_PACKETS] = pkt_packet_sent;
  assign hst_event[CNT_WORDS] = pkt_word_sent;
  assign hst_event[CNT_CORRECTED] = pkt_corrected_event;
  assign hst_event[CNT_UNCORRECTABLE] = pkt_uncorrectable_event;
  assign hst_event[CNT_POISONED] = pkt_poisoned_event;
  assign hst_event[CNT_PARITY] = cod_parity_event | pkt_parity_event;
  assign hst_event[CNT_TMR_FIXES] = 1'b0;
  assign hst_event[CNT_OVERRUNS] = pck_overrun_event;
  assign hst_event[CNT_HOLDOFFS] = hst_holdoff_hit;
  assign hst_event[CNT_DROP0+:CMP_DROP_KINDS] = ing_drop_event;

  mlg_popcount #(
      .WIDTH  (FIX_W),
      .COUNT_W(FIX_SUM_W)
  ) u_fix_count (
      .pop_bits (hst_all_fix),
      .pop_count(hst_fix_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_event_r       <= {NUM_COUNTERS{1'b0}};
      hst_parity_both_r <= 1'b0;
      hst_fix_sum_r     <= {FIX_SUM_W{1'b0}};
    end else begin
      hst_event_r       <= hst_event;
      hst_parity_both_r <= cod_parity_event & pkt_parity_event;
      hst_fix_sum_r     <= hst_fix_sum;
    end
  end

  // Counters
  reg     [NUM_COUNTERS*FIX_SUM_W-1:0] hst_cnt_inc;
  wire    [   NUM_COUNTERS*DATA_W-1:0] hst_cnt_q;
  integer                              counter;

  always @(*) begin
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      hst_cnt_inc[counter*FIX_SUM_W+:FIX_SUM_W] = {{(FIX_SUM_W - 1) {1'b0}}, hst_event_r[counter]};
    end
    hst_cnt_inc[CNT_PARITY*FIX_SUM_W+:FIX_SUM_W] = {
      {(FIX_SUM_W - 2) {1'b0}}, hst_parity_both_r, hst_event_r[CNT_PARITY] & ~hst_parity_both_r
    };
    hst_cnt_inc[CNT_TMR_FIXES*FIX_SUM_W+:FIX_SUM_W] = hst_fix_sum_r;
  end

  mlg_sat_counters #(
      .COUNT(NUM_COUNTERS),
      .INC_W(FIX_SUM_W),
      .CNT_W(DATA_W),
      .LOW_W(CNT_LOW_W)
  ) u_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_cnt_inc),
      .cnt_q  (hst_cnt_q)
  );

  // Causes, set in the cycle after their event. A new event wins over a clear
  // in the same cycle.
  wire [CMP_ERR_CAUSES-1:0] hst_err_set;
  wire [CMP_EVT_CAUSES-1:0] hst_evt_set;
  reg  [CMP_ERR_CAUSES-1:0] hst_err_status_r;
  reg  [CMP_EVT_CAUSES-1:0] hst_evt_status_r;
  reg                       hst_irq_error_r;
  reg                       hst_irq_event_r;

  assign hst_err_set[CMP_ERR_MALFORMED] = |ing_drop_event[CMP_DROP_DISABLED-1:0];
  assign hst_err_set[CMP_ERR_CORRECTED] = pkt_corrected_event;
  assign hst_err_set[CMP_ERR_UNCORRECTABLE] = pkt_uncorrectable_event;
  assign hst_err_set[CMP_ERR_PARITY] = cod_parity_event | pkt_parity_event;
  assign hst_err_set[CMP_ERR_TMR] = |hst_all_fix;
  assign hst_err_set[CMP_ERR_POISONED] = pkt_poisoned_event;
  assign hst_err_set[CMP_ERR_OVERRUN] = pck_overrun_event;
  assign hst_evt_set[CMP_EVT_HOLDOFF] = hst_holdoff_hit;
  assign hst_evt_set[CMP_EVT_PACKET] = pkt_packet_sent;

  wire [CMP_ERR_CAUSES-1:0] hst_err_clear = {CMP_ERR_CAUSES{hst_wr_err_status}} &
      apb_pwdata[CMP_ERR_CAUSES-1:0];
  wire [CMP_EVT_CAUSES-1:0] hst_evt_clear = {CMP_EVT_CAUSES{hst_wr_evt_status}} &
      apb_pwdata[CMP_EVT_CAUSES-1:0];
  wire [CMP_ERR_CAUSES-1:0] hst_err_status_d = (hst_err_status_r & ~hst_err_clear) | hst_err_set;
  wire [CMP_EVT_CAUSES-1:0] hst_evt_status_d = (hst_evt_status_r & ~hst_evt_clear) | hst_evt_set;
  wire [CMP_ERR_CAUSES-1:0] hst_err_enable_d = hst_wr_err_enable ?
      apb_pwdata[CMP_ERR_CAUSES-1:0] : hst_err_enable;
  wire [CMP_EVT_CAUSES-1:0] hst_evt_enable_d = hst_wr_evt_enable ?
      apb_pwdata[CMP_EVT_CAUSES-1:0] : hst_evt_enable;

  // The interrupts follow the status and enable values they will hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_err_status_r <= {CMP_ERR_CAUSES{1'b0}};
      hst_evt_status_r <= {CMP_EVT_CAUSES{1'b0}};
      hst_irq_error_r  <= 1'b0;
      hst_irq_event_r  <= 1'b0;
    end else begin
      hst_err_status_r <= hst_err_status_d;
      hst_evt_status_r <= hst_evt_status_d;
      hst_irq_error_r  <= |(hst_err_status_d & hst_err_enable_d);
      hst_irq_event_r  <= |(hst_evt_status_d & hst_evt_enable_d);
    end
  end

  assign irq_error = hst_irq_error_r;
  assign irq_event = hst_irq_event_r;

  // Read word of the setup phase
  wire hst_idle = ~(ing_busy | cod_busy | pck_busy | pkt_busy);
  integer index;

  always @(*) begin
    hst_read_word = {DATA_W{1'b0}};
    case (hst_word_addr)
      WA_ID: hst_read_word = CMP_ID_VALUE;
      WA_CTRL: hst_read_word[0] = cfg_enable;
      WA_MASK: hst_read_word[MASK_W-1:0] = cfg_channel_mask;
      WA_STATUS: hst_read_word[1:0] = {hst_idle, cfg_enable};
      WA_HOLDOFF: hst_read_word[CMP_HOLDOFF_W-1:0] = hst_holdoff_limit;
      WA_ERR_STATUS: hst_read_word[CMP_ERR_CAUSES-1:0] = hst_err_status_r;
      WA_ERR_ENABLE: hst_read_word[CMP_ERR_CAUSES-1:0] = hst_err_enable;
      WA_EVT_STATUS: hst_read_word[CMP_EVT_CAUSES-1:0] = hst_evt_status_r;
      WA_EVT_ENABLE: hst_read_word[CMP_EVT_CAUSES-1:0] = hst_evt_enable;
      default: hst_read_word = {DATA_W{1'b0}};
    endcase
    for (index = 0; index < CMP_CHANNELS; index = index + 1) begin
      if (hst_word_addr == WA_APID0 + index[WORD_ADDR_W-1:0]) begin
        hst_read_word[CMP_APID_W-1:0] = cfg_apid[index*CMP_APID_W+:CMP_APID_W];
      end
      if (hst_word_addr == WA_SEQ0 + index[WORD_ADDR_W-1:0]) begin
        hst_read_word[CMP_SEQ_W-1:0] = pkt_seq_count[index*CMP_SEQ_W+:CMP_SEQ_W];
      end
    end
    for (index = 0; index < CNT_MAIN; index = index + 1) begin
      if (hst_word_addr == WA_COUNTER0 + index[WORD_ADDR_W-1:0]) begin
        hst_read_word = hst_cnt_q[index*DATA_W+:DATA_W];
      end
    end
    for (index = 0; index < CMP_DROP_KINDS; index = index + 1) begin
      if (hst_word_addr == WA_DROP0 + index[WORD_ADDR_W-1:0]) begin
        hst_read_word = hst_cnt_q[(CNT_DROP0+index)*DATA_W+:DATA_W];
      end
    end
  end

endmodule
