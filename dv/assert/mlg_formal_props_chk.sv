// Simulation forms of the formal containment, presence, ordering and service
// properties

// A clear writes exactly the rows of the half or partition it was started on
module mlg_clear_range_chk #(
    parameter int NUM_BANKS   = 8,
    parameter int BANK_ADDR_W = 12
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             scb_start,
    input logic                             scb_whole,
    input logic                             scb_half,
    input logic [                      4:0] cfg_part_base,
    input logic [                      2:0] cfg_part_size,
    input logic [            NUM_BANKS-1:0] clr_req_valid,
    input logic [            NUM_BANKS-1:0] clr_req_ready,
    input logic [NUM_BANKS*BANK_ADDR_W-1:0] clr_req_row,
    input logic                             scb_busy
);

  localparam int UNIT_ROWS = 1024 / NUM_BANKS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic go;
  int unsigned half_rows;
  int unsigned first_row;
  int unsigned last_row;
  assign go = scb_start && !scb_busy;
  assign half_rows = (UNIT_ROWS / 2) << cfg_part_size;
  assign first_row = cfg_part_base * UNIT_ROWS + ((scb_half && !scb_whole) ? half_rows : 0);
  assign last_row = first_row + (scb_whole ? 2 * half_rows : half_rows) - 1;

  // Range of the running clear
  logic run_q;
  int unsigned first_q;
  int unsigned last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      first_q <= 0;
      last_q  <= 0;
    end else if (go) begin
      run_q   <= 1'b1;
      first_q <= first_row;
      last_q  <= last_row;
    end
  end

  // Partition in force. The host may change it only while the channel is
  // disabled and its clear has ended, so the check holds while the
  // registers have not changed under a running clear.
  logic locked_q;
  logic lock_kept_q;
  logic [4:0] base_q;
  logic [2:0] size_q;
  wire lock_kept = lock_kept_q && !(locked_q && (cfg_part_base != base_q || cfg_part_size != size_q));
  int unsigned part_first;
  int unsigned part_rows;
  assign part_first = cfg_part_base * UNIT_ROWS;
  assign part_rows  = UNIT_ROWS << cfg_part_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q    <= 1'b0;
      lock_kept_q <= 1'b1;
      base_q      <= '0;
      size_q      <= '0;
    end else begin
      locked_q    <= scb_busy || go;
      lock_kept_q <= lock_kept;
      base_q      <= cfg_part_base;
      size_q      <= cfg_part_size;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    int unsigned row;
    assign row = int'(clr_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]);

    a_clear_in_partition :
    assert property (clr_req_valid[b] && lock_kept |-> row >= part_first && row < part_first + part_rows);

    a_clear_in_range :
    assert property (clr_req_valid[b] |-> run_q && row >= first_q && row <= last_q);
    a_clear_from_first :
    assert property (go |=> clr_req_valid[b] && row == first_q);
    a_clear_goes_on :
    assert property (clr_req_valid[b] && clr_req_ready[b] && row != last_q |=> clr_req_valid[b]);
    a_clear_stops_at_last :
    assert property (clr_req_valid[b] && clr_req_ready[b] && row == last_q && !go |=> !clr_req_valid[b]);
  end

endmodule

// A lookup of a word and positions that this channel inserted reads every
// position as set, or finds the word uncorrectable, while the insert lives:
// an insert in the active half lives until the next swap, one in the shadow
// half until the swap after that. A host write to the word ends the life of
// the inserts granted before it, and an insert granted after it lives again.
// The bank's grant order is the order the memory keeps, so a lookup granted
// before the host write still expects the bits.
module mlg_presence_chk #(
    parameter int BANK_ADDR_W = 12
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cfg_enable,
    input logic [              4:0] cfg_part_base,
    input logic [              2:0] cfg_part_size,
    input logic [              7:0] lrn_req_valid,
    input logic [              7:0] lrn_req_ready,
    input logic [              7:0] lrn_req_rmw,
    input logic [8*BANK_ADDR_W-1:0] lrn_req_row,
    input logic [            191:0] lrn_req_pos,
    input logic [             15:0] lrn_req_kcode,
    input logic [            511:0] mem_rsp_data,
    input logic [              7:0] mem_rsp_uncorrectable,
    input logic [              7:0] lrn_rsp_lookup_valid,
    input logic [              7:0] lrn_look_wait_r,
    input logic                     lrn_active_half,
    input logic [              7:0] hst_req_ready,
    input logic [              7:0] hst_req_write,
    input logic [8*BANK_ADDR_W-1:0] hst_req_row
);

  localparam int NUM_BANKS = 8;
  localparam int UNIT_ROWS = 128;
  localparam int NUM_RECORDS = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [63:0] position_bits(logic [23:0] positions, logic [1:0] kcode);
    logic [63:0] bits = '0;
    for (int m = 0; m <= int'(kcode); m++) bits[positions[m*6+:6]] = 1'b1;
    return bits;
  endfunction

  int unsigned active_row;
  int unsigned half_rows;
  logic half_q;
  logic swap;
  assign half_rows = 64 << cfg_part_size;
  assign active_row = cfg_part_base * UNIT_ROWS + (lrn_active_half ? half_rows : 0);
  assign swap = lrn_active_half != half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_q <= 1'b0;
    else half_q <= lrn_active_half;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] row;
    logic [63:0] bits;
    logic grant;
    logic in_active;
    logic host_write;
    logic [BANK_ADDR_W-1:0] host_row;
    assign row = lrn_req_row[b*BANK_ADDR_W+:BANK_ADDR_W];
    assign bits = position_bits(lrn_req_pos[b*24+:24], lrn_req_kcode[b*2+:2]);
    assign grant = lrn_req_valid[b] && lrn_req_ready[b];
    assign in_active = int'(row) >= active_row && int'(row) < active_row + half_rows;
    assign host_write = hst_req_ready[b] && hst_req_write[b];
    assign host_row = hst_req_row[b*BANK_ADDR_W+:BANK_ADDR_W];

    // Last insert into each half, with the swaps it still survives
    logic [BANK_ADDR_W-1:0] rec_row[NUM_RECORDS];
    logic [63:0] rec_bits[NUM_RECORDS];
    logic [1:0] rec_lives[NUM_RECORDS];
    logic [63:0] expect_bits;
    logic expect_q;
    logic [63:0] expect_bits_q;

    always_comb begin
      expect_bits = '0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (rec_lives[r] != 0 && rec_row[r] == row && rec_bits[r] == bits) expect_bits = bits;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int r = 0; r < NUM_RECORDS; r++) rec_lives[r] <= 2'd0;
        expect_q <= 1'b0;
      end else if (!cfg_enable) begin
        for (int r = 0; r < NUM_RECORDS; r++) rec_lives[r] <= 2'd0;
        expect_q <= 1'b0;
      end else begin
        for (int r = 0; r < NUM_RECORDS; r++) begin
          if (host_write && rec_row[r] == host_row) rec_lives[r] <= 2'd0;
          else if (swap && rec_lives[r] != 0) rec_lives[r] <= rec_lives[r] - 2'd1;
        end
        if (grant && lrn_req_rmw[b]) begin
          rec_row[in_active?0 : 1]   <= row;
          rec_bits[in_active?0 : 1]  <= bits;
          rec_lives[in_active?0 : 1] <= in_active ? 2'd1 : 2'd2;
        end
        if (grant && !lrn_req_rmw[b]) begin
          expect_q <= expect_bits != '0;
          expect_bits_q <= expect_bits;
        end else if (lrn_rsp_lookup_valid[b] && lrn_look_wait_r[b]) begin
          expect_q <= 1'b0;
        end
      end
    end

    a_live_insert_present :
    assert property (expect_q && lrn_rsp_lookup_valid[b] && lrn_look_wait_r[b] && cfg_enable |->
        mem_rsp_uncorrectable[b] || (mem_rsp_data[b*64+:64] & expect_bits_q) == expect_bits_q);
  end

endmodule

// Presence checks of every channel. They sit in the core because the host's
// writes, which end the life of an insert, are only visible there.
module mlg_core_presence_chk #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_ADDR_W  = 12
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              7:0] hst_req_ready,
    input logic [              7:0] hst_req_write,
    input logic [8*BANK_ADDR_W-1:0] hst_req_row
);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    mlg_presence_chk #(
        .BANK_ADDR_W(BANK_ADDR_W)
    ) u_presence_chk (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cfg_enable           (gen_channel[c].u_learn.cfg_enable),
        .cfg_part_base        (gen_channel[c].u_learn.cfg_part_base),
        .cfg_part_size        (gen_channel[c].u_learn.cfg_part_size),
        .lrn_req_valid        (gen_channel[c].u_learn.lrn_req_valid),
        .lrn_req_ready        (gen_channel[c].u_learn.lrn_req_ready),
        .lrn_req_rmw          (gen_channel[c].u_learn.lrn_req_rmw),
        .lrn_req_row          (gen_channel[c].u_learn.lrn_req_row),
        .lrn_req_pos          (gen_channel[c].u_learn.lrn_req_pos),
        .lrn_req_kcode        (gen_channel[c].u_learn.lrn_req_kcode),
        .mem_rsp_data         (gen_channel[c].u_learn.mem_rsp_data),
        .mem_rsp_uncorrectable(gen_channel[c].u_learn.mem_rsp_uncorrectable),
        .lrn_rsp_lookup_valid (gen_channel[c].u_learn.lrn_rsp_lookup_valid),
        .lrn_look_wait_r      (gen_channel[c].u_learn.lrn_look_wait_r),
        .lrn_active_half      (gen_channel[c].u_learn.lrn_active_half),
        .hst_req_ready        (hst_req_ready),
        .hst_req_write        (hst_req_write),
        .hst_req_row          (hst_req_row)
    );
  end

endmodule

// Every bank is linearizable in grant order: a read answers five cycles after
// its grant with the word as the accesses granted before it left it. Words
// are followed from their first clear or host write. Testbenches inject
// upsets, so an uncorrectable answer is accepted, and a RMW that finds one
// drops the word until it is written again.
module mlg_memory_order_chk #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_ADDR_W  = 12
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [            NUM_CHANNELS*8-1:0] ch_req_ready,
    input logic [            NUM_CHANNELS*8-1:0] ch_req_rmw,
    input logic [NUM_CHANNELS*8*BANK_ADDR_W-1:0] ch_req_row,
    input logic [         NUM_CHANNELS*8*24-1:0] ch_req_pos,
    input logic [          NUM_CHANNELS*8*2-1:0] ch_req_kcode,
    input logic [            NUM_CHANNELS*8-1:0] ch_rsp_valid,
    input logic [         NUM_CHANNELS*8*64-1:0] ch_rsp_data,
    input logic [            NUM_CHANNELS*8-1:0] ch_rsp_uncorrectable,
    input logic [            NUM_CHANNELS*8-1:0] clr_req_ready,
    input logic [NUM_CHANNELS*8*BANK_ADDR_W-1:0] clr_req_row,
    input logic [                           7:0] scr_req_ready,
    input logic [                           7:0] scr_req_clear,
    input logic [             8*BANK_ADDR_W-1:0] scr_req_row,
    input logic [                           7:0] scr_rsp_valid,
    input logic [                           7:0] scr_rsp_uncorrectable,
    input logic [                           7:0] hst_req_ready,
    input logic [                           7:0] hst_req_write,
    input logic [             8*BANK_ADDR_W-1:0] hst_req_row,
    input logic [                         511:0] hst_req_wdata,
    input logic [                           7:0] hst_rsp_valid,
    input logic [                         511:0] hst_rsp_data,
    input logic [                           7:0] hst_rsp_uncorrectable
);

  localparam int NUM_BANKS = 8;
  localparam int RSP_DELAY = 5;
  localparam int SRC_SCRUB = 4;
  localparam int SRC_HOST = 5;
  localparam int SRC_NONE = 7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [63:0] position_bits(logic [23:0] positions, logic [1:0] code);
    logic [63:0] bits = '0;
    for (int m = 0; m <= int'(code); m++) bits[positions[m*6+:6]] = 1'b1;
    return bits;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // Access granted in this cycle
    int src;
    int unsigned row;
    logic reads;
    logic rmw;
    logic writes;
    logic [63:0] bits;
    logic [63:0] wdata;
    int grants;

    always_comb begin
      src = SRC_NONE;
      row = 0;
      reads = 1'b0;
      rmw = 1'b0;
      writes = 1'b0;
      bits = '0;
      wdata = '0;
      grants = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic int p = c * NUM_BANKS + b;
        if (ch_req_ready[p]) begin
          src   = c;
          row   = int'(ch_req_row[p*BANK_ADDR_W+:BANK_ADDR_W]);
          reads = 1'b1;
          rmw   = ch_req_rmw[p];
          bits  = ch_req_rmw[p] ? position_bits(ch_req_pos[p*24+:24], ch_req_kcode[p*2+:2]) : '0;
          grants++;
        end
        if (clr_req_ready[p]) begin
          row = int'(clr_req_row[p*BANK_ADDR_W+:BANK_ADDR_W]);
          writes = 1'b1;
          grants++;
        end
      end
      if (scr_req_ready[b]) begin
        row = int'(scr_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]);
        if (scr_req_clear[b]) begin
          writes = 1'b1;
        end else begin
          src   = SRC_SCRUB;
          reads = 1'b1;
          rmw   = 1'b1;
        end
        grants++;
      end
      if (hst_req_ready[b]) begin
        row = int'(hst_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]);
        if (hst_req_write[b]) begin
          writes = 1'b1;
          wdata  = hst_req_wdata[b*64+:64];
        end else begin
          src   = SRC_HOST;
          reads = 1'b1;
        end
        grants++;
      end
    end

    a_one_access_per_cycle :
    assert property (grants <= 1);

    // Answer due now
    int now_src;
    logic now_known;
    logic [63:0] now_value;
    logic [63:0] data_now;
    logic unc_now;
    logic valid_now;

    // Words as the accesses granted so far left them
    logic [63:0] word[int unsigned];
    int due_src[RSP_DELAY];
    logic due_known[RSP_DELAY];
    logic [63:0] due_value[RSP_DELAY];
    logic due_rmw[RSP_DELAY];
    int unsigned due_row[RSP_DELAY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word.delete();
        for (int s = 0; s < RSP_DELAY; s++) due_src[s] <= SRC_NONE;
      end else begin
        due_src[0]   <= reads ? src : SRC_NONE;
        due_known[0] <= reads && word.exists(row);
        due_value[0] <= word.exists(row) ? word[row] : '0;
        due_rmw[0]   <= rmw;
        due_row[0]   <= row;
        for (int s = 1; s < RSP_DELAY; s++) begin
          due_src[s]   <= due_src[s-1];
          due_known[s] <= due_known[s-1];
          due_value[s] <= due_value[s-1];
          due_rmw[s]   <= due_rmw[s-1];
          due_row[s]   <= due_row[s-1];
        end
        // The words change after the answers above have read them
        if (writes) word[row] = wdata;
        else if (reads && rmw && word.exists(row)) word[row] = word[row] | bits;
        // A RMW that finds the word uncorrectable writes nothing
        if (due_rmw[RSP_DELAY-1] && due_known[RSP_DELAY-1] && unc_now)
          word.delete(due_row[RSP_DELAY-1]);
      end
    end

    assign now_src   = due_src[RSP_DELAY-1];
    assign now_known = due_known[RSP_DELAY-1];
    assign now_value = due_value[RSP_DELAY-1];

    always_comb begin
      data_now  = hst_rsp_data[b*64+:64];
      unc_now   = 1'b0;
      valid_now = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (now_src == c) begin
          data_now  = ch_rsp_data[(c*NUM_BANKS+b)*64+:64];
          unc_now   = ch_rsp_uncorrectable[c*NUM_BANKS+b];
          valid_now = ch_rsp_valid[c*NUM_BANKS+b];
        end
      end
      if (now_src == SRC_SCRUB) begin
        unc_now   = scr_rsp_uncorrectable[b];
        valid_now = scr_rsp_valid[b];
      end
      if (now_src == SRC_HOST) begin
        unc_now   = hst_rsp_uncorrectable[b];
        valid_now = hst_rsp_valid[b];
      end
    end

    a_read_answered :
    assert property (now_src != SRC_NONE |-> valid_now);
    a_read_returns_word :
    assert property (now_src != SRC_NONE && now_src != SRC_SCRUB && now_known && !unc_now |->
        data_now == now_value);
  end

endmodule

// Service of the scrubber and the host: granted within 2G + 1 cycles, G taken
// over their own slots, or 4G + 1 after a refusal at one of their own slots,
// with a table whose owners have their slots at least three apart. A write
// that needs no read is counted to the read cycle of the slot whose write
// half carries it, and one raised after the read decision of its slot is
// not refused at that write half. A wait in which a channel request or
// clear of the same word was present, or a channel RMW of it still in the
// interlock table, is not checked, nor a host wait in which the scrubber
// read the word twice, counting from six cycles before the wait.
module mlg_service_chk #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_ADDR_W  = 12
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                           4:0] mem_cycle,
    input logic [                          63:0] mem_table,
    input logic [            NUM_CHANNELS*8-1:0] ch_req_valid,
    input logic [            NUM_CHANNELS*8-1:0] ch_req_ready,
    input logic [            NUM_CHANNELS*8-1:0] ch_req_rmw,
    input logic [NUM_CHANNELS*8*BANK_ADDR_W-1:0] ch_req_row,
    input logic [            NUM_CHANNELS*8-1:0] clr_req_valid,
    input logic [NUM_CHANNELS*8*BANK_ADDR_W-1:0] clr_req_row,
    input logic [                           7:0] scr_req_valid,
    input logic [                           7:0] scr_req_ready,
    input logic [                           7:0] scr_req_clear,
    input logic [             8*BANK_ADDR_W-1:0] scr_req_row,
    input logic [                           7:0] hst_req_valid,
    input logic [                           7:0] hst_req_ready,
    input logic [                           7:0] hst_req_write,
    input logic [             8*BANK_ADDR_W-1:0] hst_req_row
);

  localparam int NUM_BANKS = 8;
  localparam int NUM_SLOTS = 16;
  localparam int WHEEL_LAST = 31;
  localparam int WRITE_LATE = 5;
  localparam int OWNER_SCRUB = 4;
  localparam int OWNER_HOST = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int own_gap(logic [63:0] table_bits, int who);
    int first = -1;
    int last = -1;
    int gap = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (int'(table_bits[4*s+:4]) == who) begin
        if (first < 0) first = s;
        else if (s - last > gap) gap = s - last;
        last = s;
      end
    end
    if (first < 0) return 0;
    if (first + NUM_SLOTS - last > gap) gap = first + NUM_SLOTS - last;
    return gap;
  endfunction

  // Every requester's slots at least three apart round the wheel
  function automatic logic spaced(logic [63:0] table_bits);
    logic ok = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      automatic int who = int'(table_bits[4*s+:4]);
      if (who < NUM_CHANNELS || who == OWNER_SCRUB || who == OWNER_HOST) begin
        for (int d = 1; d < 3; d++) begin
          if (int'(table_bits[4*((s+d)%NUM_SLOTS)+:4]) == who) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Table in force and its age
  logic [63:0] table_now;
  int table_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_now <= '1;
      table_age <= 0;
    end else if (mem_cycle == 5'(WHEEL_LAST) && mem_table != table_now) begin
      table_now <= mem_table;
      table_age <= 0;
    end else begin
      table_age <= table_age + 1;
    end
  end

  logic read_cycle;
  int   owner;
  assign read_cycle = !mem_cycle[0];
  assign owner = int'(table_now[4*mem_cycle[4:1]+:4]);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // Channel RMW grants of the last four cycles
    logic [3:0] rmw_q;
    int unsigned rmw_row_q[4];
    logic rmw_now;
    int unsigned rmw_row_now;
    always_comb begin
      rmw_now = 1'b0;
      rmw_row_now = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ch_req_ready[c*NUM_BANKS+b] && ch_req_rmw[c*NUM_BANKS+b]) begin
          rmw_now = 1'b1;
          rmw_row_now = int'(ch_req_row[(c*NUM_BANKS+b)*BANK_ADDR_W+:BANK_ADDR_W]);
        end
      end
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rmw_q <= '0;
      end else begin
        rmw_q <= {rmw_q[2:0], rmw_now};
        rmw_row_q[0] <= rmw_row_now;
        for (int s = 1; s < 4; s++) rmw_row_q[s] <= rmw_row_q[s-1];
      end
    end

    function automatic logic channel_touches(int unsigned word);
      logic hit = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic int p = c * NUM_BANKS + b;
        if (ch_req_valid[p] && int'(ch_req_row[p*BANK_ADDR_W+:BANK_ADDR_W]) == word) hit = 1'b1;
        if (clr_req_valid[p] && int'(clr_req_row[p*BANK_ADDR_W+:BANK_ADDR_W]) == word) hit = 1'b1;
      end
      for (int s = 0; s < 4; s++) if (rmw_q[s] && rmw_row_q[s] == word) hit = 1'b1;
      return hit;
    endfunction

    // Scrub RMW grants of the last six cycles
    logic [5:0] scrub_q;
    int unsigned scrub_row_q[6];
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_q <= '0;
      end else begin
        scrub_q <= {scrub_q[4:0], scr_req_ready[b] && !scr_req_clear[b]};
        scrub_row_q[0] <= int'(scr_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]);
        for (int s = 1; s < 6; s++) scrub_row_q[s] <= scrub_row_q[s-1];
      end
    end

    function automatic int scrubbed_before(int unsigned word);
      int count = 0;
      for (int s = 0; s < 6; s++) if (scrub_q[s] && scrub_row_q[s] == word) count++;
      return count;
    endfunction

    for (genvar k = 0; k < 2; k++) begin : g_who
      localparam int WHO = (k == 0) ? OWNER_SCRUB : OWNER_HOST;
      logic req;
      logic gnt;
      logic write_only;
      int unsigned word;
      assign req = (k == 0) ? scr_req_valid[b] : hst_req_valid[b];
      assign gnt = (k == 0) ? scr_req_ready[b] : hst_req_ready[b];
      assign write_only = (k == 0) ? scr_req_clear[b] : hst_req_write[b];
      assign word = (k == 0) ? int'(scr_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]) :
          int'(hst_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]);

      logic [WRITE_LATE-1:0] own_slot_q;
      int scrubbed;
      int waited;
      bit refused;
      bit spoiled;
      wire own_write = own_slot_q[WRITE_LATE-1] && !read_cycle;
      wire own_read = read_cycle && owner == WHO;
      wire refused_now = req && waited > (write_only ? WRITE_LATE : 0) && !gnt &&
          (write_only ? own_write : own_read);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_slot_q <= '0;
          scrubbed <= 0;
          waited <= 0;
          refused <= 1'b0;
          spoiled <= 1'b0;
        end else begin
          own_slot_q <= {own_slot_q[WRITE_LATE-2:0], own_read};
          if (!req || gnt) begin
            scrubbed <= 0;
            waited   <= 0;
            refused  <= 1'b0;
            spoiled  <= 1'b0;
          end else begin
            automatic int reads = (waited == 0) ? scrubbed_before(word) : scrubbed;
            waited <= waited + 1;
            if (refused_now) refused <= 1'b1;
            if (channel_touches(word)) spoiled <= 1'b1;
            // The scrubber's walk reads a word once per pass
            if (scr_req_ready[b] && !scr_req_clear[b] &&
                int'(scr_req_row[b*BANK_ADDR_W+:BANK_ADDR_W]) == word) begin
              reads++;
            end
            scrubbed <= reads;
            if (k == 1 && reads > 1) spoiled <= 1'b1;
          end
        end
      end

      wire [31:0] gap = own_gap(table_now, WHO);
      wire [31:0] bound = ((refused || refused_now) ? 4 * gap : 2 * gap) + 1 +
          (write_only ? WRITE_LATE : 0);
      a_service :
      assert property (req && !gnt && gap >= 2 && spaced(
          table_now
      ) && !spoiled && !channel_touches(
          word
      ) && table_age > waited + 2 * NUM_SLOTS |-> waited + 1 < bound);
    end
  end

endmodule

bind mlg_clear_engine mlg_clear_range_chk #(
    .NUM_BANKS  (NUM_BANKS),
    .BANK_ADDR_W(BANK_ADDR_W)
) u_clear_range_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .scb_start    (scb_start),
    .scb_whole    (scb_whole),
    .scb_half     (scb_half),
    .cfg_part_base(cfg_part_base),
    .cfg_part_size(cfg_part_size),
    .clr_req_valid(clr_req_valid),
    .clr_req_ready(clr_req_ready),
    .clr_req_row  (clr_req_row),
    .scb_busy     (scb_busy)
);

bind mlg_core mlg_core_presence_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .BANK_ADDR_W (BANK_ADDR_W)
) u_presence_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hst_req_ready(hst_req_ready),
    .hst_req_write(hst_req_write),
    .hst_req_row  (hst_req_row)
);

bind mlg_memory mlg_memory_order_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .BANK_ADDR_W (BANK_ADDR_W)
) u_memory_order_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ch_req_ready         (ch_req_ready),
    .ch_req_rmw           (ch_req_rmw),
    .ch_req_row           (ch_req_row),
    .ch_req_pos           (ch_req_pos),
    .ch_req_kcode         (ch_req_kcode),
    .ch_rsp_valid         (ch_rsp_valid),
    .ch_rsp_data          (ch_rsp_data),
    .ch_rsp_uncorrectable (ch_rsp_uncorrectable),
    .clr_req_ready        (clr_req_ready),
    .clr_req_row          (clr_req_row),
    .scr_req_ready        (scr_req_ready),
    .scr_req_clear        (scr_req_clear),
    .scr_req_row          (scr_req_row),
    .scr_rsp_valid        (scr_rsp_valid),
    .scr_rsp_uncorrectable(scr_rsp_uncorrectable),
    .hst_req_ready        (hst_req_ready),
    .hst_req_write        (hst_req_write),
    .hst_req_row          (hst_req_row),
    .hst_req_wdata        (hst_req_wdata),
    .hst_rsp_valid        (hst_rsp_valid),
    .hst_rsp_data         (hst_rsp_data),
    .hst_rsp_uncorrectable(hst_rsp_uncorrectable)
);

bind mlg_memory mlg_service_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .BANK_ADDR_W (BANK_ADDR_W)
) u_service_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mem_cycle    (mem_cycle_r),
    .mem_table    (mem_table_r),
    .ch_req_valid (ch_req_valid),
    .ch_req_ready (ch_req_ready),
    .ch_req_rmw   (ch_req_rmw),
    .ch_req_row   (ch_req_row),
    .clr_req_valid(clr_req_valid),
    .clr_req_row  (clr_req_row),
    .scr_req_valid(scr_req_valid),
    .scr_req_ready(scr_req_ready),
    .scr_req_clear(scr_req_clear),
    .scr_req_row  (scr_req_row),
    .hst_req_valid(hst_req_valid),
    .hst_req_ready(hst_req_ready),
    .hst_req_write(hst_req_write),
    .hst_req_row  (hst_req_row)
);
