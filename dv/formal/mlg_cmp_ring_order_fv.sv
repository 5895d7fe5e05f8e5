// Order of the code words through the packet unit's ring
//
// The packet unit runs at a ring of 8 words with a tile limit of 2 words,
// on free packer words and ends, free downstream ready and APIDs, and
// admissions that keep the contract: an admission only after a cycle with
// room, words and ends only of admitted tiles, ends in admission order, and
// at most TILE_WORDS words per tile. The ring array is cut. We pick one
// packer word, record its ring pointer, data and place in its tile, and
// answer reads of its address with it, SECDED check bits included, until
// the address is written again; every other read returns free data. The
// word must not be overwritten before the packetizer reads it, and once its
// tile has a good end it must leave as code word number place of the packet
// that follows the packets queued ahead of it, unchanged. A dropped tile's
// word is no longer watched.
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

module mlg_cmp_ring_order_fv (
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

  localparam int RING_ADDR_W = 3;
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
    end else begin
      if (pick) begin
        state_q <= pck_end_valid ? W_QUEUED : W_OPEN;
        ahead_q <= queued_q - 5'(accept && pkt_tlast);
        ptr_q   <= wr_ptr;
        data_q  <= pck_word_data;
        place_q <= tile_words_q;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_hit_q <= 1'b0;
    else rd_hit_q <= ram_rd_en && ram_rd_addr == addr && held_q && !hit_write;
  end
  assign u_packet.u_ring.ram_rd_data = rd_hit_q ? {check, data_q} : fv_rd_data;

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

  // Reachability: the watched word leaves as its tile's second code word
  always_comb begin
    if (rst_n && !fv_first)
      cover (state_q == W_SENDING && accept && int'(position_q) == HEADER_WORDS + int'(place_q) &&
             place_q != '0);
  end

endmodule
