// Unit test of mlg_telemetry against a cycle model of the token buckets and a
// packet model of the summarizer
`default_nettype none

module tb;

  localparam NUM_CHANNELS = 4;
  localparam BANK_DEPTH = 4096;
  localparam REC_W = 485;
  localparam APID_W = 11;
  localparam PKT_WORDS = 26;
  localparam PKT_BYTES = 104;
  localparam DECISION_DEPTH = 4;
  localparam logic [32:0] PKT_CHARGE = 33'(PKT_BYTES) << 16;
  localparam WATCHDOG_CYCLES = 4_000_000;
  localparam DEFAULT_SEED = 1;

  // Record layout
  localparam REC_TOP_LSB = 130;
  localparam REC_ENTRY_W = 21;
  localparam REC_TILES_LSB = 466;
  localparam REC_FLAGS_LSB = 479;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic [       NUM_CHANNELS-1:0] cfg_enable = '0;
  logic [NUM_CHANNELS*APID_W-1:0] cfg_apid = '0;
  logic [    NUM_CHANNELS*16-1:0] cfg_token_rate = '0;
  logic [    NUM_CHANNELS*16-1:0] cfg_token_depth = '0;
  logic [       NUM_CHANNELS-1:0] ing_frame_end = '0;
  logic [       NUM_CHANNELS-1:0] sco_rec_valid = '0;
  logic [       NUM_CHANNELS-1:0] sco_rec_ready;
  logic [ NUM_CHANNELS*REC_W-1:0] sco_rec = '0;
  logic [       NUM_CHANNELS-1:0] scb_degraded = '0;
  logic [                   31:0] tlm_tdata;
  logic                           tlm_tlast;
  logic                           tlm_tuser;
  logic                           tlm_tvalid;
  logic                           tlm_tready = 1'b0;
  logic [       NUM_CHANNELS-1:0] tlm_packet_sent;
  logic [       NUM_CHANNELS-1:0] tlm_token_drop;
  logic [       NUM_CHANNELS-1:0] tlm_bp_drop;
  logic [       NUM_CHANNELS-1:0] tlm_frame_done;
  logic [       NUM_CHANNELS-1:0] tlm_frame_aborted;

  always #5 clk = ~clk;

  mlg_telemetry #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_apid         (cfg_apid),
      .cfg_token_rate   (cfg_token_rate),
      .cfg_token_depth  (cfg_token_depth),
      .ing_frame_end    (ing_frame_end),
      .sco_rec_valid    (sco_rec_valid),
      .sco_rec_ready    (sco_rec_ready),
      .sco_rec          (sco_rec),
      .scb_degraded     (scb_degraded),
      .tlm_tdata        (tlm_tdata),
      .tlm_tlast        (tlm_tlast),
      .tlm_tuser        (tlm_tuser),
      .tlm_tvalid       (tlm_tvalid),
      .tlm_tready       (tlm_tready),
      .tlm_packet_sent  (tlm_packet_sent),
      .tlm_token_drop   (tlm_token_drop),
      .tlm_bp_drop      (tlm_bp_drop),
      .tlm_frame_done   (tlm_frame_done),
      .tlm_frame_aborted(tlm_frame_aborted)
  );

  // Bucket levels inside the design, compared with the model every cycle
  logic [31:0] dut_level[NUM_CHANNELS];
  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_probe
    assign dut_level[chan] = u_dut.g_chan[chan].u_bucket.tlm_level_r;
  end

  int errors = 0;
  longint cycles = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_telemetry: %0t %s", $time, reason);
  endtask

  // ---------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------

  logic [32:0] level[NUM_CHANNELS];
  bit decisions[NUM_CHANNELS][$];
  logic [15:0] token_drops[NUM_CHANNELS];
  logic [15:0] bp_drops[NUM_CHANNELS];
  logic [13:0] seq_count[NUM_CHANNELS];
  logic [31:0] frame_count[NUM_CHANNELS];
  bit buffer_full[NUM_CHANNELS];
  logic [31:0] buffer_words[NUM_CHANNELS][PKT_WORDS];

  // Outcome counts: model, and event pulses from the design
  int exp_sent[NUM_CHANNELS];
  int exp_token[NUM_CHANNELS];
  int exp_bp[NUM_CHANNELS];
  int exp_frames[NUM_CHANNELS];
  int exp_aborted[NUM_CHANNELS];
  int got_sent[NUM_CHANNELS];
  int got_token[NUM_CHANNELS];
  int got_bp[NUM_CHANNELS];
  int got_frames[NUM_CHANNELS];
  int got_aborted[NUM_CHANNELS];
  int packets_seen[NUM_CHANNELS];
  int total_packets = 0;

  // Downlink collection and round-robin tracking
  logic [31:0] collect[$];
  int last_served;
  bit [NUM_CHANNELS-1:0] waiting_at_release;
  int rr_checks = 0;
  int seq_wraps = 0;
  int frame_wraps = 0;

  // Handshakes seen by the model, consumed by the stimulus
  bit rec_taken[NUM_CHANNELS];

  function automatic logic [31:0] field(input logic [REC_W-1:0] rec, input int lsb,
                                        input int width);
    logic [31:0] value = '0;
    for (int i = 0; i < width; i++) value[i] = rec[lsb+i];
    return value;
  endfunction

  // Packet of channel chan from a record and the counters as of this packet
  function automatic void build_packet(input int chan, input logic [REC_W-1:0] rec,
                                       input logic [10:0] apid, input bit degraded);
    logic [7:0] bytes[PKT_BYTES];
    logic [31:0] tiles, bin, entry;
    logic [5:0] flags;
    foreach (bytes[i]) bytes[i] = 8'h00;
    bytes[0] = {5'b00000, apid[10:8]};
    bytes[1] = apid[7:0];
    bytes[2] = {2'b11, seq_count[chan][13:8]};
    bytes[3] = seq_count[chan][7:0];
    bytes[4] = 8'd0;
    bytes[5] = 8'd97;
    bytes[6] = frame_count[chan][31:24];
    bytes[7] = frame_count[chan][23:16];
    bytes[8] = frame_count[chan][15:8];
    bytes[9] = frame_count[chan][7:0];
    flags = 6'(field(rec, REC_FLAGS_LSB, 6));
    bytes[10] = {3'b000, flags[3], flags[2], degraded, flags[1], flags[0]};
    bytes[11] = 8'(chan);
    tiles = field(rec, REC_TILES_LSB, 13);
    bytes[12] = tiles[15:8];
    bytes[13] = tiles[7:0];
    for (int i = 0; i < 10; i++) begin
      bin = field(rec, 13 * i, 13);
      bytes[14+2*i] = bin[15:8];
      bytes[15+2*i] = bin[7:0];
    end
    bytes[34] = token_drops[chan][15:8];
    bytes[35] = token_drops[chan][7:0];
    bytes[36] = bp_drops[chan][15:8];
    bytes[37] = bp_drops[chan][7:0];
    for (int j = 0; j < 16; j++) begin
      entry = field(rec, REC_TOP_LSB + REC_ENTRY_W * j, REC_ENTRY_W);
      if (entry[20]) begin
        bytes[40+4*j] = {entry[3:0], entry[7:4]};
        bytes[41+4*j] = 8'h80;
        bytes[42+4*j] = {2'b00, entry[13:8]};
        bytes[43+4*j] = {2'b00, entry[19:14]};
      end
    end
    for (int w = 0; w < PKT_WORDS; w++) begin
      buffer_words[chan][w] = {bytes[4*w], bytes[4*w+1], bytes[4*w+2], bytes[4*w+3]};
    end
  endfunction

  task automatic model_reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      level[c] = '0;
      decisions[c].delete();
      token_drops[c] = '0;
      bp_drops[c] = '0;
      seq_count[c] = '0;
      frame_count[c] = '0;
      buffer_full[c] = 1'b0;
      rec_taken[c] = 1'b0;
    end
    collect.delete();
    last_served = -1;
    waiting_at_release = '0;
  endtask

  // Is x strictly after from and before to in round-robin order
  function automatic bit between(input int from, input int to, input int x);
    for (int step = 1; step < NUM_CHANNELS; step++) begin
      int candidate = (from + step) % NUM_CHANNELS;
      if (candidate == to) return 1'b0;
      if (candidate == x) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit [NUM_CHANNELS-1:0] full_before;
      cycles++;
      for (int c = 0; c < NUM_CHANNELS; c++) full_before[c] = buffer_full[c];

      // Events from the design
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        got_sent[c] += tlm_packet_sent[c];
        got_token[c] += tlm_token_drop[c];
        got_bp[c] += tlm_bp_drop[c];
        got_frames[c] += tlm_frame_done[c];
        got_aborted[c] += int'(tlm_frame_done[c] && tlm_frame_aborted[c]);
        if (tlm_frame_aborted[c] && !tlm_frame_done[c]) fail("aborted pulse without frame done");
      end

      // Bucket level
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (dut_level[c] !== level[c][31:0]) begin
          fail($sformatf("channel %0d level %h, model %h", c, dut_level[c], level[c][31:0]));
        end
      end

      // Records
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (sco_rec_valid[c] && sco_rec_ready[c]) begin
          rec_taken[c] = 1'b1;
          if (cfg_enable[c]) begin
            bit send;
            if (decisions[c].size() == 0) begin
              fail($sformatf("channel %0d record taken with no decision", c));
              send = 1'b0;
            end else begin
              send = decisions[c].pop_front();
            end
            if (!send) begin
              exp_token[c]++;
              if (token_drops[c] != 16'hFFFF) token_drops[c]++;
            end else if (buffer_full[c]) begin
              exp_bp[c]++;
              if (bp_drops[c] != 16'hFFFF) bp_drops[c]++;
            end else begin
              build_packet(c, sco_rec[c*REC_W+:REC_W], cfg_apid[c*APID_W+:APID_W], scb_degraded[c]);
              buffer_full[c] = 1'b1;
              exp_sent[c]++;
              if (seq_count[c] == 14'h3FFF) seq_wraps++;
              seq_count[c]++;
            end
            exp_frames[c]++;
            exp_aborted[c] += sco_rec[c*REC_W+REC_FLAGS_LSB];
            if (frame_count[c] == 32'hFFFF_FFFF) frame_wraps++;
            frame_count[c]++;
          end
        end
      end

      // Decisions on the level at the start of the cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit send;
        send = level[c] >= PKT_CHARGE;
        if (cfg_enable[c] && ing_frame_end[c]) begin
          if (decisions[c].size() >= DECISION_DEPTH) fail("testbench overfilled a decision queue");
          decisions[c].push_back(send);
        end
        if (!cfg_enable[c]) begin
          decisions[c].delete();
          level[c] = {1'b0, cfg_token_depth[c*16+:16], 16'h0000};
        end else begin
          logic [32:0] next;
          logic [32:0] depth_level;
          depth_level = {1'b0, cfg_token_depth[c*16+:16], 16'h0000};
          next = level[c] + {17'h0, cfg_token_rate[c*16+:16]};
          if (ing_frame_end[c] && send) next = next - PKT_CHARGE;
          level[c] = next > depth_level ? depth_level : next;
        end
      end

      // Downlink
      if (tlm_tvalid && tlm_tready) begin
        if (tlm_tuser !== (collect.size() == 0)) begin
          fail($sformatf("tlm_tuser %b on packet word %0d", tlm_tuser, collect.size()));
        end
        collect.push_back(tlm_tdata);
        if (tlm_tlast) begin
          int chan;
          chan = collect.size() >= 3 ? int'(collect[2][7:0]) : -1;
          if (collect.size() != PKT_WORDS) begin
            fail($sformatf("packet of %0d words", collect.size()));
          end else if (chan < 0 || chan >= NUM_CHANNELS) begin
            fail($sformatf("packet with channel byte %0d", chan));
          end else if (!buffer_full[chan]) begin
            fail($sformatf("packet from channel %0d whose buffer is empty", chan));
          end else begin
            for (int w = 0; w < PKT_WORDS; w++) begin
              if (collect[w] !== buffer_words[chan][w]) begin
                fail($sformatf(
                     "channel %0d packet word %0d: %h, model %h",
                     chan,
                     w,
                     collect[w],
                     buffer_words[chan][w]
                     ));
              end
            end
            // Every buffer that waited at the previous release is served in turn
            if (last_served >= 0) begin
              for (int x = 0; x < NUM_CHANNELS; x++) begin
                if (waiting_at_release[x] && between(last_served, chan, x)) begin
                  fail($sformatf(
                       "round-robin: channel %0d served before waiting channel %0d", chan, x));
                end
              end
              if (waiting_at_release != '0) rr_checks++;
            end
            buffer_full[chan] = 1'b0;
            waiting_at_release = full_before;
            waiting_at_release[chan] = 1'b0;
            last_served = chan;
            packets_seen[chan]++;
            total_packets++;
          end
          collect.delete();
        end else if (collect.size() >= PKT_WORDS) begin
          fail("packet without tlast");
          collect.delete();
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  // Per mille rates of frame ends and records, per channel
  int end_rate[NUM_CHANNELS];
  int rec_rate[NUM_CHANNELS];
  int ahead_rate = 0;
  int ready_rate = 1000;
  bit traffic = 1'b0;
  bit draining = 1'b0;

  function automatic logic [REC_W-1:0] random_record();
    logic [REC_W-1:0] rec;
    for (int i = 0; i < REC_W; i += 32) begin
      logic [31:0] chunk = $urandom;
      for (int b = 0; b < 32 && i + b < REC_W; b++) rec[i+b] = chunk[b];
    end
    return rec;
  endfunction

  function automatic bit chance(input int per_mille);
    return $urandom_range(0, 999) < per_mille;
  endfunction

  always @(negedge clk) begin
    tlm_tready <= chance(ready_rate);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit free;
      free = !sco_rec_valid[c];
      ing_frame_end[c] <= 1'b0;
      if (rec_taken[c]) begin
        sco_rec_valid[c] <= 1'b0;
        rec_taken[c] = 1'b0;
        free = 1'b1;
      end
      if (!rst_n) begin
        sco_rec_valid[c] <= 1'b0;
      end else if (traffic) begin
        // A frame end only while the queue has room
        if (decisions[c].size() < DECISION_DEPTH && chance(end_rate[c])) begin
          ing_frame_end[c] <= 1'b1;
        end
        // A record for a queued decision, sometimes ahead of it
        if (free && (decisions[c].size() > 0 || !cfg_enable[c] || chance(
                ahead_rate
            )) && chance(
                rec_rate[c]
            )) begin
          sco_rec_valid[c] <= 1'b1;
          sco_rec[c*REC_W+:REC_W] <= random_record();
        end
      end else if (draining) begin
        // Pair every queued decision, and give a waiting record its decision
        if (free && decisions[c].size() > 0) begin
          sco_rec_valid[c] <= 1'b1;
          sco_rec[c*REC_W+:REC_W] <= random_record();
        end
        if (!free && decisions[c].size() == 0 && cfg_enable[c]) begin
          ing_frame_end[c] <= 1'b1;
        end
      end
    end
  end

  // Nothing is offered or taken in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (tlm_tvalid !== 1'b0) fail("tlm_tvalid high in reset");
      if (sco_rec_ready !== '0) fail("sco_rec_ready high in reset");
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_telemetry: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic set_channel(input int c, input bit enable, input logic [15:0] rate,
                             input logic [15:0] depth);
    cfg_enable[c] = enable;
    cfg_token_rate[c*16+:16] = rate;
    cfg_token_depth[c*16+:16] = depth;
  endtask

  // Stop traffic and wait until every decision is paired and every buffer sent
  task automatic drain(input string phase);
    int guard = 0;
    traffic = 1'b0;
    draining = 1'b1;
    ready_rate = 1000;
    forever begin
      bit busy = 1'b0;
      @(negedge clk);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (decisions[c].size() != 0 || buffer_full[c] || sco_rec_valid[c]) busy = 1'b1;
      end
      if (!busy && collect.size() == 0) break;
      guard++;
      if (guard > 20000) begin
        fail($sformatf("%s: drain did not finish", phase));
        break;
      end
    end
    draining = 1'b0;
    repeat (4) @(negedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (got_sent[c] != exp_sent[c] || got_token[c] != exp_token[c] || got_bp[c] != exp_bp[c] ||
          got_frames[c] != exp_frames[c] || got_aborted[c] != exp_aborted[c]) begin
        fail($sformatf(
             "%s: channel %0d events sent/token/bp/frames %0d/%0d/%0d/%0d, model %0d/%0d/%0d/%0d",
             phase,
             c,
             got_sent[c],
             got_token[c],
             got_bp[c],
             got_frames[c],
             exp_sent[c],
             exp_token[c],
             exp_bp[c],
             exp_frames[c]
             ));
      end
      if (packets_seen[c] != exp_sent[c]) begin
        fail($sformatf(
             "%s: channel %0d %0d packets on the downlink, %0d built",
             phase,
             c,
             packets_seen[c],
             exp_sent[c]
             ));
      end
    end
    $display("tb_telemetry: %s done at cycle %0d: packets %p token drops %p bp drops %p", phase,
             cycles, exp_sent, exp_token, exp_bp);
  endtask

  task automatic run(input int n);
    traffic = 1'b1;
    repeat (n) @(negedge clk);
  endtask

  task automatic clear_counts();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      exp_sent[c] = 0;
      exp_token[c] = 0;
      exp_bp[c] = 0;
      exp_frames[c] = 0;
      exp_aborted[c] = 0;
      got_aborted[c] = 0;
      got_sent[c] = 0;
      got_token[c] = 0;
      got_bp[c] = 0;
      got_frames[c] = 0;
      packets_seen[c] = 0;
    end
  endtask

  initial begin
    int seed;
    seed = DEFAULT_SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    clear_counts();

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cfg_apid[c*APID_W+:APID_W] = 11'h100 + 11'(c) * 11'h155;
      set_channel(c, 1'b0, 16'h0100, 16'd1024);
      end_rate[c] = 20;
      rec_rate[c] = 50;
    end

    // Enabled straight out of reset: the level starts from zero
    repeat (3) @(negedge clk);
    set_channel(0, 1'b1, 16'hFFFF, 16'd300);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);
    if (total_packets != 0) fail("packet without any record");

    // 1. Plenty of tokens, downlink always ready
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      set_channel(c, 1'b1, 16'h4000 + 16'(c) * 16'h1000, 16'd1024);
    end
    ready_rate = 1000;
    run(20000);
    drain("open downlink");

    // 2. Random rates, depths, degraded state and ready; token and backpressure drops
    for (int round = 0; round < 8; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        set_channel(c, 1'b1, 16'($urandom_range(16'h0200, 16'h3000)), 16'($urandom_range(90, 400)));
        end_rate[c] = $urandom_range(5, 60);
        rec_rate[c] = $urandom_range(20, 600);
        scb_degraded[c] = chance(300);
      end
      ahead_rate = $urandom_range(0, 100);
      ready_rate = $urandom_range(200, 1000);
      run(4000);
      // Settings change under traffic
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chance(500)) cfg_token_rate[c*16+:16] = 16'($urandom);
        if (chance(500)) cfg_token_depth[c*16+:16] = 16'($urandom_range(0, 600));
        if (chance(200)) cfg_apid[c*APID_W+:APID_W] = 11'($urandom);
      end
      run(4000);
    end
    drain("random traffic");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (exp_token[c] == 0) fail($sformatf("random traffic: no token drop on channel %0d", c));
      if (exp_bp[c] == 0) fail($sformatf("random traffic: no backpressure drop on channel %0d", c));
    end

    // 3. Downlink held off for several frames
    clear_counts();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      set_channel(c, 1'b1, 16'hFFFF, 16'd2000);
      end_rate[c] = 30;
      rec_rate[c] = 300;
    end
    ready_rate = 0;
    run(3000);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (exp_bp[c] < 5)
        fail($sformatf("held downlink: only %0d backpressure drops on channel %0d", exp_bp[c], c));
      if (packets_seen[c] != 0) fail("held downlink: a packet went out");
    end
    ready_rate = 300;
    run(3000);
    drain("held downlink");

    // 4. Disabled channels, and enables toggled under traffic
    clear_counts();
    set_channel(2, 1'b0, 16'hFFFF, 16'd2000);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      end_rate[c] = 40;
      rec_rate[c] = 200;
    end
    ready_rate = 700;
    for (int round = 0; round < 40; round++) begin
      run($urandom_range(50, 600));
      cfg_enable[1] = ~cfg_enable[1];
      if (chance(300)) cfg_enable[3] = ~cfg_enable[3];
    end
    cfg_enable[1] = 1'b1;
    cfg_enable[3] = 1'b1;
    drain("disabled channels");
    if (exp_frames[2] != 0 || packets_seen[2] != 0) fail("disabled channel 2 handled a record");
    cfg_enable[2] = 1'b1;

    // 5. Sequence count wrap and token drop saturation with real traffic
    clear_counts();
    set_channel(0, 1'b1, 16'hFFFF, 16'hFFFF);
    set_channel(1, 1'b1, 16'hFFFF, 16'd50);
    set_channel(2, 1'b0, 16'h0100, 16'd1024);
    set_channel(3, 1'b0, 16'h0100, 16'd1024);
    end_rate[0] = 100;
    rec_rate[0] = 1000;
    end_rate[1] = 500;
    rec_rate[1] = 1000;
    ahead_rate  = 0;
    ready_rate  = 1000;
    while (exp_sent[0] < 16400 || token_drops[1] != 16'hFFFF) run(10000);
    drain("sequence wrap");
    if (seq_wraps == 0) fail("sequence count did not wrap");
    if (token_drops[1] != 16'hFFFF) fail("token drops did not saturate");

    // 6. Counters near their ends: frame number, drop counters, sequence count again
    clear_counts();
    seq_wraps = 0;
    @(negedge clk);
    u_dut.g_chan[0].tlm_seq_r = 14'h3FF0;
    seq_count[0] = 14'h3FF0;
    u_dut.g_chan[1].tlm_frame_r = 32'hFFFF_FFF0;
    frame_count[1] = 32'hFFFF_FFF0;
    u_dut.g_chan[2].tlm_token_drops_r = 16'hFFF8;
    token_drops[2] = 16'hFFF8;
    u_dut.g_chan[3].tlm_bp_drops_r = 16'hFFF8;
    bp_drops[3] = 16'hFFF8;
    set_channel(0, 1'b1, 16'hFFFF, 16'd4000);
    set_channel(1, 1'b1, 16'hFFFF, 16'd4000);
    set_channel(2, 1'b1, 16'h0800, 16'd200);
    set_channel(3, 1'b1, 16'hFFFF, 16'd4000);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      end_rate[c] = 100;
      rec_rate[c] = 500;
    end
    end_rate[0] = 25;
    ready_rate  = 1000;
    run(4000);
    // Hold the downlink so channel 3 drops on backpressure
    ready_rate = 0;
    run(1500);
    ready_rate = 800;
    run(2000);
    drain("counter ends");
    if (seq_wraps == 0) fail("sequence count did not wrap");
    if (frame_wraps == 0) fail("frame number did not wrap");
    if (token_drops[2] != 16'hFFFF) fail($sformatf("token drops stopped at %h", token_drops[2]));
    if (bp_drops[3] != 16'hFFFF) fail($sformatf("backpressure drops stopped at %h", bp_drops[3]));

    // 7. Reset in the middle of a packet
    clear_counts();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      set_channel(c, 1'b1, 16'hFFFF, 16'd2000);
      end_rate[c] = 40;
      rec_rate[c] = 300;
    end
    ready_rate = 600;
    run(2000);
    wait (tlm_tvalid && collect.size() > 5);
    #3;
    traffic = 1'b0;
    rst_n   = 1'b0;
    #1;
    if (tlm_tvalid !== 1'b0) fail("tlm_tvalid high right after reset assertion");
    if (sco_rec_ready !== '0) fail("sco_rec_ready high right after reset assertion");
    sco_rec_valid = '0;
    ing_frame_end = '0;
    clear_counts();
    repeat (3) @(negedge clk);
    // Access in the first cycle after reset
    #1;
    rst_n = 1'b1;
    ing_frame_end[0] = 1'b1;
    sco_rec_valid[0] = 1'b1;
    sco_rec[0+:REC_W] = random_record();
    @(negedge clk);
    run(5000);
    drain("reset mid-packet");
    if (exp_frames[0] == 0) fail("no record after reset");

    repeat (10) @(negedge clk);
    $display("tb_telemetry: %0d cycles, %0d packets, %0d round-robin checks, %0d sequence wraps",
             cycles, total_packets, rr_checks, seq_wraps);
    if (errors == 0) begin
      $display("PASS tb_telemetry");
      $finish;
    end else begin
      $display("FAIL tb_telemetry: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule

`default_nettype wire
