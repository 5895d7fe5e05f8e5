// Ring words of one router input through one output
//
// One input and one output with the real ingest, queue, walk, scheduler and
// output run on a free stream, input enable and rout_tready, with the route
// table empty so that every packet takes the default route to the output. The
// output stays enabled with the flush off.
//
// The ring array is cut. We pick one ring word as the ingest writes it,
// record its address, data and check bits, and answer reads of that address
// with it until the address is written again with other data. Every other
// read returns the all-zero word, which has no error, so nothing is written
// back. A write-back could reach the watched address only after the address
// had been read for an earlier valid entry, which needs a lap of the ring,
// and the bound reaches no lap.
//
// While the watched word's packet is open, queued or being sent, any write to
// its address must carry the same word. Once the packet is queued, its entry
// stays valid until the packet has left, and the packet must be the one that
// starts after the ones queued ahead of it, with tlast on its last word only
// and the watched pair at its place.
module mlg_ram_2p #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 39,
    parameter ADDR_W = 9
) (
    input  logic              clk,
    input  logic              ram_wr_en,
    input  logic [ADDR_W-1:0] ram_wr_addr,
    input  logic [ WIDTH-1:0] ram_wr_data,
    input  logic              ram_rd_en,
    input  logic [ADDR_W-1:0] ram_rd_addr,
    output logic [ WIDTH-1:0] ram_rd_data
);
  // The proof drives the read data
endmodule

module mlg_rtr_ring_order_fv #(
    parameter int REACH = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] rin_tdata,
    input logic        rin_tuser,
    input logic        rin_tlast,
    input logic        rin_tvalid,

    input logic        cfg_enable,
    input logic [ 8:0] cfg_max_words,
    input logic [11:0] cfg_quantum,
    input logic        rout_tready,

    // Choice of the watched word
    input logic fv_pick
);

  localparam int AW = 8;

  // Slot phase, as the core toggles it
  logic slot_phase;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_phase <= 1'b0;
    else slot_phase <= !slot_phase;
  end

  // Ingest and queue
  logic          rin_tready;
  logic          que_room;
  logic [AW-1:0] que_wr_addr;
  logic [   1:0] ing_reserved;
  logic          ing_push;
  logic [   8:0] ing_push_length;
  logic [   0:0] ing_push_dest;
  logic          ing_rewind;
  logic          ing_wr_en;
  logic [AW-1:0] ing_wr_addr;
  logic [  71:0] ing_wr_data;

  mlg_rtr_ingest #(
      .RTR_OUTPUTS    (1),
      .RTR_RING_ADDR_W(AW),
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
      .cfg_default_route(2'b01),
      .cfg_route_valid  (16'd0),
      .cfg_route_apid   ('0),
      .cfg_route_mask   ('0),
      .cfg_route_inputs ('0),
      .cfg_route_dest   ('0),
      .que_room         (que_room),
      .que_wr_addr      (que_wr_addr),
      .ing_reserved     (ing_reserved),
      .ing_push         (ing_push),
      .ing_push_length  (ing_push_length),
      .ing_push_dest    (ing_push_dest),
      .ing_rewind       (ing_rewind),
      .ing_wr_en        (ing_wr_en),
      .ing_wr_addr      (ing_wr_addr),
      .ing_wr_data      (ing_wr_data),
      .ing_count_packet (),
      .ing_count_words  (),
      .ing_drop         (),
      .ing_tmr_fixes    ()
  );

  logic             que_head_valid;
  logic [      3:0] que_head_index;
  logic [   AW-1:0] que_head_start;
  logic [      8:0] que_head_length;
  logic             que_head_poisoned;
  logic [     15:0] que_entry_valid;
  logic [16*AW-1:0] que_entry_start;
  logic [ 16*9-1:0] que_entry_length;
  logic [      3:0] que_release_index;
  logic             sch_take;
  logic             out_done;
  logic [      3:0] out_done_index;
  logic             out_closed;
  logic             out_poison_set;
  logic [      3:0] out_poison_index;
  logic             wlk_poison_set;
  logic [      3:0] wlk_poison_index;

  mlg_rtr_queue #(
      .RTR_OUTPUTS    (1),
      .RTR_RING_ADDR_W(AW)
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
      .que_head_valid   (que_head_valid),
      .que_head_index   (que_head_index),
      .que_head_start   (que_head_start),
      .que_head_length  (que_head_length),
      .que_head_poisoned(que_head_poisoned),
      .que_flushed      (),
      .que_flushed_write(),
      .que_uncorrectable(),
      .que_entry_valid  (que_entry_valid),
      .que_entry_start  (que_entry_start),
      .que_entry_length (que_entry_length),
      .que_release_index(que_release_index),
      .que_tail_index   (),
      .que_empty        (),
      .que_tmr_fixes    ()
  );

  // Walk and ring
  logic          out_rd_en;
  logic [AW-1:0] out_rd_addr;
  logic          out_rd_candidate;
  logic [AW-1:0] out_rd_candidate_addr;
  logic          out_fix_en;
  logic [AW-1:0] out_fix_addr;
  logic [  71:0] out_fix_data;
  logic [   3:0] out_fix_index;
  logic          ram_wr_en;
  logic [AW-1:0] ram_wr_addr;
  logic [  71:0] ram_wr_data;
  logic          ram_rd_en;
  logic [AW-1:0] ram_rd_addr;
  logic [  71:0] ram_rd_data;

  mlg_rtr_walk #(
      .RTR_OUTPUTS    (1),
      .RTR_RING_ADDR_W(AW)
  ) u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot_phase           (slot_phase),
      .ing_wr_en            (ing_wr_en),
      .ing_wr_addr          (ing_wr_addr),
      .ing_wr_data          (ing_wr_data),
      .out_rd_en            (out_rd_en),
      .out_rd_addr          (out_rd_addr),
      .out_rd_candidate     (out_rd_candidate),
      .out_rd_candidate_addr(out_rd_candidate_addr),
      .out_fix_en           (out_fix_en),
      .out_fix_addr         (out_fix_addr),
      .out_fix_data         (out_fix_data),
      .out_fix_index        (out_fix_index),
      .que_entry_valid      (que_entry_valid),
      .que_entry_start      (que_entry_start),
      .que_entry_length     (que_entry_length),
      .que_release_index    (que_release_index),
      .ram_wr_en            (ram_wr_en),
      .ram_wr_addr          (ram_wr_addr),
      .ram_wr_data          (ram_wr_data),
      .ram_rd_en            (ram_rd_en),
      .ram_rd_addr          (ram_rd_addr),
      .ram_rd_data          (ram_rd_data),
      .wlk_corrected        (),
      .wlk_poison_set       (wlk_poison_set),
      .wlk_poison_index     (wlk_poison_index)
  );

  mlg_ram_2p #(
      .DEPTH (1 << AW),
      .WIDTH (72),
      .ADDR_W(AW)
  ) u_ring (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data()
  );

  // Scheduler and output
  logic          sch_next_valid;
  logic [   1:0] sch_next_input;
  logic [   3:0] sch_next_index;
  logic [AW-1:0] sch_next_start;
  logic [   8:0] sch_next_length;
  logic          sch_next_poisoned;
  logic          out_next_take;
  logic [  31:0] rout_tdata;
  logic [   1:0] rout_tuser;
  logic          rout_tlast;
  logic          rout_tvalid;

  mlg_rtr_sched #(
      .RTR_INPUTS     (1),
      .RTR_RING_ADDR_W(AW)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .que_head_valid   (que_head_valid),
      .que_head_index   (que_head_index),
      .que_head_start   (que_head_start),
      .que_head_length  (que_head_length),
      .que_head_poisoned(que_head_poisoned),
      .que_head_pending (1'b0),
      .cfg_quantum      (cfg_quantum),
      .out_closed       (out_closed),
      .out_next_take    (out_next_take),
      .sch_take         (sch_take),
      .sch_next_valid   (sch_next_valid),
      .sch_next_input   (sch_next_input),
      .sch_next_index   (sch_next_index),
      .sch_next_start   (sch_next_start),
      .sch_next_length  (sch_next_length),
      .sch_next_poisoned(sch_next_poisoned),
      .sch_tmr_fixes    ()
  );

  mlg_rtr_output #(
      .RTR_INPUTS     (1),
      .RTR_RING_ADDR_W(AW),
      .OUTPUT_INDEX   (0)
  ) u_output (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot_phase           (slot_phase),
      .sch_next_valid       (sch_next_valid),
      .sch_next_input       (sch_next_input),
      .sch_next_index       (sch_next_index),
      .sch_next_start       (sch_next_start),
      .sch_next_length      (sch_next_length),
      .sch_next_poisoned    (sch_next_poisoned),
      .out_next_take        (out_next_take),
      .que_entry_poisoned   ('0),
      .out_rd_en            (out_rd_en),
      .out_rd_addr          (out_rd_addr),
      .out_rd_candidate     (out_rd_candidate),
      .out_rd_candidate_addr(out_rd_candidate_addr),
      .ring_rd_data         (ram_rd_data),
      .out_fix_en           (out_fix_en),
      .out_fix_addr         (out_fix_addr),
      .out_fix_data         (out_fix_data),
      .out_fix_index        (out_fix_index),
      .out_poison_set       (out_poison_set),
      .out_poison_index     (out_poison_index),
      .out_done             (out_done),
      .out_done_index       (out_done_index),
      .out_closed           (out_closed),
      .wrp_force            (1'b0),
      .cfg_out_enable       (1'b1),
      .cfg_holdoff          (24'd0),
      .rout_tdata           (rout_tdata),
      .rout_tuser           (rout_tuser),
      .rout_tlast           (rout_tlast),
      .rout_tvalid          (rout_tvalid),
      .rout_tready          (rout_tready),
      .out_count_packet     (),
      .out_count_word       (),
      .out_count_poisoned   (),
      .out_count_flush      (),
      .out_count_flushed    (),
      .out_tmr_fixes        ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Register contract: QUANTUM at least MAX_WORDS, both held constant, and
  // MAX_WORDS kept small for the depth
  logic [ 8:0] max_words_q;
  logic [11:0] quantum_q;
  always_ff @(posedge clk) begin
    max_words_q <= cfg_max_words;
    quantum_q   <= cfg_quantum;
  end
  always_comb begin
    assume (cfg_max_words >= 9'd2 && cfg_max_words <= 9'd4);
    assume (12'(cfg_max_words) <= cfg_quantum);
    if (!fv_first) assume (cfg_max_words == max_words_q && cfg_quantum == quantum_q);
  end

  // Packets queued and not yet started at the port
  logic accept;
  logic [5:0] queued_q;
  assign accept = rout_tvalid && rout_tready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queued_q <= '0;
    else queued_q <= queued_q + 6'(ing_push) - 6'(accept && rout_tuser[0]);
  end

  // The watched word
  localparam logic [1:0] W_NONE = 2'd0;
  localparam logic [1:0] W_OPEN = 2'd1;
  localparam logic [1:0] W_QUEUED = 2'd2;
  localparam logic [1:0] W_SENDING = 2'd3;
  logic [   1:0] state_q;
  logic [AW-1:0] addr_q;
  logic [  71:0] data_q;
  logic [AW-1:0] place_q;
  logic [   8:0] length_q;
  logic [   3:0] entry_q;
  logic [   5:0] ahead_q;
  logic [   8:0] position_q;
  logic          held_q;
  logic          pick;
  logic          hit_write;
  logic          gone;
  assign pick = state_q == W_NONE && ing_wr_en && fv_pick && !ing_rewind;
  assign hit_write = ram_wr_en && ram_wr_addr == addr_q;
  assign gone = state_q == W_SENDING && accept && rout_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= W_NONE;
      addr_q     <= '0;
      data_q     <= '0;
      place_q    <= '0;
      length_q   <= '0;
      entry_q    <= '0;
      ahead_q    <= '0;
      position_q <= '0;
      held_q     <= 1'b0;
    end else begin
      if (pick) begin
        state_q <= ing_push ? W_QUEUED : W_OPEN;
        addr_q  <= ing_wr_addr;
        data_q  <= ing_wr_data;
        place_q <= ing_wr_addr - u_queue.que_start_ptr[AW-1:0];
        held_q  <= 1'b1;
        if (ing_push) begin
          length_q <= ing_push_length;
          entry_q  <= u_queue.que_tail[3:0];
          ahead_q  <= queued_q - 6'(accept && rout_tuser[0]);
        end
      end else if (hit_write && ram_wr_data != data_q) begin
        held_q <= 1'b0;
      end
      case (state_q)
        W_OPEN: begin
          if (ing_rewind) state_q <= W_NONE;
          else if (ing_push) begin
            state_q  <= W_QUEUED;
            length_q <= ing_push_length;
            entry_q  <= u_queue.que_tail[3:0];
            ahead_q  <= queued_q - 6'(accept && rout_tuser[0]);
          end
        end
        W_QUEUED: begin
          if (accept && rout_tuser[0]) begin
            if (ahead_q == '0) begin
              state_q    <= W_SENDING;
              position_q <= 9'd1;
            end else begin
              ahead_q <= ahead_q - 6'd1;
            end
          end
        end
        W_SENDING: begin
          if (accept) position_q <= position_q + 9'd1;
          if (gone) state_q <= W_NONE;
        end
        default: ;
      endcase
    end
  end

  // Reads of the watched address while it holds the word
  logic rd_hit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_hit_q <= 1'b0;
    else rd_hit_q <= ram_rd_en && ram_rd_addr == addr_q && held_q;
  end
  assign ram_rd_data = rd_hit_q ? data_q : 72'd0;

  // Properties
  logic live;
  logic [8:0] word_place;
  assign live = state_q != W_NONE;
  assign word_place = {place_q, 1'b0};

  always_comb begin
    if (rst_n && !fv_first && REACH == 0) begin
      // The watched word is never overwritten while its packet is open or
      // waiting for the output
      if (live && hit_write) assert (ram_wr_data == data_q);

      // The ring is never read and written at one address in one cycle
      assert (!(ram_wr_en && ram_rd_en && ram_wr_addr == ram_rd_addr));

      // The entry stays valid until its packet has left
      if (state_q == W_QUEUED || state_q == W_SENDING) assert (que_entry_valid[entry_q]);

      // Its packet is the one that starts after the ones queued ahead of it
      if (state_q == W_QUEUED && accept && rout_tuser[0] && ahead_q == '0) begin
        assert (rout_tdata == data_q[31:0] || place_q != '0);
      end

      // and leaves whole, in order, with the watched pair at its place
      if (state_q == W_SENDING && accept) begin
        assert (!rout_tuser[0]);
        assert (rout_tlast == (position_q == length_q - 9'd1));
        if (position_q == word_place) assert (rout_tdata == data_q[31:0]);
        if (position_q == word_place + 9'd1) assert (rout_tdata == data_q[63:32]);
      end
    end
  end

  // Reachability: the watched pair's second word leaves in a packet that
  // had another one queued ahead of it, and a watched word written over a
  // dropped packet's word leaves in its packet
  logic       had_ahead_q;
  logic       reused_q;
  logic [8:0] top_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      had_ahead_q <= 1'b0;
      reused_q    <= 1'b0;
      top_q       <= '0;
    end else begin
      if (ing_wr_en && u_queue.que_wr_ptr >= top_q) top_q <= u_queue.que_wr_ptr + 9'd1;
      if (pick) begin
        had_ahead_q <= 1'b0;
        reused_q    <= u_queue.que_wr_ptr < top_q;
      end else if (state_q == W_QUEUED && ahead_q != '0) begin
        had_ahead_q <= 1'b1;
      end
    end
  end
  // A cover run of this depth takes too long, so each reach run asserts
  // that its goal never happens and expects the bounded check to refute it.
  always_comb begin
    if (rst_n && !fv_first && REACH == 1) begin
      assert (!(state_q == W_SENDING && accept && position_q == word_place + 9'd1 && had_ahead_q));
    end
    if (rst_n && !fv_first && REACH == 2) assert (!(gone && reused_q));
  end

endmodule
