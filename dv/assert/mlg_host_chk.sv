// Bound checkers of the host port: APB and AXI4 rules, the bank queues and
// the encoder register locks
module mlg_host_chk #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                    11:0] apb_paddr,
    input logic                            apb_psel,
    input logic                            apb_penable,
    input logic                            apb_pwrite,
    input logic                            apb_pready,
    input logic                            apb_pslverr,
    input logic [                     7:0] axi_awlen,
    input logic                            axi_awvalid,
    input logic                            axi_awready,
    input logic                            axi_wvalid,
    input logic                            axi_wready,
    input logic [                     3:0] axi_bid,
    input logic [                     1:0] axi_bresp,
    input logic                            axi_bvalid,
    input logic                            axi_bready,
    input logic [                     7:0] axi_arlen,
    input logic                            axi_arvalid,
    input logic                            axi_arready,
    input logic [                     3:0] axi_rid,
    input logic [                    63:0] axi_rdata,
    input logic [                     1:0] axi_rresp,
    input logic                            axi_rlast,
    input logic                            axi_rvalid,
    input logic                            axi_rready,
    input logic                            irq_error,
    input logic                            irq_event,
    input logic [                     7:0] hst_req_valid,
    input logic [                     7:0] hst_req_ready,
    input logic [                     7:0] hst_req_write,
    input logic [8*$clog2(BANK_DEPTH)-1:0] hst_req_row,
    input logic [                8*64-1:0] hst_req_wdata,
    input logic [                     7:0] hst_rsp_valid,
    input logic [        NUM_CHANNELS-1:0] cfg_enable,
    input logic [        NUM_CHANNELS-1:0] hst_clear_start,
    input logic [        NUM_CHANNELS-1:0] hst_busy,
    input logic [      NUM_CHANNELS*5-1:0] cfg_part_base,
    input logic [      NUM_CHANNELS*3-1:0] cfg_part_size,
    input logic                            scb_init_done,
    input logic [                    63:0] cfg_slot_table,
    input logic [        NUM_CHANNELS-1:0] hst_weight_busy,
    input logic [    NUM_CHANNELS*144-1:0] hst_conv1_kernels,
    input logic [    NUM_CHANNELS*336-1:0] hst_conv1_thresh,
    input logic [     NUM_CHANNELS*32-1:0] hst_weight_seed,
    input logic [        NUM_CHANNELS-1:0] hst_wcmd_write,
    input logic [        NUM_CHANNELS-1:0] hst_wcmd_read,
    input logic [        NUM_CHANNELS-1:0] hst_wcmd_fill,
    input logic [      NUM_CHANNELS*6-1:0] hst_wrow,
    input logic [    NUM_CHANNELS*152-1:0] hst_wdata
);

  localparam NUM_BANKS = 8;
  localparam ROW_W = $clog2(BANK_DEPTH);

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Reset: no port takes or offers a transfer
  a_reset_quiet :
  assert property (@(posedge clk) chk_started && !rst_n |->
      !apb_pready && !axi_awready && !axi_wready && !axi_arready && !axi_bvalid && !axi_rvalid &&
      hst_req_valid == '0 && !irq_error && !irq_event && hst_clear_start == '0)
  else $error("host: activity while in reset");

  // APB
  // PREADY and PSLVERR come from flip-flops loaded at the end of the setup
  // phase, so they follow what the core saw in the cycle before
  a_pready_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> $past(
      apb_psel && !apb_pready
  ))
  else $error("host: PREADY without a setup phase in the cycle before");

  a_pslverr_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready && $past(
      apb_pwrite
  ))
  else $error("host: PSLVERR without a completing write");

  a_pready_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      apb_psel && !apb_penable && rst_n
  ) |-> apb_pready)
  else $error("host: wait state in an access phase");

  // AXI4 bursts open at a time
  logic wr_open;
  logic rd_open;
  int unsigned wr_beats;
  int unsigned wr_len;
  int unsigned rd_beats;
  int unsigned rd_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open  <= 1'b0;
      rd_open  <= 1'b0;
      wr_beats <= 0;
      rd_beats <= 0;
      wr_len   <= 0;
      rd_len   <= 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        wr_open  <= 1'b1;
        wr_len   <= axi_awlen + 1;
        wr_beats <= 0;
      end else if (axi_bvalid && axi_bready) begin
        wr_open <= 1'b0;
      end
      if (axi_wvalid && axi_wready) wr_beats <= wr_beats + 1;
      if (axi_arvalid && axi_arready) begin
        rd_open  <= 1'b1;
        rd_len   <= axi_arlen + 1;
        rd_beats <= 0;
      end else if (axi_rvalid && axi_rready && axi_rlast) begin
        rd_open <= 1'b0;
      end
      if (axi_rvalid && axi_rready) rd_beats <= rd_beats + 1;
    end
  end

  a_aw_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wr_open |-> !axi_awready)
  else $error("host: AWREADY while a write burst is open");

  a_ar_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rd_open |-> !axi_arready)
  else $error("host: ARREADY while a read burst is open");

  a_aw_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awready |-> $past(scb_init_done))
  else $error("host: AWREADY before the initial clear");

  a_ar_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arready |-> $past(scb_init_done))
  else $error("host: ARREADY before the initial clear");

  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wready |-> wr_open && wr_beats < wr_len)
  else $error("host: WREADY outside a burst or past its last beat");

  a_b_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> wr_open && wr_beats == wr_len)
  else $error("host: B before the last beat");

  a_rlast_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid |-> rd_open && (axi_rlast == (rd_beats + 1 == rd_len)))
  else $error("host: RLAST on the wrong beat");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else $error("host: B changed before it was taken");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ) && $stable(
      axi_rid
  ))
  else $error("host: R changed before it was taken");

  // Slot table in use: each channel of the build owns a slot in every six
  // consecutive slots, the scrubber owns one or more and the host one or two,
  // and no two slots of one owner are closer than three round the wheel
  localparam logic [11:0] SLOT_TABLE1_ADDR = 12'h014;
  localparam int SLOT_SPACING = 3;
  localparam int SLOT_RUN = 6;

  function automatic logic slot_owner_counts(input logic [3:0] code);
    return code < NUM_CHANNELS || code == 4'd4 || code == 4'd5;
  endfunction

  function automatic logic slot_table_legal(input logic [63:0] table_bits);
    int   scrub_slots;
    int   host_slots;
    logic seen;
    scrub_slots = 0;
    host_slots  = 0;
    for (int a = 0; a < 16; a++) begin
      if (table_bits[4*a+:4] == 4'd4) scrub_slots++;
      if (table_bits[4*a+:4] == 4'd5) host_slots++;
      for (int step = 1; step < SLOT_SPACING; step++) begin
        if (slot_owner_counts(
                table_bits[4*a+:4]
            ) && table_bits[4*((a+step)%16)+:4] == table_bits[4*a+:4])
          return 1'b0;
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int start = 0; start < 16; start++) begin
        seen = 1'b0;
        for (int step = 0; step < SLOT_RUN; step++) begin
          if (table_bits[4*((start+step)%16)+:4] == 4'(c)) seen = 1'b1;
        end
        if (!seen) return 1'b0;
      end
    end
    return scrub_slots >= 1 && host_slots >= 1 && host_slots <= 2;
  endfunction

  logic slot_table_ok;
  logic slot_table1_taken;
  assign slot_table_ok = slot_table_legal(cfg_slot_table);
  assign slot_table1_taken = apb_pready && apb_pwrite && !apb_pslverr &&
      apb_paddr == SLOT_TABLE1_ADDR;

  a_slot_table_legal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_table_ok)
  else $error("host: slot table in use is not legal");

  a_slot_table_refused_kept :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |=> $stable(cfg_slot_table))
  else $error("host: a refused write changed the slot table in use");

  a_slot_table_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      cfg_slot_table
  ) |-> $past(
      slot_table1_taken
  ))
  else $error("host: slot table in use changed without an accepted SLOT_TABLE1 write");

  // Writes granted by the banks and not landed yet
  bit grant_write_q[NUM_BANKS][$];
  int writes_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) grant_write_q[b].delete();
      writes_in_flight <= 0;
    end else begin
      int delta;
      delta = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (hst_rsp_valid[b]) begin
          if (grant_write_q[b].size() == 0) begin
            $error("host: response on bank %0d without a grant", b);
          end else if (grant_write_q[b].pop_front()) begin
            delta = delta - 1;
          end
        end
        if (hst_req_valid[b] && hst_req_ready[b]) begin
          grant_write_q[b].push_back(hst_req_write[b]);
          if (hst_req_write[b]) delta = delta + 1;
        end
      end
      writes_in_flight <= writes_in_flight + delta;
    end
  end

  a_b_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_bvalid) |-> writes_in_flight == 0)
  else $error("host: B before every write landed");

  // Bank requests hold until granted
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        hst_req_valid[b] && !hst_req_ready[b] |=> hst_req_valid[b] && $stable(
        hst_req_write[b]
    ) && $stable(
        hst_req_row[b*ROW_W+:ROW_W]
    ) && (!hst_req_write[b] || $stable(
        hst_req_wdata[b*64+:64]
    )))
    else $error("host: bank %0d request changed before its grant", b);
  end

  // Partitions that ENABLE and CLEAR refuse: misaligned, past the memory,
  // or overlapping a channel that is enabled or busy
  localparam int TOTAL_UNITS = NUM_BANKS * BANK_DEPTH / 1024;

  logic [NUM_CHANNELS-1:0] part_fault;

  int part_lo[NUM_CHANNELS];
  int part_hi[NUM_CHANNELS];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      part_lo[c] = int'(cfg_part_base[c*5+:5]);
      part_hi[c] = part_lo[c] + (1 << cfg_part_size[c*3+:3]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      part_fault[c] = (part_lo[c] % (part_hi[c] - part_lo[c]) != 0) || (part_hi[c] > TOTAL_UNITS);
      for (int d = 0; d < NUM_CHANNELS; d++) begin
        if (d != c && (cfg_enable[d] || hst_busy[d]) && part_lo[c] < part_hi[d] &&
            part_lo[d] < part_hi[c])
          part_fault[c] = 1'b1;
      end
    end
  end

  // A write is checked at the end of its setup phase and lands at the end
  // of its access phase, so its effect shows two edges after the state that
  // it was checked against
  logic [NUM_CHANNELS-1:0] part_fault_q;
  logic [NUM_CHANNELS-1:0] part_fault_checked;
  logic [NUM_CHANNELS-1:0] weight_busy_q;
  logic [NUM_CHANNELS-1:0] weight_busy_checked;

  always_ff @(posedge clk) begin
    part_fault_q <= part_fault;
    part_fault_checked <= part_fault_q;
    weight_busy_q <= hst_weight_busy;
    weight_busy_checked <= weight_busy_q;
  end

  // Channel control
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_enable_after_init :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cfg_enable[c]
    ) |-> $past(
        scb_init_done
    ))
    else $error("host: channel %0d enabled before the initial clear", c);

    a_clear_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        hst_clear_start[c] |-> !cfg_enable[c] && !$past(
        cfg_enable[c]
    ))
    else $error("host: clear started on enabled channel %0d", c);

    a_enable_partition :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cfg_enable[c]
    ) |-> part_fault_checked[c] == 1'b0)
    else $error("host: channel %0d enabled with a bad or shared partition", c);

    a_clear_partition :
    assert property (@(posedge clk) disable iff (!rst_n)
        hst_clear_start[c] |-> part_fault_checked[c] == 1'b0)
    else $error("host: clear started on channel %0d with a bad or shared partition", c);

    a_clear_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) hst_clear_start[c] |=> !hst_clear_start[c])
    else $error("host: clear start longer than one cycle on channel %0d", c);

    a_enable_weight_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cfg_enable[c]
    ) |-> !weight_busy_checked[c])
    else $error("host: channel %0d enabled while weight busy", c);
  end

  // Encoder block: weights change and commands start only while the channel
  // is disabled, idle and not weight busy, one command at a time
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_encoder
    logic [2:0] wcmd;
    logic enc_locked;
    logic [144+336+32+6-1:0] enc_config;
    logic [144+336+32+6-1:0] enc_config_q;
    logic enc_locked_q;
    logic enc_locked_checked;
    logic [151:0] wdata_q;
    logic enable_q;

    assign wcmd = {hst_wcmd_fill[c], hst_wcmd_read[c], hst_wcmd_write[c]};
    assign enc_locked = cfg_enable[c] || hst_busy[c] || hst_weight_busy[c];
    assign enc_config = {
      hst_conv1_kernels[c*144+:144],
      hst_conv1_thresh[c*336+:336],
      hst_weight_seed[c*32+:32],
      hst_wrow[c*6+:6]
    };

    // Last cycle's values are kept in flops, because Verilator's $past in
    // this loop gave wrong values for channels above 0
    always_ff @(posedge clk) begin
      enc_config_q <= enc_config;
      enc_locked_q <= enc_locked;
      enc_locked_checked <= enc_locked_q;
      wdata_q <= hst_wdata[c*152+:152];
      enable_q <= cfg_enable[c];
    end

    a_wcmd_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wcmd))
    else $error("host: more than one weight command on channel %0d", c);

    a_wcmd_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) wcmd != 3'b000 |=> wcmd == 3'b000)
    else $error("host: weight command longer than one cycle on channel %0d", c);

    a_wcmd_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n) wcmd != 3'b000 |-> !enc_locked_checked)
    else $error("host: weight command on locked channel %0d", c);

    a_wcmd_busy :
    assert property (@(posedge clk) disable iff (!rst_n) wcmd != 3'b000 |-> hst_weight_busy[c])
    else $error("host: channel %0d not weight busy during its command", c);

    a_enc_config_locked :
    assert property (@(posedge clk) disable iff (!rst_n) enc_config != enc_config_q |-> !enc_locked_checked)
    else
      $error(
          "host: encoder settings of locked channel %0d changed (%h to %h)",
          c,
          enc_config_q,
          enc_config
      );

    a_wdata_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) hst_wdata[c*152+:152] != wdata_q |-> !enable_q)
    else $error("host: staged weight row of enabled channel %0d changed", c);
  end

endmodule

// Queue bounds of one bank of the AXI window
module mlg_host_axi_bank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       hst_wr_push,
    input logic       hst_rd_push,
    input logic       hst_rd_pop,
    input logic [1:0] hst_wr_pending_r,
    input logic [1:0] hst_rd_credit_r,
    input logic [1:0] hst_wq_count_r,
    input logic [1:0] hst_rq_count_r,
    input logic [1:0] hst_dq_count_r,
    input logic [2:0] hst_order_count_r,
    input logic       hst_rsp_valid,
    input logic       hst_rd_returned
);

  a_write_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) hst_wr_push |-> hst_wr_pending_r < 2)
  else $error("host bank: write pushed without room");

  a_read_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) hst_rd_push |-> hst_rd_credit_r < 2)
  else $error("host bank: read pushed without credit");

  a_read_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) hst_rd_pop |-> hst_dq_count_r != 0)
  else $error("host bank: read data popped from an empty queue");

  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_wq_count_r <= 2 && hst_rq_count_r <= 2 && hst_dq_count_r <= 2 && hst_order_count_r <= 4 &&
      hst_wr_pending_r <= 2 && hst_rd_credit_r <= 2)
  else $error("host bank: queue past its depth");

  a_order_response :
  assert property (@(posedge clk) disable iff (!rst_n) hst_rsp_valid |-> hst_order_count_r != 0)
  else $error("host bank: response with nothing granted");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_rd_returned |-> hst_dq_count_r < 2 || hst_rd_pop)
  else $error("host bank: read data queue overflow");

endmodule

bind mlg_host mlg_host_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .BANK_DEPTH  (BANK_DEPTH)
) u_host_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_paddr        (apb_paddr),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .axi_awlen        (axi_awlen),
    .axi_awvalid      (axi_awvalid),
    .axi_awready      (axi_awready),
    .axi_wvalid       (axi_wvalid),
    .axi_wready       (axi_wready),
    .axi_bid          (axi_bid),
    .axi_bresp        (axi_bresp),
    .axi_bvalid       (axi_bvalid),
    .axi_bready       (axi_bready),
    .axi_arlen        (axi_arlen),
    .axi_arvalid      (axi_arvalid),
    .axi_arready      (axi_arready),
    .axi_rid          (axi_rid),
    .axi_rdata        (axi_rdata),
    .axi_rresp        (axi_rresp),
    .axi_rlast        (axi_rlast),
    .axi_rvalid       (axi_rvalid),
    .axi_rready       (axi_rready),
    .irq_error        (irq_error),
    .irq_event        (irq_event),
    .hst_req_valid    (hst_req_valid),
    .hst_req_ready    (hst_req_ready),
    .hst_req_write    (hst_req_write),
    .hst_req_row      (hst_req_row),
    .hst_req_wdata    (hst_req_wdata),
    .hst_rsp_valid    (hst_rsp_valid),
    .cfg_enable       (cfg_enable),
    .hst_clear_start  (hst_clear_start),
    .hst_busy         (hst_busy),
    .cfg_part_base    (cfg_part_base),
    .cfg_part_size    (cfg_part_size),
    .scb_init_done    (scb_init_done),
    .cfg_slot_table   (cfg_slot_table),
    .hst_weight_busy  (hst_weight_busy),
    .hst_conv1_kernels(hst_conv1_kernels),
    .hst_conv1_thresh (hst_conv1_thresh),
    .hst_weight_seed  (hst_weight_seed),
    .hst_wcmd_write   (hst_wcmd_write),
    .hst_wcmd_read    (hst_wcmd_read),
    .hst_wcmd_fill    (hst_wcmd_fill),
    .hst_wrow         (hst_wrow),
    .hst_wdata        (hst_wdata)
);

bind mlg_host_axi_bank mlg_host_axi_bank_chk u_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hst_wr_push      (hst_wr_push),
    .hst_rd_push      (hst_rd_push),
    .hst_rd_pop       (hst_rd_pop),
    .hst_wr_pending_r (hst_wr_pending_r),
    .hst_rd_credit_r  (hst_rd_credit_r),
    .hst_wq_count_r   (hst_wq_count_r),
    .hst_rq_count_r   (hst_rq_count_r),
    .hst_dq_count_r   (hst_dq_count_r),
    .hst_order_count_r(hst_order_count_r),
    .hst_rsp_valid    (hst_rsp_valid),
    .hst_rd_returned  (hst_rd_returned)
);
