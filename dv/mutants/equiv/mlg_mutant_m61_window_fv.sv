// No valid queue entry during a reset and in the four cycles after it
module mlg_mutant_m61_window_fv #(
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
    sch_take,
    out_done,
    out_done_index,
    out_closed,
    out_poison_set,
    out_poison_index,
    wlk_poison_set,
    wlk_poison_index
);

  `include "mlg_rtr_params.vh"

  localparam int OUT = RTR_OUTPUTS;
  localparam int AW = RTR_RING_ADDR_W;
  localparam int INDEX_W = RTR_QUEUE_INDEX_W;
  localparam int LEN_W = RTR_LENGTH_W;
  localparam int ENTRIES = RTR_QUEUE_DEPTH;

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
  input logic [OUT-1:0] sch_take;
  input logic [OUT-1:0] out_done;
  input logic [OUT*INDEX_W-1:0] out_done_index;
  input logic [OUT-1:0] out_closed;
  input logic [OUT-1:0] out_poison_set;
  input logic [OUT*INDEX_W-1:0] out_poison_index;
  input logic wlk_poison_set;
  input logic [INDEX_W-1:0] wlk_poison_index;

  logic que_room;
  logic [AW-1:0] que_wr_addr;
  logic [1:0] ing_reserved;
  logic ing_push;
  logic [LEN_W-1:0] ing_push_length;
  logic [OUT-1:0] ing_push_dest;
  logic ing_rewind;
  logic ing_wr_en;
  logic [ENTRIES-1:0] que_entry_valid;

  mlg_rtr_ingest #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW),
      .INPUT_INDEX    (0)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .rin_tdata        (rin_tdata),
      .rin_tuser        (rin_tuser),
      .rin_tlast        (rin_tlast),
      .rin_tvalid       (rin_tvalid),
      .rin_tready       (),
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
      .ing_reserved     (ing_reserved),
      .ing_push         (ing_push),
      .ing_push_length  (ing_push_length),
      .ing_push_dest    (ing_push_dest),
      .ing_rewind       (ing_rewind),
      .ing_wr_en        (ing_wr_en),
      .ing_wr_addr      (),
      .ing_wr_data      (),
      .ing_count_packet (),
      .ing_count_words  (),
      .ing_drop         (),
      .ing_tmr_fixes    ()
  );

  mlg_rtr_queue #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_max_words     (cfg_max_words),
      .ing_reserved      (ing_reserved),
      .ing_push          (ing_push),
      .ing_push_length   (ing_push_length),
      .ing_push_dest     (ing_push_dest),
      .ing_rewind        (ing_rewind),
      .ing_wr_en         (ing_wr_en),
      .que_room          (que_room),
      .que_wr_addr       (que_wr_addr),
      .sch_take          (sch_take),
      .out_done          (out_done),
      .out_done_index    (out_done_index),
      .out_closed        (out_closed),
      .out_poison_set    (out_poison_set),
      .out_poison_index  (out_poison_index),
      .wlk_poison_set    (wlk_poison_set),
      .wlk_poison_index  (wlk_poison_index),
      .que_head_valid    (),
      .que_head_index    (),
      .que_head_start    (),
      .que_head_length   (),
      .que_head_poisoned (),
      .que_head_pending  (),
      .que_flushed       (),
      .que_flushed_write (),
      .que_uncorrectable (),
      .que_entry_valid   (que_entry_valid),
      .que_entry_start   (),
      .que_entry_length  (),
      .que_entry_poisoned(),
      .que_release_index (),
      .que_empty         (),
      .que_tmr_fixes     ()
  );

  // Only the first cycle is reset. Every other register starts free, which
  // stands for any later reset.
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);
  always_comb if (!fv_first) assume (rst_n);

  logic [2:0] fv_age = 3'd0;
  always_ff @(posedge clk) begin
    if (!rst_n) fv_age <= 3'd0;
    else if (fv_age != 3'd7) fv_age <= fv_age + 3'd1;
  end

  always_comb if (!rst_n || fv_age < 3'd4) assert (que_entry_valid == '0);

  // Entries do become valid, the first at an age of six
  always_comb cover (fv_age == 3'd6 && que_entry_valid != '0);

endmodule
