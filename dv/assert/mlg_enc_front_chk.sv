// Bound checkers for the encoder front end, conv1 and the pooled maps

module mlg_enc_front_chk #(
    parameter READ_PHASE = 1'b0,
    parameter PAIR_IN_TILE_W = 3,
    parameter LINE_W = 4,
    parameter EVENT_W = 15,
    parameter TILE_COORD_W = 6,
    parameter MAP_WORD_SEL_W = 2,
    parameter MAP_WORD_W = 49,
    parameter SUMS_PARITY_BIT = 30
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cfg_enable,
    input logic                      fe_phase_r,
    input logic                      fe_pair_s1,
    input logic                      fe_valid_s2,
    input logic                      fe_issue_s2,
    input logic                      fe_wr_valid_s5,
    input logic                      fe_hold_take,
    input logic                      fe_hold_valid_r,
    input logic                      fe_event_valid_s10,
    input logic [       EVENT_W-1:0] fe_event_s10,
    input logic                      fe_bits_valid_s10,
    input logic                      fe_tile_end_s9,
    input logic                      fe_tile_end_s11,
    input logic                      fe_pend_rd_s9,
    input logic                      fe_pend_wr_s12,
    input logic                      fe_pool_out_s11,
    input logic                      fe_sums_out_s12,
    input logic                      fe_map_wr_valid,
    input logic [MAP_WORD_SEL_W-1:0] fe_map_wr_word,
    input logic [    MAP_WORD_W-1:0] fe_map_wr_data,
    input logic                      fe_busy
);

  localparam logic [PAIR_IN_TILE_W-1:0] FIRST_WIN_PAIR = 2;
  localparam logic [LINE_W-1:0] FIRST_CONV_LINE = 5;
  localparam logic [MAP_WORD_SEL_W-1:0] SUMS_WORD = 3;

  logic [PAIR_IN_TILE_W-1:0] check_pair_s10;
  logic [LINE_W-1:0] check_line_s10;
  logic check_window_s10;

  assign check_pair_s10 = fe_event_s10[PAIR_IN_TILE_W-1:0];
  assign check_line_s10 = fe_event_s10[PAIR_IN_TILE_W+TILE_COORD_W+:LINE_W];
  assign check_window_s10 = fe_event_valid_s10 && check_line_s10[0] && check_line_s10 >= FIRST_CONV_LINE &&
      check_pair_s10 >= FIRST_WIN_PAIR;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !cfg_enable);

  // Line memory: one pair in stage 2, reads and writes on alternate cycles
  a_pair_slot :
  assert property (fe_pair_s1 |-> !fe_valid_s2 || fe_issue_s2)
  else $error("pair overwritten while waiting for a read cycle");

  a_read_phase :
  assert property (fe_issue_s2 |-> fe_phase_r == READ_PHASE)
  else $error("line memory read on a write cycle");

  a_write_phase :
  assert property (fe_wr_valid_s5 |-> fe_phase_r != READ_PHASE)
  else $error("line memory write on a read cycle");

  // A tile's line segment is held until its tile end takes it
  a_hold_free :
  assert property (fe_hold_take |-> !fe_hold_valid_r || fe_tile_end_s11)
  else $error("line segment sums overwritten before their tile end");

  a_hold_ready :
  assert property (fe_tile_end_s11 |-> fe_hold_valid_r)
  else $error("tile end without line segment sums");

  // Conv1 bits arrive exactly with the event of their window
  a_conv_align :
  assert property (fe_bits_valid_s10 == check_window_s10)
  else $error("conv1 bits out of step with the pair events");

  // Pending store: a read and a write never share the port
  a_pend_port :
  assert property (!(fe_pend_rd_s9 && fe_pend_wr_s12))
  else $error("pending store read and written in one cycle");

  a_tile_end_gap :
  assert property (fe_tile_end_s9 |=> !fe_tile_end_s9)
  else $error("two tile ends in consecutive cycles");

  // One map write per cycle, the sums word with its high bits zero
  a_map_one_write :
  assert property (!(fe_pool_out_s11 && fe_sums_out_s12))
  else $error("pooled row and sums word ready for the map in one cycle");

  a_sums_word :
  assert property (fe_map_wr_valid && fe_map_wr_word == SUMS_WORD |->
      fe_map_wr_data[MAP_WORD_W-1:SUMS_PARITY_BIT+1] == '0)
  else $error("sums word written with high bits set");

  a_busy :
  assert property (fe_valid_s2 || fe_hold_valid_r || fe_event_valid_s10 || fe_map_wr_valid |-> fe_busy)
  else $error("front end holds pixels but is not busy");

endmodule

module mlg_enc_conv1_chk #(
    parameter LANES = 8,
    parameter CONV1_TAPS = 9
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cfg_enable,
    input logic [2*LANES*CONV1_TAPS-1:0] cfg_conv1_kernels,
    input logic                          cv1_half_s1,
    input logic [  LANES*CONV1_TAPS-1:0] cv1_kernel_s1
);

  logic [LANES*CONV1_TAPS-1:0] check_kernel_s1;

  // Kernels of the half that stage 1 evaluates
  assign check_kernel_s1 = cv1_half_s1 ? cfg_conv1_kernels[LANES*CONV1_TAPS+:LANES*CONV1_TAPS] :
      cfg_conv1_kernels[0+:LANES*CONV1_TAPS];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The lane kernels are picked a cycle ahead, which is right only while the
  // kernels hold still, as the register lock keeps them while enabled
  a_kernels_locked :
  assert property (cfg_enable && $past(cfg_enable) |-> $stable(cfg_conv1_kernels))
  else $error("conv1 kernels changed while enabled");

  a_kernel_half :
  assert property ($past(rst_n) && $stable(cfg_conv1_kernels) |-> cv1_kernel_s1 == check_kernel_s1)
  else $error("conv1 lane kernels are not those of the half in stage 1");

endmodule

module mlg_enc_maps_chk #(
    parameter TILE_COORD_W = 6,
    parameter MAP_WORD_SEL_W = 2,
    parameter MAP_ADDR_W = 9
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enc_acc_half,
    input logic                      fe_map_wr_valid,
    input logic [  TILE_COORD_W-1:0] fe_map_wr_tile,
    input logic [MAP_WORD_SEL_W-1:0] fe_map_wr_word,
    input logic                      cv2_map_rd_req,
    input logic                      map_rd_grant,
    input logic                      map_rd_valid,
    input logic                      map_ram_ce,
    input logic [    MAP_ADDR_W-1:0] map_ram_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Front-end writes are never stalled and land in the accumulating half
  a_write_taken :
  assert property (fe_map_wr_valid |-> map_ram_ce &&
      map_ram_addr == {enc_acc_half, fe_map_wr_tile, fe_map_wr_word})
  else $error("pooled map write not taken at once");

  // Conv2 gets every cycle without a write, and reads the other half
  a_grant :
  assert property (map_rd_grant == (cv2_map_rd_req && !fe_map_wr_valid))
  else $error("map read grant wrong for the port state");

  a_read_half :
  assert property (map_rd_grant |-> map_ram_ce && map_ram_addr[MAP_ADDR_W-1] != enc_acc_half)
  else $error("conv2 read of the accumulating half");

  // Read data two cycles after the grant, and only then
  a_read_valid :
  assert property (map_rd_grant |-> ##2 map_rd_valid)
  else $error("map read data missing two cycles after the grant");

  a_read_grant :
  assert property (map_rd_valid |-> $past(map_rd_grant, 2))
  else $error("map read data without a grant two cycles before");

endmodule

bind mlg_enc_front mlg_enc_front_chk #(
    .READ_PHASE     (READ_PHASE),
    .PAIR_IN_TILE_W (PAIR_IN_TILE_W),
    .LINE_W         (LINE_W),
    .EVENT_W        (EVENT_W),
    .TILE_COORD_W   (TILE_COORD_W),
    .MAP_WORD_SEL_W (MAP_WORD_SEL_W),
    .MAP_WORD_W     (MAP_WORD_W),
    .SUMS_PARITY_BIT(SUMS_PARITY_BIT)
) u_enc_front_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_enable        (cfg_enable),
    .fe_phase_r        (fe_phase_r),
    .fe_pair_s1        (fe_pair_s1),
    .fe_valid_s2       (fe_valid_s2),
    .fe_issue_s2       (fe_issue_s2),
    .fe_wr_valid_s5    (fe_wr_valid_s5),
    .fe_hold_take      (fe_hold_take),
    .fe_hold_valid_r   (fe_hold_valid_r),
    .fe_event_valid_s10(fe_event_valid_s10),
    .fe_event_s10      (fe_event_s10),
    .fe_bits_valid_s10 (fe_bits_valid_s10),
    .fe_tile_end_s9    (fe_tile_end_s9),
    .fe_tile_end_s11   (fe_tile_end_s11),
    .fe_pend_rd_s9     (fe_pend_rd_s9),
    .fe_pend_wr_s12    (fe_pend_wr_s12),
    .fe_pool_out_s11   (fe_pool_out_s11),
    .fe_sums_out_s12   (fe_sums_out_s12),
    .fe_map_wr_valid   (fe_map_wr_valid),
    .fe_map_wr_word    (fe_map_wr_word),
    .fe_map_wr_data    (fe_map_wr_data),
    .fe_busy           (fe_busy)
);

bind mlg_enc_conv1 mlg_enc_conv1_chk #(
    .LANES     (LANES),
    .CONV1_TAPS(CONV1_TAPS)
) u_enc_conv1_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_enable       (cfg_enable),
    .cfg_conv1_kernels(cfg_conv1_kernels),
    .cv1_half_s1      (cv1_half_s1),
    .cv1_kernel_s1    (cv1_kernel_s1)
);

bind mlg_enc_maps mlg_enc_maps_chk #(
    .TILE_COORD_W  (TILE_COORD_W),
    .MAP_WORD_SEL_W(MAP_WORD_SEL_W),
    .MAP_ADDR_W    (MAP_ADDR_W)
) u_enc_maps_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enc_acc_half   (enc_acc_half),
    .fe_map_wr_valid(fe_map_wr_valid),
    .fe_map_wr_tile (fe_map_wr_tile),
    .fe_map_wr_word (fe_map_wr_word),
    .cv2_map_rd_req (cv2_map_rd_req),
    .map_rd_grant   (map_rd_grant),
    .map_rd_valid   (map_rd_valid),
    .map_ram_ce     (map_ram_ce),
    .map_ram_addr   (map_ram_addr)
);
