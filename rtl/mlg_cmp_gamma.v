// Second extension index of one pair (u, v): gamma = (u + v)(u + v + 1) / 2 + v,
// valid while u + v is below 32, which gam_big flags otherwise.
module mlg_cmp_gamma (
    gam_left,
    gam_right,
    gam_value,
    gam_big
);

  `include "mlg_cmp_params.vh"

  localparam SMALL_W = 5;
  localparam GAMMA_W = 10;

  input wire [CMP_DELTA_W-1:0] gam_left;
  input wire [CMP_DELTA_W-1:0] gam_right;
  output wire [GAMMA_W-1:0] gam_value;
  output wire gam_big;

  wire [  SMALL_W:0] gam_small_sum = {1'b0, gam_left[SMALL_W-1:0]} + {1'b0, gam_right[SMALL_W-1:0]};
  reg  [GAMMA_W-1:0] gam_triangle;

  // Triangular numbers
  always @(*) begin
    case (gam_small_sum[SMALL_W-1:0])
      5'd0: gam_triangle = 10'd0;
      5'd1: gam_triangle = 10'd1;
      5'd2: gam_triangle = 10'd3;
      5'd3: gam_triangle = 10'd6;
      5'd4: gam_triangle = 10'd10;
      5'd5: gam_triangle = 10'd15;
      5'd6: gam_triangle = 10'd21;
      5'd7: gam_triangle = 10'd28;
      5'd8: gam_triangle = 10'd36;
      5'd9: gam_triangle = 10'd45;
      5'd10: gam_triangle = 10'd55;
      5'd11: gam_triangle = 10'd66;
      5'd12: gam_triangle = 10'd78;
      5'd13: gam_triangle = 10'd91;
      5'd14: gam_triangle = 10'd105;
      5'd15: gam_triangle = 10'd120;
      5'd16: gam_triangle = 10'd136;
      5'd17: gam_triangle = 10'd153;
      5'd18: gam_triangle = 10'd171;
      5'd19: gam_triangle = 10'd190;
      5'd20: gam_triangle = 10'd210;
      5'd21: gam_triangle = 10'd231;
      5'd22: gam_triangle = 10'd253;
      5'd23: gam_triangle = 10'd276;
      5'd24: gam_triangle = 10'd300;
      5'd25: gam_triangle = 10'd325;
      5'd26: gam_triangle = 10'd351;
      5'd27: gam_triangle = 10'd378;
      5'd28: gam_triangle = 10'd406;
      5'd29: gam_triangle = 10'd435;
      5'd30: gam_triangle = 10'd465;
      default: gam_triangle = 10'd496;
    endcase
  end

  assign gam_value = gam_triangle + {{(GAMMA_W - SMALL_W) {1'b0}}, gam_right[SMALL_W-1:0]};
  assign gam_big = (|gam_left[CMP_DELTA_W-1:SMALL_W]) | (|gam_right[CMP_DELTA_W-1:SMALL_W]) | gam_small_sum[SMALL_W];

endmodule
