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

// Order of every packet through every output. We keep what each ingest wrote
// to its ring and a push number per queue entry. A packet that an output
// starts must come after the last one it started from the same input, and
// its words must leave in order from the ring words of its entry, with tlast
// on word L - 1 only. A word that differs from what was written must end in a
// poisoned packet. An entry may leave the queue unsent by a destination only
// if that output was closed at some time since the entry was written.
module mlg_rtr_order_props_chk #(
    parameter int IN  = 4,
    parameter int OUT = 2,
    parameter int AW  = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic [   OUT-1:0] out_closed,
    input logic [32*OUT-1:0] rout_tdata,
    input logic [ 2*OUT-1:0] rout_tuser,
    input logic [   OUT-1:0] rout_tlast,
    input logic [   OUT-1:0] rout_tvalid,
    input logic [   OUT-1:0] rout_tready
);

  localparam int DEPTH = 16;
  localparam int RING_WORDS = 1 << AW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ring contents, entry fields and push numbers of every input
  logic [63:0] written[IN][RING_WORDS];
  logic [31:0] pushes_q[IN];
  logic [31:0] order_q[IN][DEPTH];
  logic [AW-1:0] entry_start[IN][DEPTH];
  logic [8:0] entry_length[IN][DEPTH];
  logic [OUT-1:0] entry_dest[IN][DEPTH];
  logic entry_valid[IN][DEPTH];
  logic [OUT-1:0] closed_since_q[IN][DEPTH];
  logic [OUT-1:0] sent_q[IN][DEPTH];

  // New packet at each output
  logic [OUT-1:0] held_q;
  logic [OUT-1:0] new_start;
  logic [1:0] front_input[OUT];
  logic [3:0] front_index[OUT];

  for (genvar o = 0; o < OUT; o++) begin : g_front
    assign front_input[o] = g_output[o].u_output.out_front_input;
    assign front_index[o] = g_output[o].u_output.out_front_index;
    assign new_start[o]   = rout_tvalid[o] && rout_tuser[2*o] && !held_q[o];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else held_q <= rout_tvalid & ~rout_tready;
  end

  for (genvar i = 0; i < IN; i++) begin : g_in
    logic       push;
    logic [3:0] tail;
    logic       release_now;
    logic [3:0] release_index;
    assign push          = g_input[i].ing_push;
    assign tail          = g_input[i].u_queue.que_tail[3:0];
    assign release_now   = g_input[i].u_queue.que_release;
    assign release_index = g_input[i].u_queue.que_release_index;

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      assign entry_start[i][e]  = g_input[i].que_entry_start[e*AW+:AW];
      assign entry_length[i][e] = g_input[i].que_entry_length[e*9+:9];
      assign entry_dest[i][e]   = g_input[i].u_queue.que_dest[e*OUT+:OUT];
      assign entry_valid[i][e]  = g_input[i].que_entry_valid[e];
    end

    always_ff @(posedge clk) begin
      if (g_input[i].ing_wr_en) written[i][g_input[i].ing_wr_addr] <= g_input[i].ing_wr_data[63:0];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushes_q[i] <= '0;
        for (int e = 0; e < DEPTH; e++) begin
          closed_since_q[i][e] <= '0;
          sent_q[i][e]         <= '0;
        end
      end else begin
        for (int e = 0; e < DEPTH; e++) begin
          closed_since_q[i][e] <= closed_since_q[i][e] | out_closed;
          for (int o = 0; o < OUT; o++) begin
            if (new_start[o] && front_input[o] == 2'(i) && front_index[o] == 4'(e))
              sent_q[i][e][o] <= 1'b1;
          end
        end
        if (push) begin
          pushes_q[i] <= pushes_q[i] + 1;
          order_q[i][tail] <= pushes_q[i];
          closed_since_q[i][tail] <= out_closed;
          sent_q[i][tail] <= '0;
        end
      end
    end

    // Unsent only after a close
    for (genvar o = 0; o < OUT; o++) begin : g_release
      a_release_sent :
      assert property (release_now && entry_dest[i][release_index][o] |->
                       sent_q[i][release_index][o] || closed_since_q[i][release_index][o]);
    end
  end

  for (genvar o = 0; o < OUT; o++) begin : g_out
    logic        accept;
    logic [31:0] tdata;
    assign accept = rout_tvalid[o] && rout_tready[o];
    assign tdata  = rout_tdata[32*o+:32];

    // Packet at the port
    logic [1:0] input_q;
    logic [AW-1:0] start_q;
    logic [8:0] length_q;
    logic [8:0] position_q;
    logic changed_q;
    logic [1:0] packet_input;
    logic [AW-1:0] packet_start;
    logic [8:0] packet_length;
    logic [8:0] position;
    logic changed;
    logic [8:0] pair_offset;
    logic [63:0] pair;
    logic [31:0] expected;

    always_comb begin
      packet_input  = new_start[o] ? front_input[o] : input_q;
      packet_start  = new_start[o] ? entry_start[front_input[o]][front_index[o]] : start_q;
      packet_length = new_start[o] ? entry_length[front_input[o]][front_index[o]] : length_q;
      position      = new_start[o] ? '0 : position_q;
      changed       = new_start[o] ? 1'b0 : changed_q;
      pair_offset   = position >> 1;
      pair          = written[packet_input][packet_start+pair_offset[AW-1:0]];
      expected      = position[0] ? pair[63:32] : pair[31:0];
    end

    // Push number of the last packet started from each input
    logic [IN-1:0] started_q;
    logic [  31:0] last_order_q[IN];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q  <= '0;
        input_q    <= '0;
        start_q    <= '0;
        length_q   <= '0;
        position_q <= '0;
        changed_q  <= 1'b0;
      end else begin
        if (new_start[o]) begin
          started_q[front_input[o]]    <= 1'b1;
          last_order_q[front_input[o]] <= order_q[front_input[o]][front_index[o]];
          input_q                      <= front_input[o];
          start_q                      <= packet_start;
          length_q                     <= packet_length;
        end
        position_q <= position;
        changed_q  <= changed;
        if (accept) begin
          position_q <= position + 9'd1;
          changed_q  <= changed || tdata != expected;
        end
      end
    end

    a_packet_order :
    assert property (new_start[o] && started_q[front_input[o]] |->
                     order_q[front_input[o]][front_index[o]] > last_order_q[front_input[o]]);
    a_start_entry :
    assert property (new_start[o] |-> entry_valid[front_input[o]][front_index[o]] &&
                     entry_dest[front_input[o]][front_index[o]][o]);
    a_word_count :
    assert property (accept |-> position < packet_length && rout_tlast[o] == (position == packet_length - 9'd1));
    a_word_kept :
    assert property (accept && rout_tlast[o] && (changed || tdata != expected) |-> rout_tuser[2*o+1]);
  end

endmodule

bind mlg_rtr_core mlg_rtr_order_props_chk #(
    .IN (RTR_INPUTS),
    .OUT(RTR_OUTPUTS),
    .AW (RTR_RING_ADDR_W)
) u_order_props_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_closed (out_closed),
    .rout_tdata (rout_tdata),
    .rout_tuser (rout_tuser),
    .rout_tlast (rout_tlast),
    .rout_tvalid(rout_tvalid),
    .rout_tready(rout_tready)
);
