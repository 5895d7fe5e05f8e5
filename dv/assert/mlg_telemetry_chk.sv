// Assertions for the telemetry summarizer, its token buckets and packet buffers

module mlg_telemetry_chk #(
    parameter NUM_CHANNELS = 4,
    parameter REC_W = 485,
    parameter PKT_WORDS = 26
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [      NUM_CHANNELS-1:0] cfg_enable,
    input logic [      NUM_CHANNELS-1:0] sco_rec_valid,
    input logic [      NUM_CHANNELS-1:0] sco_rec_ready,
    input logic [NUM_CHANNELS*REC_W-1:0] sco_rec,
    input logic [                  31:0] tlm_tdata,
    input logic                          tlm_tlast,
    input logic                          tlm_tuser,
    input logic                          tlm_tvalid,
    input logic                          tlm_tready,
    input logic                          tlm_run,
    input logic [      NUM_CHANNELS-1:0] tlm_full,
    input logic                          tlm_stream,
    input logic [                   1:0] tlm_chan,
    input logic [      NUM_CHANNELS-1:0] tlm_packet_sent,
    input logic [      NUM_CHANNELS-1:0] tlm_token_drop,
    input logic [      NUM_CHANNELS-1:0] tlm_bp_drop,
    input logic [      NUM_CHANNELS-1:0] tlm_frame_done,
    input logic [      NUM_CHANNELS-1:0] tlm_frame_aborted
);

  int unsigned words;

  // Words of the packet on the downlink
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= 0;
    end else if (tlm_tvalid && tlm_tready) begin
      words <= tlm_tlast ? 0 : words + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The first edge still sees the random start state, because an
  // asynchronous reset that is already low at time zero has no edge.
  bit chk_started = 1'b0;
  always @(posedge clk) chk_started <= 1'b1;

  // Downlink handshake
  a_tvalid_held :
  assert property (tlm_tvalid && !tlm_tready |=> tlm_tvalid && $stable(
      tlm_tdata
  ) && $stable(
      tlm_tlast
  ) && $stable(
      tlm_tuser
  ));
  a_tlast_position :
  assert property (tlm_tvalid |-> tlm_tlast == (words == PKT_WORDS - 1));
  a_tuser_position :
  assert property (tlm_tvalid |-> tlm_tuser == (words == 0));
  a_no_valid_in_reset :
  assert property (@(posedge clk) chk_started && !rst_n |-> !tlm_tvalid);
  a_stream_from_full :
  assert property (tlm_stream |-> tlm_full[tlm_chan]);
  a_words_from_stream :
  assert property (tlm_tvalid |-> tlm_stream);

  generate
    for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan
      // Records from the scorer
      a_rec_held :
      assert property (sco_rec_valid[chan] && !sco_rec_ready[chan] |=>
          sco_rec_valid[chan] && $stable(
          sco_rec[chan*REC_W+:REC_W]
      ));
      a_disabled_takes :
      assert property (tlm_run && !cfg_enable[chan] |-> sco_rec_ready[chan]);
      // One outcome per record
      a_one_outcome :
      assert property ($onehot0({tlm_packet_sent[chan], tlm_token_drop[chan], tlm_bp_drop[chan]}));
      a_outcome_is_frame :
      assert property ((tlm_packet_sent[chan] || tlm_token_drop[chan] || tlm_bp_drop[chan]) ==
          tlm_frame_done[chan]);
      a_aborted_is_frame :
      assert property (tlm_frame_aborted[chan] |-> tlm_frame_done[chan]);
    end
  endgenerate

endmodule

module mlg_token_bucket_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tlm_enable,
    input logic [15:0] tlm_depth,
    input logic        tlm_frame_end,
    input logic        tlm_decision_pop,
    input logic [ 2:0] tlm_decision_cnt,
    input logic [31:0] tlm_level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Decision queue. Ingest keeps at most four frames in flight, and a frame's
  // own decision is pushed while it is one of them, so a push never finds
  // the queue full, even in a cycle that also pops.
  a_no_overflow :
  assert property (tlm_enable && tlm_frame_end |-> tlm_decision_cnt < 4);
  a_no_underflow :
  assert property (tlm_decision_pop |-> tlm_decision_cnt != 0);
  a_count_range :
  assert property (tlm_decision_cnt <= 4);

  // Out of reset for a whole cycle
  // The reset synchronizer releases at an edge whose flip-flops still see
  // reset, so a check that looks one cycle back starts an edge later.
  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // Level never above the depth it was clipped to
  a_level_clipped :
  assert property (##1 tlm_level <= {$past(tlm_depth), 16'h0000});
  a_disabled_full :
  assert property (settled && !tlm_enable |=> tlm_level == {$past(tlm_depth), 16'h0000});

endmodule

module mlg_packet_buffer_chk (
    input logic clk,
    input logic rst_n,
    input logic tlm_load,
    input logic tlm_release,
    input logic tlm_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_load_when_free :
  assert property (tlm_load |-> !tlm_full);
  a_release_when_full :
  assert property (tlm_release |-> tlm_full);
  a_load_fills :
  assert property (tlm_load |=> tlm_full);

endmodule

bind mlg_telemetry mlg_telemetry_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .REC_W       (REC_W),
    .PKT_WORDS   (PKT_WORDS)
) u_telemetry_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_enable       (cfg_enable),
    .sco_rec_valid    (sco_rec_valid),
    .sco_rec_ready    (sco_rec_ready),
    .sco_rec          (sco_rec),
    .tlm_tdata        (tlm_tdata),
    .tlm_tlast        (tlm_tlast),
    .tlm_tuser        (tlm_tuser),
    .tlm_tvalid       (tlm_tvalid),
    .tlm_tready       (tlm_tready),
    .tlm_run          (tlm_run_r),
    .tlm_full         (tlm_full),
    .tlm_stream       (tlm_stream_r),
    .tlm_chan         (tlm_chan_r),
    .tlm_packet_sent  (tlm_packet_sent),
    .tlm_token_drop   (tlm_token_drop),
    .tlm_bp_drop      (tlm_bp_drop),
    .tlm_frame_done   (tlm_frame_done),
    .tlm_frame_aborted(tlm_frame_aborted)
);

bind mlg_token_bucket mlg_token_bucket_chk u_token_bucket_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tlm_enable      (tlm_enable),
    .tlm_depth       (tlm_depth),
    .tlm_frame_end   (tlm_frame_end),
    .tlm_decision_pop(tlm_pop),
    .tlm_decision_cnt(tlm_decision_cnt_r),
    .tlm_level       (tlm_level_r)
);

bind mlg_packet_buffer mlg_packet_buffer_chk u_packet_buffer_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tlm_load   (tlm_load),
    .tlm_release(tlm_release),
    .tlm_full   (tlm_full_r)
);
