// Partition containment of one channel's lookups and inserts
//
// The hasher and learning control run on free encoder items, memory answers
// and configuration. The memory has no partition ports, so we check the rows
// at the request ports: every request of a band in use lies in the channel's
// partition, and every lookup lies in the active half.
module mlg_learn_contain_fv #(
    parameter int NUM_CHANNELS = 1,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic        cfg_enable,
    input logic [31:0] cfg_hash_seed,
    input logic [ 3:0] cfg_bands,
    input logic [ 1:0] cfg_kcode,
    input logic [ 4:0] cfg_part_base,
    input logic [ 2:0] cfg_part_size,
    input logic [ 6:0] cfg_width_tiles,
    input logic [ 6:0] cfg_height_tiles,
    input logic [15:0] core_time,

    // Encoder items
    input logic         enc_out_valid,
    input logic [  1:0] enc_out_kind,
    input logic [ 63:0] enc_out_sig,
    input logic [  3:0] enc_out_bright,
    input logic [  8:0] enc_out_satcnt,
    input logic [  5:0] enc_out_col,
    input logic [  5:0] enc_out_row,
    input logic [ 53:0] enc_out_cfg,
    input logic [  2:0] enc_out_flags,
    input logic         enc_out_invalid,
    // Memory and clear engine
    input logic [  7:0] lrn_req_ready,
    input logic [  7:0] mem_rsp_valid,
    input logic [511:0] mem_rsp_data,
    input logic [  7:0] mem_rsp_corrected,
    input logic [  7:0] mem_rsp_uncorrectable,
    input logic         mem_ch_busy,
    input logic         scb_clear_busy,
    input logic         lrn_out_ready
);

  localparam int NUM_BANKS = 8;
  localparam int ROW_W = (BANK_DEPTH > 1024) ? 12 : 10;
  localparam int UNIT_ROWS = 1024 / NUM_BANKS;
  localparam int MEMORY_UNITS = BANK_DEPTH * NUM_BANKS / 1024;

  // Hasher to learning control
  logic                       hsh_out_valid;
  logic                       hsh_out_ready;
  logic                       enc_out_ready;
  logic [                1:0] hsh_out_kind;
  logic [               87:0] hsh_out_idx;
  logic [              191:0] hsh_out_pos;
  logic [                3:0] hsh_out_bright;
  logic [                8:0] hsh_out_satcnt;
  logic [                5:0] hsh_out_col;
  logic [                5:0] hsh_out_row;
  logic [               53:0] hsh_out_cfg;
  logic [                2:0] hsh_out_flags;
  logic                       hsh_out_invalid;
  logic [               15:0] hsh_out_stamp;

  // Learning control outputs
  logic [                7:0] lrn_req_valid;
  logic [                7:0] lrn_req_rmw;
  logic [NUM_BANKS*ROW_W-1:0] lrn_req_row;
  logic [              191:0] lrn_req_pos;
  logic [               15:0] lrn_req_kcode;
  logic                       lrn_clear_start;
  logic                       lrn_clear_half;
  logic                       lrn_active_half;
  logic                       lrn_busy;

  mlg_hasher #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_hasher (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_hash_seed (cfg_hash_seed),
      .cfg_bands     (cfg_bands),
      .cfg_part_size (cfg_part_size),
      .core_time     (core_time),
      .enc_out_valid (enc_out_valid),
      .enc_out_ready (enc_out_ready),
      .enc_out_kind  (enc_out_kind),
      .enc_out_sig   (enc_out_sig),
      .enc_out_bright(enc_out_bright),
      .enc_out_satcnt(enc_out_satcnt),
      .enc_out_col   (enc_out_col),
      .enc_out_row   (enc_out_row),
      .enc_out_cfg   (enc_out_cfg),
      .enc_out_flags (enc_out_flags),
      .enc_out_invalid(enc_out_invalid),
      .hsh_out_valid (hsh_out_valid),
      .hsh_out_ready (hsh_out_ready),
      .hsh_out_kind  (hsh_out_kind),
      .hsh_out_idx   (hsh_out_idx),
      .hsh_out_pos   (hsh_out_pos),
      .hsh_out_bright(hsh_out_bright),
      .hsh_out_satcnt(hsh_out_satcnt),
      .hsh_out_col   (hsh_out_col),
      .hsh_out_row   (hsh_out_row),
      .hsh_out_cfg   (hsh_out_cfg),
      .hsh_out_flags (hsh_out_flags),
      .hsh_out_invalid(hsh_out_invalid),
      .hsh_out_stamp (hsh_out_stamp)
  );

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
      .hsh_out_bright       (hsh_out_bright),
      .hsh_out_satcnt       (hsh_out_satcnt),
      .hsh_out_col          (hsh_out_col),
      .hsh_out_row          (hsh_out_row),
      .hsh_out_cfg          (hsh_out_cfg),
      .hsh_out_flags        (hsh_out_flags),
      .hsh_out_invalid      (hsh_out_invalid),
      .hsh_out_stamp        (hsh_out_stamp),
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
      .mem_ch_busy          (mem_ch_busy),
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
      .lrn_shadow_on        (),
      .lrn_busy             (lrn_busy),
      .lrn_insert           (),
      .lrn_lookup_corr_cnt  (),
      .lrn_lookup_unc_cnt   (),
      .lrn_insert_corr_cnt  (),
      .lrn_insert_unc_cnt   (),
      .lrn_swap             (),
      .lrn_swap_deferred    (),
      .lrn_swap_pending     (),
      .lrn_tmr_fix          ()
  );

  // Reset in the first cycle
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  // Legal partition: size code in range, base aligned, end inside the memory
  int unsigned part_units;
  assign part_units = 1 << cfg_part_size;
  always_comb begin
    assume (cfg_part_size <= 3'd5);
    assume ((cfg_part_base & (part_units - 1)) == 0);
    assume (cfg_part_base + part_units <= MEMORY_UNITS);
    assume (cfg_bands >= 4'd1 && cfg_bands <= 4'd8);
  end

  // Locked fields change only while the channel is disabled and idle
  logic       locked_q;
  logic [4:0] part_base_q;
  logic [2:0] part_size_q;
  logic [3:0] bands_q;
  always_ff @(posedge clk) begin
    locked_q    <= rst_n && (cfg_enable || lrn_busy || scb_clear_busy);
    part_base_q <= cfg_part_base;
    part_size_q <= cfg_part_size;
    bands_q     <= cfg_bands;
  end
  always_comb begin
    if (!fv_first && locked_q) begin
      assume (cfg_part_base == part_base_q);
      assume (cfg_part_size == part_size_q);
      assume (cfg_bands == bands_q);
    end
  end

  // Rows of the partition and of the active half
  int unsigned part_row;
  int unsigned half_rows;
  int unsigned active_row;
  assign part_row   = cfg_part_base * UNIT_ROWS;
  assign half_rows  = (UNIT_ROWS / 2) << cfg_part_size;
  assign active_row = part_row + (lrn_active_half ? half_rows : 0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    int unsigned row;
    assign row = lrn_req_row[b*ROW_W+:ROW_W];

    always_comb begin
      if (rst_n && lrn_req_valid[b]) begin
        assert (b < cfg_bands);
        assert (row >= part_row && row < part_row + 2 * half_rows);
        if (!lrn_req_rmw[b]) assert (row >= active_row && row < active_row + half_rows);
      end
    end
  end

  // Reachability of a request after the partition has moved
  logic       requested_q;
  logic       moved_q;
  logic [4:0] seen_base_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
      moved_q     <= 1'b0;
      seen_base_q <= '0;
    end else if (lrn_req_valid != '0 && !requested_q) begin
      requested_q <= 1'b1;
      seen_base_q <= cfg_part_base;
    end else if (requested_q && cfg_part_base != seen_base_q) begin
      moved_q <= 1'b1;
    end
  end
  always_comb begin
    if (rst_n) cover (moved_q && lrn_req_valid != '0 && cfg_part_base != seen_base_q);
  end

  // Reachability of the corners
  int unsigned top_row;
  assign top_row = lrn_req_row[7*ROW_W+:ROW_W];
  always_comb begin
    if (rst_n) begin
      cover (lrn_req_valid[7] && lrn_req_rmw[7] && cfg_part_base != 0 && top_row == part_row + 2 * half_rows - 1);
      cover (lrn_req_valid[7] && !lrn_req_rmw[7] && cfg_part_base != 0 && top_row == part_row);
      cover (lrn_req_valid[0] && !cfg_enable);
    end
  end

endmodule
