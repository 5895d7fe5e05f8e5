// Block coder. Mapped values go into the block store and the cost
// accumulators as they arrive; at each block's end the option is chosen, and
// a job queue hands the former one job per nonzero block, per zero-block run
// that ends the tile, and per dropped tile. A job carries the run before its
// block, the reference sample of the tile's first job and the tile's end.
module mlg_cmp_coder (
    clk,
    rst_n,
    prd_valid,
    prd_delta,
    prd_index,
    prd_ref,
    prd_end_valid,
    prd_end_drop,
    prd_end_desc,
    prd_end_crc,
    pck_piece_ready,
    cod_piece_valid,
    cod_piece_data,
    cod_piece_len,
    cod_end_valid,
    cod_end_drop,
    cod_end_poison,
    cod_end_desc,
    cod_end_crc,
    cod_parity_event,
    cod_tmr_fix,
    cod_busy
);

  `include "mlg_cmp_params.vh"

  localparam RUN_W = 5;
  localparam JOB_W = 1 + CMP_PIX_W + RUN_W + 4;
  localparam JOB_DEPTH = CMP_QUEUE_DEPTH;
  localparam JOB_INDEX_W = CMP_QUEUE_INDEX_W;
  localparam JOB_COUNT_W = CMP_QUEUE_COUNT_W;
  localparam STORE_READ_W = CMP_TILE_SIZE * (CMP_DELTA_W + 1);
  localparam SPLIT_COSTS_W = (CMP_K_MAX + 1) * CMP_OPTION_COST_W;
  localparam PAIR_W = CMP_PIX_PER_BEAT * CMP_DELTA_W;
  localparam COD_TMR_W = 2;

  input wire clk;
  input wire rst_n;
  input wire prd_valid;
  input wire [PAIR_W-1:0] prd_delta;
  input wire [CMP_BEAT_INDEX_W-1:0] prd_index;
  input wire [CMP_PIX_W-1:0] prd_ref;
  input wire prd_end_valid;
  input wire prd_end_drop;
  input wire [CMP_DESC_W-1:0] prd_end_desc;
  input wire [CMP_CRC_W-1:0] prd_end_crc;
  input wire pck_piece_ready;
  output wire cod_piece_valid;
  output wire [CMP_PIECE_W-1:0] cod_piece_data;
  output wire [CMP_PIECE_LEN_W-1:0] cod_piece_len;
  output wire cod_end_valid;
  output wire cod_end_drop;
  output wire cod_end_poison;
  output wire [CMP_DESC_W-1:0] cod_end_desc;
  output wire [CMP_CRC_W-1:0] cod_end_crc;
  output wire cod_parity_event;
  output wire [COD_TMR_W-1:0] cod_tmr_fix;
  output wire cod_busy;

  wire [CMP_BLOCK_BEAT_W-1:0] cod_beat = prd_index[CMP_BLOCK_BEAT_W-1:0];
  wire cod_block_end = prd_valid & (cod_beat == 3'd7);
  wire cod_first_block = prd_index[CMP_BEAT_INDEX_W-1:CMP_BLOCK_BEAT_W] == {CMP_BLOCK_INDEX_W{1'b0}};

  // Reference sample and good end fields
  reg [CMP_PIX_W-1:0] cod_ref_q;
  reg [CMP_PIX_W-1:0] cod_ref_block_q;
  reg [CMP_DESC_W-1:0] cod_desc_q;
  reg [CMP_CRC_W-1:0] cod_crc_q;

  always @(posedge clk) begin
    if (prd_valid && prd_index == {CMP_BEAT_INDEX_W{1'b0}}) begin
      cod_ref_q <= prd_ref;
    end
    if (cod_block_end && cod_first_block) begin
      cod_ref_block_q <= cod_ref_q;
    end
    if (prd_end_valid && !prd_end_drop) begin
      cod_desc_q <= prd_end_desc;
      cod_crc_q  <= prd_end_crc;
    end
  end

  // Store half being written, swapped at every complete block
  reg cod_half_q;
  reg cod_tile_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cod_half_q      <= 1'b0;
      cod_tile_open_q <= 1'b0;
    end else begin
      if (cod_block_end) begin
        cod_half_q <= ~cod_half_q;
      end
      cod_tile_open_q <= (cod_tile_open_q | prd_valid) & ~prd_end_valid;
    end
  end

  // Block store
  wire [STORE_READ_W-1:0] sto_read_values;
  wire job_half;

  mlg_cmp_store u_store (
      .clk            (clk),
      .sto_write      (prd_valid),
      .sto_write_half (cod_half_q),
      .sto_write_pair (cod_beat),
      .sto_write_delta(prd_delta),
      .sto_read_half  (job_half),
      .sto_read_values(sto_read_values)
  );

  // Costs and choice
  wire [SPLIT_COSTS_W-1:0] cst_split_costs;
  wire cst_done;
  wire [CMP_OPTION_COST_W-1:0] cst_se_cost;
  wire cst_zero;
  wire [CMP_ID_W-1:0] sel_option;
  wire sel_tmr_fix;

  mlg_cmp_cost u_cost (
      .clk            (clk),
      .rst_n          (rst_n),
      .prd_valid      (prd_valid),
      .prd_delta      (prd_delta),
      .prd_beat       (cod_beat),
      .cst_split_costs(cst_split_costs),
      .cst_done       (cst_done),
      .cst_se_cost    (cst_se_cost),
      .cst_zero       (cst_zero)
  );

  mlg_cmp_select u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .cst_split_costs(cst_split_costs),
      .cst_done       (cst_done),
      .cst_se_cost    (cst_se_cost),
      .cst_zero       (cst_zero),
      .sel_option     (sel_option),
      .sel_tmr_fix    (sel_tmr_fix)
  );

  // Block facts and end markers, in step with the costs
  // The drop flag is taken only with its end marker, because the end fields
  // between markers hold whatever the predictor last carried.
  reg cod_first_a;
  reg cod_half_a;
  reg cod_end_valid_a;
  reg cod_end_drop_a;
  reg cod_first_b;
  reg cod_half_b;
  reg cod_end_valid_b;
  reg cod_end_drop_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cod_first_a     <= 1'b0;
      cod_half_a      <= 1'b0;
      cod_end_valid_a <= 1'b0;
      cod_end_drop_a  <= 1'b0;
      cod_first_b     <= 1'b0;
      cod_half_b      <= 1'b0;
      cod_end_valid_b <= 1'b0;
      cod_end_drop_b  <= 1'b0;
    end else begin
      cod_first_a     <= cod_first_block;
      cod_half_a      <= cod_half_q;
      cod_end_valid_a <= prd_end_valid;
      cod_end_drop_a  <= prd_end_valid & prd_end_drop;
      cod_first_b     <= cod_first_a;
      cod_half_b      <= cod_half_a;
      cod_end_valid_b <= cod_end_valid_a;
      cod_end_drop_b  <= cod_end_drop_a;
    end
  end

  // Jobs: zero blocks extend the run, which the next job carries
  reg [RUN_W-1:0] cod_run_q;
  reg cod_ref_pending_q;

  wire cod_drop_b = cod_end_valid_b & cod_end_drop_b;
  wire cod_good_b = cod_end_valid_b & ~cod_end_drop_b;
  wire cod_block_b = cst_done & ~cst_zero;
  wire cod_ref_now = ~cod_drop_b & (cod_first_b | cod_ref_pending_q);
  wire cod_push = cod_drop_b | (cst_done & (~cst_zero | cod_good_b));
  wire [RUN_W-1:0] cod_push_run = cod_drop_b ? {RUN_W{1'b0}} : (cod_block_b ? cod_run_q : cod_run_q + 1'b1);
  wire [JOB_W-1:0] cod_push_job = {
    cod_ref_now, cod_ref_block_q, cod_push_run, cod_block_b, cod_half_b, cod_end_valid_b, cod_drop_b
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cod_run_q <= {RUN_W{1'b0}};
      cod_ref_pending_q <= 1'b0;
    end else if (cod_push) begin
      cod_run_q <= {RUN_W{1'b0}};
      cod_ref_pending_q <= 1'b0;
    end else if (cst_done) begin
      cod_run_q <= cod_run_q + 1'b1;
      cod_ref_pending_q <= cod_ref_now;
    end
  end

  // Job queue
  reg [JOB_W-1:0] job_q[0:JOB_DEPTH-1];
  reg [JOB_INDEX_W-1:0] job_write_q;
  reg [JOB_INDEX_W-1:0] job_read_q;
  reg [JOB_COUNT_W-1:0] job_count_q;
  wire frm_job_pop;
  wire job_valid = job_count_q != {JOB_COUNT_W{1'b0}};
  reg [JOB_W-1:0] job_head_q;
  wire [JOB_W-1:0] job_head = job_head_q;
  wire [JOB_INDEX_W-1:0] job_read_next = job_read_q + {{(JOB_INDEX_W - 1) {1'b0}}, frm_job_pop};
  wire job_left_empty = job_count_q == {{(JOB_COUNT_W - 1) {1'b0}}, frm_job_pop};

  // The head entry is kept in its own register, so the store read starts from a flop
  always @(posedge clk) begin
    if (cod_push) begin
      job_q[job_write_q] <= cod_push_job;
    end
    job_head_q <= (cod_push && job_left_empty) ? cod_push_job : job_q[job_read_next];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_q <= {JOB_INDEX_W{1'b0}};
      job_read_q  <= {JOB_INDEX_W{1'b0}};
      job_count_q <= {JOB_COUNT_W{1'b0}};
    end else begin
      if (cod_push) begin
        job_write_q <= job_write_q + 1'b1;
      end
      if (frm_job_pop) begin
        job_read_q <= job_read_q + 1'b1;
      end
      job_count_q <= job_count_q + {{(JOB_COUNT_W - 1) {1'b0}}, cod_push} -
          {{(JOB_COUNT_W - 1) {1'b0}}, frm_job_pop};
    end
  end

  assign job_half = job_head[2];

  // Former
  wire frm_tmr_fix;
  wire frm_busy;

  mlg_cmp_form u_form (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ref_flag    (job_head[JOB_W-1]),
      .job_ref         (job_head[JOB_W-2-:CMP_PIX_W]),
      .job_run         (job_head[4+:RUN_W]),
      .job_block       (job_head[3]),
      .job_end         (job_head[1]),
      .job_drop        (job_head[0]),
      .frm_job_pop     (frm_job_pop),
      .sel_option      (sel_option),
      .sto_read_values (sto_read_values),
      .end_desc        (cod_desc_q),
      .end_crc         (cod_crc_q),
      .pck_piece_ready (pck_piece_ready),
      .cod_piece_valid (cod_piece_valid),
      .cod_piece_data  (cod_piece_data),
      .cod_piece_len   (cod_piece_len),
      .cod_end_valid   (cod_end_valid),
      .cod_end_drop    (cod_end_drop),
      .cod_end_poison  (cod_end_poison),
      .cod_end_desc    (cod_end_desc),
      .cod_end_crc     (cod_end_crc),
      .cod_parity_event(cod_parity_event),
      .frm_tmr_fix     (frm_tmr_fix),
      .frm_busy        (frm_busy)
  );

  assign cod_tmr_fix = {frm_tmr_fix, sel_tmr_fix};
  assign cod_busy = cod_tile_open_q | cod_end_valid_a | cod_end_valid_b | cst_done | cod_ref_pending_q | (cod_run_q != {RUN_W{1'b0}}) | job_valid | frm_busy;

endmodule
