// Learning control and the clear engine of the watched channel, shared by the
// presence proofs. The including wrapper drives the requests' ready, the read
// responses and mem_ch_busy.

  // Learning control and clear engine
  logic                       hsh_out_ready;
  logic [      NUM_BANKS-1:0] lrn_req_valid;
  logic [      NUM_BANKS-1:0] lrn_req_ready;
  logic [      NUM_BANKS-1:0] lrn_req_rmw;
  logic [NUM_BANKS*ROW_W-1:0] lrn_req_row;
  logic [              191:0] lrn_req_pos;
  logic [               15:0] lrn_req_kcode;
  logic [      NUM_BANKS-1:0] mem_rsp_valid;
  logic [              511:0] mem_rsp_data;
  logic [      NUM_BANKS-1:0] mem_rsp_corrected;
  logic [      NUM_BANKS-1:0] mem_rsp_uncorrectable;
  logic [   NUM_CHANNELS-1:0] mem_ch_busy;
  logic                       lrn_clear_start;
  logic                       lrn_clear_half;
  logic                       scb_clear_busy;
  logic                       lrn_active_half;
  logic                       lrn_shadow_on;
  logic                       lrn_busy;
  logic                       lrn_insert;
  logic [      NUM_BANKS-1:0] clr_req_valid;
  logic [      NUM_BANKS-1:0] clr_req_ready;
  logic [NUM_BANKS*ROW_W-1:0] clr_req_row;

  mlg_learn #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_learn (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_enable           (cfg_enable),
      .cfg_bands            (cfg_bands),
      .cfg_kcode            (cfg_kcode),
      .cfg_part_base        (cfg_part_base),
      .cfg_part_size        (cfg_part_size),
      .cfg_width_tiles      (cfg_width_tiles),
      .cfg_height_tiles     (cfg_height_tiles),
      .hsh_out_valid        (hsh_out_valid),
      .hsh_out_ready        (hsh_out_ready),
      .hsh_out_kind         (hsh_out_kind),
      .hsh_out_idx          (hsh_out_idx),
      .hsh_out_pos          (hsh_out_pos),
      .hsh_out_bright       (4'd0),
      .hsh_out_satcnt       (hsh_out_satcnt),
      .hsh_out_col          (6'd0),
      .hsh_out_row          (6'd0),
      .hsh_out_cfg          (hsh_out_cfg),
      .hsh_out_flags        (3'd0),
      .hsh_out_invalid      (1'b0),
      .hsh_out_stamp        (16'd0),
      .lrn_req_valid        (lrn_req_valid),
      .lrn_req_ready        (lrn_req_ready),
      .lrn_req_rmw          (lrn_req_rmw),
      .lrn_req_row          (lrn_req_row),
      .lrn_req_pos          (lrn_req_pos),
      .lrn_req_kcode        (lrn_req_kcode),
      .mem_rsp_valid        (mem_rsp_valid),
      .mem_rsp_data         (mem_rsp_data),
      .mem_rsp_corrected    (mem_rsp_corrected),
      .mem_rsp_uncorrectable(mem_rsp_uncorrectable),
      .mem_ch_busy          (mem_ch_busy[0]),
      .lrn_clear_start      (lrn_clear_start),
      .lrn_clear_half       (lrn_clear_half),
      .scb_clear_busy       (scb_clear_busy),
      .lrn_out_valid        (),
      .lrn_out_ready        (lrn_out_ready),
      .lrn_out_kind         (),
      .lrn_out_score        (),
      .lrn_out_invalid      (),
      .lrn_out_bright       (),
      .lrn_out_col          (),
      .lrn_out_row          (),
      .lrn_out_cfg          (),
      .lrn_out_flags        (),
      .lrn_out_stamp        (),
      .lrn_active_half      (lrn_active_half),
      .lrn_shadow_on        (lrn_shadow_on),
      .lrn_busy             (lrn_busy),
      .lrn_insert           (lrn_insert),
      .lrn_lookup_corr_cnt  (),
      .lrn_lookup_unc_cnt   (),
      .lrn_insert_corr_cnt  (),
      .lrn_insert_unc_cnt   (),
      .lrn_swap             (),
      .lrn_swap_deferred    (),
      .lrn_swap_pending     (),
      .lrn_tmr_fix          ()
  );

  mlg_clear_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .scb_start    (lrn_clear_start),
      .scb_whole    (1'b0),
      .scb_half     (lrn_clear_half),
      .cfg_part_base(cfg_part_base),
      .cfg_part_size(cfg_part_size),
      .clr_req_valid(clr_req_valid),
      .clr_req_ready(clr_req_ready),
      .clr_req_row  (clr_req_row),
      .scb_busy     (scb_clear_busy)
  );
