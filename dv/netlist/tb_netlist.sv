// Top-level test of the synthesized netlist, from X, with expected values from the reference model
`timescale 1ns / 1ps

`ifndef MLG_CHANNELS
`define MLG_CHANNELS 4
`endif

// One copy bit of channel 0's weight seed register, as synthesis names it
`ifdef MLG_NETLIST_WRAPPED
`define MLG_UPSET_NET dut.\u_core.u_host.g_channel[0].u_encregs.u_weight_seed.u_copy1 .copy_q[5]
`else
`define MLG_UPSET_NET dut.\u_host.g_channel[0].u_encregs.u_weight_seed.u_copy1 .copy_q[5]
`endif

module tb;

  localparam NUM_CHANNELS = `MLG_CHANNELS;
  localparam real CLK_PERIOD = 1000.0 / 96.0;
  localparam real WRCK_PERIOD = 40.0;
  localparam int RESET_CYCLES = 10;
  // The core leaves reset at the second rising edge after rst_n rises and
  // raises pix_tready one cycle later.
  localparam int READY_EDGE = 3;
  localparam int UPSET_BIT = 5;
  localparam int PACKET_WORDS = 26;
  localparam int APB_TIMEOUT = 20;
  localparam int INIT_TIMEOUT = 20000;
  localparam int PACKET_TIMEOUT = 20000;
  localparam int PIXEL_TIMEOUT = 20000;
  localparam int AXI_TIMEOUT = 2000;
  localparam logic [3:0] AXI_WRITE_ID = 4'h3;
  localparam logic [3:0] AXI_READ_ID = 4'h5;
  localparam longint MAX_CYCLES = 200000;

  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_WAIT_INIT = 3;
  localparam int OP_FRAME = 4;
  localparam int OP_PACKETS = 5;
  localparam int OP_UPSET = 6;
  localparam int OP_IDLE = 7;
  localparam int OP_END = 8;
  localparam int OP_WAIT_PIXELS = 9;
  localparam int OP_PACKET_BASE = 10;
  localparam int OP_AXI_WRITE_BEAT = 11;
  localparam int OP_AXI_WRITE = 12;
  localparam int OP_AXI_READ_BEAT = 13;
  localparam int OP_AXI_READ = 14;

  // Ports
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [16*NUM_CHANNELS-1:0] pix_tdata = '0;
  logic [ 2*NUM_CHANNELS-1:0] pix_tuser = '0;
  logic [   NUM_CHANNELS-1:0] pix_tlast = '0;
  logic [   NUM_CHANNELS-1:0] pix_tvalid = '0;
  wire  [   NUM_CHANNELS-1:0] pix_tready;
  wire  [               31:0] tlm_tdata;
  wire                        tlm_tlast;
  wire                        tlm_tuser;
  wire                        tlm_tvalid;
  logic                       tlm_tready = 1'b1;
  logic [               11:0] apb_paddr = '0;
  logic                       apb_psel = 1'b0;
  logic                       apb_penable = 1'b0;
  logic                       apb_pwrite = 1'b0;
  logic [               31:0] apb_pwdata = '0;
  logic [                3:0] apb_pstrb = '0;
  logic [                2:0] apb_pprot = '0;
  wire  [               31:0] apb_prdata;
  wire                        apb_pready;
  wire                        apb_pslverr;
  logic [                3:0] axi_awid = '0;
  logic [               17:0] axi_awaddr = '0;
  logic [                7:0] axi_awlen = '0;
  logic [                2:0] axi_awsize = '0;
  logic [                1:0] axi_awburst = '0;
  logic                       axi_awvalid = 1'b0;
  wire                        axi_awready;
  logic [               63:0] axi_wdata = '0;
  logic [                7:0] axi_wstrb = '0;
  logic                       axi_wlast = 1'b0;
  logic                       axi_wvalid = 1'b0;
  wire                        axi_wready;
  wire  [                3:0] axi_bid;
  wire  [                1:0] axi_bresp;
  wire                        axi_bvalid;
  logic                       axi_bready = 1'b1;
  logic [                3:0] axi_arid = '0;
  logic [               17:0] axi_araddr = '0;
  logic [                7:0] axi_arlen = '0;
  logic [                2:0] axi_arsize = '0;
  logic [                1:0] axi_arburst = '0;
  logic                       axi_arvalid = 1'b0;
  wire                        axi_arready;
  wire  [                3:0] axi_rid;
  wire  [               63:0] axi_rdata;
  wire  [                1:0] axi_rresp;
  wire                        axi_rlast;
  wire                        axi_rvalid;
  logic                       axi_rready = 1'b1;
  wire                        irq_error;
  wire                        irq_event;

  always #(CLK_PERIOD / 2) clk = ~clk;

`ifdef MLG_NETLIST_WRAPPED
  // Wrapper held in WS_BYPASS
  logic wrck = 1'b0;
  logic wrstn = 1'b0;
  wire  wso;

  always #(WRCK_PERIOD / 2) wrck = ~wrck;

  mlg_top dut (
      .*,
      .wsi      (1'b0),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr  (1'b0),
      .updatewr (1'b0)
  );
`else
  mlg_core dut (.*);
`endif

  // Script and expected values
  logic [31:0] script[];
  logic [31:0] pixels[];
  logic [31:0] packets[];
  string script_file;
  string pixel_file;
  string packet_file;

  int errors = 0;
  longint cycle = 0;
  longint reset_edges = -1;
  int words_seen = 0;
  int packets_expected = 0;
  int packet_base[NUM_CHANNELS];
  int packet_count[NUM_CHANNELS];
  int packets_seen[NUM_CHANNELS];
  int steps = 0;
  int reads = 0;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, reason);
  endfunction

  // Control outputs, checked at every falling edge from the second cycle of
  // reset: never X, low in reset, and pix_tready high from the bound on.
  wire [NUM_CHANNELS+11:0] control = {
    pix_tready,
    tlm_tvalid,
    tlm_tlast,
    tlm_tuser,
    apb_pready,
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_arready,
    axi_rvalid,
    axi_rlast,
    irq_error,
    irq_event
  };
  wire [NUM_CHANNELS+11:0] handshakes = {
    pix_tready,
    tlm_tvalid,
    apb_pready,
    axi_awready,
    axi_wready,
    axi_bvalid,
    axi_arready,
    axi_rvalid,
    irq_error,
    irq_event,
    axi_rlast,
    tlm_tlast,
    tlm_tuser
  };
  int x_reports = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      if ($isunknown(control)) begin
        x_reports++;
        if (x_reports <= 5)
          fail($sformatf(
               "control output unknown: pix_tready %b tlm_tvalid %b tlm_tlast %b tlm_tuser %b apb_pready %b axi_awready %b axi_wready %b axi_bvalid %b axi_arready %b axi_rvalid %b axi_rlast %b irq_error %b irq_event %b",
               pix_tready,
               tlm_tvalid,
               tlm_tlast,
               tlm_tuser,
               apb_pready,
               axi_awready,
               axi_wready,
               axi_bvalid,
               axi_arready,
               axi_rvalid,
               axi_rlast,
               irq_error,
               irq_event
               ));
      end
      if (!rst_n && handshakes[NUM_CHANNELS+11:3] !== '0)
        fail("valid, ready or interrupt high in reset");
      if (rst_n && reset_edges >= READY_EDGE && pix_tready !== {NUM_CHANNELS{1'b1}})
        fail($sformatf("pix_tready %b at rising edge %0d after reset", pix_tready, reset_edges));
    end
    if (cycle >= MAX_CYCLES) begin
      fail("cycle limit reached");
      $display("FAIL tb_netlist: cycle limit");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_edges >= 0) reset_edges <= reset_edges + 1;
  end

  // Downlink monitor. A packet is placed by its channel byte once it is
  // complete, because the downlink serves the channels round-robin.
  logic [31:0] packet_words[PACKET_WORDS];
  int packet_fill = 0;

  task automatic check_packet();
    int channel;
    int index;
    channel = packet_words[2][7:0];
    if (channel >= NUM_CHANNELS) begin
      fail($sformatf("packet names channel %0d", channel));
      return;
    end
    index = packets_seen[channel];
    packets_seen[channel]++;
    if (index >= packet_count[channel]) begin
      fail($sformatf(
           "channel %0d packet %0d beyond the model's %0d", channel, index, packet_count[channel]));
      return;
    end
    for (int w = 0; w < PACKET_WORDS; w++) begin
      if (packet_words[w] !== packets[packet_base[channel]+PACKET_WORDS*index+w])
        fail($sformatf(
             "channel %0d packet %0d word %0d is %08x, model %08x",
             channel,
             index,
             w,
             packet_words[w],
             packets[packet_base[channel]+PACKET_WORDS*index+w]
             ));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && tlm_tvalid === 1'b1 && tlm_tready) begin
      packet_words[packet_fill] = tlm_tdata;
      if (tlm_tlast !== (packet_fill == PACKET_WORDS - 1))
        fail($sformatf("tlm_tlast %b at packet word %0d", tlm_tlast, packet_fill));
      if (tlm_tuser !== (packet_fill == 0))
        fail($sformatf("tlm_tuser %b at packet word %0d", tlm_tuser, packet_fill));
      words_seen++;
      packet_fill++;
      if (packet_fill == PACKET_WORDS) begin
        check_packet();
        packet_fill = 0;
      end
    end
  end

  // APB master, driven at falling edges
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    int waited;
    @(negedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    @(negedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    // Response sampled inside the access phase, settled after the inputs
    // changed, because it is only valid up to the edge that completes the
    // transfer
    #1;
    while (apb_pready !== 1'b1) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > APB_TIMEOUT) begin
        fail($sformatf("APB access to %03x not answered", addr));
        break;
      end
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // Pixel lanes. A beat is taken at the rising edge after it is presented if
  // pix_tready was high, which is sampled once this lane's inputs settle.
  int lane_first[NUM_CHANNELS][$];
  int lane_count[NUM_CHANNELS][$];
  int lane_next[NUM_CHANNELS];
  int lane_left[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] lane_ready;

  for (genvar lane = 0; lane < NUM_CHANNELS; lane++) begin : g_lane
    initial begin
      lane_left[lane]  = 0;
      lane_ready[lane] = 1'b0;
    end

    always @(negedge clk) begin
      if (pix_tvalid[lane] && lane_ready[lane]) begin
        lane_next[lane]++;
        lane_left[lane]--;
      end
      if (lane_left[lane] == 0 && lane_first[lane].size() != 0) begin
        lane_next[lane] = lane_first[lane].pop_front();
        lane_left[lane] = lane_count[lane].pop_front();
      end
      if (lane_left[lane] != 0) begin
        pix_tdata[16*lane+:16] <= pixels[lane_next[lane]][15:0];
        pix_tlast[lane] <= pixels[lane_next[lane]][16];
        pix_tuser[2*lane+1] <= pixels[lane_next[lane]][17];
        pix_tuser[2*lane] <= pixels[lane_next[lane]][18];
        pix_tvalid[lane] <= 1'b1;
      end else begin
        pix_tvalid[lane] <= 1'b0;
      end
      #0.1 lane_ready[lane] = pix_tready[lane] === 1'b1;
    end
  end

  function automatic bit lanes_idle();
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      if (lane_left[lane] != 0 || lane_first[lane].size() != 0 || pix_tvalid[lane]) return 0;
    end
    return 1;
  endfunction

  task automatic wait_pixels();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!lanes_idle() && waited < PIXEL_TIMEOUT);
    if (!lanes_idle()) fail("pixel lanes did not finish");
  endtask

  task automatic wait_packets(input int channel, input int count);
    int waited = 0;
    if (packets_seen[channel] > count)
      fail($sformatf(
           "%0d packets seen on channel %0d, model expects %0d",
           packets_seen[channel],
           channel,
           count
           ));
    while (packets_seen[channel] < count && waited < PACKET_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (packets_seen[channel] != count)
      fail($sformatf(
           "%0d packets seen on channel %0d, model expects %0d",
           packets_seen[channel],
           channel,
           count
           ));
    packets_expected += count;
  endtask

  // AXI master. Every response and read beat is taken at once, and a valid
  // is held until its ready, sampled once the inputs have settled.
  logic [63:0] axi_write_beats[256];
  logic [63:0] axi_read_beats[256];
  logic [5:0] b_queue[$];
  logic [71:0] r_queue[$];
  int axi_bursts = 0;

  always @(negedge clk) begin
    if (rst_n && axi_bvalid === 1'b1 && axi_bready) b_queue.push_back({axi_bid, axi_bresp});
    if (rst_n && axi_rvalid === 1'b1 && axi_rready)
      r_queue.push_back({axi_rid, axi_rresp, axi_rlast, axi_rdata});
  end

  task automatic wait_aw_ready(output bit accepted);
    int waited = 0;
    do begin
      #0.1 accepted = axi_awready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!accepted && waited < AXI_TIMEOUT);
  endtask

  task automatic wait_w_ready(output bit accepted);
    int waited = 0;
    do begin
      #0.1 accepted = axi_wready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!accepted && waited < AXI_TIMEOUT);
  endtask

  task automatic wait_ar_ready(output bit accepted);
    int waited = 0;
    do begin
      #0.1 accepted = axi_arready === 1'b1;
      @(negedge clk);
      waited++;
    end while (!accepted && waited < AXI_TIMEOUT);
  endtask

  task automatic axi_write_burst(input logic [31:0] addr, input int len, input logic [1:0] resp);
    bit accepted;
    int waited;
    logic [5:0] answer;
    axi_bursts++;
    @(negedge clk);
    axi_awid <= AXI_WRITE_ID;
    axi_awaddr <= addr[17:0];
    axi_awlen <= len[7:0];
    axi_awsize <= 3'd3;
    axi_awburst <= 2'd1;
    axi_awvalid <= 1'b1;
    wait_aw_ready(accepted);
    axi_awvalid <= 1'b0;
    if (!accepted) begin
      fail($sformatf("write burst to %05x: address not accepted", addr));
      return;
    end
    for (int beat = 0; beat <= len; beat++) begin
      axi_wdata  <= axi_write_beats[beat];
      axi_wstrb  <= 8'hFF;
      axi_wlast  <= (beat == len);
      axi_wvalid <= 1'b1;
      wait_w_ready(accepted);
      if (!accepted) begin
        fail($sformatf("write burst to %05x: beat %0d not accepted", addr, beat));
        break;
      end
    end
    axi_wvalid <= 1'b0;
    axi_wlast  <= 1'b0;
    waited = 0;
    while (b_queue.size() == 0 && waited < AXI_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (b_queue.size() == 0) begin
      fail($sformatf("write burst to %05x: no response", addr));
      return;
    end
    answer = b_queue.pop_front();
    if (answer !== {AXI_WRITE_ID, resp})
      fail($sformatf(
           "write burst to %05x: BID and BRESP %h, model %h", addr, answer, {AXI_WRITE_ID, resp}));
  endtask

  task automatic axi_read_burst(input logic [31:0] addr, input int len, input logic [1:0] resp);
    bit accepted;
    int waited;
    logic [71:0] beat_seen;
    axi_bursts++;
    @(negedge clk);
    axi_arid <= AXI_READ_ID;
    axi_araddr <= addr[17:0];
    axi_arlen <= len[7:0];
    axi_arsize <= 3'd3;
    axi_arburst <= 2'd1;
    axi_arvalid <= 1'b1;
    wait_ar_ready(accepted);
    axi_arvalid <= 1'b0;
    if (!accepted) begin
      fail($sformatf("read burst from %05x: address not accepted", addr));
      return;
    end
    for (int beat = 0; beat <= len; beat++) begin
      waited = 0;
      while (r_queue.size() == 0 && waited < AXI_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      if (r_queue.size() == 0) begin
        fail($sformatf("read burst from %05x: beat %0d missing", addr, beat));
        return;
      end
      beat_seen = r_queue.pop_front();
      if (beat_seen !== {AXI_READ_ID, resp, beat == len, axi_read_beats[beat]})
        fail($sformatf(
             "read burst from %05x beat %0d: RID, RRESP, RLAST and RDATA %h, model %h",
             addr,
             beat,
             beat_seen,
             {
               AXI_READ_ID, resp, beat == len, axi_read_beats[beat]
             }
             ));
    end
  endtask

  // One edge of a wrong value in one copy, as an upset would give
  logic upset_value;

  task automatic upset(input int bit_index);
    if (bit_index != UPSET_BIT)
      fail($sformatf("script upsets bit %0d, the testbench bit %0d", bit_index, UPSET_BIT));
    @(negedge clk);
    upset_value = `MLG_UPSET_NET;
    if ($isunknown(upset_value)) fail("upset copy bit is unknown");
    force `MLG_UPSET_NET = ~upset_value;
    @(negedge clk);
    release `MLG_UPSET_NET;
    @(negedge clk);
    if (`MLG_UPSET_NET !== upset_value) fail("upset copy was not refreshed from the vote");
  endtask

  initial begin
    logic [31:0] rdata;
    logic slverr;
    int pc;
    int waited;
    bit done;

    if (!$value$plusargs(
            "script=%s", script_file
        ) || !$value$plusargs(
            "pixels=%s", pixel_file
        ) || !$value$plusargs(
            "packets=%s", packet_file
        )) begin
      $display("FAIL tb_netlist: +script=, +pixels= and +packets= are needed");
      $finish;
    end
    script  = new[4096];
    pixels  = new[65536];
    packets = new[4096];
    $readmemh(script_file, script);
    $readmemh(pixel_file, pixels);
    $readmemh(packet_file, packets);
    for (int i = 0; i < packets.size(); i++) begin
      if ($isunknown(packets[i])) begin
        packets = new[i] (packets);
        break;
      end
    end

    // Reset from X with known inputs
`ifdef MLG_NETLIST_WRAPPED
    repeat (2) @(negedge wrck);
    wrstn = 1'b1;
`endif
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    reset_edges = 0;

    pc = 0;
    done = 0;
    while (!done) begin
      if ($isunknown(script[pc])) begin
        fail($sformatf("script ends without an end step at %0d", pc));
        break;
      end
      steps++;
      case (script[pc])
        OP_WRITE: begin
          apb_access(1'b1, script[pc+1][11:0], script[pc+2], rdata, slverr);
          if (slverr !== 1'b0)
            fail($sformatf("write of %08x to %03x refused", script[pc+2], script[pc+1]));
        end
        OP_READ: begin
          apb_access(1'b0, script[pc+1][11:0], '0, rdata, slverr);
          reads++;
          if (((rdata ^ script[pc+2]) & script[pc+3]) !== '0)
            fail($sformatf(
                 "read of %03x gave %08x, model %08x (mask %08x)",
                 script[pc+1],
                 rdata,
                 script[pc+2],
                 script[pc+3]
                 ));
        end
        OP_WAIT_INIT: begin
          waited = 0;
          do begin
            apb_access(1'b0, script[pc+1][11:0], '0, rdata, slverr);
            waited += 3;
          end while (rdata[0] !== 1'b1 && waited < INIT_TIMEOUT);
          if (rdata[0] !== 1'b1) fail("initial clear did not finish");
        end
        OP_FRAME: begin
          lane_first[script[pc+3]].push_back(script[pc+1]);
          lane_count[script[pc+3]].push_back(script[pc+2]);
        end
        OP_WAIT_PIXELS: wait_pixels();
        OP_PACKET_BASE: begin
          packet_base[script[pc+1]]  = script[pc+2];
          packet_count[script[pc+1]] = script[pc+3];
        end
        OP_PACKETS: wait_packets(script[pc+1], script[pc+2]);
        OP_AXI_WRITE_BEAT: axi_write_beats[script[pc+1][7:0]] = {script[pc+3], script[pc+2]};
        OP_AXI_WRITE: axi_write_burst(script[pc+1], script[pc+2], script[pc+3][1:0]);
        OP_AXI_READ_BEAT: axi_read_beats[script[pc+1][7:0]] = {script[pc+3], script[pc+2]};
        OP_AXI_READ: axi_read_burst(script[pc+1], script[pc+2], script[pc+3][1:0]);
        OP_UPSET: upset(script[pc+1]);
        OP_IDLE: repeat (script[pc+2]) @(negedge clk);
        OP_END: done = 1;
        default: begin
          fail($sformatf("unknown script step %0d", script[pc]));
          done = 1;
        end
      endcase
      pc += 4;
    end

    repeat (50) @(negedge clk);
    if (words_seen != packets.size())
      fail($sformatf("%0d downlink words, model %0d", words_seen, packets.size()));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (packets_seen[channel] != packet_count[channel])
        fail($sformatf(
             "channel %0d sent %0d packets, model %0d",
             channel,
             packets_seen[channel],
             packet_count[channel]
             ));
    end
    if (packets_expected == 0) fail("the script expects no packet");
    if (reads == 0) fail("the script reads no register");
    if (b_queue.size() != 0 || r_queue.size() != 0)
      fail($sformatf(
           "%0d write responses and %0d read beats nobody asked for", b_queue.size(), r_queue.size()
           ));

    $display(
        "tb_netlist: %0d channels, %0d steps, %0d register reads, %0d packets, %0d AXI bursts, %0d cycles, %0d errors",
        NUM_CHANNELS, steps, reads, packets_expected, axi_bursts, cycle, errors);
    if (errors == 0) $display("PASS tb_netlist");
    else $display("FAIL tb_netlist: %0d errors", errors);
    $finish;
  end

endmodule
