// Packet input of the router. A word is registered as it is accepted, framed
// and checked in the next cycle, and its ring word, queue entry or drop goes
// to the queue a cycle later. The route table is compared with word 0's APID
// while word 0 is framed, and the verdict joins the checks of word 1 one
// stage late, where it can still turn word 1 into a route drop. A packet
// holds a queue entry and MAX_WORDS of ring from its start flag, which keeps
// rin_tready high inside it.
module mlg_rtr_ingest #(
    parameter RTR_OUTPUTS = 2,
    parameter RTR_RING_ADDR_W = 9,
    parameter INPUT_INDEX = 0
) (
    clk,
    rst_n,
    rin_tdata,
    rin_tuser,
    rin_tlast,
    rin_tvalid,
    rin_tready,
    cfg_enable,
    cfg_max_words,
    cfg_default_route,
    cfg_route_valid,
    cfg_route_apid,
    cfg_route_mask,
    cfg_route_inputs,
    cfg_route_dest,
    que_room,
    que_wr_addr,
    ing_reserved,
    ing_push,
    ing_push_length,
    ing_push_dest,
    ing_rewind,
    ing_wr_en,
    ing_wr_addr,
    ing_wr_data,
    ing_count_packet,
    ing_count_words,
    ing_drop,
    ing_tmr_fixes
);

  `include "mlg_rtr_params.vh"

  localparam OUT = RTR_OUTPUTS;
  localparam AW = RTR_RING_ADDR_W;
  localparam LEN_W = RTR_LENGTH_W;
  localparam FIX_W = 8;

  input wire clk;
  input wire rst_n;

  // Packet stream
  input wire [RTR_WORD_W-1:0] rin_tdata;
  input wire rin_tuser;
  input wire rin_tlast;
  input wire rin_tvalid;
  output wire rin_tready;

  // Configuration
  input wire cfg_enable;
  input wire [LEN_W-1:0] cfg_max_words;
  input wire [RTR_MAX_OUTPUTS-1:0] cfg_default_route;
  input wire [RTR_ROUTES-1:0] cfg_route_valid;
  input wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_apid;
  input wire [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_mask;
  input wire [RTR_ROUTES*RTR_MAX_INPUTS-1:0] cfg_route_inputs;
  input wire [RTR_ROUTES*RTR_MAX_OUTPUTS-1:0] cfg_route_dest;

  // Queue
  input wire que_room;
  input wire [AW-1:0] que_wr_addr;
  output wire [1:0] ing_reserved;
  output wire ing_push;
  output wire [LEN_W-1:0] ing_push_length;
  output wire [OUT-1:0] ing_push_dest;
  output wire ing_rewind;

  // Ring port A
  output wire ing_wr_en;
  output wire [AW-1:0] ing_wr_addr;
  output wire [RTR_RING_W-1:0] ing_wr_data;

  // Counters
  output wire ing_count_packet;
  output wire [LEN_W-1:0] ing_count_words;
  output wire [RTR_DROP_KINDS-1:0] ing_drop;
  output wire [FIX_W-1:0] ing_tmr_fixes;

  // Input states; disabled is the waiting state with the enable clear
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_WAIT = 2'd0;
  localparam [STATE_W-1:0] ST_IDLE = 2'd1;
  localparam [STATE_W-1:0] ST_PACKET = 2'd2;
  localparam [STATE_W-1:0] ST_DISCARD = 2'd3;

  // Route verdicts
  localparam VERDICT_W = 2;
  localparam [VERDICT_W-1:0] VERDICT_ROUTED = 2'd0;
  localparam [VERDICT_W-1:0] VERDICT_UNPERMITTED = 2'd1;
  localparam [VERDICT_W-1:0] VERDICT_UNROUTED = 2'd2;

  localparam FRAME_W = STATE_W + 2 * LEN_W;
  localparam ROUTE_W = VERDICT_W + OUT;
  localparam STAGE1_W = 5;
  localparam STAGE2_W = 5 + RTR_DROP_KINDS;
  localparam FIXES = 5;
  localparam FIX_HOLD = 0;
  localparam FIX_FRAME = 1;
  localparam FIX_ROUTE = 2;
  localparam FIX_STAGE1 = 3;
  localparam FIX_STAGE2 = 4;
  localparam FIX_COUNT_W = 3;
  localparam [LEN_W-1:0] ONE_WORD = 1;
  localparam [LEN_W-1:0] TWO_WORDS = 2;

  wire [FIXES-1:0] ing_fix;

  // Framing state, voted, and its next value
  wire [FRAME_W-1:0] ing_frame_q;
  wire [STATE_W-1:0] ing_state_q = ing_frame_q[FRAME_W-1-:STATE_W];
  wire [LEN_W-1:0] ing_word_q = ing_frame_q[2*LEN_W-1-:LEN_W];
  wire [LEN_W-1:0] ing_length_q = ing_frame_q[LEN_W-1:0];
  reg [STATE_W-1:0] ing_state_d;
  reg [LEN_W-1:0] ing_word_d;
  reg [LEN_W-1:0] ing_length_d;

  // Admission
  wire ing_hold_q;
  reg ing_hold_d;

  // Ready follows the core reset itself, so nothing is taken in reset.
  assign rin_tready = rst_n & (~cfg_enable | ing_hold_q | que_room);

  wire ing_accept = rin_tvalid & rin_tready;
  wire ing_live = ing_accept & cfg_enable;
  wire ing_live_last = ing_live & rin_tlast;
  wire ing_live_start = ing_live & rin_tuser & ~rin_tlast;

  // A packet holds its reservation from the start flag. A start flag inside
  // takes it over, also in the cycle or two in which a drop without tlast is
  // still on its way through the checks. A start flag with tlast is dropped
  // at word 0 and needs none.
  always @(*) begin
    if (!cfg_enable) begin
      ing_hold_d = 1'b0;
    end else if (ing_live_last) begin
      ing_hold_d = 1'b0;
    end else if (ing_live_start) begin
      ing_hold_d = 1'b1;
    end else begin
      ing_hold_d = ing_hold_q & (ing_state_d == ST_PACKET);
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data(ing_hold_d),
      .tmr_q      (ing_hold_q),
      .tmr_fix    (ing_fix[FIX_HOLD])
  );

  // Word register. Its control bits and those of the next stage are TMR,
  // because a flipped valid or end bit would frame or push a packet.
  wire [STAGE1_W-1:0] ing_stage1_q;
  wire ing_valid_s1 = ing_stage1_q[4];
  wire ing_user_s1 = ing_stage1_q[3];
  wire ing_last_s1 = ing_stage1_q[2];
  wire ing_held_end_s1 = ing_stage1_q[1];
  wire ing_enable_s1 = ing_stage1_q[0];
  reg [RTR_WORD_W-1:0] ing_data_s1;

  mlg_tmr_reg #(
      .WIDTH      (STAGE1_W),
      .RESET_VALUE({STAGE1_W{1'b0}})
  ) u_stage1 (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(1'b1),
      .tmr_wr_data({
        ing_live, ing_live & rin_tuser, ing_live_last, ing_hold_q & ing_live_last, cfg_enable
      }),
      .tmr_q(ing_stage1_q),
      .tmr_fix(ing_fix[FIX_STAGE1])
  );

  // Check bits of the word in either half of a ring word, XORed later into
  // the pair's. Taken on arrival, they turn an upset in a staged word into a
  // single error in the ring.
  localparam CHECK_W = RTR_CHECK_W;
  wire [CHECK_W-1:0] ing_low_check_in;
  wire [CHECK_W-1:0] ing_high_check_in;
  reg  [CHECK_W-1:0] ing_low_check_s1;
  reg  [CHECK_W-1:0] ing_high_check_s1;

  mlg_secded_enc #(
      .DATA_W (RTR_PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_encode_low (
      .enc_data ({{RTR_WORD_W{1'b0}}, rin_tdata}),
      .enc_check(ing_low_check_in)
  );

  mlg_secded_enc #(
      .DATA_W (RTR_PAIR_W),
      .CHECK_W(CHECK_W)
  ) u_encode_high (
      .enc_data ({rin_tdata, {RTR_WORD_W{1'b0}}}),
      .enc_check(ing_high_check_in)
  );

  always @(posedge clk) begin
    if (ing_live) begin
      ing_data_s1       <= rin_tdata;
      ing_low_check_s1  <= ing_low_check_in;
      ing_high_check_s1 <= ing_high_check_in;
    end
  end

  // Header fields of the registered word
  wire ing_version_bad = |ing_data_s1[RTR_VERSION_MSB:RTR_VERSION_LSB];
  wire [RTR_APID_W-1:0] ing_apid_s1 = ing_data_s1[RTR_APID_MSB:RTR_APID_LSB];
  wire ing_idle_apid = (ing_apid_s1 == RTR_APID_IDLE);
  wire [RTR_DATA_LENGTH_W-1:0] ing_data_length =
      ing_data_s1[RTR_DATA_LENGTH_MSB:RTR_DATA_LENGTH_LSB];

  // The data length is 4 L - 7, so a good one is 1 modulo 4 and L is its
  // upper bits plus 2, which also keeps L at 2 or more.
  wire [RTR_DATA_LENGTH_W-3:0] ing_length_quarter = ing_data_length[RTR_DATA_LENGTH_W-1:2];
  wire [LEN_W:0] ing_header_length = {1'b0, ing_length_quarter[LEN_W-1:0]} + {1'b0, TWO_WORDS};
  wire ing_length_bad = (ing_data_length[1:0] != 2'b01) |
      (|ing_length_quarter[RTR_DATA_LENGTH_W-3:LEN_W]) |
      (ing_header_length > {1'b0, cfg_max_words});

  // Control bits of the second stage
  wire [STAGE2_W-1:0] ing_stage2_q;
  wire ing_route_load_s2 = ing_stage2_q[RTR_DROP_KINDS+4];
  wire ing_wr_s2 = ing_stage2_q[RTR_DROP_KINDS+3];
  wire ing_good_end_s2 = ing_stage2_q[RTR_DROP_KINDS+2];
  wire ing_route_check_s2 = ing_stage2_q[RTR_DROP_KINDS+1];
  wire ing_held_end_s2 = ing_stage2_q[RTR_DROP_KINDS];
  wire [RTR_DROP_KINDS-1:0] ing_framing_drop_s2 = ing_stage2_q[RTR_DROP_KINDS-1:0];

  // Route verdict of the open packet, known one cycle after its word 1
  wire [ROUTE_W-1:0] ing_route_q;
  wire [VERDICT_W-1:0] ing_verdict_q = ing_route_q[ROUTE_W-1-:VERDICT_W];
  wire [OUT-1:0] ing_route_dest_q = ing_route_q[OUT-1:0];
  wire ing_route_bad = ing_route_check_s2 & (ing_verdict_q != VERDICT_ROUTED);

  // A packet that fails its route at word 1 is already discarding
  wire [STATE_W-1:0] ing_state_now = (ing_route_bad && ing_state_q == ST_PACKET) ? ST_DISCARD :
      ing_state_q;
  wire ing_in_packet = (ing_state_now == ST_PACKET);
  wire ing_length_word = (ing_word_q == ONE_WORD);
  wire [LEN_W-1:0] ing_expected = ing_length_word ? ing_header_length[LEN_W-1:0] : ing_length_q;
  wire ing_at_last = (ing_word_q + ONE_WORD) == ing_expected;

  // Word outcome, first rule wins
  reg [RTR_DROP_KINDS-1:0] ing_framing_drop;
  reg ing_store;
  reg ing_good_end;
  reg ing_route_check;

  always @(*) begin
    ing_state_d      = ing_state_now;
    ing_word_d       = ing_word_q;
    ing_length_d     = ing_length_q;
    ing_framing_drop = {RTR_DROP_KINDS{1'b0}};
    ing_store        = 1'b0;
    ing_good_end     = 1'b0;
    ing_route_check  = 1'b0;
    if (!ing_enable_s1) begin
      ing_state_d                         = ST_WAIT;
      ing_framing_drop[RTR_DROP_DISABLED] = ing_in_packet;
    end else if (ing_valid_s1 && ing_user_s1) begin
      ing_framing_drop[RTR_DROP_CUT] = ing_in_packet;
      ing_word_d = ONE_WORD;
      if (ing_version_bad) begin
        ing_framing_drop[RTR_DROP_VERSION] = 1'b1;
        ing_state_d = ing_last_s1 ? ST_IDLE : ST_DISCARD;
      end else if (ing_idle_apid) begin
        ing_framing_drop[RTR_DROP_IDLE] = 1'b1;
        ing_state_d = ing_last_s1 ? ST_IDLE : ST_DISCARD;
      end else if (ing_last_s1) begin
        ing_framing_drop[RTR_DROP_EARLY_LAST] = 1'b1;
        ing_state_d = ST_IDLE;
      end else begin
        ing_store   = 1'b1;
        ing_state_d = ST_PACKET;
      end
    end else if (ing_valid_s1) begin
      case (ing_state_now)
        ST_IDLE: begin
          ing_framing_drop[RTR_DROP_NO_START] = 1'b1;
          ing_state_d = ST_WAIT;
        end
        ST_DISCARD: begin
          if (ing_last_s1) begin
            ing_state_d = ST_IDLE;
          end
        end
        ST_PACKET: begin
          ing_route_check = ing_length_word & ~ing_length_bad;
          if (ing_length_word && ing_length_bad) begin
            ing_framing_drop[RTR_DROP_LENGTH] = 1'b1;
            ing_state_d = ing_last_s1 ? ST_IDLE : ST_DISCARD;
          end else if (ing_last_s1 && !ing_at_last) begin
            ing_framing_drop[RTR_DROP_EARLY_LAST] = 1'b1;
            ing_state_d = ST_IDLE;
          end else if (!ing_last_s1 && ing_at_last) begin
            ing_framing_drop[RTR_DROP_MISSING_LAST] = 1'b1;
            ing_state_d = ST_DISCARD;
          end else begin
            ing_store    = 1'b1;
            ing_word_d   = ing_word_q + ONE_WORD;
            ing_length_d = ing_expected;
            if (ing_last_s1) begin
              ing_good_end = 1'b1;
              ing_state_d  = ST_IDLE;
            end
          end
        end
        default: begin
          // Waiting for a start flag
        end
      endcase
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (FRAME_W),
      .RESET_VALUE({ST_WAIT, {(2 * LEN_W) {1'b0}}})
  ) u_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (1'b1),
      .tmr_wr_data({ing_state_d, ing_word_d, ing_length_d}),
      .tmr_q      (ing_frame_q),
      .tmr_fix    (ing_fix[FIX_FRAME])
  );

  // Word pairs with check bits; word 0 comes with the start flag and is even
  wire ing_odd_word = ~ing_user_s1 & ing_word_q[0];
  wire ing_write_now = ing_store & (ing_odd_word | ing_good_end);
  reg [RTR_WORD_W-1:0] ing_pair_low_r;
  reg [CHECK_W-1:0] ing_pair_low_check_r;
  wire [RTR_PAIR_W-1:0] ing_pair = ing_odd_word ? {ing_data_s1, ing_pair_low_r} :
      {{RTR_WORD_W{1'b0}}, ing_data_s1};
  wire [CHECK_W-1:0] ing_pair_check = ing_odd_word ? ing_pair_low_check_r ^ ing_high_check_s1 :
      ing_low_check_s1;

  // Pair and stage data load on every word, which keeps the word's checks
  // off their enables. The TMR control bits decide what is written.
  always @(posedge clk) begin
    if (ing_valid_s1 && !ing_odd_word) begin
      ing_pair_low_r       <= ing_data_s1;
      ing_pair_low_check_r <= ing_low_check_s1;
    end
  end

  // Route compare, with the table as it is in word 0's framing cycle
  wire ing_route_load_now = ing_valid_s1 & ing_user_s1;
  wire [RTR_ROUTES-1:0] ing_match_now;
  wire [RTR_ROUTES-1:0] ing_permit_now;
  wire [RTR_ROUTES*OUT-1:0] ing_dest_now;

  genvar route;
  generate
    for (route = 0; route < RTR_ROUTES; route = route + 1) begin : g_route
      wire [RTR_APID_W-1:0] ing_route_apid = cfg_route_apid[route*RTR_APID_W+:RTR_APID_W];
      wire [RTR_APID_W-1:0] ing_route_mask = cfg_route_mask[route*RTR_APID_W+:RTR_APID_W];
      assign ing_match_now[route] = cfg_route_valid[route] &
          ~|((ing_apid_s1 ^ ing_route_apid) & ing_route_mask);
      assign ing_permit_now[route] = cfg_route_inputs[route*RTR_MAX_INPUTS+INPUT_INDEX];
      assign ing_dest_now[route*OUT+:OUT] = cfg_route_dest[route*RTR_MAX_OUTPUTS+:OUT];
    end
  endgenerate

  reg [RTR_ROUTES-1:0] ing_match_s2;
  reg [RTR_ROUTES-1:0] ing_permit_s2;
  reg [RTR_ROUTES*OUT-1:0] ing_dest_s2;
  reg [OUT-1:0] ing_default_s2;

  always @(posedge clk) begin
    if (ing_route_load_now) begin
      ing_match_s2   <= ing_match_now;
      ing_permit_s2  <= ing_permit_now;
      ing_dest_s2    <= ing_dest_now;
      ing_default_s2 <= cfg_default_route[OUT-1:0];
    end
  end

  // Lowest matching entry
  reg [OUT-1:0] ing_win_dest;
  reg ing_win_permit;
  reg ing_win_found;
  integer pick;

  always @(*) begin
    ing_win_dest   = {OUT{1'b0}};
    ing_win_permit = 1'b0;
    ing_win_found  = 1'b0;
    for (pick = RTR_ROUTES - 1; pick >= 0; pick = pick - 1) begin
      if (ing_match_s2[pick]) begin
        ing_win_dest   = ing_dest_s2[pick*OUT+:OUT];
        ing_win_permit = ing_permit_s2[pick];
        ing_win_found  = 1'b1;
      end
    end
  end

  wire [OUT-1:0] ing_route_dest_d = ing_win_found ? ing_win_dest : ing_default_s2;
  reg [VERDICT_W-1:0] ing_verdict_d;

  always @(*) begin
    if (ing_win_found && !ing_win_permit) begin
      ing_verdict_d = VERDICT_UNPERMITTED;
    end else if (ing_route_dest_d == {OUT{1'b0}}) begin
      ing_verdict_d = VERDICT_UNROUTED;
    end else begin
      ing_verdict_d = VERDICT_ROUTED;
    end
  end

  mlg_tmr_reg #(
      .WIDTH      (ROUTE_W),
      .RESET_VALUE({ROUTE_W{1'b0}})
  ) u_route (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (ing_route_load_s2),
      .tmr_wr_data({ing_verdict_d, ing_route_dest_d}),
      .tmr_q      (ing_route_q),
      .tmr_fix    (ing_fix[FIX_ROUTE])
  );

  // Ring write and packet end
  reg [RTR_RING_W-1:0] ing_wr_data_s2;
  reg [LEN_W-1:0] ing_length_s2;

  mlg_tmr_reg #(
      .WIDTH      (STAGE2_W),
      .RESET_VALUE({STAGE2_W{1'b0}})
  ) u_stage2 (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_wr_en(1'b1),
      .tmr_wr_data({
        ing_route_load_now,
        ing_write_now,
        ing_good_end,
        ing_route_check,
        ing_held_end_s1,
        ing_framing_drop
      }),
      .tmr_q(ing_stage2_q),
      .tmr_fix(ing_fix[FIX_STAGE2])
  );

  always @(posedge clk) begin
    if (ing_valid_s1) begin
      ing_wr_data_s2 <= {ing_pair_check, ing_pair};
      ing_length_s2  <= ing_expected;
    end
  end

  // A route drop at word 1 comes before that word's tlast rules
  reg [RTR_DROP_KINDS-1:0] ing_drop_now;

  always @(*) begin
    ing_drop_now = ing_framing_drop_s2;
    if (ing_route_bad) begin
      ing_drop_now[RTR_DROP_EARLY_LAST]   = 1'b0;
      ing_drop_now[RTR_DROP_MISSING_LAST] = 1'b0;
      ing_drop_now[RTR_DROP_UNPERMITTED]  = (ing_verdict_q == VERDICT_UNPERMITTED);
      ing_drop_now[RTR_DROP_UNROUTED]     = (ing_verdict_q == VERDICT_UNROUTED);
    end
  end

  wire ing_push_now = ing_good_end_s2 & ~ing_route_bad;

  assign ing_push        = ing_push_now;
  assign ing_push_length = ing_length_s2;
  assign ing_push_dest   = ing_route_dest_q;
  assign ing_rewind      = |ing_drop_now;
  assign ing_wr_en       = ing_wr_s2;
  assign ing_wr_addr     = que_wr_addr;
  assign ing_wr_data     = ing_wr_data_s2;

  // Reservations: the open packet's, and that of a packet whose tlast is on
  // its way to the queue. The count is rebuilt from these every cycle, so an
  // upset in the pipeline cannot leak a queue entry for good.
  assign ing_reserved    = {1'b0, ing_hold_q} + {1'b0, ing_held_end_s1} + {1'b0, ing_held_end_s2};

  // Counter pulses
  wire [FIX_COUNT_W-1:0] ing_fix_count;
  reg [FIX_W-1:0] ing_tmr_fixes_r;

  mlg_popcount #(
      .WIDTH  (FIXES),
      .COUNT_W(FIX_COUNT_W)
  ) u_fix_count (
      .pop_bits (ing_fix),
      .pop_count(ing_fix_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tmr_fixes_r <= {FIX_W{1'b0}};
    end else begin
      ing_tmr_fixes_r <= {{(FIX_W - FIX_COUNT_W) {1'b0}}, ing_fix_count};
    end
  end

  assign ing_count_packet = ing_push_now;
  assign ing_count_words  = ing_push_now ? ing_length_s2 : {LEN_W{1'b0}};
  assign ing_drop         = ing_drop_now;
  assign ing_tmr_fixes    = ing_tmr_fixes_r;

endmodule
