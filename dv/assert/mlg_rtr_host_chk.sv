// Assertions for the router's register block

module mlg_rtr_host_chk #(
    parameter IN = 4,
    parameter OUT = 2,
    parameter CONFIG_W = 1,
    parameter MAX_WORDS_LIMIT = 256,
    parameter IN_COUNTERS = 12,
    parameter OUT_COUNTERS = 5,
    parameter GLOBAL_COUNTERS = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic [                   31:0] apb_prdata,
    input logic [           CONFIG_W-1:0] hst_config,
    input logic [               IN*9-1:0] cfg_max_words,
    input logic [          OUT*IN*12-1:0] cfg_quantum,
    input logic [                    5:0] hst_err_status,
    input logic [                    5:0] hst_err_enable,
    input logic [                    5:0] hst_err_set,
    input logic [                OUT-1:0] hst_evt_status,
    input logic [                OUT-1:0] hst_evt_enable,
    input logic [                OUT-1:0] hst_evt_set,
    input logic                           irq_error,
    input logic                           irq_event,
    input logic [  IN*IN_COUNTERS*32-1:0] hst_in_cnt_q,
    input logic [OUT*OUT_COUNTERS*32-1:0] hst_out_cnt_q,
    input logic [ GLOBAL_COUNTERS*32-1:0] hst_global_cnt_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // APB: two cycles per access, responses only in the access phase
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);
  a_ready_one_cycle :
  assert property (apb_pready |=> !apb_pready);
  a_access_completes :
  assert property (apb_psel && !apb_penable |=> apb_pready);
  a_error_with_ready :
  assert property (apb_pslverr |-> apb_pready && apb_pwrite);
  a_read_data_quiet :
  assert property (apb_pready && apb_pwrite |-> apb_prdata == '0);
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_started && !rst_n |->
      !apb_pready && !apb_pslverr && !irq_error && !irq_event);

  // A refused write changes no configuration
  a_refused_write_ignored :
  assert property (apb_pready && apb_pslverr |=> $stable(hst_config));

  // MAX_WORDS stays within its limits and below every quantum of its input
  generate
    for (genvar input_index = 0; input_index < IN; input_index++) begin : g_input
      a_max_words_range :
      assert property (cfg_max_words[input_index*9+:9] >= 2 &&
          cfg_max_words[input_index*9+:9] <= MAX_WORDS_LIMIT);
      for (genvar output_index = 0; output_index < OUT; output_index++) begin : g_output
        a_quantum_covers_max_words :
        assert property (cfg_max_words[input_index*9+:9] <=
            cfg_quantum[(output_index*IN+input_index)*12+:12]);
      end
    end
  endgenerate

  // Causes and interrupts
  a_error_cause_set :
  assert property (|hst_err_set |=> (hst_err_status & $past(hst_err_set)) == $past(hst_err_set));
  a_event_cause_set :
  assert property (|hst_evt_set |=> (hst_evt_status & $past(hst_evt_set)) == $past(hst_evt_set));
  a_irq_error :
  assert property (irq_error == |(hst_err_status & hst_err_enable));
  a_irq_event :
  assert property (irq_event == |(hst_evt_status & hst_evt_enable));

  // Counters never go down
  generate
    for (genvar counter = 0; counter < IN * IN_COUNTERS; counter++) begin : g_in_counter
      a_counter_up :
      assert property (hst_in_cnt_q[counter*32+:32] >= $past(hst_in_cnt_q[counter*32+:32]));
    end
    for (genvar counter = 0; counter < OUT * OUT_COUNTERS; counter++) begin : g_out_counter
      a_counter_up :
      assert property (hst_out_cnt_q[counter*32+:32] >= $past(hst_out_cnt_q[counter*32+:32]));
    end
    for (genvar counter = 0; counter < GLOBAL_COUNTERS; counter++) begin : g_global_counter
      a_counter_up :
      assert property (hst_global_cnt_q[counter*32+:32] >= $past(hst_global_cnt_q[counter*32+:32]));
    end
  endgenerate

  c_refused :
  cover property (apb_pready && apb_pslverr);

endmodule

bind mlg_rtr_host mlg_rtr_host_chk #(
    .IN(IN),
    .OUT(OUT),
    .CONFIG_W       (IN + OUT + IN * 9 + OUT * 24 + IN * 2 + OUT * IN * 12 + 16 * (1 + 11 + 11 + 4 + 2) +
                     6 + OUT),
    .MAX_WORDS_LIMIT(((1 << RTR_RING_ADDR_W) < 256) ? (1 << RTR_RING_ADDR_W) : 256),
    .IN_COUNTERS(IN_COUNTERS),
    .OUT_COUNTERS(OUT_COUNTERS),
    .GLOBAL_COUNTERS(GLOBAL_COUNTERS)
) u_rtr_host_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .apb_prdata(apb_prdata),
    .hst_config({
      cfg_in_enable,
      cfg_out_enable,
      cfg_max_words,
      cfg_holdoff,
      cfg_default_route,
      cfg_quantum,
      cfg_route_valid,
      cfg_route_apid,
      cfg_route_mask,
      cfg_route_inputs,
      cfg_route_dest,
      hst_err_enable,
      hst_evt_enable
    }),
    .cfg_max_words(cfg_max_words),
    .cfg_quantum(cfg_quantum),
    .hst_err_status(hst_err_status_r),
    .hst_err_enable(hst_err_enable),
    .hst_err_set(hst_err_set),
    .hst_evt_status(hst_evt_status_r),
    .hst_evt_enable(hst_evt_enable),
    .hst_evt_set(hst_evt_set),
    .irq_error(irq_error),
    .irq_event(irq_event),
    .hst_in_cnt_q(hst_in_cnt_q),
    .hst_out_cnt_q(hst_out_cnt_q),
    .hst_global_cnt_q(hst_global_cnt_q)
);
