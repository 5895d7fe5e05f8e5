// One Bloom memory bank: SRAM for data and check bits and the read-modify-write
// pipeline behind it. An access granted in cycle G reads in G+1, the read
// data is registered at the macro, the syndrome and the correction take one
// stage each, and the response leaves in G+5. A RMW merges and encodes in
// G+5 and writes in G+6, the write half of its slot. Clear and host writes
// are granted in the cycle before a free write half and join at that stage.
module mlg_bank #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    bnk_rd_valid,
    bnk_rd_op,
    bnk_rd_src,
    bnk_rd_row,
    bnk_rd_pos,
    bnk_rd_kcode,
    bnk_wr_valid,
    bnk_wr_src,
    bnk_wr_row,
    bnk_wr_host,
    bnk_wr_data,
    bnk_rsp_valid,
    bnk_rsp_src,
    bnk_rsp_data,
    bnk_rsp_corrected,
    bnk_rsp_uncorrectable,
    bnk_hst_done,
    bnk_busy_next
);

  `include "mlg_params.vh"

  // Access kinds, as the arbiter codes them. A host read (code 3) is read
  // like a lookup.
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_LOOKUP = 2'd0;
  localparam [OP_W-1:0] OP_INSERT = 2'd1;
  localparam [OP_W-1:0] OP_SCRUB = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire bnk_rd_valid;
  input wire [OP_W-1:0] bnk_rd_op;
  input wire [SRC_W-1:0] bnk_rd_src;
  input wire [BANK_ADDR_W-1:0] bnk_rd_row;
  input wire [POS_VEC_W-1:0] bnk_rd_pos;
  input wire [K_CODE_W-1:0] bnk_rd_kcode;
  input wire bnk_wr_valid;
  input wire [SRC_W-1:0] bnk_wr_src;
  input wire [BANK_ADDR_W-1:0] bnk_wr_row;
  input wire bnk_wr_host;
  input wire [DATA_W-1:0] bnk_wr_data;
  output wire bnk_rsp_valid;
  output wire [SRC_W-1:0] bnk_rsp_src;
  output wire [DATA_W-1:0] bnk_rsp_data;
  output wire bnk_rsp_corrected;
  output wire bnk_rsp_uncorrectable;
  output wire bnk_hst_done;
  output reg [NUM_CHANNELS-1:0] bnk_busy_next;

  integer                   m;
  integer                   c;

  // Control per stage
  reg                       bnk_valid_s1;
  reg     [       OP_W-1:0] bnk_op_s1;
  reg     [      SRC_W-1:0] bnk_src_s1;
  reg                       bnk_valid_s2;
  reg     [       OP_W-1:0] bnk_op_s2;
  reg     [      SRC_W-1:0] bnk_src_s2;
  reg                       bnk_valid_s3;
  reg     [       OP_W-1:0] bnk_op_s3;
  reg     [      SRC_W-1:0] bnk_src_s3;
  reg                       bnk_valid_s4;
  reg     [       OP_W-1:0] bnk_op_s4;
  reg     [      SRC_W-1:0] bnk_src_s4;
  reg                       bnk_valid_s5;
  reg     [       OP_W-1:0] bnk_op_s5;
  reg     [      SRC_W-1:0] bnk_src_s5;
  reg                       bnk_we_s6;
  reg                       bnk_host_s6;
  reg                       bnk_hst_done_s7;

  // Datapath per stage
  reg     [BANK_ADDR_W-1:0] bnk_row_s1;
  reg     [  POS_VEC_W-1:0] bnk_pos_s1;
  reg     [   K_CODE_W-1:0] bnk_kcode_s1;
  reg     [BANK_ADDR_W-1:0] bnk_row_s2;
  reg     [  POS_VEC_W-1:0] bnk_pos_s2;
  reg     [   K_CODE_W-1:0] bnk_kcode_s2;
  reg     [BANK_ADDR_W-1:0] bnk_row_s3;
  reg     [  POS_VEC_W-1:0] bnk_pos_s3;
  reg     [   K_CODE_W-1:0] bnk_kcode_s3;
  reg     [     DATA_W-1:0] bnk_data_s3;
  reg     [    CHECK_W-1:0] bnk_check_s3;
  reg     [BANK_ADDR_W-1:0] bnk_row_s4;
  reg     [  POS_VEC_W-1:0] bnk_pos_s4;
  reg     [   K_CODE_W-1:0] bnk_kcode_s4;
  reg     [     DATA_W-1:0] bnk_data_s4;
  reg     [    CHECK_W-1:0] bnk_syndrome_s4;
  reg     [BANK_ADDR_W-1:0] bnk_row_s5;
  reg     [     DATA_W-1:0] bnk_fixed_s5;
  reg                       bnk_corrected_s5;
  reg                       bnk_uncorrectable_s5;
  reg     [     DATA_W-1:0] bnk_set_s5;
  reg     [BANK_ADDR_W-1:0] bnk_row_s6;
  reg     [     DATA_W-1:0] bnk_wdata_s6;
  reg     [    CHECK_W-1:0] bnk_wcheck_s6;

  wire                      bnk_ram_ce;
  wire    [BANK_ADDR_W-1:0] bnk_ram_addr;
  wire    [     DATA_W-1:0] bnk_ram_data;
  wire    [    CHECK_W-1:0] bnk_ram_check;
  wire    [    CHECK_W-1:0] bnk_recheck_s3;
  wire    [     DATA_W-1:0] bnk_fixed_s4;
  wire                      bnk_corrected_s4;
  wire                      bnk_uncorrectable_s4;
  reg     [     DATA_W-1:0] bnk_set_s4;
  wire                      bnk_rmw_s5;
  wire    [     DATA_W-1:0] bnk_merged_s5;
  wire                      bnk_new_bits_s5;
  wire                      bnk_write_back_s5;
  wire    [    CHECK_W-1:0] bnk_merged_check_s5;
  wire    [    CHECK_W-1:0] bnk_host_check_s5;
  wire    [     DATA_W-1:0] bnk_wdata_s5;
  wire    [    CHECK_W-1:0] bnk_wcheck_s5;

  // SRAM port: reads come from stage 1 in odd cycles and writes from stage 6
  // in even cycles, so the two never meet.
  assign bnk_ram_ce   = bnk_valid_s1 | bnk_we_s6;
  assign bnk_ram_addr = bnk_we_s6 ? bnk_row_s6 : bnk_row_s1;

  mlg_ram_1p #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_data_ram (
      .clk      (clk),
      .ram_ce   (bnk_ram_ce),
      .ram_we   (bnk_we_s6),
      .ram_addr (bnk_ram_addr),
      .ram_wdata(bnk_wdata_s6),
      .ram_rdata(bnk_ram_data)
  );

  mlg_ram_1p #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (CHECK_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_check_ram (
      .clk      (clk),
      .ram_ce   (bnk_ram_ce),
      .ram_we   (bnk_we_s6),
      .ram_addr (bnk_ram_addr),
      .ram_wdata(bnk_wcheck_s6),
      .ram_rdata(bnk_ram_check)
  );

  // Control pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_valid_s1    <= 1'b0;
      bnk_op_s1       <= OP_LOOKUP;
      bnk_src_s1      <= SRC_NONE;
      bnk_valid_s2    <= 1'b0;
      bnk_op_s2       <= OP_LOOKUP;
      bnk_src_s2      <= SRC_NONE;
      bnk_valid_s3    <= 1'b0;
      bnk_op_s3       <= OP_LOOKUP;
      bnk_src_s3      <= SRC_NONE;
      bnk_valid_s4    <= 1'b0;
      bnk_op_s4       <= OP_LOOKUP;
      bnk_src_s4      <= SRC_NONE;
      bnk_valid_s5    <= 1'b0;
      bnk_op_s5       <= OP_LOOKUP;
      bnk_src_s5      <= SRC_NONE;
      bnk_we_s6       <= 1'b0;
      bnk_host_s6     <= 1'b0;
      bnk_hst_done_s7 <= 1'b0;
    end else begin
      bnk_valid_s1    <= bnk_rd_valid;
      bnk_op_s1       <= bnk_rd_op;
      bnk_src_s1      <= bnk_rd_src;
      bnk_valid_s2    <= bnk_valid_s1;
      bnk_op_s2       <= bnk_op_s1;
      bnk_src_s2      <= bnk_src_s1;
      bnk_valid_s3    <= bnk_valid_s2;
      bnk_op_s3       <= bnk_op_s2;
      bnk_src_s3      <= bnk_src_s2;
      bnk_valid_s4    <= bnk_valid_s3;
      bnk_op_s4       <= bnk_op_s3;
      bnk_src_s4      <= bnk_src_s3;
      bnk_valid_s5    <= bnk_valid_s4;
      bnk_op_s5       <= bnk_op_s4;
      bnk_src_s5      <= bnk_src_s4;
      bnk_we_s6       <= bnk_wr_valid | bnk_write_back_s5;
      bnk_host_s6     <= bnk_wr_valid & bnk_wr_host;
      bnk_hst_done_s7 <= bnk_host_s6;
    end
  end

  // Address and positions
  always @(posedge clk) begin
    bnk_row_s1   <= bnk_rd_row;
    bnk_pos_s1   <= bnk_rd_pos;
    bnk_kcode_s1 <= bnk_rd_kcode;
    bnk_row_s2   <= bnk_row_s1;
    bnk_pos_s2   <= bnk_pos_s1;
    bnk_kcode_s2 <= bnk_kcode_s1;
    bnk_row_s3   <= bnk_row_s2;
    bnk_pos_s3   <= bnk_pos_s2;
    bnk_kcode_s3 <= bnk_kcode_s2;
    bnk_row_s4   <= bnk_row_s3;
    bnk_pos_s4   <= bnk_pos_s3;
    bnk_kcode_s4 <= bnk_kcode_s3;
    bnk_row_s5   <= bnk_row_s4;
    bnk_row_s6   <= bnk_wr_valid ? bnk_wr_row : bnk_row_s5;
  end

  // Read data straight into flops at the macro
  always @(posedge clk) begin
    bnk_data_s3  <= bnk_ram_data;
    bnk_check_s3 <= bnk_ram_check;
  end

  // Syndrome
  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_recheck (
      .enc_data (bnk_data_s3),
      .enc_check(bnk_recheck_s3)
  );

  always @(posedge clk) begin
    bnk_data_s4     <= bnk_data_s3;
    bnk_syndrome_s4 <= bnk_check_s3 ^ bnk_recheck_s3;
  end

  // Correction
  mlg_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_decode (
      .dec_data         (bnk_data_s4),
      .dec_syndrome     (bnk_syndrome_s4),
      .dec_fixed_data   (bnk_fixed_s4),
      .dec_corrected    (bnk_corrected_s4),
      .dec_uncorrectable(bnk_uncorrectable_s4)
  );

  // Bits an insert sets, positions 0 to k-1
  always @(*) begin
    bnk_set_s4 = {DATA_W{1'b0}};
    if (bnk_op_s4 == OP_INSERT) begin
      for (m = 0; m < MAX_K; m = m + 1) begin
        if (m[K_CODE_W-1:0] <= bnk_kcode_s4) begin
          bnk_set_s4[bnk_pos_s4[m*BITPOS_W+:BITPOS_W]] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    bnk_fixed_s5         <= bnk_fixed_s4;
    bnk_corrected_s5     <= bnk_corrected_s4;
    bnk_uncorrectable_s5 <= bnk_uncorrectable_s4;
    bnk_set_s5           <= bnk_set_s4;
  end

  // Response
  assign bnk_rsp_valid = bnk_valid_s5;
  assign bnk_rsp_src = bnk_src_s5;
  assign bnk_rsp_data = bnk_fixed_s5;
  assign bnk_rsp_corrected = bnk_valid_s5 & bnk_corrected_s5;
  assign bnk_rsp_uncorrectable = bnk_valid_s5 & bnk_uncorrectable_s5;

  // Merge and write-back decision
  assign bnk_rmw_s5 = (bnk_op_s5 == OP_INSERT) | (bnk_op_s5 == OP_SCRUB);
  assign bnk_merged_s5 = bnk_fixed_s5 | bnk_set_s5;
  assign bnk_new_bits_s5 = |(bnk_set_s5 & ~bnk_fixed_s5);
  assign bnk_write_back_s5 = bnk_valid_s5 & bnk_rmw_s5 & ~bnk_uncorrectable_s5 &
      (bnk_corrected_s5 | bnk_new_bits_s5);

  // Both candidates are encoded before the write grant picks one, which
  // keeps the grant off the encoder's input. Clear writes carry the zero
  // word, whose check byte is zero too.
  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_encode (
      .enc_data (bnk_merged_s5),
      .enc_check(bnk_merged_check_s5)
  );

  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_encode_host (
      .enc_data (bnk_wr_data),
      .enc_check(bnk_host_check_s5)
  );

  assign bnk_wdata_s5 = bnk_wr_valid ? (bnk_wr_host ? bnk_wr_data : {DATA_W{1'b0}}) : bnk_merged_s5;
  assign bnk_wcheck_s5 = bnk_wr_valid ? (bnk_wr_host ? bnk_host_check_s5 : {CHECK_W{1'b0}}) :
      bnk_merged_check_s5;

  always @(posedge clk) begin
    bnk_wdata_s6  <= bnk_wdata_s5;
    bnk_wcheck_s6 <= bnk_wcheck_s5;
  end

  assign bnk_hst_done = bnk_hst_done_s7;

  // Channels with an access between grant and landing or response, one
  // cycle ahead: the stages that will hold an access after the next edge
  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      bnk_busy_next[c] = (bnk_rd_valid & (bnk_rd_src == c[SRC_W-1:0])) |
          (bnk_valid_s1 & (bnk_src_s1 == c[SRC_W-1:0])) | (bnk_valid_s2 & (bnk_src_s2 == c[SRC_W-1:0])) |
          (bnk_valid_s3 & (bnk_src_s3 == c[SRC_W-1:0])) | (bnk_valid_s4 & (bnk_src_s4 == c[SRC_W-1:0])) |
          (bnk_wr_valid & (bnk_wr_src == c[SRC_W-1:0])) |
          (bnk_valid_s5 & bnk_rmw_s5 & (bnk_src_s5 == c[SRC_W-1:0]));
    end
  end

endmodule
