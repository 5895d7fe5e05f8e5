// Order of the code words through the packet unit's ring
//
// The packet unit runs at a small ring (RING_ADDR_W) with a tile limit of 2
// words, on free packer words and ends, free downstream ready and APIDs, and
// admissions that keep the contract: an admission only after a cycle with
// room, words and ends only of admitted tiles, ends in admission order, and
// at most TILE_WORDS words per tile. The ring array is cut. We pick one
// packer word, record its ring pointer, data and place in its tile, and
// answer reads of its address with it, SECDED check bits included, until
// the address is written again; every other read returns free data. The
// word must not be overwritten before the packetizer reads it, and once its
// tile has a good end it must leave as code word number place of the packet
// that follows the packets queued ahead of it, unchanged. A dropped tile's
// word is no longer watched. The lemmas make these properties inductive.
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

module mlg_cmp_ring_order_fv #(
    parameter int RING_ADDR_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Packer side
    input logic        pck_word_valid,
    input logic [31:0] pck_word_data,
    input logic        pck_end_valid,
    input logic        pck_end_drop,
    input logic        pck_end_poison,
    input logic [ 6:0] pck_end_words,
    input logic [15:0] pck_end_bits,
    input logic [31:0] pck_end_desc,
    input logic [15:0] pck_end_crc,
    input logic        ing_admit,
    input logic [43:0] cfg_apid,
    input logic        pkt_tready,

    // Ring read data of other addresses, and the choice of the watched word
    input logic [38:0] fv_rd_data,
    input logic        fv_pick
);

  localparam int PTR_W = RING_ADDR_W + 1;
  localparam int TILE_WORDS = 2;
  localparam int HEADER_WORDS = 4;

  logic        pkt_room;
  logic [31:0] pkt_tdata;
  logic        pkt_tuser;
  logic        pkt_tlast;
  logic        pkt_tvalid;

  mlg_cmp_packet #(
      .RING_ADDR_W(RING_ADDR_W),
      .TILE_WORDS (TILE_WORDS)
  ) u_packet (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pck_word_valid         (pck_word_valid),
      .pck_word_data          (pck_word_data),
      .pck_end_valid          (pck_end_valid),
      .pck_end_drop           (pck_end_drop),
      .pck_end_poison         (pck_end_poison),
      .pck_end_words          (pck_end_words),
      .pck_end_bits           (pck_end_bits),
      .pck_end_desc           (pck_end_desc),
      .pck_end_crc            (pck_end_crc),
      .ing_admit              (ing_admit),
      .cfg_apid               (cfg_apid),
      .pkt_tready             (pkt_tready),
      .pkt_room               (pkt_room),
      .pkt_tdata              (pkt_tdata),
      .pkt_tuser              (pkt_tuser),
      .pkt_tlast              (pkt_tlast),
      .pkt_tvalid             (pkt_tvalid),
      .pkt_seq_count          (),
      .pkt_word_sent          (),
      .pkt_packet_sent        (),
      .pkt_corrected_event    (),
      .pkt_uncorrectable_event(),
      .pkt_poisoned_event     (),
      .pkt_parity_event       (),
      .pkt_tmr_fix            (),
      .pkt_busy               ()
  );

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Ring ports
  logic                   ram_wr_en;
  logic [RING_ADDR_W-1:0] ram_wr_addr;
  logic                   ram_rd_en;
  logic [RING_ADDR_W-1:0] ram_rd_addr;
  logic [      PTR_W-1:0] wr_ptr;
  logic [      PTR_W-1:0] rd_ptr;
  logic                   issue_code;
  assign ram_wr_en   = u_packet.u_ring.ram_wr_en;
  assign ram_wr_addr = u_packet.u_ring.ram_wr_addr;
  assign ram_rd_en   = u_packet.u_ring.ram_rd_en;
  assign ram_rd_addr = u_packet.u_ring.ram_rd_addr;
  assign wr_ptr      = u_packet.u_queue.pkt_wr_ptr;
  assign rd_ptr      = u_packet.u_send.pkt_rd_ptr;
  assign issue_code  = u_packet.u_send.pkt_issue_code;

  // Contract: admission only after a cycle with room, words and ends only
  // of admitted tiles, at most TILE_WORDS words per tile
  logic       room_q;
  logic [4:0] open_q;
  logic [2:0] tile_words_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q       <= 1'b0;
      open_q       <= '0;
      tile_words_q <= '0;
    end else begin
      room_q <= pkt_room;
      open_q <= open_q + 5'(ing_admit) - 5'(pck_end_valid);
      if (pck_end_valid) tile_words_q <= '0;
      else if (pck_word_valid) tile_words_q <= tile_words_q + 3'd1;
    end
  end
  always_comb begin
    if (ing_admit) assume (room_q);
    if (pck_word_valid || pck_end_valid) assume (open_q != '0);
    if (pck_word_valid) assume (int'(tile_words_q) < TILE_WORDS);
  end

  // Packets queued and not yet finished on the stream
  logic accept;
  logic [4:0] queued_q;
  assign accept = pkt_tvalid && pkt_tready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queued_q <= '0;
    else queued_q <= queued_q + 5'(pck_end_valid && !pck_end_drop) - 5'(accept && pkt_tlast);
  end

  // Packer writes since reset, saturating
  localparam int LAP_W = 3;
  logic [RING_ADDR_W+LAP_W-1:0] writes_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_q <= '0;
    else if (pck_word_valid && !(&writes_q)) writes_q <= writes_q + 1'b1;
  end

  // The watched word
  localparam logic [2:0] W_NONE = 3'd0;
  localparam logic [2:0] W_OPEN = 3'd1;
  localparam logic [2:0] W_QUEUED = 3'd2;
  localparam logic [2:0] W_SENDING = 3'd3;
  localparam logic [2:0] W_DONE = 3'd4;
  logic [            2:0] state_q;
  logic [      PTR_W-1:0] ptr_q;
  logic [           31:0] data_q;
  logic [            2:0] place_q;
  logic [            4:0] ahead_q;
  logic                   read_q;
  logic                   held_q;
  logic [            3:0] position_q;
  logic [      LAP_W-1:0] lap_q;
  logic [RING_ADDR_W-1:0] addr;
  logic                   pick;
  logic                   hit_write;
  assign addr = ptr_q[RING_ADDR_W-1:0];
  assign pick = state_q == W_NONE && pck_word_valid && fv_pick && !(pck_end_valid && pck_end_drop);
  assign hit_write = ram_wr_en && ram_wr_addr == addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= W_NONE;
      ptr_q      <= '0;
      data_q     <= '0;
      place_q    <= '0;
      ahead_q    <= '0;
      read_q     <= 1'b0;
      held_q     <= 1'b0;
      position_q <= '0;
      lap_q      <= '0;
    end else begin
      if (pick) begin
        state_q <= pck_end_valid ? W_QUEUED : W_OPEN;
        ahead_q <= queued_q - 5'(accept && pkt_tlast);
        ptr_q   <= wr_ptr;
        data_q  <= pck_word_data;
        place_q <= tile_words_q;
        lap_q   <= writes_q[RING_ADDR_W+:LAP_W];
        held_q  <= 1'b1;
      end else if (hit_write) begin
        held_q <= 1'b0;
      end
      case (state_q)
        W_OPEN: begin
          if (pck_end_valid && pck_end_drop) state_q <= W_DONE;
          else if (pck_end_valid) begin
            state_q <= W_QUEUED;
            ahead_q <= queued_q - 5'(accept && pkt_tlast);
          end
        end
        W_QUEUED: begin
          if (issue_code && rd_ptr == ptr_q) read_q <= 1'b1;
          if (accept && pkt_tlast && ahead_q != '0) ahead_q <= ahead_q - 5'd1;
          if (accept && pkt_tuser && ahead_q == '0) begin
            state_q    <= W_SENDING;
            position_q <= 4'd1;
          end
        end
        W_SENDING: begin
          if (issue_code && rd_ptr == ptr_q) read_q <= 1'b1;
          if (accept) begin
            position_q <= position_q + 4'd1;
            if (pkt_tlast || int'(position_q) == HEADER_WORDS + int'(place_q)) state_q <= W_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Reads of the watched address while it holds the word
  logic [6:0] check;
  logic       rd_hit_q;
  mlg_secded_enc #(
      .DATA_W (32),
      .CHECK_W(7)
  ) u_check (
      .enc_data (data_q),
      .enc_check(check)
  );
  logic rd_hit_s2_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hit_q    <= 1'b0;
      rd_hit_s2_q <= 1'b0;
    end else begin
      rd_hit_q    <= ram_rd_en && ram_rd_addr == addr && held_q && !hit_write;
      rd_hit_s2_q <= rd_hit_q;
    end
  end
  assign u_packet.u_ring.ram_rd_data = rd_hit_q ? {check, data_q} : fv_rd_data;


  // Lemmas
  //
  // The design invariants below tie the ring pointers, the reservation,
  // the queue entries and the packetizer's slots together, and the ones
  // after them place the watched word in that state. With them the
  // properties are inductive.
  localparam int RING_WORDS = 1 << RING_ADDR_W;
  localparam int QUEUE_DEPTH = 8;
  localparam int SLOT_FIRST = 0;
  localparam int SLOT_WORD = 1;
  localparam int SLOT_CODE = 2;
  localparam int SLOT_CHECK = 3;
  localparam int POSITIONS = 7;
  localparam int POS_OUT = 0;
  localparam int POS_S2 = 5;
  localparam int POS_S1 = 6;
  localparam int ENTRY_W = 1 + 2 + PTR_W + 7;

  // Queue and ring state
  logic [PTR_W-1:0] start_ptr;
  logic [PTR_W-1:0] free_ptr;
  logic [3:0] head;
  logic [3:0] send;
  logic [3:0] tail;
  logic [3:0] count;
  logic [3:0] taken;
  logic [3:0] open_now;
  logic [PTR_W+1:0] committed;
  logic entry_valid[QUEUE_DEPTH];
  logic [PTR_W-1:0] entry_start[QUEUE_DEPTH];
  logic [6:0] entry_words[QUEUE_DEPTH];
  assign start_ptr = u_packet.u_queue.pkt_start_ptr;
  assign free_ptr = u_packet.u_queue.pkt_free_ptr;
  assign head = u_packet.u_queue.pkt_head;
  assign send = u_packet.u_queue.pkt_send;
  assign tail = u_packet.u_queue.pkt_tail;
  assign count = tail - head;
  assign taken = send - head;
  assign open_now = u_packet.u_queue.pkt_open_q;
  assign committed = {2'b00, PTR_W'(start_ptr - free_ptr)};
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    logic [ENTRY_W-1:0] entry;
    logic [  PTR_W-1:0] entry_end;
    logic [  PTR_W-1:0] next_start;
    assign entry = u_packet.u_queue.pkt_entry_q[i];
    assign entry_valid[i] = entry[ENTRY_W-1];
    assign entry_start[i] = entry[7+:PTR_W];
    assign entry_words[i] = entry[6:0];
    assign entry_end = entry[7+:PTR_W] + PTR_W'(entry[6:0]);
    assign next_start = 3'(i + 1) == tail[2:0] ? start_ptr : u_packet.u_queue.pkt_entry_q[(i+1)%QUEUE_DEPTH][7+:PTR_W];

    // Entries from the release pointer to the push pointer are valid, each
    // starts where the one before it ends, and the last ends at the open
    // tile's start
    always_comb begin
      if (rst_n && !fv_first) begin
        assert (entry[ENTRY_W-1] == ({1'b0, 3'(3'(i) - head[2:0])} < count));
        if (entry[ENTRY_W-1]) begin
          assert (int'(entry[6:0]) <= TILE_WORDS && entry_end == next_start);
          assert (PTR_W'(entry_end - free_ptr) <= PTR_W'(start_ptr - free_ptr) &&
                  PTR_W'(entry[7+:PTR_W] - free_ptr) <= PTR_W'(entry_end - free_ptr));
        end
      end
    end
  end

  // Packetizer state
  logic             active;
  logic [      2:0] phase;
  logic [      6:0] left;
  logic [      6:0] ctx_words;
  logic [      2:0] fifo_count;
  logic [      1:0] fifo_rd;
  logic [      1:0] fifo_wr;
  logic             s1_valid;
  logic             s2_valid;
  logic [      1:0] s1_kind;
  logic [      1:0] s2_kind;
  logic             s1_walk;
  logic             s2_walk;
  logic [PTR_W-1:0] s1_addr;
  logic [PTR_W-1:0] s2_addr;
  logic             wb_pending;
  logic [PTR_W-1:0] wb_addr;
  assign active     = u_packet.u_send.pkt_active_r;
  assign phase      = u_packet.u_send.pkt_phase_r;
  assign left       = u_packet.u_send.pkt_left_r;
  assign ctx_words  = u_packet.u_send.pkt_ctx_words_r;
  assign fifo_count = u_packet.u_send.pkt_fifo_count_r;
  assign fifo_rd    = u_packet.u_send.pkt_fifo_rd_r;
  assign fifo_wr    = u_packet.u_send.pkt_fifo_wr_r;
  assign s1_valid   = u_packet.u_send.pkt_s1_valid_r;
  assign s2_valid   = u_packet.u_send.pkt_s2_valid_r;
  assign s1_kind    = u_packet.u_send.pkt_s1_kind_r;
  assign s2_kind    = u_packet.u_send.pkt_s2_kind_r;
  assign s1_walk    = u_packet.u_send.pkt_s1_walk_r;
  assign s2_walk    = u_packet.u_send.pkt_s2_walk_r;
  assign s1_addr    = u_packet.u_send.pkt_s1_addr_r;
  assign s2_addr    = u_packet.u_send.pkt_s2_addr_r;
  assign wb_pending = u_packet.u_send.pkt_wb_pending_r;
  assign wb_addr    = u_packet.u_send.pkt_wb_addr_r;

  // Words of the packet on the stream accepted so far
  logic [3:0] accepted_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accepted_q <= '0;
    else if (accept) accepted_q <= pkt_tlast ? 4'd0 : accepted_q + 4'd1;
  end

  // Slots of the packet being issued
  logic [2:0] current;
  logic [7:0] issued;
  assign current = 3'(send - 4'd1);
  always_comb begin
    case (phase)
      3'd0: issued = 8'd0;
      3'd1: issued = 8'd1;
      3'd2: issued = 8'd2;
      3'd3: issued = 8'd3;
      3'd4: issued = 8'd4 + 8'(ctx_words) - 8'(left);
      default: issued = 8'd4 + 8'(ctx_words);
    endcase
    if (!active) issued = 8'd5 + 8'(entry_words[current]);
  end

  // The slots in flight in stream order: the output register, the buffer
  // from its read side, the second and the first read stage. Each is given
  // the packet (0 for the one on the stream, 1 for the next) and the slot
  // number that it must carry.
  logic       occupied   [POSITIONS];
  logic [1:0] kind       [POSITIONS];
  logic       expect_next[POSITIONS];
  logic [7:0] expect_slot[POSITIONS];
  logic [1:0] expect_kind[POSITIONS];
  logic [3:0] in_flight;
  always_comb begin
    logic       next_packet;
    logic [7:0] slot;
    logic [6:0] words;
    occupied[POS_OUT] = pkt_tvalid;
    kind[POS_OUT] = pkt_tuser ? 2'(SLOT_FIRST) : pkt_tlast ? 2'(SLOT_CHECK) : 2'(SLOT_CODE);
    for (int d = 0; d < 4; d++) begin
      occupied[1+d] = d < int'(fifo_count);
      kind[1+d] = u_packet.u_send.pkt_fifo_r[2'(fifo_rd+2'(d))][33:32];
    end
    occupied[POS_S2] = s2_valid;
    kind[POS_S2] = s2_kind;
    occupied[POS_S1] = s1_valid;
    kind[POS_S1] = s1_kind;
    in_flight = 4'(pkt_tvalid) + 4'(fifo_count) + 4'(s2_valid) + 4'(s1_valid);

    next_packet = 1'b0;
    slot = 8'(accepted_q);
    for (int p = 0; p < POSITIONS; p++) begin
      words = entry_words[3'(head+4'(next_packet))];
      expect_next[p] = next_packet;
      expect_slot[p] = slot;
      if (slot == 8'd0) expect_kind[p] = 2'(SLOT_FIRST);
      else if (slot < 8'd4) expect_kind[p] = 2'(SLOT_WORD);
      else if (slot < 8'd4 + 8'(words)) expect_kind[p] = 2'(SLOT_CODE);
      else expect_kind[p] = 2'(SLOT_CHECK);
      if (occupied[p]) begin
        if (expect_kind[p] == 2'(SLOT_CHECK)) begin
          next_packet = 1'b1;
          slot = 8'd0;
        end else begin
          slot = slot + 8'd1;
        end
      end
    end
  end

  // Where the watched word's code slot is
  localparam logic [2:0] L_NONE = 3'd0;
  localparam logic [2:0] L_S1 = 3'd1;
  localparam logic [2:0] L_S2 = 3'd2;
  localparam logic [2:0] L_BUFFER = 3'd3;
  localparam logic [2:0] L_OUT = 3'd4;
  localparam logic [2:0] L_GONE = 3'd5;
  logic [2:0] loc_q;
  logic [1:0] loc_index_q;
  logic       issue_watched;
  assign issue_watched = issue_code && rd_ptr == ptr_q && !read_q && (state_q == W_QUEUED || state_q == W_SENDING);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_q       <= L_NONE;
      loc_index_q <= '0;
    end else begin
      case (loc_q)
        L_NONE:   if (issue_watched) loc_q <= L_S1;
        L_S1:     loc_q <= L_S2;
        L_S2: begin
          loc_q       <= L_BUFFER;
          loc_index_q <= fifo_wr;
        end
        L_BUFFER: if (u_packet.u_send.pkt_fifo_pop && fifo_rd == loc_index_q) loc_q <= L_OUT;
        L_OUT:    if (accept) loc_q <= L_GONE;
        default:  ;
      endcase
    end
  end

  // Its position among the slots in flight, and the one its slot number gives
  logic [2:0] loc_position;
  logic [2:0] slot_position;
  logic       watched_next;
  logic [2:0] entry_index;
  assign watched_next = state_q == W_QUEUED && ahead_q != '0;
  assign entry_index  = 3'(head + 4'(ahead_q));
  always_comb begin
    case (loc_q)
      L_S1: loc_position = 3'(POS_S1);
      L_S2: loc_position = 3'(POS_S2);
      L_BUFFER: loc_position = 3'd1 + {1'b0, 2'(loc_index_q - fifo_rd)};
      L_OUT: loc_position = 3'(POS_OUT);
      default: loc_position = 3'd7;
    endcase
    slot_position = 3'd7;
    for (int p = POSITIONS - 1; p >= 0; p--) begin
      if (occupied[p] && expect_next[p] == watched_next && expect_slot[p] == 8'(HEADER_WORDS) + 8'(place_q))
        slot_position = 3'(p);
    end
  end

  always_comb begin
    if (rst_n && !fv_first) begin
      // Contract monitors and the queue
      assert (5'(open_now) == open_q);
      assert (5'(count) == queued_q);
      assert (count <= 4'(QUEUE_DEPTH) && 5'(count) + open_q <= 5'(QUEUE_DEPTH));
      assert (taken <= count && taken <= 4'd2);
      assert (PTR_W'(wr_ptr - start_ptr) == PTR_W'(tile_words_q));
      assert (int'(tile_words_q) <= TILE_WORDS);
      if (open_q == '0) assert (tile_words_q == '0);

      // Entries from the release pointer to the push pointer are valid, each
      // starts where the one before it ends, and the last ends at the open
      // tile's start

      // Reservation: the words of queued packets plus a full tile for
      // every open one fit the ring, also after the admissions that the
      // room flags allow
      assert (int'(committed) + TILE_WORDS * int'(open_q) <= RING_WORDS);
      if (u_packet.u_queue.pkt_room_one_r)
        assert (int'(committed) + TILE_WORDS * (int'(open_q) + 1) <= RING_WORDS &&
                int'(count) + int'(open_q) + 1 <= QUEUE_DEPTH);
      if (u_packet.u_queue.pkt_room_two_r)
        assert (int'(committed) + TILE_WORDS * (int'(open_q) + 2) <= RING_WORDS &&
                int'(count) + int'(open_q) + 2 <= QUEUE_DEPTH);
      if (room_q)
        assert (int'(committed) + TILE_WORDS * (int'(open_q) + 1) <= RING_WORDS &&
                int'(count) + int'(open_q) + 1 <= QUEUE_DEPTH);

      // Packetizer: the packet being issued is the last one taken, and the
      // read pointer stands at its next code word
      if (active) begin
        assert (taken != '0);
        assert (ctx_words == entry_words[current]);
        if (phase < 3'd4)
          assert (left == ctx_words && rd_ptr == entry_start[current]);
          else if (phase == 3'd4)
            assert (left != '0 && left <= ctx_words &&
                  rd_ptr == PTR_W'(entry_start[current] + PTR_W'(ctx_words - left)));
            else
              assert (phase == 3'd5 && left == '0 && rd_ptr == PTR_W'(entry_start[current] + PTR_W'(ctx_words)));
      end else begin
        assert (phase == 3'd0);
        assert (rd_ptr == (send == tail ? start_ptr : entry_start[send[2:0]]));
      end

      // Slots in flight: the buffer's pointers, the issue limit, the slots
      // of the taken packets that are not yet accepted, and their kinds
      assert (fifo_count <= 3'd4 && 2'(fifo_wr - fifo_rd) == fifo_count[1:0]);
      assert (int'(fifo_count) + int'(s1_valid) + int'(s2_valid) <= 4);
      if (taken == 4'd0) assert (in_flight == '0 && accepted_q == '0 && !active);
      if (taken == 4'd1) assert (8'(in_flight) + 8'(accepted_q) == issued);
      if (taken == 4'd2)
        assert (8'(in_flight) + 8'(accepted_q) == 8'd5 + 8'(entry_words[head[2:0]]) + issued);
      assert (8'(accepted_q) <= 8'd4 + 8'(entry_words[head[2:0]]));
      for (int p = 0; p < POSITIONS; p++) begin
        if (occupied[p]) begin
          if (p == POS_OUT)
            assert (pkt_tuser == (expect_kind[p] == 2'(SLOT_FIRST)) &&
                    pkt_tlast == (expect_kind[p] == 2'(SLOT_CHECK)));
            else assert (kind[p] == expect_kind[p]);
        end
      end

      // Walk reads and write-backs stay inside the queued words
      if (s1_walk) assert (PTR_W'(s1_addr - free_ptr) < PTR_W'(start_ptr - free_ptr));
      if (s2_walk) assert (PTR_W'(s2_addr - free_ptr) < PTR_W'(start_ptr - free_ptr));

      // The watched word
      assert (state_q <= W_DONE && loc_q <= L_GONE);
      if (state_q == W_DONE) assert (loc_q == L_NONE || loc_q == L_GONE);
      if (loc_q != L_NONE) assert (read_q);
      if (state_q == W_NONE)
        assert (!held_q && !rd_hit_q && !rd_hit_s2_q && loc_q == L_NONE && !read_q);
      if (rd_hit_q) assert (held_q);
      if (state_q == W_OPEN) begin
        assert (held_q && !read_q && loc_q == L_NONE && open_q != '0);
        assert (PTR_W'(ptr_q - start_ptr) < PTR_W'(wr_ptr - start_ptr));
        assert (PTR_W'(ptr_q - start_ptr) == PTR_W'(place_q));
        if (wb_pending) assert (wb_addr != ptr_q);
      end
      if (state_q == W_QUEUED || state_q == W_SENDING) begin
        assert (held_q || read_q);
        assert (5'(ahead_q) < 5'(count) && entry_valid[entry_index]);
        assert (ptr_q == PTR_W'(entry_start[entry_index] + PTR_W'(place_q)));
        assert (7'(place_q) < entry_words[entry_index]);
        assert (read_q == (5'(taken) > ahead_q && PTR_W'(rd_ptr - entry_start[entry_index]) > PTR_W'(place_q)));
        if (!read_q)
          assert (loc_q == L_NONE);
          else assert (loc_q != L_NONE && loc_q != L_GONE && loc_position == slot_position);
        if (!read_q && wb_pending) assert (wb_addr != ptr_q);
        if (!read_q && s1_walk && s1_addr == ptr_q) assert (rd_hit_q);
        if (!read_q && s2_walk && s2_addr == ptr_q) assert (rd_hit_s2_q);
      end
      if (state_q == W_QUEUED && ahead_q == '0) assert (accepted_q == '0);
      if (state_q == W_SENDING) begin
        assert (ahead_q == '0 && position_q == accepted_q && position_q != '0);
        assert (int'(position_q) <= HEADER_WORDS + int'(place_q));
      end
      if (loc_q == L_S1) assert (rd_hit_q);
      if (loc_q == L_S2) assert (rd_hit_s2_q);
      if (rd_hit_s2_q) assert (u_packet.u_send.pkt_s2_raw_r == {check, data_q});
      if (loc_q == L_BUFFER) assert (u_packet.u_send.pkt_fifo_r[loc_index_q][31:0] == data_q);
      if (loc_q == L_OUT) assert (pkt_tdata == data_q);
    end
  end

  // Properties
  logic live;
  assign live = (state_q == W_OPEN || state_q == W_QUEUED || state_q == W_SENDING) && !read_q;

  always_comb begin
    if (rst_n && !fv_first) begin
      // The watched word stays in the ring until the packetizer reads it
      if (live) assert (!hit_write);

      // The ring is never read and written at one address in one cycle
      assert (!(ram_wr_en && ram_rd_en && ram_wr_addr == ram_rd_addr));

      // It leaves at its place in its own packet, unchanged
      if (state_q == W_SENDING && accept) begin
        if (int'(position_q) == HEADER_WORDS + int'(place_q)) begin
          assert (pkt_tdata == data_q && !pkt_tlast && !pkt_tuser);
        end else begin
          assert (!pkt_tlast && !(pkt_tuser));
        end
      end
      if (state_q == W_QUEUED && accept && ahead_q == '0) assert (pkt_tuser);
    end
  end

  // Reachability: the watched word leaves as its tile's second code word,
  // and a word written in the third lap, over two earlier words at its
  // address, leaves at its place
  logic leaves;
  assign leaves = state_q == W_SENDING && accept && int'(position_q) == HEADER_WORDS + int'(place_q);
  always_comb begin
    if (rst_n && !fv_first) begin
      cover (leaves && place_q != '0);
      cover (leaves && lap_q >= 3'd2);
    end
  end

endmodule
