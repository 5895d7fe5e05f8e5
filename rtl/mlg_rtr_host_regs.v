// Configuration registers of the router, each a TMR register. We check a
// write in its setup phase against the stored values and the queue state,
// and mlg_rtr_host registers the verdict as PSLVERR. Fields of inputs and
// outputs that the build lacks are not stored, so they read as zero and
// drop writes.
module mlg_rtr_host_regs #(
    parameter RTR_INPUTS      = 4,
    parameter RTR_OUTPUTS     = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    regs_addr,
    regs_wr_data,
    regs_wr_en,
    regs_wr_addr,
    que_empty,
    regs_refuse,
    regs_rd_word,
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
    regs_err_enable,
    regs_evt_enable,
    regs_fix
);

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = RTR_INPUTS;
  localparam OUT = RTR_OUTPUTS;
  localparam DATA_W = 32;
  localparam WORD_ADDR_W = RTR_REG_ADDR_W - 2;
  localparam DEST_W = RTR_MAX_OUTPUTS;
  localparam PERMIT_W = RTR_MAX_INPUTS;
  localparam MATCH_W = 1 + 2 * RTR_APID_W;
  localparam ROUTE_W = IN + OUT;

  // Own TMR registers, in the order of their fix bits
  localparam FIX_IN_ENABLE = 0;
  localparam FIX_OUT_ENABLE = 1;
  localparam FIX_DEFAULT_ROUTE = 2;
  localparam FIX_ERR_ENABLE = 3;
  localparam FIX_EVT_ENABLE = 4;
  localparam FIX_MAX_WORDS0 = 5;
  localparam FIX_HOLDOFF0 = FIX_MAX_WORDS0 + IN;
  localparam FIX_QUANTUM0 = FIX_HOLDOFF0 + OUT;
  localparam FIX_MATCH0 = FIX_QUANTUM0 + IN * OUT;
  localparam FIX_ROUTE0 = FIX_MATCH0 + RTR_ROUTES;
  localparam FIX_W = FIX_ROUTE0 + RTR_ROUTES;

  // Limits. MAX_WORDS is capped at 256 and at half the ring's packet words.
  localparam RING_WORDS = 1 << RTR_RING_ADDR_W;
  localparam MAX_WORDS_LIMIT = (RING_WORDS < RTR_MAX_WORDS_CAP) ? RING_WORDS : RTR_MAX_WORDS_CAP;
  localparam [RTR_LENGTH_W-1:0] MAX_WORDS_RESET = MAX_WORDS_LIMIT;
  localparam [RTR_LENGTH_W-1:0] MAX_WORDS_HIGH = MAX_WORDS_LIMIT;
  localparam [RTR_LENGTH_W-1:0] MAX_WORDS_LOW = RTR_MIN_WORDS;
  localparam [RTR_QUANTUM_W-1:0] QUANTUM_RESET = RTR_QUANTUM_RESET;

  // Word addresses
  localparam [WORD_ADDR_W-1:0] WA_IN_ENABLE = RTR_REG_IN_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_OUT_ENABLE = RTR_REG_OUT_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_MAX_WORDS0 = RTR_REG_MAX_WORDS0[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_HOLDOFF0 = RTR_REG_HOLDOFF0[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_DEFAULT_ROUTE = RTR_REG_DEFAULT_ROUTE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ERR_ENABLE = RTR_REG_IRQ_ERR_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_EVT_ENABLE = RTR_REG_IRQ_EVT_ENABLE[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_QUANTUM0 = RTR_REG_QUANTUM0[RTR_REG_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WA_ROUTE0 = RTR_REG_ROUTE0[RTR_REG_ADDR_W-1:2];
  localparam ROUTE_WORDS_LOG2 = 5;
  localparam QUANTUM_STRIDE = 2;

  input wire clk;
  input wire rst_n;

  // Access decode from mlg_rtr_host
  input wire [WORD_ADDR_W-1:0] regs_addr;
  input wire [DATA_W-1:0] regs_wr_data;
  input wire regs_wr_en;
  input wire [WORD_ADDR_W-1:0] regs_wr_addr;
  input wire [IN-1:0] que_empty;
  output wire regs_refuse;
  output wire [DATA_W-1:0] regs_rd_word;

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
  output wire [RTR_ERR_CAUSES-1:0] regs_err_enable;
  output wire [OUT-1:0] regs_evt_enable;
  output wire [FIX_W-1:0] regs_fix;

  genvar input_index;
  genvar output_index;
  genvar entry;

  // Global fields
  wire [IN*OUT-1:0] regs_default_route_q;

  mlg_tmr_reg #(
      .WIDTH      (IN),
      .RESET_VALUE({IN{1'b0}})
  ) u_in_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_IN_ENABLE)),
      .tmr_wr_data(regs_wr_data[IN-1:0]),
      .tmr_q      (cfg_in_enable),
      .tmr_fix    (regs_fix[FIX_IN_ENABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (OUT),
      .RESET_VALUE({OUT{1'b0}})
  ) u_out_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_OUT_ENABLE)),
      .tmr_wr_data(regs_wr_data[OUT-1:0]),
      .tmr_q      (cfg_out_enable),
      .tmr_fix    (regs_fix[FIX_OUT_ENABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (RTR_ERR_CAUSES),
      .RESET_VALUE({RTR_ERR_CAUSES{1'b0}})
  ) u_err_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_ERR_ENABLE)),
      .tmr_wr_data(regs_wr_data[RTR_ERR_CAUSES-1:0]),
      .tmr_q      (regs_err_enable),
      .tmr_fix    (regs_fix[FIX_ERR_ENABLE])
  );

  mlg_tmr_reg #(
      .WIDTH      (OUT),
      .RESET_VALUE({OUT{1'b0}})
  ) u_evt_enable (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_EVT_ENABLE)),
      .tmr_wr_data(regs_wr_data[OUT-1:0]),
      .tmr_q      (regs_evt_enable),
      .tmr_fix    (regs_fix[FIX_EVT_ENABLE])
  );

  // DEFAULT_ROUTE keeps the destination bits of present outputs only
  wire [IN*OUT-1:0] regs_default_route_data;

  generate
    for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_default_data
      assign regs_default_route_data[input_index*OUT+:OUT] = regs_wr_data[input_index*DEST_W+:OUT];
    end
  endgenerate

  mlg_tmr_reg #(
      .WIDTH      (IN * OUT),
      .RESET_VALUE({(IN * OUT) {1'b0}})
  ) u_default_route (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_DEFAULT_ROUTE)),
      .tmr_wr_data(regs_default_route_data),
      .tmr_q      (regs_default_route_q),
      .tmr_fix    (regs_fix[FIX_DEFAULT_ROUTE])
  );

  // Per input: MAX_WORDS and the default destination
  generate
    for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_input
      mlg_tmr_reg #(
          .WIDTH      (RTR_LENGTH_W),
          .RESET_VALUE(MAX_WORDS_RESET)
      ) u_max_words (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_MAX_WORDS0 + input_index)),
          .tmr_wr_data(regs_wr_data[RTR_LENGTH_W-1:0]),
          .tmr_q      (cfg_max_words[input_index*RTR_LENGTH_W+:RTR_LENGTH_W]),
          .tmr_fix    (regs_fix[FIX_MAX_WORDS0+input_index])
      );

      if (OUT < DEST_W) begin : g_narrow
        assign cfg_default_route[input_index*DEST_W+:DEST_W] = {
          {(DEST_W - OUT) {1'b0}}, regs_default_route_q[input_index*OUT+:OUT]
        };
      end else begin : g_full
        assign cfg_default_route[input_index*DEST_W+:DEST_W] = regs_default_route_q[input_index*OUT+:OUT];
      end
    end
  endgenerate

  // Per output: HOLDOFF
  generate
    for (output_index = 0; output_index < OUT; output_index = output_index + 1) begin : g_output
      mlg_tmr_reg #(
          .WIDTH      (RTR_HOLDOFF_W),
          .RESET_VALUE({RTR_HOLDOFF_W{1'b0}})
      ) u_holdoff (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WA_HOLDOFF0 + output_index)),
          .tmr_wr_data(regs_wr_data[RTR_HOLDOFF_W-1:0]),
          .tmr_q      (cfg_holdoff[output_index*RTR_HOLDOFF_W+:RTR_HOLDOFF_W]),
          .tmr_fix    (regs_fix[FIX_HOLDOFF0+output_index])
      );
    end
  endgenerate

  // Quanta, output-major on the outputs: the scheduler of output o takes
  // the IN quanta from bit IN * 12 * o
  generate
    for (input_index = 0; input_index < IN; input_index = input_index + 1) begin : g_quantum_input
      for (output_index = 0; output_index < OUT; output_index = output_index + 1) begin : g_quantum
        localparam SLOT = output_index * IN + input_index;
        localparam [WORD_ADDR_W-1:0] WORD = WA_QUANTUM0 + QUANTUM_STRIDE * input_index + output_index;

        mlg_tmr_reg #(
            .WIDTH      (RTR_QUANTUM_W),
            .RESET_VALUE(QUANTUM_RESET)
        ) u_quantum (
            .clk        (clk),
            .rst_n      (rst_n),
            .tmr_wr_en  (regs_wr_en & (regs_wr_addr == WORD)),
            .tmr_wr_data(regs_wr_data[RTR_QUANTUM_W-1:0]),
            .tmr_q      (cfg_quantum[SLOT*RTR_QUANTUM_W+:RTR_QUANTUM_W]),
            .tmr_fix    (regs_fix[FIX_QUANTUM0+input_index*OUT+output_index])
        );
      end
    end
  endgenerate

  // Route table
  wire [RTR_ROUTES*MATCH_W-1:0] regs_match_q;
  wire [RTR_ROUTES*ROUTE_W-1:0] regs_route_q;
  wire [ROUTE_W-1:0] regs_route_data = {
    regs_wr_data[RTR_DEST_OUTPUTS_LSB+:OUT], regs_wr_data[RTR_DEST_INPUTS_LSB+:IN]
  };
  wire [MATCH_W-1:0] regs_match_data = {
    regs_wr_data[RTR_MATCH_VALID_BIT],
    regs_wr_data[RTR_MATCH_MASK_LSB+:RTR_APID_W],
    regs_wr_data[RTR_MATCH_APID_LSB+:RTR_APID_W]
  };

  generate
    for (entry = 0; entry < RTR_ROUTES; entry = entry + 1) begin : g_route
      localparam [WORD_ADDR_W-1:0] MATCH_WORD = WA_ROUTE0 + 2 * entry;
      wire [MATCH_W-1:0] regs_match = regs_match_q[entry*MATCH_W+:MATCH_W];
      wire [ROUTE_W-1:0] regs_route = regs_route_q[entry*ROUTE_W+:ROUTE_W];

      mlg_tmr_reg #(
          .WIDTH      (MATCH_W),
          .RESET_VALUE({MATCH_W{1'b0}})
      ) u_match (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (regs_wr_en & (regs_wr_addr == MATCH_WORD)),
          .tmr_wr_data(regs_match_data),
          .tmr_q      (regs_match_q[entry*MATCH_W+:MATCH_W]),
          .tmr_fix    (regs_fix[FIX_MATCH0+entry])
      );

      mlg_tmr_reg #(
          .WIDTH      (ROUTE_W),
          .RESET_VALUE({ROUTE_W{1'b0}})
      ) u_dest (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (regs_wr_en & (regs_wr_addr == MATCH_WORD + 1'b1)),
          .tmr_wr_data(regs_route_data),
          .tmr_q      (regs_route_q[entry*ROUTE_W+:ROUTE_W]),
          .tmr_fix    (regs_fix[FIX_ROUTE0+entry])
      );

      assign cfg_route_valid[entry] = regs_match[MATCH_W-1];
      assign cfg_route_mask[entry*RTR_APID_W+:RTR_APID_W] = regs_match[RTR_APID_W+:RTR_APID_W];
      assign cfg_route_apid[entry*RTR_APID_W+:RTR_APID_W] = regs_match[0+:RTR_APID_W];

      if (IN < PERMIT_W) begin : g_narrow_inputs
        assign cfg_route_inputs[entry*PERMIT_W+:PERMIT_W] = {
          {(PERMIT_W - IN) {1'b0}}, regs_route[IN-1:0]
        };
      end else begin : g_full_inputs
        assign cfg_route_inputs[entry*PERMIT_W+:PERMIT_W] = regs_route[IN-1:0];
      end

      if (OUT < DEST_W) begin : g_narrow_dest
        assign cfg_route_dest[entry*DEST_W+:DEST_W] = {
          {(DEST_W - OUT) {1'b0}}, regs_route[IN+:OUT]
        };
      end else begin : g_full_dest
        assign cfg_route_dest[entry*DEST_W+:DEST_W] = regs_route[IN+:OUT];
      end
    end
  endgenerate

  // Write checks of the setup phase. The value checked is the field that
  // the register keeps, so bits above it never turn a refused value into an
  // accepted one or back.
  wire [RTR_LENGTH_W-1:0] regs_wd_length = regs_wr_data[RTR_LENGTH_W-1:0];
  wire [RTR_QUANTUM_W-1:0] regs_wd_quantum = regs_wr_data[RTR_QUANTUM_W-1:0];
  wire regs_length_range_bad = (regs_wd_length < MAX_WORDS_LOW) | (regs_wd_length > MAX_WORDS_HIGH);
  reg regs_refuse_any;
  integer check_input;
  integer check_output;

  always @(*) begin
    regs_refuse_any = 1'b0;
    for (check_input = 0; check_input < IN; check_input = check_input + 1) begin
      if (regs_addr == WA_MAX_WORDS0 + check_input[WORD_ADDR_W-1:0]) begin
        regs_refuse_any = cfg_in_enable[check_input] | ~que_empty[check_input] | regs_length_range_bad;
        for (check_output = 0; check_output < OUT; check_output = check_output + 1) begin
          if ({3'b000, regs_wd_length} >
              cfg_quantum[(check_output*IN+check_input)*RTR_QUANTUM_W+:RTR_QUANTUM_W]) begin
            regs_refuse_any = 1'b1;
          end
        end
      end
      for (check_output = 0; check_output < OUT; check_output = check_output + 1) begin
        if (regs_addr == WA_QUANTUM0 + QUANTUM_STRIDE * check_input[WORD_ADDR_W-1:0] +
            check_output[WORD_ADDR_W-1:0]) begin
          regs_refuse_any = regs_wd_quantum <
              {3'b000, cfg_max_words[check_input*RTR_LENGTH_W+:RTR_LENGTH_W]};
        end
      end
    end
  end

  assign regs_refuse = regs_refuse_any;

  // Read word of the setup phase
  reg [DATA_W-1:0] regs_read;
  integer read_input;
  integer read_output;

  wire regs_route_region = regs_addr[WORD_ADDR_W-1:ROUTE_WORDS_LOG2] ==
      WA_ROUTE0[WORD_ADDR_W-1:ROUTE_WORDS_LOG2];
  wire [RTR_ROUTE_INDEX_W-1:0] regs_route_index = regs_addr[RTR_ROUTE_INDEX_W:1];
  wire [MATCH_W-1:0] regs_match_read = regs_match_q[regs_route_index*MATCH_W+:MATCH_W];
  wire [ROUTE_W-1:0] regs_route_read = regs_route_q[regs_route_index*ROUTE_W+:ROUTE_W];

  always @(*) begin
    regs_read = {DATA_W{1'b0}};
    case (regs_addr)
      WA_IN_ENABLE: regs_read[IN-1:0] = cfg_in_enable;
      WA_OUT_ENABLE: regs_read[OUT-1:0] = cfg_out_enable;
      WA_ERR_ENABLE: regs_read[RTR_ERR_CAUSES-1:0] = regs_err_enable;
      WA_EVT_ENABLE: regs_read[OUT-1:0] = regs_evt_enable;
      default: regs_read = {DATA_W{1'b0}};
    endcase
    for (read_input = 0; read_input < IN; read_input = read_input + 1) begin
      if (regs_addr == WA_DEFAULT_ROUTE) begin
        regs_read[read_input*DEST_W+:OUT] = regs_default_route_q[read_input*OUT+:OUT];
      end
      if (regs_addr == WA_MAX_WORDS0 + read_input[WORD_ADDR_W-1:0]) begin
        regs_read[RTR_LENGTH_W-1:0] = cfg_max_words[read_input*RTR_LENGTH_W+:RTR_LENGTH_W];
      end
      for (read_output = 0; read_output < OUT; read_output = read_output + 1) begin
        if (regs_addr == WA_QUANTUM0 + QUANTUM_STRIDE * read_input[WORD_ADDR_W-1:0] +
            read_output[WORD_ADDR_W-1:0]) begin
          regs_read[RTR_QUANTUM_W-1:0] =
              cfg_quantum[(read_output*IN+read_input)*RTR_QUANTUM_W+:RTR_QUANTUM_W];
        end
      end
    end
    for (read_output = 0; read_output < OUT; read_output = read_output + 1) begin
      if (regs_addr == WA_HOLDOFF0 + read_output[WORD_ADDR_W-1:0]) begin
        regs_read[RTR_HOLDOFF_W-1:0] = cfg_holdoff[read_output*RTR_HOLDOFF_W+:RTR_HOLDOFF_W];
      end
    end
    if (regs_route_region && !regs_addr[0]) begin
      regs_read[RTR_MATCH_VALID_BIT] = regs_match_read[MATCH_W-1];
      regs_read[RTR_MATCH_MASK_LSB+:RTR_APID_W] = regs_match_read[RTR_APID_W+:RTR_APID_W];
      regs_read[RTR_MATCH_APID_LSB+:RTR_APID_W] = regs_match_read[0+:RTR_APID_W];
    end
    if (regs_route_region && regs_addr[0]) begin
      regs_read[RTR_DEST_OUTPUTS_LSB+:OUT] = regs_route_read[IN+:OUT];
      regs_read[RTR_DEST_INPUTS_LSB+:IN]   = regs_route_read[IN-1:0];
    end
  end

  assign regs_rd_word = regs_read;

endmodule
