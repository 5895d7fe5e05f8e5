// Number of set bits in a vector of up to 64, as a balanced adder tree.
module mlg_cmp_popcount #(
    parameter IN_W = 32
) (
    input  wire [IN_W-1:0] pop_in,
    output wire [     6:0] pop_count
);

  localparam PAD_W = 64;
  localparam GROUPS = 16;

  wire [PAD_W-1:0] pop_pad = {{(PAD_W - IN_W) {1'b0}}, pop_in};

  // Groups of four, then pairs at each level
  wire [2:0] pop_group[0:GROUPS-1];
  wire [3:0] pop_eight[0:GROUPS/2-1];
  wire [4:0] pop_sixteen[0:GROUPS/4-1];
  wire [5:0] pop_half[0:1];

  genvar index;
  generate
    for (index = 0; index < GROUPS; index = index + 1) begin : g_group
      assign pop_group[index] = {2'b00, pop_pad[4*index]} + {2'b00, pop_pad[4*index+1]} +
          {2'b00, pop_pad[4*index+2]} + {2'b00, pop_pad[4*index+3]};
    end

    for (index = 0; index < GROUPS / 2; index = index + 1) begin : g_eight
      assign pop_eight[index] = {1'b0, pop_group[2*index]} + {1'b0, pop_group[2*index+1]};
    end

    for (index = 0; index < GROUPS / 4; index = index + 1) begin : g_sixteen
      assign pop_sixteen[index] = {1'b0, pop_eight[2*index]} + {1'b0, pop_eight[2*index+1]};
    end

    for (index = 0; index < 2; index = index + 1) begin : g_half
      assign pop_half[index] = {1'b0, pop_sixteen[2*index]} + {1'b0, pop_sixteen[2*index+1]};
    end
  endgenerate

  assign pop_count = {1'b0, pop_half[0]} + {1'b0, pop_half[1]};

endmodule
