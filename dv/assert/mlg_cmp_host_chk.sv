// Assertions for the compressor's register block

module mlg_cmp_host_chk #(
    parameter NUM_COUNTERS = 19
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       apb_psel,
    input logic                       apb_penable,
    input logic                       apb_pready,
    input logic                       apb_pslverr,
    input logic [                6:0] hst_err_status,
    input logic [                6:0] hst_err_enable,
    input logic [                6:0] hst_err_set,
    input logic [                1:0] hst_evt_status,
    input logic [                1:0] hst_evt_enable,
    input logic [                1:0] hst_evt_set,
    input logic                       irq_error,
    input logic                       irq_event,
    input logic                       wrp_force,
    input logic [               23:0] hst_holdoff_count,
    input logic                       hst_holdoff_hit,
    input logic [NUM_COUNTERS*32-1:0] hst_cnt_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // APB: two cycles per access, no error
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  a_ready_one_cycle :
  assert property (apb_pready |=> !apb_pready);
  a_access_completes :
  assert property (apb_psel && !apb_penable |=> apb_pready);
  a_no_error :
  assert property (!apb_pslverr);
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_started && !rst_n |-> !apb_pready && !irq_error && !irq_event);

  // Causes and interrupts
  a_error_cause_set :
  assert property (|hst_err_set |=> (hst_err_status & $past(hst_err_set)) == $past(hst_err_set));
  a_event_cause_set :
  assert property (|hst_evt_set |=> (hst_evt_status & $past(hst_evt_set)) == $past(hst_evt_set));
  a_irq_error :
  assert property (irq_error == |(hst_err_status & hst_err_enable));
  a_irq_event :
  assert property (irq_event == |(hst_evt_status & hst_evt_enable));

  // Hold-off
  a_forced_count_holds :
  assert property (wrp_force |=> $stable(hst_holdoff_count));
  a_no_event_forced :
  assert property (hst_holdoff_hit |-> !wrp_force);

  // Counters never go down
  generate
    for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
      a_counter_up :
      assert property (hst_cnt_q[counter*32+:32] >= $past(hst_cnt_q[counter*32+:32]));
    end
  endgenerate

endmodule

bind mlg_cmp_host mlg_cmp_host_chk #(
    .NUM_COUNTERS(NUM_COUNTERS)
) u_host_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .hst_err_status   (hst_err_status_r),
    .hst_err_enable   (hst_err_enable),
    .hst_err_set      (hst_err_set),
    .hst_evt_status   (hst_evt_status_r),
    .hst_evt_enable   (hst_evt_enable),
    .hst_evt_set      (hst_evt_set),
    .irq_error        (irq_error),
    .irq_event        (irq_event),
    .wrp_force        (wrp_force),
    .hst_holdoff_count(hst_holdoff_count_r),
    .hst_holdoff_hit  (hst_holdoff_hit),
    .hst_cnt_q        (hst_cnt_q)
);
