// Packet test of the synthesized compressor netlist, from X, with expected values from the reference model
`timescale 1ns / 1ps

// One copy bit of channel 1's APID register, as synthesis names it
`define MLG_CMP_UPSET_NET dut.\u_core.u_host.g_apid[1].u_apid.u_copy1 .copy_q[3]

module tb;

  localparam real CLK_PERIOD = 1000.0 / 96.0;
  localparam real WRCK_PERIOD = 40.0;
  localparam int RESET_CYCLES = 10;
  // The core leaves reset at the second rising edge after rst_n rises, and
  // til_tready is high from that edge.
  localparam int READY_EDGE = 2;
  localparam int UPSET_BIT = 3;
  localparam int CRC_WORD = 3;
  localparam int APB_TIMEOUT = 20;
  localparam int TILE_TIMEOUT = 20000;
  localparam int PACKET_TIMEOUT = 20000;
  localparam longint MAX_CYCLES = 200000;

  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_TILE = 3;
  localparam int OP_WAIT_TILES = 4;
  localparam int OP_PACKETS = 5;
  localparam int OP_UPSET = 6;
  localparam int OP_IDLE = 7;
  localparam int OP_END = 8;
  localparam int OP_IRQ = 9;

  // Ports
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [31:0] til_tdata = '0;
  logic        til_tuser = 1'b0;
  logic        til_tlast = 1'b0;
  logic        til_tvalid = 1'b0;
  wire         til_tready;
  wire  [31:0] pkt_tdata;
  wire         pkt_tuser;
  wire         pkt_tlast;
  wire         pkt_tvalid;
  logic        pkt_tready = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [ 3:0] apb_pstrb = '0;
  logic [ 2:0] apb_pprot = '0;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;
  wire         irq_error;
  wire         irq_event;

  // Wrapper held in WS_BYPASS
  logic        wrck = 1'b0;
  logic        wrstn = 1'b0;
  wire         wso;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always #(WRCK_PERIOD / 2) wrck = ~wrck;

  mlg_cmp_top dut (
      .*,
      .wsi      (1'b0),
      .selectwir(1'b0),
      .capturewr(1'b0),
      .shiftwr  (1'b0),
      .updatewr (1'b0)
  );

  // Script and expected values
  logic [31:0] script[];
  logic [33:0] beats[];
  logic [31:0] packets[];
  logic [31:0] index[];
  int packet_total = 0;

  int errors = 0;
  longint cycle = 0;
  longint reset_edges = -1;
  int steps = 0;
  int reads = 0;
  int tiles_sent = 0;
  int packets_seen = 0;
  int words_seen = 0;
  int crc_checks = 0;
  int stall_cycles = 0;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, reason);
  endfunction

  // Control outputs, checked at every falling edge from the second cycle of
  // reset: never X, handshakes and interrupts low in reset, and til_tready
  // high at the edge at which the core leaves reset.
  wire [4:0] handshakes = {til_tready, pkt_tvalid, apb_pready, irq_error, irq_event};
  wire [8:0] control = {handshakes, pkt_tuser, pkt_tlast, apb_pslverr, wso};
  int x_reports = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      if ($isunknown(control)) begin
        x_reports++;
        if (x_reports <= 5)
          fail($sformatf(
               "control output unknown: til_tready %b pkt_tvalid %b pkt_tuser %b pkt_tlast %b apb_pready %b apb_pslverr %b irq_error %b irq_event %b wso %b",
               til_tready,
               pkt_tvalid,
               pkt_tuser,
               pkt_tlast,
               apb_pready,
               apb_pslverr,
               irq_error,
               irq_event,
               wso
               ));
      end
      if ((!rst_n || reset_edges < READY_EDGE) && handshakes !== '0)
        fail($sformatf("valid, ready or interrupt high in reset: %b", handshakes));
      if (rst_n && reset_edges == READY_EDGE && til_tready !== 1'b1)
        fail($sformatf("til_tready %b at rising edge %0d after reset", til_tready, reset_edges));
    end
    if (cycle >= MAX_CYCLES) begin
      fail("cycle limit reached");
      $display("FAIL tb_cmp_netlist: cycle limit");
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_edges >= 0) reset_edges <= reset_edges + 1;
  end

  // Packet output. pkt_tready follows a fixed stall pattern; a word is
  // taken at the rising edge after a falling edge that sees valid and ready
  // once the inputs have settled.
  int word_index = 0;

  task automatic take_word();
    int first;
    int length;
    if (packets_seen >= packet_total) begin
      fail($sformatf("word %08x beyond the model's %0d packets", pkt_tdata, packet_total));
      return;
    end
    first  = index[3*packets_seen];
    length = index[3*packets_seen+1];
    if (pkt_tuser !== (word_index == 0))
      fail($sformatf("pkt_tuser %b at packet %0d word %0d", pkt_tuser, packets_seen, word_index));
    if (pkt_tlast !== (word_index == length - 1))
      fail($sformatf(
           "pkt_tlast %b at packet %0d word %0d of %0d", pkt_tlast, packets_seen, word_index, length
           ));
    if (pkt_tdata !== packets[first+word_index])
      fail($sformatf(
           "packet %0d word %0d is %08x, model %08x",
           packets_seen,
           word_index,
           pkt_tdata,
           packets[first+word_index]
           ));
    if (word_index == CRC_WORD) begin
      crc_checks++;
      if (pkt_tdata[31:16] !== index[3*packets_seen+2][15:0])
        fail($sformatf(
             "packet %0d raw CRC %04x, model %04x",
             packets_seen,
             pkt_tdata[31:16],
             index[3*packets_seen+2][15:0]
             ));
    end
    words_seen++;
    word_index++;
    if (word_index == length || pkt_tlast === 1'b1) begin
      if (word_index != length)
        fail($sformatf("packet %0d ends at word %0d, model %0d", packets_seen, word_index, length));
      packets_seen++;
      word_index = 0;
    end
  endtask

  always @(negedge clk) begin
    pkt_tready = rst_n && !(cycle % 5 == 2 || cycle % 37 < 4);
    #1;
    if (rst_n && pkt_tvalid === 1'b1 && pkt_tready) take_word();
    if (rst_n && pkt_tvalid === 1'b1 && !pkt_tready) stall_cycles++;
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

  // Tile input. A beat is taken at the rising edge after it is presented if
  // til_tready was high, which is sampled once the inputs settle.
  int tile_first[$];
  int tile_count[$];
  int beat_next = 0;
  int beats_left = 0;
  logic beat_ready = 1'b0;

  always @(negedge clk) begin
    if (til_tvalid && beat_ready) begin
      beat_next++;
      beats_left--;
    end
    if (beats_left == 0 && tile_first.size() != 0) begin
      beat_next  = tile_first.pop_front();
      beats_left = tile_count.pop_front();
      tiles_sent++;
    end
    if (beats_left != 0) begin
      til_tdata  <= beats[beat_next][31:0];
      til_tlast  <= beats[beat_next][32];
      til_tuser  <= beats[beat_next][33];
      til_tvalid <= 1'b1;
    end else begin
      til_tvalid <= 1'b0;
    end
    #0.1 beat_ready = til_tready === 1'b1;
  end

  function automatic bit input_idle();
    return beats_left == 0 && tile_first.size() == 0 && !til_tvalid;
  endfunction

  task automatic wait_tiles();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!input_idle() && waited < TILE_TIMEOUT);
    if (!input_idle()) fail("tile input did not finish");
  endtask

  task automatic wait_packets(input int count);
    int waited = 0;
    while (packets_seen < count && waited < PACKET_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (packets_seen != count)
      fail($sformatf("%0d packets seen, model expects %0d", packets_seen, count));
  endtask

  // One edge of a wrong value in one copy, as an upset would give
  logic upset_value;

  task automatic upset(input int bit_index);
    if (bit_index != UPSET_BIT)
      fail($sformatf("script upsets bit %0d, the testbench bit %0d", bit_index, UPSET_BIT));
    @(negedge clk);
    upset_value = `MLG_CMP_UPSET_NET;
    if ($isunknown(upset_value)) fail("upset copy bit is unknown");
    force `MLG_CMP_UPSET_NET = ~upset_value;
    @(negedge clk);
    release `MLG_CMP_UPSET_NET;
    @(negedge clk);
    if (`MLG_CMP_UPSET_NET !== upset_value) fail("upset copy was not refreshed from the vote");
  endtask

  initial begin
    string script_file;
    string beat_file;
    string packet_file;
    string index_file;
    logic [31:0] rdata;
    logic slverr;
    int pc;
    bit done;

    if (!$value$plusargs(
            "script=%s", script_file
        ) || !$value$plusargs(
            "beats=%s", beat_file
        ) || !$value$plusargs(
            "packets=%s", packet_file
        ) || !$value$plusargs(
            "index=%s", index_file
        )) begin
      $display("FAIL tb_cmp_netlist: +script=, +beats=, +packets= and +index= are needed");
      $finish;
    end
    script  = new[4096];
    beats   = new[16384];
    packets = new[16384];
    index   = new[3072];
    $readmemh(script_file, script);
    $readmemh(beat_file, beats);
    $readmemh(packet_file, packets);
    $readmemh(index_file, index);
    for (int i = 0; i < index.size(); i += 3) begin
      if ($isunknown(index[i])) break;
      packet_total++;
    end

    // Reset from X with known inputs
    repeat (2) @(negedge wrck);
    wrstn = 1'b1;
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
        OP_TILE: begin
          tile_first.push_back(script[pc+1]);
          tile_count.push_back(script[pc+2]);
        end
        OP_WAIT_TILES: wait_tiles();
        OP_PACKETS: wait_packets(script[pc+1]);
        OP_IRQ: begin
          @(negedge clk);
          if (irq_error !== script[pc+1][0] || irq_event !== script[pc+2][0])
            fail($sformatf(
                 "irq_error %b irq_event %b, model %b %b",
                 irq_error,
                 irq_event,
                 script[pc+1][0],
                 script[pc+2][0]
                 ));
        end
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
    if (packets_seen != packet_total)
      fail($sformatf("%0d packets, model %0d", packets_seen, packet_total));
    if (word_index != 0) fail($sformatf("a packet is open at word %0d", word_index));
    if (packet_total == 0) fail("the script expects no packet");
    if (crc_checks != packet_total)
      fail($sformatf("%0d raw CRCs checked of %0d packets", crc_checks, packet_total));
    if (reads == 0) fail("the script reads no register");
    if (stall_cycles == 0) fail("the output was never stalled");

    $display(
        "tb_cmp_netlist: %0d steps, %0d register reads, %0d tiles, %0d packets, %0d words, %0d raw CRCs, %0d stalled cycles, %0d cycles, %0d errors",
        steps, reads, tiles_sent, packets_seen, words_seen, crc_checks, stall_cycles, cycle,
        errors);
    if (errors == 0) $display("PASS tb_cmp_netlist");
    else $display("FAIL tb_cmp_netlist: %0d errors", errors);
    $finish;
  end

endmodule
