// Telemetry summarizer. Each channel takes a send or drop decision from its
// token bucket at every frame end and pairs it in order with the frame record
// from the scorer, which either builds a packet into the channel's one-packet
// buffer or counts a drop. The downlink serves the full buffers round-robin,
// one whole packet at a time, through an output register.
module mlg_telemetry #(
    parameter NUM_CHANNELS = 4,
    parameter BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_apid,
    cfg_token_rate,
    cfg_token_depth,
    ing_frame_end,
    sco_rec_valid,
    sco_rec_ready,
    sco_rec,
    scb_degraded,
    tlm_tdata,
    tlm_tlast,
    tlm_tuser,
    tlm_tvalid,
    tlm_tready,
    tlm_packet_sent,
    tlm_token_drop,
    tlm_bp_drop,
    tlm_frame_done,
    tlm_frame_aborted
);

  `include "mlg_params.vh"

  localparam WORD_W = 32;
  localparam WORD_IDX_W = 5;
  localparam FRAME_NO_W = 32;
  localparam CHAN_W = 2;
  localparam integer PKT_WORDS_INT = PKT_WORDS;
  localparam integer CHAN_COUNT_INT = NUM_CHANNELS;
  localparam integer CHAN_LAST_INT = NUM_CHANNELS - 1;
  localparam [WORD_IDX_W-1:0] WORD_DONE = PKT_WORDS_INT[WORD_IDX_W-1:0];
  localparam [WORD_IDX_W-1:0] WORD_LAST = WORD_DONE - 1'b1;
  localparam [CHAN_W:0] CHAN_COUNT = CHAN_COUNT_INT[CHAN_W:0];
  localparam [CHAN_W-1:0] CHAN_LAST = CHAN_LAST_INT[CHAN_W-1:0];
  localparam REC_ABORTED_BIT = HIST_BINS * TILE_COUNT_W + TOP_N * TOP_ENTRY_W + TILE_COUNT_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHANNELS-1:0] cfg_enable;
  input wire [NUM_CHANNELS*APID_W-1:0] cfg_apid;
  input wire [NUM_CHANNELS*CNT_W-1:0] cfg_token_rate;
  input wire [NUM_CHANNELS*CNT_W-1:0] cfg_token_depth;
  input wire [NUM_CHANNELS-1:0] ing_frame_end;
  input wire [NUM_CHANNELS-1:0] sco_rec_valid;
  output wire [NUM_CHANNELS-1:0] sco_rec_ready;
  input wire [NUM_CHANNELS*REC_W-1:0] sco_rec;
  input wire [NUM_CHANNELS-1:0] scb_degraded;
  output wire [WORD_W-1:0] tlm_tdata;
  output wire tlm_tlast;
  output wire tlm_tuser;
  output wire tlm_tvalid;
  input wire tlm_tready;
  output wire [NUM_CHANNELS-1:0] tlm_packet_sent;
  output wire [NUM_CHANNELS-1:0] tlm_token_drop;
  output wire [NUM_CHANNELS-1:0] tlm_bp_drop;
  output wire [NUM_CHANNELS-1:0] tlm_frame_done;
  output wire [NUM_CHANNELS-1:0] tlm_frame_aborted;

  // Records are refused in reset
  reg tlm_run_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlm_run_r <= 1'b0;
    end else begin
      tlm_run_r <= 1'b1;
    end
  end

  // Downlink state
  reg tlm_stream_r;
  reg [CHAN_W-1:0] tlm_chan_r;
  reg [WORD_IDX_W-1:0] tlm_word_idx_r;
  reg tlm_tvalid_r;
  reg tlm_tlast_r;
  reg tlm_tuser_r;
  reg [WORD_W-1:0] tlm_tdata_r;

  wire [NUM_CHANNELS-1:0] tlm_full;
  wire [WORD_W-1:0] tlm_word[0:NUM_CHANNELS-1];
  wire tlm_last_accept = tlm_tvalid_r & tlm_tready & tlm_tlast_r;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CHANNELS; chan = chan + 1) begin : g_chan
      wire                  tlm_decision_valid;
      wire                  tlm_decision_send;
      wire                  tlm_rec_take;
      wire                  tlm_build;
      reg  [     SEQ_W-1:0] tlm_seq_r;
      reg  [FRAME_NO_W-1:0] tlm_frame_r;
      reg  [     CNT_W-1:0] tlm_token_drops_r;
      reg  [     CNT_W-1:0] tlm_bp_drops_r;
      reg                   tlm_packet_sent_r;
      reg                   tlm_token_drop_r;
      reg                   tlm_bp_drop_r;
      reg                   tlm_frame_done_r;
      reg                   tlm_frame_aborted_r;

      mlg_token_bucket #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH  (BANK_DEPTH)
      ) u_bucket (
          .clk               (clk),
          .rst_n             (rst_n),
          .tlm_enable        (cfg_enable[chan]),
          .tlm_rate          (cfg_token_rate[chan*CNT_W+:CNT_W]),
          .tlm_depth         (cfg_token_depth[chan*CNT_W+:CNT_W]),
          .tlm_frame_end     (ing_frame_end[chan] & cfg_enable[chan]),
          .tlm_decision_pop  (tlm_rec_take),
          .tlm_decision_valid(tlm_decision_valid),
          .tlm_decision_send (tlm_decision_send)
      );

      // A record waits for its decision. While disabled, records are taken and dropped.
      assign sco_rec_ready[chan] = tlm_run_r & (~cfg_enable[chan] | tlm_decision_valid);
      assign tlm_rec_take = sco_rec_valid[chan] & sco_rec_ready[chan] & cfg_enable[chan];
      assign tlm_build = tlm_rec_take & tlm_decision_send & ~tlm_full[chan];

      // Counters
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tlm_seq_r         <= {SEQ_W{1'b0}};
          tlm_frame_r       <= {FRAME_NO_W{1'b0}};
          tlm_token_drops_r <= {CNT_W{1'b0}};
          tlm_bp_drops_r    <= {CNT_W{1'b0}};
        end else if (tlm_rec_take) begin
          tlm_frame_r <= tlm_frame_r + 1'b1;
          if (tlm_build) begin
            tlm_seq_r <= tlm_seq_r + 1'b1;
          end
          if (!tlm_decision_send && tlm_token_drops_r != {CNT_W{1'b1}}) begin
            tlm_token_drops_r <= tlm_token_drops_r + 1'b1;
          end
          if (tlm_decision_send && tlm_full[chan] && tlm_bp_drops_r != {CNT_W{1'b1}}) begin
            tlm_bp_drops_r <= tlm_bp_drops_r + 1'b1;
          end
        end
      end

      // Events
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tlm_packet_sent_r   <= 1'b0;
          tlm_token_drop_r    <= 1'b0;
          tlm_bp_drop_r       <= 1'b0;
          tlm_frame_done_r    <= 1'b0;
          tlm_frame_aborted_r <= 1'b0;
        end else begin
          tlm_packet_sent_r   <= tlm_build;
          tlm_token_drop_r    <= tlm_rec_take & ~tlm_decision_send;
          tlm_bp_drop_r       <= tlm_rec_take & tlm_decision_send & tlm_full[chan];
          tlm_frame_done_r    <= tlm_rec_take;
          tlm_frame_aborted_r <= tlm_rec_take & sco_rec[chan*REC_W+REC_ABORTED_BIT];
        end
      end

      assign tlm_packet_sent[chan]   = tlm_packet_sent_r;
      assign tlm_token_drop[chan]    = tlm_token_drop_r;
      assign tlm_bp_drop[chan]       = tlm_bp_drop_r;
      assign tlm_frame_done[chan]    = tlm_frame_done_r;
      assign tlm_frame_aborted[chan] = tlm_frame_aborted_r;

      mlg_packet_buffer #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .BANK_DEPTH  (BANK_DEPTH),
          .CHANNEL     (chan)
      ) u_buffer (
          .clk               (clk),
          .rst_n             (rst_n),
          .tlm_load          (tlm_build),
          .tlm_rec_in        (sco_rec[chan*REC_W+:REC_W]),
          .tlm_apid_in       (cfg_apid[chan*APID_W+:APID_W]),
          .tlm_seq_in        (tlm_seq_r),
          .tlm_frame_in      (tlm_frame_r),
          .tlm_token_drops_in(tlm_token_drops_r),
          .tlm_bp_drops_in   (tlm_bp_drops_r),
          .tlm_degraded_in   (scb_degraded[chan]),
          .tlm_release       (tlm_last_accept && tlm_chan_r == chan),
          .tlm_full          (tlm_full[chan]),
          .tlm_word_idx      (tlm_word_idx_r),
          .tlm_word          (tlm_word[chan])
      );
    end
  endgenerate

  // Round-robin pick, starting after the channel served last
  reg                  tlm_pick_valid;
  reg     [CHAN_W-1:0] tlm_pick_chan;
  reg     [  CHAN_W:0] tlm_candidate;
  integer              offset;
  integer              pick_index;

  always @* begin
    tlm_pick_valid = 1'b0;
    tlm_pick_chan  = {CHAN_W{1'b0}};
    for (offset = NUM_CHANNELS; offset >= 1; offset = offset - 1) begin
      tlm_candidate = {1'b0, tlm_chan_r} + offset[CHAN_W:0];
      if (tlm_candidate >= CHAN_COUNT) begin
        tlm_candidate = tlm_candidate - CHAN_COUNT;
      end
      for (pick_index = 0; pick_index < NUM_CHANNELS; pick_index = pick_index + 1) begin
        if (tlm_candidate == pick_index[CHAN_W:0] && tlm_full[pick_index]) begin
          tlm_pick_valid = 1'b1;
          tlm_pick_chan  = tlm_candidate[CHAN_W-1:0];
        end
      end
    end
  end

  // Word of the channel being sent
  reg     [WORD_W-1:0] tlm_word_sel;
  integer              word_index;

  always @* begin
    tlm_word_sel = {WORD_W{1'b0}};
    for (word_index = 0; word_index < NUM_CHANNELS; word_index = word_index + 1) begin
      if (tlm_chan_r == word_index[CHAN_W-1:0]) begin
        tlm_word_sel = tlm_word[word_index];
      end
    end
  end

  // Packet sequencer. Between packets tlm_chan_r holds the channel served last.
  wire tlm_out_free = ~tlm_tvalid_r | tlm_tready;
  wire tlm_load_word = tlm_stream_r & (tlm_word_idx_r != WORD_DONE) & tlm_out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlm_stream_r   <= 1'b0;
      tlm_chan_r     <= CHAN_LAST;
      tlm_word_idx_r <= {WORD_IDX_W{1'b0}};
    end else if (!tlm_stream_r) begin
      if (tlm_pick_valid) begin
        tlm_stream_r   <= 1'b1;
        tlm_chan_r     <= tlm_pick_chan;
        tlm_word_idx_r <= {WORD_IDX_W{1'b0}};
      end
    end else if (tlm_last_accept) begin
      tlm_stream_r <= 1'b0;
    end else if (tlm_load_word) begin
      tlm_word_idx_r <= tlm_word_idx_r + 1'b1;
    end
  end

  // Output register
  // TUSER marks the first word of every packet, so a receiver that lost the
  // end of a packet to a reset can drop it and frame the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlm_tvalid_r <= 1'b0;
      tlm_tlast_r  <= 1'b0;
      tlm_tuser_r  <= 1'b0;
    end else if (tlm_load_word) begin
      tlm_tvalid_r <= 1'b1;
      tlm_tlast_r  <= tlm_word_idx_r == WORD_LAST;
      tlm_tuser_r  <= tlm_word_idx_r == {WORD_IDX_W{1'b0}};
    end else if (tlm_tready) begin
      tlm_tvalid_r <= 1'b0;
      tlm_tlast_r  <= 1'b0;
      tlm_tuser_r  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tlm_load_word) begin
      tlm_tdata_r <= tlm_word_sel;
    end
  end

  assign tlm_tdata  = tlm_tdata_r;
  assign tlm_tlast  = tlm_tlast_r;
  assign tlm_tuser  = tlm_tuser_r;
  assign tlm_tvalid = tlm_tvalid_r;

endmodule
