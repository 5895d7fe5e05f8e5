// No false absence of a live inserted signature, through the real memory
//
// Learning control of channel 0 and its clear engine run against mlg_memory
// with its arbiters and banks in place. Channel 1, its clear engine, the
// scrubber and the host are free requesters of bank 0, and the slot table may
// change at any time. With one band every access of channel 0 goes to bank 0.
// We watch one word of bank 0 and keep its value as the ordering rules define
// it. We pick one insert RMW of channel 0 into the watched word, which is
// the tile's active or shadow word, and a later lookup of the same index and
// positions that reads that word while the insert lives must find the band
// present, unless a host write has replaced the word since the last insert
// of those positions. The host may write the watched word. Channel 1 stays
// outside channel 0's partition while channel 0 is enabled, as the
// containment proofs and the overlap check give. The watched word starts as
// the initial clear leaves it (zero), there is one reset at the start, no
// scrubber clear while channel 0 is enabled (the initial clear ends before a
// channel can be enabled), and no upsets.
module mlg_presence_memory_fv #(
    parameter int NUM_CHANNELS = 2,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    // Channel 0 configuration
    input logic       cfg_enable,
    input logic [3:0] cfg_bands,
    input logic [1:0] cfg_kcode,
    input logic [4:0] cfg_part_base,
    input logic [2:0] cfg_part_size,
    input logic [6:0] cfg_width_tiles,
    input logic [6:0] cfg_height_tiles,

    // Hashed items of channel 0
    input logic         hsh_out_valid,
    input logic [  1:0] hsh_out_kind,
    input logic [ 87:0] hsh_out_idx,
    input logic [191:0] hsh_out_pos,
    input logic [  8:0] hsh_out_satcnt,
    input logic [ 53:0] hsh_out_cfg,
    input logic         lrn_out_ready,

    // Memory: slot table and the free requesters
    input logic [ 63:0] mem_slot_table,
    input logic [  7:0] ch1_req_valid,
    input logic [  7:0] ch1_req_rmw,
    input logic [ 79:0] ch1_req_row,
    input logic [191:0] ch1_req_pos,
    input logic [ 15:0] ch1_req_kcode,
    input logic [  7:0] ch1_clr_valid,
    input logic [ 79:0] ch1_clr_row,
    input logic [  7:0] scr_req_valid,
    input logic [  7:0] scr_req_clear,
    input logic [ 79:0] scr_req_row,
    input logic [  7:0] hst_req_valid,
    input logic [  7:0] hst_req_write,
    input logic [ 79:0] hst_req_row,
    input logic [511:0] hst_req_wdata,

    // The watched word, and the choice of insert and of its word
    input logic [9:0] fv_row,
    input logic       fv_arm,
    input logic       fv_which
);

  localparam int NUM_BANKS = 8;
  localparam int NUM_PORTS = NUM_CHANNELS * NUM_BANKS;
  localparam int ROW_W = 10;
  localparam int MEMORY_UNITS = BANK_DEPTH * NUM_BANKS / 1024;
  localparam int RSP_DELAY = 5;
  localparam int RMW_LAND = 6;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_GATE = 3'd1;
  localparam logic [2:0] ST_LOOKUP = 3'd2;
  localparam logic [2:0] ST_INSERT = 3'd3;
  localparam logic [2:0] ST_DRAIN = 3'd4;

  // Requester codes in our pipelines
  localparam logic [2:0] SRC_SCRUB = 3'd4;
  localparam logic [2:0] SRC_HOST = 3'd5;

  `include "mlg_learn_channel.svh"

  // The memory, channel 0 on the first eight ports
  logic [NUM_PORTS-1:0] ch_req_ready;
  logic [NUM_PORTS-1:0] ch_rsp_valid;
  logic [NUM_PORTS*64-1:0] ch_rsp_data;
  logic [NUM_PORTS-1:0] ch_rsp_corrected;
  logic [NUM_PORTS-1:0] ch_rsp_uncorrectable;
  logic [NUM_PORTS-1:0] all_clr_ready;
  logic [7:0] scr_req_ready;
  logic [7:0] scr_rsp_valid;
  logic [7:0] scr_rsp_uncorrectable;
  logic [7:0] hst_req_ready;
  logic [7:0] hst_rsp_valid;
  logic [511:0] hst_rsp_data;
  logic [7:0] hst_rsp_uncorrectable;

  mlg_memory #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_memory (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mem_slot_table       (mem_slot_table),
      .ch_req_valid         ({ch1_req_valid, lrn_req_valid}),
      .ch_req_ready         (ch_req_ready),
      .ch_req_rmw           ({ch1_req_rmw, lrn_req_rmw}),
      .ch_req_row           ({ch1_req_row, lrn_req_row}),
      .ch_req_pos           ({ch1_req_pos, lrn_req_pos}),
      .ch_req_kcode         ({ch1_req_kcode, lrn_req_kcode}),
      .ch_rsp_valid         (ch_rsp_valid),
      .ch_rsp_data          (ch_rsp_data),
      .ch_rsp_corrected     (ch_rsp_corrected),
      .ch_rsp_uncorrectable (ch_rsp_uncorrectable),
      .clr_req_valid        ({ch1_clr_valid, clr_req_valid}),
      .clr_req_ready        (all_clr_ready),
      .clr_req_row          ({ch1_clr_row, clr_req_row}),
      .scr_req_valid        (scr_req_valid),
      .scr_req_ready        (scr_req_ready),
      .scr_req_clear        (scr_req_clear),
      .scr_req_row          (scr_req_row),
      .scr_rsp_valid        (scr_rsp_valid),
      .scr_rsp_corrected    (),
      .scr_rsp_uncorrectable(scr_rsp_uncorrectable),
      .hst_req_valid        (hst_req_valid),
      .hst_req_ready        (hst_req_ready),
      .hst_req_write        (hst_req_write),
      .hst_req_row          (hst_req_row),
      .hst_req_wdata        (hst_req_wdata),
      .hst_rsp_valid        (hst_rsp_valid),
      .hst_rsp_data         (hst_rsp_data),
      .hst_rsp_corrected    (),
      .hst_rsp_uncorrectable(hst_rsp_uncorrectable),
      .mem_ch_busy          (mem_ch_busy)
  );

  assign lrn_req_ready = ch_req_ready[NUM_BANKS-1:0];
  assign mem_rsp_valid = ch_rsp_valid[NUM_BANKS-1:0];
  assign mem_rsp_data = ch_rsp_data[NUM_BANKS*64-1:0];
  assign mem_rsp_corrected = ch_rsp_corrected[NUM_BANKS-1:0];
  assign mem_rsp_uncorrectable = ch_rsp_uncorrectable[NUM_BANKS-1:0];
  assign clr_req_ready = all_clr_ready[NUM_BANKS-1:0];

  // One reset at the start, one watched word and one choice throughout
  logic fv_first = 1'b1;
  logic [ROW_W-1:0] row_q;
  logic which_q;
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
    row_q <= fv_row;
    which_q <= fv_which;
  end
  always_comb begin
    assume (rst_n == !fv_first);
    if (!fv_first) assume (fv_row == row_q && fv_which == which_q);
  end

  // The watched word starts as the initial clear leaves it
  always_comb begin
    if (fv_first) begin
      assume (u_memory.g_bank[0].u_bank.u_data_ram.mem[fv_row] == '0);
      assume (u_memory.g_bank[0].u_bank.u_check_ram.mem[fv_row] == '0);
    end
  end

  // Legal and locked configuration with one band, and items as the hasher
  // sends them
  logic [ 5:0] part_units;
  logic [10:0] idx_mask;
  assign part_units = 6'd1 << cfg_part_size;
  assign idx_mask   = ~(11'h7FF << (6 + cfg_part_size));
  always_comb begin
    assume (cfg_part_size <= 3'd5);
    assume ((cfg_part_base & (part_units - 1)) == 0);
    assume (cfg_part_base + part_units <= MEMORY_UNITS);
    assume (cfg_bands == 4'd1);
    assume (cfg_width_tiles >= 7'd1 && cfg_width_tiles <= 7'd64);
    assume (cfg_height_tiles >= 7'd1 && cfg_height_tiles <= 7'd64);
    assume (hsh_out_kind != 2'd3);
    assume (hsh_out_cfg[53:46] != 8'd1);
    assume ((hsh_out_idx[0+:11] & ~idx_mask) == 0);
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

  `include "mlg_bank0_ports.svh"

  assign valid[0] = lrn_req_valid[0];
  assign rmw[0] = lrn_req_rmw[0];
  assign row[0] = lrn_req_row[0+:ROW_W];
  assign pos[0] = lrn_req_pos[0+:24];
  assign kcode[0] = lrn_req_kcode[0+:2];
  assign clr_valid[0] = clr_req_valid[0];
  assign clr_row[0] = clr_req_row[0+:ROW_W];
  assign valid[1] = ch1_req_valid[0];
  assign rmw[1] = ch1_req_rmw[0];
  assign row[1] = ch1_req_row[0+:ROW_W];
  assign pos[1] = ch1_req_pos[0+:24];
  assign kcode[1] = ch1_req_kcode[0+:2];
  assign clr_valid[1] = ch1_clr_valid[0];
  assign clr_row[1] = ch1_clr_row[0+:ROW_W];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port
    localparam int PORT = c * NUM_BANKS;
    assign ready[c] = ch_req_ready[PORT];
    assign rsp_valid[c] = ch_rsp_valid[PORT];
    assign rsp_data[c] = ch_rsp_data[PORT*64+:64];
    assign rsp_unc[c] = ch_rsp_uncorrectable[PORT];
    assign clr_ready[c] = all_clr_ready[PORT];
  end

  // Free requesters use bank 0 only, and hold a request with its fields
  // until it is granted. Channel 1 and its clear engine may withdraw one.
  logic ch1_wait_q;
  logic ch1_clr_wait_q;
  logic ch1_rmw_q;
  logic [ROW_W-1:0] ch1_row_q;
  logic [23:0] ch1_pos_q;
  logic [1:0] ch1_kcode_q;
  logic [ROW_W-1:0] ch1_clr_row_q;
  logic scr_wait_q;
  logic scr_clear_q;
  logic [ROW_W-1:0] scr_row_q;
  logic hst_wait_q;
  logic hst_write_q;
  logic [ROW_W-1:0] hst_row_q;
  logic [63:0] hst_wdata_q;

  always_ff @(posedge clk) begin
    ch1_wait_q <= rst_n && valid[1] && !ready[1];
    ch1_clr_wait_q <= rst_n && clr_valid[1] && !clr_ready[1];
    ch1_rmw_q <= rmw[1];
    ch1_row_q <= row[1];
    ch1_pos_q <= pos[1];
    ch1_kcode_q <= kcode[1];
    ch1_clr_row_q <= clr_row[1];
    scr_wait_q <= rst_n && scr_valid && !scr_ready;
    scr_clear_q <= scr_clear;
    scr_row_q <= scr_row;
    hst_wait_q <= rst_n && hst_valid && !hst_ready;
    hst_write_q <= hst_write;
    hst_row_q <= hst_row;
    hst_wdata_q <= hst_wdata;
  end

  always_comb begin
    assume (ch1_req_valid[7:1] == '0 && ch1_clr_valid[7:1] == '0);
    assume (scr_req_valid[7:1] == '0 && hst_req_valid[7:1] == '0);
    if (!fv_first) begin
      if (ch1_wait_q && valid[1]) begin
        assume (rmw[1] == ch1_rmw_q && row[1] == ch1_row_q && pos[1] == ch1_pos_q &&
                kcode[1] == ch1_kcode_q);
      end
      if (ch1_clr_wait_q && clr_valid[1]) assume (clr_row[1] == ch1_clr_row_q);
      if (scr_wait_q) assume (scr_valid && scr_clear == scr_clear_q && scr_row == scr_row_q);
      if (hst_wait_q) begin
        assume (hst_valid && hst_write == hst_write_q && hst_row == hst_row_q &&
                hst_wdata == hst_wdata_q);
      end
    end
  end

  // Channel 1 outside channel 0's partition, and no scrubber clear, while
  // channel 0 is enabled
  logic [ROW_W-1:0] part_row;
  logic [ROW_W-1:0] half_rows;
  logic [  ROW_W:0] part_end;
  assign part_row  = ROW_W'(cfg_part_base) << 7;
  assign half_rows = ROW_W'(64) << cfg_part_size;
  assign part_end  = {1'b0, part_row} + ({1'b0, half_rows} << 1);

  function automatic logic outside(logic [ROW_W-1:0] word);
    return word < part_row || {1'b0, word} >= part_end;
  endfunction

  always_comb begin
    if (cfg_enable) begin
      if (valid[1]) assume (outside(row[1]));
      if (clr_valid[1]) assume (outside(clr_row[1]));
      if (scr_valid) assume (!scr_clear);
    end
  end

  // Bits an insert sets
  function automatic logic [63:0] position_bits(logic [23:0] positions, logic [1:0] code);
    logic [63:0] bits;
    bits = '0;
    for (int m = 0; m < 4; m++) begin
      if (m <= code) bits[positions[m*6+:6]] = 1'b1;
    end
    return bits;
  endfunction

  function automatic logic same_positions(logic [23:0] left, logic [23:0] right, logic [1:0] code);
    logic same;
    same = 1'b1;
    for (int m = 0; m < 4; m++) begin
      if (m <= code && left[m*6+:6] != right[m*6+:6]) same = 1'b0;
    end
    return same;
  endfunction

  // Accesses of bank 0 granted in this cycle
  logic [2*NUM_CHANNELS+1:0] grants;
  logic read_grant;
  logic [2:0] read_src;
  logic [ROW_W-1:0] read_row;
  logic read_rmw;
  logic [63:0] read_bits;
  logic write_grant;
  logic [ROW_W-1:0] write_row;
  logic [63:0] write_data;
  logic write_host;

  always_comb begin
    grants = {hst_ready, scr_ready, clr_ready, ready};
    read_grant = 1'b0;
    read_src = 3'd7;
    read_row = '0;
    read_rmw = 1'b0;
    read_bits = '0;
    write_grant = 1'b0;
    write_row = '0;
    write_data = '0;
    write_host = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ready[c]) begin
        read_grant = 1'b1;
        read_src   = 3'(c);
        read_row   = row[c];
        read_rmw   = rmw[c];
        read_bits  = rmw[c] ? position_bits(pos[c], kcode[c]) : '0;
      end
      if (clr_ready[c]) begin
        write_grant = 1'b1;
        write_row   = clr_row[c];
      end
    end
    if (scr_ready && !scr_clear) begin
      read_grant = 1'b1;
      read_src   = SRC_SCRUB;
      read_row   = scr_row;
      read_rmw   = 1'b1;
    end
    if (scr_ready && scr_clear) begin
      write_grant = 1'b1;
      write_row   = scr_row;
    end
    if (hst_ready && !hst_write) begin
      read_grant = 1'b1;
      read_src   = SRC_HOST;
      read_row   = hst_row;
    end
    if (hst_ready && hst_write) begin
      write_grant = 1'b1;
      write_row   = hst_row;
      write_data  = hst_wdata;
      write_host  = 1'b1;
    end
  end

  // The watched word as the ordering rules define it
  logic [63:0] value;
  logic read_mine;
  logic write_mine;
  assign read_mine  = read_grant && read_row == fv_row;
  assign write_mine = write_grant && write_row == fv_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (write_mine) begin
      value <= write_data;
    end else if (read_mine && read_rmw) begin
      value <= value | read_bits;
    end
  end

  // Writes of the word on their way to the SRAM: a write without read lands
  // at the end of the cycle after its grant, a RMW at the end of the sixth.
  // The last one landed is what the SRAM holds.
  logic write_landing;
  logic [63:0] write_landing_value;
  logic [RMW_LAND-1:0] rmw_landing;
  logic [63:0] rmw_landing_value[RMW_LAND];
  logic [63:0] stored;
  logic [63:0] value_next;
  assign value_next = value | read_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_landing <= 1'b0;
      rmw_landing   <= '0;
      stored        <= '0;
    end else begin
      write_landing <= write_mine;
      rmw_landing   <= {rmw_landing[RMW_LAND-2:0], read_mine && read_rmw};
      if (write_landing) stored <= write_landing_value;
      else if (rmw_landing[RMW_LAND-1]) stored <= rmw_landing_value[RMW_LAND-1];
    end
  end

  always_ff @(posedge clk) begin
    write_landing_value  <= write_data;
    rmw_landing_value[0] <= value_next;
    for (int s = 1; s < RMW_LAND; s++) rmw_landing_value[s] <= rmw_landing_value[s-1];
  end

  // Checks start after reset
  logic checks_on;
  assign checks_on = rst_n;

  // Reads whose data is checked
  logic read_checked;
  assign read_checked = read_mine;

  `include "mlg_bank0_stages.svh"

  // The other banks read nothing
  for (genvar b = 1; b < NUM_BANKS; b++) begin : g_idle
    always_comb begin
      if (rst_n) begin
        assert (!u_memory.g_bank[b].u_bank.bnk_valid_s1 && !u_memory.g_bank[b].u_bank.bnk_valid_s2);
        assert (!u_memory.g_bank[b].u_bank.bnk_valid_s3 && !u_memory.g_bank[b].u_bank.bnk_valid_s4);
        assert (!u_memory.g_bank[b].u_bank.bnk_valid_s5);
        assert (!lrn_req_valid[b] && !u_learn.lrn_look_wait_r[b]);
        assert (u_learn.lrn_pend_cnt_r[b*2+:2] == '0 && u_learn.lrn_ins_cnt_r[b*2+:2] == '0);
      end
    end
  end


  always_comb begin
    if (rst_n) begin
      // At most one write of the word on its way, which holds the value
      assert (at_most_one({rmw_landing, write_landing}));
      if (write_landing) begin
        assert (value == write_landing_value);
      end else if (rmw_landing != '0) begin
        for (int s = 0; s < RMW_LAND; s++) begin
          if (rmw_landing[s]) assert (value == rmw_landing_value[s]);
        end
      end else begin
        assert (value == stored);
      end
      if (u_memory.g_bank[0].u_bank.bnk_we_s6 && u_memory.g_bank[0].u_bank.bnk_row_s6 == fv_row) begin
        assert (write_landing || rmw_landing[RMW_LAND-1]);
      end
      if (write_landing) begin
        assert (u_memory.g_bank[0].u_bank.bnk_we_s6 && u_memory.g_bank[0].u_bank.bnk_row_s6 == fv_row);
      end
      for (int s = 0; s < RSP_DELAY; s++) begin
        if (pipe_valid[s]) assert (odd == (s % 2 == 0));
        assert ((pipe_valid[s] && pipe_rmw[s] && pipe_row[s] == fv_row) == rmw_landing[s]);
        assert (stage_valid[s] == pipe_valid[s]);
        if (pipe_valid[s]) begin
          assert (stage_row[s] == pipe_row[s] && stage_src[s] == pipe_src[s]);
          assert ((stage_op[s] == 2'd1 || stage_op[s] == 2'd2) == pipe_rmw[s]);
        end
      end
    end
  end

  // The SRAM holds the last landed value and its check byte
  logic [7:0] value_check;
  mlg_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_value_check (
      .enc_data (stored),
      .enc_check(value_check)
  );

  always_comb begin
    if (rst_n) begin
      assert (u_memory.g_bank[0].u_bank.u_data_ram.mem[fv_row] == stored);
      assert (u_memory.g_bank[0].u_bank.u_check_ram.mem[fv_row] == value_check);
    end
  end


  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < RSP_DELAY - 1; s++) begin
        if (pipe_valid[s] && stage_op[s] == 2'd1) begin
          assert (position_bits(stage_pos[s], stage_kcode[s]) == pipe_bits[s]);
        end
      end
      if (pipe_valid[RSP_DELAY-1])
        assert (u_memory.g_bank[0].u_bank.bnk_set_s5 == pipe_bits[RSP_DELAY-1]);
      for (int s = 0; s < RSP_DELAY; s++) begin
        if (pipe_valid[s] && pipe_check[s]) assert (pipe_row[s] == fv_row);
        if (pipe_valid[s] && stage_op[s] != 2'd1) assert (pipe_bits[s] == '0);
        if (rmw_landing[s]) begin
          assert (pipe_check[s]);
          assert (pipe_value[s] == stored);
          assert (rmw_landing_value[s] == (pipe_value[s] | pipe_bits[s]));
        end
      end
      if (pipe_valid[1] && pipe_check[1]) begin
        assert (u_memory.g_bank[0].u_bank.u_data_ram.ram_rdata_r == pipe_value[1]);
        assert (u_memory.g_bank[0].u_bank.u_check_ram.ram_rdata_r == read_check_s2);
      end
      if (pipe_valid[2] && pipe_check[2]) begin
        assert (u_memory.g_bank[0].u_bank.bnk_data_s3 == pipe_value[2]);
        assert (u_memory.g_bank[0].u_bank.bnk_check_s3 == read_check_s3);
      end
      if (pipe_valid[3] && pipe_check[3]) begin
        assert (u_memory.g_bank[0].u_bank.bnk_data_s4 == pipe_value[3]);
        assert (u_memory.g_bank[0].u_bank.bnk_syndrome_s4 == '0);
      end
      if (pipe_valid[4] && pipe_check[4]) begin
        assert (u_memory.g_bank[0].u_bank.bnk_fixed_s5 == pipe_value[4]);
        assert (!u_memory.g_bank[0].u_bank.bnk_uncorrectable_s5);
      end
      if (rmw_landing[RSP_DELAY-1]) begin
        assert (u_memory.g_bank[0].u_bank.bnk_merged_s5 == rmw_landing_value[RSP_DELAY-1]);
      end
      if ((write_landing || rmw_landing[RMW_LAND-1]) && u_memory.g_bank[0].u_bank.bnk_we_s6) begin
        assert (u_memory.g_bank[0].u_bank.bnk_wdata_s6 == landing_value);
        assert (u_memory.g_bank[0].u_bank.bnk_wcheck_s6 == landing_check);
      end
      if (rmw_landing[RMW_LAND-1] && !u_memory.g_bank[0].u_bank.bnk_we_s6) begin
        assert (stored == landing_value);
      end
    end
  end

  // Channel 0's accesses of bank 0 in flight, oldest last
  logic [RSP_DELAY:0] grant_pipe;
  logic rmw_pipe[RSP_DELAY];
  logic grant;
  assign grant = ready[0];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_pipe <= '0;
    else grant_pipe <= {grant_pipe[RSP_DELAY-1:0], grant};
  end
  always_ff @(posedge clk) begin
    rmw_pipe[0] <= rmw[0];
    for (int s = 1; s < RSP_DELAY; s++) rmw_pipe[s] <= rmw_pipe[s-1];
  end

  // Item in learning control
  logic [10:0] item_idx;
  logic [23:0] item_pos;
  assign item_idx = u_learn.lrn_idx_s1[0+:11];
  assign item_pos = u_learn.lrn_pos_s1[0+:24];

  function automatic logic [ROW_W-1:0] word_row(logic [ROW_W-1:0] base, logic [ROW_W-1:0] half,
                                                logic upper, logic [10:0] index);
    return base + (upper ? half : '0) + ROW_W'(index);
  endfunction

  // The chosen insert: a RMW of a tile that passed the insert decision, into
  // its active word (band missing) or its shadow word (shadow inserts on),
  // whichever is the watched one. It lives until the next swap, or the one
  // after if shadow inserts were on.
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
  logic [ROW_W-1:0] chosen_word;
  assign flip = lrn_active_half != half_q;
  assign swaps_now = arm_swaps + flip;
  assign live = armed && (swaps_now == 3'd0 || (arm_shadow && swaps_now == 3'd1));
  assign chosen_word = word_row(part_row, half_rows, lrn_active_half ^ fv_which, item_idx);
  assign arm = !armed && fv_arm && lrn_insert && cfg_enable && u_learn.lrn_band_en[0] &&
      (fv_which ? lrn_shadow_on : !u_learn.lrn_present_s2[0]) && chosen_word == fv_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      arm_shadow <= 1'b0;
      arm_half <= 1'b0;
      arm_swaps <= 2'd0;
      arm_idx <= '0;
      arm_pos <= '0;
      active_word <= '0;
      shadow_word <= '0;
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

  // A host write replaces the word with data we do not know. An insert with
  // the same positions sets them again, and a clear wipes the word.
  logic [63:0] arm_bits;
  logic [23:0] now_pos;
  logic [63:0] now_bits;
  logic host_q;
  logic host_now;
  logic same_insert;
  logic has_bits;
  assign arm_bits = position_bits(arm_pos, cfg_kcode);
  assign now_pos = arm ? item_pos : arm_pos;
  assign now_bits = position_bits(now_pos, cfg_kcode);
  assign host_now = arm ? 1'b0 : host_q;
  assign same_insert = grant && rmw[0] && row[0] == fv_row && same_positions(
      pos[0], now_pos, cfg_kcode
  );
  assign has_bits = (value & now_bits) == now_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_q <= 1'b0;
    else if (write_mine) host_q <= write_host;
    else if (same_insert) host_q <= 1'b0;
    else host_q <= host_now;
  end

  // Later tile with the same index and positions, while the watched word is
  // the live one
  logic check;
  logic [ROW_W-1:0] live_word;
  logic live_index;
  assign live_index = swaps_now == 3'd0 ? 1'b0 : 1'b1;
  assign live_word = live_index ? shadow_word : active_word;
  assign check = armed && live && grant && !rmw[0] && item_idx == arm_idx && same_positions(
      item_pos, arm_pos, cfg_kcode
  );

  // It reads the live word, which holds the positions unless the host wrote it
  always_comb begin
    if (rst_n && check) begin
      assert (row[0] == live_word);
      if (live_index == fv_which) assert (has_bits || host_now);
    end
  end

  // Learning control then finds the band present
  logic read_known_pipe[RSP_DELAY];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RSP_DELAY; s++) read_known_pipe[s] <= 1'b0;
    end else begin
      read_known_pipe[0] <= check && live_index == fv_which && cfg_enable && !host_now;
      for (int s = 1; s < RSP_DELAY; s++) read_known_pipe[s] <= read_known_pipe[s-1] && cfg_enable;
    end
  end

  logic known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) known_q <= 1'b0;
    else if (read_known_pipe[RSP_DELAY-1] && cfg_enable) known_q <= 1'b1;
    else if (u_learn.lrn_state_r != ST_LOOKUP || !cfg_enable) known_q <= 1'b0;
  end

  always_comb begin
    if (rst_n && read_known_pipe[RSP_DELAY-1]) begin
      assert (mem_rsp_valid[0] && (mem_rsp_data[0+:64] & arm_bits) == arm_bits);
    end
    if (rst_n && cfg_enable && known_q && u_learn.lrn_state_r == ST_LOOKUP &&
        u_learn.lrn_look_wait_r == '0) begin
      assert (u_learn.lrn_present_s2[0] || u_learn.lrn_unc_s2[0]);
    end
  end

  // Induction helpers of learning control, which also hold as checks of the
  // design
  logic [12:0] clear_engine_rows[NUM_BANKS];
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_clear_row
    assign clear_engine_rows[b] = u_clear.g_bank[b].scb_row_r;
  end

  logic [2:0] state;
  logic [ROW_W-1:0] lookup_word;
  logic [ROW_W-1:0] other_word;
  logic [12:0] clear_first;
  logic [12:0] clear_last;
  logic t1_pending;
  logic pending_active;
  logic so;
  logic has_arm_bits;
  assign state = u_learn.lrn_state_r;
  assign so = lrn_shadow_on;
  assign lookup_word = word_row(part_row, half_rows, lrn_active_half, item_idx);
  assign other_word = word_row(part_row, half_rows, !lrn_active_half, item_idx);
  assign clear_first = (13'(cfg_part_base) << 7) + (lrn_active_half ? 13'd0 : 13'(half_rows));
  assign clear_last = clear_first + 13'(half_rows) - 13'd1;
  assign pending_active = u_learn.lrn_req_valid_r[0] && (u_learn.lrn_shadow_need_r[0] || !so);
  assign has_arm_bits = (value & arm_bits) == arm_bits;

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
      if (grant_pipe[s]) begin
        flight_all = flight_all + 3'd1;
        if (rmw_pipe[s]) flight_insert = flight_insert + 3'd1;
        else flight_lookup = flight_lookup + 3'd1;
        for (int o = s + 1; o < RSP_DELAY; o++) begin
          if (rmw_pipe[s] && grant_pipe[o] && !rmw_pipe[o]) lookup_before_insert = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Channel 0's grants are the bank's reads from channel 0
      for (int s = 0; s < RSP_DELAY; s++) begin
        assert (grant_pipe[s] == (pipe_valid[s] && pipe_src[s] == 3'd0));
        if (grant_pipe[s]) assert (rmw_pipe[s] == pipe_rmw[s]);
      end

      // Learning control counts what is in flight, and responses come in order
      assert (u_learn.lrn_pend_cnt_r[0+:2] == flight_all[1:0] && flight_all <= 3'd3);
      assert (u_learn.lrn_ins_cnt_r[0+:2] == flight_insert[1:0]);
      assert (!lookup_before_insert);
      if (state == ST_LOOKUP) begin
        assert (flight_insert <= 3'd2);
        if (u_learn.lrn_req_valid_r[0])
          assert (flight_lookup == 3'd0);
          else assert (flight_lookup == {2'd0, u_learn.lrn_look_wait_r[0]});
      end else begin
        assert (!u_learn.lrn_look_wait_r[0]);
      end
      if (state == ST_INSERT) begin
        assert (flight_lookup == 3'd0);
        assert (flight_insert + u_learn.lrn_req_valid_r[0] + u_learn.lrn_shadow_need_r[0] <= 3'd2);
      end
      if (state == ST_IDLE || state == ST_GATE)
        assert (flight_lookup == 3'd0 && flight_insert <= 3'd2);

      if (running_q) assert (u_learn.lrn_band_en == 8'd1);

      // The checked lookup until its response is taken
      for (int s = 0; s < RSP_DELAY; s++) begin
        if (read_known_pipe[s]) begin
          assert (grant_pipe[s] && !rmw_pipe[s] && pipe_check[s] && state == ST_LOOKUP);
          assert ((pipe_value[s] & arm_bits) == arm_bits);
          assert (!u_learn.lrn_req_valid_r[0] && u_learn.lrn_look_wait_r[0]);
          assert (same_positions(item_pos, arm_pos, cfg_kcode));
        end
      end
      if (known_q) assert (state == ST_LOOKUP || state == ST_INSERT);
      if (known_q && state == ST_LOOKUP) begin
        assert (!u_learn.lrn_look_wait_r[0] && (u_learn.lrn_present_s2[0] || u_learn.lrn_unc_s2[0]));
      end
      assert (state <= ST_DRAIN);

      // Requests of band 0 by state
      if (state != ST_LOOKUP && state != ST_INSERT) begin
        assert (!u_learn.lrn_req_valid_r[0] && !u_learn.lrn_shadow_need_r[0]);
      end
      if (state == ST_LOOKUP) begin
        assert (!u_learn.lrn_shadow_need_r[0]);
        if (u_learn.lrn_req_valid_r[0]) begin
          assert (!rmw[0] && row[0] == lookup_word && u_learn.lrn_look_wait_r[0]);
        end
      end
      if (state == ST_INSERT && u_learn.lrn_req_valid_r[0]) begin
        assert (rmw[0]);
        if (u_learn.lrn_shadow_need_r[0])
          assert (row[0] == lookup_word && so && !u_learn.lrn_present_s2[0]);
          else assert (row[0] == (so ? other_word : lookup_word));
        if (!so) assert (!u_learn.lrn_present_s2[0]);
      end
      if (u_learn.lrn_shadow_need_r[0]) assert (state == ST_INSERT);
      if (lrn_insert) begin
        assert (state == ST_INSERT && !u_learn.lrn_unc_s2[0]);
        assert (u_learn.lrn_req_valid_r[0] == (!u_learn.lrn_present_s2[0] || so));
        assert (u_learn.lrn_shadow_need_r[0] == (!u_learn.lrn_present_s2[0] && so));
      end

      // The chosen tile while its inserts are issued
      if (t1_pending) begin
        assert (armed && state == ST_INSERT && item_idx == arm_idx && item_pos == arm_pos);
        assert (so == arm_shadow && lrn_active_half == arm_half && arm_swaps == 2'd0 && !flip);
        if (!fv_which && !pending_active) assert (has_arm_bits || host_q);
        if (fv_which && so && !u_learn.lrn_req_valid_r[0]) assert (has_arm_bits || host_q);
      end

      // Indexes lie inside the half
      if (state != ST_IDLE) assert ((item_idx & ~idx_mask) == 0);

      // The chosen tile afterwards
      if (armed) begin
        assert ((arm_idx & ~idx_mask) == 0);
        assert (active_word == word_row(part_row, half_rows, arm_half, arm_idx));
        assert (shadow_word == word_row(part_row, half_rows, !arm_half, arm_idx));
        assert (fv_row == (fv_which ? shadow_word : active_word));
        if (fv_which) assert (arm_shadow);
        if (arm_swaps != 2'd2) assert (half_q == (arm_half ^ arm_swaps[0]));
        if (!fv_which && !t1_pending && arm_swaps == 2'd0) assert (has_arm_bits || host_q);
        if (fv_which && !t1_pending && arm_swaps != 2'd2) assert (has_arm_bits || host_q);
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
  assign clear_checks_on = rst_n;
  `include "mlg_learn_clear_checks.svh"

  // Writes of channel 1 at bank 0 while the insert lives
  logic other_insert_q;
  logic other_clear_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_insert_q <= 1'b0;
      other_clear_q  <= 1'b0;
    end else if (arm) begin
      other_insert_q <= 1'b0;
      other_clear_q  <= 1'b0;
    end else begin
      if (ready[1] && rmw[1]) other_insert_q <= 1'b1;
      if (clr_ready[1]) other_clear_q <= 1'b1;
    end
  end

  // Reachability: the band found present through the real memory in the
  // shadow word after a swap, with inserts and clears of channel 1 since the
  // insert, and a host write of the watched word while the insert lives. The
  // host has no slot before the second wheel, so its write comes late.
  always_comb begin
    if (rst_n && armed && live && write_mine && write_host) cover (1'b1);
    if (rst_n && cfg_enable && known_q && u_learn.lrn_state_r == ST_LOOKUP &&
        u_learn.lrn_look_wait_r == '0) begin
      cover (u_learn.lrn_present_s2[0] && fv_which && arm_swaps == 2'd1 && other_insert_q &&
             other_clear_q);
    end
  end

endmodule
