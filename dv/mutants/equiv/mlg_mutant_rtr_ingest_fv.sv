// A router ingest mutant beside the ingest it was taken from
module mlg_mutant_rtr_ingest_fv #(
    parameter int RTR_OUTPUTS = 2,
    parameter int RTR_RING_ADDR_W = 9
) (
    clk,
    rst_n,
    rin_tdata,
    rin_tuser,
    rin_tlast,
    rin_tvalid,
    cfg_enable,
    cfg_max_words,
    cfg_default_route,
    cfg_route_valid,
    cfg_route_apid,
    cfg_route_mask,
    cfg_route_inputs,
    cfg_route_dest,
    que_room,
    que_wr_addr
);

  `include "mlg_rtr_params.vh"

  localparam int OUT = RTR_OUTPUTS;
  localparam int AW = RTR_RING_ADDR_W;
  localparam int LEN_W = RTR_LENGTH_W;

  input logic clk;
  input logic rst_n;
  input logic [RTR_WORD_W-1:0] rin_tdata;
  input logic rin_tuser;
  input logic rin_tlast;
  input logic rin_tvalid;
  input logic cfg_enable;
  input logic [LEN_W-1:0] cfg_max_words;
  input logic [RTR_MAX_OUTPUTS-1:0] cfg_default_route;
  input logic [RTR_ROUTES-1:0] cfg_route_valid;
  input logic [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_apid;
  input logic [RTR_ROUTES*RTR_APID_W-1:0] cfg_route_mask;
  input logic [RTR_ROUTES*RTR_MAX_INPUTS-1:0] cfg_route_inputs;
  input logic [RTR_ROUTES*RTR_MAX_OUTPUTS-1:0] cfg_route_dest;
  input logic que_room;
  input logic [AW-1:0] que_wr_addr;

  typedef struct packed {
    logic                      tready;
    logic [1:0]                reserved;
    logic                      push;
    logic [LEN_W-1:0]          push_length;
    logic [OUT-1:0]            push_dest;
    logic                      rewind;
    logic                      wr_en;
    logic [AW-1:0]             wr_addr;
    logic [RTR_RING_W-1:0]     wr_data;
    logic                      count_packet;
    logic [LEN_W-1:0]          count_words;
    logic [RTR_DROP_KINDS-1:0] drop;
    logic [7:0]                tmr_fixes;
  } ports_t;

  ports_t gold;
  ports_t mutant;

  mlg_rtr_ingest #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW),
      .INPUT_INDEX    (0)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .rin_tdata        (rin_tdata),
      .rin_tuser        (rin_tuser),
      .rin_tlast        (rin_tlast),
      .rin_tvalid       (rin_tvalid),
      .rin_tready       (gold.tready),
      .cfg_enable       (cfg_enable),
      .cfg_max_words    (cfg_max_words),
      .cfg_default_route(cfg_default_route),
      .cfg_route_valid  (cfg_route_valid),
      .cfg_route_apid   (cfg_route_apid),
      .cfg_route_mask   (cfg_route_mask),
      .cfg_route_inputs (cfg_route_inputs),
      .cfg_route_dest   (cfg_route_dest),
      .que_room         (que_room),
      .que_wr_addr      (que_wr_addr),
      .ing_reserved     (gold.reserved),
      .ing_push         (gold.push),
      .ing_push_length  (gold.push_length),
      .ing_push_dest    (gold.push_dest),
      .ing_rewind       (gold.rewind),
      .ing_wr_en        (gold.wr_en),
      .ing_wr_addr      (gold.wr_addr),
      .ing_wr_data      (gold.wr_data),
      .ing_count_packet (gold.count_packet),
      .ing_count_words  (gold.count_words),
      .ing_drop         (gold.drop),
      .ing_tmr_fixes    (gold.tmr_fixes)
  );

  mlg_rtr_ingest_mutant #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW),
      .INPUT_INDEX    (0)
  ) u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .rin_tdata        (rin_tdata),
      .rin_tuser        (rin_tuser),
      .rin_tlast        (rin_tlast),
      .rin_tvalid       (rin_tvalid),
      .rin_tready       (mutant.tready),
      .cfg_enable       (cfg_enable),
      .cfg_max_words    (cfg_max_words),
      .cfg_default_route(cfg_default_route),
      .cfg_route_valid  (cfg_route_valid),
      .cfg_route_apid   (cfg_route_apid),
      .cfg_route_mask   (cfg_route_mask),
      .cfg_route_inputs (cfg_route_inputs),
      .cfg_route_dest   (cfg_route_dest),
      .que_room         (que_room),
      .que_wr_addr      (que_wr_addr),
      .ing_reserved     (mutant.reserved),
      .ing_push         (mutant.push),
      .ing_push_length  (mutant.push_length),
      .ing_push_dest    (mutant.push_dest),
      .ing_rewind       (mutant.rewind),
      .ing_wr_en        (mutant.wr_en),
      .ing_wr_addr      (mutant.wr_addr),
      .ing_wr_data      (mutant.wr_data),
      .ing_count_packet (mutant.count_packet),
      .ing_count_words  (mutant.count_words),
      .ing_drop         (mutant.drop),
      .ing_tmr_fixes    (mutant.tmr_fixes)
  );

  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  // Push and write payloads only while enabled
  always_comb begin
    if (!fv_first) begin
      assert (gold.tready == mutant.tready);
      assert (gold.reserved == mutant.reserved);
      assert (gold.push == mutant.push);
      assert (gold.rewind == mutant.rewind);
      assert (gold.wr_en == mutant.wr_en);
      assert (gold.count_packet == mutant.count_packet);
      assert (gold.count_words == mutant.count_words);
      assert (gold.drop == mutant.drop);
      assert (gold.tmr_fixes == mutant.tmr_fixes);
      if (gold.push) begin
        assert (gold.push_length == mutant.push_length);
        assert (gold.push_dest == mutant.push_dest);
      end
      if (gold.wr_en) begin
        assert (gold.wr_addr == mutant.wr_addr);
        assert (gold.wr_data == mutant.wr_data);
      end
    end
  end

  // Pushes and both route drops are reached
  always_comb begin
    cover (gold.push);
    cover (gold.drop[RTR_DROP_UNPERMITTED]);
    cover (gold.drop[RTR_DROP_UNROUTED]);
  end

endmodule
