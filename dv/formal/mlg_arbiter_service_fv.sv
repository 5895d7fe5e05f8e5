// Bounded service of channel requests at one bank of the memory
//
// The memory runs with the reset slot table. We watch bank 0, whose arbiter
// sees free requests of every channel, clear engine, the scrubber and the
// host, each held until its ready. Channels use disjoint rows, as disjoint
// partitions give them. A channel's request is granted within 2G + 1 cycles,
// counting the grant cycle, unless it was refused at its own slot, and then
// within 4G + 1. A refusal at the own slot needs the word in the interlock
// table, which we rebuild from the RMW grants of the two slots before.
module mlg_arbiter_service_fv #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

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
    input logic [                511:0] hst_req_wdata
);

  localparam int NUM_BANKS = 8;
  localparam int NUM_SLOTS = 16;
  localparam int ROW_W = 10;
  localparam logic [63:0] SLOT_TABLE = 64'h3210_5432_1054_3210;
  localparam int RMW_SLOTS = 2;

  // Largest distance in slots between consecutive slots of an owner
  function automatic int largest_gap(int owner);
    int first;
    int last;
    int gap;
    first = -1;
    last  = -1;
    gap   = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (SLOT_TABLE[4*s+:4] == owner) begin
        if (first < 0) first = s;
        else if (s - last > gap) gap = s - last;
        last = s;
      end
    end
    if (first + NUM_SLOTS - last > gap) gap = first + NUM_SLOTS - last;
    return gap;
  endfunction

  logic [NUM_CHANNELS*8-1:0] ch_req_ready;
  logic [NUM_CHANNELS*8-1:0] clr_req_ready;
  logic [               7:0] scr_req_ready;
  logic [               7:0] hst_req_ready;

  mlg_memory #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_memory (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mem_slot_table       (SLOT_TABLE),
      .ch_req_valid         (ch_req_valid),
      .ch_req_ready         (ch_req_ready),
      .ch_req_rmw           (ch_req_rmw),
      .ch_req_row           (ch_req_row),
      .ch_req_pos           (ch_req_pos),
      .ch_req_kcode         (ch_req_kcode),
      .ch_rsp_valid         (),
      .ch_rsp_data          (),
      .ch_rsp_corrected     (),
      .ch_rsp_uncorrectable (),
      .clr_req_valid        (clr_req_valid),
      .clr_req_ready        (clr_req_ready),
      .clr_req_row          (clr_req_row),
      .scr_req_valid        (scr_req_valid),
      .scr_req_ready        (scr_req_ready),
      .scr_req_clear        (scr_req_clear),
      .scr_req_row          (scr_req_row),
      .scr_rsp_valid        (),
      .scr_rsp_corrected    (),
      .scr_rsp_uncorrectable(),
      .hst_req_valid        (hst_req_valid),
      .hst_req_ready        (hst_req_ready),
      .hst_req_write        (hst_req_write),
      .hst_req_row          (hst_req_row),
      .hst_req_wdata        (hst_req_wdata),
      .hst_rsp_valid        (),
      .hst_rsp_data         (),
      .hst_rsp_corrected    (),
      .hst_rsp_uncorrectable(),
      .mem_ch_busy          ()
  );

  // Reset in the first cycle
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  `include "mlg_bank0_env.svh"

  always_comb begin
    if (rst_n && !fv_first) begin
      assert (u_memory.mem_cycle_r == wheel);
      assert (u_memory.mem_table_r == ((table_live || wheel == 5'd31) ? SLOT_TABLE : NO_TABLE));
      assert (u_memory.mem_owner_ch_r == owner_ch);
      assert (u_memory.mem_owner_scrub_r == (decoded == 4'd4));
      assert (u_memory.mem_owner_host_r == (decoded == 4'd5));
      if (wheel[0]) begin
        assert (u_memory.g_bank[0].u_arbiter.arb_rd_ch_r == '0);
        assert (!u_memory.g_bank[0].u_arbiter.arb_rd_scr_r);
        assert (!u_memory.g_bank[0].u_arbiter.arb_rd_hst_r);
        assert (u_memory.g_bank[0].u_arbiter.arb_rec_write_r[1:0] == {rmw_grant_q[2], rmw_grant_q[0]});
        if (rmw_grant_q[0])
          assert (u_memory.g_bank[0].u_arbiter.arb_rec_row_r[0+:ROW_W] == rmw_row_q[0]);
        if (rmw_grant_q[2])
          assert (u_memory.g_bank[0].u_arbiter.arb_rec_row_r[ROW_W+:ROW_W] == rmw_row_q[2]);
      end else begin
        assert (u_memory.g_bank[0].u_arbiter.arb_rec_write_r[1:0] == {rmw_grant_q[3], rmw_grant_q[1]});
        if (rmw_grant_q[1])
          assert (u_memory.g_bank[0].u_arbiter.arb_rec_row_r[0+:ROW_W] == rmw_row_q[1]);
        if (rmw_grant_q[3])
          assert (u_memory.g_bank[0].u_arbiter.arb_rec_row_r[ROW_W+:ROW_W] == rmw_row_q[3]);
      end
      if (!table_live) assert (wait_q == '0);
    end
  end

  // Service per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_service
    localparam int GAP = largest_gap(c);
    localparam int BOUND_FREE = 2 * GAP + 1;
    localparam int BOUND_HELD = 4 * GAP + 1;

    logic [5:0] waited_q;
    logic [5:0] cycles;
    logic own_slot;
    logic locked;
    logic refused;
    logic refused_q;
    logic refused_now;

    assign cycles = waited_q + 6'd1;
    assign own_slot = read_cycle && owner == c;
    assign locked = (rmw_grant_q[1] && rmw_row_q[1] == row[c]) ||
        (rmw_grant_q[3] && rmw_row_q[3] == row[c]);
    assign refused = own_slot && valid[c] && wait_q[c] && !ready[c];
    assign refused_now = refused_q || refused;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q  <= 6'd0;
        refused_q <= 1'b0;
      end else if (!valid[c] || ready[c]) begin
        waited_q  <= 6'd0;
        refused_q <= 1'b0;
      end else begin
        waited_q  <= cycles;
        refused_q <= refused_now;
      end
    end

    always_comb begin
      if (rst_n && valid[c]) begin
        // Granted by the last cycle of the bound
        if (!ready[c]) assert (cycles < (refused_now ? BOUND_HELD : BOUND_FREE));
        // The owner is refused only for a word in the interlock table
        if (refused) assert (locked);
      end
    end

    // Induction helpers: the hold is the refusal, and no grant is pending
    // for a request that is not there
    always_comb begin
      if (rst_n) begin
        assert (u_memory.g_bank[0].u_arbiter.arb_hold_r[c] == (valid[c] && refused_now));
        if (!refused_now) assert (waited_q < BOUND_FREE);
        assert (waited_q < BOUND_HELD);
        if (waited_q != 0) assert (wait_q[c]);
      end
    end

    // Both bounds are reached, shown for channel 0
    if (c == 0) begin : g_reach
      always_comb begin
        if (rst_n && valid[c] && ready[c]) begin
          cover (!refused_q && cycles == BOUND_FREE);
          cover (refused_q && cycles == BOUND_HELD);
        end
      end
    end
  end

endmodule
