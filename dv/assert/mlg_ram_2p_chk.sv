// Assertions for the two-port RAM wrapper

module mlg_ram_2p_chk #(
    parameter ADDR_W = 9
) (
    input logic              clk,
    input logic              ram_wr_en,
    input logic [ADDR_W-1:0] ram_wr_addr,
    input logic              ram_rd_en,
    input logic [ADDR_W-1:0] ram_rd_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // Enables are known from the first edge, which resets their sources
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // The macros have no conflict handling
  a_no_read_during_write :
  assert property (ram_wr_en && ram_rd_en |-> ram_wr_addr != ram_rd_addr);
  a_known_controls :
  assert property (chk_started |-> !$isunknown({ram_wr_en, ram_rd_en}));
  a_known_write_addr :
  assert property (ram_wr_en |-> !$isunknown(ram_wr_addr));
  a_known_read_addr :
  assert property (ram_rd_en |-> !$isunknown(ram_rd_addr));

endmodule

bind mlg_ram_2p mlg_ram_2p_chk #(
    .ADDR_W(ADDR_W)
) u_ram_2p_chk (
    .clk        (clk),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr)
);
