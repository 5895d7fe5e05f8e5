// Two-port synchronous RAM with one write port and one read port, a
// behavioural array in simulation and SRAM macros in synthesis. Read data
// appears the cycle after a read and holds until the next read. The macros
// have no conflict handling, so the user must never read and write one address
// in the same cycle. Arrays of up to FLOP_MAX_BITS stay flip-flops.
module mlg_ram_2p #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 39,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

`ifdef MLG_SYNTH
  localparam RAM_BITS = DEPTH * WIDTH;
  localparam FLOP_MAX_BITS = 4096;

  // Port A writes and port B reads. Every macro has A_DLY and B_DLY tied
  // high, as its datasheet requires, and its BIST ports held idle.
  generate
    if (RAM_BITS <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_r;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          mem[ram_wr_addr] <= ram_wr_data;
        end
        if (ram_rd_en) begin
          ram_rd_data_r <= mem[ram_rd_addr];
        end
      end

      assign ram_rd_data = ram_rd_data_r;
    end else if (DEPTH == 512 && WIDTH > 32 && WIDTH <= 40 && ADDR_W == 9) begin : g_512x40
      localparam WIDE_W = 32;
      localparam NARROW_W = 8;
      localparam PAD_W = WIDE_W + NARROW_W;
      wire [PAD_W-1:0] ram_pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data};
      wire [PAD_W-1:0] ram_pad_rd_data;

      // Low 32 bits
      RM_IHPSG13_2P_512x32_c2_bm_bist u_wide (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_pad_wr_data[WIDE_W-1:0]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({WIDE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDE_W{1'b0}}),
          .A_BIST_BM  ({WIDE_W{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({WIDE_W{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_pad_rd_data[WIDE_W-1:0]),
          .B_BM       ({WIDE_W{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_W{1'b0}}),
          .B_BIST_DIN ({WIDE_W{1'b0}}),
          .B_BIST_BM  ({WIDE_W{1'b0}})
      );

      // High bits, unused columns written as zero
      RM_IHPSG13_2P_512x8_c2_bm_bist u_narrow (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_pad_wr_data[PAD_W-1:WIDE_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({NARROW_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({NARROW_W{1'b0}}),
          .A_BIST_BM  ({NARROW_W{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({NARROW_W{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_pad_rd_data[PAD_W-1:WIDE_W]),
          .B_BM       ({NARROW_W{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_W{1'b0}}),
          .B_BIST_DIN ({NARROW_W{1'b0}}),
          .B_BIST_BM  ({NARROW_W{1'b0}})
      );

      assign ram_rd_data = ram_pad_rd_data[WIDTH-1:0];
    end else if (DEPTH == 512 && WIDTH > 64 && WIDTH <= 72 && ADDR_W == 9) begin : g_512x72
      localparam WIDE_W = 32;
      localparam WIDE_COUNT = 2;
      localparam NARROW_W = 8;
      localparam PAD_W = WIDE_COUNT * WIDE_W + NARROW_W;
      wire [PAD_W-1:0] ram_pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data};
      wire [PAD_W-1:0] ram_pad_rd_data;

      // Two 32-bit slices from bit 0
      genvar slice;
      for (slice = 0; slice < WIDE_COUNT; slice = slice + 1) begin : g_wide
        RM_IHPSG13_2P_512x32_c2_bm_bist u_wide (
            .A_CLK      (clk),
            .A_MEN      (ram_wr_en),
            .A_WEN      (ram_wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (ram_wr_addr),
            .A_DIN      (ram_pad_wr_data[slice*WIDE_W+:WIDE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       ({WIDE_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({WIDE_W{1'b0}}),
            .A_BIST_BM  ({WIDE_W{1'b0}}),
            .B_CLK      (clk),
            .B_MEN      (ram_rd_en),
            .B_WEN      (1'b0),
            .B_REN      (ram_rd_en),
            .B_ADDR     (ram_rd_addr),
            .B_DIN      ({WIDE_W{1'b0}}),
            .B_DLY      (1'b1),
            .B_DOUT     (ram_pad_rd_data[slice*WIDE_W+:WIDE_W]),
            .B_BM       ({WIDE_W{1'b0}}),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR({ADDR_W{1'b0}}),
            .B_BIST_DIN ({WIDE_W{1'b0}}),
            .B_BIST_BM  ({WIDE_W{1'b0}})
        );
      end

      // Top 8 bits, unused columns written as zero
      RM_IHPSG13_2P_512x8_c2_bm_bist u_narrow (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_pad_wr_data[PAD_W-1-:NARROW_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({NARROW_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({NARROW_W{1'b0}}),
          .A_BIST_BM  ({NARROW_W{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({NARROW_W{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_pad_rd_data[PAD_W-1-:NARROW_W]),
          .B_BM       ({NARROW_W{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_W{1'b0}}),
          .B_BIST_DIN ({NARROW_W{1'b0}}),
          .B_BIST_BM  ({NARROW_W{1'b0}})
      );

      assign ram_rd_data = ram_pad_rd_data[WIDTH-1:0];
    end else if (DEPTH == 256 && WIDTH > 64 && WIDTH <= 72 && ADDR_W == 8) begin : g_256x72
      localparam WIDE_W = 32;
      localparam WIDE_COUNT = 2;
      localparam NARROW_W = 8;
      localparam PAD_W = WIDE_COUNT * WIDE_W + NARROW_W;
      wire [PAD_W-1:0] ram_pad_wr_data = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data};
      wire [PAD_W-1:0] ram_pad_rd_data;

      // Two 32-bit slices from bit 0
      genvar slice;
      for (slice = 0; slice < WIDE_COUNT; slice = slice + 1) begin : g_wide
        RM_IHPSG13_2P_256x32_c2_bm_bist u_wide (
            .A_CLK      (clk),
            .A_MEN      (ram_wr_en),
            .A_WEN      (ram_wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (ram_wr_addr),
            .A_DIN      (ram_pad_wr_data[slice*WIDE_W+:WIDE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (),
            .A_BM       ({WIDE_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({WIDE_W{1'b0}}),
            .A_BIST_BM  ({WIDE_W{1'b0}}),
            .B_CLK      (clk),
            .B_MEN      (ram_rd_en),
            .B_WEN      (1'b0),
            .B_REN      (ram_rd_en),
            .B_ADDR     (ram_rd_addr),
            .B_DIN      ({WIDE_W{1'b0}}),
            .B_DLY      (1'b1),
            .B_DOUT     (ram_pad_rd_data[slice*WIDE_W+:WIDE_W]),
            .B_BM       ({WIDE_W{1'b0}}),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR({ADDR_W{1'b0}}),
            .B_BIST_DIN ({WIDE_W{1'b0}}),
            .B_BIST_BM  ({WIDE_W{1'b0}})
        );
      end

      // Top 8 bits, unused columns written as zero
      RM_IHPSG13_2P_256x8_c2_bm_bist u_narrow (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_pad_wr_data[PAD_W-1-:NARROW_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({NARROW_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({NARROW_W{1'b0}}),
          .A_BIST_BM  ({NARROW_W{1'b0}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({NARROW_W{1'b0}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_pad_rd_data[PAD_W-1-:NARROW_W]),
          .B_BM       ({NARROW_W{1'b0}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({ADDR_W{1'b0}}),
          .B_BIST_DIN ({NARROW_W{1'b0}}),
          .B_BIST_BM  ({NARROW_W{1'b0}})
      );

      assign ram_rd_data = ram_pad_rd_data[WIDTH-1:0];
    end else begin : g_no_macro
      mlg_ram_2p_size_has_no_macro u_no_macro ();
    end
  endgenerate
`else
  // Testbenches and the harness inject upsets through mem
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rd_data_r;

  always @(posedge clk) begin
    if (ram_wr_en) begin
      mem[ram_wr_addr] <= ram_wr_data;
    end
    if (ram_rd_en) begin
      ram_rd_data_r <= mem[ram_rd_addr];
    end
  end

  assign ram_rd_data = ram_rd_data_r;
`endif

endmodule
