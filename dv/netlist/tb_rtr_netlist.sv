// Packet test of the synthesized router netlist, from X, with expected values from the reference model
`timescale 1ns / 1ps

`ifndef MLG_RTR_INPUTS
`define MLG_RTR_INPUTS 4
`endif
`ifndef MLG_RTR_OUTPUTS
`define MLG_RTR_OUTPUTS 2
`endif

// One copy bit of IN_ENABLE, as synthesis names it
`ifndef MLG_RTR_UPSET_NET
`define MLG_RTR_UPSET_NET dut.\u_core.u_host.u_regs.u_in_enable.u_copy1 .copy_q[0]
`endif

module tb;

  localparam int IN = `MLG_RTR_INPUTS;
  localparam int OUT = `MLG_RTR_OUTPUTS;
  localparam real CLK_PERIOD = 1000.0 / 96.0;
  localparam real WRCK_PERIOD = 40.0;
  localparam int RESET_CYCLES = 10;
  // rin_tready of a disabled input must be high once the reset
  // synchronizer has let the core go.
  localparam int READY_EDGE = 8;
  localparam int UPSET_BIT = 0;
  localparam int APB_TIMEOUT = 20;
  localparam int INPUT_TIMEOUT = 20000;
  localparam int PACKET_TIMEOUT = 20000;
  localparam longint MAX_CYCLES = 200000;

  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_PACKET = 3;
  localparam int OP_WAIT_INPUTS = 4;
  localparam int OP_PACKETS = 5;
  localparam int OP_UPSET = 6;
  localparam int OP_IDLE = 7;
  localparam int OP_END = 8;
  localparam int OP_IRQ = 9;
  localparam int OP_HOLD = 10;

  // Ports
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [IN*32-1:0]  rin_tdata = '0;
  logic [   IN-1:0]  rin_tuser = '0;
  logic [   IN-1:0]  rin_tlast = '0;
  logic [   IN-1:0]  rin_tvalid = '0;
  wire  [   IN-1:0]  rin_tready;
  wire  [OUT*32-1:0] rout_tdata;
  wire  [OUT*2-1:0]  rout_tuser;
  wire  [  OUT-1:0]  rout_tlast;
  wire  [  OUT-1:0]  rout_tvalid;
  logic [  OUT-1:0]  rout_tready = '0;
  logic [      11:0] apb_paddr = '0;
  logic              apb_psel = 1'b0;
  logic              apb_penable = 1'b0;
  logic              apb_pwrite = 1'b0;
  logic [      31:0] apb_pwdata = '0;
  logic [       3:0] apb_pstrb = '0;
  logic [       2:0] apb_pprot = '0;
  wire  [      31:0] apb_prdata;
  wire               apb_pready;
  wire               apb_pslverr;
  wire               irq_error;
  wire               irq_event;

  // Wrapper held in WS_BYPASS
  logic              wrck = 1'b0;
  logic              wrstn = 1'b0;
  wire               wso;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always #(WRCK_PERIOD / 2) wrck = ~wrck;

  mlg_rtr_top dut (
      .*,
      .wsi      (1'b0),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr  (1'b0),
      .updatewr (1'b0)
  );

  // Script and expected values
  logic [31:0] script[];
  logic [33:0] words[];
  logic [31:0] packets[];
  logic [31:0] index[];
  int packet_total = 0;

  int errors = 0;
  longint cycle = 0;
  longint reset_edges = -1;
  int steps = 0;
  int reads = 0;
  int packets_sent = 0;
  int packets_seen = 0;
  int words_seen = 0;
  int multicast = 0;
  int input_stalls = 0;
  int output_stalls[OUT];

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, reason);
  endfunction

  // Control outputs, checked at every falling edge from the second cycle of
  // reset: never X, handshakes and interrupts low in reset, and every
  // rin_tready high once the core has left reset with its inputs disabled.
  wire [IN+OUT+2:0] handshakes = {rin_tready, rout_tvalid, apb_pready, irq_error, irq_event};
  wire [IN+4*OUT+4:0] control = {handshakes, rout_tuser, rout_tlast, apb_pslverr, wso};
  int x_reports = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      if ($isunknown(control)) begin
        x_reports++;
        if (x_reports <= 5)
          fail($sformatf(
               "control output unknown: rin_tready %b rout_tvalid %b rout_tuser %b rout_tlast %b apb_pready %b apb_pslverr %b irq_error %b irq_event %b wso %b",
               rin_tready,
               rout_tvalid,
               rout_tuser,
               rout_tlast,
               apb_pready,
               apb_pslverr,
               irq_error,
               irq_event,
               wso
               ));
      end
      if (!rst_n && handshakes !== '0) fail($sformatf("valid, ready or interrupt high in reset: %b", handshakes));
      if (rst_n && reset_edges == READY_EDGE && rin_tready !== {IN{1'b1}})
        fail($sformatf("rin_tready %b of disabled inputs at edge %0d after reset", rin_tready, reset_edges));
    end
    if (cycle >= MAX_CYCLES) begin
      fail("cycle limit reached");
      $display("FAIL tb_rtr_netlist: cycle limit");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_edges >= 0) reset_edges <= reset_edges + 1;
  end

  // Packet inputs. Each input sends its own packets in script order with a
  // fixed pattern of bubbles. A word is taken at the rising edge after it is
  // presented if rin_tready was high, which is sampled once the inputs settle.
  int input_first[IN][$];
  int input_count[IN][$];
  int word_next[IN];
  int words_left[IN];
  logic [IN-1:0] word_ready = '0;

  function automatic bit bubble(input int input_index);
    return (cycle + 3 * input_index) % 11 == 0 || (cycle + input_index) % 29 < 2;
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < IN; i++) begin
      if (rin_tvalid[i] && word_ready[i]) begin
        word_next[i]++;
        words_left[i]--;
      end
      if (rin_tvalid[i] && !word_ready[i]) input_stalls++;
      if (words_left[i] == 0 && input_first[i].size() != 0) begin
        word_next[i]  = input_first[i].pop_front();
        words_left[i] = input_count[i].pop_front();
        packets_sent++;
      end
      // A stalled word stays on the port, and a bubble comes only after a
      // word was taken.
      if (words_left[i] != 0 && ((rin_tvalid[i] && !word_ready[i]) || !bubble(i))) begin
        rin_tdata[32*i+:32] <= words[word_next[i]][31:0];
        rin_tlast[i]        <= words[word_next[i]][32];
        rin_tuser[i]        <= words[word_next[i]][33];
        rin_tvalid[i]       <= 1'b1;
      end else begin
        rin_tvalid[i] <= 1'b0;
      end
    end
    #0.1 word_ready = rin_tready;
  end

  function automatic bit inputs_idle();
    for (int i = 0; i < IN; i++) if (words_left[i] != 0 || input_first[i].size() != 0 || rin_tvalid[i]) return 0;
    return 1;
  endfunction

  // Packet outputs. Every output has its own stall pattern. The packets of
  // one input must leave each output in the model's order, and a packet of
  // another input may come between them, so a packet is matched at its
  // first word to the next expected packet of one input.
  int expected[OUT][IN][$];
  int open_packet[OUT];
  int word_index[OUT];
  logic [OUT-1:0] held = '0;
  logic [31:0] held_data[OUT];
  logic [1:0] held_user[OUT];
  logic held_last[OUT];

  function automatic bit stall(input int output_index);
    if (output_index == 0) return cycle % 5 == 2 || cycle % 37 < 4;
    return cycle % 3 == 1 || cycle % 53 < 9;
  endfunction

  task automatic take_word(input int o);
    logic [31:0] data;
    logic first;
    logic poison;
    int entry;
    int length;
    data   = rout_tdata[32*o+:32];
    first  = rout_tuser[2*o];
    poison = rout_tuser[2*o+1];
    if (open_packet[o] < 0) begin
      if (first !== 1'b1) begin
        fail($sformatf("output %0d word %08x outside a packet", o, data));
        return;
      end
      for (int i = 0; i < IN; i++)
        if (expected[o][i].size() != 0 && packets[index[5*expected[o][i][0]+2]] === data) begin
          open_packet[o] = expected[o][i].pop_front();
          break;
        end
      if (open_packet[o] < 0) begin
        fail($sformatf("output %0d packet starts with %08x, which no input's next packet does", o, data));
        return;
      end
      word_index[o] = 0;
    end
    entry  = open_packet[o];
    length = index[5*entry+3];
    if (word_index[o] != 0 && first !== 1'b0)
      fail($sformatf("output %0d start flag at word %0d of packet %0d", o, word_index[o], entry));
    if (rout_tlast[o] !== (word_index[o] == length - 1))
      fail($sformatf("output %0d tlast %b at word %0d of %0d", o, rout_tlast[o], word_index[o], length));
    if (poison !== (word_index[o] == length - 1 && index[5*entry+4][0]))
      fail($sformatf("output %0d poison %b at word %0d of %0d", o, poison, word_index[o], length));
    if (data !== packets[index[5*entry+2]+word_index[o]])
      fail($sformatf(
           "output %0d packet %0d (input %0d) word %0d is %08x, model %08x",
           o,
           entry,
           index[5*entry+1],
           word_index[o],
           data,
           packets[index[5*entry+2]+word_index[o]]
           ));
    words_seen++;
    word_index[o]++;
    if (word_index[o] == length || rout_tlast[o] === 1'b1) begin
      if (word_index[o] != length)
        fail($sformatf("output %0d packet %0d ends at word %0d, model %0d", o, entry, word_index[o], length));
      packets_seen++;
      open_packet[o] = -1;
    end
  endtask

  bit outputs_held = 0;

  always @(negedge clk) begin
    for (int o = 0; o < OUT; o++) rout_tready[o] = rst_n && !stall(o) && !outputs_held;
    #1;
    for (int o = 0; o < OUT; o++) begin
      if (held[o] && (rout_tvalid[o] !== 1'b1 || rout_tdata[32*o+:32] !== held_data[o] ||
                      rout_tuser[2*o+:2] !== held_user[o] || rout_tlast[o] !== held_last[o]))
        fail($sformatf("output %0d changed its word while stalled", o));
      held[o] = 1'b0;
      if (!rst_n || rout_tvalid[o] !== 1'b1) continue;
      if (rout_tready[o]) begin
        take_word(o);
      end else begin
        output_stalls[o]++;
        held[o] = 1'b1;
        held_data[o] = rout_tdata[32*o+:32];
        held_user[o] = rout_tuser[2*o+:2];
        held_last[o] = rout_tlast[o];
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
    apb_pstrb <= 4'hF;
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

  task automatic wait_inputs();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!inputs_idle() && waited < INPUT_TIMEOUT);
    if (!inputs_idle()) fail("the inputs did not take every packet");
  endtask

  task automatic wait_packets(input int count);
    int waited = 0;
    while (packets_seen < count && waited < PACKET_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (packets_seen != count) fail($sformatf("%0d packets seen, model expects %0d", packets_seen, count));
  endtask

  // One edge of a wrong value in one copy, as an upset would give
  logic upset_value;

  task automatic upset(input int bit_index);
    if (bit_index != UPSET_BIT) fail($sformatf("script upsets bit %0d, the testbench bit %0d", bit_index, UPSET_BIT));
    @(negedge clk);
    upset_value = `MLG_RTR_UPSET_NET;
    if ($isunknown(upset_value)) fail("upset copy bit is unknown");
    force `MLG_RTR_UPSET_NET = ~upset_value;
    @(negedge clk);
    release `MLG_RTR_UPSET_NET;
    @(negedge clk);
    if (`MLG_RTR_UPSET_NET !== upset_value) fail("upset copy was not refreshed from the vote");
  endtask

  initial begin
    string script_file;
    string word_file;
    string packet_file;
    string index_file;
    logic [31:0] rdata;
    logic slverr;
    int pc;
    bit done;
    int remaining;

    if (!$value$plusargs(
            "script=%s", script_file
        ) || !$value$plusargs(
            "words=%s", word_file
        ) || !$value$plusargs(
            "packets=%s", packet_file
        ) || !$value$plusargs(
            "index=%s", index_file
        )) begin
      $display("FAIL tb_rtr_netlist: +script=, +words=, +packets= and +index= are needed");
      $finish;
    end
    script  = new[4096];
    words   = new[16384];
    packets = new[16384];
    index   = new[5120];
    $readmemh(script_file, script);
    $readmemh(word_file, words);
    $readmemh(packet_file, packets);
    $readmemh(index_file, index);
    for (int o = 0; o < OUT; o++) begin
      open_packet[o]   = -1;
      word_index[o]    = 0;
      output_stalls[o] = 0;
    end
    for (int i = 0; i < IN; i++) begin
      word_next[i]  = 0;
      words_left[i] = 0;
    end
    for (int entry = 0; 5 * entry < index.size(); entry++) begin
      if ($isunknown(index[5*entry])) break;
      if (index[5*entry] >= OUT || index[5*entry+1] >= IN) begin
        fail($sformatf("expected packet %0d names output %0d input %0d", entry, index[5*entry], index[5*entry+1]));
        break;
      end
      expected[index[5*entry]][index[5*entry+1]].push_back(entry);
      packet_total++;
    end
    // Packets that the model sends on both outputs
    for (int i = 0; i < IN; i++) begin
      for (int k = 0; k < expected[0][i].size(); k++) begin
        logic [31:0] first_word;
        first_word = packets[index[5*expected[0][i][k]+2]];
        for (int o = 1; o < OUT; o++)
          for (int n = 0; n < expected[o][i].size(); n++)
            if (packets[index[5*expected[o][i][n]+2]] === first_word) multicast++;
      end
    end

    // Reset from X with known inputs
    repeat (2) @(negedge wrck);
    wrstn = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    reset_edges = 0;
    repeat (READY_EDGE + 2) @(negedge clk);

    pc   = 0;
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
          if (slverr !== 1'b0) fail($sformatf("write of %08x to %03x refused", script[pc+2], script[pc+1]));
        end
        OP_READ: begin
          apb_access(1'b0, script[pc+1][11:0], '0, rdata, slverr);
          reads++;
          if (slverr !== 1'b0) fail($sformatf("read of %03x refused", script[pc+1]));
          if (((rdata ^ script[pc+2]) & script[pc+3]) !== '0)
            fail($sformatf(
                 "read of %03x gave %08x, model %08x (mask %08x)",
                 script[pc+1],
                 rdata,
                 script[pc+2],
                 script[pc+3]
                 ));
        end
        OP_PACKET: begin
          input_first[script[pc+1]].push_back(script[pc+2]);
          input_count[script[pc+1]].push_back(script[pc+3]);
        end
        OP_WAIT_INPUTS: wait_inputs();
        OP_PACKETS: wait_packets(script[pc+1]);
        OP_IRQ: begin
          @(negedge clk);
          if (irq_error !== script[pc+1][0] || irq_event !== script[pc+2][0])
            fail($sformatf(
                 "irq_error %b irq_event %b, model %b %b", irq_error, irq_event, script[pc+1][0], script[pc+2][0]
                 ));
        end
        OP_HOLD: outputs_held = script[pc+1][0];
        OP_UPSET: upset(script[pc+1]);
        OP_IDLE: repeat (script[pc+1]) @(negedge clk);
        OP_END: done = 1;
        default: begin
          fail($sformatf("unknown script step %0d", script[pc]));
          done = 1;
        end
      endcase
      pc += 4;
    end

    repeat (50) @(negedge clk);
    remaining = 0;
    for (int o = 0; o < OUT; o++) begin
      for (int i = 0; i < IN; i++) remaining += expected[o][i].size();
      if (open_packet[o] >= 0) fail($sformatf("output %0d has a packet open at word %0d", o, word_index[o]));
      if (output_stalls[o] == 0) fail($sformatf("output %0d was never stalled", o));
    end
    if (packets_seen != packet_total) fail($sformatf("%0d packets, model %0d", packets_seen, packet_total));
    if (remaining != 0) fail($sformatf("%0d expected packets never seen", remaining));
    if (packet_total == 0) fail("the script expects no packet");
    if (OUT > 1 && multicast == 0) fail("the script sends no multicast packet");
    if (reads == 0) fail("the script reads no register");
    if (input_stalls == 0) fail("no input was ever held off");

    $display(
        "tb_rtr_netlist: %0d inputs, %0d outputs, %0d steps, %0d register reads, %0d packets in, %0d packets out (%0d multicast), %0d words out, %0d input stalls, %0d cycles, %0d errors",
        IN, OUT, steps, reads, packets_sent, packets_seen, multicast, words_seen, input_stalls, cycle, errors);
    if (errors == 0) $display("PASS tb_rtr_netlist");
    else $display("FAIL tb_rtr_netlist: %0d errors", errors);
    $finish;
  end

endmodule
