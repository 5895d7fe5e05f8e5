// Assertions for the block coder: piece handshake, job queue, block store and option hazards, block period

module mlg_cmp_coder_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        prd_valid,
    input logic        prd_end_valid,
    input logic        prd_end_drop,
    input logic        pck_piece_ready,
    input logic        cod_piece_valid,
    input logic [63:0] cod_piece_data,
    input logic [ 6:0] cod_piece_len,
    input logic        cod_end_valid,
    input logic        cod_end_drop,
    input logic        cod_end_poison,
    input logic        cod_parity_event,
    input logic        cod_busy,
    input logic        cod_half_q,
    input logic        cod_push,
    input logic        cod_block_b,
    input logic        cod_drop_b,
    input logic        cod_good_b,
    input logic        cod_half_b,
    input logic        cst_done,
    input logic [ 4:0] cod_run_q,
    input logic [ 3:0] job_count_q,
    input logic        job_valid,
    input logic        frm_job_pop,
    input logic [21:0] job_head,
    input logic [ 3:0] sel_option,
    input logic        frm_active_q
);

  localparam int JOB_DEPTH = 8;
  localparam int BLOCK_CYCLES = 8;
  localparam int RUN_MAX = 16;

  wire job_head_block = job_head[3];
  wire job_head_half = job_head[2];
  wire job_head_drop = job_head[0];
  wire pop_reads = frm_job_pop && job_head_block && !job_head_drop;
  wire pop_block = frm_job_pop && job_head_block;

  // Halves and option waiting for their job, and the good end's fields
  logic [1:0] half_pending;
  logic option_pending;
  logic end_pending;
  int unsigned job_cycles;
  int unsigned job_waits;
  logic job_reads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_pending <= '0;
      option_pending <= 1'b0;
      end_pending <= 1'b0;
      job_cycles <= 0;
      job_waits <= 0;
      job_reads <= 1'b0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (cod_push && cod_block_b && !cod_drop_b && cod_half_b == half)
          half_pending[half] <= 1'b1;
        else if (pop_reads && job_head_half == half) half_pending[half] <= 1'b0;
      end
      if (cod_push && cod_block_b) option_pending <= 1'b1;
      else if (pop_block) option_pending <= 1'b0;
      if (prd_end_valid && !prd_end_drop) end_pending <= 1'b1;
      else if (cod_end_valid && !cod_end_drop && pck_piece_ready) end_pending <= 1'b0;
      if (frm_job_pop) begin
        job_cycles <= 0;
        job_waits  <= 0;
        job_reads  <= pop_reads;
      end else begin
        if (frm_active_q) job_cycles <= job_cycles + 1;
        if (cod_piece_valid && !pck_piece_ready) job_waits <= job_waits + 1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Pieces and ends to the packer
  a_piece_held :
  assert property (cod_piece_valid && !pck_piece_ready |=> cod_piece_valid && $stable(
      cod_piece_data
  ) && $stable(
      cod_piece_len
  ) && $stable(
      cod_end_valid
  ));
  a_end_held :
  assert property (cod_end_valid && !pck_piece_ready |=> cod_end_valid && $stable(
      cod_end_drop
  ) && $stable(
      cod_end_poison
  ) && $stable(
      cod_piece_valid
  ));
  a_piece_length :
  assert property (cod_piece_valid |-> cod_piece_len >= 1 && cod_piece_len <= 64);
  a_piece_aligned :
  assert property (cod_piece_valid && cod_piece_len < 64 |-> (cod_piece_data >> cod_piece_len) == '0);
  a_drop_not_poisoned :
  assert property (cod_end_valid && cod_end_drop |-> !cod_end_poison && !cod_piece_valid);
  a_busy_with_output :
  assert property (cod_piece_valid || cod_end_valid || job_valid |-> cod_busy);

  // Job queue
  a_queue_no_overflow :
  assert property (cod_push |-> job_count_q < JOB_DEPTH || frm_job_pop);
  a_queue_no_underflow :
  assert property (frm_job_pop |-> job_count_q != 0);
  a_queue_count :
  assert property (job_count_q <= JOB_DEPTH);

  // Blocks and runs
  a_good_end_with_block :
  assert property (cod_good_b |-> cst_done);
  a_run_length :
  assert property (cod_run_q <= RUN_MAX);
  a_option_code :
  assert property (sel_option <= 4'd11 || sel_option == 4'd15);

  // A block's values, option and end fields stay until the former takes them
  a_store_half_free :
  assert property (prd_valid |-> !half_pending[cod_half_q]);
  a_option_free :
  assert property (cod_push && cod_block_b |-> !option_pending || pop_block);
  a_end_fields_free :
  assert property (prd_end_valid && !prd_end_drop |-> !end_pending);
  a_parity_at_read :
  assert property (cod_parity_event |-> $past(pop_reads));

  // The former may wait for the packer within a block period, never longer
  a_block_period :
  assert property (job_reads |-> job_cycles <= BLOCK_CYCLES && job_waits <= BLOCK_CYCLES);

endmodule

bind mlg_cmp_coder mlg_cmp_coder_chk u_coder_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prd_valid       (prd_valid),
    .prd_end_valid   (prd_end_valid),
    .prd_end_drop    (prd_end_drop),
    .pck_piece_ready (pck_piece_ready),
    .cod_piece_valid (cod_piece_valid),
    .cod_piece_data  (cod_piece_data),
    .cod_piece_len   (cod_piece_len),
    .cod_end_valid   (cod_end_valid),
    .cod_end_drop    (cod_end_drop),
    .cod_end_poison  (cod_end_poison),
    .cod_parity_event(cod_parity_event),
    .cod_busy        (cod_busy),
    .cod_half_q      (cod_half_q),
    .cod_push        (cod_push),
    .cod_block_b     (cod_block_b),
    .cod_drop_b      (cod_drop_b),
    .cod_good_b      (cod_good_b),
    .cod_half_b      (cod_half_b),
    .cst_done        (cst_done),
    .cod_run_q       (cod_run_q),
    .job_count_q     (job_count_q),
    .job_valid       (job_valid),
    .frm_job_pop     (frm_job_pop),
    .job_head        (job_head),
    .sel_option      (sel_option),
    .frm_active_q    (u_form.frm_active_q)
);
