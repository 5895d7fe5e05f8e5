// Deficit round robin over the inputs for one output. We register the queue
// heads and, when the choice register is empty and the output is open, take
// the turn input's head while it fits its deficit, or else start the next
// waiting input's turn by adding its quantum to what it kept. An input whose
// queue still passes over other outputs' entries has a packet pending but no
// head yet, and we wait for it rather than skip its turn.
module mlg_rtr_sched #(
    parameter RTR_INPUTS = 4,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    que_head_valid,
    que_head_index,
    que_head_start,
    que_head_length,
    que_head_poisoned,
    que_head_pending,
    cfg_quantum,
    out_closed,
    out_next_take,
    sch_take,
    sch_next_valid,
    sch_next_input,
    sch_next_index,
    sch_next_start,
    sch_next_length,
    sch_next_poisoned,
    sch_tmr_fixes
);

  `include "mlg_rtr_params.vh"

  localparam INPUT_W = RTR_INPUT_INDEX_W;
  localparam INDEX_W = RTR_QUEUE_INDEX_W;
  localparam LENGTH_W = RTR_LENGTH_W;
  localparam ADDR_W = RTR_RING_ADDR_W;
  localparam TURN_W = INPUT_W + 1;
  // A kept deficit is below the next packet's length, so a new turn can
  // reach the quantum plus that length
  localparam DEFICIT_W = RTR_QUANTUM_W + 1;
  localparam CHOICE_W = 1 + INPUT_W + INDEX_W + ADDR_W + LENGTH_W + 1;
  localparam integer LAST_INPUT_VALUE = RTR_INPUTS - 1;
  localparam [INPUT_W-1:0] LAST_INPUT = LAST_INPUT_VALUE[INPUT_W-1:0];
  // A take or a closed cycle is followed by one cycle without a choice, the
  // time our head registers need to show the new head. This relies on the
  // queue showing a take or a sweep step at its head in the next cycle.
  localparam SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 2'd1;
  localparam FIX_TURN = 0;
  localparam FIX_CHOICE = 1;
  localparam FIX_DEFICIT0 = 2;
  localparam FIXES = FIX_DEFICIT0 + RTR_INPUTS;

  input wire clk;
  input wire rst_n;
  input wire [RTR_INPUTS-1:0] que_head_valid;
  input wire [RTR_INPUTS*INDEX_W-1:0] que_head_index;
  input wire [RTR_INPUTS*ADDR_W-1:0] que_head_start;
  input wire [RTR_INPUTS*LENGTH_W-1:0] que_head_length;
  input wire [RTR_INPUTS-1:0] que_head_poisoned;
  input wire [RTR_INPUTS-1:0] que_head_pending;
  input wire [RTR_INPUTS*RTR_QUANTUM_W-1:0] cfg_quantum;
  input wire out_closed;
  input wire out_next_take;
  output wire [RTR_INPUTS-1:0] sch_take;
  output wire sch_next_valid;
  output wire [INPUT_W-1:0] sch_next_input;
  output wire [INDEX_W-1:0] sch_next_index;
  output wire [ADDR_W-1:0] sch_next_start;
  output wire [LENGTH_W-1:0] sch_next_length;
  output wire sch_next_poisoned;
  output wire [7:0] sch_tmr_fixes;

  // Registered heads
  reg [RTR_INPUTS-1:0] sch_head_valid_s1;
  reg [RTR_INPUTS*INDEX_W-1:0] sch_head_index_s1;
  reg [RTR_INPUTS*ADDR_W-1:0] sch_head_start_s1;
  reg [RTR_INPUTS*LENGTH_W-1:0] sch_head_length_s1;
  reg [RTR_INPUTS-1:0] sch_head_poisoned_s1;
  reg [RTR_INPUTS-1:0] sch_head_pending_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_head_valid_s1   <= {RTR_INPUTS{1'b0}};
      sch_head_pending_s1 <= {RTR_INPUTS{1'b0}};
    end else begin
      sch_head_valid_s1   <= que_head_valid;
      sch_head_pending_s1 <= que_head_pending;
    end
  end

  always @(posedge clk) begin
    sch_head_index_s1    <= que_head_index;
    sch_head_start_s1    <= que_head_start;
    sch_head_length_s1   <= que_head_length;
    sch_head_poisoned_s1 <= que_head_poisoned;
  end

  // Head flags at the full index width
  wire [RTR_MAX_INPUTS-1:0] sch_head_valid_all;
  wire [RTR_MAX_INPUTS-1:0] sch_head_poisoned_all;
  wire [RTR_MAX_INPUTS-1:0] sch_waiting_all;
  wire [RTR_MAX_INPUTS*INDEX_W-1:0] sch_head_index_all;
  wire [RTR_MAX_INPUTS*ADDR_W-1:0] sch_head_start_all;
  wire [RTR_MAX_INPUTS*LENGTH_W-1:0] sch_head_length_all;

  genvar slot;
  generate
    for (slot = 0; slot < RTR_MAX_INPUTS; slot = slot + 1) begin : g_head_flags
      if (slot < RTR_INPUTS) begin : g_used
        assign sch_head_valid_all[slot] = sch_head_valid_s1[slot];
        assign sch_head_poisoned_all[slot] = sch_head_poisoned_s1[slot];
        assign sch_waiting_all[slot] = sch_head_valid_s1[slot] | sch_head_pending_s1[slot];
        assign sch_head_index_all[slot*INDEX_W+:INDEX_W] = sch_head_index_s1[slot*INDEX_W+:INDEX_W];
        assign sch_head_start_all[slot*ADDR_W+:ADDR_W] = sch_head_start_s1[slot*ADDR_W+:ADDR_W];
        assign sch_head_length_all[slot*LENGTH_W+:LENGTH_W] =
            sch_head_length_s1[slot*LENGTH_W+:LENGTH_W];
      end else begin : g_unused
        assign sch_head_valid_all[slot] = 1'b0;
        assign sch_head_poisoned_all[slot] = 1'b0;
        assign sch_waiting_all[slot] = 1'b0;
        assign sch_head_index_all[slot*INDEX_W+:INDEX_W] = {INDEX_W{1'b0}};
        assign sch_head_start_all[slot*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign sch_head_length_all[slot*LENGTH_W+:LENGTH_W] = {LENGTH_W{1'b0}};
      end
    end
  endgenerate

  // Turn: the turn input and whether its turn runs
  wire [TURN_W-1:0] sch_turn_state;
  wire [INPUT_W-1:0] sch_turn_q = sch_turn_state[TURN_W-1:1];
  wire sch_turn_active = sch_turn_state[0];
  wire [FIXES-1:0] sch_fix;

  // Choice register
  wire [CHOICE_W-1:0] sch_choice_q;
  wire sch_choice_valid = sch_choice_q[CHOICE_W-1];

  // Settle count
  reg [SETTLE_W-1:0] sch_settle_r;
  wire sch_decide = ~sch_choice_valid & ~out_closed & (sch_settle_r == {SETTLE_W{1'b0}});

  // Deficits, with the sums formed per input ahead of the choice
  wire [RTR_INPUTS*DEFICIT_W-1:0] sch_deficit_q;
  wire [RTR_MAX_INPUTS-1:0] sch_fits_all;
  reg [RTR_INPUTS-1:0] sch_fits_r;
  wire [RTR_INPUTS*DEFICIT_W-1:0] sch_spent;
  wire [RTR_INPUTS*DEFICIT_W-1:0] sch_fresh;

  genvar input_index;
  generate
    for (
        input_index = 0; input_index < RTR_MAX_INPUTS; input_index = input_index + 1
    ) begin : g_fits
      if (input_index < RTR_INPUTS) begin : g_used
        wire [DEFICIT_W-1:0] sch_deficit = sch_deficit_q[input_index*DEFICIT_W+:DEFICIT_W];
        wire [DEFICIT_W-1:0] sch_length = {
          {(DEFICIT_W - LENGTH_W) {1'b0}}, sch_head_length_s1[input_index*LENGTH_W+:LENGTH_W]
        };
        wire [DEFICIT_W-1:0] sch_grant = sch_deficit + {
          1'b0, cfg_quantum[input_index*RTR_QUANTUM_W+:RTR_QUANTUM_W]
        };

        assign sch_fits_all[input_index] = sch_fits_r[input_index];
        assign sch_spent[input_index*DEFICIT_W+:DEFICIT_W] = sch_deficit - sch_length;

        // A head longer than a fresh quantum cannot pass the register checks.
        // It is still sent, alone in its turn, so that no input can stall.
        assign sch_fresh[input_index*DEFICIT_W+:DEFICIT_W] = sch_length <= sch_grant ?
            sch_grant - sch_length : {DEFICIT_W{1'b0}};
      end else begin : g_unused
        assign sch_fits_all[input_index] = 1'b0;
      end
    end
  endgenerate

  // Fit of each head, compared as the head register takes it. A deficit
  // changes only at a take, which is followed by a settle cycle, or at a
  // turn end, after which no turn goes on, so the compare is never stale.
  integer fit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fits_r <= {RTR_INPUTS{1'b0}};
    end else begin
      for (fit = 0; fit < RTR_INPUTS; fit = fit + 1) begin
        sch_fits_r[fit] <= {{(DEFICIT_W - LENGTH_W) {1'b0}}, que_head_length[fit*LENGTH_W+:LENGTH_W]} <=
            sch_deficit_q[fit*DEFICIT_W+:DEFICIT_W];
      end
    end
  end

  // The turn goes on while the turn input's head fits its deficit, and waits
  // while that input has a packet pending but no head shown yet
  wire sch_turn_shown = sch_head_valid_all[sch_turn_q];
  wire sch_turn_waiting = sch_waiting_all[sch_turn_q];
  wire sch_continue = sch_turn_active & sch_turn_shown & sch_fits_all[sch_turn_q];
  wire sch_turn_hold = sch_turn_active & sch_turn_waiting & ~sch_turn_shown;
  wire sch_turn_end = sch_decide & sch_turn_active & ~sch_continue & ~sch_turn_hold;

  // Next input in order after the turn input with a packet waiting, the turn
  // input itself last
  reg sch_found;
  reg [INPUT_W-1:0] sch_found_input;
  reg [INPUT_W:0] sch_candidate;
  integer step;

  always @(*) begin
    sch_found = 1'b0;
    sch_found_input = sch_turn_q;
    sch_candidate = {(INPUT_W + 1) {1'b0}};
    for (step = 1; step <= RTR_INPUTS; step = step + 1) begin
      sch_candidate = {1'b0, sch_turn_q} + step[INPUT_W:0];
      if (sch_candidate >= RTR_INPUTS[INPUT_W:0]) begin
        sch_candidate = sch_candidate - RTR_INPUTS[INPUT_W:0];
      end
      if (!sch_found && sch_waiting_all[sch_candidate[INPUT_W-1:0]]) begin
        sch_found = 1'b1;
        sch_found_input = sch_candidate[INPUT_W-1:0];
      end
    end
  end

  // Decision: go on with the turn, wait for a head that is still pending,
  // or start the next turn once the next input's head is shown
  wire sch_found_shown = sch_head_valid_all[sch_found_input];
  wire sch_start = sch_decide & ~sch_continue & ~sch_turn_hold & sch_found & sch_found_shown;
  wire sch_take_any = (sch_decide & sch_continue) | sch_start;
  wire [INPUT_W-1:0] sch_pick = sch_continue ? sch_turn_q : sch_found_input;
  wire [LENGTH_W-1:0] sch_pick_length = sch_head_length_all[sch_pick*LENGTH_W+:LENGTH_W];

  // Deficits. A turn that ends with a packet still waiting keeps what is
  // left, one that ends with nothing waiting drops it. A new turn adds the
  // quantum to what the input kept, also when the input follows itself.
  generate
    for (input_index = 0; input_index < RTR_INPUTS; input_index = input_index + 1) begin : g_deficit
      wire sch_spend = sch_decide & sch_continue & (sch_turn_q == input_index);
      wire sch_grant_here = sch_start & (sch_found_input == input_index);
      wire sch_drop = sch_turn_end & ~sch_turn_waiting & (sch_turn_q == input_index);
      wire [DEFICIT_W-1:0] sch_deficit_next = sch_grant_here ?
          sch_fresh[input_index*DEFICIT_W+:DEFICIT_W] :
          sch_spend ? sch_spent[input_index*DEFICIT_W+:DEFICIT_W] : {DEFICIT_W{1'b0}};

      mlg_tmr_reg #(
          .WIDTH      (DEFICIT_W),
          .RESET_VALUE({DEFICIT_W{1'b0}})
      ) u_deficit (
          .clk        (clk),
          .rst_n      (rst_n),
          .tmr_wr_en  (sch_spend | sch_grant_here | sch_drop),
          .tmr_wr_data(sch_deficit_next),
          .tmr_q      (sch_deficit_q[input_index*DEFICIT_W+:DEFICIT_W]),
          .tmr_fix    (sch_fix[FIX_DEFICIT0+input_index])
      );
    end
  endgenerate

  // A decision without a take leaves no turn running
  wire sch_turn_wr_en = sch_decide & ~sch_turn_hold;
  wire [TURN_W-1:0] sch_turn_wr_data = sch_take_any ? {sch_pick, 1'b1} : {sch_turn_q, 1'b0};

  mlg_tmr_reg #(
      .WIDTH      (TURN_W),
      .RESET_VALUE({LAST_INPUT, 1'b0})
  ) u_turn (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (sch_turn_wr_en),
      .tmr_wr_data(sch_turn_wr_data),
      .tmr_q      (sch_turn_state),
      .tmr_fix    (sch_fix[FIX_TURN])
  );

  // Choice register
  wire [CHOICE_W-1:0] sch_choice_load = {
    1'b1,
    sch_pick,
    sch_head_index_all[sch_pick*INDEX_W+:INDEX_W],
    sch_head_start_all[sch_pick*ADDR_W+:ADDR_W],
    sch_pick_length,
    sch_head_poisoned_all[sch_pick]
  };

  mlg_tmr_reg #(
      .WIDTH      (CHOICE_W),
      .RESET_VALUE({CHOICE_W{1'b0}})
  ) u_choice (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (sch_take_any | out_next_take),
      .tmr_wr_data(sch_take_any ? sch_choice_load : {CHOICE_W{1'b0}}),
      .tmr_q      (sch_choice_q),
      .tmr_fix    (sch_fix[FIX_CHOICE])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_settle_r <= SETTLE_CYCLES;
    end else if (sch_take_any || out_closed) begin
      sch_settle_r <= SETTLE_CYCLES;
    end else if (sch_settle_r != {SETTLE_W{1'b0}}) begin
      sch_settle_r <= sch_settle_r - 1'b1;
    end
  end

  generate
    for (input_index = 0; input_index < RTR_INPUTS; input_index = input_index + 1) begin : g_take
      assign sch_take[input_index] = sch_take_any & (sch_pick == input_index);
    end
  endgenerate

  // TMR corrections
  reg [7:0] sch_tmr_fixes_r;
  reg [7:0] sch_fix_count;
  integer fix;

  always @(*) begin
    sch_fix_count = 8'd0;
    for (fix = 0; fix < FIXES; fix = fix + 1) begin
      sch_fix_count = sch_fix_count + {7'd0, sch_fix[fix]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tmr_fixes_r <= 8'd0;
    end else begin
      sch_tmr_fixes_r <= sch_fix_count;
    end
  end

  assign sch_next_valid = sch_choice_valid;
  assign sch_next_input = sch_choice_q[CHOICE_W-2-:INPUT_W];
  assign sch_next_index = sch_choice_q[CHOICE_W-2-INPUT_W-:INDEX_W];
  assign sch_next_start = sch_choice_q[LENGTH_W+1+:ADDR_W];
  assign sch_next_length = sch_choice_q[1+:LENGTH_W];
  assign sch_next_poisoned = sch_choice_q[0];
  assign sch_tmr_fixes = sch_tmr_fixes_r;

endmodule
