// Places and release time of one router input's packet queue
//
// The real ingest and queue of one input run with two outputs and a ring of
// 256 ring words. The stream, the input enable, the route table and every
// output signal are free, except that an output marks done only an entry it
// has taken and not yet finished, and MAX_WORDS changes only while the input
// is disabled and empty. We check that valid and reserved entries never
// exceed the 16 places.
//
// We also watch one entry from its write. Once it and every older entry are
// done for both outputs it must leave within 16 cycles, and while an output
// stays closed it must be marked done for that output within 16 cycles unless
// the output has already taken it. For these two bounds the ingest can be cut
// to free packet ends that keep the places bound, which the first check
// proves.
module mlg_rtr_queue_bound_fv #(
    parameter bit INGEST  = 1,
    parameter bit RELEASE = 1,
    parameter int REACH   = 0,
    parameter bit GUIDE   = 0,
    parameter bit HELPERS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] rin_tdata,
    input logic        rin_tuser,
    input logic        rin_tlast,
    input logic        rin_tvalid,

    input logic         cfg_enable,
    input logic [  8:0] cfg_max_words,
    input logic [  1:0] cfg_default_route,
    input logic [ 15:0] cfg_route_valid,
    input logic [175:0] cfg_route_apid,
    input logic [175:0] cfg_route_mask,
    input logic [ 63:0] cfg_route_inputs,
    input logic [ 31:0] cfg_route_dest,

    input logic [1:0] sch_take,
    input logic [1:0] out_done,
    input logic [7:0] out_done_index,
    input logic [1:0] out_closed,
    input logic [1:0] out_poison_set,
    input logic [7:0] out_poison_index,
    input logic       wlk_poison_set,
    input logic [3:0] wlk_poison_index,

    input logic fv_pick,

    // Packet ends when the ingest is cut
    input logic [1:0] free_reserved,
    input logic       free_push,
    input logic [8:0] free_length,
    input logic [1:0] free_dest,
    input logic       free_rewind,
    input logic       free_wr_en
);

  localparam int OUT = 2;
  localparam int RING_ADDR_W = 8;
  localparam int DEPTH = 16;
  localparam int RELEASE_BOUND = 16;
  localparam int SWEEP_BOUND = 16;

  logic       rin_tready;
  logic       que_room;
  logic [7:0] que_wr_addr;
  logic [1:0] ing_reserved;
  logic       ing_push;
  logic [8:0] ing_push_length;
  logic [1:0] ing_push_dest;
  logic       ing_rewind;
  logic       ing_wr_en;
  logic       que_empty;

  // Ingest side: the real ingest, or free packet ends that keep its
  // contract once the places have been proved
  if (INGEST) begin : g_ingest
    mlg_rtr_ingest #(
        .RTR_OUTPUTS    (OUT),
        .RTR_RING_ADDR_W(RING_ADDR_W),
        .INPUT_INDEX    (0)
    ) u_ingest (
        .clk              (clk),
        .rst_n            (rst_n),
        .rin_tdata        (rin_tdata),
        .rin_tuser        (rin_tuser),
        .rin_tlast        (rin_tlast),
        .rin_tvalid       (rin_tvalid),
        .rin_tready       (rin_tready),
        .cfg_enable       (cfg_enable),
        .cfg_max_words    (cfg_max_words),
        .cfg_default_route(cfg_default_route),
        .cfg_route_valid  (cfg_route_valid),
        .cfg_route_apid   (cfg_route_apid),
        .cfg_route_mask   (cfg_route_mask),
        .cfg_route_inputs (cfg_route_inputs),
        .cfg_route_dest   (cfg_route_dest),
        .que_room         (que_room),
        .que_wr_addr      (que_wr_addr),
        .ing_reserved     (ing_reserved),
        .ing_push         (ing_push),
        .ing_push_length  (ing_push_length),
        .ing_push_dest    (ing_push_dest),
        .ing_rewind       (ing_rewind),
        .ing_wr_en        (ing_wr_en),
        .ing_wr_addr      (),
        .ing_wr_data      (),
        .ing_count_packet (),
        .ing_count_words  (),
        .ing_drop         (),
        .ing_tmr_fixes    ()
    );
  end else begin : g_free
    assign ing_reserved    = free_reserved;
    assign ing_push        = free_push;
    assign ing_push_length = free_length;
    assign ing_push_dest   = free_dest;
    assign ing_rewind      = free_rewind;
    assign ing_wr_en       = free_wr_en;
    assign rin_tready      = 1'b0;
    always_comb begin
      assume (6'(u_queue.que_valid_count) + 6'(free_reserved) <= 6'(DEPTH));
      if (free_push) assume (u_queue.que_valid_count < 5'(DEPTH));
      if (free_push) assume (free_length >= 9'd2 && free_length <= cfg_max_words);
    end
  end

  mlg_rtr_queue #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(RING_ADDR_W)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_max_words    (cfg_max_words),
      .ing_reserved     (ing_reserved),
      .ing_push         (ing_push),
      .ing_push_length  (ing_push_length),
      .ing_push_dest    (ing_push_dest),
      .ing_rewind       (ing_rewind),
      .ing_wr_en        (ing_wr_en),
      .que_room         (que_room),
      .que_wr_addr      (que_wr_addr),
      .sch_take         (sch_take),
      .out_done         (out_done),
      .out_done_index   (out_done_index),
      .out_closed       (out_closed),
      .out_poison_set   (out_poison_set),
      .out_poison_index (out_poison_index),
      .wlk_poison_set   (wlk_poison_set),
      .wlk_poison_index (wlk_poison_index),
      .que_head_valid   (),
      .que_head_index   (),
      .que_head_start   (),
      .que_head_length  (),
      .que_head_poisoned(),
      .que_flushed      (),
      .que_flushed_write(),
      .que_uncorrectable(),
      .que_entry_valid  (),
      .que_entry_start  (),
      .que_entry_length (),
      .que_release_index(),
      .que_empty        (que_empty),
      .que_tmr_fixes    ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Queue state
  logic [ 4:0] head;
  logic [ 4:0] tail;
  logic [ 9:0] send;
  logic [15:0] valid;
  logic [31:0] done;
  logic        release_now;
  assign head        = u_queue.que_head;
  assign tail        = u_queue.que_tail;
  assign send        = u_queue.que_send;
  assign valid       = u_queue.que_valid;
  assign done        = u_queue.que_done;
  assign release_now = u_queue.que_release;

  // Entries that output o has taken: from the head up to its send pointer
  function automatic logic taken(input logic [4:0] send_ptr, input logic [4:0] head_ptr,
                                 input logic [3:0] index);
    logic [4:0] offset;
    offset = 5'(index) - 5'(head_ptr[3:0]);
    offset = {1'b0, offset[3:0]};
    return offset < 5'(send_ptr - head_ptr);
  endfunction

  // MAX_WORDS within its register checks for this ring, changed only
  // while the input is disabled and empty, as the register block refuses
  // any other write
  logic       enable_q;
  logic       empty_q;
  logic [8:0] max_words_q;
  always_ff @(posedge clk) begin
    enable_q    <= cfg_enable;
    empty_q     <= que_empty;
    max_words_q <= cfg_max_words;
  end
  always_comb begin
    assume (cfg_max_words >= 9'd2 && cfg_max_words <= 9'd256);
    if (!fv_first && cfg_max_words != max_words_q) assume (!enable_q && empty_q);
  end

  // An output finishes only an entry that it has taken and not finished
  always_comb begin
    for (int o = 0; o < OUT; o++) begin
      if (out_done[o]) begin
        assume (valid[out_done_index[o*4+:4]]);
        assume (!done[out_done_index[o*4+:4]*OUT+o]);
        assume (taken(send[o*5+:5], head, out_done_index[o*4+:4]));
      end
    end
  end

  // The reach runs feed back-to-back packets of two words to fill the queue
  // in fewer steps
  logic word_one_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_one_q <= 1'b0;
    else if (rin_tvalid && rin_tready) word_one_q <= !word_one_q;
  end
  if (GUIDE) begin : g_guide
    always_comb begin
      assume (cfg_enable && cfg_max_words == 9'd2 && cfg_route_valid == '0);
      assume (rin_tvalid && rin_tuser == !word_one_q && rin_tlast == word_one_q);
      if (word_one_q)
        assume (rin_tdata[31:16] == 16'd1);
        else assume (rin_tdata[31:29] == 3'd0 && rin_tdata[26:16] != 11'h7FF);
    end
  end

  // Places
  logic [4:0] valid_count;
  assign valid_count = tail - head;
  always_comb begin
    if (rst_n && REACH == 0) begin
      assert (6'(valid_count) + 6'(ing_reserved) <= 6'(DEPTH));
      assert (5'($countones(valid)) == valid_count);
    end
  end

  // Helper invariants for the places induction: the valid entries run from
  // the head to the tail, and the ingest's hold and end flags line up with
  // its framing state
  if (HELPERS) begin : g_places_helpers
    logic [3:0] place_offset[DEPTH];
    for (genvar k = 0; k < DEPTH; k++) begin : g_offset
      assign place_offset[k] = 4'(k) - head[3:0];
    end
    always_comb begin
      if (rst_n && REACH == 0) begin
        assert (valid_count <= 5'(DEPTH));
        for (int k = 0; k < DEPTH; k++) assert (valid[k] == (5'(place_offset[k]) < valid_count));
      end
    end

    if (INGEST) begin : g_hold
      localparam logic [1:0] ST_PACKET = 2'd2;
      logic [1:0] state;
      logic       hold;
      logic       valid_s1;
      logic       user_s1;
      logic       last_s1;
      logic       held_end_s1;
      logic       enable_s1;
      logic       good_end_s2;
      logic       held_end_s2;
      assign state       = g_ingest.u_ingest.ing_state_q;
      assign hold        = g_ingest.u_ingest.ing_hold_q;
      assign valid_s1    = g_ingest.u_ingest.ing_valid_s1;
      assign user_s1     = g_ingest.u_ingest.ing_user_s1;
      assign last_s1     = g_ingest.u_ingest.ing_last_s1;
      assign held_end_s1 = g_ingest.u_ingest.ing_held_end_s1;
      assign enable_s1   = g_ingest.u_ingest.ing_enable_s1;
      assign good_end_s2 = g_ingest.u_ingest.ing_good_end_s2;
      assign held_end_s2 = g_ingest.u_ingest.ing_held_end_s2;
      always_comb begin
        if (rst_n && REACH == 0) begin
          if (held_end_s1) assert (valid_s1 && last_s1);
          if (good_end_s2) assert (held_end_s2);
          if (valid_s1 && user_s1 && !last_s1) assert (hold);
          if (state == ST_PACKET && enable_s1) begin
            if (valid_s1 && !user_s1) assert (held_end_s1 == last_s1);
            if (valid_s1 && !user_s1 && !last_s1) assert (hold);
            if (!valid_s1) assert (hold);
          end
        end
      end
    end
  end

  // The watched entry
  logic       watch_q;
  logic [3:0] entry_q;
  logic [4:0] ready_cycles_q;
  logic [4:0] sweep_cycles_q [OUT];
  logic       pick;
  assign pick = !watch_q && ing_push && fv_pick;

  // Every entry from the head up to the watched one is done for all outputs
  logic ready;
  always_comb begin
    logic [3:0] index;
    logic [3:0] distance;
    ready = watch_q;
    distance = entry_q - head[3:0];
    for (int k = 0; k < DEPTH; k++) begin
      index = head[3:0] + 4'(k);
      if (4'(k) <= distance && !(&done[index*OUT+:OUT])) ready = 1'b0;
    end
  end

  logic [OUT-1:0] sweep_wait;
  always_comb begin
    for (int o = 0; o < OUT; o++) begin
      sweep_wait[o] = watch_q && out_closed[o] && !done[entry_q*OUT+o] &&
          !taken(send[o*5+:5], head, entry_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q        <= 1'b0;
      entry_q        <= '0;
      ready_cycles_q <= '0;
      for (int o = 0; o < OUT; o++) sweep_cycles_q[o] <= '0;
    end else begin
      if (pick) begin
        watch_q <= 1'b1;
        entry_q <= tail[3:0];
      end else if (watch_q && release_now && head[3:0] == entry_q) begin
        watch_q <= 1'b0;
      end
      ready_cycles_q <= ready ? ready_cycles_q + 5'd1 : 5'd0;
      for (int o = 0; o < OUT; o++) begin
        sweep_cycles_q[o] <= sweep_wait[o] ? sweep_cycles_q[o] + 5'd1 : 5'd0;
      end
    end
  end

  always_comb begin
    if (rst_n && RELEASE && REACH == 0) begin
      if (watch_q) assert (valid[entry_q]);
      if (ready) assert (32'(ready_cycles_q) < RELEASE_BOUND);
      for (int o = 0; o < OUT; o++)
      if (sweep_wait[o]) assert (32'(sweep_cycles_q[o]) < SWEEP_BOUND);
    end
  end

  // Helper invariants for the induction: the valid entries are exactly those
  // from the head to the tail, every send pointer lies between them, and
  // each count has no more cycles left than places to pass
  if (RELEASE && HELPERS) begin : g_helpers
    logic [3:0] offset[DEPTH];
    for (genvar k = 0; k < DEPTH; k++) begin : g_offset
      assign offset[k] = 4'(k) - head[3:0];
    end
    always_comb begin
      if (rst_n) begin
        assert (valid_count <= 5'(DEPTH));
        for (int k = 0; k < DEPTH; k++) begin
          assert (valid[k] == (5'(offset[k]) < valid_count));
        end
        for (int o = 0; o < OUT; o++) begin
          assert (5'(send[o*5+:5] - head) <= valid_count);
          if (sweep_wait[o]) begin
            assert (32'(sweep_cycles_q[o]) + 32'(4'(entry_q - send[o*5+:4])) < SWEEP_BOUND);
          end
        end
        if (ready) assert (32'(ready_cycles_q) + 32'(4'(entry_q - head[3:0])) < RELEASE_BOUND);
        if (!ready) assert (ready_cycles_q == '0 || !watch_q);
      end
    end
  end

  // Reachability: each bound met exactly, which needs a full queue. Cover
  // runs of this depth take too long, so each reach run asserts that its
  // goal never happens and expects the bounded check to refute it.
  always_comb begin
    if (rst_n && REACH == 1) assert (!(32'(ready_cycles_q) == RELEASE_BOUND - 1 && ready));
    if (rst_n && REACH == 2) assert (!(32'(sweep_cycles_q[0]) == SWEEP_BOUND - 1 && sweep_wait[0]));
  end

endmodule
