// Pooled maps of one channel: both halves in one single-port memory at
// {half, tile column, word}. The front end writes the accumulating half and
// always wins the port, and conv2 reads the other half in the cycles left
// free, with the data registered at the macro two cycles after the grant.
module mlg_enc_maps #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    enc_acc_half,
    fe_map_wr_valid,
    fe_map_wr_tile,
    fe_map_wr_word,
    fe_map_wr_data,
    cv2_map_rd_req,
    cv2_map_rd_tile,
    cv2_map_rd_word,
    map_rd_grant,
    map_rd_valid,
    map_rd_data
);

  `include "mlg_params.vh"

  input wire clk;
  input wire rst_n;
  input wire enc_acc_half;

  // Front-end writes
  input wire fe_map_wr_valid;
  input wire [TILE_COORD_W-1:0] fe_map_wr_tile;
  input wire [MAP_WORD_SEL_W-1:0] fe_map_wr_word;
  input wire [MAP_WORD_W-1:0] fe_map_wr_data;

  // Conv2 reads
  input wire cv2_map_rd_req;
  input wire [TILE_COORD_W-1:0] cv2_map_rd_tile;
  input wire [MAP_WORD_SEL_W-1:0] cv2_map_rd_word;
  output wire map_rd_grant;
  output wire map_rd_valid;
  output wire [MAP_WORD_W-1:0] map_rd_data;

  wire                  map_ram_ce;
  wire [MAP_ADDR_W-1:0] map_ram_addr;
  wire [MAP_WORD_W-1:0] map_ram_rdata;
  reg                   map_rd_s1;
  reg                   map_rd_s2;
  reg  [MAP_WORD_W-1:0] map_rd_q;

  // Port
  assign map_rd_grant = cv2_map_rd_req & ~fe_map_wr_valid;
  assign map_ram_ce = fe_map_wr_valid | cv2_map_rd_req;
  assign map_ram_addr = fe_map_wr_valid ? {enc_acc_half, fe_map_wr_tile, fe_map_wr_word} :
      {~enc_acc_half, cv2_map_rd_tile, cv2_map_rd_word};

  mlg_ram_1p #(
      .DEPTH (MAP_DEPTH),
      .WIDTH (MAP_WORD_W),
      .ADDR_W(MAP_ADDR_W)
  ) u_map_ram (
      .clk      (clk),
      .ram_ce   (map_ram_ce),
      .ram_we   (fe_map_wr_valid),
      .ram_addr (map_ram_addr),
      .ram_wdata(fe_map_wr_data),
      .ram_rdata(map_ram_rdata)
  );

  // Read data straight into flip-flops
  always @(posedge clk) begin
    map_rd_q <= map_ram_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rd_s1 <= 1'b0;
      map_rd_s2 <= 1'b0;
    end else begin
      map_rd_s1 <= map_rd_grant;
      map_rd_s2 <= map_rd_s1;
    end
  end

  assign map_rd_valid = map_rd_s2;
  assign map_rd_data  = map_rd_q;

endmodule
