// Grant-order linearizability of one bank of the memory
//
// Bank 0 serves free requests of every channel, clear engine, the scrubber
// (RMW and clear) and the host (read and write), with any slot table, which
// may change at any time. We watch one word and keep its value as the
// specification defines it: every access takes effect at its grant, an
// insert sets its positions, a scrub keeps the value, clears write zeros and
// a host write puts its data. From the first clear or host write of the word
// on, every read of it returns that value five cycles after its grant, and
// never as uncorrectable. Upsets are left out.
module mlg_memory_order_fv #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic [                 63:0] mem_slot_table,
    input logic [   NUM_CHANNELS*8-1:0] ch_req_valid,
    input logic [   NUM_CHANNELS*8-1:0] ch_req_rmw,
    input logic [NUM_CHANNELS*8*10-1:0] ch_req_row,
    input logic [NUM_CHANNELS*8*24-1:0] ch_req_pos,
    input logic [ NUM_CHANNELS*8*2-1:0] ch_req_kcode,
    input logic [   NUM_CHANNELS*8-1:0] clr_req_valid,
    input logic [NUM_CHANNELS*8*10-1:0] clr_req_row,
    input logic [                  7:0] scr_req_valid,
    input logic [                  7:0] scr_req_clear,
    input logic [             8*10-1:0] scr_req_row,
    input logic [                  7:0] hst_req_valid,
    input logic [                  7:0] hst_req_write,
    input logic [             8*10-1:0] hst_req_row,
    input logic [                511:0] hst_req_wdata,

    // The watched word
    input logic [9:0] fv_row
);

  localparam int NUM_BANKS = 8;
  localparam int ROW_W = 10;
  localparam int RSP_DELAY = 5;
  localparam int RMW_LAND = 6;

  // Requester codes in our pipelines
  localparam logic [2:0] SRC_SCRUB = 3'd4;
  localparam logic [2:0] SRC_HOST = 3'd5;

  logic [NUM_CHANNELS*8-1:0] ch_req_ready;
  logic [NUM_CHANNELS*8-1:0] ch_rsp_valid;
  logic [NUM_CHANNELS*8*64-1:0] ch_rsp_data;
  logic [NUM_CHANNELS*8-1:0] ch_rsp_uncorrectable;
  logic [NUM_CHANNELS*8-1:0] clr_req_ready;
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
      .ch_req_valid         (ch_req_valid),
      .ch_req_ready         (ch_req_ready),
      .ch_req_rmw           (ch_req_rmw),
      .ch_req_row           (ch_req_row),
      .ch_req_pos           (ch_req_pos),
      .ch_req_kcode         (ch_req_kcode),
      .ch_rsp_valid         (ch_rsp_valid),
      .ch_rsp_data          (ch_rsp_data),
      .ch_rsp_corrected     (),
      .ch_rsp_uncorrectable (ch_rsp_uncorrectable),
      .clr_req_valid        (clr_req_valid),
      .clr_req_ready        (clr_req_ready),
      .clr_req_row          (clr_req_row),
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
      .mem_ch_busy          ()
  );

  // Reset in the first cycle, one watched word throughout
  logic fv_first = 1'b1;
  logic [ROW_W-1:0] row_q;
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
    row_q <= fv_row;
  end
  always_comb begin
    if (fv_first)
      assume (!rst_n);
      else assume (fv_row == row_q);
  end

  `include "mlg_bank0_ports.svh"

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port
    localparam int PORT = c * NUM_BANKS;
    assign valid[c] = ch_req_valid[PORT];
    assign ready[c] = ch_req_ready[PORT];
    assign rmw[c] = ch_req_rmw[PORT];
    assign row[c] = ch_req_row[PORT*ROW_W+:ROW_W];
    assign pos[c] = ch_req_pos[PORT*24+:24];
    assign kcode[c] = ch_req_kcode[PORT*2+:2];
    assign rsp_valid[c] = ch_rsp_valid[PORT];
    assign rsp_data[c] = ch_rsp_data[PORT*64+:64];
    assign rsp_unc[c] = ch_rsp_uncorrectable[PORT];
    assign clr_valid[c] = clr_req_valid[PORT];
    assign clr_ready[c] = clr_req_ready[PORT];
    assign clr_row[c] = clr_req_row[PORT*ROW_W+:ROW_W];
  end

  // Requests are held with their fields until granted. Channels and clear
  // engines may withdraw one instead.
  logic [NUM_CHANNELS-1:0] wait_q;
  logic [NUM_CHANNELS-1:0] clr_wait_q;
  logic [NUM_CHANNELS-1:0] rmw_q;
  logic [ROW_W-1:0] row_hold_q[NUM_CHANNELS];
  logic [23:0] pos_q[NUM_CHANNELS];
  logic [1:0] kcode_q[NUM_CHANNELS];
  logic [ROW_W-1:0] clr_row_q[NUM_CHANNELS];
  logic scr_wait_q;
  logic scr_clear_q;
  logic [ROW_W-1:0] scr_row_q;
  logic hst_wait_q;
  logic hst_write_q;
  logic [ROW_W-1:0] hst_row_q;
  logic [63:0] hst_wdata_q;

  always_ff @(posedge clk) begin
    wait_q <= rst_n ? valid & ~ready : '0;
    clr_wait_q <= rst_n ? clr_valid & ~clr_ready : '0;
    rmw_q <= rmw;
    row_hold_q <= row;
    pos_q <= pos;
    kcode_q <= kcode;
    clr_row_q <= clr_row;
    scr_wait_q <= rst_n && scr_valid && !scr_ready;
    scr_clear_q <= scr_clear;
    scr_row_q <= scr_row;
    hst_wait_q <= rst_n && hst_valid && !hst_ready;
    hst_write_q <= hst_write;
    hst_row_q <= hst_row;
    hst_wdata_q <= hst_wdata;
  end

  always_comb begin
    if (!fv_first) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (wait_q[c] && valid[c]) begin
          assume (rmw[c] == rmw_q[c] && row[c] == row_hold_q[c] && pos[c] == pos_q[c] &&
                  kcode[c] == kcode_q[c]);
        end
        if (clr_wait_q[c] && clr_valid[c]) assume (clr_row[c] == clr_row_q[c]);
      end
      if (scr_wait_q) assume (scr_valid && scr_clear == scr_clear_q && scr_row == scr_row_q);
      if (hst_wait_q) begin
        assume (hst_valid && hst_write == hst_write_q && hst_row == hst_row_q &&
                hst_wdata == hst_wdata_q);
      end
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

  // Accesses granted in this cycle
  logic [2*NUM_CHANNELS+1:0] grants;
  logic read_grant;
  logic [2:0] read_src;
  logic [ROW_W-1:0] read_row;
  logic read_rmw;
  logic [63:0] read_bits;
  logic write_grant;
  logic [ROW_W-1:0] write_row;
  logic [63:0] write_data;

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
    end
  end

  // The watched word as the specification defines it
  logic known;
  logic [63:0] value;
  logic read_mine;
  logic write_mine;
  assign read_mine  = read_grant && read_row == fv_row;
  assign write_mine = write_grant && write_row == fv_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= 1'b0;
      value <= '0;
    end else if (write_mine) begin
      known <= 1'b1;
      value <= write_data;
    end else if (read_mine && read_rmw) begin
      value <= value | read_bits;
    end
  end

  // Writes of the word on their way to the SRAM. A write without read lands
  // at the end of the cycle after its grant, a RMW at the end of the sixth.
  // Each carries the value it leaves, and the last one landed is what the
  // SRAM must hold.
  logic write_landing;
  logic write_landing_known;
  logic [63:0] write_landing_value;
  logic [RMW_LAND-1:0] rmw_landing;
  logic rmw_landing_known[RMW_LAND];
  logic [63:0] rmw_landing_value[RMW_LAND];
  logic stored_known;
  logic [63:0] stored;
  logic [63:0] value_next;
  assign value_next = value | read_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_landing <= 1'b0;
      rmw_landing   <= '0;
      stored_known  <= 1'b0;
    end else begin
      write_landing <= write_mine;
      rmw_landing   <= {rmw_landing[RMW_LAND-2:0], read_mine && read_rmw};
      if (write_landing) stored_known <= write_landing_known;
      else if (rmw_landing[RMW_LAND-1]) stored_known <= rmw_landing_known[RMW_LAND-1];
    end
  end

  always_ff @(posedge clk) begin
    write_landing_known  <= 1'b1;
    write_landing_value  <= write_data;
    rmw_landing_known[0] <= known;
    rmw_landing_value[0] <= value_next;
    for (int s = 1; s < RMW_LAND; s++) begin
      rmw_landing_known[s] <= rmw_landing_known[s-1];
      rmw_landing_value[s] <= rmw_landing_value[s-1];
    end
    if (write_landing) stored <= write_landing_value;
    else if (rmw_landing[RMW_LAND-1]) stored <= rmw_landing_value[RMW_LAND-1];
  end

  // Checks start after reset
  logic checks_on;
  assign checks_on = rst_n && !fv_first;

  // Reads whose data is checked
  logic read_checked;
  assign read_checked = read_mine && known;

  `include "mlg_bank0_stages.svh"

  always_comb begin
    if (rst_n && !fv_first) begin
      // At most one write of the word on its way, which holds the value
      assert (at_most_one({rmw_landing, write_landing}));
      if (write_landing) begin
        assert (known == write_landing_known && value == write_landing_value);
      end else if (rmw_landing != '0) begin
        for (int s = 0; s < RMW_LAND; s++) begin
          if (rmw_landing[s])
            assert (known == rmw_landing_known[s] && value == rmw_landing_value[s]);
        end
      end else begin
        assert (known == stored_known && (!known || value == stored));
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

  // Induction helper: the SRAM holds the last landed value and its check
  // byte
  logic [7:0] value_check;
  mlg_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_value_check (
      .enc_data (stored),
      .enc_check(value_check)
  );

  always_comb begin
    if (rst_n && !fv_first && stored_known) begin
      assert (u_memory.g_bank[0].u_bank.u_data_ram.mem[fv_row] == stored);
      assert (u_memory.g_bank[0].u_bank.u_check_ram.mem[fv_row] == value_check);
    end
  end

  always_comb begin
    if (rst_n && !fv_first) begin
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
          assert (pipe_check[s] == rmw_landing_known[s]);
          if (rmw_landing_known[s]) begin
            assert (stored_known && pipe_value[s] == stored);
            assert (rmw_landing_value[s] == (pipe_value[s] | pipe_bits[s]));
          end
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
      if (rmw_landing[RSP_DELAY-1] && rmw_landing_known[RSP_DELAY-1]) begin
        assert (u_memory.g_bank[0].u_bank.bnk_merged_s5 == rmw_landing_value[RSP_DELAY-1]);
      end
      if ((write_landing || (rmw_landing[RMW_LAND-1] && rmw_landing_known[RMW_LAND-1])) &&
          u_memory.g_bank[0].u_bank.bnk_we_s6) begin
        assert (u_memory.g_bank[0].u_bank.bnk_wdata_s6 == landing_value);
        assert (u_memory.g_bank[0].u_bank.bnk_wcheck_s6 == landing_check);
      end
      if (rmw_landing[RMW_LAND-1] && rmw_landing_known[RMW_LAND-1] &&
          !u_memory.g_bank[0].u_bank.bnk_we_s6) begin
        assert (stored_known && stored == landing_value);
      end
    end
  end

  // Reachability: a host read and a lookup granted after an insert of the
  // word, and a scrub RMW between them
  logic inserted_q;
  logic scrubbed_q;
  logic [RSP_DELAY-1:0] after_insert;
  logic [RSP_DELAY-1:0] after_scrub;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_q   <= 1'b0;
      scrubbed_q   <= 1'b0;
      after_insert <= '0;
      after_scrub  <= '0;
    end else begin
      if (write_mine) begin
        inserted_q <= 1'b0;
        scrubbed_q <= 1'b0;
      end else if (known && read_mine && read_rmw && read_src != SRC_SCRUB) begin
        inserted_q <= 1'b1;
      end else if (inserted_q && read_mine && read_src == SRC_SCRUB) begin
        scrubbed_q <= 1'b1;
      end
      after_insert <= {after_insert[RSP_DELAY-2:0], inserted_q && read_mine && !read_rmw};
      after_scrub  <= {after_scrub[RSP_DELAY-2:0], scrubbed_q && read_mine && !read_rmw};
    end
  end
  always_comb begin
    if (rst_n && due && due_check) begin
      cover (after_insert[RSP_DELAY-1] && due_src == SRC_HOST && due_value != '0);
      cover (after_scrub[RSP_DELAY-1] && due_src == 3'd0);
    end
  end

endmodule
