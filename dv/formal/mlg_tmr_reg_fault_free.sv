// Fault-free stand-in for the TMR register: one copy, no correction
//
// With no upset the three copies of mlg_tmr_reg always agree, so its vote
// equals one copy and its fix pulse stays low. Proofs that assume no upsets
// read this in place of the real register, which keeps induction from
// starting in states with copies that disagree.
module mlg_tmr_reg #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0,
    parameter bit FREE_RESET = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tmr_wr_en,
    input  logic [WIDTH-1:0] tmr_wr_data,
    output logic [WIDTH-1:0] tmr_q,
    output logic             tmr_fix
);

  // A proof can set FREE_RESET to start the register at any value, which the
  // solver picks, and constrain it after reset
  logic [WIDTH-1:0] free_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tmr_q <= FREE_RESET ? free_value : RESET_VALUE;
    else if (tmr_wr_en) tmr_q <= tmr_wr_data;
  end

  assign tmr_fix = 1'b0;

endmodule
