// Register block of the router. Every APB access takes two cycles: the edge
// that ends the setup phase registers the read word, the refusal and PREADY,
// and a write that is not refused lands at the edge that ends the access
// phase. The configuration lives in mlg_rtr_host_regs, and this block keeps
// the counters, the TMR fix sum and the interrupt causes.
module mlg_rtr_host #(
    parameter RTR_INPUTS      = 4,
    parameter RTR_OUTPUTS     = 2,
    parameter RTR_RING_ADDR_W = 9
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
    que_empty,
    out_closed,
    ing_count_packet,
    ing_count_words,
    ing_drop,
    que_flushed,
    que_flushed_write,
    que_uncorrectable,
    wlk_corrected,
    out_count_packet,
    out_count_word,
    out_count_poisoned,
    out_count_flush,
    out_count_flushed,
    ing_tmr_fixes,
    que_tmr_fixes,
    sch_tmr_fixes,
    out_tmr_fixes,
    core_tmr_fix,
    cfg_in_enable,
    cfg_out_enable,
    cfg_max_words,
    cfg_holdoff,
    cfg_default_route,
    cfg_quantum,
    cfg_route_valid,
    cfg_route_apid,
    cfg_route_mask,
    cfg_route_inputs,
    cfg_route_dest,
    irq_error,
    irq_event
);

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = RTR_INPUTS;
  localparam OUT = RTR_OUTPUTS;
  localparam DATA_W = 32;
  localparam STRB_W = 4;
  localparam PROT_W = 3;
  localparam WORD_ADDR_W = RTR_REG_ADDR_W - 2;
  localparam DEST_W = RTR_MAX_OUTPUTS;
  localparam PERMIT_W = RTR_MAX_INPUTS;
  localparam UNIT_FIX_W = 8;
  localparam PAIR_COUNT_W = 2;
  localparam CNT_LOW_W = 16;

  // Own TMR registers: those of mlg_rtr_host_regs
  localparam REGS_FIX_W = 5 + IN + OUT + IN * OUT + 2 * RTR_ROUTES;
  localparam REGS_FIX_SUM_W = 6;

  // Fix sums: per input ingest and queue, per output scheduler and output,
  // then the total
  localparam INPUT_FIX_SUM_W = UNIT_FIX_W + 1;
  localparam OUTPUT_FIX_SUM_W = UNIT_FIX_W + 1;
  localparam FIX_TOTAL_W = 13;

  // Counters of one input, one output and the global ones, in register order
  localparam IN_COUNTERS = RTR_IN_COUNTERS;
  localparam IN_INC_W = RTR_LENGTH_W;
  localparam OUT_COUNTERS = RTR_OUT_COUNTERS;
  localparam OUT_INC_W = 4;
  localparam CNT_CORRECTED = 0;
  localparam CNT_UNCORRECTABLE = 1;
  localparam CNT_TMR_FIXES = 2;
  localparam GLOBAL_COUNTERS = 3;
  localparam GLOBAL_INC_W = FIX_TOTAL_W;
  localparam ERROR_SUM_W = 4;

  // Register regions by address bits 11:8, and counter fields
  localparam REGION_W = 4;
  localparam [REGION_W-1:0] REGION_IN_COUNTERS = RTR_REG_INPUT_COUNTERS0[RTR_REG_ADDR_W-1:8];
  localparam [REGION_W-1:0] REGION_OUT_COUNTERS = RTR_REG_OUTPUT_COUNTERS0[RTR_REG_ADDR_W-1:8];
  localparam COUNTER_INDEX_W = 4;
  localparam OUT_COUNTER_INDEX_W = 3;

  // Word addresses
  localparam [WORD_ADDR_W-1:0] WA_ID = RTR_REG_ID[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_STATUS = RTR_REG_STATUS[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_BUILD = RTR_REG_BUILD[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ERR_STATUS = RTR_REG_IRQ_ERR_STATUS[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_EVT_STATUS = RTR_REG_IRQ_EVT_STATUS[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ERR_ENABLE = RTR_REG_IRQ_ERR_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_EVT_ENABLE = RTR_REG_IRQ_EVT_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_CORRECTED = RTR_REG_CORRECTED[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_UNCORRECTABLE = RTR_REG_UNCORRECTABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_TMR_FIXES = RTR_REG_TMR_FIXES[RTR_REG_ADDR_W-1:2];

  // Build identification
  localparam [3:0] BUILD_INPUTS = IN[3:0];
  localparam [3:0] BUILD_OUTPUTS = OUT[3:0];
  localparam [3:0] BUILD_RING_ADDR_W = RTR_RING_ADDR_W[3:0];

  input wire clk;
  input wire rst_n;

  // APB4
  input wire [RTR_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DATA_W-1:0] apb_pwdata;
  input wire [STRB_W-1:0] apb_pstrb;
  input wire [PROT_W-1:0] apb_pprot;
  output wire [DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // Status
  input wire [IN-1:0] que_empty;
  input wire [OUT-1:0] out_closed;

  // Counts from the units
  input wire [IN-1:0] ing_count_packet;
  input wire [IN*RTR_LENGTH_W-1:0] ing_count_words;
  input wire [IN*RTR_DROP_KINDS-1:0] ing_drop;
  input wire [IN*OUT-1:0] que_flushed;
  input wire [IN*OUT-1:0] que_flushed_write;
  input wire [IN*PAIR_COUNT_W-1:0] que_uncorrectable;
  input wire [IN*PAIR_COUNT_W-1:0] wlk_corrected;
  input wire [OUT-1:0] out_count_packet;
  input wire [OUT-1:0] out_count_word;
  input wire [OUT-1:0] out_count_poisoned;
  input wire [OUT-1:0] out_count_flush;
  input wire [OUT*PAIR_COUNT_W-1:0] out_count_flushed;
  input wire [IN*UNIT_FIX_W-1:0] ing_tmr_fixes;
  input wire [IN*UNIT_FIX_W-1:0] que_tmr_fixes;
  input wire [OUT*UNIT_FIX_W-1:0] sch_tmr_fixes;
  input wire [OUT*UNIT_FIX_W-1:0] out_tmr_fixes;
  input wire core_tmr_fix;

  // Configuration
  output wire [IN-1:0] cfg_in_enable;
  output wire [OUT-1:0] cfg_out_enable;
  output wire [IN*RTR_LENGTH_W-1:0] cfg_max_words;
  output wire [OUT*RTR_HOLDOFF_W-1:0] cfg_holdoff;
  output wire [IN*DEST_W-1:0] cfg_default_route;
  output wire [OUT*IN*RTR_QUANTUM_W-1:0] cfg_quantum;
  output wire [RTR_ROUTES-1:0] cfg_route_valid;
  output wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_apid;
  output wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_mask;
  output wire [RTR_ROUTES*PERMIT_W-1:0] cfg_route_inputs;
  output wire [RTR_ROUTES*DEST_W-1:0] cfg_route_dest;
  output wire irq_error;
  output wire irq_event;

  genvar input_index;

  // APB phases
  reg                    hst_pready_r;
  reg                    hst_pslverr_r;
  reg  [WORD_ADDR_W-1:0] hst_addr_r;
  reg                    hst_aligned_r;
  reg  [     DATA_W-1:0] hst_prdata_r;
  reg  [     DATA_W-1:0] hst_read_word;

  wire                   hst_setup = apb_psel & ~hst_pready_r;
  wire                   hst_access = apb_psel & apb_penable & hst_pready_r;
  wire                   hst_aligned = apb_paddr[1:0] == 2'b00;
  wire [WORD_ADDR_W-1:0] hst_word_addr = apb_paddr[RTR_REG_ADDR_W-1:2];
  wire                   hst_regs_refuse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_pready_r  <= 1'b0;
      hst_pslverr_r <= 1'b0;
      hst_addr_r    <= {WORD_ADDR_W{1'b0}};
      hst_aligned_r <= 1'b0;
      hst_prdata_r  <= {DATA_W{1'b0}};
    end else begin
      hst_pready_r  <= hst_setup;
      hst_pslverr_r <= hst_setup & apb_pwrite & hst_aligned & hst_regs_refuse;
      if (hst_setup) begin
        hst_addr_r    <= hst_word_addr;
        hst_aligned_r <= hst_aligned;
        hst_prdata_r  <= (hst_aligned & ~apb_pwrite) ? hst_read_word : {DATA_W{1'b0}};
      end
    end
  end

  assign apb_pready  = hst_pready_r;
  assign apb_pslverr = hst_pslverr_r;
  assign apb_prdata  = hst_prdata_r;

  // A write lands at the end of its access phase unless it was refused
  wire hst_write_ok = hst_access & apb_pwrite & hst_aligned_r & ~hst_pslverr_r;
  wire hst_wr_err_status = hst_write_ok & (hst_addr_r == WA_ERR_STATUS);
  wire hst_wr_evt_status = hst_write_ok & (hst_addr_r == WA_EVT_STATUS);

  // Configuration registers
  wire [REGS_FIX_W-1:0] hst_regs_fix;
  wire [DATA_W-1:0] hst_regs_word;
  wire [RTR_ERR_CAUSES-1:0] hst_err_enable;
  wire [OUT-1:0] hst_evt_enable;

  mlg_rtr_host_regs #(
      .RTR_INPUTS     (RTR_INPUTS),
      .RTR_OUTPUTS    (RTR_OUTPUTS),
      .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_addr        (hst_word_addr),
      .regs_wr_data     (apb_pwdata),
      .regs_wr_en       (hst_write_ok),
      .regs_wr_addr     (hst_addr_r),
      .que_empty        (que_empty),
      .regs_refuse      (hst_regs_refuse),
      .regs_rd_word     (hst_regs_word),
      .cfg_in_enable    (cfg_in_enable),
      .cfg_out_enable   (cfg_out_enable),
      .cfg_max_words    (cfg_max_words),
      .cfg_holdoff      (cfg_holdoff),
      .cfg_default_route(cfg_default_route),
      .cfg_quantum      (cfg_quantum),
      .cfg_route_valid  (cfg_route_valid),
      .cfg_route_apid   (cfg_route_apid),
      .cfg_route_mask   (cfg_route_mask),
      .cfg_route_inputs (cfg_route_inputs),
      .cfg_route_dest   (cfg_route_dest),
      .regs_err_enable  (hst_err_enable),
      .regs_evt_enable  (hst_evt_enable),
      .regs_fix         (hst_regs_fix)
  );

  // TMR fixes: partial sums registered, then the total into the counter
  wire [REGS_FIX_SUM_W-1:0] hst_regs_fix_count;
  reg [REGS_FIX_SUM_W-1:0] hst_regs_fix_count_r;
  reg [IN*INPUT_FIX_SUM_W-1:0] hst_input_fix_r;
  reg [OUT*OUTPUT_FIX_SUM_W-1:0] hst_output_fix_r;
  reg [FIX_TOTAL_W-1:0] hst_fix_total;
  integer fix_index;

  mlg_popcount #(
      .WIDTH  (REGS_FIX_W + 1),
      .COUNT_W(REGS_FIX_SUM_W)
  ) u_regs_fix_count (
      .pop_bits ({core_tmr_fix, hst_regs_fix}),
      .pop_count(hst_regs_fix_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_regs_fix_count_r <= {REGS_FIX_SUM_W{1'b0}};
      hst_input_fix_r      <= {(IN * INPUT_FIX_SUM_W) {1'b0}};
      hst_output_fix_r     <= {(OUT * OUTPUT_FIX_SUM_W) {1'b0}};
    end else begin
      hst_regs_fix_count_r <= hst_regs_fix_count;
      for (fix_index = 0; fix_index < IN; fix_index = fix_index + 1) begin
        hst_input_fix_r[fix_index*INPUT_FIX_SUM_W+:INPUT_FIX_SUM_W] <=
            {1'b0, ing_tmr_fixes[fix_index*UNIT_FIX_W+:UNIT_FIX_W]} +
            {1'b0, que_tmr_fixes[fix_index*UNIT_FIX_W+:UNIT_FIX_W]};
      end
      for (fix_index = 0; fix_index < OUT; fix_index = fix_index + 1) begin
        hst_output_fix_r[fix_index*OUTPUT_FIX_SUM_W+:OUTPUT_FIX_SUM_W] <=
            {1'b0, sch_tmr_fixes[fix_index*UNIT_FIX_W+:UNIT_FIX_W]} +
            {1'b0, out_tmr_fixes[fix_index*UNIT_FIX_W+:UNIT_FIX_W]};
      end
    end
  end

  always @(*) begin
    hst_fix_total = {{(FIX_TOTAL_W - REGS_FIX_SUM_W) {1'b0}}, hst_regs_fix_count_r};
    for (fix_index = 0; fix_index < IN; fix_index = fix_index + 1) begin
      hst_fix_total = hst_fix_total + {
        {(FIX_TOTAL_W - INPUT_FIX_SUM_W) {1'b0}},
        hst_input_fix_r[fix_index*INPUT_FIX_SUM_W+:INPUT_FIX_SUM_W]
      };
    end
    for (fix_index = 0; fix_index < OUT; fix_index = fix_index + 1) begin
      hst_fix_total = hst_fix_total + {
        {(FIX_TOTAL_W - OUTPUT_FIX_SUM_W) {1'b0}},
        hst_output_fix_r[fix_index*OUTPUT_FIX_SUM_W+:OUTPUT_FIX_SUM_W]
      };
    end
  end

  // Input counters: increments registered, in register order
  integer unit;
  reg [IN*IN_COUNTERS*IN_INC_W-1:0] hst_in_inc_r;
  wire [IN*IN_COUNTERS*DATA_W-1:0] hst_in_cnt_q;
  integer counter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_in_inc_r <= {(IN * IN_COUNTERS * IN_INC_W) {1'b0}};
    end else begin
      for (unit = 0; unit < IN; unit = unit + 1) begin
        hst_in_inc_r[(unit*IN_COUNTERS+RTR_IN_COUNT_PACKETS)*IN_INC_W+:IN_INC_W] <= {
          {(IN_INC_W - 1) {1'b0}}, ing_count_packet[unit]
        };
        hst_in_inc_r[(unit*IN_COUNTERS+RTR_IN_COUNT_WORDS)*IN_INC_W+:IN_INC_W] <=
            ing_count_words[unit*RTR_LENGTH_W+:RTR_LENGTH_W];
        for (counter = 0; counter < RTR_DROP_KINDS; counter = counter + 1) begin
          hst_in_inc_r[(unit*IN_COUNTERS+RTR_IN_COUNT_DROP0+counter)*IN_INC_W+:IN_INC_W] <= {
            {(IN_INC_W - 1) {1'b0}}, ing_drop[unit*RTR_DROP_KINDS+counter]
          };
        end
      end
    end
  end

  mlg_sat_counters #(
      .COUNT(IN * IN_COUNTERS),
      .INC_W(IN_INC_W),
      .CNT_W(DATA_W),
      .LOW_W(CNT_LOW_W)
  ) u_in_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_in_inc_r),
      .cnt_q  (hst_in_cnt_q)
  );

  // Output counters. FLUSHED adds the output's own abandoned packets, the
  // entries that each queue's close sweep released for it and the entries
  // written while it was closed.
  localparam [OUT_INC_W-1:0] ONE = 1;
  reg [OUT*OUT_COUNTERS*OUT_INC_W-1:0] hst_out_inc;
  reg [OUT*OUT_COUNTERS*OUT_INC_W-1:0] hst_out_inc_r;
  reg [OUT_INC_W-1:0] hst_flushed_sum;
  wire [OUT*OUT_COUNTERS*DATA_W-1:0] hst_out_cnt_q;

  always @(*) begin
    hst_out_inc = {(OUT * OUT_COUNTERS * OUT_INC_W) {1'b0}};
    for (unit = 0; unit < OUT; unit = unit + 1) begin
      hst_flushed_sum = {2'b00, out_count_flushed[unit*PAIR_COUNT_W+:PAIR_COUNT_W]};
      for (counter = 0; counter < IN; counter = counter + 1) begin
        hst_flushed_sum = hst_flushed_sum + (que_flushed[counter*OUT+unit] ? ONE : 0) +
            (que_flushed_write[counter*OUT+unit] ? ONE : 0);
      end
      hst_out_inc[(unit*OUT_COUNTERS+RTR_OUT_COUNT_PACKETS)*OUT_INC_W+:OUT_INC_W] =
          out_count_packet[unit] ? ONE : 0;
      hst_out_inc[(unit*OUT_COUNTERS+RTR_OUT_COUNT_WORDS)*OUT_INC_W+:OUT_INC_W] =
          out_count_word[unit] ? ONE : 0;
      hst_out_inc[(unit*OUT_COUNTERS+RTR_OUT_COUNT_FLUSHED)*OUT_INC_W+:OUT_INC_W] = hst_flushed_sum;
      hst_out_inc[(unit*OUT_COUNTERS+RTR_OUT_COUNT_POISONED)*OUT_INC_W+:OUT_INC_W] =
          out_count_poisoned[unit] ? ONE : 0;
      hst_out_inc[(unit*OUT_COUNTERS+RTR_OUT_COUNT_FLUSHES)*OUT_INC_W+:OUT_INC_W] =
          out_count_flush[unit] ? ONE : 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_out_inc_r <= {(OUT * OUT_COUNTERS * OUT_INC_W) {1'b0}};
    end else begin
      hst_out_inc_r <= hst_out_inc;
    end
  end

  mlg_sat_counters #(
      .COUNT(OUT * OUT_COUNTERS),
      .INC_W(OUT_INC_W),
      .CNT_W(DATA_W),
      .LOW_W(CNT_LOW_W)
  ) u_out_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_out_inc_r),
      .cnt_q  (hst_out_cnt_q)
  );

  // Global counters
  reg [ERROR_SUM_W-1:0] hst_corrected_sum;
  reg [ERROR_SUM_W-1:0] hst_uncorrectable_sum;
  reg [ERROR_SUM_W-1:0] hst_corrected_r;
  reg [ERROR_SUM_W-1:0] hst_uncorrectable_r;
  wire [GLOBAL_COUNTERS*GLOBAL_INC_W-1:0] hst_global_inc;
  wire [GLOBAL_COUNTERS*DATA_W-1:0] hst_global_cnt_q;

  always @(*) begin
    hst_corrected_sum = {ERROR_SUM_W{1'b0}};
    hst_uncorrectable_sum = {ERROR_SUM_W{1'b0}};
    for (unit = 0; unit < IN; unit = unit + 1) begin
      hst_corrected_sum = hst_corrected_sum +
          {2'b00, wlk_corrected[unit*PAIR_COUNT_W+:PAIR_COUNT_W]};
      hst_uncorrectable_sum = hst_uncorrectable_sum +
          {2'b00, que_uncorrectable[unit*PAIR_COUNT_W+:PAIR_COUNT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_corrected_r     <= {ERROR_SUM_W{1'b0}};
      hst_uncorrectable_r <= {ERROR_SUM_W{1'b0}};
    end else begin
      hst_corrected_r     <= hst_corrected_sum;
      hst_uncorrectable_r <= hst_uncorrectable_sum;
    end
  end

  assign hst_global_inc[CNT_CORRECTED*GLOBAL_INC_W+:GLOBAL_INC_W] = {
    {(GLOBAL_INC_W - ERROR_SUM_W) {1'b0}}, hst_corrected_r
  };
  assign hst_global_inc[CNT_UNCORRECTABLE*GLOBAL_INC_W+:GLOBAL_INC_W] = {
    {(GLOBAL_INC_W - ERROR_SUM_W) {1'b0}}, hst_uncorrectable_r
  };
  assign hst_global_inc[CNT_TMR_FIXES*GLOBAL_INC_W+:GLOBAL_INC_W] = hst_fix_total;

  mlg_sat_counters #(
      .COUNT(GLOBAL_COUNTERS),
      .INC_W(GLOBAL_INC_W),
      .CNT_W(DATA_W),
      .LOW_W(CNT_LOW_W)
  ) u_global_counters (
      .clk    (clk),
      .rst_n  (rst_n),
      .cnt_inc(hst_global_inc),
      .cnt_q  (hst_global_cnt_q)
  );

  // Causes, set at the edge after their event. A new event wins over a
  // clear at the same edge.
  wire [RTR_ERR_CAUSES-1:0] hst_err_set;
  wire [OUT-1:0] hst_evt_set = out_count_flush;
  wire [IN-1:0] hst_malformed;
  wire [IN-1:0] hst_unrouted;
  reg [RTR_ERR_CAUSES-1:0] hst_err_status_r;
  reg [OUT-1:0] hst_evt_status_r;
  reg hst_irq_error_r;
  reg hst_irq_event_r;

  generate
    for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_input_causes
      wire [RTR_DROP_KINDS-1:0] hst_drop = ing_drop[input_index*RTR_DROP_KINDS+:RTR_DROP_KINDS];

      assign hst_malformed[input_index] = |hst_drop[RTR_DROP_MISSING_LAST:RTR_DROP_NO_START];
      assign hst_unrouted[input_index] = hst_drop[RTR_DROP_UNROUTED] | hst_drop[RTR_DROP_UNPERMITTED];
    end
  endgenerate

  assign hst_err_set[RTR_ERR_MALFORMED] = |hst_malformed;
  assign hst_err_set[RTR_ERR_UNROUTED] = |hst_unrouted;
  assign hst_err_set[RTR_ERR_CORRECTED] = |wlk_corrected;
  assign hst_err_set[RTR_ERR_UNCORRECTABLE] = |que_uncorrectable;
  assign hst_err_set[RTR_ERR_TMR] = core_tmr_fix | (|hst_regs_fix) | (|ing_tmr_fixes) |
      (|que_tmr_fixes) | (|sch_tmr_fixes) | (|out_tmr_fixes);
  assign hst_err_set[RTR_ERR_POISONED] = |out_count_poisoned;

  wire [RTR_ERR_CAUSES-1:0] hst_err_clear = {RTR_ERR_CAUSES{hst_wr_err_status}} &
      apb_pwdata[RTR_ERR_CAUSES-1:0];
  wire [OUT-1:0] hst_evt_clear = {OUT{hst_wr_evt_status}} & apb_pwdata[OUT-1:0];
  wire [RTR_ERR_CAUSES-1:0] hst_err_status_d = (hst_err_status_r & ~hst_err_clear) | hst_err_set;
  wire [OUT-1:0] hst_evt_status_d = (hst_evt_status_r & ~hst_evt_clear) | hst_evt_set;

  // The interrupts follow the status and enable values they will hold
  wire hst_wr_err_enable = hst_write_ok & (hst_addr_r == WA_ERR_ENABLE);
  wire hst_wr_evt_enable = hst_write_ok & (hst_addr_r == WA_EVT_ENABLE);
  wire [RTR_ERR_CAUSES-1:0] hst_err_enable_d = hst_wr_err_enable ?
      apb_pwdata[RTR_ERR_CAUSES-1:0] : hst_err_enable;
  wire [OUT-1:0] hst_evt_enable_d = hst_wr_evt_enable ? apb_pwdata[OUT-1:0] : hst_evt_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_err_status_r <= {RTR_ERR_CAUSES{1'b0}};
      hst_evt_status_r <= {OUT{1'b0}};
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
  wire [REGION_W-1:0] hst_region = apb_paddr[RTR_REG_ADDR_W-1:8];
  wire [1:0] hst_counter_input = apb_paddr[7:6];
  wire [COUNTER_INDEX_W-1:0] hst_counter_index = apb_paddr[5:2];
  wire [OUT_COUNTER_INDEX_W-1:0] hst_counter_output = apb_paddr[7:5];
  wire [OUT_COUNTER_INDEX_W-1:0] hst_out_counter_index = apb_paddr[4:2];
  wire hst_in_counter_hit = (hst_region == REGION_IN_COUNTERS) &
      ({2'b00, hst_counter_input} < BUILD_INPUTS) & (hst_counter_index < IN_COUNTERS);
  wire hst_out_counter_hit = (hst_region == REGION_OUT_COUNTERS) &
      ({1'b0, hst_counter_output} < BUILD_OUTPUTS) & (hst_out_counter_index < OUT_COUNTERS);
  reg [DATA_W-1:0] hst_in_counter_word;
  reg [DATA_W-1:0] hst_out_counter_word;
  reg [DATA_W-1:0] hst_global_word;

  always @(*) begin
    hst_in_counter_word  = {DATA_W{1'b0}};
    hst_out_counter_word = {DATA_W{1'b0}};
    for (unit = 0; unit < IN; unit = unit + 1) begin
      for (counter = 0; counter < IN_COUNTERS; counter = counter + 1) begin
        if (hst_counter_input == unit[1:0] && hst_counter_index == counter[COUNTER_INDEX_W-1:0]) begin
          hst_in_counter_word = hst_in_cnt_q[(unit*IN_COUNTERS+counter)*DATA_W+:DATA_W];
        end
      end
    end
    for (unit = 0; unit < OUT; unit = unit + 1) begin
      for (counter = 0; counter < OUT_COUNTERS; counter = counter + 1) begin
        if (hst_counter_output == unit[OUT_COUNTER_INDEX_W-1:0] &&
            hst_out_counter_index == counter[OUT_COUNTER_INDEX_W-1:0]) begin
          hst_out_counter_word = hst_out_cnt_q[(unit*OUT_COUNTERS+counter)*DATA_W+:DATA_W];
        end
      end
    end
  end

  always @(*) begin
    hst_global_word = {DATA_W{1'b0}};
    case (hst_word_addr)
      WA_ID: hst_global_word = RTR_ID_VALUE;
      WA_STATUS: begin
        hst_global_word[RTR_STATUS_EMPTY_LSB+:IN]   = que_empty;
        hst_global_word[RTR_STATUS_CLOSED_LSB+:OUT] = out_closed;
      end
      WA_BUILD: begin
        hst_global_word[RTR_BUILD_INPUTS_LSB+:4] = BUILD_INPUTS;
        hst_global_word[RTR_BUILD_OUTPUTS_LSB+:4] = BUILD_OUTPUTS;
        hst_global_word[RTR_BUILD_RING_ADDR_LSB+:4] = BUILD_RING_ADDR_W;
      end
      WA_ERR_STATUS: hst_global_word[RTR_ERR_CAUSES-1:0] = hst_err_status_r;
      WA_EVT_STATUS: hst_global_word[OUT-1:0] = hst_evt_status_r;
      WA_CORRECTED: hst_global_word = hst_global_cnt_q[CNT_CORRECTED*DATA_W+:DATA_W];
      WA_UNCORRECTABLE: hst_global_word = hst_global_cnt_q[CNT_UNCORRECTABLE*DATA_W+:DATA_W];
      WA_TMR_FIXES: hst_global_word = hst_global_cnt_q[CNT_TMR_FIXES*DATA_W+:DATA_W];
      default: hst_global_word = {DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    hst_read_word = hst_global_word | hst_regs_word;
    if (hst_in_counter_hit) begin
      hst_read_word = hst_in_counter_word;
    end
    if (hst_out_counter_hit) begin
      hst_read_word = hst_out_counter_word;
    end
  end

endmodule
