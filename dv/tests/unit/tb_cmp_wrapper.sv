// Unit test of the compressor's test wrapper around a stand-in core
`timescale 1ns / 1ps

module tb;

  localparam IN_W = 90;
  localparam OUT_W = 72;
  localparam WBR_L = IN_W + OUT_W;

  localparam [2:0] OP_BYPASS = 3'b000;
  localparam [2:0] OP_EXTEST = 3'b001;
  localparam [2:0] OP_PRELOAD = 3'b010;
  localparam [2:0] OP_CLAMP = 3'b011;
  localparam [2:0] OP_SAFE = 3'b100;
  localparam [2:0] OP_INTEST = 3'b101;

  localparam real CLK_HALF = 5.208;
  localparam real WRCK_HALF = 20.0;
  localparam WATCHDOG_NS = 2_000_000;

  // Bits that W_SAFE forces, by the first-cell table of the specification:
  // til_tvalid and pkt_tready on the core side, til_tready, pkt_tvalid and
  // both interrupts at the pins
  localparam [IN_W-1:0] IN_HS = (IN_W'(1) << 34) | (IN_W'(1) << 35);
  localparam [OUT_W-1:0] OUT_HS = OUT_W'(1) | (OUT_W'(1) << 35) | (OUT_W'(1) << 70) |
      (OUT_W'(1) << 71);
  // APB select, enable and ready follow the hold rules and are checked alone
  localparam [IN_W-1:0] IN_APB = (IN_W'(1) << 48) | (IN_W'(1) << 49);
  localparam [OUT_W-1:0] OUT_APB = OUT_W'(1) << 68;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  wire core_rst_n;
  reg wrck = 1'b0;
  reg wrstn = 1'b1;
  reg wsi = 1'b0;
  reg selectwir = 1'b0;
  reg capturewr = 1'b0;
  reg shiftwr = 1'b0;
  reg updatewr = 1'b0;
  wire wso;
  wire wrp_force;

  // Pins
  reg [31:0] til_tdata;
  reg til_tuser;
  reg til_tlast;
  reg til_tvalid;
  wire til_tready;
  wire [31:0] pkt_tdata;
  wire pkt_tuser;
  wire pkt_tlast;
  wire pkt_tvalid;
  reg pkt_tready;
  reg [11:0] apb_paddr;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq_error;
  wire irq_event;

  // Stand-in core
  wire [31:0] core_til_tdata;
  wire core_til_tuser;
  wire core_til_tlast;
  wire core_til_tvalid;
  reg core_til_tready;
  reg [31:0] core_pkt_tdata;
  reg core_pkt_tuser;
  reg core_pkt_tlast;
  reg core_pkt_tvalid;
  wire core_pkt_tready;
  wire [11:0] core_apb_paddr;
  wire core_apb_psel;
  wire core_apb_penable;
  wire core_apb_pwrite;
  wire [31:0] core_apb_pwdata;
  wire [3:0] core_apb_pstrb;
  wire [2:0] core_apb_pprot;
  reg [31:0] core_apb_prdata;
  reg core_apb_pready;
  reg core_apb_pslverr;
  reg core_irq_error;
  reg core_irq_event;

  int errors = 0;
  logic [2:0] shifted_opcode = OP_BYPASS;

  mlg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  mlg_cmp_wrapper u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n      (core_rst_n),
      .wrck            (wrck),
      .wrstn           (wrstn),
      .wsi             (wsi),
      .wso             (wso),
      .selectwir       (selectwir),
      .capturewr       (capturewr),
      .shiftwr         (shiftwr),
      .updatewr        (updatewr),
      .til_tdata       (til_tdata),
      .til_tuser       (til_tuser),
      .til_tlast       (til_tlast),
      .til_tvalid      (til_tvalid),
      .til_tready      (til_tready),
      .pkt_tdata       (pkt_tdata),
      .pkt_tuser       (pkt_tuser),
      .pkt_tlast       (pkt_tlast),
      .pkt_tvalid      (pkt_tvalid),
      .pkt_tready      (pkt_tready),
      .apb_paddr       (apb_paddr),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq_error       (irq_error),
      .irq_event       (irq_event),
      .wrp_force       (wrp_force),
      .core_til_tdata  (core_til_tdata),
      .core_til_tuser  (core_til_tuser),
      .core_til_tlast  (core_til_tlast),
      .core_til_tvalid (core_til_tvalid),
      .core_til_tready (core_til_tready),
      .core_pkt_tdata  (core_pkt_tdata),
      .core_pkt_tuser  (core_pkt_tuser),
      .core_pkt_tlast  (core_pkt_tlast),
      .core_pkt_tvalid (core_pkt_tvalid),
      .core_pkt_tready (core_pkt_tready),
      .core_apb_paddr  (core_apb_paddr),
      .core_apb_psel   (core_apb_psel),
      .core_apb_penable(core_apb_penable),
      .core_apb_pwrite (core_apb_pwrite),
      .core_apb_pwdata (core_apb_pwdata),
      .core_apb_pstrb  (core_apb_pstrb),
      .core_apb_pprot  (core_apb_pprot),
      .core_apb_prdata (core_apb_prdata),
      .core_apb_pready (core_apb_pready),
      .core_apb_pslverr(core_apb_pslverr),
      .core_irq_error  (core_irq_error),
      .core_irq_event  (core_irq_event)
  );

  always #(CLK_HALF) clk = ~clk;
  always #(WRCK_HALF) wrck = ~wrck;

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL tb_cmp_wrapper: watchdog at %0t", $time);
    $fatal(1);
  end

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_cmp_wrapper: %0t %s", $time, reason);
  endtask

  // Cell positions from the first-cell table of the specification
  `define TB_PACK_IN(P) \
    v[0+:32] = P``til_tdata; v[32] = P``til_tuser; v[33] = P``til_tlast; \
    v[34] = P``til_tvalid; v[35] = P``pkt_tready; v[36+:12] = P``apb_paddr; \
    v[48] = P``apb_psel; v[49] = P``apb_penable; v[50] = P``apb_pwrite; \
    v[51+:32] = P``apb_pwdata; v[83+:4] = P``apb_pstrb; v[87+:3] = P``apb_pprot;

  `define TB_PACK_OUT(P) \
    v[0] = P``til_tready; v[1+:32] = P``pkt_tdata; v[33] = P``pkt_tuser; \
    v[34] = P``pkt_tlast; v[35] = P``pkt_tvalid; v[36+:32] = P``apb_prdata; \
    v[68] = P``apb_pready; v[69] = P``apb_pslverr; v[70] = P``irq_error; \
    v[71] = P``irq_event;

  function automatic [IN_W-1:0] pin_in_vec();
    logic [IN_W-1:0] v;
    `TB_PACK_IN()
    return v;
  endfunction

  function automatic [IN_W-1:0] core_in_vec();
    logic [IN_W-1:0] v;
    `TB_PACK_IN(core_)
    return v;
  endfunction

  function automatic [OUT_W-1:0] core_out_vec();
    logic [OUT_W-1:0] v;
    `TB_PACK_OUT(core_)
    return v;
  endfunction

  function automatic [OUT_W-1:0] pin_out_vec();
    logic [OUT_W-1:0] v;
    `TB_PACK_OUT()
    return v;
  endfunction

  task automatic drive_pins(input logic [IN_W-1:0] v);
    til_tdata = v[0+:32];
    til_tuser = v[32];
    til_tlast = v[33];
    til_tvalid = v[34];
    pkt_tready = v[35];
    apb_paddr = v[36+:12];
    apb_psel = v[48];
    apb_penable = v[49];
    apb_pwrite = v[50];
    apb_pwdata = v[51+:32];
    apb_pstrb = v[83+:4];
    apb_pprot = v[87+:3];
  endtask

  task automatic drive_core(input logic [OUT_W-1:0] v);
    core_til_tready  = v[0];
    core_pkt_tdata   = v[1+:32];
    core_pkt_tuser   = v[33];
    core_pkt_tlast   = v[34];
    core_pkt_tvalid  = v[35];
    core_apb_prdata  = v[36+:32];
    core_apb_pready  = v[68];
    core_apb_pslverr = v[69];
    core_irq_error   = v[70];
    core_irq_event   = v[71];
  endtask

  // Random port values, with APB idle so that no access is held or replayed
  task automatic randomize_ports();
    logic [ IN_W-1:0] pins;
    logic [OUT_W-1:0] core;
    for (int i = 0; i < IN_W; i++) pins[i] = 1'($urandom);
    for (int i = 0; i < OUT_W; i++) core[i] = 1'($urandom);
    pins = pins & ~IN_APB;
    drive_pins(pins);
    drive_core(core);
  endtask

  // Functional pass-through, with the W_SAFE forcing where asked
  task automatic check_functional(input string where, input bit forced);
    logic [ IN_W-1:0] want_in;
    logic [OUT_W-1:0] want_out;
    #0.1;
    want_in  = pin_in_vec();
    want_out = core_out_vec();
    if (forced) begin
      want_in  = want_in & ~IN_HS;
      want_out = want_out & ~(OUT_HS | OUT_APB);
    end
    if (core_in_vec() !== want_in) begin
      fail($sformatf("%s: core inputs %h, expected %h", where, core_in_vec(), want_in));
    end
    if (pin_out_vec() !== want_out) begin
      fail($sformatf("%s: output pins %h, expected %h", where, pin_out_vec(), want_out));
    end
    if (wrp_force !== forced) fail($sformatf("%s: wrp_force %b", where, wrp_force));
  endtask

  // Wrapper serial port: inputs change after the falling edge of wrck, and
  // the bit at wso is read there, before the rising edge that acts
  task automatic wr_cycle(input bit sel, input bit capture, input bit shift, input bit update,
                          input bit data_in, output bit data_out);
    @(negedge wrck);
    #2;
    selectwir = sel;
    capturewr = capture;
    shiftwr = shift;
    updatewr = update;
    wsi = data_in;
    data_out = wso;
    @(posedge wrck);
    #2;
    capturewr = 1'b0;
    shiftwr   = 1'b0;
    updatewr  = 1'b0;
  endtask

  task automatic wr_idle(input int cycles);
    bit unused;
    repeat (cycles) wr_cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, unused);
  endtask

  task automatic set_instr(input logic [2:0] opcode, input logic [2:0] expected_old);
    bit out_bit;
    logic [2:0] old_opcode;
    wr_cycle(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, out_bit);
    for (int i = 0; i < 3; i++) begin
      wr_cycle(1'b1, 1'b0, 1'b1, 1'b0, opcode[i], out_bit);
      old_opcode[i] = out_bit;
    end
    wr_cycle(1'b1, 1'b0, 1'b0, 1'b1, 1'b0, out_bit);
    wr_idle(1);
    shifted_opcode = opcode;
    if (old_opcode !== expected_old) begin
      fail($sformatf("WIR read back %b, expected %b", old_opcode, expected_old));
    end
  endtask

  // Shift the WBR: the bit for the last cell goes first
  task automatic shift_wbr(input logic [WBR_L-1:0] load, output logic [WBR_L-1:0] unload);
    bit out_bit;
    for (int k = 0; k < WBR_L; k++) begin
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, load[WBR_L-1-k], out_bit);
      unload[WBR_L-1-k] = out_bit;
    end
  endtask

  task automatic capture_wbr();
    bit unused;
    wr_cycle(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, unused);
  endtask

  task automatic update_wbr();
    bit unused;
    wr_cycle(1'b0, 1'b0, 1'b0, 1'b1, 1'b0, unused);
  endtask

  function automatic [WBR_L-1:0] random_wbr();
    logic [WBR_L-1:0] v;
    for (int i = 0; i < WBR_L; i++) v[i] = 1'($urandom);
    return v;
  endfunction

  // One-bit register between wsi and wso
  task automatic check_bypass(input string where);
    bit out_bit;
    bit previous;
    bit in_bit;
    wr_cycle(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, out_bit);
    previous = 1'b0;
    for (int k = 0; k < 24; k++) begin
      in_bit = 1'($urandom);
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, in_bit, out_bit);
      if (out_bit !== previous) fail($sformatf("%s: WBY bit %0d is %b", where, k, out_bit));
      previous = in_bit;
    end
  endtask

  // W_SAFE follows the WIR through the synchronizer: wait out a few clk edges
  task automatic settle();
    repeat (4) @(posedge clk);
    #1;
  endtask

  initial begin
    logic [WBR_L-1:0] pattern;
    logic [WBR_L-1:0] unload;
    logic [WBR_L-1:0] expected;

    // Both resets fall after time zero, so that their flops see an edge
    randomize_ports();
    #1;
    rst_n = 1'b0;
    wrstn = 1'b0;
    #3;
    wrstn = 1'b1;
    wr_idle(2);

    // Core in reset: forcing in force, the WBR out of the way
    settle();
    for (int k = 0; k < 8; k++) begin
      randomize_ports();
      check_functional("core in reset", 1'b1);
    end

    // Core out of reset in WS_BYPASS
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    for (int k = 0; k < 50; k++) begin
      randomize_ports();
      check_functional("functional", 1'b0);
      @(negedge clk);
    end
    check_bypass("WS_BYPASS");

    // APB select, enable and ready pass through between and inside accesses
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      apb_psel = 1'($urandom);
      apb_penable = 1'($urandom);
      core_apb_pready = 1'($urandom);
      #0.1;
      if ({core_apb_psel, core_apb_penable, apb_pready} !== {apb_psel, apb_penable, core_apb_pready})
        fail("APB handshake not passed through");
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // Cell order: preload a pattern, drive it in WS_EXTEST and read back
    // what the cells capture
    repeat (4) begin
      set_instr(OP_PRELOAD, shifted_opcode);
      pattern = random_wbr();
      shift_wbr(pattern, unload);
      update_wbr();
      randomize_ports();
      check_functional("WS_PRELOAD", 1'b0);
      set_instr(OP_EXTEST, OP_PRELOAD);
      #1;
      if (pin_out_vec() !== pattern[IN_W+:OUT_W]) begin
        fail($sformatf("WS_EXTEST pins %h, expected %h", pin_out_vec(), pattern[IN_W+:OUT_W]));
      end
      if (core_in_vec() !== pin_in_vec()) fail("WS_EXTEST changed the core inputs");
      capture_wbr();
      expected = {core_out_vec(), pin_in_vec()};
      shift_wbr(random_wbr(), unload);
      if (unload !== expected)
        fail($sformatf("WS_EXTEST capture %h, expected %h", unload, expected));
    end

    // WS_INTEST_RING drives the core inputs from the cells
    repeat (4) begin
      set_instr(OP_INTEST, shifted_opcode);
      pattern = random_wbr();
      shift_wbr(pattern, unload);
      update_wbr();
      randomize_ports();
      #1;
      if (core_in_vec() !== pattern[IN_W-1:0]) begin
        fail($sformatf("WS_INTEST core inputs %h, expected %h", core_in_vec(), pattern[IN_W-1:0]));
      end
      if (pin_out_vec() !== core_out_vec()) fail("WS_INTEST changed the output pins");
      if (wrp_force !== 1'b0) fail("W_SAFE forcing in WS_INTEST_RING");
      capture_wbr();
      expected = {core_out_vec(), pattern[IN_W-1:0]};
      shift_wbr(random_wbr(), unload);
      if (unload[WBR_L-1:IN_W] !== expected[WBR_L-1:IN_W]) begin
        fail($sformatf("WS_INTEST capture %h, expected %h", unload, expected));
      end
    end

    // W_CLAMP holds the pins at the preloaded cells
    set_instr(OP_PRELOAD, shifted_opcode);
    pattern = random_wbr();
    shift_wbr(pattern, unload);
    update_wbr();
    set_instr(OP_CLAMP, OP_PRELOAD);
    randomize_ports();
    #1;
    if (pin_out_vec() !== pattern[IN_W+:OUT_W]) fail("W_CLAMP pins not from the cells");
    if (core_in_vec() !== pin_in_vec()) fail("W_CLAMP changed the core inputs");
    check_bypass("W_CLAMP");

    // W_SAFE forces the handshakes and interrupts on both sides
    set_instr(OP_SAFE, OP_CLAMP);
    settle();
    for (int k = 0; k < 50; k++) begin
      randomize_ports();
      check_functional("W_SAFE", 1'b1);
      if (core_apb_psel !== 1'b0 || apb_pready !== 1'b0) fail("APB not held in W_SAFE");
      @(negedge clk);
    end
    check_bypass("W_SAFE");

    // Back to functional use
    set_instr(OP_BYPASS, OP_SAFE);
    settle();
    for (int k = 0; k < 20; k++) begin
      randomize_ports();
      check_functional("after W_SAFE", 1'b0);
      @(negedge clk);
    end

    // A core reset forces again until the core leaves it
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_functional("core reset", 1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    check_functional("after core reset", 1'b0);

    if (errors == 0) begin
      $display("PASS tb_cmp_wrapper");
      $finish;
    end else begin
      $display("FAIL tb_cmp_wrapper: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
