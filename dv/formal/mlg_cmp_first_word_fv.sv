// First-word latency of the packet unit
//
// The packet unit runs on free packer words and ends, admissions, APIDs and
// downstream ready. The ring array is cut, so its read data is free. When a
// good end arrives while the queue is empty and nothing is being sent, the
// tile's first packet word must be presented within FIRST_BOUND cycles of
// that edge while pkt_tready is high.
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

module mlg_cmp_first_word_fv (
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

    // Ring read data
    input logic [38:0] fv_rd_data
);

  // Cycles from the good end's edge to the first word, inclusive
  localparam int FIRST_BOUND = 6;

  logic [31:0] pkt_tdata;
  logic        pkt_tuser;
  logic        pkt_tlast;
  logic        pkt_tvalid;

  mlg_cmp_packet u_packet (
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
      .pkt_room               (),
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

  assign u_packet.u_ring.ram_rd_data = fv_rd_data;

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // A good end that finds the output idle
  logic [3:0] queued;
  logic       sending;
  logic       idle_end;
  assign queued   = u_packet.u_queue.pkt_count;
  assign sending  = u_packet.pkt_sending;
  assign idle_end = pck_end_valid && !pck_end_drop && queued == '0 && !sending;

  logic       waiting_q;
  logic [3:0] age_q;
  logic       first_word;
  assign first_word = pkt_tvalid && pkt_tuser;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      age_q     <= '0;
    end else if (idle_end) begin
      waiting_q <= 1'b1;
      age_q     <= 4'd1;
    end else if (waiting_q) begin
      if (first_word) waiting_q <= 1'b0;
      else age_q <= age_q + 4'd1;
    end
  end

  always_comb begin
    if (waiting_q) assume (pkt_tready);
  end

  // Properties
  always_comb begin
    if (rst_n && !fv_first) begin
      // The first word comes within the bound, and nothing else comes first
      if (waiting_q) assert (int'(age_q) <= FIRST_BOUND);
      if (waiting_q && !first_word) assert (!pkt_tvalid);
      cover (waiting_q && first_word && int'(age_q) == FIRST_BOUND);
    end
  end

endmodule
