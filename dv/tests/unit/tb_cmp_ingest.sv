// Unit test of mlg_cmp_ingest with mlg_cmp_predict against a model of the
// input rules, a bytewise CRC-16 and the prediction and mapping of the spec
module tb;

  localparam int TILE_BEATS = 128;
  localparam int TILE_PIXELS = 256;
  localparam int PRD_LATENCY = 2;
  localparam int WATCHDOG_CYCLES = 2000000;

  // Drop kinds
  localparam int NO_DESCRIPTOR = 0;
  localparam int DESC_IN_TILE = 1;
  localparam int EARLY_LAST = 2;
  localparam int MISSING_LAST = 3;
  localparam int LAST_ON_DESCRIPTOR = 4;
  localparam int RESERVED = 5;
  localparam int PIXEL_RANGE = 6;
  localparam int CHANNEL_OFF = 7;
  localparam int DISABLED = 8;
  localparam int DROP_KINDS = 9;

  typedef enum int {
    M_WAIT,
    M_IDLE,
    M_TILE
  } mstate_t;

  typedef enum int {
    K_BEAT,
    K_ENABLE,
    K_MASK,
    K_ROOM,
    K_GAP
  } kind_t;

  typedef struct {
    kind_t       kind;
    logic [31:0] data;
    logic        user;
    logic        last;
    int          value;
  } item_t;

  // Expected outputs of the ingest in the cycle after an edge, with the
  // predictor's view of the same items two cycles later
  typedef struct {
    bit          admit;
    bit          beat_valid;
    logic [23:0] pixels;
    logic [6:0]  index;
    bit          end_valid;
    bit          end_drop;
    logic [31:0] desc;
    logic [15:0] crc;
    bit          accepted;
    logic [8:0]  drops;
    logic [23:0] delta;
    logic [11:0] ref_sample;
  } exp_t;

  typedef enum int {
    P_RANDOM,
    P_SMOOTH,
    P_FLAT,
    P_EDGES,
    P_EXTREME,
    P_LOW
  } pattern_t;

  // DUT signals
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [31:0] til_tdata = '0;
  logic til_tuser = 1'b0;
  logic til_tlast = 1'b0;
  logic til_tvalid = 1'b0;
  logic til_tready;
  logic cfg_enable = 1'b0;
  logic [3:0] cfg_channel_mask = 4'hF;
  logic pkt_room = 1'b1;
  logic ing_admit;
  logic ing_beat_valid;
  logic [23:0] ing_beat_pixels;
  logic [6:0] ing_beat_index;
  logic ing_end_valid;
  logic ing_end_drop;
  logic [31:0] ing_end_desc;
  logic [15:0] ing_end_crc;
  logic ing_tile_accepted;
  logic [8:0] ing_drop_event;
  logic ing_busy;
  logic prd_valid;
  logic [23:0] prd_delta;
  logic [6:0] prd_index;
  logic [11:0] prd_ref;
  logic prd_end_valid;
  logic prd_end_drop;
  logic [31:0] prd_end_desc;
  logic [15:0] prd_end_crc;
  logic prd_busy;

  mlg_cmp_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .til_tdata        (til_tdata),
      .til_tuser        (til_tuser),
      .til_tlast        (til_tlast),
      .til_tvalid       (til_tvalid),
      .til_tready       (til_tready),
      .cfg_enable       (cfg_enable),
      .cfg_channel_mask (cfg_channel_mask),
      .pkt_room         (pkt_room),
      .ing_admit        (ing_admit),
      .ing_beat_valid   (ing_beat_valid),
      .ing_beat_pixels  (ing_beat_pixels),
      .ing_beat_index   (ing_beat_index),
      .ing_end_valid    (ing_end_valid),
      .ing_end_drop     (ing_end_drop),
      .ing_end_desc     (ing_end_desc),
      .ing_end_crc      (ing_end_crc),
      .ing_tile_accepted(ing_tile_accepted),
      .ing_drop_event   (ing_drop_event),
      .ing_busy         (ing_busy)
  );

  mlg_cmp_predict u_predict (
      .clk            (clk),
      .rst_n          (rst_n),
      .ing_beat_valid (ing_beat_valid),
      .ing_beat_pixels(ing_beat_pixels),
      .ing_beat_index (ing_beat_index),
      .ing_end_valid  (ing_end_valid),
      .ing_end_drop   (ing_end_drop),
      .ing_end_desc   (ing_end_desc),
      .ing_end_crc    (ing_end_crc),
      .prd_valid      (prd_valid),
      .prd_delta      (prd_delta),
      .prd_index      (prd_index),
      .prd_ref        (prd_ref),
      .prd_end_valid  (prd_end_valid),
      .prd_end_drop   (prd_end_drop),
      .prd_end_desc   (prd_end_desc),
      .prd_end_crc    (prd_end_crc),
      .prd_busy       (prd_busy)
  );

  always #5 clk = ~clk;

  // Test state
  int cycle = 0;
  int errors = 0;
  item_t source[$];
  int bubble_pct = 0;
  int room_flip_pct = 0;
  int gap_left = 0;

  // Model state
  mstate_t m_state = M_WAIT;
  int m_beat = 0;
  logic [31:0] m_desc = '0;
  int m_pix[TILE_PIXELS];
  exp_t exp_hist[PRD_LATENCY+1];

  // Tallies
  int total_drop[DROP_KINDS];
  int total_good = 0;
  int total_admit = 0;
  int total_stall = 0;
  int total_beats = 0;
  int med_cases[4];
  int map_cases[3];

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_cmp_ingest: cycle %0d: %s", cycle, reason);
  endtask

  // Independent references

  // CRC-16, CCITT polynomial, register 0xFFFF, bytes MSB first
  function automatic logic [15:0] crc16_bytes(input byte unsigned bytes[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (bytes[i]) begin
      crc = crc ^ {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        if (crc[15]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
        else crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] tile_crc();
    byte unsigned bytes[$];
    for (int i = 0; i < TILE_PIXELS; i++) begin
      bytes.push_back(byte'(m_pix[i] >> 8));
      bytes.push_back(byte'(m_pix[i] & 8'hFF));
    end
    return crc16_bytes(bytes);
  endfunction

  function automatic int pix_at(input int r, input int k);
    return m_pix[16*r+k];
  endfunction

  // Prediction of pixel (r, k) as the spec defines it
  function automatic int predict_spec(input int r, input int k);
    int a;
    int b;
    int d;
    int lo;
    int hi;
    if (r == 0) begin
      med_cases[0]++;
      return pix_at(0, k - 1);
    end
    if (k == 0) begin
      med_cases[0]++;
      return pix_at(r - 1, 0);
    end
    a  = pix_at(r, k - 1);
    b  = pix_at(r - 1, k);
    d  = pix_at(r - 1, k - 1);
    lo = (a < b) ? a : b;
    hi = (a < b) ? b : a;
    if (d >= hi) begin
      med_cases[1]++;
      return lo;
    end
    if (d <= lo) begin
      med_cases[2]++;
      return hi;
    end
    med_cases[3]++;
    return a + b - d;
  endfunction

  function automatic int map_spec(input int x, input int p);
    int delta;
    int theta;
    delta = x - p;
    theta = (p < 4095 - p) ? p : 4095 - p;
    if (delta >= 0 && delta <= theta) begin
      map_cases[0]++;
      return 2 * delta;
    end
    if (delta < 0 && -delta <= theta) begin
      map_cases[1]++;
      return -2 * delta - 1;
    end
    map_cases[2]++;
    return theta + ((delta < 0) ? -delta : delta);
  endfunction

  function automatic int delta_spec(input int pos);
    int r;
    int k;
    r = pos / 16;
    k = pos % 16;
    if (pos == 0) return 0;
    return map_spec(m_pix[pos], predict_spec(r, k));
  endfunction

  // Model of one edge: the beat accepted at it, if any, with the enable and
  // mask values before it
  function automatic exp_t model_edge(input bit accepted, input logic [31:0] data, input logic user,
                                      input logic last);
    exp_t e;
    int   channel;
    bit   range_bad;
    e = '{default: '0};
    if (!cfg_enable) begin
      if (m_state == M_TILE) begin
        e.end_valid = 1'b1;
        e.end_drop = 1'b1;
        e.drops[DISABLED] = 1'b1;
      end
      m_state = M_WAIT;
      return e;
    end
    if (!accepted) return e;

    if (user) begin
      if (m_state == M_TILE) begin
        e.end_valid = 1'b1;
        e.end_drop = 1'b1;
        e.drops[DESC_IN_TILE] = 1'b1;
      end
      channel = int'(data[29:28]);
      m_state = M_WAIT;
      if (last) e.drops[LAST_ON_DESCRIPTOR] = 1'b1;
      else if (data[31:30] != 2'b00) e.drops[RESERVED] = 1'b1;
      else if (!cfg_channel_mask[channel]) e.drops[CHANNEL_OFF] = 1'b1;
      else begin
        e.admit = 1'b1;
        m_state = M_TILE;
        m_beat  = 0;
        m_desc  = data;
      end
      return e;
    end

    case (m_state)
      M_WAIT: ;
      M_IDLE: begin
        e.drops[NO_DESCRIPTOR] = 1'b1;
        m_state = M_WAIT;
      end
      default: begin
        range_bad = (data[15:12] != 4'h0) || (data[31:28] != 4'h0);
        if (range_bad) e.drops[PIXEL_RANGE] = 1'b1;
        else if (last && m_beat < TILE_BEATS - 1) e.drops[EARLY_LAST] = 1'b1;
        else if (!last && m_beat == TILE_BEATS - 1) e.drops[MISSING_LAST] = 1'b1;
        if (e.drops != '0) begin
          e.end_valid = 1'b1;
          e.end_drop = 1'b1;
          m_state = M_WAIT;
        end else begin
          m_pix[2*m_beat] = int'(data[11:0]);
          m_pix[2*m_beat+1] = int'(data[27:16]);
          e.beat_valid = 1'b1;
          e.pixels = {data[27:16], data[11:0]};
          e.index = 7'(m_beat);
          e.delta = {12'(delta_spec(2 * m_beat + 1)), 12'(delta_spec(2 * m_beat))};
          e.ref_sample = data[11:0];
          if (m_beat == TILE_BEATS - 1) begin
            e.end_valid = 1'b1;
            e.accepted = 1'b1;
            e.desc = m_desc;
            e.crc = tile_crc();
            m_state = M_IDLE;
          end
          m_beat++;
        end
      end
    endcase
    return e;
  endfunction

  // Comparisons, at every edge before the model moves
  task automatic check_ingest(input exp_t e);
    if (ing_admit !== e.admit) fail($sformatf("ing_admit %b, expected %b", ing_admit, e.admit));
    if (ing_beat_valid !== e.beat_valid) begin
      fail($sformatf("ing_beat_valid %b, expected %b", ing_beat_valid, e.beat_valid));
    end else if (e.beat_valid && {ing_beat_pixels, ing_beat_index} !== {e.pixels, e.index}) begin
      fail($sformatf(
           "beat %h index %0d, expected %h index %0d",
           ing_beat_pixels,
           ing_beat_index,
           e.pixels,
           e.index
           ));
    end
    if (ing_end_valid !== e.end_valid || (e.end_valid && ing_end_drop !== e.end_drop)) begin
      fail($sformatf(
           "end %b drop %b, expected %b %b", ing_end_valid, ing_end_drop, e.end_valid, e.end_drop));
    end else if (e.end_valid && !e.end_drop && {ing_end_desc, ing_end_crc} !== {e.desc, e.crc}) begin
      fail($sformatf("end desc %h crc %h, expected %h %h", ing_end_desc, ing_end_crc, e.desc, e.crc
           ));
    end
    if (ing_tile_accepted !== e.accepted) fail("tile accepted event wrong");
    if (ing_drop_event !== e.drops) begin
      fail($sformatf("drop events %b, expected %b", ing_drop_event, e.drops));
    end
  endtask

  task automatic check_predict(input exp_t e);
    if (prd_valid !== e.beat_valid) begin
      fail($sformatf("prd_valid %b, expected %b", prd_valid, e.beat_valid));
    end else if (e.beat_valid) begin
      if ({prd_delta, prd_index} !== {e.delta, e.index}) begin
        fail($sformatf(
             "index %0d deltas %0d %0d, expected index %0d deltas %0d %0d",
             prd_index,
             prd_delta[11:0],
             prd_delta[23:12],
             e.index,
             e.delta[11:0],
             e.delta[23:12]
             ));
      end
      if (e.index == 0 && prd_ref !== e.ref_sample) begin
        fail($sformatf("reference %h, expected %h", prd_ref, e.ref_sample));
      end
    end
    if (prd_end_valid !== e.end_valid || (e.end_valid && prd_end_drop !== e.end_drop)) begin
      fail(
          $sformatf(
          "prd end %b drop %b, expected %b %b", prd_end_valid, prd_end_drop, e.end_valid, e.end_drop
          ));
    end else if (e.end_valid && !e.end_drop && {prd_end_desc, prd_end_crc} !== {e.desc, e.crc}) begin
      fail($sformatf(
           "prd end desc %h crc %h, expected %h %h", prd_end_desc, prd_end_crc, e.desc, e.crc));
    end
  endtask

  function automatic bit expected_ready();
    if (!cfg_enable || !til_tuser) return 1'b1;
    return pkt_room;
  endfunction

  // Monitor and model
  always @(posedge clk) begin
    exp_t e;
    bit   accepted;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cmp_ingest: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (!rst_n) begin
      m_state = M_WAIT;
      foreach (exp_hist[k]) exp_hist[k] = '{default: '0};
    end else begin
      if (til_tready !== expected_ready()) begin
        fail($sformatf(
             "til_tready %b, expected %b (tuser %b room %b enable %b)",
             til_tready,
             expected_ready(),
             til_tuser,
             pkt_room,
             cfg_enable
             ));
      end
      if (til_tvalid && !til_tready) begin
        total_stall++;
      end
      check_ingest(exp_hist[0]);
      check_predict(exp_hist[PRD_LATENCY]);
      if (ing_busy !== (m_state == M_TILE || exp_hist[0].beat_valid || exp_hist[0].end_valid)) begin
        fail($sformatf("ing_busy %b in state %s", ing_busy, m_state.name()));
      end

      accepted = til_tvalid && til_tready;
      if (accepted) begin
        if (source.size() == 0 || source[0].kind != K_BEAT) fail("driver out of step");
        else void'(source.pop_front());
      end
      e = model_edge(accepted, til_tdata, til_tuser, til_tlast);
      for (int k = PRD_LATENCY; k > 0; k--) exp_hist[k] = exp_hist[k-1];
      exp_hist[0] = e;
      if (e.admit) total_admit++;
      if (e.accepted) total_good++;
      if (e.beat_valid) total_beats++;
      for (int k = 0; k < DROP_KINDS; k++) if (e.drops[k]) total_drop[k]++;
    end
  end

  // Driver: control items act at once, beats wait for their handshake
  always @(negedge clk) begin
    while (source.size() > 0 && source[0].kind inside {K_ENABLE, K_MASK, K_ROOM}) begin
      item_t c;
      c = source.pop_front();
      case (c.kind)
        K_ENABLE: cfg_enable = c.value[0];
        K_MASK:   cfg_channel_mask = c.value[3:0];
        default:  pkt_room = c.value[0];
      endcase
    end
    if (room_flip_pct > 0 && $urandom_range(0, 99) < room_flip_pct) pkt_room = ~pkt_room;
    if (gap_left == 0 && source.size() > 0 && source[0].kind == K_GAP) begin
      gap_left = source[0].value;
      void'(source.pop_front());
    end
    if (gap_left > 0) gap_left--;
    if (gap_left == 0 && source.size() > 0 && source[0].kind == K_BEAT && $urandom_range(
            0, 99
        ) >= bubble_pct) begin
      til_tvalid = 1'b1;
      til_tdata  = source[0].data;
      til_tuser  = source[0].user;
      til_tlast  = source[0].last;
    end else begin
      // Idle cycles carry noise that must not be taken
      til_tvalid = 1'b0;
      til_tdata  = $urandom();
      til_tuser  = $urandom_range(0, 1);
      til_tlast  = $urandom_range(0, 1);
    end
  end

  // Stimulus

  function automatic logic [31:0] make_desc(input int channel);
    logic [31:0] d;
    d = $urandom();
    d[31:30] = 2'b00;
    d[29:28] = 2'(channel);
    return d;
  endfunction

  function automatic int clip(input int v);
    if (v < 0) return 0;
    if (v > 4095) return 4095;
    return v;
  endfunction

  function automatic int make_pixel(input pattern_t pattern, input int pos, input int base);
    int r;
    int k;
    int extremes[6] = '{0, 1, 2047, 2048, 4094, 4095};
    r = pos / 16;
    k = pos % 16;
    case (pattern)
      P_SMOOTH: return clip(base + 13 * r + 7 * k + $urandom_range(0, 6) - 3);
      P_FLAT: return base;
      P_EDGES: return ((r + k) % 5 < 2) ? $urandom_range(0, 40) : $urandom_range(4050, 4095);
      P_EXTREME: return extremes[$urandom_range(0, 5)];
      P_LOW: return $urandom_range(0, 15);
      default: return $urandom_range(0, 4095);
    endcase
  endfunction

  task automatic push_beat(input logic [31:0] data, input logic user, input logic last);
    item_t it;
    it.kind  = K_BEAT;
    it.data  = data;
    it.user  = user;
    it.last  = last;
    it.value = 0;
    source.push_back(it);
  endtask

  task automatic push_control(input kind_t kind, input int value);
    item_t it;
    it.kind  = kind;
    it.data  = '0;
    it.user  = 1'b0;
    it.last  = 1'b0;
    it.value = value;
    source.push_back(it);
  endtask

  function automatic logic [31:0] make_pair(input pattern_t pattern, input int beat,
                                            input int base);
    logic [31:0] w;
    w = '0;
    w[11:0] = 12'(make_pixel(pattern, 2 * beat, base));
    w[27:16] = 12'(make_pixel(pattern, 2 * beat + 1, base));
    return w;
  endfunction

  // A tile of `beats` pixel beats (128 for a whole tile) after its
  // descriptor. A control item can be placed before pixel beat `cut_at`.
  task automatic push_tile(input pattern_t pattern, input int channel, input int beats,
                           input kind_t cut_kind = K_GAP, input int cut_at = -1,
                           input int cut_value = 0);
    int base;
    base = $urandom_range(0, 4095);
    push_beat(make_desc(channel), 1'b1, 1'b0);
    for (int b = 0; b < beats; b++) begin
      if (b == cut_at) push_control(cut_kind, cut_value);
      push_beat(make_pair(pattern, b, base), 1'b0, b == TILE_BEATS - 1);
    end
    if (cut_at == beats) push_control(cut_kind, cut_value);
  endtask

  task automatic push_good(input int count);
    for (int t = 0; t < count; t++) begin
      push_tile(pattern_t'($urandom_range(0, 5)), $urandom_range(0, 3), TILE_BEATS);
    end
  endtask

  // A tile with one malformed pixel beat at `pos`
  task automatic push_bad_pixel(input int kind, input int pos);
    int base;
    logic [31:0] w;
    base = $urandom_range(0, 4095);
    push_beat(make_desc($urandom_range(0, 3)), 1'b1, 1'b0);
    for (int b = 0; b <= pos; b++) begin
      w = make_pair(P_RANDOM, b, base);
      if (b < pos) push_beat(w, 1'b0, 1'b0);
      else if (kind == PIXEL_RANGE) begin
        if ($urandom_range(0, 1)) w[15:12] = 4'($urandom_range(1, 15));
        else w[31:28] = 4'($urandom_range(1, 15));
        push_beat(w, 1'b0, b == TILE_BEATS - 1);
      end else if (kind == EARLY_LAST) begin
        push_beat(w, 1'b0, 1'b1);
      end else begin
        push_beat(w, 1'b0, 1'b0);
      end
    end
    // The rest of the tile is discarded without counts
    for (int b = pos + 1; b < TILE_BEATS; b++) begin
      push_beat(make_pair(P_RANDOM, b, base), 1'b0, b == TILE_BEATS - 1);
    end
  endtask

  task automatic wait_drained();
    while (source.size() > 0 || gap_left > 0) @(posedge clk);
    repeat (6) @(posedge clk);
  endtask

  task automatic expect_drops(input int kind, input int earlier, input int count);
    if (total_drop[kind] - earlier != count) begin
      fail($sformatf(
           "drop kind %0d counted %0d times, expected %0d", kind, total_drop[kind] - earlier, count
           ));
    end
  endtask

  // Directed cases of every drop kind at several beat positions
  task automatic directed_drops();
    int positions[6] = '{0, 1, 7, 64, 126, 127};
    int earlier;

    // Malformed pixel beats
    foreach (positions[i]) begin
      earlier = total_drop[PIXEL_RANGE];
      push_bad_pixel(PIXEL_RANGE, positions[i]);
      push_good(1);
      wait_drained();
      expect_drops(PIXEL_RANGE, earlier, 1);
      if (positions[i] < TILE_BEATS - 1) begin
        earlier = total_drop[EARLY_LAST];
        push_bad_pixel(EARLY_LAST, positions[i]);
        push_good(1);
        wait_drained();
        expect_drops(EARLY_LAST, earlier, 1);
      end
    end
    earlier = total_drop[MISSING_LAST];
    push_bad_pixel(MISSING_LAST, TILE_BEATS - 1);
    push_good(1);
    wait_drained();
    expect_drops(MISSING_LAST, earlier, 1);

    // Pixel beats with no tile open, once idle and then while waiting
    earlier = total_drop[NO_DESCRIPTOR];
    push_good(1);
    for (int b = 0; b < 5; b++) push_beat(make_pair(P_RANDOM, b, 0), 1'b0, b == 4);
    push_good(1);
    wait_drained();
    expect_drops(NO_DESCRIPTOR, earlier, 1);

    // Descriptor inside a tile, alone and with a malformed descriptor
    foreach (positions[i]) begin
      earlier = total_drop[DESC_IN_TILE];
      push_tile(P_RANDOM, 0, positions[i]);
      push_good(1);
      wait_drained();
      expect_drops(DESC_IN_TILE, earlier, 1);
    end
    for (int variant = 0; variant < 3; variant++) begin
      int kinds[3] = '{LAST_ON_DESCRIPTOR, RESERVED, CHANNEL_OFF};
      logic [31:0] d;
      earlier = total_drop[kinds[variant]];
      push_tile(P_SMOOTH, 1, 40);
      d = make_desc(2);
      if (variant == 1) d[31:30] = 2'($urandom_range(1, 3));
      if (variant == 2) push_control(K_MASK, 4'b1011);
      push_beat(d, 1'b1, variant == 0);
      for (int b = 0; b < TILE_BEATS; b++) begin
        push_beat(make_pair(P_RANDOM, b, 0), 1'b0, b == TILE_BEATS - 1);
      end
      push_control(K_MASK, 4'hF);
      push_good(1);
      wait_drained();
      expect_drops(kinds[variant], earlier, 1);
    end

    // Malformed descriptors between tiles
    for (int bit_index = 30; bit_index < 32; bit_index++) begin
      logic [31:0] d;
      earlier = total_drop[RESERVED];
      d = make_desc(3);
      d[bit_index] = 1'b1;
      push_beat(d, 1'b1, 1'b0);
      push_good(1);
      wait_drained();
      expect_drops(RESERVED, earlier, 1);
    end
    earlier = total_drop[LAST_ON_DESCRIPTOR];
    push_beat(make_desc(0), 1'b1, 1'b1);
    push_good(1);
    wait_drained();
    expect_drops(LAST_ON_DESCRIPTOR, earlier, 1);

    // Each channel turned off alone
    for (int channel = 0; channel < 4; channel++) begin
      earlier = total_drop[CHANNEL_OFF];
      push_control(K_MASK, 4'hF & ~(4'b1 << channel));
      for (int c = 0; c < 4; c++) push_tile(P_LOW, c, TILE_BEATS);
      push_control(K_MASK, 4'hF);
      wait_drained();
      expect_drops(CHANNEL_OFF, earlier, 1);
    end
  endtask

  // Pixel beats of a tile from beat `first` on, with no descriptor
  task automatic push_tail(input int first);
    for (int b = first; b < TILE_BEATS; b++) begin
      push_beat(make_pair(P_RANDOM, b, 0), 1'b0, b == TILE_BEATS - 1);
    end
  endtask

  // ENABLE cleared before, at and after the last beat, and set again in
  // the middle of a tile
  task automatic enable_cases();
    int positions[6] = '{0, 1, 50, 126, 127, 128};
    int earlier;
    int admit_before;
    foreach (positions[i]) begin
      earlier = total_drop[DISABLED];
      push_tile(P_RANDOM, 2, TILE_BEATS, K_ENABLE, positions[i], 0);
      // Beats while disabled are discarded, also a whole tile
      push_good(1);
      push_control(K_ENABLE, 1);
      // Set again in the middle of a tile: its remaining beats are not counted
      push_tail(30);
      push_good(1);
      wait_drained();
      expect_drops(DISABLED, earlier, (positions[i] < TILE_BEATS) ? 1 : 0);
    end

    // Cleared before a descriptor: nothing is admitted or dropped
    earlier = total_drop[DISABLED];
    admit_before = total_admit;
    push_control(K_ENABLE, 0);
    push_good(1);
    push_control(K_ENABLE, 1);
    wait_drained();
    expect_drops(DISABLED, earlier, 0);
    if (total_admit != admit_before) fail("descriptor admitted while disabled");
    if (total_drop[NO_DESCRIPTOR] != 0 && bubble_pct == 0) begin
      // pixel beats after the disabled period must not count
      int no_desc_before;
      no_desc_before = total_drop[NO_DESCRIPTOR];
      push_control(K_ENABLE, 0);
      push_tail(100);
      push_control(K_ENABLE, 1);
      push_tail(100);
      wait_drained();
      expect_drops(NO_DESCRIPTOR, no_desc_before, 0);
    end
  endtask

  // Descriptors without room stall, pixel beats never do
  task automatic room_cases();
    int earlier;
    push_control(K_ROOM, 0);
    push_tile(P_SMOOTH, 0, TILE_BEATS);
    repeat (50) @(negedge clk);
    if (source.size() != TILE_BEATS + 1) fail("descriptor taken without room");
    pkt_room = 1'b1;
    wait_drained();
    push_good(2);
    wait_drained();

    // Room lost in the middle of a tile: only the next descriptor waits
    earlier = total_stall;
    push_tile(P_SMOOTH, 3, TILE_BEATS, K_ROOM, 60, 0);
    push_good(1);
    fork
      begin
        repeat (300) @(negedge clk);
        pkt_room = 1'b1;
      end
    join_none
    wait_drained();
    if (total_stall - earlier < 100) fail("descriptor did not wait for room");

    // Room toggling under traffic, with malformed descriptors waiting too
    room_flip_pct = 20;
    push_good(3);
    push_beat(make_desc(1) | 32'h4000_0000, 1'b1, 1'b0);
    push_beat(make_desc(1), 1'b1, 1'b1);
    push_good(2);
    wait_drained();
    room_flip_pct = 0;
    push_control(K_ROOM, 1);

    // Enable cleared while a descriptor waits for room
    earlier = total_admit;
    push_control(K_ROOM, 0);
    push_beat(make_desc(0), 1'b1, 1'b0);
    repeat (20) @(negedge clk);
    if (source.size() == 0) fail("descriptor taken without room");
    cfg_enable = 1'b0;
    wait_drained();
    cfg_enable = 1'b1;
    pkt_room   = 1'b1;
    if (total_admit != earlier) fail("descriptor admitted after ENABLE was cleared");
  endtask

  // Random traffic with faults, bubbles, room and settings changes
  task automatic random_traffic(input int tiles);
    for (int t = 0; t < tiles; t++) begin
      int choice;
      choice = $urandom_range(0, 99);
      bubble_pct = (t % 7 == 0) ? $urandom_range(0, 70) : bubble_pct;
      if (choice < 55) push_good(1);
      else if (choice < 62) push_bad_pixel(PIXEL_RANGE, $urandom_range(0, 127));
      else if (choice < 68) push_bad_pixel(EARLY_LAST, $urandom_range(0, 126));
      else if (choice < 72) push_bad_pixel(MISSING_LAST, 127);
      else if (choice < 80)
        push_tile(pattern_t'($urandom_range(0, 5)), $urandom_range(0, 3), $urandom_range(0, 127));
      else if (choice < 84) push_beat(make_pair(P_RANDOM, 0, 0), 1'b0, $urandom_range(0, 1));
      else if (choice < 88)
        push_beat(make_desc(0) | ($urandom_range(1, 3) << 30), 1'b1, $urandom_range(0, 1));
      else if (choice < 92) push_control(K_MASK, $urandom_range(0, 15));
      else if (choice < 95) begin
        push_tile(P_RANDOM, $urandom_range(0, 3), TILE_BEATS, K_ENABLE, $urandom_range(0, 128), 0);
        push_control(K_GAP, $urandom_range(0, 5));
        push_control(K_ENABLE, 1);
      end else push_control(K_GAP, $urandom_range(1, 20));
    end
    push_control(K_MASK, 4'hF);
    room_flip_pct = 10;
    wait_drained();
    room_flip_pct = 0;
    pkt_room = 1'b1;
  endtask

  initial begin
    byte unsigned check_string[$];
    automatic string check_text = "123456789";
    foreach (check_text[i]) check_string.push_back(check_text[i]);
    if (crc16_bytes(check_string) !== 16'h29B1) fail("reference CRC check value wrong");

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Disabled after reset: every beat is discarded
    push_good(1);
    wait_drained();
    if (total_admit != 0 || total_drop[NO_DESCRIPTOR] != 0) fail("beats taken while disabled");
    push_control(K_ENABLE, 1);

    // Whole tiles back to back, then with bubbles
    push_good(6);
    wait_drained();
    bubble_pct = 30;
    push_good(6);
    wait_drained();
    bubble_pct = 0;

    directed_drops();
    enable_cases();
    room_cases();
    bubble_pct = 25;
    directed_drops();
    enable_cases();

    random_traffic(300);

    // Reset in the middle of traffic
    for (int round = 0; round < 6; round++) begin
      push_good(3);
      repeat ($urandom_range(10, 300)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      source.delete();
      gap_left = 0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
      push_good(2);
      wait_drained();
    end

    random_traffic(200);

    if (total_good < 200) fail($sformatf("only %0d good tiles", total_good));
    for (int k = 0; k < DROP_KINDS; k++) begin
      if (total_drop[k] < 5) fail($sformatf("only %0d drops of kind %0d", total_drop[k], k));
    end
    foreach (med_cases[k]) if (med_cases[k] < 100) fail($sformatf("prediction case %0d rare", k));
    foreach (map_cases[k]) if (map_cases[k] < 100) fail($sformatf("mapping case %0d rare", k));
    $display("tb_cmp_ingest: %0d good tiles, %0d beats, drops by kind %p, %0d stalled cycles",
             total_good, total_beats, total_drop, total_stall);
    $display("tb_cmp_ingest: prediction cases %p, mapping cases %p", med_cases, map_cases);
    if (errors == 0) begin
      $display("PASS tb_cmp_ingest");
      $finish;
    end else begin
      $display("FAIL tb_cmp_ingest: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
