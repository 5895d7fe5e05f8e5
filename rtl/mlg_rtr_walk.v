// Port arbitration and scrub walk of one input ring. Port B serves the output
// whose slot phase it is, and in the slots that no output takes the walk
// reads the words of the valid queue entries, oldest first. Single errors
// found by the outputs or the walk enter a write-back queue of two, counted
// once, and are written on port A in cycles that the ingest leaves free. A
// double error found by the walk sets the entry's poisoned flag.
module mlg_rtr_walk #(
    parameter RTR_OUTPUTS = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    slot_phase,
    ing_wr_en,
    ing_wr_addr,
    ing_wr_data,
    out_rd_en,
    out_rd_addr,
    out_rd_candidate,
    out_rd_candidate_addr,
    out_fix_en,
    out_fix_addr,
    out_fix_data,
    out_fix_index,
    que_entry_valid,
    que_entry_start,
    que_entry_length,
    que_release_index,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data,
    wlk_corrected,
    wlk_poison_set,
    wlk_poison_index
);

  `include "mlg_rtr_params.vh"

  localparam INDEX_W = RTR_QUEUE_INDEX_W;
  localparam LENGTH_W = RTR_LENGTH_W;
  localparam ADDR_W = RTR_RING_ADDR_W;
  localparam PAIR_W = RTR_PAIR_W;
  localparam CHECK_W = RTR_CHECK_W;
  localparam RING_W = RTR_RING_W;
  localparam ENTRIES = RTR_QUEUE_DEPTH;
  // Finds are checked against pending and recent writes four cycles after
  // their read was issued, so a write issued in any of the four cycles before
  // can postdate the read. The walk's double errors are taken a cycle
  // earlier, against three of them.
  localparam HISTORY = 4;
  localparam POISON_HISTORY = 3;
  localparam SLOTS = 2;

  input wire clk;
  input wire rst_n;
  input wire slot_phase;
  input wire ing_wr_en;
  input wire [ADDR_W-1:0] ing_wr_addr;
  input wire [RING_W-1:0] ing_wr_data;
  input wire [RTR_OUTPUTS-1:0] out_rd_en;
  input wire [RTR_OUTPUTS*ADDR_W-1:0] out_rd_addr;
  input wire [RTR_OUTPUTS-1:0] out_rd_candidate;
  input wire [RTR_OUTPUTS*ADDR_W-1:0] out_rd_candidate_addr;
  input wire [RTR_OUTPUTS-1:0] out_fix_en;
  input wire [RTR_OUTPUTS*ADDR_W-1:0] out_fix_addr;
  input wire [RTR_OUTPUTS*RING_W-1:0] out_fix_data;
  input wire [RTR_OUTPUTS*INDEX_W-1:0] out_fix_index;
  input wire [ENTRIES-1:0] que_entry_valid;
  input wire [ENTRIES*ADDR_W-1:0] que_entry_start;
  input wire [ENTRIES*LENGTH_W-1:0] que_entry_length;
  input wire [INDEX_W-1:0] que_release_index;
  output wire ram_wr_en;
  output wire [ADDR_W-1:0] ram_wr_addr;
  output wire [RING_W-1:0] ram_wr_data;
  output wire ram_rd_en;
  output wire [ADDR_W-1:0] ram_rd_addr;
  input wire [RING_W-1:0] ram_rd_data;
  output wire [1:0] wlk_corrected;
  output wire wlk_poison_set;
  output wire [INDEX_W-1:0] wlk_poison_index;

  // Output reads by slot phase
  wire [RTR_MAX_OUTPUTS-1:0] wlk_out_rd_en_all;
  wire [RTR_MAX_OUTPUTS*ADDR_W-1:0] wlk_out_rd_addr_all;
  wire [RTR_MAX_OUTPUTS-1:0] wlk_out_candidate_all;
  wire [RTR_MAX_OUTPUTS*ADDR_W-1:0] wlk_out_candidate_addr_all;

  genvar slot_output;
  generate
    for (
        slot_output = 0; slot_output < RTR_MAX_OUTPUTS; slot_output = slot_output + 1
    ) begin : g_phase
      if (slot_output < RTR_OUTPUTS) begin : g_used
        assign wlk_out_rd_en_all[slot_output] = out_rd_en[slot_output];
        assign wlk_out_rd_addr_all[slot_output*ADDR_W+:ADDR_W] =
            out_rd_addr[slot_output*ADDR_W+:ADDR_W];
        assign wlk_out_candidate_all[slot_output] = out_rd_candidate[slot_output];
        assign wlk_out_candidate_addr_all[slot_output*ADDR_W+:ADDR_W] =
            out_rd_candidate_addr[slot_output*ADDR_W+:ADDR_W];
      end else begin : g_unused
        assign wlk_out_rd_en_all[slot_output] = 1'b0;
        assign wlk_out_rd_addr_all[slot_output*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign wlk_out_candidate_all[slot_output] = 1'b0;
        assign wlk_out_candidate_addr_all[slot_output*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
      end
    end
  endgenerate

  wire wlk_out_read = wlk_out_rd_en_all[slot_phase];
  wire [ADDR_W-1:0] wlk_out_addr = wlk_out_rd_addr_all[slot_phase*ADDR_W+:ADDR_W];
  wire wlk_out_candidate = wlk_out_candidate_all[slot_phase];
  wire [ADDR_W-1:0] wlk_out_candidate_addr = wlk_out_candidate_addr_all[slot_phase*ADDR_W+:ADDR_W];

  // Walk position
  reg wlk_active_r;
  reg [INDEX_W-1:0] wlk_entry_r;
  reg [ADDR_W-1:0] wlk_addr_r;
  reg [LENGTH_W-1:0] wlk_left_r;
  wire wlk_entry_valid = que_entry_valid[wlk_entry_r];
  wire [LENGTH_W-1:0] wlk_entry_length = que_entry_length[wlk_entry_r*LENGTH_W+:LENGTH_W];
  wire [LENGTH_W-1:0] wlk_entry_pairs = wlk_entry_length[LENGTH_W-1:1] + {{(LENGTH_W - 1) {1'b0}}, wlk_entry_length[0]};

  // A read of a word that the ingest writes in the same cycle is not issued,
  // because the macros leave its result undefined.
  wire wlk_ingest_clash = ing_wr_en & (ing_wr_addr == wlk_addr_r);
  wire wlk_issue = wlk_active_r & wlk_entry_valid & ~wlk_out_read & ~wlk_ingest_clash;
  wire wlk_entry_done = wlk_left_r == {{(LENGTH_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_active_r <= 1'b0;
      wlk_entry_r  <= {INDEX_W{1'b0}};
      wlk_addr_r   <= {ADDR_W{1'b0}};
      wlk_left_r   <= {LENGTH_W{1'b0}};
    end else if (!wlk_entry_valid) begin
      wlk_active_r <= 1'b0;
      wlk_entry_r  <= que_release_index;
    end else if (!wlk_active_r) begin
      wlk_active_r <= 1'b1;
      wlk_addr_r   <= que_entry_start[wlk_entry_r*ADDR_W+:ADDR_W];
      wlk_left_r   <= wlk_entry_pairs;
    end else if (wlk_issue) begin
      wlk_addr_r <= wlk_addr_r + 1'b1;
      wlk_left_r <= wlk_left_r - 1'b1;
      if (wlk_entry_done) begin
        wlk_active_r <= 1'b0;
        wlk_entry_r  <= wlk_entry_r + 1'b1;
      end
    end
  end

  // Port B
  assign ram_rd_en   = wlk_out_read | wlk_issue;
  assign ram_rd_addr = wlk_out_read ? wlk_out_addr : wlk_addr_r;

  // Walk read stages
  reg wlk_s1_valid_r;
  reg [INDEX_W-1:0] wlk_s1_entry_r;
  reg [ADDR_W-1:0] wlk_s1_addr_r;
  reg wlk_s2_valid_r;
  reg [INDEX_W-1:0] wlk_s2_entry_r;
  reg [ADDR_W-1:0] wlk_s2_addr_r;
  reg [RING_W-1:0] wlk_raw_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_s1_valid_r <= 1'b0;
      wlk_s2_valid_r <= 1'b0;
    end else begin
      wlk_s1_valid_r <= wlk_issue;
      wlk_s2_valid_r <= wlk_s1_valid_r;
    end
  end

  always @(posedge clk) begin
    wlk_s1_entry_r <= wlk_entry_r;
    wlk_s1_addr_r  <= wlk_addr_r;
    wlk_s2_entry_r <= wlk_s1_entry_r;
    wlk_s2_addr_r  <= wlk_s1_addr_r;
    wlk_raw_s2     <= ram_rd_data;
  end

  // Check
  wire [CHECK_W-1:0] wlk_s2_recheck;
  wire [CHECK_W-1:0] wlk_s2_syndrome = wlk_s2_recheck ^ wlk_raw_s2[RING_W-1:PAIR_W];
  wire [PAIR_W-1:0] wlk_s2_fixed;
  wire wlk_s2_corrected;
  wire wlk_s2_uncorrectable;

  mlg_secded_enc #(
      .DATA_W (PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_check (
      .enc_data (wlk_raw_s2[PAIR_W-1:0]),
      .enc_check(wlk_s2_recheck)
  );

  mlg_secded_dec #(
      .DATA_W (PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_correct (
      .dec_data         (wlk_raw_s2[PAIR_W-1:0]),
      .dec_syndrome     (wlk_s2_syndrome),
      .dec_fixed_data   (wlk_s2_fixed),
      .dec_corrected    (wlk_s2_corrected),
      .dec_uncorrectable(wlk_s2_uncorrectable)
  );

  // After an error in a check bit the data and the recomputed bits are right,
  // after a data error the stored bits are.
  wire wlk_s2_check_error = (wlk_s2_syndrome & (wlk_s2_syndrome - 1'b1)) == {CHECK_W{1'b0}};
  wire [CHECK_W-1:0] wlk_s2_fresh = wlk_s2_check_error ? wlk_s2_recheck :
      wlk_raw_s2[RING_W-1:PAIR_W];

  // Walk finds. Single errors get one more stage, so that they arrive as late
  // as the outputs' reports.
  reg wlk_single_s3;
  reg wlk_double_s3;
  reg [INDEX_W-1:0] wlk_entry_s3;
  reg [ADDR_W-1:0] wlk_addr_s3;
  reg [RING_W-1:0] wlk_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_single_s3 <= 1'b0;
      wlk_double_s3 <= 1'b0;
    end else begin
      wlk_single_s3 <= wlk_s2_valid_r & wlk_s2_corrected;
      wlk_double_s3 <= wlk_s2_valid_r & wlk_s2_uncorrectable;
    end
  end

  always @(posedge clk) begin
    wlk_entry_s3 <= wlk_s2_entry_r;
    wlk_addr_s3  <= wlk_s2_addr_r;
    wlk_data_s3  <= {wlk_s2_fresh, wlk_s2_fixed};
  end

  reg wlk_single_s4;
  reg [INDEX_W-1:0] wlk_entry_s4;
  reg [ADDR_W-1:0] wlk_addr_s4;
  reg [RING_W-1:0] wlk_data_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_single_s4 <= 1'b0;
    end else begin
      wlk_single_s4 <= wlk_single_s3;
    end
  end

  always @(posedge clk) begin
    wlk_entry_s4 <= wlk_entry_s3;
    wlk_addr_s4  <= wlk_addr_s3;
    wlk_data_s4  <= wlk_data_s3;
  end

  // Output reports, registered. The outputs read in different phases, so at
  // most one reports in a cycle.
  reg wlk_report_any;
  reg [ADDR_W-1:0] wlk_report_any_addr;
  reg [RING_W-1:0] wlk_report_any_data;
  reg [INDEX_W-1:0] wlk_report_any_entry;
  integer reporter;

  always @(*) begin
    wlk_report_any       = 1'b0;
    wlk_report_any_addr  = out_fix_addr[ADDR_W-1:0];
    wlk_report_any_data  = out_fix_data[RING_W-1:0];
    wlk_report_any_entry = out_fix_index[INDEX_W-1:0];
    for (reporter = RTR_OUTPUTS - 1; reporter >= 0; reporter = reporter - 1) begin
      if (out_fix_en[reporter]) begin
        wlk_report_any       = 1'b1;
        wlk_report_any_addr  = out_fix_addr[reporter*ADDR_W+:ADDR_W];
        wlk_report_any_data  = out_fix_data[reporter*RING_W+:RING_W];
        wlk_report_any_entry = out_fix_index[reporter*INDEX_W+:INDEX_W];
      end
    end
  end

  reg wlk_report_valid;
  reg [ADDR_W-1:0] wlk_report_addr;
  reg [RING_W-1:0] wlk_report_data;
  reg [INDEX_W-1:0] wlk_report_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_report_valid <= 1'b0;
    end else begin
      wlk_report_valid <= wlk_report_any;
    end
  end

  always @(posedge clk) begin
    wlk_report_addr  <= wlk_report_any_addr;
    wlk_report_data  <= wlk_report_any_data;
    wlk_report_entry <= wlk_report_any_entry;
  end

  // Recent writes: write-backs issued and ingest writes
  reg [HISTORY-1:0] wlk_wb_seen_r;
  reg [HISTORY*ADDR_W-1:0] wlk_wb_seen_addr_r;
  reg [HISTORY-1:0] wlk_ing_seen_r;
  reg [HISTORY*ADDR_W-1:0] wlk_ing_seen_addr_r;

  // Write-back queue
  reg [SLOTS-1:0] wlk_slot_valid_r;
  reg [SLOTS*ADDR_W-1:0] wlk_slot_addr_r;
  reg [SLOTS*RING_W-1:0] wlk_slot_data_r;
  reg [SLOTS*INDEX_W-1:0] wlk_slot_entry_r;

  // A find is stale when its word was written after its read, or when a
  // write-back of it is pending or landed after the read, or when its entry
  // has gone.
  function stale_find;
    input [ADDR_W-1:0] addr;
    input [INDEX_W-1:0] entry;
    input [SLOTS-1:0] slot_valid;
    input [SLOTS*ADDR_W-1:0] slot_addr;
    input [HISTORY-1:0] wb_seen;
    input [HISTORY*ADDR_W-1:0] wb_seen_addr;
    input [HISTORY-1:0] ing_seen;
    input [HISTORY*ADDR_W-1:0] ing_seen_addr;
    input ing_now;
    input [ADDR_W-1:0] ing_now_addr;
    input [ENTRIES-1:0] entry_valid;
    integer position;
    begin
      stale_find = ~entry_valid[entry] | (ing_now & (ing_now_addr == addr));
      for (position = 0; position < SLOTS; position = position + 1) begin
        stale_find = stale_find | (slot_valid[position] &
            (slot_addr[position*ADDR_W+:ADDR_W] == addr));
      end
      for (position = 0; position < HISTORY; position = position + 1) begin
        stale_find = stale_find | (wb_seen[position] &
            (wb_seen_addr[position*ADDR_W+:ADDR_W] == addr)) | (ing_seen[position] &
            (ing_seen_addr[position*ADDR_W+:ADDR_W] == addr));
      end
    end
  endfunction

  wire wlk_report_stale = stale_find(
      wlk_report_addr,
      wlk_report_entry,
      wlk_slot_valid_r,
      wlk_slot_addr_r,
      wlk_wb_seen_r,
      wlk_wb_seen_addr_r,
      wlk_ing_seen_r,
      wlk_ing_seen_addr_r,
      ing_wr_en,
      ing_wr_addr,
      que_entry_valid
  );
  wire wlk_find_stale = stale_find(
      wlk_addr_s4,
      wlk_entry_s4,
      wlk_slot_valid_r,
      wlk_slot_addr_r,
      wlk_wb_seen_r,
      wlk_wb_seen_addr_r,
      wlk_ing_seen_r,
      wlk_ing_seen_addr_r,
      ing_wr_en,
      ing_wr_addr,
      que_entry_valid
  );
  wire wlk_find_same = wlk_report_valid & (wlk_report_addr == wlk_addr_s4);

  // Free slots this cycle, the report first
  wire [SLOTS-1:0] wlk_slot_free = ~wlk_slot_valid_r;
  wire wlk_report_push = wlk_report_valid & ~wlk_report_stale & (|wlk_slot_free);
  wire [SLOTS-1:0] wlk_report_slot = wlk_slot_free[0] ? 2'b01 : 2'b10;
  wire [SLOTS-1:0] wlk_slot_left = wlk_slot_free & ~(wlk_report_push ? wlk_report_slot : 2'b00);
  wire wlk_find_push = wlk_single_s4 & ~wlk_find_stale & ~wlk_find_same & (|wlk_slot_left);
  wire [SLOTS-1:0] wlk_find_slot = wlk_slot_left[0] ? 2'b01 : 2'b10;

  // Pending write-backs. One waits while port B may read its word, taken from
  // the read candidates so that the macros' write enable does not wait for
  // the outputs' read decisions.
  reg [SLOTS-1:0] wlk_slot_drop;
  reg [SLOTS-1:0] wlk_slot_ready;
  reg [SLOTS-1:0] wlk_slot_fill_r;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      wlk_slot_drop[slot] = wlk_slot_valid_r[slot] &
          (~que_entry_valid[wlk_slot_entry_r[slot*INDEX_W+:INDEX_W]] |
           (ing_wr_en & (ing_wr_addr == wlk_slot_addr_r[slot*ADDR_W+:ADDR_W])));
      wlk_slot_ready[slot] = wlk_slot_valid_r[slot] & ~wlk_slot_fill_r[slot] &
          ~wlk_slot_drop[slot] & ~ing_wr_en &
          ~(wlk_out_candidate &
            (wlk_out_candidate_addr == wlk_slot_addr_r[slot*ADDR_W+:ADDR_W])) &
          ~(wlk_active_r & (wlk_addr_r == wlk_slot_addr_r[slot*ADDR_W+:ADDR_W]));
    end
  end

  // The slot to write is chosen from flip-flops only, which keeps the port
  // checks off the write data path. Slot 0 goes first.
  wire [SLOTS-1:0] wlk_wb_slot = wlk_slot_valid_r[0] ? 2'b01 : 2'b10;
  wire wlk_wb_issue = |(wlk_slot_ready & wlk_wb_slot);
  wire [ADDR_W-1:0] wlk_wb_addr = wlk_slot_valid_r[0] ? wlk_slot_addr_r[ADDR_W-1:0] :
      wlk_slot_addr_r[ADDR_W+:ADDR_W];
  wire [RING_W-1:0] wlk_wb_data = wlk_slot_valid_r[0] ? wlk_slot_data_r[RING_W-1:0] :
      wlk_slot_data_r[RING_W+:RING_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_slot_valid_r <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((wlk_report_push && wlk_report_slot[slot]) || (wlk_find_push && wlk_find_slot[slot])) begin
          wlk_slot_valid_r[slot] <= 1'b1;
        end else if (wlk_slot_drop[slot] || (wlk_wb_issue && wlk_wb_slot[slot])) begin
          wlk_slot_valid_r[slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (wlk_report_push && wlk_report_slot[slot]) begin
        wlk_slot_addr_r[slot*ADDR_W+:ADDR_W]    <= wlk_report_addr;
        wlk_slot_entry_r[slot*INDEX_W+:INDEX_W] <= wlk_report_entry;
      end else if (wlk_find_push && wlk_find_slot[slot]) begin
        wlk_slot_addr_r[slot*ADDR_W+:ADDR_W]    <= wlk_addr_s4;
        wlk_slot_entry_r[slot*INDEX_W+:INDEX_W] <= wlk_entry_s4;
      end
    end
  end

  // Slot data lands a cycle after its push, so that the stale checks drive
  // two flags rather than 144 enables
  reg [ SLOTS-1:0] wlk_slot_from_find_r;
  reg [RING_W-1:0] wlk_report_data_d;
  reg [RING_W-1:0] wlk_find_data_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_slot_fill_r      <= {SLOTS{1'b0}};
      wlk_slot_from_find_r <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        wlk_slot_fill_r[slot] <= (wlk_report_push && wlk_report_slot[slot]) ||
            (wlk_find_push && wlk_find_slot[slot]);
        wlk_slot_from_find_r[slot] <= !(wlk_report_push && wlk_report_slot[slot]);
      end
    end
  end

  always @(posedge clk) begin
    wlk_report_data_d <= wlk_report_data;
    wlk_find_data_d   <= wlk_data_s4;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (wlk_slot_fill_r[slot]) begin
        wlk_slot_data_r[slot*RING_W+:RING_W] <= wlk_slot_from_find_r[slot] ? wlk_find_data_d :
            wlk_report_data_d;
      end
    end
  end

  // Write history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_wb_seen_r  <= {HISTORY{1'b0}};
      wlk_ing_seen_r <= {HISTORY{1'b0}};
    end else begin
      wlk_wb_seen_r  <= {wlk_wb_seen_r[HISTORY-2:0], wlk_wb_issue};
      wlk_ing_seen_r <= {wlk_ing_seen_r[HISTORY-2:0], ing_wr_en};
    end
  end

  always @(posedge clk) begin
    wlk_wb_seen_addr_r  <= {wlk_wb_seen_addr_r[(HISTORY-1)*ADDR_W-1:0], wlk_wb_addr};
    wlk_ing_seen_addr_r <= {wlk_ing_seen_addr_r[(HISTORY-1)*ADDR_W-1:0], ing_wr_addr};
  end

  // Port A: the ingest always wins
  assign ram_wr_en   = ing_wr_en | wlk_wb_issue;
  assign ram_wr_addr = ing_wr_en ? ing_wr_addr : wlk_wb_addr;
  assign ram_wr_data = ing_wr_en ? ing_wr_data : wlk_wb_data;

  // A double error in a word that the ingest wrote after the walk read it
  // belongs to no packet.
  reg wlk_find_rewritten;
  integer age;

  always @(*) begin
    wlk_find_rewritten = ing_wr_en & (ing_wr_addr == wlk_addr_s3);
    for (age = 0; age < POISON_HISTORY; age = age + 1) begin
      wlk_find_rewritten = wlk_find_rewritten | (wlk_ing_seen_r[age] &
          (wlk_ing_seen_addr_r[age*ADDR_W+:ADDR_W] == wlk_addr_s3));
    end
  end

  // Counts and poison. The poison is not registered, so that its entry is
  // still the one that was read.
  reg [1:0] wlk_corrected_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_corrected_r <= 2'd0;
    end else begin
      wlk_corrected_r <= {1'b0, wlk_report_push} + {1'b0, wlk_find_push};
    end
  end

  assign wlk_corrected = wlk_corrected_r;
  assign wlk_poison_set = wlk_double_s3 & que_entry_valid[wlk_entry_s3] & ~wlk_find_rewritten;
  assign wlk_poison_index = wlk_entry_s3;

endmodule
