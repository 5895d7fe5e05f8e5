// Assertions bound into every mlg_learn instance
module mlg_learn_chk #(
    parameter  int BANK_DEPTH = 4096,
    localparam int BANK_ROW_W = (BANK_DEPTH > 1024) ? 12 : 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cfg_enable,
    input logic [             3:0] cfg_bands,
    input logic [             4:0] cfg_part_base,
    input logic [             2:0] cfg_part_size,
    input logic [             6:0] cfg_width_tiles,
    input logic [             6:0] cfg_height_tiles,
    input logic                    hsh_out_valid,
    input logic                    hsh_out_ready,
    input logic [             1:0] hsh_out_kind,
    input logic [            87:0] hsh_out_idx,
    input logic [           191:0] hsh_out_pos,
    input logic [            98:0] hsh_out_meta,
    input logic [            53:0] hsh_out_cfg,
    input logic [             7:0] lrn_req_valid,
    input logic [             7:0] lrn_req_ready,
    input logic [             7:0] lrn_req_rmw,
    input logic [8*BANK_ROW_W-1:0] lrn_req_row,
    input logic [           191:0] lrn_req_pos,
    input logic [            15:0] lrn_req_kcode,
    input logic [             7:0] mem_rsp_valid,
    input logic                    lrn_out_valid,
    input logic                    lrn_out_ready,
    input logic [             1:0] lrn_out_kind,
    input logic [             3:0] lrn_out_score,
    input logic [            89:0] lrn_out_meta,
    input logic                    lrn_active_half,
    input logic                    lrn_shadow_on,
    input logic                    lrn_swap_wait,
    input logic                    lrn_busy,
    input logic                    lrn_swap,
    input logic                    lrn_clear_start,
    input logic                    lrn_clear_half,
    input logic                    scb_clear_busy,
    input logic [             2:0] lrn_state_r,
    input logic [            15:0] lrn_pend_cnt_r,
    input logic [            15:0] lrn_ins_cnt_r,
    input logic [             7:0] lrn_shadow_need_r,
    input logic [             7:0] lrn_look_wait_r,
    input logic                    lrn_pend_any
);

  localparam int NUM_BANKS = 8;
  localparam int PEND_MAX = 3;
  localparam int CLEAR_BUSY_DELAY = 4;
  localparam logic [1:0] KIND_TILE = 2'd0;
  localparam logic [1:0] KIND_END = 2'd1;
  localparam int F_AGING = 1;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DRAIN = 3'd4;

  // Partition and half limits in bank rows
  int unsigned chk_part_row;
  int unsigned chk_half_rows;
  int unsigned chk_active_row;
  int unsigned chk_shadow_row;
  assign chk_part_row   = int'(cfg_part_base) * 128;
  assign chk_half_rows  = 64 << cfg_part_size;
  assign chk_active_row = chk_part_row + (lrn_active_half ? chk_half_rows : 0);
  assign chk_shadow_row = chk_part_row + (lrn_active_half ? 0 : chk_half_rows);

  logic chk_lookup_any;
  logic chk_insert_any;
  assign chk_lookup_any = |(lrn_req_valid & ~lrn_req_rmw);
  assign chk_insert_any = |(lrn_req_valid & lrn_req_rmw);

  // Clear of this channel started but not yet seen busy
  logic chk_clear_started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_clear_started <= 1'b0;
    else if (lrn_clear_start) chk_clear_started <= 1'b1;
    else if (scb_clear_busy) chk_clear_started <= 1'b0;
  end

  // Hold-off in complete frames, max(1, ceil(P / (W * H)))
  int unsigned chk_part_words;
  int unsigned chk_frame_pixels;
  int unsigned chk_hold_frames;
  assign chk_part_words   = 32'd1024 << cfg_part_size;
  assign chk_frame_pixels = 32'd256 * cfg_width_tiles * cfg_height_tiles;
  always_comb begin
    if (chk_frame_pixels == 0) chk_hold_frames = 32'hFFFF_FFFF;
    else if (chk_part_words <= chk_frame_pixels) chk_hold_frames = 1;
    else chk_hold_frames = (chk_part_words + chk_frame_pixels - 1) / chk_frame_pixels;
  end

  // Frame boundaries and the decision taken at them, seen a cycle later
  logic chk_accept;
  logic chk_boundary;
  logic chk_open_r;
  logic chk_decided_r;
  logic chk_decided_end_r;
  logic chk_decided_aging_r;
  logic chk_decided_holdoff_r;
  logic chk_decided_wait_r;
  logic chk_take;
  assign chk_accept = hsh_out_valid && hsh_out_ready && cfg_enable;
  assign chk_boundary = chk_accept && !chk_open_r;
  assign chk_take = chk_decided_r && lrn_swap_wait && !chk_decided_wait_r;

  // Hold-off from a taken swap until HOLD frames have ended without an
  // abort. A frame that is only an end marker can take the swap and end in
  // one item, so it is counted once the take shows.
  logic chk_holdoff_r;
  logic chk_holdoff_next;
  int unsigned chk_complete_r;
  int unsigned chk_complete_next;
  always_comb begin
    chk_holdoff_next  = chk_holdoff_r;
    chk_complete_next = chk_complete_r;
    if (chk_take) begin
      chk_holdoff_next  = 1'b1;
      chk_complete_next = chk_decided_end_r ? 1 : 0;
    end
    if (chk_accept && hsh_out_kind == KIND_END && chk_holdoff_next)
      chk_complete_next = chk_complete_next + 1;
    if (chk_complete_next >= chk_hold_frames) chk_holdoff_next = 1'b0;
    if (!cfg_enable) chk_holdoff_next = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_r <= 1'b0;
      chk_decided_r <= 1'b0;
      chk_decided_end_r <= 1'b0;
      chk_decided_aging_r <= 1'b0;
      chk_decided_holdoff_r <= 1'b0;
      chk_decided_wait_r <= 1'b0;
      chk_holdoff_r <= 1'b0;
      chk_complete_r <= 0;
    end else begin
      if (!cfg_enable) chk_open_r <= 1'b0;
      else if (chk_accept) chk_open_r <= (hsh_out_kind == KIND_TILE);
      chk_decided_r <= chk_boundary;
      if (chk_boundary) begin
        chk_decided_end_r <= (hsh_out_kind == KIND_END);
        chk_decided_aging_r <= hsh_out_cfg[F_AGING];
        chk_decided_holdoff_r <= chk_holdoff_r;
        chk_decided_wait_r <= lrn_swap_wait;
      end
      chk_holdoff_r  <= chk_holdoff_next;
      chk_complete_r <= chk_complete_next;
    end
  end

  // Input stream from the hasher
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      hsh_out_valid && !hsh_out_ready |=> hsh_out_valid);
  a_in_data_stable :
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
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      hsh_out_ready && cfg_enable |-> lrn_state_r == ST_IDLE && !lrn_out_valid);

  // Output stream to the scorer
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      lrn_out_valid && !lrn_out_ready |=> lrn_out_valid);
  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_enable)
      lrn_out_valid && !lrn_out_ready |=>
      $stable(
      lrn_out_kind
  ) && $stable(
      lrn_out_score
  ) && $stable(
      lrn_out_meta
  ));
  a_out_score_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrn_out_valid && lrn_out_kind == KIND_TILE |-> lrn_out_score <= cfg_bands);

  // Lookups wait for every insert grant of the tile before
  a_lookup_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_lookup_any |-> !chk_insert_any && lrn_shadow_need_r == '0);

  // Status
  a_busy_pending :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_pend_any || lrn_state_r != ST_IDLE |-> lrn_busy);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_state_r <= ST_DRAIN);
  a_half_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(lrn_active_half) |-> lrn_swap);
  a_clear_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_clear_start |-> !scb_clear_busy);
  a_clear_start_half :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_clear_start |-> lrn_clear_half != lrn_active_half);
  a_no_swap_in_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) chk_take |-> !chk_decided_holdoff_r);
  a_shadow_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_decided_r |-> lrn_shadow_on == (chk_decided_aging_r && !chk_take && !chk_decided_holdoff_r));
  a_clear_busy_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrn_clear_start |-> ##[1:CLEAR_BUSY_DELAY] scb_clear_busy);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [BANK_ROW_W-1:0] chk_row;
    assign chk_row = lrn_req_row[b*BANK_ROW_W+:BANK_ROW_W];

    // Request handshake
    a_req_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] && !lrn_req_ready[b] && cfg_enable |=> lrn_req_valid[b]);
    a_req_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] && !lrn_req_ready[b] && cfg_enable |=>
        $stable(
        lrn_req_rmw[b]
    ) && $stable(
        lrn_req_row[b*BANK_ROW_W+:BANK_ROW_W]
    ) && $stable(
        lrn_req_pos[b*24+:24]
    ) && $stable(
        lrn_req_kcode[b*2+:2]
    ));
    a_req_dropped :
    assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |=> !lrn_req_valid[b]);

    // Band in use, row inside the partition, lookups in the active half
    a_req_band :
    assert property (@(posedge clk) disable iff (!rst_n) lrn_req_valid[b] |-> b < cfg_bands);
    a_req_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] |-> chk_row >= chk_part_row && chk_row < chk_part_row + 2 * chk_half_rows);
    a_lookup_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] && !lrn_req_rmw[b] |->
        chk_row >= chk_active_row && chk_row < chk_active_row + chk_half_rows);

    // No shadow insert while that half is being cleared
    a_shadow_not_clearing :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] && lrn_req_rmw[b] &&
        chk_row >= chk_shadow_row && chk_row < chk_shadow_row + chk_half_rows |->
        !scb_clear_busy && !chk_clear_started);

    // Outstanding responses
    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_rsp_valid[b] |-> lrn_pend_cnt_r[b*2+:2] != 2'd0);
    a_pend_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_req_valid[b] && lrn_req_ready[b] && !mem_rsp_valid[b] |-> lrn_pend_cnt_r[b*2+:2] != 2'(PEND_MAX));
    a_ins_within_pend :
    assert property (@(posedge clk) disable iff (!rst_n)
        lrn_ins_cnt_r[b*2+:2] <= lrn_pend_cnt_r[b*2+:2]);
    a_look_wait_band :
    assert property (@(posedge clk) disable iff (!rst_n) lrn_look_wait_r[b] |-> b < cfg_bands);
  end

endmodule

bind mlg_learn mlg_learn_chk #(
    .BANK_DEPTH(BANK_DEPTH)
) u_learn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_enable(cfg_enable),
    .cfg_bands(cfg_bands),
    .cfg_part_base(cfg_part_base),
    .cfg_part_size(cfg_part_size),
    .cfg_width_tiles(cfg_width_tiles),
    .cfg_height_tiles(cfg_height_tiles),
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
    .hsh_out_cfg(hsh_out_cfg),
    .lrn_req_valid(lrn_req_valid),
    .lrn_req_ready(lrn_req_ready),
    .lrn_req_rmw(lrn_req_rmw),
    .lrn_req_row(lrn_req_row),
    .lrn_req_pos(lrn_req_pos),
    .lrn_req_kcode(lrn_req_kcode),
    .mem_rsp_valid(mem_rsp_valid),
    .lrn_out_valid(lrn_out_valid),
    .lrn_out_ready(lrn_out_ready),
    .lrn_out_kind(lrn_out_kind),
    .lrn_out_score(lrn_out_score),
    .lrn_out_meta({
      lrn_out_invalid,
      lrn_out_bright,
      lrn_out_col,
      lrn_out_row,
      lrn_out_cfg,
      lrn_out_flags,
      lrn_out_stamp
    }),
    .lrn_active_half(lrn_active_half),
    .lrn_shadow_on(lrn_shadow_on),
    .lrn_swap_wait(lrn_swap_wait),
    .lrn_busy(lrn_busy),
    .lrn_swap(lrn_swap),
    .lrn_clear_start(lrn_clear_start),
    .lrn_clear_half(lrn_clear_half),
    .scb_clear_busy(scb_clear_busy),
    .lrn_state_r(lrn_state_r),
    .lrn_pend_cnt_r(lrn_pend_cnt_r),
    .lrn_ins_cnt_r(lrn_ins_cnt_r),
    .lrn_shadow_need_r(lrn_shadow_need_r),
    .lrn_look_wait_r(lrn_look_wait_r),
    .lrn_pend_any(lrn_pend_any)
);
