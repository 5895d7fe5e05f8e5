// Host window queues of one memory bank.
// Writes and reads wait in two-entry queues and share the bank's host port,
// alternating when both are ready. The port choice is held while a request
// waits, so the request stays stable until it is granted. A small order queue
// tells each response whether it ends a write or returns read data, and read
// data waits in its own queue until the window sends it out.
module mlg_host_axi_bank #(
    parameter ROW_W  = 12,
    parameter DATA_W = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    // from the window
    input  wire              hst_wr_push,
    input  wire [ ROW_W-1:0] hst_wr_row,
    input  wire [DATA_W-1:0] hst_wr_data,
    output wire              hst_wr_space,
    output wire              hst_wr_idle,
    input  wire              hst_rd_push,
    input  wire [ ROW_W-1:0] hst_rd_row,
    output wire              hst_rd_space,
    input  wire              hst_rd_pop,
    output wire              hst_rd_avail,
    output wire [DATA_W-1:0] hst_rd_data,
    output wire              hst_rd_corrected,
    output wire              hst_rd_uncorrectable,
    // bank host port
    output wire              hst_req_valid,
    input  wire              hst_req_ready,
    output wire              hst_req_write,
    output wire [ ROW_W-1:0] hst_req_row,
    output wire [DATA_W-1:0] hst_req_wdata,
    input  wire              hst_rsp_valid,
    input  wire [DATA_W-1:0] hst_rsp_data,
    input  wire              hst_rsp_corrected,
    input  wire              hst_rsp_uncorrectable
);

  localparam QUEUE_DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ORDER_DEPTH = 4;
  localparam ORDER_PTR_W = 2;
  localparam ORDER_COUNT_W = 3;
  localparam RSP_W = DATA_W + 2;

  // Outstanding writes and read credits
  // A write counts from its push until it has landed and a read from its push
  // until its data leaves, and both are capped at the queue depth, so no
  // queue here can overflow and the memory never waits on us.
  reg  [COUNT_W-1:0] hst_wr_pending_r;
  reg  [COUNT_W-1:0] hst_rd_credit_r;
  wire               hst_grant;
  wire               hst_grant_write;
  wire               hst_rsp_write;
  wire               hst_wr_landed;
  wire               hst_rd_returned;

  assign hst_wr_space = hst_wr_pending_r < QUEUE_DEPTH;
  assign hst_wr_idle  = hst_wr_pending_r == {COUNT_W{1'b0}};
  assign hst_rd_space = hst_rd_credit_r < QUEUE_DEPTH;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_wr_pending_r <= {COUNT_W{1'b0}};
      hst_rd_credit_r  <= {COUNT_W{1'b0}};
    end else begin
      hst_wr_pending_r <= hst_wr_pending_r + {{(COUNT_W - 1) {1'b0}}, hst_wr_push} -
          {{(COUNT_W - 1) {1'b0}}, hst_wr_landed};
      hst_rd_credit_r <= hst_rd_credit_r + {{(COUNT_W - 1) {1'b0}}, hst_rd_push} -
          {{(COUNT_W - 1) {1'b0}}, hst_rd_pop};
    end
  end

  // Write queue
  reg  [  ROW_W-1:0] hst_wq_row_r                      [0:QUEUE_DEPTH-1];
  reg  [ DATA_W-1:0] hst_wq_data_r                     [0:QUEUE_DEPTH-1];
  reg                hst_wq_head_r;
  reg                hst_wq_tail_r;
  reg  [COUNT_W-1:0] hst_wq_count_r;
  wire               hst_wq_pop;
  wire               hst_wq_nonempty = |hst_wq_count_r;

  always @(posedge clk) begin
    if (hst_wr_push) begin
      hst_wq_row_r[hst_wq_tail_r]  <= hst_wr_row;
      hst_wq_data_r[hst_wq_tail_r] <= hst_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_wq_head_r  <= 1'b0;
      hst_wq_tail_r  <= 1'b0;
      hst_wq_count_r <= {COUNT_W{1'b0}};
    end else begin
      if (hst_wr_push) begin
        hst_wq_tail_r <= ~hst_wq_tail_r;
      end
      if (hst_wq_pop) begin
        hst_wq_head_r <= ~hst_wq_head_r;
      end
      hst_wq_count_r <= hst_wq_count_r + {{(COUNT_W - 1) {1'b0}}, hst_wr_push} -
          {{(COUNT_W - 1) {1'b0}}, hst_wq_pop};
    end
  end

  // Read queue
  reg  [  ROW_W-1:0] hst_rq_row_r                      [0:QUEUE_DEPTH-1];
  reg                hst_rq_head_r;
  reg                hst_rq_tail_r;
  reg  [COUNT_W-1:0] hst_rq_count_r;
  wire               hst_rq_pop;
  wire               hst_rq_nonempty = |hst_rq_count_r;

  always @(posedge clk) begin
    if (hst_rd_push) begin
      hst_rq_row_r[hst_rq_tail_r] <= hst_rd_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_rq_head_r  <= 1'b0;
      hst_rq_tail_r  <= 1'b0;
      hst_rq_count_r <= {COUNT_W{1'b0}};
    end else begin
      if (hst_rd_push) begin
        hst_rq_tail_r <= ~hst_rq_tail_r;
      end
      if (hst_rq_pop) begin
        hst_rq_head_r <= ~hst_rq_head_r;
      end
      hst_rq_count_r <= hst_rq_count_r + {{(COUNT_W - 1) {1'b0}}, hst_rd_push} -
          {{(COUNT_W - 1) {1'b0}}, hst_rq_pop};
    end
  end

  // Port choice, held while the request waits
  reg  hst_hold_r;
  reg  hst_hold_write_r;
  reg  hst_prefer_write_r;
  wire hst_pick_write;

  assign hst_pick_write = hst_hold_r ? hst_hold_write_r :
      (hst_wq_nonempty & (hst_prefer_write_r | ~hst_rq_nonempty));
  assign hst_req_valid = hst_wq_nonempty | hst_rq_nonempty;
  assign hst_req_write = hst_pick_write;
  assign hst_req_row = hst_pick_write ? hst_wq_row_r[hst_wq_head_r] : hst_rq_row_r[hst_rq_head_r];
  assign hst_req_wdata = hst_wq_data_r[hst_wq_head_r];

  assign hst_grant = hst_req_valid & hst_req_ready;
  assign hst_grant_write = hst_grant & hst_pick_write;
  assign hst_wq_pop = hst_grant_write;
  assign hst_rq_pop = hst_grant & ~hst_pick_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_hold_r         <= 1'b0;
      hst_hold_write_r   <= 1'b0;
      hst_prefer_write_r <= 1'b0;
    end else begin
      hst_hold_r       <= hst_req_valid & ~hst_req_ready;
      hst_hold_write_r <= hst_pick_write;
      if (hst_grant) begin
        hst_prefer_write_r <= ~hst_pick_write;
      end
    end
  end

  // Order of granted accesses
  reg [  ORDER_DEPTH-1:0] hst_order_write_r;
  reg [  ORDER_PTR_W-1:0] hst_order_head_r;
  reg [  ORDER_PTR_W-1:0] hst_order_tail_r;
  reg [ORDER_COUNT_W-1:0] hst_order_count_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_order_write_r <= {ORDER_DEPTH{1'b0}};
      hst_order_head_r  <= {ORDER_PTR_W{1'b0}};
      hst_order_tail_r  <= {ORDER_PTR_W{1'b0}};
      hst_order_count_r <= {ORDER_COUNT_W{1'b0}};
    end else begin
      if (hst_grant) begin
        hst_order_write_r[hst_order_tail_r] <= hst_pick_write;
        hst_order_tail_r <= hst_order_tail_r + 1'b1;
      end
      if (hst_rsp_valid) begin
        hst_order_head_r <= hst_order_head_r + 1'b1;
      end
      hst_order_count_r <= hst_order_count_r + {{(ORDER_COUNT_W - 1) {1'b0}}, hst_grant} -
          {{(ORDER_COUNT_W - 1) {1'b0}}, hst_rsp_valid};
    end
  end

  assign hst_rsp_write   = hst_order_write_r[hst_order_head_r];
  assign hst_wr_landed   = hst_rsp_valid & hst_rsp_write;
  assign hst_rd_returned = hst_rsp_valid & ~hst_rsp_write;

  // Read data queue
  reg  [  RSP_W-1:0] hst_dq_r       [0:QUEUE_DEPTH-1];
  reg                hst_dq_head_r;
  reg                hst_dq_tail_r;
  reg  [COUNT_W-1:0] hst_dq_count_r;
  wire [  RSP_W-1:0] hst_dq_head;

  always @(posedge clk) begin
    if (hst_rd_returned) begin
      hst_dq_r[hst_dq_tail_r] <= {hst_rsp_uncorrectable, hst_rsp_corrected, hst_rsp_data};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_dq_head_r  <= 1'b0;
      hst_dq_tail_r  <= 1'b0;
      hst_dq_count_r <= {COUNT_W{1'b0}};
    end else begin
      if (hst_rd_returned) begin
        hst_dq_tail_r <= ~hst_dq_tail_r;
      end
      if (hst_rd_pop) begin
        hst_dq_head_r <= ~hst_dq_head_r;
      end
      hst_dq_count_r <= hst_dq_count_r + {{(COUNT_W - 1) {1'b0}}, hst_rd_returned} -
          {{(COUNT_W - 1) {1'b0}}, hst_rd_pop};
    end
  end

  assign hst_dq_head = hst_dq_r[hst_dq_head_r];
  assign hst_rd_avail = |hst_dq_count_r;
  assign hst_rd_data = hst_dq_head[0+:DATA_W];
  assign hst_rd_corrected = hst_dq_head[DATA_W];
  assign hst_rd_uncorrectable = hst_dq_head[DATA_W+1];

endmodule
