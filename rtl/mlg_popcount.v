// Number of set bits in a vector
module mlg_popcount #(
    parameter WIDTH   = 8,
    parameter COUNT_W = 4
) (
    pop_bits,
    pop_count
);

  input wire [WIDTH-1:0] pop_bits;
  output wire [COUNT_W-1:0] pop_count;

  reg     [COUNT_W-1:0] pop_sum;
  integer               index;

  always @(*) begin
    pop_sum = {COUNT_W{1'b0}};
    for (index = 0; index < WIDTH; index = index + 1) begin
      pop_sum = pop_sum + {{(COUNT_W - 1) {1'b0}}, pop_bits[index]};
    end
  end

  assign pop_count = pop_sum;

endmodule
