// Bloom memory: eight banks, each with its own slot arbiter, on one wheel.
// The wheel counter and the sampled slot table are shared, and responses of
// a bank go to the requester that its access came from.
module mlg_memory #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    mem_slot_table,
    ch_req_valid,
    ch_req_ready,
    ch_req_rmw,
    ch_req_row,
    ch_req_pos,
    ch_req_kcode,
    ch_rsp_valid,
    ch_rsp_data,
    ch_rsp_corrected,
    ch_rsp_uncorrectable,
    clr_req_valid,
    clr_req_ready,
    clr_req_row,
    scr_req_valid,
    scr_req_ready,
    scr_req_clear,
    scr_req_row,
    scr_rsp_valid,
    scr_rsp_corrected,
    scr_rsp_uncorrectable,
    hst_req_valid,
    hst_req_ready,
    hst_req_write,
    hst_req_row,
    hst_req_wdata,
    hst_rsp_valid,
    hst_rsp_data,
    hst_rsp_corrected,
    hst_rsp_uncorrectable,
    mem_ch_busy
);

  `include "mlg_params.vh"

  localparam WHEEL_W = SLOT_SEL_W + 1;
  localparam [WHEEL_W-1:0] WHEEL_LAST = NUM_SLOTS * 2 - 1;
  localparam [WHEEL_W-1:0] WHEEL_SAMPLE = WHEEL_LAST - 1;
  localparam TABLE_W = NUM_SLOTS * SLOT_OWNER_W;
  localparam NUM_PORTS = NUM_CHANNELS * NUM_BANKS;
  localparam OP_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [TABLE_W-1:0] mem_slot_table;
  input wire [NUM_PORTS-1:0] ch_req_valid;
  output wire [NUM_PORTS-1:0] ch_req_ready;
  input wire [NUM_PORTS-1:0] ch_req_rmw;
  input wire [NUM_PORTS*BANK_ADDR_W-1:0] ch_req_row;
  input wire [NUM_PORTS*POS_VEC_W-1:0] ch_req_pos;
  input wire [NUM_PORTS*K_CODE_W-1:0] ch_req_kcode;
  output wire [NUM_PORTS-1:0] ch_rsp_valid;
  output wire [NUM_PORTS*DATA_W-1:0] ch_rsp_data;
  output wire [NUM_PORTS-1:0] ch_rsp_corrected;
  output wire [NUM_PORTS-1:0] ch_rsp_uncorrectable;
  input wire [NUM_PORTS-1:0] clr_req_valid;
  output wire [NUM_PORTS-1:0] clr_req_ready;
  input wire [NUM_PORTS*BANK_ADDR_W-1:0] clr_req_row;
  input wire [NUM_BANKS-1:0] scr_req_valid;
  output wire [NUM_BANKS-1:0] scr_req_ready;
  input wire [NUM_BANKS-1:0] scr_req_clear;
  input wire [NUM_BANKS*BANK_ADDR_W-1:0] scr_req_row;
  output wire [NUM_BANKS-1:0] scr_rsp_valid;
  output wire [NUM_BANKS-1:0] scr_rsp_corrected;
  output wire [NUM_BANKS-1:0] scr_rsp_uncorrectable;
  input wire [NUM_BANKS-1:0] hst_req_valid;
  output wire [NUM_BANKS-1:0] hst_req_ready;
  input wire [NUM_BANKS-1:0] hst_req_write;
  input wire [NUM_BANKS*BANK_ADDR_W-1:0] hst_req_row;
  input wire [NUM_BANKS*DATA_W-1:0] hst_req_wdata;
  output wire [NUM_BANKS-1:0] hst_rsp_valid;
  output wire [NUM_BANKS*DATA_W-1:0] hst_rsp_data;
  output wire [NUM_BANKS-1:0] hst_rsp_corrected;
  output wire [NUM_BANKS-1:0] hst_rsp_uncorrectable;
  output wire [NUM_CHANNELS-1:0] mem_ch_busy;

  reg     [               WHEEL_W-1:0] mem_cycle_r;
  reg     [               TABLE_W-1:0] mem_table_r;
  wire    [            SLOT_SEL_W-1:0] mem_next_slot;
  wire    [          SLOT_OWNER_W-1:0] mem_next_owner;
  reg     [          NUM_CHANNELS-1:0] mem_owner_ch_r;
  reg                                  mem_owner_scrub_r;
  reg                                  mem_owner_host_r;
  wire    [NUM_BANKS*NUM_CHANNELS-1:0] mem_bank_busy;
  reg     [          NUM_CHANNELS-1:0] mem_busy_next;
  reg     [          NUM_CHANNELS-1:0] mem_ch_busy_r;

  integer                              c;
  integer                              b;

  // Wheel position and table. The table is sampled two cycles before the
  // end of a wheel and used from the next wheel on, so every slot of the
  // first wheel after reset is unowned.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_cycle_r <= {WHEEL_W{1'b0}};
      mem_table_r <= {NUM_SLOTS{OWNER_NONE}};
    end else begin
      mem_cycle_r <= mem_cycle_r + 1'b1;
      if (mem_cycle_r == WHEEL_SAMPLE) begin
        mem_table_r <= mem_slot_table;
      end
    end
  end

  // Owner of the next read slot, decoded in the even cycle before the odd
  // cycle in which the arbiters decide that slot, and held through the
  // slot's read cycle. This keeps the table registers, which sit far away in
  // the register file, off the decision.
  assign mem_next_slot = mem_cycle_r[WHEEL_W-1:1] + 1'b1;
  assign mem_next_owner = (mem_cycle_r == WHEEL_SAMPLE) ? mem_slot_table[0+:SLOT_OWNER_W] :
      mem_table_r[mem_next_slot*SLOT_OWNER_W+:SLOT_OWNER_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_owner_ch_r    <= {NUM_CHANNELS{1'b0}};
      mem_owner_scrub_r <= 1'b0;
      mem_owner_host_r  <= 1'b0;
    end else if (!mem_cycle_r[0]) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        mem_owner_ch_r[c] <= mem_next_owner == c[SLOT_OWNER_W-1:0];
      end
      mem_owner_scrub_r <= mem_next_owner == OWNER_SCRUB;
      mem_owner_host_r  <= mem_next_owner == OWNER_HOST;
    end
  end

  genvar bank;
  genvar chan;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      // Per-channel ports of this bank
      wire [NUM_CHANNELS-1:0] ch_valid;
      wire [NUM_CHANNELS-1:0] ch_ready;
      wire [NUM_CHANNELS-1:0] ch_rmw;
      wire [NUM_CHANNELS*BANK_ADDR_W-1:0] ch_row;
      wire [NUM_CHANNELS*POS_VEC_W-1:0] ch_pos;
      wire [NUM_CHANNELS*K_CODE_W-1:0] ch_kcode;
      wire [NUM_CHANNELS-1:0] clr_valid;
      wire [NUM_CHANNELS-1:0] clr_ready;
      wire [NUM_CHANNELS*BANK_ADDR_W-1:0] clr_row;

      // Arbiter to bank
      wire rd_valid;
      wire [OP_W-1:0] rd_op;
      wire [SRC_W-1:0] rd_src;
      wire [BANK_ADDR_W-1:0] rd_row;
      wire [POS_VEC_W-1:0] rd_pos;
      wire [K_CODE_W-1:0] rd_kcode;
      wire wr_valid;
      wire [SRC_W-1:0] wr_src;
      wire [BANK_ADDR_W-1:0] wr_row;
      wire wr_host;

      // Bank results
      wire rsp_valid;
      wire [SRC_W-1:0] rsp_src;
      wire [DATA_W-1:0] rsp_data;
      wire rsp_corrected;
      wire rsp_uncorrectable;
      wire hst_done;
      wire rsp_host;

      for (chan = 0; chan < NUM_CHANNELS; chan = chan + 1) begin : g_chan
        localparam PORT = chan * NUM_BANKS + bank;
        localparam [SRC_W-1:0] SRC = chan;
        wire rsp_mine = rsp_valid & (rsp_src == SRC);

        assign ch_valid[chan] = ch_req_valid[PORT];
        assign ch_rmw[chan] = ch_req_rmw[PORT];
        assign ch_row[chan*BANK_ADDR_W+:BANK_ADDR_W] = ch_req_row[PORT*BANK_ADDR_W+:BANK_ADDR_W];
        assign ch_pos[chan*POS_VEC_W+:POS_VEC_W] = ch_req_pos[PORT*POS_VEC_W+:POS_VEC_W];
        assign ch_kcode[chan*K_CODE_W+:K_CODE_W] = ch_req_kcode[PORT*K_CODE_W+:K_CODE_W];
        assign ch_req_ready[PORT] = ch_ready[chan];
        assign clr_valid[chan] = clr_req_valid[PORT];
        assign clr_row[chan*BANK_ADDR_W+:BANK_ADDR_W] = clr_req_row[PORT*BANK_ADDR_W+:BANK_ADDR_W];
        assign clr_req_ready[PORT] = clr_ready[chan];

        assign ch_rsp_valid[PORT] = rsp_mine;
        assign ch_rsp_data[PORT*DATA_W+:DATA_W] = rsp_data;
        assign ch_rsp_corrected[PORT] = rsp_mine & rsp_corrected;
        assign ch_rsp_uncorrectable[PORT] = rsp_mine & rsp_uncorrectable;
      end

      mlg_arbiter #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH  (BANK_DEPTH)
      ) u_arbiter (
          .clk            (clk),
          .rst_n          (rst_n),
          .arb_decide_read(mem_cycle_r[0]),
          .arb_owner_ch   (mem_owner_ch_r),
          .arb_owner_scrub(mem_owner_scrub_r),
          .arb_owner_host (mem_owner_host_r),
          .ch_req_valid   (ch_valid),
          .ch_req_ready   (ch_ready),
          .ch_req_rmw     (ch_rmw),
          .ch_req_row     (ch_row),
          .ch_req_pos     (ch_pos),
          .ch_req_kcode   (ch_kcode),
          .clr_req_valid  (clr_valid),
          .clr_req_ready  (clr_ready),
          .clr_req_row    (clr_row),
          .scr_req_valid  (scr_req_valid[bank]),
          .scr_req_ready  (scr_req_ready[bank]),
          .scr_req_clear  (scr_req_clear[bank]),
          .scr_req_row    (scr_req_row[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .hst_req_valid  (hst_req_valid[bank]),
          .hst_req_ready  (hst_req_ready[bank]),
          .hst_req_write  (hst_req_write[bank]),
          .hst_req_row    (hst_req_row[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .bnk_rd_valid   (rd_valid),
          .bnk_rd_op      (rd_op),
          .bnk_rd_src     (rd_src),
          .bnk_rd_row     (rd_row),
          .bnk_rd_pos     (rd_pos),
          .bnk_rd_kcode   (rd_kcode),
          .bnk_wr_valid   (wr_valid),
          .bnk_wr_src     (wr_src),
          .bnk_wr_row     (wr_row),
          .bnk_wr_host    (wr_host)
      );

      mlg_bank #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH  (BANK_DEPTH)
      ) u_bank (
          .clk                  (clk),
          .rst_n                (rst_n),
          .bnk_rd_valid         (rd_valid),
          .bnk_rd_op            (rd_op),
          .bnk_rd_src           (rd_src),
          .bnk_rd_row           (rd_row),
          .bnk_rd_pos           (rd_pos),
          .bnk_rd_kcode         (rd_kcode),
          .bnk_wr_valid         (wr_valid),
          .bnk_wr_src           (wr_src),
          .bnk_wr_row           (wr_row),
          .bnk_wr_host          (wr_host),
          .bnk_wr_data          (hst_req_wdata[bank*DATA_W+:DATA_W]),
          .bnk_rsp_valid        (rsp_valid),
          .bnk_rsp_src          (rsp_src),
          .bnk_rsp_data         (rsp_data),
          .bnk_rsp_corrected    (rsp_corrected),
          .bnk_rsp_uncorrectable(rsp_uncorrectable),
          .bnk_hst_done         (hst_done),
          .bnk_busy_next        (mem_bank_busy[bank*NUM_CHANNELS+:NUM_CHANNELS])
      );

      // Scrubber and host responses
      assign rsp_host = rsp_valid & (rsp_src == SRC_HOST);
      assign scr_rsp_valid[bank] = rsp_valid & (rsp_src == SRC_SCRUB);
      assign scr_rsp_corrected[bank] = scr_rsp_valid[bank] & rsp_corrected;
      assign scr_rsp_uncorrectable[bank] = scr_rsp_valid[bank] & rsp_uncorrectable;
      assign hst_rsp_valid[bank] = rsp_host | hst_done;
      assign hst_rsp_data[bank*DATA_W+:DATA_W] = rsp_data;
      assign hst_rsp_corrected[bank] = rsp_host & rsp_corrected;
      assign hst_rsp_uncorrectable[bank] = rsp_host & rsp_uncorrectable;
    end
  endgenerate

  // Busy channels over all banks. The banks give their state one cycle
  // ahead, so the flop holds exactly the busy state of this cycle, and the
  // host's refusal logic starts from a flop instead of the bank pipelines
  // spread over the die.
  always @(*) begin
    mem_busy_next = {NUM_CHANNELS{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        mem_busy_next[c] = mem_busy_next[c] | mem_bank_busy[b*NUM_CHANNELS+c];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ch_busy_r <= {NUM_CHANNELS{1'b0}};
    end else begin
      mem_ch_busy_r <= mem_busy_next;
    end
  end

  assign mem_ch_busy = mem_ch_busy_r;

endmodule
