// Assertions for a router ring's port arbiter, walk and write-back queue

module mlg_rtr_walk_chk #(
    parameter RTR_OUTPUTS = 2,
    parameter RTR_RING_ADDR_W = 9
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   slot_phase,
    input logic                                   ing_wr_en,
    input logic [            RTR_RING_ADDR_W-1:0] ing_wr_addr,
    input logic [                           71:0] ing_wr_data,
    input logic [                RTR_OUTPUTS-1:0] out_rd_en,
    input logic [RTR_OUTPUTS*RTR_RING_ADDR_W-1:0] out_rd_addr,
    input logic [                RTR_OUTPUTS-1:0] out_fix_en,
    input logic                                   ram_wr_en,
    input logic [            RTR_RING_ADDR_W-1:0] ram_wr_addr,
    input logic [                           71:0] ram_wr_data,
    input logic                                   ram_rd_en,
    input logic [            RTR_RING_ADDR_W-1:0] ram_rd_addr,
    input logic                                   wlk_issue,
    input logic                                   wlk_out_read,
    input logic                                   wlk_wb_issue,
    input logic [                            1:0] wlk_slot_valid,
    input logic [          2*RTR_RING_ADDR_W-1:0] wlk_slot_addr,
    input logic [                            1:0] wlk_corrected,
    input logic                                   wlk_report_push,
    input logic                                   wlk_find_push
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Port A: the ingest always wins, write-backs only in the cycles it leaves
  a_ingest_wins :
  assert property (ing_wr_en |-> ram_wr_en && ram_wr_addr == ing_wr_addr && ram_wr_data == ing_wr_data);
  a_write_back_alone :
  assert property (wlk_wb_issue |-> !ing_wr_en);
  a_write_back_not_read :
  assert property (wlk_wb_issue |-> !(ram_rd_en && ram_rd_addr == ram_wr_addr));

  // Port B: outputs only in their own phase, and served there
  genvar reader;
  generate
    for (reader = 0; reader < RTR_OUTPUTS; reader = reader + 1) begin : g_reader
      a_own_phase :
      assert property (out_rd_en[reader] |-> slot_phase == reader[0]);
      a_read_served :
      assert property (out_rd_en[reader] |-> ram_rd_en &&
          ram_rd_addr == out_rd_addr[reader*RTR_RING_ADDR_W+:RTR_RING_ADDR_W]);
    end
  endgenerate
  a_walk_in_free_slot :
  assert property (wlk_issue |-> !wlk_out_read);
  a_one_report :
  assert property ($onehot0(out_fix_en));

  // Write-back queue: two words never pending for one address, counts
  // only for what was queued
  a_slots_distinct :
  assert property (&wlk_slot_valid |-> wlk_slot_addr[RTR_RING_ADDR_W-1:0] !=
      wlk_slot_addr[2*RTR_RING_ADDR_W-1:RTR_RING_ADDR_W]);
  a_corrected_count :
  assert property (wlk_corrected == $past(2'(wlk_report_push) + 2'(wlk_find_push)));

endmodule

bind mlg_rtr_walk mlg_rtr_walk_chk #(
    .RTR_OUTPUTS    (RTR_OUTPUTS),
    .RTR_RING_ADDR_W(RTR_RING_ADDR_W)
) u_walk_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_phase     (slot_phase),
    .ing_wr_en      (ing_wr_en),
    .ing_wr_addr    (ing_wr_addr),
    .ing_wr_data    (ing_wr_data),
    .out_rd_en      (out_rd_en),
    .out_rd_addr    (out_rd_addr),
    .out_fix_en     (out_fix_en),
    .ram_wr_en      (ram_wr_en),
    .ram_wr_addr    (ram_wr_addr),
    .ram_wr_data    (ram_wr_data),
    .ram_rd_en      (ram_rd_en),
    .ram_rd_addr    (ram_rd_addr),
    .wlk_issue      (wlk_issue),
    .wlk_out_read   (wlk_out_read),
    .wlk_wb_issue   (wlk_wb_issue),
    .wlk_slot_valid (wlk_slot_valid_r),
    .wlk_slot_addr  (wlk_slot_addr_r),
    .wlk_corrected  (wlk_corrected),
    .wlk_report_push(wlk_report_push),
    .wlk_find_push  (wlk_find_push)
);
