// Bounded service of every requester at one bank of the memory
//
// As in the channel service proof, bank 0 sees free requests of every
// requester, each held until its ready, and channels use disjoint rows. The
// slot table is any table the specification allows, chosen once and held.
// Every channel, the scrubber and the host owns at least one slot, and any
// two of its slots are at least three apart round the wheel, so the largest
// gap G of each is at least 3. A request is granted within 2G + 1 cycles of
// its own G, counting the grant cycle, or within 4G + 1 after a refusal at
// one of its own slots. A write that needs no read (host write, scrubber
// clear) is granted in the write half, five cycles after the read cycle of
// its slot, and is counted to that read cycle. Such a write raised after the
// read decision of its slot misses that write half, which is not a refusal.
// The scrubber and the host are checked while no channel request or clear
// touches their word. The specification names only channel writes, but a
// channel lookup refused behind a scrub RMW holds the word against the host
// as well. The host is checked while the scrubber reads its word at most
// once from six cycles before the wait on, as its walk does.
module mlg_memory_service_fv #(
    parameter int          NUM_CHANNELS = 4,
    parameter int          BANK_DEPTH   = 1024,
    // Any legal table, or the fixed one below
    parameter bit          FREE_TABLE   = 1,
    parameter logic [63:0] FIXED_TABLE  = 64'h3210_5432_1054_3210,
    // Requesters checked: 0 the channels, 1 the scrubber, 2 the host
    parameter int          CHECK        = 0,
    // Induction helpers
    parameter bit          HELPERS      = 1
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
    input logic [                511:0] hst_req_wdata,

    // Slot table, used when FREE_TABLE is set
    input logic [63:0] fv_table
);

  localparam int NUM_BANKS = 8;
  localparam int NUM_SLOTS = 16;
  localparam int ROW_W = 10;
  localparam logic [63:0] RESET_TABLE = 64'h3210_5432_1054_3210;
  localparam logic [3:0] OWNER_SCRUB = 4'd4;
  localparam logic [3:0] OWNER_HOST = 4'd5;
  localparam int WRITE_LATE = 5;

  // Slots of an owner, and the largest distance in slots between two of
  // them that follow each other round the wheel
  function automatic logic [4:0] slot_count(logic [63:0] table_bits, logic [3:0] owner);
    logic [4:0] count;
    count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (table_bits[4*s+:4] == owner) count = count + 5'd1;
    end
    return count;
  endfunction

  function automatic logic [4:0] largest_gap(logic [63:0] table_bits, logic [3:0] owner);
    logic [4:0] gap;
    logic [4:0] distance;
    gap = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (table_bits[4*s+:4] == owner) begin
        // distance to the next slot of the owner, round the wheel
        distance = 5'd16;
        for (int d = NUM_SLOTS - 1; d >= 1; d--) begin
          if (table_bits[4*((s+d)%NUM_SLOTS)+:4] == owner) distance = 5'(d);
        end
        if (distance > gap) gap = distance;
      end
    end
    return gap;
  endfunction

  function automatic logic [4:0] smallest_gap(logic [63:0] table_bits, logic [3:0] owner);
    logic [4:0] gap;
    logic [4:0] distance;
    gap = 5'd16;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (table_bits[4*s+:4] == owner) begin
        distance = 5'd16;
        for (int d = NUM_SLOTS - 1; d >= 1; d--) begin
          if (table_bits[4*((s+d)%NUM_SLOTS)+:4] == owner) distance = 5'(d);
        end
        if (distance < gap) gap = distance;
      end
    end
    return gap;
  endfunction

  // Cycles back to the read cycle of the owner's last slot, from the wheel
  // position alone
  function automatic logic [5:0] since_own(logic [63:0] table_bits, logic [4:0] cycle,
                                           logic [3:0] owner);
    logic [5:0] since;
    logic [4:0] back;
    since = 6'd63;
    for (int d = 31; d >= 0; d--) begin
      back = cycle - 5'(d);
      if (!back[0] && table_bits[4*back[4:1]+:4] == owner) since = 6'(d);
    end
    return since;
  endfunction

  // The table, chosen once
  logic [63:0] SLOT_TABLE;
  logic [63:0] table_q;
  assign SLOT_TABLE = FREE_TABLE ? fv_table : FIXED_TABLE;
  always_ff @(posedge clk) table_q <= fv_table;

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

  // A legal table: every requester of the build owns at least one slot, and
  // its slots are at least three apart round the wheel, so no owner has all
  // of them
  always_comb begin
    if (!fv_first) assume (fv_table == table_q);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      assume (slot_count(SLOT_TABLE, 4'(c)) >= 5'd1 && slot_count(SLOT_TABLE, 4'(c)) <= 5'd15);
      assume (smallest_gap(SLOT_TABLE, 4'(c)) >= 5'd3);
    end
    assume (smallest_gap(SLOT_TABLE, OWNER_SCRUB) >= 5'd3);
    assume (smallest_gap(SLOT_TABLE, OWNER_HOST) >= 5'd3);
    assume (slot_count(
        SLOT_TABLE, OWNER_SCRUB
    ) >= 5'd1 && slot_count(
        SLOT_TABLE, OWNER_SCRUB
    ) <= 5'd15);
    assume (slot_count(
        SLOT_TABLE, OWNER_HOST
    ) >= 5'd1 && slot_count(
        SLOT_TABLE, OWNER_HOST
    ) <= 5'd15);
  end

  `include "mlg_bank0_env.svh"

  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else if (table_live && wheel == 5'(WRITE_LATE)) settled <= 1'b1;
  end

  if (HELPERS) begin : g_helpers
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
        if (settled) assert (table_live);
        if (table_live && wheel > 5'(WRITE_LATE)) assert (settled);
      end
    end
  end

  // Service per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_service
    logic [6:0] bound_free;
    logic [6:0] bound_held;
    assign bound_free = 7'(2 * largest_gap(SLOT_TABLE, 4'(c)) + 1);
    assign bound_held = 7'(4 * largest_gap(SLOT_TABLE, 4'(c)) + 1);

    logic [6:0] waited_q;
    logic [6:0] cycles;
    logic own_slot;
    logic locked;
    logic refused;
    logic refused_q;
    logic refused_now;

    assign cycles = waited_q + 7'd1;
    assign own_slot = read_cycle && owner == c;
    assign locked = (rmw_grant_q[1] && rmw_row_q[1] == row[c]) ||
        (rmw_grant_q[3] && rmw_row_q[3] == row[c]);
    assign refused = own_slot && valid[c] && wait_q[c] && !ready[c];
    assign refused_now = refused_q || refused;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q  <= 7'd0;
        refused_q <= 1'b0;
      end else if (!valid[c] || ready[c]) begin
        waited_q  <= 7'd0;
        refused_q <= 1'b0;
      end else begin
        waited_q  <= cycles;
        refused_q <= refused_now;
      end
    end

    always_comb begin
      if (rst_n && valid[c] && CHECK == 0) begin
        // Granted by the last cycle of the bound
        if (!ready[c]) assert (cycles < (refused_now ? bound_held : bound_free));
        // The owner is refused only for a word in the interlock table
        if (refused) assert (locked);
      end
    end

    // Induction helpers: the hold is the refusal, and no grant is pending
    // for a request that is not there. A wait has started after the last own
    // slot unless that slot refused it, and the slot after a refusal grants.
    logic [6:0] since;
    assign since = 7'(since_own(SLOT_TABLE, wheel, 4'(c)));
    always_comb begin
      if (rst_n && HELPERS && CHECK == 0 && table_live && valid[c] && !ready[c]) begin
        if (!refused_now) assert (waited_q <= since);
        else assert (waited_q <= since + bound_free - 7'd1);
        assert (!(refused_q && refused));
      end
    end

    always_comb begin
      if (rst_n && HELPERS && CHECK == 0) begin
        assert (u_memory.g_bank[0].u_arbiter.arb_hold_r[c] == (valid[c] && refused_now));
        if (!refused_now) assert (waited_q < bound_free);
        assert (waited_q < bound_held);
        if (waited_q != 0) assert (wait_q[c]);
      end
    end

    // Both bounds are reached, shown for channel 0 with a table other than
    // the reset one
    if (c == 0) begin : g_reach
      always_comb begin
        if (rst_n && valid[c] && ready[c] && CHECK == 0 && SLOT_TABLE != RESET_TABLE) begin
          cover (!refused_q && cycles == bound_free);
          cover (refused_q && cycles == bound_held);
        end
      end
    end
  end

  // Channel accesses that the scrubber and host bounds leave out: requests
  // of the same word, and channel RMW grants of the last two slots, which may
  // still hold the interlock
  logic ch_rmw_grant;
  logic [ROW_W-1:0] ch_rmw_row;
  logic [3:0] ch_rmw_q;
  logic [ROW_W-1:0] ch_rmw_row_q[4];
  always_comb begin
    ch_rmw_grant = 1'b0;
    ch_rmw_row   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ready[c] && rmw[c]) begin
        ch_rmw_grant = 1'b1;
        ch_rmw_row   = row[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_rmw_q <= '0;
    end else begin
      ch_rmw_q <= {ch_rmw_q[2:0], ch_rmw_grant};
      ch_rmw_row_q[0] <= ch_rmw_row;
      for (int s = 1; s < 4; s++) ch_rmw_row_q[s] <= ch_rmw_row_q[s-1];
    end
  end

  function automatic logic channel_touches(logic [ROW_W-1:0] word);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (valid[c] && row[c] == word) hit = 1'b1;
      if (clr_valid[c] && clr_row[c] == word) hit = 1'b1;
    end
    for (int s = 0; s < 4; s++) begin
      if (ch_rmw_q[s] && ch_rmw_row_q[s] == word) hit = 1'b1;
    end
    return hit;
  endfunction

  // Scrub RMW grants of the last six cycles
  localparam int SCRUB_PAST = 6;
  logic [SCRUB_PAST-1:0] scrub_q;
  logic [SCRUB_PAST*ROW_W-1:0] scrub_row_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= '0;
    end else begin
      scrub_q <= {scrub_q[SCRUB_PAST-2:0], scr_req_ready[0] && !scr_req_clear[0]};
      scrub_row_q <= {scrub_row_q[0+:(SCRUB_PAST-1)*ROW_W], scr_req_row[0+:ROW_W]};
    end
  end

  // Read cycles of the own slots of the scrubber and the host, five cycles
  // back, where their write halves are
  logic [WRITE_LATE-1:0] scr_slot_q;
  logic [WRITE_LATE-1:0] hst_slot_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_slot_q <= '0;
      hst_slot_q <= '0;
    end else begin
      scr_slot_q <= {scr_slot_q[WRITE_LATE-2:0], read_cycle && owner == OWNER_SCRUB};
      hst_slot_q <= {hst_slot_q[WRITE_LATE-2:0], read_cycle && owner == OWNER_HOST};
    end
  end

  // Cycles since the table went live, saturating
  logic [6:0] lived_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lived_q <= 7'd0;
    else if (table_live && lived_q != 7'd127) lived_q <= lived_q + 7'd1;
  end

  // Induction helpers: the own slots of the last cycles follow the wheel
  // from the first live wheel on
  logic [4:0] back_cycle[WRITE_LATE];
  logic [WRITE_LATE-1:0] back_live;
  always_comb begin
    for (int s = 0; s < WRITE_LATE; s++) begin
      back_cycle[s] = wheel - 5'(s + 1);
      back_live[s]  = table_live && lived_q > 7'(s);
    end
    if (rst_n && HELPERS && CHECK != 0) begin
      if (!table_live) assert (lived_q == 7'd0);
      if (table_live && lived_q < 7'd32) assert (lived_q[4:0] == wheel);
      for (int s = 0; s < WRITE_LATE; s++) begin
        assert (scr_slot_q[s] == (back_live[s] && !back_cycle[s][0] &&
            SLOT_TABLE[4*back_cycle[s][4:1]+:4] == OWNER_SCRUB));
        assert (hst_slot_q[s] == (back_live[s] && !back_cycle[s][0] &&
            SLOT_TABLE[4*back_cycle[s][4:1]+:4] == OWNER_HOST));
      end
    end
  end

  // Service of the scrubber and the host
  for (genvar k = 0; k < 2; k++) begin : g_other
    logic [3:0] who;
    logic req;
    logic gnt;
    logic write_only;
    logic [ROW_W-1:0] word;
    logic waiting_q;
    logic own_read;
    logic own_write;
    logic [6:0] gap;
    logic [6:0] bound_free;
    logic [6:0] bound_held;
    logic [6:0] late;
    logic [6:0] waited_q;
    logic [6:0] cycles;
    logic refused;
    logic denied;
    logic denied_q;
    logic denied_now;

    if (k == 0) begin : g_scrubber
      assign who = OWNER_SCRUB;
      assign req = scr_req_valid[0];
      assign gnt = scr_req_ready[0];
      assign write_only = scr_req_clear[0];
      assign word = scr_req_row[0+:ROW_W];
      assign waiting_q = scr_wait_q;
      assign own_write = scr_slot_q[WRITE_LATE-1] && !read_cycle;
    end else begin : g_host
      assign who = OWNER_HOST;
      assign req = hst_req_valid[0];
      assign gnt = hst_req_ready[0];
      assign write_only = hst_req_write[0];
      assign word = hst_req_row[0+:ROW_W];
      assign waiting_q = hst_wait_q;
      assign own_write = hst_slot_q[WRITE_LATE-1] && !read_cycle;
    end

    assign own_read = read_cycle && owner == who;
    assign gap = 7'(largest_gap(SLOT_TABLE, who));
    assign bound_free = 7'(2) * gap + 7'd1;
    assign bound_held = 7'(4) * gap + 7'd1;
    assign late = write_only ? 7'(WRITE_LATE) : 7'd0;
    assign cycles = waited_q + 7'd1;
    assign refused = req && waiting_q && !gnt && (write_only ? own_write : own_read);

    // A refusal counts against the bound only where the decision for the
    // slot saw the request. A write raised after the read decision of its
    // slot misses that write half but is still counted to the next slot.
    assign denied = refused && (!write_only || waited_q > 7'(WRITE_LATE));
    assign denied_now = denied_q || denied;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= 7'd0;
        denied_q <= 1'b0;
      end else if (!req || gnt) begin
        waited_q <= 7'd0;
        denied_q <= 1'b0;
      end else begin
        waited_q <= cycles;
        denied_q <= denied_now;
      end
    end

    // The scrubber walks the memory, so it reads the host's word at most
    // once in the six cycles before the host's wait and during it
    logic scrubbed_q;
    logic scrubbed;
    always_comb begin
      scrubbed = scrubbed_q;
      if (!waiting_q) begin
        scrubbed = 1'b0;
        for (int s = 0; s < SCRUB_PAST; s++) begin
          if (scrub_q[s] && scrub_row_q[s*ROW_W+:ROW_W] == word) scrubbed = 1'b1;
        end
      end
      if (scr_req_ready[0] && !scr_req_clear[0] && scr_req_row[0+:ROW_W] == word) scrubbed = 1'b1;
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) scrubbed_q <= 1'b0;
      else scrubbed_q <= req && !gnt && scrubbed;
    end

    // Nothing before the table is live, and no channel touches the word
    always_comb begin
      if (!table_live) assume (!req);
      if (req && CHECK == k + 1) assume (!channel_touches(word));
      if (k == 1 && req && waiting_q && scrubbed_q && CHECK == k + 1) begin
        assume (!(scr_req_valid[0] && !scr_req_clear[0] && scr_req_row[0+:ROW_W] == word));
      end
    end

    always_comb begin
      if (rst_n && req && CHECK == k + 1) begin
        if (!gnt) assert (cycles < (denied_now ? bound_held : bound_free) + late);
      end
    end

    // Induction helpers. A request is turned away only at an own point: the
    // read cycle of an own slot, or its write half for a write-only request.
    // Since measures the cycles from the last own point after the table went
    // live, or from the start of the live table when there is none yet. A
    // host write can be turned away twice, once missed and once behind a
    // scrub RMW of its word.
    logic [5:0] since_slot;
    logic since_live;
    logic [6:0] since;
    logic [1:0] turned_q;
    logic [1:0] turned;
    assign since_slot = since_own(SLOT_TABLE, write_only ? wheel - 5'(WRITE_LATE) : wheel, who);
    assign since_live = 7'(since_slot) + late <= lived_q;
    assign since = since_live ? 7'(since_slot) : lived_q;
    assign turned = turned_q + 2'(refused);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) turned_q <= 2'd0;
      else if (!req || gnt) turned_q <= 2'd0;
      else turned_q <= turned;
    end

    always_comb begin
      if (rst_n && HELPERS && CHECK == k + 1) begin
        assert (turned_q != 2'd3);
        if (denied_q) assert (turned_q != 2'd0);
        if (waited_q == 7'd0) assert (turned_q == 2'd0 && !denied_q);
        if (waited_q != 7'd0 && !write_only) assert (denied_q == (turned_q != 2'd0));
        assert (7'(since_slot) < 7'd2 * gap);
        if (waited_q != 0) assert (waiting_q && req);
        assert (waited_q <= lived_q);
        if (!denied_q) assert (waited_q < bound_free + late);
        assert (waited_q < bound_held + late);
        if (req && !gnt) begin
          assert (turned != 2'd3);
          if (turned == 2'd0) assert (waited_q <= since);
          if (turned != 2'd0) assert (since_live);
          if (turned == 2'd1) begin
            assert (waited_q <= since + 7'd2 * gap + (write_only ? 7'd3 : 7'd0));
          end
          if (k == 0) begin
            // A claimed clear is granted at its own write half, and a scrub
            // RMW is turned away only behind its own last RMW of the word
            assert (turned != 2'd2);
            if (write_only) assert (!denied_now);
            if (write_only && turned == 2'd1) assert (waited_q <= since + 7'(WRITE_LATE));
          end else if (!write_only) begin
            assert (turned != 2'd2);
            if (turned == 2'd1) assert (scrubbed_q);
          end else begin
            if (turned == 2'd1 && denied_now) assert (scrubbed_q);
            if (turned == 2'd1 && !denied_now) assert (waited_q <= since + 7'(WRITE_LATE));
            if (turned == 2'd2) begin
              assert (denied_now && scrubbed_q);
              assert (waited_q <= since + 7'd2 * gap + 7'(WRITE_LATE));
            end
          end
        end
      end
    end

    // The bounds are reached: a read at 2G + 1 and, for the host, at 4G + 1
    // behind a scrub RMW, a write at 2G + 6 after a missed write half, and a
    // host write at 4G + 6 after a missed write half and a scrub RMW
    always_comb begin
      if (rst_n && req && gnt && CHECK == k + 1) begin
        cover (!write_only && !denied_q && cycles == bound_free);
        cover (write_only && !denied_q && cycles == bound_free + late);
        if (k == 1) cover (!write_only && denied_q && cycles == bound_held);
        if (k == 1) cover (write_only && denied_q && cycles == bound_held + late);
      end
    end
  end

endmodule
