// Router worked example: three inputs, a multicast packet and a hold-off flush
`timescale 1ns / 1ps

module tb;

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = 4;
  localparam OUT = 2;
  localparam AW = 9;
  localparam real CLK_HALF = 5.208;

  localparam PACKETS = 3;
  localparam ROUTES = 3;
  localparam HELD_OUTPUT = 1;
  localparam HOLDOFF = 16;
  // Cycles of ready still held low after the flush event is seen
  localparam READY_DELAY = 4;
  localparam LATENCY_LIMIT = 10;
  localparam COUNTER_SETTLE = 20;
  localparam WATCHDOG_CYCLES = 2000;

  // Packets A, B and C, one per input
  localparam int PACKET_INPUT[PACKETS] = '{0, 1, 2};
  localparam int PACKET_LENGTH[PACKETS] = '{4, 6, 4};
  localparam [10:0] PACKET_APID[PACKETS] = '{11'h0A5, 11'h340, 11'h200};

  // Route table: APID, mask, permitted inputs, destinations
  localparam [10:0] ROUTE_APID[ROUTES] = '{11'h0A5, 11'h340, 11'h200};
  localparam [10:0] ROUTE_MASK[ROUTES] = '{11'h7FF, 11'h7FC, 11'h700};
  localparam [3:0] ROUTE_INPUTS[ROUTES] = '{4'b0001, 4'b0010, 4'b0100};
  localparam [1:0] ROUTE_OUTPUTS[ROUTES] = '{2'b01, 2'b11, 2'b10};

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg [32*IN-1:0] rin_tdata = '0;
  reg [IN-1:0] rin_tuser = '0;
  reg [IN-1:0] rin_tlast = '0;
  reg [IN-1:0] rin_tvalid = '0;
  wire [IN-1:0] rin_tready;
  wire [32*OUT-1:0] rout_tdata;
  wire [2*OUT-1:0] rout_tuser;
  wire [OUT-1:0] rout_tlast;
  wire [OUT-1:0] rout_tvalid;
  reg [OUT-1:0] rout_tready = ~(OUT'(1) << HELD_OUTPUT);

  reg [11:0] apb_paddr = '0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [31:0] apb_pwdata = '0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq_error;
  wire irq_event;

  always #(CLK_HALF) clk = ~clk;

  mlg_rtr_core #(
      .RTR_INPUTS     (IN),
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .rin_tdata  (rin_tdata),
      .rin_tuser  (rin_tuser),
      .rin_tlast  (rin_tlast),
      .rin_tvalid (rin_tvalid),
      .rin_tready (rin_tready),
      .rout_tdata (rout_tdata),
      .rout_tuser (rout_tuser),
      .rout_tlast (rout_tlast),
      .rout_tvalid(rout_tvalid),
      .rout_tready(rout_tready),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (4'hF),
      .apb_pprot  (3'b000),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq_error  (irq_error),
      .irq_event  (irq_event),
      .wrp_force  (1'b0)
  );

  int errors = 0;

  task automatic fail(input string reason);
    errors++;
    $display("tb_rtr_example: %s", reason);
  endtask

  function automatic string pad(input string text, input int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function automatic string name(input int packet);
    return $sformatf("%c", 8'd65 + 8'(packet));
  endfunction

  // Packet words
  function automatic [31:0] packet_word(input int packet, input int index);
    int length = PACKET_LENGTH[packet];
    if (index == 0) return {3'b000, 2'b00, PACKET_APID[packet], 2'b11, 14'(packet)};
    if (index == 1) return {16'(4 * length - RTR_LENGTH_OFFSET), 8'(8'hA0 + packet), 8'h01};
    return {8'(8'hD0 + packet), 8'(index), 16'h5A5A ^ 16'(257 * packet * index)};
  endfunction

  // Destinations by the rules of the route table, from the table written here
  function automatic [OUT-1:0] destinations(input int packet);
    int input_index = PACKET_INPUT[packet];
    for (int route = 0; route < ROUTES; route++) begin
      if ((PACKET_APID[packet] & ROUTE_MASK[route]) == (ROUTE_APID[route] & ROUTE_MASK[route])) begin
        if (!ROUTE_INPUTS[route][input_index]) return '0;
        return ROUTE_OUTPUTS[route][OUT-1:0];
      end
    end
    return '0;
  endfunction

  // APB, two cycles per access
  task automatic apb(input bit write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (apb_pready !== 1'b1) fail($sformatf("PREADY low in the access phase at 0x%03h", addr));
    if (apb_pslverr !== 1'b0) fail($sformatf("access to 0x%03h refused", addr));
    rdata = apb_prdata;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic expect_reg(input [11:0] addr, input [31:0] expected, input string what);
    reg [31:0] value;
    apb(1'b0, addr, '0, value);
    if (value !== expected) fail($sformatf("%s reads %0d (0x%08h), expected %0d", what, value, value, expected));
    else $display("  %s %0d", pad(what, 14), value);
  endtask

  // One packet on its input, held while rin_tready is low
  task automatic send_packet(input int packet);
    int input_index = PACKET_INPUT[packet];
    for (int index = 0; index < PACKET_LENGTH[packet]; index++) begin
      rin_tdata[32*input_index+:32] = packet_word(packet, index);
      rin_tuser[input_index] = (index == 0);
      rin_tlast[input_index] = (index == PACKET_LENGTH[packet] - 1);
      rin_tvalid[input_index] = 1'b1;
      #1;
      while (!rin_tready[input_index]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    rin_tvalid[input_index] = 1'b0;
    rin_tuser[input_index] = 1'b0;
    rin_tlast[input_index] = 1'b0;
  endtask

  // Scoreboard: per output and input, the packets ended at the input and
  // not yet sent whole or given up
  int waiting[OUT][IN][$];
  int routed[OUT];
  int sent_whole[OUT];
  int given_up[OUT];
  int words_out[OUT];
  int open_packet[OUT];
  int open_index[OUT];
  int latency_from[PACKETS][OUT];
  bit latency_seen[PACKETS][OUT];
  bit started_traffic = 0;
  int cycle = 0;
  int stall_edges = 0;
  int flush_seen_at = -1;
  bit ready_raised = 0;
  reg [32+2+1-1:0] held_word[OUT];
  bit was_stalled[OUT];

  function automatic int unresolved(input int output_index);
    int count = 0;
    for (int input_index = 0; input_index < IN; input_index++)
      count += waiting[output_index][input_index].size();
    return count + (open_packet[output_index] >= 0 ? 1 : 0);
  endfunction

  // A start word must be the first word of a packet waiting at one input.
  // Packets passed over on that input were released unsent.
  function automatic int match_start(input int output_index, input [31:0] word);
    for (int input_index = 0; input_index < IN; input_index++) begin
      for (int place = 0; place < waiting[output_index][input_index].size(); place++) begin
        int packet = waiting[output_index][input_index][place];
        if (packet_word(packet, 0) == word) begin
          given_up[output_index] += place;
          repeat (place + 1) void'(waiting[output_index][input_index].pop_front());
          return packet;
        end
      end
    end
    return -1;
  endfunction

  // Trace
  function automatic string entry_column();
    string text = "";
    for (int input_index = 0; input_index < PACKETS; input_index++)
      text = {text, $sformatf("%0d ", $countones(input_valid(input_index)))};
    return text;
  endfunction

  function automatic [RTR_QUEUE_DEPTH-1:0] input_valid(input int input_index);
    case (input_index)
      0: return u_core.g_input[0].u_queue.que_entry_valid;
      1: return u_core.g_input[1].u_queue.que_entry_valid;
      2: return u_core.g_input[2].u_queue.que_entry_valid;
      default: return u_core.g_input[3].u_queue.que_entry_valid;
    endcase
  endfunction

  wire [IN-1:0] queue_release = {
    u_core.g_input[3].u_queue.que_release,
    u_core.g_input[2].u_queue.que_release,
    u_core.g_input[1].u_queue.que_release,
    u_core.g_input[0].u_queue.que_release
  };
  wire [OUT-1:0] flush_start = {
    u_core.g_output[1].u_output.out_flush_start, u_core.g_output[0].u_output.out_flush_start
  };

  string last_entries = "";

  // One clock edge: the ports as they were in the cycle that it ends
  task automatic monitor();
    string input_column = "";
    string output_column[OUT];
    string flush_column = "";
    string release_column = "";
    string entries;
    bit print = 0;

    begin
      if (!started_traffic && |(rin_tvalid & rin_tready)) begin
        started_traffic = 1;
        cycle = 0;
      end

      // Inputs
      for (int packet = 0; packet < PACKETS; packet++) begin
        int input_index = PACKET_INPUT[packet];
        if (rin_tvalid[input_index] && rin_tready[input_index] && rin_tuser[input_index] &&
            rin_tdata[32*input_index+:32] == packet_word(packet, 0))
          input_column = {input_column, name(packet), "0 "};
        if (rin_tvalid[input_index] && rin_tready[input_index] && rin_tlast[input_index] &&
            rin_tdata[32*input_index+:32] == packet_word(packet, PACKET_LENGTH[packet] - 1)) begin
          bit [OUT-1:0] outputs = destinations(packet);
          input_column = {input_column, name(packet), $sformatf("%0d ", PACKET_LENGTH[packet] - 1)};
          for (int output_index = 0; output_index < OUT; output_index++) begin
            if (outputs[output_index]) begin
              waiting[output_index][input_index].push_back(packet);
              routed[output_index]++;
            end
          end
          for (int output_index = 0; output_index < OUT; output_index++) begin
            if (outputs[output_index] && !rout_tvalid[output_index] && unresolved(output_index) == 1)
              latency_from[packet][output_index] = cycle;
          end
        end
      end

      // Outputs
      for (int output_index = 0; output_index < OUT; output_index++) begin
        bit valid = rout_tvalid[output_index];
        bit accept = valid && rout_tready[output_index];
        reg [31:0] word = rout_tdata[32*output_index+:32];
        bit start = rout_tuser[2*output_index+RTR_USER_START];
        bit poison = rout_tuser[2*output_index+RTR_USER_POISON];
        bit last = rout_tlast[output_index];
        output_column[output_index] = "";

        if (was_stalled[output_index] && {word, start, poison, last} !== held_word[output_index])
          fail($sformatf("output %0d changed a word it presented under backpressure", output_index));
        if (was_stalled[output_index] && !valid)
          fail($sformatf("output %0d dropped valid under backpressure", output_index));
        was_stalled[output_index] = valid && !accept;
        held_word[output_index] = {word, start, poison, last};

        // First presentation of a packet's first word
        if (valid && start) begin
          for (int packet = 0; packet < PACKETS; packet++) begin
            if (word == packet_word(packet, 0) && !latency_seen[packet][output_index]) begin
              latency_seen[packet][output_index] = 1;
              output_column[output_index] = {name(packet), "0 first"};
              if (latency_from[packet][output_index] >= 0) begin
                int latency = cycle - latency_from[packet][output_index] - 1;
                if (latency > LATENCY_LIMIT)
                  fail($sformatf("packet %s: first word at output %0d %0d cycles after its last input word",
                                 name(packet), output_index, latency));
                output_column[output_index] = {output_column[output_index], $sformatf(" (+%0d)", latency)};
              end
            end
          end
        end

        if (accept) begin
          words_out[output_index]++;
          if (start) begin
            int packet;
            if (open_packet[output_index] >= 0) begin
              given_up[output_index]++;
              open_packet[output_index] = -1;
            end
            packet = match_start(output_index, word);
            if (packet < 0) fail($sformatf("output %0d: start word %h of no waiting packet", output_index, word));
            open_packet[output_index] = packet;
            open_index[output_index] = 0;
          end else if (open_packet[output_index] < 0) begin
            fail($sformatf("output %0d: word %h outside a packet", output_index, word));
          end
          if (open_packet[output_index] >= 0) begin
            int packet = open_packet[output_index];
            int index = open_index[output_index];
            if (word !== packet_word(packet, index))
              fail($sformatf("output %0d: word %0d of packet %s is %h, sent %h", output_index, index,
                             name(packet), word, packet_word(packet, index)));
            if (poison) fail($sformatf("output %0d: packet %s poisoned", output_index, name(packet)));
            if (last != (index == PACKET_LENGTH[packet] - 1))
              fail($sformatf("output %0d: tlast %0b on word %0d of packet %s", output_index, last, index,
                             name(packet)));
            if (last) begin
              sent_whole[output_index]++;
              open_packet[output_index] = -1;
              output_column[output_index] = {name(packet), $sformatf("%0d last", index)};
            end else if (!start && output_column[output_index] == "" && output_index == HELD_OUTPUT) begin
              output_column[output_index] = {name(packet), $sformatf("%0d", index)};
            end
            open_index[output_index]++;
          end
          if (output_index == HELD_OUTPUT && start && output_column[output_index] == "")
            output_column[output_index] = {name(open_packet[output_index]),
                                           "0 taken"};
        end
        if (output_column[output_index] != "") print = 1;
      end

      // Hold-off of the held output, seen at the ports
      if (rout_tvalid[HELD_OUTPUT] && !rout_tready[HELD_OUTPUT]) stall_edges++;
      else stall_edges = 0;
      if (irq_event && flush_seen_at < 0) begin
        flush_seen_at = cycle;
        if (stall_edges < HOLDOFF + 1)
          fail($sformatf("flush event after %0d stalled edges, the limit is %0d", stall_edges, HOLDOFF));
      end
      if (!irq_event && flush_seen_at < 0 && stall_edges > HOLDOFF + 3)
        fail($sformatf("no flush event after %0d stalled edges", stall_edges));

      // Internal events, printed only
      for (int output_index = 0; output_index < OUT; output_index++)
        if (flush_start[output_index]) flush_column = {flush_column, $sformatf("out %0d ", output_index)};
      for (int input_index = 0; input_index < PACKETS; input_index++)
        if (queue_release[input_index]) release_column = {release_column, name(input_index), " "};
      entries = entry_column();

      if (started_traffic) begin
        if (input_column != "" || flush_column != "" || release_column != "" || entries != last_entries)
          print = 1;
        if (irq_event && cycle == flush_seen_at) begin
          print = 1;
          flush_column = {flush_column, "irq_event"};
        end
        if (print)
          $display("%5d   %s%s%s%s%s%s", cycle, pad(input_column, 11), pad(entries, 9),
                   pad(output_column[0], 16), pad(output_column[1], 16), pad(flush_column, 12), release_column);
        last_entries = entries;
        cycle++;
      end
    end
  endtask

  always @(posedge clk) if (rst_n) monitor();

  // Counters and status against what the ports showed
  task automatic check_registers();
    $display("registers:");
    expect_reg(RTR_REG_STATUS, 32'h00F, "STATUS");
    expect_reg(RTR_REG_IRQ_EVT_STATUS, 32'd1 << (RTR_EVT_FLUSH0 + HELD_OUTPUT), "IRQ_EVT_STATUS");
    expect_reg(RTR_REG_IRQ_ERR_STATUS, 32'd0, "IRQ_ERR_STATUS");
    for (int packet = 0; packet < PACKETS; packet++) begin
      int input_index = PACKET_INPUT[packet];
      int base = RTR_REG_INPUT_COUNTERS0 + RTR_INPUT_COUNTER_STRIDE * input_index;
      expect_reg(12'(base + 4 * RTR_IN_COUNT_PACKETS), 1, $sformatf("PACKETS_IN%0d", input_index));
      expect_reg(12'(base + 4 * RTR_IN_COUNT_WORDS), PACKET_LENGTH[packet], $sformatf("WORDS_IN%0d", input_index));
    end
    for (int output_index = 0; output_index < OUT; output_index++) begin
      int base = RTR_REG_OUTPUT_COUNTERS0 + RTR_OUTPUT_COUNTER_STRIDE * output_index;
      expect_reg(12'(base + 4 * RTR_OUT_COUNT_PACKETS), sent_whole[output_index],
                 $sformatf("PACKETS_OUT%0d", output_index));
      expect_reg(12'(base + 4 * RTR_OUT_COUNT_WORDS), words_out[output_index], $sformatf("WORDS_OUT%0d", output_index));
      expect_reg(12'(base + 4 * RTR_OUT_COUNT_FLUSHED), given_up[output_index], $sformatf("FLUSHED%0d", output_index));
      expect_reg(12'(base + 4 * RTR_OUT_COUNT_FLUSHES), output_index == HELD_OUTPUT ? 1 : 0,
                 $sformatf("FLUSHES%0d", output_index));
      expect_reg(12'(base + 4 * RTR_OUT_COUNT_POISONED), 0, $sformatf("POISONED%0d", output_index));
    end
  endtask

  // Ready of the held output: low until the flush shows at irq_event
  initial begin
    wait (flush_seen_at >= 0);
    repeat (READY_DELAY) @(negedge clk);
    rout_tready[HELD_OUTPUT] = 1'b1;
    ready_raised = 1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_rtr_example: watchdog");
    $fatal(1);
  end

  initial begin
    for (int output_index = 0; output_index < OUT; output_index++) open_packet[output_index] = -1;
    for (int packet = 0; packet < PACKETS; packet++)
      for (int output_index = 0; output_index < OUT; output_index++) latency_from[packet][output_index] = -1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Routes, hold-off and enables
    for (int route = 0; route < ROUTES; route++) begin
      write_reg(RTR_REG_ROUTE0 + 12'(RTR_ROUTE_STRIDE * route),
                (32'd1 << RTR_MATCH_VALID_BIT) | (32'(ROUTE_MASK[route]) << RTR_MATCH_MASK_LSB) |
                    (32'(ROUTE_APID[route]) << RTR_MATCH_APID_LSB));
      write_reg(RTR_REG_ROUTE0 + 12'(RTR_ROUTE_STRIDE * route + 4),
                (32'(ROUTE_OUTPUTS[route]) << RTR_DEST_OUTPUTS_LSB) |
                    (32'(ROUTE_INPUTS[route]) << RTR_DEST_INPUTS_LSB));
    end
    write_reg(RTR_REG_HOLDOFF0 + 12'(4 * HELD_OUTPUT), HOLDOFF);
    write_reg(RTR_REG_IRQ_EVT_ENABLE, 32'd1 << (RTR_EVT_FLUSH0 + HELD_OUTPUT));
    write_reg(RTR_REG_OUT_ENABLE, 32'b11);
    write_reg(RTR_REG_IN_ENABLE, 32'b0111);
    repeat (2) @(negedge clk);

    $display("cycle   inputs     entries  output 0        output 1        flush       release");
    fork
      send_packet(0);
      send_packet(1);
      send_packet(2);
    join

    wait (ready_raised);
    wait (rout_tvalid == '0);
    repeat (COUNTER_SETTLE) @(negedge clk);

    // Packets never seen at an output were released unsent
    for (int output_index = 0; output_index < OUT; output_index++) begin
      if (open_packet[output_index] >= 0) given_up[output_index]++;
      open_packet[output_index] = -1;
      given_up[output_index] += unresolved(output_index);
      if (sent_whole[output_index] + given_up[output_index] != routed[output_index])
        fail($sformatf("output %0d: %0d sent and %0d given up of %0d routed", output_index,
                       sent_whole[output_index], given_up[output_index], routed[output_index]));
    end
    if (given_up[0] != 0) fail("output 0 never stalls but lost a packet");
    for (int packet = 0; packet < PACKETS; packet++)
      for (int output_index = 0; output_index < OUT; output_index++)
        if (latency_from[packet][output_index] >= 0 && !latency_seen[packet][output_index])
          fail($sformatf("packet %s never presented at idle output %0d", name(packet), output_index));

    check_registers();

    if (errors == 0) begin
      $display("PASS tb_rtr_example");
      $finish;
    end else begin
      $display("FAIL tb_rtr_example: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
