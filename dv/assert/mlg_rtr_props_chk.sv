// Ring ownership, queue release and service bound of the router

// Ring words of one input: the ingest writes only words that no valid entry
// owns, and a write-back only restores the word that the ingest wrote there.
module mlg_rtr_ring_props_chk #(
    parameter int AW = 9,
    parameter int LEN_W = 9
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ing_wr_en,
    input logic [      AW-1:0] ing_wr_addr,
    input logic [        71:0] ing_wr_data,
    input logic                ram_wr_en,
    input logic [      AW-1:0] ram_wr_addr,
    input logic [        71:0] ram_wr_data,
    input logic [        15:0] que_entry_valid,
    input logic [   16*AW-1:0] que_entry_start,
    input logic [16*LEN_W-1:0] que_entry_length
);

  localparam int DEPTH = 1 << AW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Words of each valid entry
  logic [15:0] owned;
  always_comb begin
    for (int e = 0; e < 16; e++) begin
      logic [AW-1:0] offset;
      logic [LEN_W-1:0] pairs;
      offset = ing_wr_addr - que_entry_start[e*AW+:AW];
      pairs = (que_entry_length[e*LEN_W+:LEN_W] + LEN_W'(1)) >> 1;
      owned[e] = que_entry_valid[e] && 32'(offset) < 32'(pairs);
    end
  end

  // What the ingest last wrote at each address
  logic [71:0] written[DEPTH];
  logic [DEPTH-1:0] known;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (ing_wr_en) begin
      written[ing_wr_addr] <= ing_wr_data;
      known[ing_wr_addr]   <= 1'b1;
    end
  end

  a_ingest_free_word :
  assert property (ing_wr_en |-> owned == '0);
  a_write_back_restores :
  assert property (ram_wr_en && !ing_wr_en && known[ram_wr_addr] |->
                   ram_wr_data == written[ram_wr_addr]);

endmodule

bind mlg_rtr_walk mlg_rtr_ring_props_chk #(
    .AW   (RTR_RING_ADDR_W),
    .LEN_W(RTR_LENGTH_W)
) u_ring_props_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_wr_en       (ing_wr_en),
    .ing_wr_addr     (ing_wr_addr),
    .ing_wr_data     (ing_wr_data),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_addr     (ram_wr_addr),
    .ram_wr_data     (ram_wr_data),
    .que_entry_valid (que_entry_valid),
    .que_entry_start (que_entry_start),
    .que_entry_length(que_entry_length)
);

// Release of queue entries: oldest first, one per cycle, and the close sweep
// marks one entry per cycle.
module mlg_rtr_queue_props_chk #(
    parameter int OUT = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       4:0] que_head,
    input logic [ OUT*5-1:0] que_send,
    input logic [      15:0] que_valid,
    input logic [16*OUT-1:0] que_done,
    input logic [   OUT-1:0] out_closed
);

  localparam int DEPTH = 16;
  localparam int RELEASE_BOUND = 16;
  localparam int SWEEP_BOUND = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Entry e and every older one are done for every output
  logic [DEPTH-1:0] ready;
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [3:0] distance;
      logic [3:0] index;
      distance = 4'(e) - que_head[3:0];
      ready[e] = que_valid[e];
      for (int k = 0; k < DEPTH; k++) begin
        index = 4'(k) + que_head[3:0];
        if (4'(k) <= distance && !(&que_done[index*OUT+:OUT])) ready[e] = 1'b0;
      end
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    a_release_bound :
    assert property (ready[e] |-> ##[1:RELEASE_BOUND] !que_valid[e]);

    for (genvar o = 0; o < OUT; o++) begin : g_out
      // Not yet taken by output o: at or past its send pointer
      logic [3:0] distance;
      logic [4:0] passed;
      logic untaken;
      assign distance = 4'(e) - que_head[3:0];
      assign passed   = que_send[o*5+:5] - que_head;
      assign untaken  = {1'b0, distance} >= passed;
      a_sweep_bound :
      assert property (que_valid[e] && untaken && out_closed[o] && !que_done[e*OUT+o] |->
                       ##[1:SWEEP_BOUND] (que_done[e*OUT+o] || !que_valid[e] || !out_closed[o]));
    end
  end

endmodule

bind mlg_rtr_queue mlg_rtr_queue_props_chk #(
    .OUT(RTR_OUTPUTS)
) u_queue_props_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .que_head  (que_head),
    .que_send  (que_send),
    .que_valid (que_valid),
    .que_done  (que_done),
    .out_closed(out_closed)
);

// Service bound of every input at every output while the output stays open
// and ready. The wait starts when another input takes a packet while this
// input's head waits, or when this input's head appears while the last take
// was another input's. Both come a few cycles after the end of the turn that
// the specification counts from, so the check is slightly weaker than the
// bound itself.
module mlg_rtr_service_props_chk #(
    parameter int IN  = 4,
    parameter int OUT = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [   IN*OUT-1:0] que_head_valid,
    input logic [   OUT*IN-1:0] sch_take,
    input logic [      OUT-1:0] out_closed,
    input logic [      OUT-1:0] rout_tvalid,
    input logic [    2*OUT-1:0] rout_tuser,
    input logic [      OUT-1:0] rout_tready,
    input logic [     IN*9-1:0] cfg_max_words,
    input logic [OUT*IN*12-1:0] cfg_quantum
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar o = 0; o < OUT; o++) begin : g_out
    logic [1:0] front_input;
    assign front_input = g_output[o].u_output.out_front_input;

    // Input of the last take
    logic [1:0] last_take_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) last_take_q <= '0;
      else for (int i = 0; i < IN; i++) if (sch_take[o*IN+i]) last_take_q <= 2'(i);
    end

    for (genvar i = 0; i < IN; i++) begin : g_in
      // B = sum over the other inputs of W + floor(W / 3), plus 8 N
      logic [15:0] bound;
      always_comb begin
        bound = 16'(8 * IN);
        for (int j = 0; j < IN; j++) begin
          logic [15:0] turn_words;
          turn_words = 16'(cfg_quantum[(o*IN+j)*12+:12]) + 16'(cfg_max_words[j*9+:9]) - 16'd1;
          if (j != i) bound = bound + turn_words + turn_words / 16'd3;
        end
      end

      logic waits;
      logic other_take;
      logic start;
      logic presented;
      logic steady;
      assign waits = que_head_valid[i*OUT+o];
      assign other_take = |(sch_take[o*IN+:IN] & ~(IN'(1) << i));
      assign start = waits && (other_take || (!$past(waits) && last_take_q != 2'(i)));
      assign presented = rout_tvalid[o] && rout_tuser[2*o] && front_input == 2'(i);
      assign steady = !out_closed[o] && rout_tready[o];

      // Cycles since the wait started, while the output stays open and ready
      logic        timing_q;
      logic [15:0] cycles_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          timing_q <= 1'b0;
          cycles_q <= '0;
        end else if (presented || !steady) begin
          timing_q <= 1'b0;
          cycles_q <= '0;
        end else if (timing_q) begin
          cycles_q <= cycles_q + 16'd1;
        end else if (start) begin
          timing_q <= 1'b1;
          cycles_q <= 16'd1;
        end
      end

      a_service_bound :
      assert property (timing_q |-> cycles_q <= bound);
    end
  end

endmodule

bind mlg_rtr_core mlg_rtr_service_props_chk #(
    .IN (RTR_INPUTS),
    .OUT(RTR_OUTPUTS)
) u_service_props_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .que_head_valid(que_head_valid),
    .sch_take      (sch_take),
    .out_closed    (out_closed),
    .rout_tvalid   (rout_tvalid),
    .rout_tuser    (rout_tuser),
    .rout_tready   (rout_tready),
    .cfg_max_words (cfg_max_words),
    .cfg_quantum   (cfg_quantum)
);
