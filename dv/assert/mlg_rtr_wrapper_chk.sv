// Bound checker of the router's test wrapper: W_SAFE forcing and handshakes
// that complete on both sides of the wrapper or on neither. The WIR has its
// own checker, bound with the detector's wrapper checks.

module mlg_rtr_wrapper_chk #(
    parameter IN  = 4,
    parameter OUT = 2
) (
    input logic           clk,
    input logic           rst_n,
    input logic           core_rst_n,
    input logic           wrp_force,
    input logic           wrp_in_test,
    input logic           wrp_out_test,
    // pins
    input logic [ IN-1:0] rin_tvalid,
    input logic [ IN-1:0] rin_tready,
    input logic [OUT-1:0] rout_tvalid,
    input logic [OUT-1:0] rout_tready,
    input logic           apb_psel,
    input logic           apb_penable,
    input logic           apb_pready,
    input logic           irq_error,
    input logic           irq_event,
    // core side
    input logic [ IN-1:0] core_rin_tvalid,
    input logic [ IN-1:0] core_rin_tready,
    input logic [OUT-1:0] core_rout_tvalid,
    input logic [OUT-1:0] core_rout_tready,
    input logic           core_apb_psel,
    input logic           core_apb_penable,
    input logic           core_apb_pready
);

  logic [IN+OUT:0] pin_fire;
  logic [IN+OUT:0] core_fire;
  logic functional;

  assign pin_fire = {
    rin_tvalid & rin_tready, rout_tvalid & rout_tready, apb_psel & apb_penable & apb_pready
  };
  assign core_fire = {
    core_rin_tvalid & core_rin_tready,
    core_rout_tvalid & core_rout_tready,
    core_apb_psel & core_apb_penable & core_apb_pready
  };
  assign functional = !wrp_in_test && !wrp_out_test;

  a_fire_both_sides :
  assert property (@(posedge clk) functional |-> pin_fire == core_fire)
  else $error("rtr wrapper: handshake on one side only, pins %b core %b", pin_fire, core_fire);

  // Forcing
  a_force_core :
  assert property (@(posedge clk) wrp_force |-> !core_rin_tvalid && !core_rout_tready)
  else $error("rtr wrapper: a valid or ready reaches the core in W_SAFE");

  a_force_pins :
  assert property (@(posedge clk) wrp_force && !wrp_out_test |->
      !rin_tready && !rout_tvalid && !irq_error && !irq_event)
  else $error("rtr wrapper: a valid, ready or interrupt reaches the pins in W_SAFE");

  a_no_force_in_test :
  assert property (@(posedge clk) !functional |-> !wrp_force)
  else $error("rtr wrapper: W_SAFE forcing in a test instruction");

  a_force_in_reset :
  assert property (@(posedge clk) functional && !core_rst_n |-> wrp_force && !core_apb_psel)
  else $error("rtr wrapper: forcing or APB hold released while the core is in reset");

  // APB: never take PSEL from an open access, and no access phase without
  // setup, counted from the core's own reset release
  logic apb_live;
  logic core_apb_open;

  assign apb_live = core_rst_n && functional;
  assign core_apb_open = core_apb_psel && !(core_apb_penable && core_apb_pready);

  a_apb_keep_open :
  assert property (@(posedge clk) disable iff (!rst_n) apb_live && $past(
      apb_live && core_apb_open
  ) && apb_psel |-> core_apb_psel)
  else $error("rtr wrapper: PSEL taken from an open APB access");

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_live && $past(
      apb_live && apb_psel
  ) && core_apb_psel && core_apb_penable |-> $past(
      core_apb_psel
  ))
  else $error("rtr wrapper: APB access phase without a setup phase at the core");

  c_safe_pending_stream :
  cover property (@(posedge clk) $rose(wrp_force) && (|rin_tvalid || |core_rout_tvalid));
  c_apb_replay :
  cover property (@(posedge clk) $fell(wrp_force) && apb_psel && apb_penable);

endmodule

bind mlg_rtr_wrapper mlg_rtr_wrapper_chk #(
    .IN (IN),
    .OUT(OUT)
) u_rtr_wrapper_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .wrp_force       (wrp_force),
    .wrp_in_test     (wrp_in_test),
    .wrp_out_test    (wrp_out_test),
    .rin_tvalid      (rin_tvalid),
    .rin_tready      (rin_tready),
    .rout_tvalid     (rout_tvalid),
    .rout_tready     (rout_tready),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pready      (apb_pready),
    .irq_error       (irq_error),
    .irq_event       (irq_event),
    .core_rin_tvalid (core_rin_tvalid),
    .core_rin_tready (core_rin_tready),
    .core_rout_tvalid(core_rout_tvalid),
    .core_rout_tready(core_rout_tready),
    .core_apb_psel   (core_apb_psel),
    .core_apb_penable(core_apb_penable),
    .core_apb_pready (core_apb_pready)
);
