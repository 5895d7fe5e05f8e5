// Double-buffered block store. Entry 16h + c of store_q holds the mapped
// value of column c of the block in half h, with an even parity bit in bit 12.
// Each beat writes one pair, and the former reads a whole half at once.
module mlg_cmp_store (
    clk,
    sto_write,
    sto_write_half,
    sto_write_pair,
    sto_write_delta,
    sto_read_half,
    sto_read_values
);

  `include "mlg_cmp_params.vh"

  localparam ENTRY_W = CMP_DELTA_W + 1;
  localparam ENTRIES = 2 * CMP_TILE_SIZE;
  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_DELTA_W;

  input wire clk;
  input wire sto_write;
  input wire sto_write_half;
  input wire [CMP_BLOCK_BEAT_W-1:0] sto_write_pair;
  input wire [PAIR_W-1:0] sto_write_delta;
  input wire sto_read_half;
  output wire [CMP_TILE_SIZE * ENTRY_W-1:0] sto_read_values;

  // Test hook: upsets are injected into store_q
  reg [ENTRY_W-1:0] store_q[0:ENTRIES-1];

  wire [CMP_DELTA_W-1:0] sto_left = sto_write_delta[CMP_DELTA_W-1:0];
  wire [CMP_DELTA_W-1:0] sto_right = sto_write_delta[2*CMP_DELTA_W-1:CMP_DELTA_W];

  always @(posedge clk) begin
    if (sto_write) begin
      store_q[{sto_write_half, sto_write_pair, 1'b0}] <= {^sto_left, sto_left};
      store_q[{sto_write_half, sto_write_pair, 1'b1}] <= {^sto_right, sto_right};
    end
  end

  genvar column;
  generate
    for (column = 0; column < CMP_TILE_SIZE; column = column + 1) begin : g_read
      assign sto_read_values[column*ENTRY_W+:ENTRY_W] = store_q[CMP_TILE_SIZE*sto_read_half+column];
    end
  endgenerate

endmodule
