// W_SAFE forcing in the clk domain. The select from the WIR passes mlg_sync
// and then drives every handshake force directly, so both sides of a
// handshake switch on the same clk edge. APB is held only between accesses,
// and a held access is replayed to the core with a fresh setup phase.
module mlg_wrapper_safe (
    input  wire clk,
    input  wire rst_n,
    input  wire core_rst_n,
    input  wire wrp_safe_sel,
    input  wire wrp_test_sel,
    input  wire apb_psel_pin,
    input  wire apb_penable_pin,
    input  wire apb_pready_core,
    output wire wrp_force,
    output wire apb_psel_core,
    output wire apb_penable_core,
    output wire apb_pready_pin
);

  wire safe_active;
  wire safe_force;
  reg  safe_apb_busy_r;
  reg  safe_apb_held_r;

  // The synchronizer is set, not cleared, by rst_n, so a W_SAFE select holds
  // through a core reset without a gap.
  mlg_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_safe_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (wrp_safe_sel),
      .sync_out(safe_active)
  );

  // Through a core reset the forcing follows the core's own synchronized
  // reset, because the synchronizer above may resolve the release of rst_n
  // one edge earlier, and the APB replay must not reach a core still in
  // reset. The test instructions turn the forcing off at once, since clk only
  // pulses there and the core must see the WBR from the first pulse.
  assign safe_force = (safe_active | ~core_rst_n) & ~wrp_test_sel;

  // APB hold and replay
  wire safe_apb_hold = safe_force & ~safe_apb_busy_r;
  wire safe_apb_replay = safe_apb_held_r & ~safe_apb_hold & ~wrp_test_sel;

  assign apb_psel_core = apb_psel_pin & ~safe_apb_hold;
  assign apb_penable_core = apb_penable_pin & ~safe_apb_hold & ~safe_apb_replay;
  assign apb_pready_pin = apb_pready_core & ~safe_apb_hold & ~safe_apb_replay;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      safe_apb_busy_r <= 1'b0;
      safe_apb_held_r <= 1'b1;
    end else begin
      safe_apb_busy_r <= apb_psel_core & ~(apb_penable_core & apb_pready_core);
      safe_apb_held_r <= safe_apb_hold;
    end
  end

  assign wrp_force = safe_force;

endmodule
