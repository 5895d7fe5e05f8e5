// Names of the bank 0 ports of mlg_memory (u_memory) shared by the grant-order
// and presence proofs. The including wrapper assigns the channel fields.

  // Bank 0 ports
  logic [NUM_CHANNELS-1:0] valid;
  logic [NUM_CHANNELS-1:0] ready;
  logic [NUM_CHANNELS-1:0] rmw;
  logic [ROW_W-1:0] row[NUM_CHANNELS];
  logic [23:0] pos[NUM_CHANNELS];
  logic [1:0] kcode[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] rsp_valid;
  logic [63:0] rsp_data[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] rsp_unc;
  logic [NUM_CHANNELS-1:0] clr_valid;
  logic [NUM_CHANNELS-1:0] clr_ready;
  logic [ROW_W-1:0] clr_row[NUM_CHANNELS];

  // Scrubber and host at bank 0
  logic scr_valid;
  logic scr_ready;
  logic scr_clear;
  logic [ROW_W-1:0] scr_row;
  logic hst_valid;
  logic hst_ready;
  logic hst_write;
  logic [ROW_W-1:0] hst_row;
  logic [63:0] hst_wdata;
  assign scr_valid = scr_req_valid[0];
  assign scr_ready = scr_req_ready[0];
  assign scr_clear = scr_req_clear[0];
  assign scr_row   = scr_req_row[0+:ROW_W];
  assign hst_valid = hst_req_valid[0];
  assign hst_ready = hst_req_ready[0];
  assign hst_write = hst_req_write[0];
  assign hst_row   = hst_req_row[0+:ROW_W];
  assign hst_wdata = hst_req_wdata[0+:64];
