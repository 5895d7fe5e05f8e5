// Lossless tile compressor block: mlg_cmp_core inside its P1500 test wrapper
module mlg_cmp_top (
    clk,
    rst_n,
    til_tdata,
    til_tuser,
    til_tlast,
    til_tvalid,
    til_tready,
    pkt_tdata,
    pkt_tuser,
    pkt_tlast,
    pkt_tvalid,
    pkt_tready,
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

  `include "mlg_cmp_params.vh"
  `include "mlg_cmp_regs.vh"

  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;

  // Tile input and packet output
  input wire [CMP_BEAT_W-1:0] til_tdata;
  input wire til_tuser;
  input wire til_tlast;
  input wire til_tvalid;
  output wire til_tready;
  output wire [CMP_WORD_W-1:0] pkt_tdata;
  output wire pkt_tuser;
  output wire pkt_tlast;
  output wire pkt_tvalid;
  input wire pkt_tready;

  // APB and interrupts
  input wire [CMP_REG_ADDR_W-1:0] apb_paddr;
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
  // synchronized release, as in the detector.
  wire core_rst_n;

  mlg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // Core side of the boundary cells
  wire wrp_force;
  wire [CMP_BEAT_W-1:0] core_til_tdata;
  wire core_til_tuser;
  wire core_til_tlast;
  wire core_til_tvalid;
  wire core_til_tready;
  wire [CMP_WORD_W-1:0] core_pkt_tdata;
  wire core_pkt_tuser;
  wire core_pkt_tlast;
  wire core_pkt_tvalid;
  wire core_pkt_tready;
  wire [CMP_REG_ADDR_W-1:0] core_apb_paddr;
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

  mlg_cmp_core u_core (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .til_tdata  (core_til_tdata),
      .til_tuser  (core_til_tuser),
      .til_tlast  (core_til_tlast),
      .til_tvalid (core_til_tvalid),
      .til_tready (core_til_tready),
      .pkt_tdata  (core_pkt_tdata),
      .pkt_tuser  (core_pkt_tuser),
      .pkt_tlast  (core_pkt_tlast),
      .pkt_tvalid (core_pkt_tvalid),
      .pkt_tready (core_pkt_tready),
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

  mlg_cmp_wrapper u_wrapper (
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

endmodule
