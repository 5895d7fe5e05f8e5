// Assertions bound into every mlg_hasher instance
module mlg_hasher_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_enable,
    input logic [  3:0] cfg_bands,
    input logic [  2:0] cfg_part_size,
    input logic         enc_out_valid,
    input logic         enc_out_ready,
    input logic [  1:0] enc_out_kind,
    input logic [ 63:0] enc_out_sig,
    input logic [  3:0] enc_out_bright,
    input logic [ 78:0] enc_out_meta,
    input logic         hsh_out_valid,
    input logic         hsh_out_ready,
    input logic [  1:0] hsh_out_kind,
    input logic [ 87:0] hsh_out_idx,
    input logic [191:0] hsh_out_pos,
    input logic [ 98:0] hsh_out_meta,
    input logic         hsh_full_r,
    input logic         hsh_done_r,
    input logic [  3:0] hsh_cycle_r
);

  localparam int MAX_BANDS = 8;
  localparam int IDX_W = 11;
  localparam int POS_W = 24;
  localparam int LAST_CYCLE = 11;
  // Acceptance to output valid, in cycles
  localparam int TILE_LATENCY = 12;
  localparam logic [1:0] KIND_TILE = 2'd0;

  logic [IDX_W-1:0] chk_idx_mask;
  assign chk_idx_mask = IDX_W'((64 << cfg_part_size) - 1);

  // Input stream from the encoder
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      enc_out_valid && !enc_out_ready |=> enc_out_valid);
  a_in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      enc_out_valid && !enc_out_ready |=>
      $stable(
      enc_out_kind
  ) && $stable(
      enc_out_sig
  ) && $stable(
      enc_out_bright
  ) && $stable(
      enc_out_meta
  ));

  // Output stream to learning control
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      hsh_out_valid && !hsh_out_ready |=> hsh_out_valid);
  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      hsh_out_valid && !hsh_out_ready |=>
      $stable(
      hsh_out_kind
  ) && $stable(
      hsh_out_idx
  ) && $stable(
      hsh_out_pos
  ) && $stable(
      hsh_out_meta
  ));

  // One item in the slot, taken only when it is empty
  a_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_ready == !hsh_full_r);
  a_done_full :
  assert property (@(posedge clk) disable iff (!rst_n) hsh_done_r |-> hsh_full_r);
  a_cycle_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hsh_full_r && !hsh_done_r |-> hsh_cycle_r >= 4'd1 && hsh_cycle_r <= 4'(LAST_CYCLE));

  // Latency bound of a tile
  a_tile_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      enc_out_valid && enc_out_ready && enc_out_kind == KIND_TILE |-> ##TILE_LATENCY hsh_out_valid);
  a_marker_next :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      enc_out_valid && enc_out_ready && enc_out_kind != KIND_TILE |=> hsh_out_valid);

  // Unused bands are zero and indexes stay inside the band slice
  for (genvar band = 0; band < MAX_BANDS; band++) begin : g_band
    a_band_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        hsh_out_valid && band >= cfg_bands |->
        hsh_out_idx[band*IDX_W+:IDX_W] == '0 && hsh_out_pos[band*POS_W+:POS_W] == '0);
    a_idx_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
        hsh_out_valid |-> (hsh_out_idx[band*IDX_W+:IDX_W] & ~chk_idx_mask) == '0);
  end

endmodule

bind mlg_hasher mlg_hasher_chk u_hasher_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .cfg_bands(cfg_bands),
    .cfg_part_size(cfg_part_size),
    .enc_out_valid(enc_out_valid),
    .enc_out_ready(enc_out_ready),
    .enc_out_kind(enc_out_kind),
    .enc_out_sig(enc_out_sig),
    .enc_out_bright(enc_out_bright),
    .enc_out_meta({
      enc_out_satcnt, enc_out_col, enc_out_row, enc_out_cfg, enc_out_flags, enc_out_invalid
    }),
    .hsh_out_valid(hsh_out_valid),
    .hsh_out_ready(hsh_out_ready),
    .hsh_out_kind(hsh_out_kind),
    .hsh_out_idx(hsh_out_idx),
    .hsh_out_pos(hsh_out_pos),
    .hsh_out_meta({
      hsh_out_bright,
      hsh_out_satcnt,
      hsh_out_col,
      hsh_out_row,
      hsh_out_cfg,
      hsh_out_flags,
      hsh_out_invalid,
      hsh_out_stamp
    }),
    .hsh_full_r(hsh_full_r),
    .hsh_done_r(hsh_done_r),
    .hsh_cycle_r(hsh_cycle_r)
);
