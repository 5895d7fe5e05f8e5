// Frame-boundary control of one channel's two filter halves. When the first
// item of a frame is accepted we decide whether a swap is taken or deferred and
// whether shadow inserts run in this frame; a taken swap waits for the old
// frame's accesses to land, flips the active half and starts the clear of the
// new shadow half. Hold-off is counted as a budget of P/256 tile slots that
// every frame ending without an abort pays W*H/256 into, which gives
// max(1, ceil(P / (W*H))) complete frames without a divider.
module mlg_learn_aging #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_part_size,
    cfg_width_tiles,
    cfg_height_tiles,
    lrn_accept,
    lrn_accept_kind,
    lrn_accept_cfg,
    lrn_landed,
    scb_clear_busy,
    lrn_clear_start,
    lrn_clear_half,
    lrn_active_half,
    lrn_shadow_on,
    lrn_swap_wait,
    lrn_clear_wait,
    lrn_swap,
    lrn_swap_deferred,
    lrn_swap_pending,
    lrn_age_fix
);

  `include "mlg_params.vh"

  localparam PERIOD_W = FCFG_W - FCFG_PERIOD_LSB;
  localparam [PERIOD_W-1:0] PERIOD_MAX = {PERIOD_W{1'b1}};
  localparam PRODUCT_W = 2 * FRAME_TILES_W;
  localparam BUDGET_W = 10;
  localparam [BUDGET_W-1:0] BUDGET_UNIT = 10'd4;

  // Aging state fields
  localparam AGE_SINCE_LSB = 0;
  localparam AGE_BUDGET_LSB = AGE_SINCE_LSB + PERIOD_W;
  localparam AGE_PENDING_BIT = AGE_BUDGET_LSB + BUDGET_W;
  localparam AGE_SHADOW_BIT = AGE_PENDING_BIT + 1;
  localparam AGE_CLEAR_PEND_BIT = AGE_SHADOW_BIT + 1;
  localparam AGE_CLEAR_WAIT_BIT = AGE_CLEAR_PEND_BIT + 1;
  localparam AGE_SWAP_WAIT_BIT = AGE_CLEAR_WAIT_BIT + 1;
  localparam AGE_HALF_BIT = AGE_SWAP_WAIT_BIT + 1;
  localparam AGE_W = AGE_HALF_BIT + 1;

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_enable;
  input wire [PART_SIZE_W-1:0] cfg_part_size;
  input wire [FRAME_TILES_W-1:0] cfg_width_tiles;
  input wire [FRAME_TILES_W-1:0] cfg_height_tiles;

  // Items accepted by the tile path
  input wire lrn_accept;
  input wire [KIND_W-1:0] lrn_accept_kind;
  input wire [FCFG_W-1:0] lrn_accept_cfg;
  input wire lrn_landed;

  // Clear engine
  input wire scb_clear_busy;
  output reg lrn_clear_start;
  output reg lrn_clear_half;

  // State and events
  output wire lrn_active_half;
  output wire lrn_shadow_on;
  output wire lrn_swap_wait;
  output wire lrn_clear_wait;
  output reg lrn_swap;
  output reg lrn_swap_deferred;
  output wire lrn_swap_pending;
  output wire lrn_age_fix;

  // Persistent state
  wire [AGE_W-1:0] lrn_age_q;
  reg [AGE_W-1:0] lrn_age_next;
  wire lrn_age_wr;
  wire lrn_half_q;
  wire lrn_state_fix;
  reg lrn_frame_open_r;
  reg [FRAME_TILES_W-1:0] lrn_width_r;
  reg [FRAME_TILES_W-1:0] lrn_height_r;
  reg [PRODUCT_W-1:0] lrn_frame_tiles_r;

  // Current fields
  wire [PERIOD_W-1:0] lrn_since;
  wire [BUDGET_W-1:0] lrn_budget;
  wire lrn_pending;
  wire lrn_shadow;
  wire lrn_clear_pend;
  wire lrn_clear_wait_q;
  wire lrn_swap_wait_q;

  // Boundary decision
  wire lrn_boundary;
  wire [PERIOD_W-1:0] lrn_period;
  wire lrn_period_due;
  wire lrn_swap_due;
  wire lrn_holdoff;
  wire lrn_clearing;
  wire lrn_take;
  wire lrn_defer;
  wire lrn_is_marker;
  wire lrn_is_end;
  wire [BUDGET_W-1:0] lrn_budget_full;
  wire [BUDGET_W-1:0] lrn_budget_start;
  wire [PERIOD_W-1:0] lrn_since_start;
  wire [BUDGET_W-1:0] lrn_budget_paid;
  wire [PERIOD_W-1:0] lrn_since_inc;
  wire lrn_shadow_new;
  wire lrn_swap_done;

  assign lrn_since = lrn_age_q[AGE_SINCE_LSB+:PERIOD_W];
  assign lrn_budget = lrn_age_q[AGE_BUDGET_LSB+:BUDGET_W];
  assign lrn_pending = lrn_age_q[AGE_PENDING_BIT];
  assign lrn_shadow = lrn_age_q[AGE_SHADOW_BIT];
  assign lrn_clear_pend = lrn_age_q[AGE_CLEAR_PEND_BIT];
  assign lrn_clear_wait_q = lrn_age_q[AGE_CLEAR_WAIT_BIT];
  assign lrn_swap_wait_q = lrn_age_q[AGE_SWAP_WAIT_BIT];
  assign lrn_half_q = lrn_age_q[AGE_HALF_BIT];

  // Tiles per frame; the geometry only changes while the channel is disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_width_r       <= {FRAME_TILES_W{1'b0}};
      lrn_height_r      <= {FRAME_TILES_W{1'b0}};
      lrn_frame_tiles_r <= {PRODUCT_W{1'b0}};
    end else begin
      lrn_width_r       <= cfg_width_tiles;
      lrn_height_r      <= cfg_height_tiles;
      lrn_frame_tiles_r <= lrn_width_r * lrn_height_r;
    end
  end

  // Swap decision at the first item of a frame
  assign lrn_boundary = lrn_accept & ~lrn_frame_open_r;
  assign lrn_period = lrn_accept_cfg[FCFG_PERIOD_LSB+:PERIOD_W];
  assign lrn_period_due = (lrn_period != {PERIOD_W{1'b0}}) & (lrn_since >= lrn_period);
  assign lrn_swap_due = lrn_accept_cfg[FCFG_AGING] &
      (lrn_pending | lrn_accept_cfg[FCFG_SWAP] | lrn_period_due);
  assign lrn_holdoff = (lrn_budget != {BUDGET_W{1'b0}});
  assign lrn_clearing = scb_clear_busy | lrn_clear_pend;
  assign lrn_take = lrn_boundary & lrn_swap_due & ~lrn_holdoff & ~lrn_clearing;
  assign lrn_defer = lrn_boundary & lrn_swap_due & (lrn_holdoff | lrn_clearing);
  assign lrn_shadow_new = lrn_accept_cfg[FCFG_AGING] & ~lrn_take & ~lrn_holdoff;

  // Hold-off budget and frame count
  assign lrn_budget_full = BUDGET_UNIT << cfg_part_size;
  assign lrn_budget_start = lrn_take ? lrn_budget_full : lrn_budget;
  assign lrn_since_start = lrn_take ? {PERIOD_W{1'b0}} : lrn_since;
  assign lrn_is_marker = (lrn_accept_kind != KIND_TILE);
  assign lrn_is_end = (lrn_accept_kind == KIND_END);
  assign lrn_budget_paid = ({{(PRODUCT_W - BUDGET_W) {1'b0}}, lrn_budget_start} > lrn_frame_tiles_r) ?
      lrn_budget_start - lrn_frame_tiles_r[BUDGET_W-1:0] : {BUDGET_W{1'b0}};
  assign lrn_since_inc = (lrn_since_start == PERIOD_MAX) ? PERIOD_MAX : lrn_since_start + 1'b1;

  // A taken swap completes once the channel's accesses have landed, even if
  // the channel is disabled meanwhile, so the decision stays with the frame.
  assign lrn_swap_done = lrn_swap_wait_q & lrn_landed;

  always @(*) begin
    lrn_age_next = lrn_age_q;
    if (lrn_boundary) begin
      lrn_age_next[AGE_PENDING_BIT] = ~lrn_take & (lrn_pending | lrn_defer);
      lrn_age_next[AGE_SHADOW_BIT] = lrn_shadow_new;
      lrn_age_next[AGE_SWAP_WAIT_BIT] = lrn_take;
      lrn_age_next[AGE_CLEAR_WAIT_BIT] = lrn_shadow_new & lrn_clearing;
    end
    if (lrn_accept) begin
      // An aborted frame counts for PERIOD but pays nothing off the hold-off,
      // because it can end long before W*H cycles have passed.
      if (lrn_is_marker) begin
        lrn_age_next[AGE_SINCE_LSB+:PERIOD_W]  = lrn_since_inc;
        lrn_age_next[AGE_BUDGET_LSB+:BUDGET_W] = lrn_is_end ? lrn_budget_paid : lrn_budget_start;
      end else begin
        lrn_age_next[AGE_SINCE_LSB+:PERIOD_W]  = lrn_since_start;
        lrn_age_next[AGE_BUDGET_LSB+:BUDGET_W] = lrn_budget_start;
      end
    end
    if (lrn_swap_done) begin
      lrn_age_next[AGE_SWAP_WAIT_BIT]  = 1'b0;
      lrn_age_next[AGE_CLEAR_PEND_BIT] = 1'b1;
      lrn_age_next[AGE_HALF_BIT]       = ~lrn_half_q;
    end else if (lrn_clear_pend & scb_clear_busy) begin
      lrn_age_next[AGE_CLEAR_PEND_BIT] = 1'b0;
    end
    if (lrn_clear_wait_q & ~lrn_clearing) begin
      lrn_age_next[AGE_CLEAR_WAIT_BIT] = 1'b0;
    end
    // A disabled channel can only be enabled again once its clear has
    // landed, so the hold-off has done its job and ends here.
    if (!cfg_enable) begin
      lrn_age_next[AGE_CLEAR_WAIT_BIT] = 1'b0;
      lrn_age_next[AGE_BUDGET_LSB+:BUDGET_W] = {BUDGET_W{1'b0}};
    end
  end

  // The active half shares the aging register, so that one upset is counted
  // once in TMR_FIXES whichever field it hits.
  assign lrn_age_wr = (lrn_age_next != lrn_age_q);

  mlg_tmr_reg #(
      .WIDTH      (AGE_W),
      .RESET_VALUE({AGE_W{1'b0}})
  ) u_age_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (lrn_age_wr),
      .tmr_wr_data(lrn_age_next),
      .tmr_q      (lrn_age_q),
      .tmr_fix    (lrn_state_fix)
  );

  // Frame tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_frame_open_r <= 1'b0;
    end else if (!cfg_enable) begin
      lrn_frame_open_r <= 1'b0;
    end else if (lrn_accept) begin
      lrn_frame_open_r <= ~lrn_is_marker;
    end
  end

  // Events and clear start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_clear_start   <= 1'b0;
      lrn_clear_half    <= 1'b0;
      lrn_swap          <= 1'b0;
      lrn_swap_deferred <= 1'b0;
    end else begin
      lrn_clear_start   <= lrn_swap_done;
      lrn_swap          <= lrn_swap_done;
      lrn_swap_deferred <= lrn_defer & ~lrn_pending;
      if (lrn_swap_done) begin
        lrn_clear_half <= lrn_half_q;
      end
    end
  end

  assign lrn_active_half = lrn_half_q;
  assign lrn_shadow_on = lrn_shadow;
  assign lrn_swap_wait = lrn_swap_wait_q;
  assign lrn_clear_wait = lrn_clear_wait_q;
  assign lrn_swap_pending = lrn_pending;
  assign lrn_age_fix = lrn_state_fix;

endmodule
