// Bound checkers of the compressor's ingest and predictor

module mlg_cmp_ingest_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       til_tuser,
    input logic       til_tvalid,
    input logic       til_tready,
    input logic       cfg_enable,
    input logic [1:0] ing_state_r,
    input logic       ing_admit,
    input logic       ing_beat_valid,
    input logic [6:0] ing_beat_index,
    input logic       ing_end_valid,
    input logic       ing_end_drop,
    input logic       ing_tile_accepted,
    input logic [8:0] ing_drop_event,
    input logic       ing_busy
);

  localparam logic [1:0] ST_WAIT = 2'd0;
  localparam logic [1:0] ST_TILE = 2'd2;
  localparam logic [6:0] BEAT_LAST = 7'd127;
  // Drop kinds that end an open tile: DESC_IN_TILE, EARLY_LAST,
  // MISSING_LAST, PIXEL_RANGE and DISABLED
  localparam logic [8:0] TILE_DROPS = 9'b1_0100_1110;

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Ready
  a_ready_reset :
  assert property (@(posedge clk) chk_started && !rst_n |-> !til_tready)
  else $error("cmp ingest: til_tready high in reset");

  a_ready_disabled :
  assert property (@(posedge clk) rst_n && !cfg_enable |-> til_tready)
  else $error("cmp ingest: til_tready low while disabled");

  a_stall_descriptor_only :
  assert property (@(posedge clk) rst_n && !til_tready |-> til_tuser)
  else $error("cmp ingest: a pixel beat stalled");

  // Input state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ing_state_r != 2'd3)
  else $error("cmp ingest: illegal input state");

  a_disabled_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cfg_enable
  ) |-> ing_state_r == ST_WAIT)
  else $error("cmp ingest: input not waiting after a disabled cycle");

  a_busy_in_tile :
  assert property (@(posedge clk) disable iff (!rst_n) ing_state_r == ST_TILE |-> ing_busy)
  else $error("cmp ingest: a tile is open but ingest is not busy");

  // Beats of a tile run in order from 0, and a good end comes with beat 127
  logic [7:0] chk_next_index;
  logic       chk_open;
  logic       chk_open_next;

  assign chk_open_next = (chk_open & ~ing_end_valid) | ing_admit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_index <= 8'd0;
      chk_open       <= 1'b0;
    end else begin
      chk_open <= chk_open_next;
      if (ing_admit) chk_next_index <= 8'd0;
      else if (ing_beat_valid) chk_next_index <= chk_next_index + 8'd1;
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ing_beat_valid |->
      chk_open && !ing_admit && {1'b0, ing_beat_index} == chk_next_index)
  else $error("cmp ingest: beat %0d out of order or outside a tile", ing_beat_index);

  a_end_of_open_tile :
  assert property (@(posedge clk) disable iff (!rst_n) ing_end_valid |-> chk_open)
  else $error("cmp ingest: end marker without an admitted tile");

  a_good_end_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ing_end_valid && !ing_end_drop |->
      ing_beat_valid && ing_beat_index == BEAT_LAST)
  else $error("cmp ingest: good end without beat 127");

  a_drop_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ing_end_valid && ing_end_drop |->
      !ing_beat_valid)
  else $error("cmp ingest: a drop end shares its cycle with a beat");

  // Events
  a_accepted_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_tile_accepted == (ing_end_valid && !ing_end_drop))
  else $error("cmp ingest: TILES_ACCEPTED event does not match the good end");

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_end_valid && ing_end_drop) == ((ing_drop_event & TILE_DROPS) != '0))
  else $error("cmp ingest: drop end without its drop kind, or the reverse");

  a_one_tile_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ing_drop_event & TILE_DROPS))
  else $error("cmp ingest: one tile dropped for two reasons");

  c_desc_in_tile_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) ing_drop_event[1] && ing_drop_event[7:4] != '0);
  c_disabled_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ing_drop_event[8]);
  c_descriptor_stall :
  cover property (@(posedge clk) disable iff (!rst_n) til_tvalid && !til_tready);

endmodule

module mlg_cmp_predict_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_beat_valid,
    input logic [ 6:0] ing_beat_index,
    input logic        ing_end_valid,
    input logic        ing_end_drop,
    input logic        prd_valid,
    input logic [23:0] prd_delta,
    input logic [ 6:0] prd_index,
    input logic        prd_end_valid,
    input logic        prd_end_drop,
    input logic        prd_busy
);

  // Fixed latency of two cycles for items and ends alike
  logic [1:0] chk_run_cycles;
  logic chk_settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_run_cycles <= 2'd0;
    else if (chk_run_cycles != 2'd3) chk_run_cycles <= chk_run_cycles + 2'd1;
  end

  assign chk_settled = rst_n && chk_run_cycles >= 2'd2;

  a_item_latency :
  assert property (@(posedge clk) chk_settled |-> prd_valid == $past(
      ing_beat_valid, 2
  ) && (!prd_valid || prd_index == $past(
      ing_beat_index, 2
  )))
  else $error("cmp predict: item not two cycles behind its beat");

  a_end_latency :
  assert property (@(posedge clk) chk_settled |-> prd_end_valid == $past(
      ing_end_valid, 2
  ) && (!prd_end_valid || prd_end_drop == $past(
      ing_end_drop, 2
  )))
  else $error("cmp predict: end marker not two cycles behind");

  a_reference_zero :
  assert property (@(posedge clk) disable iff (!rst_n) prd_valid && prd_index == 7'd0 |->
      prd_delta[11:0] == 12'd0)
  else $error("cmp predict: reference sample with a nonzero mapped value");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) prd_valid || prd_end_valid |-> prd_busy)
  else $error("cmp predict: an item in the pipeline but not busy");

endmodule

bind mlg_cmp_ingest mlg_cmp_ingest_chk u_ingest_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .til_tuser        (til_tuser),
    .til_tvalid       (til_tvalid),
    .til_tready       (til_tready),
    .cfg_enable       (cfg_enable),
    .ing_state_r      (ing_state_r),
    .ing_admit        (ing_admit),
    .ing_beat_valid   (ing_beat_valid),
    .ing_beat_index   (ing_beat_index),
    .ing_end_valid    (ing_end_valid),
    .ing_end_drop     (ing_end_drop),
    .ing_tile_accepted(ing_tile_accepted),
    .ing_drop_event   (ing_drop_event),
    .ing_busy         (ing_busy)
);

bind mlg_cmp_predict mlg_cmp_predict_chk u_predict_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_beat_valid(ing_beat_valid),
    .ing_beat_index(ing_beat_index),
    .ing_end_valid (ing_end_valid),
    .ing_end_drop  (ing_end_drop),
    .prd_valid     (prd_valid),
    .prd_delta     (prd_delta),
    .prd_index     (prd_index),
    .prd_end_valid (prd_end_valid),
    .prd_end_drop  (prd_end_drop),
    .prd_busy      (prd_busy)
);
