// No false absence of a live inserted signature, on one channel
//
// Learning control and the channel's clear engine run against a memory that
// follows the ordering rules of the specification: every access takes effect
// at its grant, responses come five cycles after it in grant order, clears
// write zeros and a RMW of an uncorrectable word writes nothing. Read data is
// free except where we know it. We pick one band, any band in use, of one
// tile that passes the insert decision, and follow the words of its index in
// the active and the shadow half, and whether they hold all its positions.
// A later tile with the same index and positions in that band, looked up
// while the insert lives, must read one of these words and find the band
// present, unless the word is uncorrectable or a host write has replaced it
// since the last insert of those positions. Host writes to any word of the
// bank, the watched ones included, are free. A second channel reads, inserts and clears at the
// same bank in any cycle the bank leaves free, at rows outside this
// channel's partition while it is enabled, which is what the containment
// proofs and the overlap check give. Its clears land in the same words as
// ours. Scrub RMWs keep a word's content, so they do not appear here.
module mlg_learn_presence_fv #(
    parameter int NUM_CHANNELS = 1,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic       cfg_enable,
    input logic [3:0] cfg_bands,
    input logic [1:0] cfg_kcode,
    input logic [4:0] cfg_part_base,
    input logic [2:0] cfg_part_size,
    input logic [6:0] cfg_width_tiles,
    input logic [6:0] cfg_height_tiles,

    // Hashed items
    input logic         hsh_out_valid,
    input logic [  1:0] hsh_out_kind,
    input logic [ 87:0] hsh_out_idx,
    input logic [191:0] hsh_out_pos,
    input logic [  8:0] hsh_out_satcnt,
    input logic [ 53:0] hsh_out_cfg,
    input logic         lrn_out_ready,

    // Memory choices: grants, read data of other words, upsets, busy
    input logic [  7:0] fv_rd_grant,
    input logic [  7:0] fv_clr_grant,
    input logic [511:0] fv_rsp_data,
    input logic [  7:0] fv_rsp_corrected,
    input logic [  7:0] fv_rsp_uncorrectable,
    input logic [  1:0] fv_upset_word,
    input logic         fv_busy,

    // Host writes at the watched bank
    input logic       fv_host_grant,
    input logic [9:0] fv_host_row,

    // Second channel at the watched bank
    input logic       fv_other_grant,
    input logic       fv_other_rmw,
    input logic [9:0] fv_other_row,
    input logic       fv_other_clear,
    input logic [9:0] fv_other_clear_row,

    // Choice of the watched band and insert
    input logic [2:0] fv_band,
    input logic       fv_arm
);

  localparam int NUM_BANKS = 8;
  localparam int ROW_W = (BANK_DEPTH > 1024) ? 12 : 10;
  localparam int UNIT_ROWS = 1024 / NUM_BANKS;
  localparam int MEMORY_UNITS = BANK_DEPTH * NUM_BANKS / 1024;
  localparam int RSP_DELAY = 5;
  localparam int BUSY_DELAY = 6;
  localparam logic [1:0] KIND_TILE = 2'd0;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_GATE = 3'd1;
  localparam logic [2:0] ST_LOOKUP = 3'd2;
  localparam logic [2:0] ST_INSERT = 3'd3;
  localparam logic [2:0] ST_DRAIN = 3'd4;

  `include "mlg_learn_channel.svh"

  // Reset in the first cycle, one watched band throughout
  logic fv_first = 1'b1;
  logic [2:0] band_q;
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
    band_q   <= fv_band;
  end
  always_comb begin
    if (fv_first)
      assume (!rst_n);
      else assume (fv_band == band_q);
  end

  // Legal and locked configuration, and items as the hasher sends them
  logic [ 5:0] part_units;
  logic [10:0] idx_mask;
  assign part_units = 6'd1 << cfg_part_size;
  assign idx_mask   = ~(11'h7FF << (6 + cfg_part_size));
  always_comb begin
    assume (cfg_part_size <= 3'd5);
    assume ((cfg_part_base & (part_units - 1)) == 0);
    assume (cfg_part_base + part_units <= MEMORY_UNITS);
    assume (cfg_bands >= 4'd1 && cfg_bands <= 4'd8);
    assume (cfg_width_tiles >= 7'd1 && cfg_width_tiles <= 7'd64);
    assume (cfg_height_tiles >= 7'd1 && cfg_height_tiles <= 7'd64);
    assume (hsh_out_kind != 2'd3);
    assume (hsh_out_cfg[53:46] != 8'd1);
    assume ((hsh_out_idx[fv_band*11+:11] & ~idx_mask) == 0);
  end

  logic        locked_q;
  logic [27:0] cfg_q;
  logic [27:0] cfg_now;
  assign cfg_now = {
    cfg_bands, cfg_kcode, cfg_part_base, cfg_part_size, cfg_width_tiles, cfg_height_tiles
  };
  always_ff @(posedge clk) begin
    locked_q <= rst_n && (cfg_enable || lrn_busy || scb_clear_busy);
    cfg_q <= cfg_now;
  end
  always_comb if (!fv_first && locked_q) assume (cfg_now == cfg_q);

  // Memory: grants, responses five cycles later, busy until the write half
  logic [NUM_BANKS-1:0] grant;
  logic [NUM_BANKS-1:0] grant_pipe[BUSY_DELAY];
  assign lrn_req_ready = lrn_req_valid & fv_rd_grant;
  assign clr_req_ready = clr_req_valid & fv_clr_grant;
  assign grant = lrn_req_ready;

  // Read and write halves are granted in different cycles
  always_comb assume ((fv_rd_grant & fv_clr_grant) == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < BUSY_DELAY; s++) grant_pipe[s] <= '0;
    end else begin
      grant_pipe[0] <= grant;
      for (int s = 1; s < BUSY_DELAY; s++) grant_pipe[s] <= grant_pipe[s-1];
    end
  end

  logic pipe_any;
  always_comb begin
    pipe_any = 1'b0;
    for (int s = 0; s < BUSY_DELAY; s++) pipe_any = pipe_any | (|grant_pipe[s]);
  end
  assign mem_rsp_valid = grant_pipe[RSP_DELAY-1];
  assign mem_ch_busy   = pipe_any | fv_busy;

  // Item in learning control
  logic [10:0] item_idx;
  logic [23:0] item_pos;
  assign item_idx = u_learn.lrn_idx_s1[fv_band*11+:11];
  assign item_pos = u_learn.lrn_pos_s1[fv_band*24+:24];

  function automatic logic same_positions(logic [23:0] left, logic [23:0] right, logic [1:0] kcode);
    logic same;
    same = 1'b1;
    for (int m = 0; m < 4; m++) begin
      if (m <= kcode && left[m*6+:6] != right[m*6+:6]) same = 1'b0;
    end
    return same;
  endfunction

  function automatic logic [63:0] position_bits(logic [23:0] positions, logic [1:0] kcode);
    logic [63:0] bits;
    bits = '0;
    for (int m = 0; m < 4; m++) begin
      if (m <= kcode) bits[positions[m*6+:6]] = 1'b1;
    end
    return bits;
  endfunction

  // Words of an index in the two halves
  logic [ROW_W-1:0] part_row;
  logic [ROW_W-1:0] half_rows;
  assign part_row  = ROW_W'(cfg_part_base) << 7;
  assign half_rows = ROW_W'(64) << cfg_part_size;

  function automatic logic [ROW_W-1:0] word_row(logic [ROW_W-1:0] base, logic [ROW_W-1:0] half,
                                                logic upper, logic [10:0] index);
    return base + (upper ? half : '0) + ROW_W'(index);
  endfunction

  // The chosen insert: band 0 of a tile that passed the insert decision. It
  // lives until the next swap, or the one after if shadow inserts were on.
  logic armed;
  logic arm_shadow;
  logic arm_half;
  logic [1:0] arm_swaps;
  logic [10:0] arm_idx;
  logic [23:0] arm_pos;
  logic [ROW_W-1:0] active_word;
  logic [ROW_W-1:0] shadow_word;
  logic half_q;
  logic flip;
  logic [2:0] swaps_now;
  logic live;
  logic arm;
  assign flip = lrn_active_half != half_q;
  assign swaps_now = arm_swaps + flip;
  assign live = armed && (swaps_now == 3'd0 || (arm_shadow && swaps_now == 3'd1));
  assign arm = !armed && fv_arm && lrn_insert && cfg_enable && u_learn.lrn_band_en[fv_band];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      arm_shadow <= 1'b0;
      arm_swaps <= 2'd0;
      half_q <= 1'b0;
    end else begin
      half_q <= lrn_active_half;
      if (!cfg_enable) begin
        armed <= 1'b0;
      end else if (arm) begin
        armed <= 1'b1;
        arm_shadow <= lrn_shadow_on;
        arm_half <= lrn_active_half;
        arm_swaps <= 2'd0;
        arm_idx <= item_idx;
        arm_pos <= item_pos;
        active_word <= word_row(part_row, half_rows, lrn_active_half, item_idx);
        shadow_word <= word_row(part_row, half_rows, !lrn_active_half, item_idx);
      end else if (armed && flip && arm_swaps != 2'd2) begin
        arm_swaps <= arm_swaps + 2'd1;
      end
    end
  end

  // Content of the two words: all positions set, or uncorrectable. At the
  // choice the active word holds the positions if the tile found the band
  // present, and any RMW with the same positions granted from then on sets
  // them. Clears wipe a word, upsets make it uncorrectable.
  logic [ROW_W-1:0] grant_row;
  logic [ROW_W-1:0] clear_row;
  logic [ROW_W-1:0] now_active_word;
  logic [ROW_W-1:0] now_shadow_word;
  logic [1:0] set_q;
  logic [1:0] unc_q;
  logic [1:0] set_now;
  logic [1:0] unc_now;
  logic [1:0] fill;
  logic [1:0] wipe;
  logic same_insert;
  assign grant_row = lrn_req_row[fv_band*ROW_W+:ROW_W];
  assign clear_row = clr_req_row[fv_band*ROW_W+:ROW_W];
  assign now_active_word = arm ? word_row(
      part_row, half_rows, lrn_active_half, item_idx
  ) : active_word;
  assign now_shadow_word = arm ? word_row(
      part_row, half_rows, !lrn_active_half, item_idx
  ) : shadow_word;
  assign set_now = arm ? {1'b0, u_learn.lrn_present_s2[fv_band]} : set_q;
  assign unc_now = arm ? 2'b00 : unc_q;
  assign same_insert = grant[fv_band] && lrn_req_rmw[fv_band] && same_positions(
      lrn_req_pos[fv_band*24+:24], arm ? item_pos : arm_pos, cfg_kcode
  );
  assign fill = {
    same_insert && grant_row == now_shadow_word, same_insert && grant_row == now_active_word
  };
  assign wipe = {
    clr_req_ready[fv_band] && clear_row == now_shadow_word ||
        fv_other_clear && fv_other_clear_row == now_shadow_word,
    clr_req_ready[fv_band] && clear_row == now_active_word ||
        fv_other_clear && fv_other_clear_row == now_active_word
  };

  // A host write replaces a word with data we do not know
  logic [1:0] host_q;
  logic [1:0] host_now;
  logic [1:0] host_hit;
  assign host_now = arm ? 2'b00 : host_q;
  assign host_hit = {
    fv_host_grant && fv_host_row == now_shadow_word, fv_host_grant && fv_host_row == now_active_word
  };

  always_ff @(posedge clk) begin
    set_q  <= (set_now | (fill & ~unc_now)) & ~wipe & ~host_hit;
    unc_q  <= (unc_now | fv_upset_word) & ~wipe & ~host_hit;
    host_q <= (host_now | host_hit) & ~wipe & ~fill;
  end

  // Host writes take write halves, apart from the channel's reads and clears
  always_comb assume (!(fv_host_grant && (grant[fv_band] || fv_clr_grant[fv_band])));

  // One read or one write of the bank per cycle, and the second channel
  // outside this partition. An insert RMW of the second channel only adds
  // bits to its own word, so it leaves the model as it is.
  logic [ROW_W:0] part_end;
  assign part_end = {1'b0, part_row} + ({1'b0, half_rows} << 1);
  always_comb begin
    assume (!(fv_other_grant && (grant[fv_band] || fv_clr_grant[fv_band] || fv_host_grant ||
                                 fv_other_clear)));
    assume (!(fv_other_clear && (grant[fv_band] || fv_clr_grant[fv_band] || fv_host_grant)));
    if (cfg_enable) begin
      if (fv_other_grant) assume (fv_other_row < part_row || {1'b0, fv_other_row} >= part_end);
      if (fv_other_clear) begin
        assume (fv_other_clear_row < part_row || {1'b0, fv_other_clear_row} >= part_end);
      end
    end
  end

  // Later tile with the same index and positions
  logic check;
  logic [ROW_W-1:0] live_word;
  logic live_index;
  assign live_index = swaps_now == 3'd0 ? 1'b0 : 1'b1;
  assign live_word = live_index ? now_shadow_word : now_active_word;
  assign check = armed && live && grant[fv_band] && !lrn_req_rmw[fv_band] && item_idx == arm_idx &&
      same_positions(
      item_pos, arm_pos, cfg_kcode
  );

  // It reads the live word, which holds the positions or is uncorrectable
  always_comb begin
    if (rst_n && check) begin
      assert (grant_row == live_word);
      assert (set_now[live_index] || unc_now[live_index] || host_now[live_index]);
    end
  end

  // The response shows what the word holds
  logic read_known_pipe[RSP_DELAY];
  logic read_unc_pipe  [RSP_DELAY];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RSP_DELAY; s++) read_known_pipe[s] <= 1'b0;
    end else begin
      read_known_pipe[0] <= check && cfg_enable && !host_now[live_index];
      for (int s = 1; s < RSP_DELAY; s++) read_known_pipe[s] <= read_known_pipe[s-1] && cfg_enable;
    end
  end
  always_ff @(posedge clk) begin
    read_unc_pipe[0] <= unc_now[live_index];
    for (int s = 1; s < RSP_DELAY; s++) read_unc_pipe[s] <= read_unc_pipe[s-1];
  end

  always_comb begin
    mem_rsp_data = fv_rsp_data;
    mem_rsp_corrected = fv_rsp_corrected;
    mem_rsp_uncorrectable = fv_rsp_uncorrectable;
    if (read_known_pipe[RSP_DELAY-1]) begin
      mem_rsp_uncorrectable[fv_band] = read_unc_pipe[RSP_DELAY-1];
      if (!read_unc_pipe[RSP_DELAY-1]) begin
        mem_rsp_data[fv_band*64+:64] = fv_rsp_data[fv_band*64+:64] |
            position_bits(arm_pos, cfg_kcode);
      end else begin
        mem_rsp_corrected[fv_band] = 1'b0;
      end
    end
  end

  // Learning control then finds the band present, or the tile invalid
  logic known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) known_q <= 1'b0;
    else if (read_known_pipe[RSP_DELAY-1] && cfg_enable) known_q <= 1'b1;
    else if (u_learn.lrn_state_r != ST_LOOKUP || !cfg_enable) known_q <= 1'b0;
  end

  always_comb begin
    if (rst_n && cfg_enable && known_q && u_learn.lrn_state_r == ST_LOOKUP && u_learn.lrn_look_wait_r == '0) begin
      assert (u_learn.lrn_present_s2[fv_band] || u_learn.lrn_unc_s2[fv_band]);
    end
  end

  // A band is present when all its positions are set in the returned word
  logic spec_present;
  always_comb begin
    spec_present = 1'b1;
    for (int m = 0; m < 4; m++) begin
      if (m <= cfg_kcode)
        spec_present = spec_present & mem_rsp_data[64*int'(fv_band)+int'(item_pos[m*6+:6])];
    end
  end

  always_comb if (rst_n) assert (u_learn.lrn_rsp_present[fv_band] == spec_present);

  // Rows of the clear engine
  logic [12:0] clear_engine_rows[NUM_BANKS];
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_clear_row
    assign clear_engine_rows[b] = u_clear.g_bank[b].scb_row_r;
  end

  // Induction helpers, which also hold as checks of the design
  logic [2:0] state;
  logic [ROW_W-1:0] lookup_word;
  logic [ROW_W-1:0] other_word;
  logic [12:0] clear_first;
  logic [12:0] clear_last;
  logic t1_pending;
  logic pending_active;
  logic so;
  assign state = u_learn.lrn_state_r;
  assign so = lrn_shadow_on;
  assign lookup_word = word_row(part_row, half_rows, lrn_active_half, item_idx);
  assign other_word = word_row(part_row, half_rows, !lrn_active_half, item_idx);
  assign clear_first = (13'(cfg_part_base) << 7) + (lrn_active_half ? 13'd0 : 13'(half_rows));
  assign clear_last = clear_first + 13'(half_rows) - 13'd1;
  assign pending_active = u_learn.lrn_req_valid_r[fv_band] && (u_learn.lrn_shadow_need_r[fv_band] || !so);

  logic running_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  logic t1_q;
  assign t1_pending = t1_q && state == ST_INSERT;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t1_q <= 1'b0;
    else t1_q <= (arm || t1_pending) && cfg_enable;
  end

  // Accesses of bank 0 in flight, oldest last
  logic rmw_pipe[RSP_DELAY];
  always_ff @(posedge clk) begin
    rmw_pipe[0] <= lrn_req_rmw[fv_band];
    for (int s = 1; s < RSP_DELAY; s++) rmw_pipe[s] <= rmw_pipe[s-1];
  end

  logic [2:0] flight_all;
  logic [2:0] flight_insert;
  logic [2:0] flight_lookup;
  logic lookup_before_insert;
  always_comb begin
    flight_all = '0;
    flight_insert = '0;
    flight_lookup = '0;
    lookup_before_insert = 1'b0;
    for (int s = 0; s < RSP_DELAY; s++) begin
      if (grant_pipe[s][fv_band]) begin
        flight_all = flight_all + 3'd1;
        if (rmw_pipe[s]) flight_insert = flight_insert + 3'd1;
        else flight_lookup = flight_lookup + 3'd1;
        for (int o = s + 1; o < RSP_DELAY; o++) begin
          if (rmw_pipe[s] && grant_pipe[o][fv_band] && !rmw_pipe[o]) lookup_before_insert = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !fv_first) begin
      // Learning control counts what is in flight, and responses come in order
      assert (u_learn.lrn_pend_cnt_r[fv_band*2+:2] == flight_all[1:0] && flight_all <= 3'd3);
      assert (u_learn.lrn_ins_cnt_r[fv_band*2+:2] == flight_insert[1:0]);
      assert (!lookup_before_insert);
      if (state == ST_LOOKUP) begin
        assert (flight_insert <= 3'd2);
        if (u_learn.lrn_req_valid_r[fv_band])
          assert (flight_lookup == 3'd0);
          else assert (flight_lookup == {2'd0, u_learn.lrn_look_wait_r[fv_band]});
      end else begin
        assert (!u_learn.lrn_look_wait_r[fv_band]);
      end
      if (state == ST_INSERT) begin
        assert (flight_lookup == 3'd0);
        assert (flight_insert + u_learn.lrn_req_valid_r[fv_band] + u_learn.lrn_shadow_need_r[fv_band] <= 3'd2);
      end
      if (state == ST_IDLE || state == ST_GATE)
        assert (flight_lookup == 3'd0 && flight_insert <= 3'd2);

      if (running_q && cfg_now == cfg_q)
        assert (u_learn.lrn_band_en[fv_band] == (4'(fv_band) < cfg_bands));
      if (armed) assert (u_learn.lrn_band_en[fv_band]);

      // The checked lookup until its response is taken
      for (int s = 0; s < RSP_DELAY; s++) begin
        if (read_known_pipe[s]) begin
          assert (grant_pipe[s][fv_band] && !rmw_pipe[s] && state == ST_LOOKUP);
          assert (!u_learn.lrn_req_valid_r[fv_band] && u_learn.lrn_look_wait_r[fv_band]);
          assert (same_positions(item_pos, arm_pos, cfg_kcode));
        end
      end
      if (known_q) assert (state == ST_LOOKUP || state == ST_INSERT);
      if (known_q && state == ST_LOOKUP) begin
        assert (!u_learn.lrn_look_wait_r[fv_band] && (u_learn.lrn_present_s2[fv_band] || u_learn.lrn_unc_s2[fv_band]));
      end
      assert (state <= ST_DRAIN);

      // Requests of band 0 by state
      if (state != ST_LOOKUP && state != ST_INSERT) begin
        assert (!u_learn.lrn_req_valid_r[fv_band] && !u_learn.lrn_shadow_need_r[fv_band]);
      end
      if (state == ST_LOOKUP) begin
        assert (!u_learn.lrn_shadow_need_r[fv_band]);
        if (u_learn.lrn_req_valid_r[fv_band]) begin
          assert (!lrn_req_rmw[fv_band] && grant_row == lookup_word && u_learn.lrn_look_wait_r[fv_band]);
        end
      end
      if (state == ST_INSERT && u_learn.lrn_req_valid_r[fv_band]) begin
        assert (lrn_req_rmw[fv_band]);
        if (u_learn.lrn_shadow_need_r[fv_band])
          assert (grant_row == lookup_word && so && !u_learn.lrn_present_s2[fv_band]);
          else assert (grant_row == (so ? other_word : lookup_word));
        if (!so) assert (!u_learn.lrn_present_s2[fv_band]);
      end
      if (u_learn.lrn_shadow_need_r[fv_band]) assert (state == ST_INSERT);
      if (lrn_insert && u_learn.lrn_band_en[fv_band]) begin
        assert (state == ST_INSERT && !u_learn.lrn_unc_s2[fv_band]);
        assert (u_learn.lrn_req_valid_r[fv_band] == (!u_learn.lrn_present_s2[fv_band] || so));
        assert (u_learn.lrn_shadow_need_r[fv_band] == (!u_learn.lrn_present_s2[fv_band] && so));
      end

      // The chosen tile while its inserts are issued
      if (t1_pending) begin
        assert (armed && state == ST_INSERT && item_idx == arm_idx && item_pos == arm_pos);
        assert (so == arm_shadow && lrn_active_half == arm_half && arm_swaps == 2'd0 && !flip);
        if (!pending_active) assert (set_q[0] || unc_q[0] || host_q[0]);
        if (so && !u_learn.lrn_req_valid_r[fv_band]) assert (set_q[1] || unc_q[1] || host_q[1]);
      end

      // Indexes lie inside the half
      if (state != ST_IDLE) assert ((item_idx & ~idx_mask) == 0);

      // The chosen tile afterwards
      if (armed) begin
        assert ((arm_idx & ~idx_mask) == 0);
        assert (active_word == word_row(part_row, half_rows, arm_half, arm_idx));
        assert (shadow_word == word_row(part_row, half_rows, !arm_half, arm_idx));
        if (arm_swaps != 2'd2) assert (half_q == (arm_half ^ arm_swaps[0]));
        if (!t1_pending && arm_swaps == 2'd0) assert (set_q[0] || unc_q[0] || host_q[0]);
        if (!t1_pending && arm_shadow && arm_swaps != 2'd2)
          assert (set_q[1] || unc_q[1] || host_q[1]);
        if (arm_shadow && arm_swaps == 2'd0 && !flip) begin
          assert (!scb_clear_busy && !u_learn.u_aging.lrn_clear_pend && !lrn_clear_start);
        end
      end
      if (!armed) assert (!t1_q);
      assert (arm_swaps != 2'd3);
    end
  end

  // Swaps and clears of the watched channel
  logic clear_checks_on;
  assign clear_checks_on = rst_n && !fv_first;
  `include "mlg_learn_clear_checks.svh"

  // Writes of the second channel and the host while the insert lives
  logic other_insert_q;
  logic other_clear_q;
  logic host_write_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_insert_q <= 1'b0;
      other_clear_q  <= 1'b0;
      host_write_q   <= 1'b0;
    end else if (arm) begin
      other_insert_q <= 1'b0;
      other_clear_q  <= 1'b0;
      host_write_q   <= 1'b0;
    end else begin
      if (fv_other_grant && fv_other_rmw) other_insert_q <= 1'b1;
      if (fv_other_clear) other_clear_q <= 1'b1;
      if (fv_host_grant) host_write_q <= 1'b1;
    end
  end

  // Watched words the host replaced since the choice, and those an insert
  // with the same positions set again afterwards
  logic [1:0] replaced_q;
  logic [1:0] refilled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replaced_q <= 2'b00;
      refilled_q <= 2'b00;
    end else if (arm) begin
      replaced_q <= 2'b00;
      refilled_q <= 2'b00;
    end else begin
      replaced_q <= replaced_q | host_hit;
      refilled_q <= refilled_q | (replaced_q & fill);
    end
  end

  // Reachability: a lookup of the shadow copy after a swap in another band
  // than 0, one of an uncorrectable word, one of a word the host replaced,
  // one of a word the host replaced and a later insert set again, one after
  // the second channel inserted and cleared and the host wrote, and a band
  // found present after a swap
  always_comb begin
    if (rst_n && check) begin
      cover (swaps_now == 3'd1 && !unc_now[1] && fv_band != 3'd0);
      cover (swaps_now == 3'd0 && unc_now[0]);
      cover (host_now[live_index]);
      cover (refilled_q[live_index] && set_now[live_index] && !host_now[live_index]);
      cover (other_insert_q && other_clear_q && host_write_q && set_now[live_index]);
    end
    if (rst_n && cfg_enable && known_q && u_learn.lrn_state_r == ST_LOOKUP && u_learn.lrn_look_wait_r == '0) begin
      cover (u_learn.lrn_present_s2[fv_band] && arm_swaps == 2'd1);
    end
  end

endmodule
