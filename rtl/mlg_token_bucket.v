// Token bucket of one telemetry channel and its queue of send decisions.
// The level is refilled every cycle and charged one packet when a frame end
// finds enough tokens. Each decision waits in a four-entry queue until the
// frame's record arrives.
module mlg_token_bucket #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    tlm_enable,
    tlm_rate,
    tlm_depth,
    tlm_frame_end,
    tlm_decision_pop,
    tlm_decision_valid,
    tlm_decision_send
);

  `include "mlg_params.vh"

  input wire clk;
  input wire rst_n;
  input wire tlm_enable;
  input wire [CNT_W-1:0] tlm_rate;
  input wire [CNT_W-1:0] tlm_depth;
  input wire tlm_frame_end;
  input wire tlm_decision_pop;
  output wire tlm_decision_valid;
  output wire tlm_decision_send;

  localparam DECISION_DEPTH = 4;
  localparam DECISION_CNT_W = 3;
  localparam [DECISION_CNT_W-1:0] DECISION_FULL = DECISION_DEPTH;
  localparam [DECISION_CNT_W-1:0] DECISION_NONE = 0;
  localparam [TOKEN_W-1:0] PKT_CHARGE = PKT_BYTES << TOKEN_FRAC_W;
  localparam SUM_W = TOKEN_W + 2;

  reg [TOKEN_W-1:0] tlm_level_r;
  reg [DECISION_DEPTH-1:0] tlm_decision_r;
  reg [DECISION_CNT_W-1:0] tlm_decision_cnt_r;

  // Decision on the level at the start of the cycle
  wire tlm_send_now = tlm_level_r >= PKT_CHARGE;
  wire tlm_charge_now = tlm_frame_end & tlm_send_now;

  // Refill, charge and clip
  // Both outcomes of the charge are summed beside their clip tests, so the
  // frame end only picks one at the end. A clip test is the sign of
  // L + step - depth - 1, one three-input sum instead of an add and a compare.
  wire [TOKEN_W-1:0] tlm_depth_level = {tlm_depth, {TOKEN_FRAC_W{1'b0}}};
  wire [SUM_W-1:0] tlm_level_wide = {2'b00, tlm_level_r};
  wire [SUM_W-1:0] tlm_depth_less_one = {2'b11, ~tlm_depth_level};
  wire [SUM_W-1:0] tlm_keep_step = {{(SUM_W - CNT_W) {1'b0}}, tlm_rate};
  wire [SUM_W-1:0] tlm_charge_step = tlm_keep_step - {2'b00, PKT_CHARGE};

  wire [TOKEN_W-1:0] tlm_keep_sum = tlm_level_r + tlm_keep_step[TOKEN_W-1:0];
  wire [TOKEN_W-1:0] tlm_charge_sum = tlm_level_r + tlm_charge_step[TOKEN_W-1:0];
  wire [SUM_W-1:0] tlm_keep_over = tlm_level_wide + tlm_keep_step + tlm_depth_less_one;
  wire [SUM_W-1:0] tlm_charge_over = tlm_level_wide + tlm_charge_step + tlm_depth_less_one;

  wire tlm_keep_clip = ~tlm_keep_over[SUM_W-1];
  wire tlm_charge_clip = ~tlm_charge_over[SUM_W-1];
  wire [TOKEN_W-1:0] tlm_keep_next = tlm_keep_clip ? tlm_depth_level : tlm_keep_sum;
  wire [TOKEN_W-1:0] tlm_charge_next = tlm_charge_clip ? tlm_depth_level : tlm_charge_sum;
  wire [TOKEN_W-1:0] tlm_level_next = tlm_charge_now ? tlm_charge_next : tlm_keep_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlm_level_r <= {TOKEN_W{1'b0}};
    end else if (!tlm_enable) begin
      tlm_level_r <= tlm_depth_level;
    end else begin
      tlm_level_r <= tlm_level_next;
    end
  end

  // Decision queue, head in bit 0
  wire tlm_push = tlm_frame_end & (tlm_decision_cnt_r != DECISION_FULL);
  wire tlm_pop = tlm_decision_pop & (tlm_decision_cnt_r != DECISION_NONE);
  wire [DECISION_CNT_W-1:0] tlm_push_slot = tlm_pop ? tlm_decision_cnt_r - 1'b1 : tlm_decision_cnt_r;
  reg [DECISION_DEPTH-1:0] tlm_decision_next;
  integer slot;

  always @* begin
    tlm_decision_next = tlm_pop ? {1'b0, tlm_decision_r[DECISION_DEPTH-1:1]} : tlm_decision_r;
    for (slot = 0; slot < DECISION_DEPTH; slot = slot + 1) begin
      if (tlm_push && tlm_push_slot == slot[DECISION_CNT_W-1:0]) begin
        tlm_decision_next[slot] = tlm_send_now;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlm_decision_r     <= {DECISION_DEPTH{1'b0}};
      tlm_decision_cnt_r <= DECISION_NONE;
    end else if (!tlm_enable) begin
      tlm_decision_r     <= {DECISION_DEPTH{1'b0}};
      tlm_decision_cnt_r <= DECISION_NONE;
    end else begin
      tlm_decision_r <= tlm_decision_next;
      tlm_decision_cnt_r <= tlm_decision_cnt_r + {{(DECISION_CNT_W - 1) {1'b0}}, tlm_push}
          - {{(DECISION_CNT_W - 1) {1'b0}}, tlm_pop};
    end
  end

  assign tlm_decision_valid = tlm_decision_cnt_r != DECISION_NONE;
  assign tlm_decision_send  = tlm_decision_r[0];

endmodule
