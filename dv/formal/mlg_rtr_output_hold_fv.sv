// Presented word of a router output held under backpressure
//
// One output with every input free: the scheduler's choice, the queue's
// poisoned flags, ring data, slot phase, W_SAFE, enable, hold-off limit and
// ready. While rout_tvalid is high and rout_tready low, the next cycle must
// present the same word with the same flags, whether the output flushes, is
// disabled or neither.
module mlg_rtr_output_hold_fv (
    input logic clk,
    input logic rst_n,

    input logic        slot_phase,
    input logic        sch_next_valid,
    input logic [ 1:0] sch_next_input,
    input logic [ 3:0] sch_next_index,
    input logic [ 2:0] sch_next_start,
    input logic [ 8:0] sch_next_length,
    input logic        sch_next_poisoned,
    input logic [15:0] que_entry_poisoned,
    input logic [71:0] ring_rd_data,
    input logic        wrp_force,
    input logic        cfg_out_enable,
    input logic [23:0] cfg_holdoff,
    input logic        rout_tready
);

  localparam int RING_ADDR_W = 3;

  logic [31:0] rout_tdata;
  logic [ 1:0] rout_tuser;
  logic        rout_tlast;
  logic        rout_tvalid;
  logic        out_closed;
  logic        out_count_flush;

  mlg_rtr_output #(
      .RTR_INPUTS     (1),
      .RTR_RING_ADDR_W(RING_ADDR_W),
      .OUTPUT_INDEX   (0)
  ) u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_phase        (slot_phase),
      .sch_next_valid    (sch_next_valid),
      .sch_next_input    (sch_next_input),
      .sch_next_index    (sch_next_index),
      .sch_next_start    (sch_next_start),
      .sch_next_length   (sch_next_length),
      .sch_next_poisoned (sch_next_poisoned),
      .out_next_take     (),
      .que_entry_poisoned(que_entry_poisoned),
      .out_rd_en         (),
      .out_rd_addr       (),
      .ring_rd_data      (ring_rd_data),
      .out_fix_en        (),
      .out_fix_addr      (),
      .out_fix_data      (),
      .out_fix_index     (),
      .out_poison_set    (),
      .out_poison_index  (),
      .out_done          (),
      .out_done_index    (),
      .out_closed        (out_closed),
      .wrp_force         (wrp_force),
      .cfg_out_enable    (cfg_out_enable),
      .cfg_holdoff       (cfg_holdoff),
      .rout_tdata        (rout_tdata),
      .rout_tuser        (rout_tuser),
      .rout_tlast        (rout_tlast),
      .rout_tvalid       (rout_tvalid),
      .rout_tready       (rout_tready),
      .out_count_packet  (),
      .out_count_word    (),
      .out_count_poisoned(),
      .out_count_flush   (out_count_flush),
      .out_count_flushed (),
      .out_tmr_fixes     ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Word presented and not accepted in the cycle before
  logic        stalled_q;
  logic [31:0] data_q;
  logic [ 1:0] user_q;
  logic        last_q;
  logic        flushed_q;
  logic        disabled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q  <= 1'b0;
      data_q     <= '0;
      user_q     <= '0;
      last_q     <= 1'b0;
      flushed_q  <= 1'b0;
      disabled_q <= 1'b0;
    end else begin
      stalled_q <= rout_tvalid && !rout_tready;
      data_q    <= rout_tdata;
      user_q    <= rout_tuser;
      last_q    <= rout_tlast;
      if (!(rout_tvalid && !rout_tready)) begin
        flushed_q  <= 1'b0;
        disabled_q <= 1'b0;
      end else begin
        if (u_output.out_flush_start) flushed_q <= 1'b1;
        if (!cfg_out_enable) disabled_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      assert (rout_tvalid);
      assert (rout_tdata == data_q);
      assert (rout_tuser == user_q);
      assert (rout_tlast == last_q);
    end
  end

  // Reachability: a word held through a flush and through a disable, each
  // until it is accepted, and then a new packet after the flush
  always_comb begin
    if (rst_n) begin
      cover (stalled_q && flushed_q && rout_tvalid && rout_tready && !rout_tlast);
      cover (stalled_q && disabled_q && rout_tvalid && rout_tready && !rout_tlast);
    end
  end

endmodule
