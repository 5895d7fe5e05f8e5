// Downlink packet router block: mlg_rtr_core inside its P1500 test wrapper
module mlg_rtr_top #(
    parameter RTR_INPUTS      = 4,
    parameter RTR_OUTPUTS     = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    rin_tdata,
    rin_tuser,
    rin_tlast,
    rin_tvalid,
    rin_tready,
    rout_tdata,
    rout_tuser,
    rout_tlast,
    rout_tvalid,
    rout_tready,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_error,
    irq_event,
    wrck,
    wrstn,
    wsi,
    wso,
    selectwir,
    capturewr,
    shiftwr,
    updatewr
);

  `include "mlg_rtr_params.vh"
  `include "mlg_rtr_regs.vh"

  localparam IN = RTR_INPUTS;
  localparam OUT = RTR_OUTPUTS;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;

  // Packet inputs and outputs
  input wire [IN*RTR_WORD_W-1:0] rin_tdata;
  input wire [IN-1:0] rin_tuser;
  input wire [IN-1:0] rin_tlast;
  input wire [IN-1:0] rin_tvalid;
  output wire [IN-1:0] rin_tready;
  output wire [OUT*RTR_WORD_W-1:0] rout_tdata;
  output wire [OUT*RTR_OUT_USER_W-1:0] rout_tuser;
  output wire [OUT-1:0] rout_tlast;
  output wire [OUT-1:0] rout_tvalid;
  input wire [OUT-1:0] rout_tready;

  // APB and interrupts
  input wire [RTR_REG_ADDR_W-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq_error;
  output wire irq_event;

  // Wrapper serial port
  input wire wrck;
  input wire wrstn;
  input wire wsi;
  output wire wso;
  input wire selectwir;
  input wire capturewr;
  input wire shiftwr;
  input wire updatewr;

  // Core reset. The core and the wrapper's W_SAFE logic take the same
  // synchronized release.
  wire core_rst_n;

  mlg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // Core side of the boundary cells
  wire wrp_force;
  wire [IN*RTR_WORD_W-1:0] core_rin_tdata;
  wire [IN-1:0] core_rin_tuser;
  wire [IN-1:0] core_rin_tlast;
  wire [IN-1:0] core_rin_tvalid;
  wire [IN-1:0] core_rin_tready;
  wire [OUT*RTR_WORD_W-1:0] core_rout_tdata;
  wire [OUT*RTR_OUT_USER_W-1:0] core_rout_tuser;
  wire [OUT-1:0] core_rout_tlast;
  wire [OUT-1:0] core_rout_tvalid;
  wire [OUT-1:0] core_rout_tready;
  wire [RTR_REG_ADDR_W-1:0] core_apb_paddr;
  wire core_apb_psel;
  wire core_apb_penable;
  wire core_apb_pwrite;
  wire [APB_DATA_W-1:0] core_apb_pwdata;
  wire [APB_STRB_W-1:0] core_apb_pstrb;
  wire [APB_PROT_W-1:0] core_apb_pprot;
  wire [APB_DATA_W-1:0] core_apb_prdata;
  wire core_apb_pready;
  wire core_apb_pslverr;
  wire core_irq_error;
  wire core_irq_event;

  mlg_rtr_core #(
      .RTR_INPUTS     (RTR_INPUTS),
      .RTR_OUTPUTS    (RTR_OUTPUTS),
      .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
  ) u_core (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .rin_tdata  (core_rin_tdata),
      .rin_tuser  (core_rin_tuser),
      .rin_tlast  (core_rin_tlast),
      .rin_tvalid (core_rin_tvalid),
      .rin_tready (core_rin_tready),
      .rout_tdata (core_rout_tdata),
      .rout_tuser (core_rout_tuser),
      .rout_tlast (core_rout_tlast),
      .rout_tvalid(core_rout_tvalid),
      .rout_tready(core_rout_tready),
      .apb_paddr  (core_apb_paddr),
      .apb_psel   (core_apb_psel),
      .apb_penable(core_apb_penable),
      .apb_pwrite (core_apb_pwrite),
      .apb_pwdata (core_apb_pwdata),
      .apb_pstrb  (core_apb_pstrb),
      .apb_pprot  (core_apb_pprot),
      .apb_prdata (core_apb_prdata),
      .apb_pready (core_apb_pready),
      .apb_pslverr(core_apb_pslverr),
      .irq_error  (core_irq_error),
      .irq_event  (core_irq_event),
      .wrp_force  (wrp_force)
  );

  mlg_rtr_wrapper #(
      .RTR_INPUTS (RTR_INPUTS),
      .RTR_OUTPUTS(RTR_OUTPUTS)
  ) u_wrapper (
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

endmodule
