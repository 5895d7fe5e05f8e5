// Tile input of the compressor. Each accepted beat is checked at the edge
// that accepts it, against the input state and the register values before
// that edge, so a tile is admitted, continued, ended or dropped there and its
// items leave from the output registers one cycle later. The raw-pixel CRC
// takes every pixel beat without waiting for the checks, because a beat that
// fails them drops the tile and the next descriptor starts the CRC afresh.
module mlg_cmp_ingest (
    clk,
    rst_n,
    til_tdata,
    til_tuser,
    til_tlast,
    til_tvalid,
    til_tready,
    cfg_enable,
    cfg_channel_mask,
    pkt_room,
    ing_admit,
    ing_beat_valid,
    ing_beat_pixels,
    ing_beat_index,
    ing_end_valid,
    ing_end_drop,
    ing_end_desc,
    ing_end_crc,
    ing_tile_accepted,
    ing_drop_event,
    ing_busy
);

  `include "mlg_cmp_params.vh"

  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_PIX_W;

  input wire clk;
  input wire rst_n;

  // Tile stream
  input wire [CMP_BEAT_W-1:0] til_tdata;
  input wire til_tuser;
  input wire til_tlast;
  input wire til_tvalid;
  output wire til_tready;

  // Configuration and room
  input wire cfg_enable;
  input wire [CMP_CHANNELS-1:0] cfg_channel_mask;
  input wire pkt_room;

  // Items to the predictor
  output wire ing_admit;
  output wire ing_beat_valid;
  output wire [PAIR_W-1:0] ing_beat_pixels;
  output wire [CMP_BEAT_INDEX_W-1:0] ing_beat_index;
  output wire ing_end_valid;
  output wire ing_end_drop;
  output wire [CMP_DESC_W-1:0] ing_end_desc;
  output wire [CMP_CRC_W-1:0] ing_end_crc;

  // Events and status
  output wire ing_tile_accepted;
  output wire [CMP_DROP_KINDS-1:0] ing_drop_event;
  output wire ing_busy;

  // Input states; disabled is the waiting state with ENABLE clear
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_WAIT = 2'd0;
  localparam [STATE_W-1:0] ST_IDLE = 2'd1;
  localparam [STATE_W-1:0] ST_TILE = 2'd2;

  localparam integer BEAT_LAST_INT = CMP_BEATS_PER_TILE - 1;
  localparam [CMP_BEAT_INDEX_W-1:0] BEAT_LAST = BEAT_LAST_INT[CMP_BEAT_INDEX_W-1:0];

  // CRC-16 of one beat, first bit in bit 31
  function [CMP_CRC_W-1:0] crc_beat;
    input [CMP_CRC_W-1:0] crc_in;
    input [CMP_BEAT_W-1:0] bits;
    integer bit_index;
    reg [CMP_CRC_W-1:0] crc;
    begin
      crc = crc_in;
      for (bit_index = CMP_BEAT_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        crc = {crc[CMP_CRC_W-2:0], 1'b0} ^ ({CMP_CRC_W{crc[CMP_CRC_W-1] ^ bits[bit_index]}} & CMP_CRC_POLY);
      end
      crc_beat = crc;
    end
  endfunction

  reg [         STATE_W-1:0] ing_state_r;
  reg [         STATE_W-1:0] ing_state_next;
  reg [CMP_BEAT_INDEX_W-1:0] ing_beat_r;
  reg [      CMP_DESC_W-1:0] ing_desc_r;
  reg [       CMP_CRC_W-1:0] ing_crc_r;
  reg                        ing_admit_r;

  // Output registers
  reg                        ing_beat_valid_r;
  reg [          PAIR_W-1:0] ing_beat_pixels_r;
  reg [CMP_BEAT_INDEX_W-1:0] ing_beat_index_r;
  reg                        ing_end_valid_r;
  reg                        ing_end_drop_r;
  reg                        ing_tile_accepted_r;
  reg [  CMP_DROP_KINDS-1:0] ing_drop_event_r;

  // Ready follows the core reset itself, so it rises at the edge at which the
  // core leaves reset, one cycle ahead of the detector's pixel input.
  assign til_tready = rst_n & (~cfg_enable | ~til_tuser | pkt_room);

  wire ing_accept = til_tvalid & til_tready;
  wire ing_live = ing_accept & cfg_enable;
  wire ing_desc = ing_live & til_tuser;
  wire ing_pixel = ing_live & ~til_tuser;

  // Beat fields
  wire [CMP_PIX_BUS_W-1:0] ing_left_bus = til_tdata[CMP_PIX_BUS_W-1:0];
  wire [CMP_PIX_BUS_W-1:0] ing_right_bus = til_tdata[CMP_BEAT_W-1:CMP_PIX_BUS_W];
  wire ing_range_bad = (|ing_left_bus[CMP_PIX_BUS_W-1:CMP_PIX_W]) |
      (|ing_right_bus[CMP_PIX_BUS_W-1:CMP_PIX_W]);
  wire ing_reserved_bad = |til_tdata[CMP_DESC_RESERVED_MSB:CMP_DESC_RESERVED_LSB];
  wire [CMP_CHANNEL_W-1:0] ing_channel = til_tdata[CMP_DESC_CHANNEL_MSB:CMP_DESC_CHANNEL_LSB];
  wire ing_channel_off = ~cfg_channel_mask[ing_channel];

  wire ing_in_tile = (ing_state_r == ST_TILE);
  wire ing_beat_last = (ing_beat_r == BEAT_LAST);

  // Descriptor checks, first rule wins
  wire ing_desc_in_tile = ing_desc & ing_in_tile;
  wire ing_last_on_desc = ing_desc & til_tlast;
  wire ing_desc_reserved = ing_desc & ~til_tlast & ing_reserved_bad;
  wire ing_desc_off = ing_desc & ~til_tlast & ~ing_reserved_bad & ing_channel_off;
  wire ing_admit_now = ing_desc & ~til_tlast & ~ing_reserved_bad & ~ing_channel_off;

  // Pixel checks, first rule wins
  wire ing_tile_pixel = ing_pixel & ing_in_tile;
  wire ing_no_desc = ing_pixel & (ing_state_r == ST_IDLE);
  wire ing_pixel_range = ing_tile_pixel & ing_range_bad;
  wire ing_early_last = ing_tile_pixel & ~ing_range_bad & til_tlast & ~ing_beat_last;
  wire ing_missing_last = ing_tile_pixel & ~ing_range_bad & ~til_tlast & ing_beat_last;
  wire ing_take = ing_tile_pixel & ~ing_range_bad & (til_tlast == ing_beat_last);
  wire ing_good_end = ing_take & ing_beat_last;

  // Drops of the open tile
  wire ing_disabled_drop = ~cfg_enable & ing_in_tile;
  wire ing_drop = ing_desc_in_tile | ing_pixel_range | ing_early_last | ing_missing_last |
      ing_disabled_drop;

  // Next input state
  always @(*) begin
    ing_state_next = ing_state_r;
    if (!cfg_enable) begin
      ing_state_next = ST_WAIT;
    end else if (ing_desc) begin
      ing_state_next = ing_admit_now ? ST_TILE : ST_WAIT;
    end else if (ing_no_desc | ing_pixel_range | ing_early_last | ing_missing_last) begin
      ing_state_next = ST_WAIT;
    end else if (ing_good_end) begin
      ing_state_next = ST_IDLE;
    end
  end

  // Input state and beat position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_state_r <= ST_WAIT;
      ing_beat_r  <= {CMP_BEAT_INDEX_W{1'b0}};
      ing_admit_r <= 1'b0;
    end else begin
      ing_state_r <= ing_state_next;
      ing_admit_r <= ing_admit_now;
      if (ing_admit_now) begin
        ing_beat_r <= {CMP_BEAT_INDEX_W{1'b0}};
      end else if (ing_take) begin
        ing_beat_r <= ing_beat_r + 1'b1;
      end
    end
  end

  // Descriptor and raw-pixel CRC
  // Pixels enter the CRC as two bytes each, high byte first, left pixel first.
  always @(posedge clk) begin
    if (ing_admit_now) begin
      ing_desc_r <= til_tdata;
    end
    if (ing_desc) begin
      ing_crc_r <= CMP_CRC_INIT;
    end else if (ing_pixel) begin
      ing_crc_r <= crc_beat(ing_crc_r, {ing_left_bus, ing_right_bus});
    end
  end

  // Items and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_beat_valid_r    <= 1'b0;
      ing_end_valid_r     <= 1'b0;
      ing_end_drop_r      <= 1'b0;
      ing_tile_accepted_r <= 1'b0;
      ing_drop_event_r    <= {CMP_DROP_KINDS{1'b0}};
    end else begin
      ing_beat_valid_r                              <= ing_take;
      ing_end_valid_r                               <= ing_good_end | ing_drop;
      ing_end_drop_r                                <= ing_drop;
      ing_tile_accepted_r                           <= ing_good_end;
      ing_drop_event_r[CMP_DROP_NO_DESCRIPTOR]      <= ing_no_desc;
      ing_drop_event_r[CMP_DROP_DESC_IN_TILE]       <= ing_desc_in_tile;
      ing_drop_event_r[CMP_DROP_EARLY_LAST]         <= ing_early_last;
      ing_drop_event_r[CMP_DROP_MISSING_LAST]       <= ing_missing_last;
      ing_drop_event_r[CMP_DROP_LAST_ON_DESCRIPTOR] <= ing_last_on_desc;
      ing_drop_event_r[CMP_DROP_RESERVED]           <= ing_desc_reserved;
      ing_drop_event_r[CMP_DROP_PIXEL_RANGE]        <= ing_pixel_range;
      ing_drop_event_r[CMP_DROP_CHANNEL_OFF]        <= ing_desc_off;
      ing_drop_event_r[CMP_DROP_DISABLED]           <= ing_disabled_drop;
    end
  end

  always @(posedge clk) begin
    if (ing_take) begin
      ing_beat_pixels_r <= {ing_right_bus[CMP_PIX_W-1:0], ing_left_bus[CMP_PIX_W-1:0]};
      ing_beat_index_r  <= ing_beat_r;
    end
  end

  // Outputs
  assign ing_admit         = ing_admit_r;
  assign ing_beat_valid    = ing_beat_valid_r;
  assign ing_beat_pixels   = ing_beat_pixels_r;
  assign ing_beat_index    = ing_beat_index_r;
  assign ing_end_valid     = ing_end_valid_r;
  assign ing_end_drop      = ing_end_drop_r;
  assign ing_end_desc      = ing_desc_r;
  assign ing_end_crc       = ing_crc_r;
  assign ing_tile_accepted = ing_tile_accepted_r;
  assign ing_drop_event    = ing_drop_event_r;
  assign ing_busy          = ing_in_tile | ing_beat_valid_r | ing_end_valid_r;

endmodule
