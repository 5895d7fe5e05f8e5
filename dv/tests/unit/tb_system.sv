// System test: the detector's downlink and the compressor's packets through the router
`timescale 1ns / 1ps

class tb_packet;
  bit [31:0] words[$];
  int source;
endclass

module tb;

  localparam IN = 4;
  localparam OUT = 2;
  localparam real CLK_HALF = 5.208;
  localparam WATCHDOG_CYCLES = 600000;
  localparam QUIET_CYCLES = 1500;

  localparam FRAMES = 20;
  localparam TILES = 60;
  localparam OWN_ROUNDS = 6;
  localparam MIN_DETECTOR_PACKETS = 8;
  localparam MIN_COMPRESSOR_PACKETS = 30;

  localparam [10:0] DETECTOR_APID = 11'h0A5;
  localparam [10:0] COMPRESSOR_APID = 11'h340;

  // APB buses
  localparam BUS_DETECTOR = 0;
  localparam BUS_COMPRESSOR = 1;
  localparam BUS_ROUTER = 2;

  // Router registers
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_IN_ENABLE = 12'h004;
  localparam [11:0] R_OUT_ENABLE = 12'h008;
  localparam [11:0] R_STATUS = 12'h00C;
  localparam [11:0] R_MAX_WORDS = 12'h010;
  localparam [11:0] R_DEFAULT_ROUTE = 12'h028;
  localparam [11:0] R_IRQ_ERR_STATUS = 12'h030;
  localparam [11:0] R_CORRECTED = 12'h060;
  localparam [11:0] R_UNCORRECTABLE = 12'h064;
  localparam [11:0] R_ROUTE = 12'h100;
  localparam [11:0] R_INPUT_COUNTERS = 12'h200;
  localparam [11:0] R_OUTPUT_COUNTERS = 12'h300;

  // Drop kinds in the order of the router's DROP counters
  localparam K_NO_START = 0;
  localparam K_CUT = 1;
  localparam K_VERSION = 2;
  localparam K_LENGTH = 3;
  localparam K_EARLY_LAST = 4;
  localparam K_MISSING_LAST = 5;
  localparam K_DISABLED = 6;
  localparam K_IDLE = 7;
  localparam K_UNROUTED = 8;
  localparam K_UNPERMITTED = 9;
  localparam DROP_KINDS = 10;

  localparam string DROP_NAME[DROP_KINDS] = '{
      "NO_START",
      "CUT",
      "VERSION",
      "LENGTH",
      "EARLY_LAST",
      "MISSING_LAST",
      "DISABLED",
      "IDLE",
      "UNROUTED",
      "UNPERMITTED"
  };

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg wrstn = 1'b1;

  always #(CLK_HALF) clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 40) $display("tb_system: cycle %0d: %s", cycle, reason);
  endfunction

  // APB buses of the three blocks
  reg [11:0] apb_paddr[3];
  reg apb_psel[3];
  reg apb_penable[3];
  reg apb_pwrite[3];
  reg [31:0] apb_pwdata[3];
  wire [31:0] apb_prdata[3];
  wire apb_pready[3];
  wire apb_pslverr[3];
  wire irq_error[3];
  wire irq_event[3];
  wire wso[3];

  initial begin
    for (int b = 0; b < 3; b++) begin
      apb_paddr[b] = '0;
      apb_psel[b] = 1'b0;
      apb_penable[b] = 1'b0;
      apb_pwrite[b] = 1'b0;
      apb_pwdata[b] = '0;
    end
  end

  // Detector
  reg [15:0] pix_tdata = '0;
  reg [1:0] pix_tuser = '0;
  reg pix_tlast = 1'b0;
  reg pix_tvalid = 1'b0;
  wire pix_tready;
  wire [31:0] tlm_tdata;
  wire tlm_tlast;
  wire tlm_tuser;
  wire tlm_tvalid;
  wire tlm_tready;

  // Compressor
  reg [31:0] til_tdata = '0;
  reg til_tuser = 1'b0;
  reg til_tlast = 1'b0;
  reg til_tvalid = 1'b0;
  wire til_tready;
  wire [31:0] pkt_tdata;
  wire pkt_tuser;
  wire pkt_tlast;
  wire pkt_tvalid;
  wire pkt_tready;

  // Router inputs 2 and 3 from the testbench
  reg [31:0] own_tdata[IN];
  reg own_tuser[IN];
  reg own_tlast[IN];
  reg own_tvalid[IN];

  initial begin
    for (int i = 0; i < IN; i++) begin
      own_tdata[i]  = '0;
      own_tuser[i]  = 1'b0;
      own_tlast[i]  = 1'b0;
      own_tvalid[i] = 1'b0;
    end
  end

  wire [32*IN-1:0] rin_tdata = {own_tdata[3], own_tdata[2], pkt_tdata, tlm_tdata};
  wire [IN-1:0] rin_tuser = {own_tuser[3], own_tuser[2], pkt_tuser, tlm_tuser};
  wire [IN-1:0] rin_tlast = {own_tlast[3], own_tlast[2], pkt_tlast, tlm_tlast};
  wire [IN-1:0] rin_tvalid = {own_tvalid[3], own_tvalid[2], pkt_tvalid, tlm_tvalid};
  wire [IN-1:0] rin_tready;
  wire [32*OUT-1:0] rout_tdata;
  wire [2*OUT-1:0] rout_tuser;
  wire [OUT-1:0] rout_tlast;
  wire [OUT-1:0] rout_tvalid;
  reg [OUT-1:0] rout_tready = '0;

  assign tlm_tready = rin_tready[0];
  assign pkt_tready = rin_tready[1];

  mlg_top #(
      .NUM_CHANNELS(1),
      .BANK_DEPTH  (1024)
  ) detector (
      .clk(clk),
      .rst_n(rst_n),
      .pix_tdata(pix_tdata),
      .pix_tuser(pix_tuser),
      .pix_tlast(pix_tlast),
      .pix_tvalid(pix_tvalid),
      .pix_tready(pix_tready),
      .tlm_tdata(tlm_tdata),
      .tlm_tlast(tlm_tlast),
      .tlm_tuser(tlm_tuser),
      .tlm_tvalid(tlm_tvalid),
      .tlm_tready(tlm_tready),
      .apb_paddr(apb_paddr[BUS_DETECTOR]),
      .apb_psel(apb_psel[BUS_DETECTOR]),
      .apb_penable(apb_penable[BUS_DETECTOR]),
      .apb_pwrite(apb_pwrite[BUS_DETECTOR]),
      .apb_pwdata(apb_pwdata[BUS_DETECTOR]),
      .apb_pstrb(4'hF),
      .apb_pprot(3'b000),
      .apb_prdata(apb_prdata[BUS_DETECTOR]),
      .apb_pready(apb_pready[BUS_DETECTOR]),
      .apb_pslverr(apb_pslverr[BUS_DETECTOR]),
      .axi_awid(4'd0),
      .axi_awaddr(18'd0),
      .axi_awlen(8'd0),
      .axi_awsize(3'd0),
      .axi_awburst(2'd0),
      .axi_awvalid(1'b0),
      .axi_awready(),
      .axi_wdata(64'd0),
      .axi_wstrb(8'd0),
      .axi_wlast(1'b0),
      .axi_wvalid(1'b0),
      .axi_wready(),
      .axi_bid(),
      .axi_bresp(),
      .axi_bvalid(),
      .axi_bready(1'b1),
      .axi_arid(4'd0),
      .axi_araddr(18'd0),
      .axi_arlen(8'd0),
      .axi_arsize(3'd0),
      .axi_arburst(2'd0),
      .axi_arvalid(1'b0),
      .axi_arready(),
      .axi_rid(),
      .axi_rdata(),
      .axi_rresp(),
      .axi_rlast(),
      .axi_rvalid(),
      .axi_rready(1'b1),
      .irq_error(irq_error[BUS_DETECTOR]),
      .irq_event(irq_event[BUS_DETECTOR]),
      .wrck(1'b0),
      .wrstn(wrstn),
      .wsi(1'b0),
      .wso(wso[BUS_DETECTOR]),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr(1'b0),
      .updatewr(1'b0)
  );

  mlg_cmp_top compressor (
      .clk(clk),
      .rst_n(rst_n),
      .til_tdata(til_tdata),
      .til_tuser(til_tuser),
      .til_tlast(til_tlast),
      .til_tvalid(til_tvalid),
      .til_tready(til_tready),
      .pkt_tdata(pkt_tdata),
      .pkt_tuser(pkt_tuser),
      .pkt_tlast(pkt_tlast),
      .pkt_tvalid(pkt_tvalid),
      .pkt_tready(pkt_tready),
      .apb_paddr(apb_paddr[BUS_COMPRESSOR]),
      .apb_psel(apb_psel[BUS_COMPRESSOR]),
      .apb_penable(apb_penable[BUS_COMPRESSOR]),
      .apb_pwrite(apb_pwrite[BUS_COMPRESSOR]),
      .apb_pwdata(apb_pwdata[BUS_COMPRESSOR]),
      .apb_pstrb(4'hF),
      .apb_pprot(3'b000),
      .apb_prdata(apb_prdata[BUS_COMPRESSOR]),
      .apb_pready(apb_pready[BUS_COMPRESSOR]),
      .apb_pslverr(apb_pslverr[BUS_COMPRESSOR]),
      .irq_error(irq_error[BUS_COMPRESSOR]),
      .irq_event(irq_event[BUS_COMPRESSOR]),
      .wrck(1'b0),
      .wrstn(wrstn),
      .wsi(1'b0),
      .wso(wso[BUS_COMPRESSOR]),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr(1'b0),
      .updatewr(1'b0)
  );

  mlg_rtr_top #(
      .RTR_INPUTS(IN),
      .RTR_OUTPUTS(OUT),
      .RTR_RING_ADDR_W(9)
  ) router (
      .clk(clk),
      .rst_n(rst_n),
      .rin_tdata(rin_tdata),
      .rin_tuser(rin_tuser),
      .rin_tlast(rin_tlast),
      .rin_tvalid(rin_tvalid),
      .rin_tready(rin_tready),
      .rout_tdata(rout_tdata),
      .rout_tuser(rout_tuser),
      .rout_tlast(rout_tlast),
      .rout_tvalid(rout_tvalid),
      .rout_tready(rout_tready),
      .apb_paddr(apb_paddr[BUS_ROUTER]),
      .apb_psel(apb_psel[BUS_ROUTER]),
      .apb_penable(apb_penable[BUS_ROUTER]),
      .apb_pwrite(apb_pwrite[BUS_ROUTER]),
      .apb_pwdata(apb_pwdata[BUS_ROUTER]),
      .apb_pstrb(4'hF),
      .apb_pprot(3'b000),
      .apb_prdata(apb_prdata[BUS_ROUTER]),
      .apb_pready(apb_pready[BUS_ROUTER]),
      .apb_pslverr(apb_pslverr[BUS_ROUTER]),
      .irq_error(irq_error[BUS_ROUTER]),
      .irq_event(irq_event[BUS_ROUTER]),
      .wrck(1'b0),
      .wrstn(wrstn),
      .wsi(1'b0),
      .wso(wso[BUS_ROUTER]),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr(1'b0),
      .updatewr(1'b0)
  );

  // APB access
  //
  // Every driver in this testbench changes its signals just after a falling
  // edge and looks at the handshake 1 ns later, so that a ready that depends
  // on the driven values has settled.

  task automatic apb_access(input int bus, input bit write, input [11:0] addr, input [31:0] wdata,
                            output [31:0] rdata, output bit refused);
    int waited = 0;
    @(negedge clk);
    apb_psel[bus] = 1'b1;
    apb_penable[bus] = 1'b0;
    apb_pwrite[bus] = write;
    apb_paddr[bus] = addr;
    apb_pwdata[bus] = wdata;
    @(negedge clk);
    apb_penable[bus] = 1'b1;
    #1;
    while (!apb_pready[bus]) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 64) begin
        fail($sformatf("APB access to 0x%03x on bus %0d never completed", addr, bus));
        break;
      end
    end
    rdata   = apb_prdata[bus];
    refused = apb_pslverr[bus];
    @(negedge clk);
    apb_psel[bus] = 1'b0;
    apb_penable[bus] = 1'b0;
  endtask

  task automatic write_ok(input int bus, input [11:0] addr, input [31:0] data);
    bit [31:0] unused;
    bit refused;
    apb_access(bus, 1'b1, addr, data, unused, refused);
    if (refused) fail($sformatf("write of 0x%08x to 0x%03x on bus %0d refused", data, addr, bus));
  endtask

  task automatic read_reg(input int bus, input [11:0] addr, output [31:0] data);
    bit refused;
    apb_access(bus, 1'b0, addr, '0, data, refused);
  endtask

  task automatic read_expect(input int bus, input [11:0] addr, input [31:0] expected,
                             input string name);
    bit [31:0] data;
    read_reg(bus, addr, data);
    if (data !== expected)
      fail($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, addr, data, expected));
  endtask

  // Route table
  typedef struct {
    bit valid;
    bit [10:0] apid;
    bit [10:0] mask;
    bit [3:0] inputs;
    bit [1:0] dest;
  } route_entry;

  route_entry routes[16];
  bit [7:0] default_route;
  int max_words[IN];

  initial begin
    for (int n = 0; n < 16; n++) routes[n] = '{1'b0, 11'd0, 11'd0, 4'd0, 2'd0};
    routes[0] = '{1'b1, DETECTOR_APID, 11'h7FF, 4'b0001, 2'b01};
    routes[1] = '{1'b1, COMPRESSOR_APID, 11'h7FC, 4'b0010, 2'b11};
    // A null route inside the range of entry 3, which must win because it is lower
    routes[2] = '{1'b1, 11'h2F0, 11'h7F0, 4'b1100, 2'b00};
    routes[3] = '{1'b1, 11'h200, 11'h700, 4'b1100, 2'b10};
    routes[4] = '{1'b1, 11'h400, 11'h7FF, 4'b0100, 2'b01};
    // Not valid, so its APIDs take the default route
    routes[5] = '{1'b0, 11'h440, 11'h7C0, 4'b1100, 2'b10};
    default_route = {2'b11, 2'b01, 2'b00, 2'b00};
    max_words = '{256, 256, 256, 40};
  end

  // Reference model of the router inputs, fed with the words as accepted

  localparam S_WAIT = 0;
  localparam S_IDLE = 1;
  localparam S_PACKET = 2;
  localparam S_DISCARD = 3;

  int in_state[IN];
  int in_index[IN];
  int in_length[IN];
  bit [1:0] in_dest[IN];
  bit [31:0] in_words[IN][$];
  bit in_routed[IN];
  int in_route_entry[IN];

  int model_drops[IN][DROP_KINDS];
  int model_packets[IN];
  int model_words[IN];
  int routed_packets[OUT][IN];
  int routed_words[OUT];
  int source_packets[IN];
  int source_words[IN];

  tb_packet expected[OUT][IN][$];

  initial begin
    for (int i = 0; i < IN; i++) begin
      in_state[i] = S_WAIT;
      in_index[i] = 0;
      in_length[i] = 0;
      model_packets[i] = 0;
      model_words[i] = 0;
      source_packets[i] = 0;
      source_words[i] = 0;
      for (int k = 0; k < DROP_KINDS; k++) model_drops[i][k] = 0;
      for (int o = 0; o < OUT; o++) routed_packets[o][i] = 0;
    end
    for (int o = 0; o < OUT; o++) routed_words[o] = 0;
  end

  function automatic void model_drop(input int i, input int kind, input bit last);
    model_drops[i][kind]++;
    in_state[i] = last ? S_IDLE : S_DISCARD;
  endfunction

  // Lowest matching valid entry, or -1
  function automatic int route_lookup(input bit [10:0] apid);
    for (int n = 0; n < 16; n++)
    if (routes[n].valid && (apid & routes[n].mask) == (routes[n].apid & routes[n].mask)) return n;
    return -1;
  endfunction

  function automatic void model_first_word(input int i, input bit [31:0] data, input bit last);
    in_words[i].delete();
    in_words[i].push_back(data);
    if (data[31:29] != 3'd0) model_drop(i, K_VERSION, last);
    else if (data[26:16] == 11'h7FF) model_drop(i, K_IDLE, last);
    else if (last) model_drop(i, K_EARLY_LAST, last);
    else begin
      in_state[i] = S_PACKET;
      in_index[i] = 1;
      in_route_entry[i] = route_lookup(data[26:16]);
    end
  endfunction

  function automatic void model_end(input int i);
    tb_packet packet;
    for (int o = 0; o < OUT; o++) begin
      if (!in_dest[i][o]) continue;
      packet = new();
      packet.words = in_words[i];
      packet.source = i;
      expected[o][i].push_back(packet);
      routed_packets[o][i]++;
      routed_words[o] += in_length[i];
    end
    model_packets[i]++;
    model_words[i] += in_length[i];
    in_state[i] = S_IDLE;
  endfunction

  function automatic void model_packet_word(input int i, input bit [31:0] data, input bit last);
    int length_field;
    int entry;
    in_words[i].push_back(data);
    if (in_index[i] == 1) begin
      length_field = int'(data[31:16]);
      if ((length_field + 7) % 4 != 0 || (length_field + 7) / 4 < 2 || (length_field + 7) / 4 > max_words[i]) begin
        model_drop(i, K_LENGTH, last);
        return;
      end
      in_length[i] = (length_field + 7) / 4;
      entry = in_route_entry[i];
      if (entry >= 0 && !routes[entry].inputs[i]) begin
        model_drop(i, K_UNPERMITTED, last);
        return;
      end
      in_dest[i] = entry >= 0 ? routes[entry].dest : default_route[2*i+:2];
      if (in_dest[i] == 2'b00) begin
        model_drop(i, K_UNROUTED, last);
        return;
      end
    end
    if (in_index[i] < in_length[i] - 1 && last) model_drop(i, K_EARLY_LAST, last);
    else if (in_index[i] == in_length[i] - 1 && !last) model_drop(i, K_MISSING_LAST, last);
    else if (in_index[i] == in_length[i] - 1) model_end(i);
    else in_index[i]++;
  endfunction

  function automatic void model_word(input int i, input bit [31:0] data, input bit start,
                                     input bit last);
    case (in_state[i])
      S_WAIT: if (start) model_first_word(i, data, last);
      S_IDLE:
      if (start) model_first_word(i, data, last);
      else model_drop(i, K_NO_START, last);
      S_DISCARD:
      if (start) model_first_word(i, data, last);
      else if (last) in_state[i] = S_IDLE;
      default:
      if (start) begin
        model_drops[i][K_CUT]++;
        model_first_word(i, data, last);
      end else model_packet_word(i, data, last);
    endcase
  endfunction

  // Input capture
  bit traffic_on = 1'b0;
  int last_input_cycle = 0;
  int held_cycles[IN] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    for (int i = 0; i < IN; i++) begin
      if (rst_n && rin_tvalid[i] && !rin_tready[i]) held_cycles[i]++;
      if (rst_n && rin_tvalid[i] && rin_tready[i]) begin
        if (!traffic_on)
          fail($sformatf("input %0d accepted a word before the router was set up", i));
        model_word(i, rin_tdata[32*i+:32], rin_tuser[i], rin_tlast[i]);
        source_words[i]++;
        if (rin_tlast[i]) source_packets[i]++;
        last_input_cycle <= cycle;
      end
    end
  end

  // Output check

  tb_packet out_packet[OUT];
  bit out_open[OUT];
  int sent_packets[OUT][IN];
  int sent_words[OUT];
  bit out_stalled[OUT];
  bit [31:0] stalled_data[OUT];
  bit [1:0] stalled_user[OUT];
  bit stalled_last[OUT];

  initial begin
    for (int o = 0; o < OUT; o++) begin
      out_open[o] = 1'b0;
      out_stalled[o] = 1'b0;
      sent_words[o] = 0;
      for (int i = 0; i < IN; i++) sent_packets[o][i] = 0;
    end
  end

  function automatic bit same_words(input tb_packet a, input tb_packet b);
    if (a.words.size() != b.words.size()) return 1'b0;
    foreach (a.words[w]) if (a.words[w] != b.words[w]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void match_packet(input int o, input tb_packet packet);
    int first_difference;
    for (int i = 0; i < IN; i++) begin
      if (expected[o][i].size() > 0 && same_words(expected[o][i][0], packet)) begin
        void'(expected[o][i].pop_front());
        sent_packets[o][i]++;
        return;
      end
    end
    for (int i = 0; i < IN; i++)
    for (int p = 1; p < expected[o][i].size(); p++)
    if (same_words(expected[o][i][p], packet)) begin
      fail($sformatf(
           "output %0d sent packet %0d of those waiting from input %0d ahead of its elders (APID 0x%03x, %0d words)",
           o,
           p,
           i,
           packet.words[0][26:16],
           packet.words.size()
           ));
      expected[o][i].delete(p);
      sent_packets[o][i]++;
      return;
    end
    for (int i = 0; i < IN; i++) begin
      if (expected[o][i].size() == 0 || expected[o][i][0].words[0][26:16] != packet.words[0][26:16])
        continue;
      first_difference = -1;
      for (int w = 0; w < packet.words.size() && w < expected[o][i][0].words.size(); w++)
      if (packet.words[w] != expected[o][i][0].words[w]) begin
        first_difference = w;
        break;
      end
      fail($sformatf(
           "output %0d sent a packet of APID 0x%03x with %0d words that differs from the next one of input %0d (%0d words, first difference at word %0d)",
           o,
           packet.words[0][26:16],
           packet.words.size(),
           i,
           expected[o][i][0].words.size(),
           first_difference
           ));
      void'(expected[o][i].pop_front());
      return;
    end
    fail($sformatf(
         "output %0d sent a packet that no input had for it (APID 0x%03x, %0d words)",
         o,
         packet.words[0][26:16],
         packet.words.size()
         ));
  endfunction

  always @(posedge clk) begin
    bit [31:0] data;
    bit start;
    bit poison;
    bit last;
    for (int o = 0; o < OUT; o++) begin
      data   = rout_tdata[32*o+:32];
      start  = rout_tuser[2*o];
      poison = rout_tuser[2*o+1];
      last   = rout_tlast[o];

      // AXI4-Stream hold while stalled
      if (rst_n && out_stalled[o]) begin
        if (!rout_tvalid[o]) fail($sformatf("output %0d dropped tvalid while stalled", o));
        else if (data != stalled_data[o] || rout_tuser[2*o+:2] != stalled_user[o] || last != stalled_last[o])
          fail($sformatf("output %0d changed its word while stalled", o));
      end
      out_stalled[o]  <= rst_n && rout_tvalid[o] && !rout_tready[o];
      stalled_data[o] <= data;
      stalled_user[o] <= rout_tuser[2*o+:2];
      stalled_last[o] <= last;

      if (rst_n && rout_tvalid[o] && rout_tready[o]) begin
        sent_words[o]++;
        if (poison) fail($sformatf("output %0d sent a word with the poison bit", o));
        if (start) begin
          if (out_open[o])
            fail($sformatf(
                 "output %0d began a packet inside another (%0d words sent of it)",
                 o,
                 out_packet[o].words.size()
                 ));
          out_packet[o] = new();
          out_open[o]   = 1'b1;
        end else if (!out_open[o]) begin
          fail($sformatf("output %0d sent word 0x%08x outside a packet", o, data));
        end
        if (out_open[o]) begin
          out_packet[o].words.push_back(data);
          if (last) begin
            match_packet(o, out_packet[o]);
            out_open[o] = 1'b0;
          end
        end
      end
    end
  end

  // Random backpressure on both outputs, in phases of different ready rates
  bit backpressure_on = 1'b1;
  int ready_percent[OUT];
  int phase_left[OUT];
  int stall_cycles[OUT];

  initial begin
    for (int o = 0; o < OUT; o++) begin
      ready_percent[o] = 100;
      phase_left[o] = 0;
      stall_cycles[o] = 0;
    end
    forever begin
      @(negedge clk);
      for (int o = 0; o < OUT; o++) begin
        if (phase_left[o] == 0) begin
          case ($urandom_range(
              0, 9
          ))
            0, 1, 2: ready_percent[o] = 100;
            3, 4: ready_percent[o] = 80;
            5, 6: ready_percent[o] = 50;
            7: ready_percent[o] = 20;
            default: ready_percent[o] = 0;
          endcase
          // Long stalls fill the queues, so that admission holds the sources back
          phase_left[o] = ready_percent[o] == 0 ? $urandom_range(200, 1500) :
              $urandom_range(20, 400);
        end
        phase_left[o]--;
        rout_tready[o] = !backpressure_on || $urandom_range(0, 99) < ready_percent[o];
        if (rout_tvalid[o] && !rout_tready[o]) stall_cycles[o]++;
      end
    end
  end

  // Detector frames of one 16x16 tile
  int frames_sent = 0;

  task automatic send_frame();
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        pix_tdata  = {4'd0, 12'($urandom_range(0, 4095))};
        pix_tuser  = {x == 15, x == 0 && y == 0};
        pix_tlast  = x == 15 && y == 15;
        pix_tvalid = 1'b1;
        #1;
        while (!pix_tready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
      end
    end
    pix_tvalid = 1'b0;
    frames_sent++;
  endtask

  // Compressor tiles
  int tiles_sent = 0;

  task automatic tile_beat(input [31:0] data, input bit user, input bit last);
    til_tdata  = data;
    til_tuser  = user;
    til_tlast  = last;
    til_tvalid = 1'b1;
    #1;
    while (!til_tready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  // Flat, ramp, low-noise and full-range tiles give codes of a few words up to 99
  function automatic bit [11:0] tile_pixel(input int kind, input int row, input int column,
                                           input bit [11:0] base);
    case (kind)
      0: return base;
      1: return base + 12'(row * 16 + column);
      2: return base + 12'($urandom_range(0, 7));
      default: return 12'($urandom_range(0, 4095));
    endcase
  endfunction

  task automatic send_tile(input int serial);
    int kind = serial % 4;
    bit [1:0] channel = 2'(serial);
    bit [11:0] base = 12'($urandom_range(0, 3000));
    bit [11:0] left;
    bit [11:0] right;
    tile_beat({2'b00, channel, 12'(serial), 6'(serial / 8), 6'(serial % 8), 4'(serial % 10)}, 1'b1,
              1'b0);
    for (int b = 0; b < 128; b++) begin
      left  = tile_pixel(kind, b / 8, 2 * (b % 8), base);
      right = tile_pixel(kind, b / 8, 2 * (b % 8) + 1, base);
      tile_beat({4'd0, right, 4'd0, left}, 1'b0, b == 127);
    end
    til_tvalid = 1'b0;
    tiles_sent++;
  endtask

  // Own packets for inputs 2 and 3, as beats of {start, last, word}
  typedef bit [33:0] own_beat;
  own_beat own_beats[IN][$];
  int intended_drops[IN][DROP_KINDS];
  int intended_packets[IN];
  int own_serial = 0;

  initial begin
    for (int i = 0; i < IN; i++) begin
      intended_packets[i] = 0;
      for (int k = 0; k < DROP_KINDS; k++) intended_drops[i][k] = 0;
    end
  end

  // A packet of `length` words by its header; `words` beats are sent, with
  // tlast on beat `last_beat` (-1: the final beat, -2: none)
  task automatic add_packet(input int i, input bit [10:0] apid, input int length, input int outcome,
                            input int words = -1, input int last_beat = -1,
                            input bit [2:0] version = 3'd0, input int length_field = -1,
                            input bit start = 1'b1);
    bit [31:0] word;
    if (words < 0) words = length;
    if (last_beat == -1) last_beat = words - 1;
    if (length_field < 0) length_field = 4 * length - 7;
    for (int w = 0; w < words; w++) begin
      if (w == 0) word = {version, 2'b00, apid, 2'b11, 14'(own_serial)};
      else if (w == 1) word = {16'(length_field), 16'($urandom)};
      else word = $urandom;
      own_beats[i].push_back({w == 0 && start, w == last_beat, word});
    end
    own_serial++;
    if (outcome < 0) intended_packets[i]++;
    else intended_drops[i][outcome]++;
  endtask

  localparam GOOD = -1;

  task automatic plan_own_packets(input int round);
    // Input 2
    add_packet(2, 11'h210 + 11'(round), 8, GOOD);
    add_packet(2, 11'h555, 5, GOOD);
    add_packet(2, 11'h211, 6, K_VERSION, .version(3'd1));
    add_packet(2, 11'h400, 2, GOOD);
    add_packet(2, 11'h212, 10, K_CUT, .words(4), .last_beat(-2));
    add_packet(2, 11'h213, 7, GOOD);
    add_packet(2, 11'h214, 9, K_EARLY_LAST, .words(5));
    add_packet(2, 11'h215, 3, K_NO_START, .start(1'b0));
    add_packet(2, 11'h216, 256, GOOD);
    add_packet(2, 11'h450, 3, GOOD);
    add_packet(2, 11'h2F1, 4, K_UNROUTED);

    // Input 3, whose MAX_WORDS is 40
    add_packet(3, 11'h230 + 11'(round), 12, GOOD);
    add_packet(3, 11'h557, 9, GOOD);
    add_packet(3, 11'h400, 4, K_UNPERMITTED);
    add_packet(3, 11'h7FF, 4, K_IDLE);
    add_packet(3, 11'h231, 48, K_LENGTH);
    add_packet(3, 11'h232, 5, K_LENGTH, .length_field(10));
    add_packet(3, 11'h233, 5, K_MISSING_LAST, .words(7), .last_beat(6));
    add_packet(3, 11'h234, 40, GOOD);
    add_packet(3, 11'h2F3, 4, K_UNROUTED);
    add_packet(3, 11'h451, 6, GOOD);
    add_packet(3, 11'h235, 3, GOOD);
    add_packet(3, 11'h236, 4, K_EARLY_LAST, .words(1));
  endtask

  task automatic drive_own(input int i);
    own_beat beat;
    while (own_beats[i].size() > 0) begin
      beat = own_beats[i].pop_front();
      // Gaps between packets and the odd bubble inside one
      if (beat[33] || $urandom_range(0, 19) == 0) begin
        own_tvalid[i] = 1'b0;
        repeat (beat[33] ? $urandom_range(0, 150) : 1) @(negedge clk);
      end
      own_tdata[i]  = beat[31:0];
      own_tuser[i]  = beat[33];
      own_tlast[i]  = beat[32];
      own_tvalid[i] = 1'b1;
      #1;
      while (!rin_tready[i]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    own_tvalid[i] = 1'b0;
  endtask

  // Set-up of each block

  task automatic setup_router();
    read_expect(BUS_ROUTER, R_ID, 32'h4D4C4752, "router ID");
    write_ok(BUS_ROUTER, R_MAX_WORDS + 12'd12, 32'(max_words[3]));
    for (int n = 0; n < 16; n++) begin
      write_ok(BUS_ROUTER, R_ROUTE + 12'(8 * n), {
               routes[n].valid, 4'd0, routes[n].mask, 5'd0, routes[n].apid});
      write_ok(BUS_ROUTER, R_ROUTE + 12'(8 * n + 4), {22'd0, routes[n].dest, 4'd0, routes[n].inputs
               });
    end
    write_ok(BUS_ROUTER, R_DEFAULT_ROUTE, {24'd0, default_route});
    write_ok(BUS_ROUTER, R_OUT_ENABLE, 32'h3);
    write_ok(BUS_ROUTER, R_IN_ENABLE, 32'hF);
    for (int n = 0; n < 6; n++) begin
      read_expect(BUS_ROUTER, R_ROUTE + 12'(8 * n), {
                  routes[n].valid, 4'd0, routes[n].mask, 5'd0, routes[n].apid}, $sformatf(
                  "ROUTE_MATCH%0d", n));
      read_expect(BUS_ROUTER, R_ROUTE + 12'(8 * n + 4), {
                  22'd0, routes[n].dest, 4'd0, routes[n].inputs}, $sformatf("ROUTE_DEST%0d", n));
    end
    read_expect(BUS_ROUTER, R_MAX_WORDS + 12'd12, 32'(max_words[3]), "MAX_WORDS3");
  endtask

  task automatic setup_compressor();
    read_expect(BUS_COMPRESSOR, 12'h000, 32'h4D4C4743, "compressor ID");
    for (int c = 0; c < 4; c++)
      write_ok(BUS_COMPRESSOR, 12'h010 + 12'(4 * c), 32'(COMPRESSOR_APID) + c);
    write_ok(BUS_COMPRESSOR, 12'h008, 32'hF);
    write_ok(BUS_COMPRESSOR, 12'h004, 32'h1);
  endtask

  task automatic setup_detector();
    bit [31:0] status;
    int polls = 0;
    read_expect(BUS_DETECTOR, 12'h000, 32'h4D4C4741, "detector ID");
    // The channel can only be enabled after the initial clear
    do begin
      read_reg(BUS_DETECTOR, 12'h008, status);
      polls++;
      if (polls > 200) begin
        fail("the detector's initial clear did not finish");
        break;
      end
      repeat (32) @(negedge clk);
    end while (!status[0]);
    write_ok(BUS_DETECTOR, 12'h108, 32'h0001_0001);
    write_ok(BUS_DETECTOR, 12'h134, 32'(DETECTOR_APID));
    write_ok(BUS_DETECTOR, 12'h12C, 32'hFFFF);
    write_ok(BUS_DETECTOR, 12'h100, 32'h3);
    read_reg(BUS_DETECTOR, 12'h104, status);
    if (!status[0]) fail("the detector's channel 0 did not enable");
  endtask

  // Counters at the end

  task automatic check_router_counters();
    int expected_packets;
    bit malformed;
    bit unrouted;
    for (int i = 0; i < IN; i++) begin
      read_expect(BUS_ROUTER, R_INPUT_COUNTERS + 12'(64 * i), model_packets[i], $sformatf(
                  "PACKETS_IN%0d", i));
      read_expect(BUS_ROUTER, R_INPUT_COUNTERS + 12'(64 * i + 4), model_words[i], $sformatf(
                  "WORDS_IN%0d", i));
      for (int k = 0; k < DROP_KINDS; k++)
      read_expect(BUS_ROUTER, R_INPUT_COUNTERS + 12'(64 * i + 8 + 4 * k), model_drops[i][k],
                  $sformatf("DROP %s of input %0d", DROP_NAME[k], i));
    end
    for (int o = 0; o < OUT; o++) begin
      expected_packets = 0;
      for (int i = 0; i < IN; i++) expected_packets += routed_packets[o][i];
      read_expect(BUS_ROUTER, R_OUTPUT_COUNTERS + 12'(32 * o), expected_packets, $sformatf(
                  "PACKETS_OUT%0d", o));
      read_expect(BUS_ROUTER, R_OUTPUT_COUNTERS + 12'(32 * o + 4), routed_words[o], $sformatf(
                  "WORDS_OUT%0d", o));
      read_expect(BUS_ROUTER, R_OUTPUT_COUNTERS + 12'(32 * o + 8), 0, $sformatf("FLUSHED%0d", o));
      read_expect(BUS_ROUTER, R_OUTPUT_COUNTERS + 12'(32 * o + 12), 0, $sformatf("POISONED%0d", o));
      read_expect(BUS_ROUTER, R_OUTPUT_COUNTERS + 12'(32 * o + 16), 0, $sformatf("FLUSHES%0d", o));
    end
    read_expect(BUS_ROUTER, R_CORRECTED, 0, "CORRECTED");
    read_expect(BUS_ROUTER, R_UNCORRECTABLE, 0, "UNCORRECTABLE");
    read_expect(BUS_ROUTER, R_STATUS, 32'h0000_000F, "STATUS");

    malformed = 1'b0;
    unrouted  = 1'b0;
    for (int i = 0; i < IN; i++) begin
      for (int k = K_NO_START; k <= K_MISSING_LAST; k++)
      if (model_drops[i][k] > 0) malformed = 1'b1;
      if (model_drops[i][K_UNROUTED] > 0 || model_drops[i][K_UNPERMITTED] > 0) unrouted = 1'b1;
    end
    read_expect(BUS_ROUTER, R_IRQ_ERR_STATUS, {30'd0, unrouted, malformed}, "IRQ_ERR_STATUS");
  endtask

  // The sources' own counts must agree with what the router was offered
  task automatic check_source_counters();
    bit [31:0] value;
    read_reg(BUS_DETECTOR, 12'h198, value);
    if (value[15:0] != 16'(source_packets[0]))
      fail($sformatf(
           "the detector built %0d packets, the router accepted %0d", value[15:0], source_packets[0]
           ));
    read_expect(BUS_COMPRESSOR, 12'h040, tiles_sent, "compressor TILES_ACCEPTED");
    read_expect(BUS_COMPRESSOR, 12'h044, source_packets[1], "compressor PACKETS_SENT");
    read_expect(BUS_COMPRESSOR, 12'h048, source_words[1], "compressor WORDS_SENT");
  endtask

  function automatic int waiting_packets();
    int count = 0;
    for (int o = 0; o < OUT; o++) for (int i = 0; i < IN; i++) count += expected[o][i].size();
    return count;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      fail("watchdog: the run did not finish");
      for (int o = 0; o < OUT; o++)
      for (int i = 0; i < IN; i++)
      if (expected[o][i].size() > 0)
        $display(
            "tb_system: %0d packets of input %0d never left output %0d", expected[o][i].size(), i, o
        );
      $display("FAIL tb_system: %0d errors", errors);
      $fatal(1);
    end
  end

  // Main sequence
  int drain_start;
  int detector_packets;
  int compressor_packets;
  int own_packets;
  int own_drops;

  initial begin
    // Both resets need a falling edge, because the wrapper has no clock
    // here to take a reset level. The wrapper reset leaves WS_BYPASS.
    #1;
    rst_n = 1'b0;
    wrstn = 1'b0;
    repeat (4) @(negedge clk);
    wrstn = 1'b1;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    fork
      setup_router();
      setup_compressor();
    join
    traffic_on = 1'b1;
    for (int r = 0; r < OWN_ROUNDS; r++) plan_own_packets(r);

    fork
      begin
        setup_detector();
        for (int f = 0; f < FRAMES; f++) begin
          send_frame();
          repeat ($urandom_range(0, 300)) @(negedge clk);
        end
      end
      begin
        for (int t = 0; t < TILES; t++) begin
          send_tile(t);
          repeat ($urandom_range(0, 60)) @(negedge clk);
        end
      end
      drive_own(2);
      drive_own(3);
    join

    // Drain: every source idle, every input quiet and nothing left to send
    drain_start = cycle;
    while (!(waiting_packets() == 0 && !tlm_tvalid && !pkt_tvalid && !out_open[0] && !out_open[1] &&
             cycle - last_input_cycle > QUIET_CYCLES))
    @(negedge clk);
    backpressure_on = 1'b0;
    repeat (200) @(negedge clk);
    if (rout_tvalid != '0) fail("an output still presents a word after every packet has left");

    check_router_counters();
    check_source_counters();

    // Model against the packets as planned, so that a wrong model cannot pass unseen
    for (int i = 2; i < IN; i++) begin
      if (model_packets[i] != intended_packets[i])
        fail($sformatf(
             "input %0d: the model queued %0d of its own packets, %0d were planned well formed",
             i,
             model_packets[i],
             intended_packets[i]
             ));
      for (int k = 0; k < DROP_KINDS; k++)
      if (model_drops[i][k] != intended_drops[i][k])
        fail($sformatf(
             "input %0d: the model counted %0d %s drops, %0d were planned",
             i,
             model_drops[i][k],
             DROP_NAME[k],
             intended_drops[i][k]
             ));
    end
    for (int i = 0; i < 2; i++) begin
      if (model_packets[i] != source_packets[i])
        fail($sformatf(
             "input %0d: %0d of the source's %0d packets are malformed",
             i,
             source_packets[i] - model_packets[i],
             source_packets[i]
             ));
    end

    detector_packets = routed_packets[0][0];
    compressor_packets = model_packets[1];
    own_packets = model_packets[2] + model_packets[3];
    own_drops = 0;
    for (int i = 2; i < IN; i++)
    for (int k = 0; k < DROP_KINDS; k++) own_drops += model_drops[i][k];
    if (detector_packets < MIN_DETECTOR_PACKETS)
      fail($sformatf("only %0d detector packets were routed", detector_packets));
    if (compressor_packets < MIN_COMPRESSOR_PACKETS)
      fail($sformatf("only %0d compressor packets were routed", compressor_packets));

    $display(
        "tb_system: %0d frames and %0d tiles in, packets routed: detector %0d, compressor %0d, own %0d (%0d dropped)",
        frames_sent, tiles_sent, detector_packets, compressor_packets, own_packets, own_drops);
    for (int o = 0; o < OUT; o++)
    $display(
        "tb_system: output %0d sent %0d packets of %0d words (inputs 0 to 3: %0d %0d %0d %0d), stalled %0d cycles",
        o,
        sent_packets[o][0] + sent_packets[o][1] + sent_packets[o][2] + sent_packets[o][3],
        sent_words[o],
        sent_packets[o][0],
        sent_packets[o][1],
        sent_packets[o][2],
        sent_packets[o][3],
        stall_cycles[o]
    );
    $display("tb_system: inputs 0 to 3 held off %0d %0d %0d %0d cycles", held_cycles[0],
             held_cycles[1], held_cycles[2], held_cycles[3]);
    $display("tb_system: %0d cycles, %0d of them draining", cycle, cycle - drain_start);

    if (errors == 0) begin
      $display("PASS tb_system");
      $finish;
    end else begin
      $display("FAIL tb_system: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
