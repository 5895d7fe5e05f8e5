// Assertions for conv2

module mlg_enc_conv2_chk #(
    parameter TILE_COORD_W   = 6,
    parameter MAP_WORD_SEL_W = 2,
    parameter MAX_CYCLES     = 80
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cfg_enable,
    input logic                      enc_row_start,
    input logic                      enc_tile_go,
    input logic                      cv2_tile_start,
    input logic [  TILE_COORD_W-1:0] cv2_tile_col,
    input logic                      cv2_busy,
    input logic                      cv2_map_rd_req,
    input logic [  TILE_COORD_W-1:0] cv2_map_rd_tile,
    input logic [MAP_WORD_SEL_W-1:0] cv2_map_rd_word,
    input logic                      map_rd_grant,
    input logic                      map_rd_valid,
    input logic                      cv2_w_start,
    input logic                      cv2_stream,
    input logic                      wt_row_valid,
    input logic                      cv2_row_take,
    input logic                      cv2_maps_in,
    input logic                      cv2_sums_in,
    input logic                      cv2_res_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !cfg_enable);

  // Start only when idle and allowed, and finish in time
  a_start_rule :
  assert property (cv2_tile_start |-> !cv2_busy && enc_tile_go);
  a_start_busy :
  assert property (cv2_tile_start |=> cv2_busy);
  a_result_time :
  assert property (cv2_tile_start |-> ##[1:MAX_CYCLES] cv2_res_valid);
  a_result_ends_tile :
  assert property (cv2_res_valid |-> !cv2_busy && $past(cv2_busy));
  a_first_column :
  assert property (enc_row_start && !cv2_busy |-> cv2_tile_col == '0);

  // Map reads hold until granted, and data comes two cycles later
  a_req_held :
  assert property (cv2_map_rd_req && !map_rd_grant |=> cv2_map_rd_req && $stable(
      cv2_map_rd_tile
  ) && $stable(
      cv2_map_rd_word
  ));
  a_grant_needs_req :
  assert property (map_rd_grant |-> cv2_map_rd_req);
  a_req_in_tile :
  assert property (cv2_map_rd_req |-> cv2_busy);
  a_map_data_time :
  assert property (map_rd_grant |-> ##2 map_rd_valid);
  a_map_data_asked :
  assert property (map_rd_valid |-> $past(map_rd_grant, 2));

  // One weight stream per tile, after the pooled rows and before the sums are needed
  a_stream_in_tile :
  assert property (cv2_w_start |-> cv2_busy && !cv2_stream);
  a_rows_after_map :
  assert property (cv2_row_take |-> cv2_maps_in);
  a_sums_before_result :
  assert property (cv2_res_valid |-> $past(cv2_sums_in));
  a_rows_only_in_stream :
  assert property (wt_row_valid && cv2_busy && !cv2_w_start |-> cv2_stream);

endmodule

bind mlg_enc_conv2 mlg_enc_conv2_chk #(
    .TILE_COORD_W  (TILE_COORD_W),
    .MAP_WORD_SEL_W(MAP_WORD_SEL_W),
    .MAX_CYCLES    (CONV2_MAX_CYCLES)
) u_enc_conv2_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .enc_row_start(enc_row_start),
    .enc_tile_go(enc_tile_go),
    .cv2_tile_start(cv2_tile_start),
    .cv2_tile_col(cv2_tile_col),
    .cv2_busy(cv2_busy),
    .cv2_map_rd_req(cv2_map_rd_req),
    .cv2_map_rd_tile(cv2_map_rd_tile),
    .cv2_map_rd_word(cv2_map_rd_word),
    .map_rd_grant(map_rd_grant),
    .map_rd_valid(map_rd_valid),
    .cv2_w_start(cv2_w_start),
    .cv2_stream(cv2_stream_r),
    .wt_row_valid(wt_row_valid),
    .cv2_row_take(cv2_row_take),
    .cv2_maps_in    ((~cv2_req_active_r | (cv2_req_word_r == MAP_SUMS_WORD)) &
        ~(cv2_tag_valid_s1 & (cv2_tag_word_s1 != MAP_SUMS_WORD)) &
        ~(cv2_tag_valid_s2 & (cv2_tag_word_s2 != MAP_SUMS_WORD))),
    .cv2_sums_in(~cv2_req_active_r & ~cv2_tag_valid_s1 & ~cv2_tag_valid_s2),
    .cv2_res_valid(cv2_res_valid)
);
