// Assertions for the packet unit, its queue and its packetizer

module mlg_cmp_packet_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pck_word_valid,
    input logic        pck_end_valid,
    input logic        pck_end_drop,
    input logic [ 6:0] pck_end_words,
    input logic [ 6:0] pkt_code_words,
    input logic        pkt_wb_en,
    input logic [31:0] pkt_tdata,
    input logic        pkt_tuser,
    input logic        pkt_tlast,
    input logic        pkt_tvalid,
    input logic        pkt_tready,
    input logic        pkt_corrected_event,
    input logic        pkt_uncorrectable_event,
    input logic        pkt_poisoned_event,
    input logic        pkt_packet_sent,
    input logic [ 3:0] pkt_count,
    input logic        pkt_sending,
    input logic [31:0] pck_word_data,
    input logic [ 8:0] pkt_wr_addr,
    input logic [ 9:0] pkt_wr_ptr,
    input logic [ 9:0] pkt_start_ptr,
    input logic        pkt_issue_code,
    input logic [ 9:0] pkt_rd_ptr,
    input logic [ 8:0] pkt_wb_addr,
    input logic        pkt_out_poison
);

  localparam int FIRST_BOUND = 6;

  // Inside a packet: its first word accepted, its last not yet
  logic in_packet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (pkt_tvalid && pkt_tready) begin
      in_packet <= !pkt_tlast;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge. The
  // reset check itself must not be disabled by the reset.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Packet stream
  a_tvalid_held :
  assert property (pkt_tvalid && !pkt_tready |=> pkt_tvalid && $stable(
      pkt_tdata
  ) && $stable(
      pkt_tuser
  ) && $stable(
      pkt_tlast
  ));
  a_one_burst :
  assert property (in_packet |-> pkt_tvalid);
  a_first_word_opens :
  assert property (pkt_tvalid && pkt_tuser |-> !in_packet);
  a_other_words_inside :
  assert property (pkt_tvalid && !pkt_tuser |-> in_packet);
  a_no_valid_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_started && !rst_n |-> !pkt_tvalid);

  // First word of a good end that finds the output idle, while the stream
  // is ready
  logic idle_end;
  logic first_waiting;
  int unsigned first_age;
  assign idle_end = pck_end_valid && !pck_end_drop && pkt_count == 4'd0 && !pkt_sending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_waiting <= 1'b0;
      first_age     <= 0;
    end else if (idle_end) begin
      first_waiting <= 1'b1;
      first_age     <= 1;
    end else if (first_waiting) begin
      if ((pkt_tvalid && pkt_tuser) || !pkt_tready) first_waiting <= 1'b0;
      else first_age <= first_age + 1;
    end
  end

  a_first_word_bound :
  assert property (first_waiting && pkt_tready |-> first_age <= FIRST_BOUND);
  a_first_word_alone :
  assert property (first_waiting && pkt_tvalid |-> pkt_tuser);
  c_first_word_at_bound :
  cover property (first_waiting && pkt_tvalid && pkt_tuser && first_age == FIRST_BOUND);

  // Code words by ring address: written by the packer and not yet read by
  // the packetizer, or given back by a drop
  localparam int RING_WORDS = 512;
  logic [RING_WORDS-1:0] live;

  // Addresses from the tile start to the write pointer, the word that comes
  // with the drop end included
  function automatic logic in_dropped_tile(int a);
    int unsigned offset;
    int unsigned span;
    logic [9:0] written;
    written = pkt_wr_ptr - pkt_start_ptr;
    offset = (a + RING_WORDS - int'(pkt_start_ptr[8:0])) % RING_WORDS;
    span = int'(written) + int'(pck_word_valid);
    return offset < span;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (pkt_issue_code) live[pkt_rd_ptr[8:0]] <= 1'b0;
      if (pck_word_valid) live[pkt_wr_addr] <= 1'b1;
      if (pck_end_valid && pck_end_drop) begin
        for (int a = 0; a < RING_WORDS; a++) begin
          if (in_dropped_tile(a)) live[a] <= 1'b0;
        end
      end
    end
  end

  a_no_overwrite :
  assert property (pck_word_valid |-> !live[pkt_wr_addr]);
  a_write_back_live :
  assert property (pkt_wb_en |-> live[pkt_wb_addr]);

  // Code words in order: the words of good tiles, each tile's count, and the
  // words and count of the packet on the stream. A word that differs must
  // end in a poisoned packet.
  localparam int EXPECT_WORDS = 1024;
  localparam int EXPECT_TILES = 16;
  logic        [31:0] expect_word    [0:EXPECT_WORDS-1];
  int unsigned        expect_count   [0:EXPECT_TILES-1];
  int unsigned        word_head;
  int unsigned        word_tail;
  int unsigned        word_open;
  int unsigned        tile_head;
  int unsigned        tile_tail;
  int unsigned        packet_words;
  logic               packet_differs;
  logic               code_accept;
  logic               last_accept;
  assign code_accept = pkt_tvalid && pkt_tready && !pkt_tlast && packet_words >= 4;
  assign last_accept = pkt_tvalid && pkt_tready && pkt_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_head      <= 0;
      word_tail      <= 0;
      word_open      <= 0;
      tile_head      <= 0;
      tile_tail      <= 0;
      packet_words   <= 0;
      packet_differs <= 1'b0;
    end else begin
      if (pck_word_valid) expect_word[word_open%EXPECT_WORDS] <= pck_word_data;
      if (pck_end_valid && pck_end_drop) begin
        word_open <= word_tail;
      end else if (pck_end_valid) begin
        word_open <= word_open + int'(pck_word_valid);
        word_tail <= word_open + int'(pck_word_valid);
        expect_count[tile_tail%EXPECT_TILES] <= word_open + int'(pck_word_valid) - word_tail;
        tile_tail <= tile_tail + 1;
      end else begin
        word_open <= word_open + int'(pck_word_valid);
      end

      if (pkt_tvalid && pkt_tready) begin
        if (pkt_tlast) begin
          packet_words   <= 0;
          packet_differs <= 1'b0;
          tile_head      <= tile_head + 1;
        end else begin
          packet_words <= packet_words + 1;
        end
      end
      if (code_accept) begin
        word_head <= word_head + 1;
        if (pkt_tdata != expect_word[word_head%EXPECT_WORDS]) packet_differs <= 1'b1;
      end
    end
  end

  a_code_word_of_tile :
  assert property (code_accept |-> word_head < word_tail);
  a_packet_of_tile :
  assert property (last_accept |-> tile_head < tile_tail);
  a_packet_word_count :
  assert property (last_accept |-> packet_words == 4 + expect_count[tile_head%EXPECT_TILES]);
  a_changed_word_poisons :
  assert property (last_accept && packet_differs |-> pkt_out_poison);

  // Ring writes
  a_word_count :
  assert property (pck_end_valid && !pck_end_drop |-> pck_end_words == pkt_code_words);
  a_write_back_idle_port :
  assert property (pkt_wb_en |-> !pck_word_valid);

  // Events
  a_poison_with_packet :
  assert property (pkt_poisoned_event |-> pkt_packet_sent);
  a_known_events :
  assert property (!$isunknown(
      {pkt_corrected_event, pkt_uncorrectable_event, pkt_poisoned_event, pkt_packet_sent}
  ));

endmodule

module mlg_cmp_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pck_word_valid,
    input logic        pck_end_valid,
    input logic        pck_end_drop,
    input logic        ing_admit,
    input logic        pkt_take,
    input logic        pkt_release,
    input logic        pkt_pending,
    input logic [ 9:0] pkt_wr_ptr,
    input logic [ 9:0] pkt_start_ptr,
    input logic [ 9:0] pkt_free_ptr,
    input logic [ 3:0] pkt_open_q,
    input logic [ 3:0] pkt_count,
    input logic [ 7:0] pkt_entry_valid,
    input logic [ 2:0] pkt_send_index,
    input logic [ 2:0] pkt_head_index,
    input logic [79:0] pkt_entry_start,
    input logic [55:0] pkt_entry_words,
    input logic [11:0] pkt_committed,
    input logic        pkt_room_one,
    input logic        pkt_room_two
);

  localparam int RING_WORDS = 512;
  localparam int TILE_WORDS = 99;
  localparam int DEPTH = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Admission keeps the queue and the ring within their sizes
  a_places :
  assert property (5'(pkt_count) + 5'(pkt_open_q) <= 5'd8);
  a_ring_words :
  assert property ((pkt_wr_ptr - pkt_free_ptr) <= 10'd512);
  a_tile_words :
  assert property (pck_word_valid |-> (pkt_wr_ptr - pkt_start_ptr) < 10'd99);

  // Tiles end in admission order, once each
  a_word_of_open_tile :
  assert property (pck_word_valid |-> pkt_open_q != 4'd0);
  a_end_of_open_tile :
  assert property (pck_end_valid |-> pkt_open_q != 4'd0);
  a_push_with_place :
  assert property (pck_end_valid && !pck_end_drop |-> pkt_count < 4'd8);

  // Queue entries
  a_take_valid_entry :
  assert property (pkt_take |-> pkt_pending && pkt_entry_valid[pkt_send_index]);
  a_release_valid_entry :
  assert property (pkt_release |-> pkt_count != 4'd0 && pkt_entry_valid[pkt_head_index]);
  a_admit_known :
  assert property (!$isunknown({ing_admit, pck_word_valid, pck_end_valid}));

  // Reservation: the words of queued packets and a full tile for every open
  // one fit the ring, also after the admissions that the room flags allow
  a_reservation :
  assert property (int'(pkt_committed) + TILE_WORDS * int'(pkt_open_q) <= RING_WORDS);
  a_room_one :
  assert property (pkt_room_one |-> int'(pkt_committed) + TILE_WORDS * (int'(pkt_open_q) + 1) <= RING_WORDS &&
                   int'(pkt_count) + int'(pkt_open_q) + 1 <= DEPTH);
  a_room_two :
  assert property (pkt_room_two |-> int'(pkt_committed) + TILE_WORDS * (int'(pkt_open_q) + 2) <= RING_WORDS &&
                   int'(pkt_count) + int'(pkt_open_q) + 2 <= DEPTH);
  a_no_open_words :
  assert property (pkt_open_q == 4'd0 |-> pkt_wr_ptr == pkt_start_ptr);

  // Entries from the release pointer to the push pointer are valid, each
  // starts where the one before it ends, inside the queued words, and the
  // last ends at the open tile's start
  logic [2:0] tail_index;
  assign tail_index = pkt_head_index + pkt_count[2:0];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [9:0] entry_start;
    logic [9:0] entry_end;
    logic [9:0] next_start;
    logic [2:0] offset;
    assign entry_start = pkt_entry_start[10*i+:10];
    assign entry_end = entry_start + 10'(pkt_entry_words[7*i+:7]);
    assign next_start = 3'(i + 1) == tail_index ? pkt_start_ptr : pkt_entry_start[10*((i+1)%DEPTH)+:10];
    assign offset = 3'(i) - pkt_head_index;

    a_entry_valid :
    assert property (pkt_entry_valid[i] == ({1'b0, offset} < pkt_count));
    a_entry_chain :
    assert property (pkt_entry_valid[i] |-> int'(pkt_entry_words[7*i+:7]) <= TILE_WORDS && entry_end == next_start);
    a_entry_inside :
    assert property (pkt_entry_valid[i] |-> (entry_end - pkt_free_ptr) <= (pkt_start_ptr - pkt_free_ptr) &&
                     (entry_start - pkt_free_ptr) <= (entry_end - pkt_free_ptr));
  end

endmodule

module mlg_cmp_send_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pkt_issue,
    input logic       pkt_issue_code,
    input logic [6:0] pkt_left,
    input logic [2:0] pkt_fifo_count,
    input logic [2:0] pkt_in_flight,
    input logic       pkt_fifo_push,
    input logic       pkt_fifo_pop,
    input logic       pkt_walk_issue,
    input logic [9:0] pkt_walk_offset,
    input logic [9:0] pkt_span,
    input logic       pkt_send_fixed,
    input logic       pkt_walk_fixed,
    input logic       pkt_wb_en,
    input logic       pkt_wb_reached,
    input logic       pkt_active,
    input logic [2:0] pkt_phase,
    input logic [6:0] pkt_ctx_words,
    input logic [9:0] pkt_rd_ptr,
    input logic       pkt_pending,
    input logic [9:0] pkt_next_start,
    input logic [9:0] pkt_tile_start
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Word buffer
  a_fifo_room :
  assert property (pkt_fifo_push |-> pkt_fifo_count < 3'd4 || pkt_fifo_pop);
  a_fifo_count :
  assert property (pkt_fifo_count <= 3'd4);
  a_in_flight :
  assert property (pkt_in_flight <= 3'd4);

  // Read port: slots first, the walk inside the waiting words only
  a_code_left :
  assert property (pkt_issue_code |-> pkt_left != 7'd0);
  a_walk_idle_port :
  assert property (pkt_walk_issue |-> !pkt_issue_code);
  a_walk_inside :
  assert property (pkt_walk_issue |-> pkt_walk_offset < pkt_span);
  a_write_back_unsent :
  assert property (pkt_wb_en |-> !pkt_wb_reached);

  // One corrected event per cycle
  a_one_correction :
  assert property (!(pkt_send_fixed && pkt_walk_fixed));

  // Read pointer: the words left of the packet being issued end where the
  // next entry or the open tile starts, and between packets it waits there
  logic [9:0] packet_end;
  assign packet_end = pkt_pending ? pkt_next_start : pkt_tile_start;

  a_read_ptr_idle :
  assert property (!pkt_active |-> pkt_phase == 3'd0 && pkt_rd_ptr == packet_end);
  a_read_ptr_packet :
  assert property (pkt_active |-> pkt_rd_ptr + 10'(pkt_left) == packet_end);
  a_left_by_phase :
  assert property (pkt_active |-> (pkt_phase < 3'd4) ? pkt_left == pkt_ctx_words :
                   (pkt_phase == 3'd4) ? pkt_left != 7'd0 && pkt_left <= pkt_ctx_words : pkt_phase == 3'd5 &&
                   pkt_left == 7'd0);

endmodule

bind mlg_cmp_packet mlg_cmp_packet_chk u_packet_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pck_word_valid         (pck_word_valid),
    .pck_end_valid          (pck_end_valid),
    .pck_end_drop           (pck_end_drop),
    .pck_end_words          (pck_end_words),
    .pkt_code_words         (u_queue.pkt_code_words),
    .pkt_wb_en              (pkt_wb_en),
    .pkt_tdata              (pkt_tdata),
    .pkt_tuser              (pkt_tuser),
    .pkt_tlast              (pkt_tlast),
    .pkt_tvalid             (pkt_tvalid),
    .pkt_tready             (pkt_tready),
    .pkt_corrected_event    (pkt_corrected_event),
    .pkt_uncorrectable_event(pkt_uncorrectable_event),
    .pkt_poisoned_event     (pkt_poisoned_event),
    .pkt_packet_sent        (pkt_packet_sent),
    .pkt_count              (u_queue.pkt_count),
    .pkt_sending            (pkt_sending),
    .pck_word_data          (pck_word_data),
    .pkt_wr_addr            (pkt_wr_addr),
    .pkt_wr_ptr             (u_queue.pkt_wr_ptr),
    .pkt_start_ptr          (u_queue.pkt_start_ptr),
    .pkt_issue_code         (u_send.pkt_issue_code),
    .pkt_rd_ptr             (u_send.pkt_rd_ptr),
    .pkt_wb_addr            (pkt_wb_addr),
    .pkt_out_poison         (u_send.pkt_out_poison_r)
);

bind mlg_cmp_queue mlg_cmp_queue_chk u_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pck_word_valid(pck_word_valid),
    .pck_end_valid(pck_end_valid),
    .pck_end_drop(pck_end_drop),
    .ing_admit(ing_admit),
    .pkt_take(pkt_take),
    .pkt_release(pkt_release),
    .pkt_pending(pkt_pending),
    .pkt_wr_ptr(pkt_wr_ptr),
    .pkt_start_ptr(pkt_start_ptr),
    .pkt_free_ptr(pkt_free_ptr),
    .pkt_open_q(pkt_open_q),
    .pkt_count(pkt_count),
    .pkt_entry_valid({
      g_entry[7].u_entry.tmr_q[19],
      g_entry[6].u_entry.tmr_q[19],
      g_entry[5].u_entry.tmr_q[19],
      g_entry[4].u_entry.tmr_q[19],
      g_entry[3].u_entry.tmr_q[19],
      g_entry[2].u_entry.tmr_q[19],
      g_entry[1].u_entry.tmr_q[19],
      g_entry[0].u_entry.tmr_q[19]
    }),
    .pkt_send_index(pkt_send_index),
    .pkt_head_index(pkt_head_index),
    .pkt_entry_start({
      g_entry[7].u_entry.tmr_q[16:7],
      g_entry[6].u_entry.tmr_q[16:7],
      g_entry[5].u_entry.tmr_q[16:7],
      g_entry[4].u_entry.tmr_q[16:7],
      g_entry[3].u_entry.tmr_q[16:7],
      g_entry[2].u_entry.tmr_q[16:7],
      g_entry[1].u_entry.tmr_q[16:7],
      g_entry[0].u_entry.tmr_q[16:7]
    }),
    .pkt_entry_words({
      g_entry[7].u_entry.tmr_q[6:0],
      g_entry[6].u_entry.tmr_q[6:0],
      g_entry[5].u_entry.tmr_q[6:0],
      g_entry[4].u_entry.tmr_q[6:0],
      g_entry[3].u_entry.tmr_q[6:0],
      g_entry[2].u_entry.tmr_q[6:0],
      g_entry[1].u_entry.tmr_q[6:0],
      g_entry[0].u_entry.tmr_q[6:0]
    }),
    .pkt_committed(pkt_committed),
    .pkt_room_one(pkt_room_one_r),
    .pkt_room_two(pkt_room_two_r)
);

bind mlg_cmp_send mlg_cmp_send_chk u_send_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pkt_issue      (pkt_issue),
    .pkt_issue_code (pkt_issue_code),
    .pkt_left       (pkt_left_r),
    .pkt_fifo_count (pkt_fifo_count_r),
    .pkt_in_flight  (pkt_in_flight),
    .pkt_fifo_push  (pkt_fifo_push),
    .pkt_fifo_pop   (pkt_fifo_pop),
    .pkt_walk_issue (pkt_walk_issue),
    .pkt_walk_offset(pkt_walk_offset),
    .pkt_span       (pkt_span),
    .pkt_send_fixed (pkt_send_fixed_r),
    .pkt_walk_fixed (pkt_walk_fixed_r),
    .pkt_wb_en      (pkt_wb_en),
    .pkt_wb_reached (pkt_wb_reached),
    .pkt_active     (pkt_active_r),
    .pkt_phase      (pkt_phase_r),
    .pkt_ctx_words  (pkt_ctx_words_r),
    .pkt_rd_ptr     (pkt_rd_ptr),
    .pkt_pending    (pkt_pending),
    .pkt_next_start (pkt_next_start),
    .pkt_tile_start (pkt_tile_start)
);
