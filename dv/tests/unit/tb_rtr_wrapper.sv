// Unit test of the router's test wrapper around a stand-in core, in the
// default build and in the small build
`timescale 1ns / 1ps

module rtr_wrapper_bench #(
    parameter N = 4,
    parameter M = 2,
    parameter string NAME = "default"
) (
    output int errors,
    output bit done
);

  // Ports of the Router ports table in order, inputs and outputs apart
  localparam IN_PORTS = 12;
  localparam OUT_PORTS = 10;
  localparam int IN_WIDTH[IN_PORTS] = '{32 * N, N, N, N, M, 12, 1, 1, 1, 32, 4, 3};
  localparam int OUT_WIDTH[OUT_PORTS] = '{N, 32 * M, 2 * M, M, M, 32, 1, 1, 1, 1};
  localparam string IN_NAME[IN_PORTS] = '{
      "rin_tdata",
      "rin_tuser",
      "rin_tlast",
      "rin_tvalid",
      "rout_tready",
      "apb_paddr",
      "apb_psel",
      "apb_penable",
      "apb_pwrite",
      "apb_pwdata",
      "apb_pstrb",
      "apb_pprot"
  };
  localparam string OUT_NAME[OUT_PORTS] = '{
      "rin_tready",
      "rout_tdata",
      "rout_tuser",
      "rout_tlast",
      "rout_tvalid",
      "apb_prdata",
      "apb_pready",
      "apb_pslverr",
      "irq_error",
      "irq_event"
  };

  function automatic int in_first(input int port);
    int first = 0;
    for (int p = 0; p < port; p++) first += IN_WIDTH[p];
    return first;
  endfunction

  function automatic int out_first(input int port);
    int first = 0;
    for (int p = 0; p < port; p++) first += OUT_WIDTH[p];
    return first;
  endfunction

  localparam IN_W = 35 * N + M + 54;
  localparam OUT_W = N + 36 * M + 36;
  localparam WBR_L = IN_W + OUT_W;

  // Input and output port numbers of the table
  localparam P_RIN_TDATA = 0;
  localparam P_RIN_TUSER = 1;
  localparam P_RIN_TLAST = 2;
  localparam P_RIN_TVALID = 3;
  localparam P_ROUT_TREADY = 4;
  localparam P_APB_PADDR = 5;
  localparam P_APB_PSEL = 6;
  localparam P_APB_PENABLE = 7;
  localparam P_APB_PWRITE = 8;
  localparam P_APB_PWDATA = 9;
  localparam P_APB_PSTRB = 10;
  localparam P_APB_PPROT = 11;
  localparam Q_RIN_TREADY = 0;
  localparam Q_ROUT_TDATA = 1;
  localparam Q_ROUT_TUSER = 2;
  localparam Q_ROUT_TLAST = 3;
  localparam Q_ROUT_TVALID = 4;
  localparam Q_APB_PRDATA = 5;
  localparam Q_APB_PREADY = 6;
  localparam Q_APB_PSLVERR = 7;
  localparam Q_IRQ_ERROR = 8;
  localparam Q_IRQ_EVENT = 9;

  localparam [2:0] OP_BYPASS = 3'b000;
  localparam [2:0] OP_EXTEST = 3'b001;
  localparam [2:0] OP_PRELOAD = 3'b010;
  localparam [2:0] OP_CLAMP = 3'b011;
  localparam [2:0] OP_SAFE = 3'b100;
  localparam [2:0] OP_INTEST = 3'b101;

  localparam real CLK_HALF = 5.208;
  localparam real WRCK_HALF = 20.0;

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
  reg [32*N-1:0] rin_tdata;
  reg [N-1:0] rin_tuser;
  reg [N-1:0] rin_tlast;
  reg [N-1:0] rin_tvalid;
  wire [N-1:0] rin_tready;
  wire [32*M-1:0] rout_tdata;
  wire [2*M-1:0] rout_tuser;
  wire [M-1:0] rout_tlast;
  wire [M-1:0] rout_tvalid;
  reg [M-1:0] rout_tready;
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
  wire [32*N-1:0] core_rin_tdata;
  wire [N-1:0] core_rin_tuser;
  wire [N-1:0] core_rin_tlast;
  wire [N-1:0] core_rin_tvalid;
  reg [N-1:0] core_rin_tready;
  reg [32*M-1:0] core_rout_tdata;
  reg [2*M-1:0] core_rout_tuser;
  reg [M-1:0] core_rout_tlast;
  reg [M-1:0] core_rout_tvalid;
  wire [M-1:0] core_rout_tready;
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

  logic [2:0] shifted_opcode = OP_BYPASS;

  mlg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  mlg_rtr_wrapper #(
      .RTR_INPUTS (N),
      .RTR_OUTPUTS(M)
  ) u_dut (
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
      .rin_tdata       (rin_tdata),
      .rin_tuser       (rin_tuser),
      .rin_tlast       (rin_tlast),
      .rin_tvalid      (rin_tvalid),
      .rin_tready      (rin_tready),
      .rout_tdata      (rout_tdata),
      .rout_tuser      (rout_tuser),
      .rout_tlast      (rout_tlast),
      .rout_tvalid     (rout_tvalid),
      .rout_tready     (rout_tready),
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
      .core_rin_tdata  (core_rin_tdata),
      .core_rin_tuser  (core_rin_tuser),
      .core_rin_tlast  (core_rin_tlast),
      .core_rin_tvalid (core_rin_tvalid),
      .core_rin_tready (core_rin_tready),
      .core_rout_tdata (core_rout_tdata),
      .core_rout_tuser (core_rout_tuser),
      .core_rout_tlast (core_rout_tlast),
      .core_rout_tvalid(core_rout_tvalid),
      .core_rout_tready(core_rout_tready),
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

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_rtr_wrapper %s: %0t %s", NAME, $time, reason);
  endtask

  // Port vectors in cell order, placed by the table's widths
  function automatic [IN_W-1:0] pin_in_vec();
    logic [IN_W-1:0] v;
    v[in_first(P_RIN_TDATA)+:32*N] = rin_tdata;
    v[in_first(P_RIN_TUSER)+:N] = rin_tuser;
    v[in_first(P_RIN_TLAST)+:N] = rin_tlast;
    v[in_first(P_RIN_TVALID)+:N] = rin_tvalid;
    v[in_first(P_ROUT_TREADY)+:M] = rout_tready;
    v[in_first(P_APB_PADDR)+:12] = apb_paddr;
    v[in_first(P_APB_PSEL)] = apb_psel;
    v[in_first(P_APB_PENABLE)] = apb_penable;
    v[in_first(P_APB_PWRITE)] = apb_pwrite;
    v[in_first(P_APB_PWDATA)+:32] = apb_pwdata;
    v[in_first(P_APB_PSTRB)+:4] = apb_pstrb;
    v[in_first(P_APB_PPROT)+:3] = apb_pprot;
    return v;
  endfunction

  function automatic [IN_W-1:0] core_in_vec();
    logic [IN_W-1:0] v;
    v[in_first(P_RIN_TDATA)+:32*N] = core_rin_tdata;
    v[in_first(P_RIN_TUSER)+:N] = core_rin_tuser;
    v[in_first(P_RIN_TLAST)+:N] = core_rin_tlast;
    v[in_first(P_RIN_TVALID)+:N] = core_rin_tvalid;
    v[in_first(P_ROUT_TREADY)+:M] = core_rout_tready;
    v[in_first(P_APB_PADDR)+:12] = core_apb_paddr;
    v[in_first(P_APB_PSEL)] = core_apb_psel;
    v[in_first(P_APB_PENABLE)] = core_apb_penable;
    v[in_first(P_APB_PWRITE)] = core_apb_pwrite;
    v[in_first(P_APB_PWDATA)+:32] = core_apb_pwdata;
    v[in_first(P_APB_PSTRB)+:4] = core_apb_pstrb;
    v[in_first(P_APB_PPROT)+:3] = core_apb_pprot;
    return v;
  endfunction

  function automatic [OUT_W-1:0] core_out_vec();
    logic [OUT_W-1:0] v;
    v[out_first(Q_RIN_TREADY)+:N] = core_rin_tready;
    v[out_first(Q_ROUT_TDATA)+:32*M] = core_rout_tdata;
    v[out_first(Q_ROUT_TUSER)+:2*M] = core_rout_tuser;
    v[out_first(Q_ROUT_TLAST)+:M] = core_rout_tlast;
    v[out_first(Q_ROUT_TVALID)+:M] = core_rout_tvalid;
    v[out_first(Q_APB_PRDATA)+:32] = core_apb_prdata;
    v[out_first(Q_APB_PREADY)] = core_apb_pready;
    v[out_first(Q_APB_PSLVERR)] = core_apb_pslverr;
    v[out_first(Q_IRQ_ERROR)] = core_irq_error;
    v[out_first(Q_IRQ_EVENT)] = core_irq_event;
    return v;
  endfunction

  function automatic [OUT_W-1:0] pin_out_vec();
    logic [OUT_W-1:0] v;
    v[out_first(Q_RIN_TREADY)+:N] = rin_tready;
    v[out_first(Q_ROUT_TDATA)+:32*M] = rout_tdata;
    v[out_first(Q_ROUT_TUSER)+:2*M] = rout_tuser;
    v[out_first(Q_ROUT_TLAST)+:M] = rout_tlast;
    v[out_first(Q_ROUT_TVALID)+:M] = rout_tvalid;
    v[out_first(Q_APB_PRDATA)+:32] = apb_prdata;
    v[out_first(Q_APB_PREADY)] = apb_pready;
    v[out_first(Q_APB_PSLVERR)] = apb_pslverr;
    v[out_first(Q_IRQ_ERROR)] = irq_error;
    v[out_first(Q_IRQ_EVENT)] = irq_event;
    return v;
  endfunction

  task automatic drive_pins(input logic [IN_W-1:0] v);
    rin_tdata = v[in_first(P_RIN_TDATA)+:32*N];
    rin_tuser = v[in_first(P_RIN_TUSER)+:N];
    rin_tlast = v[in_first(P_RIN_TLAST)+:N];
    rin_tvalid = v[in_first(P_RIN_TVALID)+:N];
    rout_tready = v[in_first(P_ROUT_TREADY)+:M];
    apb_paddr = v[in_first(P_APB_PADDR)+:12];
    apb_psel = v[in_first(P_APB_PSEL)];
    apb_penable = v[in_first(P_APB_PENABLE)];
    apb_pwrite = v[in_first(P_APB_PWRITE)];
    apb_pwdata = v[in_first(P_APB_PWDATA)+:32];
    apb_pstrb = v[in_first(P_APB_PSTRB)+:4];
    apb_pprot = v[in_first(P_APB_PPROT)+:3];
  endtask

  task automatic drive_core(input logic [OUT_W-1:0] v);
    core_rin_tready  = v[out_first(Q_RIN_TREADY)+:N];
    core_rout_tdata  = v[out_first(Q_ROUT_TDATA)+:32*M];
    core_rout_tuser  = v[out_first(Q_ROUT_TUSER)+:2*M];
    core_rout_tlast  = v[out_first(Q_ROUT_TLAST)+:M];
    core_rout_tvalid = v[out_first(Q_ROUT_TVALID)+:M];
    core_apb_prdata  = v[out_first(Q_APB_PRDATA)+:32];
    core_apb_pready  = v[out_first(Q_APB_PREADY)];
    core_apb_pslverr = v[out_first(Q_APB_PSLVERR)];
    core_irq_error   = v[out_first(Q_IRQ_ERROR)];
    core_irq_event   = v[out_first(Q_IRQ_EVENT)];
  endtask

  // Bits that W_SAFE forces: every rin_tvalid and rout_tready at the core,
  // every rin_tready and rout_tvalid and both interrupts at the pins. APB
  // select, enable and ready follow the hold rules and are checked alone.
  function automatic [IN_W-1:0] in_forced();
    logic [IN_W-1:0] v = '0;
    v[in_first(P_RIN_TVALID)+:N]  = '1;
    v[in_first(P_ROUT_TREADY)+:M] = '1;
    return v;
  endfunction

  function automatic [IN_W-1:0] in_apb();
    logic [IN_W-1:0] v = '0;
    v[in_first(P_APB_PSEL)] = 1'b1;
    v[in_first(P_APB_PENABLE)] = 1'b1;
    return v;
  endfunction

  function automatic [OUT_W-1:0] out_forced();
    logic [OUT_W-1:0] v = '0;
    v[out_first(Q_RIN_TREADY)+:N] = '1;
    v[out_first(Q_ROUT_TVALID)+:M] = '1;
    v[out_first(Q_IRQ_ERROR)] = 1'b1;
    v[out_first(Q_IRQ_EVENT)] = 1'b1;
    v[out_first(Q_APB_PREADY)] = 1'b1;
    return v;
  endfunction

  // Random port values, with APB idle so that no access is held or replayed
  task automatic randomize_ports();
    logic [ IN_W-1:0] pins;
    logic [OUT_W-1:0] core;
    for (int i = 0; i < IN_W; i++) pins[i] = 1'($urandom);
    for (int i = 0; i < OUT_W; i++) core[i] = 1'($urandom);
    pins = pins & ~in_apb();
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
      want_in  = want_in & ~in_forced();
      want_out = want_out & ~out_forced();
    end
    if (core_in_vec() !== want_in)
      fail($sformatf("%s: core inputs %h, expected %h", where, core_in_vec(), want_in));
    if (pin_out_vec() !== want_out)
      fail($sformatf("%s: output pins %h, expected %h", where, pin_out_vec(), want_out));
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
    if (old_opcode !== expected_old)
      fail($sformatf("WIR read back %b, expected %b", old_opcode, expected_old));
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

  // Length of the chain: a marker shifted through arrives after WBR_L bits
  task automatic check_length();
    logic [WBR_L-1:0] unload;
    bit out_bit;
    int seen;
    shift_wbr('0, unload);
    seen = -1;
    for (int k = 0; k < WBR_L + 8; k++) begin
      wr_cycle(1'b0, 1'b0, 1'b1, 1'b0, k == 0, out_bit);
      if (out_bit && seen < 0) seen = k;
    end
    if (seen != WBR_L) fail($sformatf("chain length %0d cells, expected %0d", seen, WBR_L));
  endtask

  // Bit 0 of every port alone: captured in WS_EXTEST at the first cell of
  // the port as counted from the table
  task automatic check_first_cells();
    logic [WBR_L-1:0] unload;
    set_instr(OP_EXTEST, shifted_opcode);
    for (int port = 0; port < IN_PORTS; port++) begin
      drive_pins('0);
      drive_core('0);
      begin
        logic [IN_W-1:0] v = '0;
        v[in_first(port)] = 1'b1;
        drive_pins(v);
      end
      #1;
      capture_wbr();
      shift_wbr('0, unload);
      if (unload !== (WBR_L'(1) << in_first(port)))
        fail($sformatf(
             "%s bit 0 captured at %h, expected cell %0d", IN_NAME[port], unload, in_first(port)));
    end
    for (int port = 0; port < OUT_PORTS; port++) begin
      drive_pins('0);
      begin
        logic [OUT_W-1:0] v = '0;
        v[out_first(port)] = 1'b1;
        drive_core(v);
      end
      #1;
      capture_wbr();
      shift_wbr('0, unload);
      if (unload !== (WBR_L'(1) << (IN_W + out_first(port))))
        fail($sformatf(
             "%s bit 0 captured at %h, expected cell %0d",
             OUT_NAME[port],
             unload,
             IN_W + out_first(
                 port
             )
             ));
    end
  endtask

  initial begin
    logic [WBR_L-1:0] pattern;
    logic [WBR_L-1:0] unload;
    logic [WBR_L-1:0] expected;
    errors = 0;
    done   = 1'b0;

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

    // Chain length and the first cell of every port
    set_instr(OP_PRELOAD, shifted_opcode);
    check_length();
    check_first_cells();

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
      if (pin_out_vec() !== pattern[IN_W+:OUT_W])
        fail($sformatf("WS_EXTEST pins %h, expected %h", pin_out_vec(), pattern[IN_W+:OUT_W]));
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
      if (core_in_vec() !== pattern[IN_W-1:0])
        fail($sformatf("WS_INTEST core inputs %h, expected %h", core_in_vec(), pattern[IN_W-1:0]));
      if (pin_out_vec() !== core_out_vec()) fail("WS_INTEST changed the output pins");
      if (wrp_force !== 1'b0) fail("W_SAFE forcing in WS_INTEST_RING");
      capture_wbr();
      expected = {core_out_vec(), pattern[IN_W-1:0]};
      shift_wbr(random_wbr(), unload);
      if (unload[WBR_L-1:IN_W] !== expected[WBR_L-1:IN_W])
        fail($sformatf("WS_INTEST capture %h, expected %h", unload, expected));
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

    // W_SAFE under a stream that is ready and valid at the pins: the forcing
    // takes both sides of every handshake on the same clk edge
    randomize_ports();
    rin_tvalid = '1;
    core_rin_tready = '1;
    rout_tready = '1;
    core_rout_tvalid = '1;
    set_instr(OP_SAFE, OP_BYPASS);
    repeat (8) begin
      @(posedge clk);
      #0.1;
      if ((rin_tvalid & rin_tready) !== (core_rin_tvalid & core_rin_tready))
        fail("input handshake on one side only");
      if ((rout_tvalid & rout_tready) !== (core_rout_tvalid & core_rout_tready))
        fail("output handshake on one side only");
    end
    check_functional("W_SAFE under traffic", 1'b1);
    set_instr(OP_BYPASS, OP_SAFE);
    settle();

    // A core reset forces again until the core leaves it
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_functional("core reset", 1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    check_functional("after core reset", 1'b0);

    // A wrapper reset returns the WIR to WS_BYPASS
    set_instr(OP_EXTEST, OP_BYPASS);
    @(negedge wrck);
    wrstn = 1'b0;
    #3;
    wrstn = 1'b1;
    shifted_opcode = OP_BYPASS;
    wr_idle(1);
    randomize_ports();
    check_functional("after wrapper reset", 1'b0);
    set_instr(OP_BYPASS, OP_BYPASS);

    done = 1'b1;
  end

endmodule

module tb;

  localparam WATCHDOG_NS = 20_000_000;

  int errors_default;
  int errors_small;
  bit done_default;
  bit done_small;

  rtr_wrapper_bench #(
      .N   (4),
      .M   (2),
      .NAME("default")
  ) u_default (
      .errors(errors_default),
      .done  (done_default)
  );

  rtr_wrapper_bench #(
      .N   (2),
      .M   (1),
      .NAME("small")
  ) u_small (
      .errors(errors_small),
      .done  (done_small)
  );

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL tb_rtr_wrapper: watchdog at %0t", $time);
    $fatal(1);
  end

  initial begin
    wait (done_default && done_small);
    if (errors_default == 0 && errors_small == 0) begin
      $display("PASS tb_rtr_wrapper");
      $finish;
    end else begin
      $display("FAIL tb_rtr_wrapper: %0d errors in the default build, %0d in the small one",
               errors_default, errors_small);
      $fatal(1);
    end
  end

endmodule
