// Single-port synchronous RAM: behavioural array in simulation, SRAM macros
// in synthesis. Read data appears the cycle after a read and holds until the
// next read. Arrays of up to FLOP_MAX_BITS stay flip-flops, and a larger size
// without a macro below stops synthesis on an undefined module.
module mlg_ram_1p #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 32,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              ram_ce,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  wire ram_write = ram_ce & ram_we;
  wire ram_read = ram_ce & ~ram_we;

`ifdef MLG_SYNTH
  localparam RAM_BITS = DEPTH * WIDTH;
  localparam FLOP_MAX_BITS = 4096;
  localparam STACK_DEPTH = 2048;
  localparam STACK_ADDR_W = 11;

  // Every macro has A_DLY tied high, as its datasheet requires, and its BIST
  // port held idle.
  generate
    if (RAM_BITS <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_r;

      always @(posedge clk) begin
        if (ram_write) begin
          mem[ram_addr] <= ram_wdata;
        end
        if (ram_read) begin
          ram_rdata_r <= mem[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_r;
    end else if (DEPTH == 4096 && WIDTH == 8 && ADDR_W == 12) begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_ce),
          .A_WEN      (ram_write),
          .A_REN      (ram_read),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 64 && ADDR_W == 10) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_ce),
          .A_WEN      (ram_write),
          .A_REN      (ram_read),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 8 && ADDR_W == 10) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_ce),
          .A_WEN      (ram_write),
          .A_REN      (ram_read),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (DEPTH == 2 * STACK_DEPTH && WIDTH == 64 && ADDR_W == STACK_ADDR_W + 1) begin : g_4096x64
      wire             ram_bank_sel = ram_addr[ADDR_W-1];
      wire [WIDTH-1:0] ram_low_rdata;
      wire [WIDTH-1:0] ram_high_rdata;
      reg              ram_bank_sel_rd_r;

      // Low half
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_low (
          .A_CLK      (clk),
          .A_MEN      (ram_ce & ~ram_bank_sel),
          .A_WEN      (ram_write & ~ram_bank_sel),
          .A_REN      (ram_read & ~ram_bank_sel),
          .A_ADDR     (ram_addr[STACK_ADDR_W-1:0]),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_low_rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({STACK_ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );

      // High half
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_high (
          .A_CLK      (clk),
          .A_MEN      (ram_ce & ram_bank_sel),
          .A_WEN      (ram_write & ram_bank_sel),
          .A_REN      (ram_read & ram_bank_sel),
          .A_ADDR     (ram_addr[STACK_ADDR_W-1:0]),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_high_rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({STACK_ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );

      // Half of the last read
      always @(posedge clk) begin
        if (ram_read) begin
          ram_bank_sel_rd_r <= ram_bank_sel;
        end
      end

      // This 2:1 mux sits between the macros and the user's read register.
      assign ram_rdata = ram_bank_sel_rd_r ? ram_high_rdata : ram_low_rdata;
    end else if (DEPTH == 512 && WIDTH <= 64 && ADDR_W == 9) begin : g_512x64
      localparam MACRO_W = 64;
      wire [MACRO_W-1:0] ram_macro_rdata;

      // Unused columns are written as zero
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_ce),
          .A_WEN      (ram_write),
          .A_REN      (ram_read),
          .A_ADDR     (ram_addr),
          .A_DIN      ({{(MACRO_W - WIDTH) {1'b0}}, ram_wdata}),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_macro_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_W{1'b0}}),
          .A_BIST_BM  ({MACRO_W{1'b0}})
      );

      assign ram_rdata = ram_macro_rdata[WIDTH-1:0];
    end else if (DEPTH == 64 && WIDTH > 64 && WIDTH <= 128 && ADDR_W == 6) begin : g_64x128
      localparam MACRO_W = 64;
      localparam SLICES = 2;
      localparam PAD_W = SLICES * MACRO_W;
      wire [PAD_W-1:0] ram_pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      wire [PAD_W-1:0] ram_pad_rdata;

      // Two macros side by side, unused columns written as zero
      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (ram_ce),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (ram_addr),
            .A_DIN      (ram_pad_wdata[slice*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (ram_pad_rdata[slice*MACRO_W+:MACRO_W]),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}})
        );
      end

      assign ram_rdata = ram_pad_rdata[WIDTH-1:0];
    end else if (DEPTH == 64 && WIDTH > 128 && WIDTH <= 192 && ADDR_W == 6) begin : g_64x192
      localparam MACRO_W = 64;
      localparam SLICES = 3;
      localparam PAD_W = SLICES * MACRO_W;
      wire [PAD_W-1:0] ram_pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      wire [PAD_W-1:0] ram_pad_rdata;

      // Three macros side by side, unused columns written as zero
      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (ram_ce),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (ram_addr),
            .A_DIN      (ram_pad_wdata[slice*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (ram_pad_rdata[slice*MACRO_W+:MACRO_W]),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}})
        );
      end

      assign ram_rdata = ram_pad_rdata[WIDTH-1:0];
    end else begin : g_no_macro
      mlg_ram_1p_size_has_no_macro u_no_macro ();
    end
  endgenerate
`else
  // Testbenches and the harness inject upsets through mem
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_r;

  always @(posedge clk) begin
    if (ram_write) begin
      mem[ram_addr] <= ram_wdata;
    end
    if (ram_read) begin
      ram_rdata_r <= mem[ram_addr];
    end
  end

  assign ram_rdata = ram_rdata_r;
`endif

endmodule
