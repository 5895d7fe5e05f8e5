// Code forming. A job is taken from the job queue together with its block's
// half of the store, which is copied, parity checked and turned into the
// fundamental sequence lengths of the chosen option in the same cycle. Two
// more cycles turn the lengths into the positions of the sequence's ones and,
// beside them, into the clipped sequence length.
// Meanwhile the reference sample and the head (zero-block run and option ID)
// go out, then the sequence in windows of 64 bits and the split remainders.
// A block without compression sends its first three values with the head and
// the rest in three pieces. The end marker goes with the job's last piece.
module mlg_cmp_form (
    clk,
    rst_n,
    job_valid,
    job_ref_flag,
    job_ref,
    job_run,
    job_block,
    job_end,
    job_drop,
    frm_job_pop,
    sel_option,
    sto_read_values,
    end_desc,
    end_crc,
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
    frm_tmr_fix,
    frm_busy
);

  `include "mlg_cmp_params.vh"

  localparam VALUES = CMP_TILE_SIZE;
  localparam PAIRS = CMP_TILE_SIZE / 2;
  localparam ENTRY_W = CMP_DELTA_W + 1;
  localparam POS_W = 8;
  localparam [POS_W-1:0] POS_MAX = {POS_W{1'b1}};
  localparam GAMMA_W = 10;
  localparam WINDOW_W = CMP_PIECE_W;
  localparam WINDOW_INDEX_W = 6;
  localparam TAIL_W = 3 * CMP_PIECE_W;
  localparam LEN_W = CMP_PIECE_LEN_W;
  localparam RUN_W = 5;
  localparam FS_LEN_W = 9;
  localparam HALF_SUM_W = 11;
  localparam SUM_W = HALF_SUM_W + 1;
  localparam PIECES_W = 2;
  localparam [FS_LEN_W-1:0] FS_MAX_SPLIT = 9'd192;
  localparam [FS_LEN_W-1:0] FS_MAX_SE = 9'd191;
  localparam [LEN_W-1:0] REF_LEN = CMP_PIX_W;
  localparam [LEN_W-1:0] FULL_LEN = CMP_PIECE_W;
  localparam [FS_LEN_W-1:0] FULL_SPAN = CMP_PIECE_W;
  localparam [LEN_W-1:0] RUN_ID_LEN = CMP_LOW_ID_W;
  localparam [CMP_ID_W-1:0] SE_CODE = 4'b0000;
  localparam HEAD_VALUES = 3;
  localparam HEAD_RAW_W = HEAD_VALUES * CMP_DELTA_W;
  localparam [LEN_W-1:0] HEAD_RAW_LEN = HEAD_RAW_W;
  localparam [FS_LEN_W-1:0] RAW_TAIL_BITS = (VALUES - HEAD_VALUES) * CMP_DELTA_W;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  input wire job_ref_flag;
  input wire [CMP_PIX_W-1:0] job_ref;
  input wire [RUN_W-1:0] job_run;
  input wire job_block;
  input wire job_end;
  input wire job_drop;
  output wire frm_job_pop;
  input wire [CMP_ID_W-1:0] sel_option;
  input wire [VALUES * ENTRY_W-1:0] sto_read_values;
  input wire [CMP_DESC_W-1:0] end_desc;
  input wire [CMP_CRC_W-1:0] end_crc;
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
  output wire frm_tmr_fix;
  output wire frm_busy;

  // Steps of a job
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_REF = 3'd0;
  localparam [STEP_W-1:0] STEP_HEAD = 3'd1;
  localparam [STEP_W-1:0] STEP_SEQUENCE = 3'd2;
  localparam [STEP_W-1:0] STEP_TAIL = 3'd3;
  localparam [STEP_W-1:0] STEP_END = 3'd4;

  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_LENGTHS = 2'd0;
  localparam [PHASE_W-1:0] PHASE_HALF = 2'd1;
  localparam [PHASE_W-1:0] PHASE_READY = 2'd2;

  function [POS_W-1:0] sat_add;
    input [POS_W-1:0] first;
    input [POS_W-1:0] second;
    reg [POS_W:0] sum;
    begin
      sum = {1'b0, first} + {1'b0, second};
      sat_add = sum[POS_W] ? POS_MAX : sum[POS_W-1:0];
    end
  endfunction

  function [PIECES_W-1:0] tail_pieces_of;
    input [CMP_ID_W-1:0] option;
    reg [CMP_K_W-1:0] k;
    begin
      k = (option == SE_CODE) ? {CMP_K_W{1'b0}} : option - CMP_ID_FS;
      tail_pieces_of = (option > CMP_ID_FS + CMP_K_MAX) ? 2'd3 : k[3:2] + {1'b0, |k[1:0]};
    end
  endfunction

  // Job state
  reg frm_active_q;
  reg [STEP_W-1:0] frm_step_q;
  reg [1:0] frm_index_q;
  reg [PHASE_W-1:0] frm_phase_q;
  reg [CMP_PIX_W-1:0] frm_ref_q;
  reg [RUN_W-1:0] frm_run_q;
  reg frm_block_q;
  reg frm_end_q;
  reg frm_drop_q;
  reg frm_poison_q;
  reg frm_parity_event_q;

  // Output piece
  reg frm_piece_valid_q;
  reg [CMP_PIECE_W-1:0] frm_piece_data_q;
  reg [LEN_W-1:0] frm_piece_len_q;
  reg frm_end_valid_q;
  reg frm_end_drop_q;
  reg frm_end_poison_q;

  wire frm_load_ok = ~(frm_piece_valid_q | frm_end_valid_q) | pck_piece_ready;

  // Stored values and their parity
  wire [CMP_DELTA_W-1:0] frm_stored[0:VALUES-1];
  wire [VALUES-1:0] frm_value_bad;

  genvar value;
  generate
    for (value = 0; value < VALUES; value = value + 1) begin : g_stored
      assign frm_stored[value] = sto_read_values[value*ENTRY_W+:CMP_DELTA_W];
      assign frm_value_bad[value] = ^sto_read_values[value*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  wire frm_read_block = job_block & ~job_drop;
  wire frm_parity_fail = |frm_value_bad;
  wire [CMP_ID_W-1:0] frm_option_next = frm_parity_fail ? CMP_ID_NO_COMP : sel_option;

  // Sequence lengths of the chosen option, the first without its one, clipped at 255
  wire sel_is_se = sel_option == SE_CODE;
  wire [CMP_K_W-1:0] sel_k = sel_option - CMP_ID_FS;
  wire [POS_W-1:0] frm_length[0:VALUES-1];

  generate
    for (value = 0; value < VALUES; value = value + 1) begin : g_length
      localparam [0:0] ONE = (value == 0) ? 1'b0 : 1'b1;
      wire [CMP_DELTA_W:0] split_sum = {1'b0, frm_stored[value] >> sel_k} + {{CMP_DELTA_W{1'b0}}, ONE};
      wire [POS_W-1:0] split_size = (|split_sum[CMP_DELTA_W:POS_W]) ? POS_MAX : split_sum[POS_W-1:0];

      if (value < PAIRS) begin : g_pair
        wire [GAMMA_W-1:0] gamma;
        wire big;
        wire [GAMMA_W:0] gamma_sum = {1'b0, gamma} + {{GAMMA_W{1'b0}}, ONE};

        mlg_cmp_gamma u_gamma (
            .gam_left (frm_stored[2*value]),
            .gam_right(frm_stored[2*value+1]),
            .gam_value(gamma),
            .gam_big  (big)
        );

        wire [POS_W-1:0] se_size = (big | (|gamma_sum[GAMMA_W:POS_W])) ? POS_MAX : gamma_sum[POS_W-1:0];
        assign frm_length[value] = sel_is_se ? se_size : split_size;
      end else begin : g_single
        assign frm_length[value] = sel_is_se ? {POS_W{1'b0}} : split_size;
      end
    end
  endgenerate

  // Positions of the ones: running sums in two steps of two levels each
  reg [POS_W-1:0] frm_pos_q[0:VALUES-1];
  wire [POS_W-1:0] frm_pos_half[0:VALUES-1];
  wire [POS_W-1:0] frm_pos_full[0:VALUES-1];

  generate
    for (value = 0; value < VALUES; value = value + 1) begin : g_prefix
      wire [POS_W-1:0] level0;
      wire [POS_W-1:0] level2;
      if (value % 2 == 1) begin : g_l0
        assign level0 = sat_add(frm_pos_q[value], frm_pos_q[value-1]);
      end else begin : g_l0_keep
        assign level0 = frm_pos_q[value];
      end
      if (value % 4 >= 2) begin : g_l1
        localparam SOURCE = (value / 4) * 4 + 1;
        wire [POS_W-1:0] source0 = (SOURCE % 2 == 1) ? sat_add(
            frm_pos_q[SOURCE], frm_pos_q[SOURCE-1]
        ) : frm_pos_q[SOURCE];
        assign frm_pos_half[value] = sat_add(level0, source0);
      end else begin : g_l1_keep
        assign frm_pos_half[value] = level0;
      end
      if (value % 8 >= 4) begin : g_l2
        assign level2 = sat_add(frm_pos_q[value], frm_pos_q[(value/8)*8+3]);
      end else begin : g_l2_keep
        assign level2 = frm_pos_q[value];
      end
      if (value >= 8) begin : g_l3
        wire [POS_W-1:0] source2 = sat_add(frm_pos_q[7], frm_pos_q[3]);
        assign frm_pos_full[value] = sat_add(level2, source2);
      end else begin : g_l3_keep
        assign frm_pos_full[value] = level2;
      end
    end
  endgenerate

  // Copy of the values for the tail pieces
  reg [CMP_DELTA_W-1:0] frm_value_q[0:VALUES-1];

  // Option of the job being formed
  // The tail's piece count is held beside the option, decoded before the
  // write, because it decides the job's last piece and so the next pop.
  wire [CMP_ID_W-1:0] frm_option;
  wire [PIECES_W-1:0] frm_tail_pieces;
  wire frm_pop;

  mlg_tmr_reg #(
      .WIDTH      (PIECES_W + CMP_ID_W),
      .RESET_VALUE({2'd3, CMP_ID_NO_COMP})
  ) u_option (
      .clk        (clk),
      .rst_n      (rst_n),
      .tmr_wr_en  (frm_pop & frm_read_block),
      .tmr_wr_data({tail_pieces_of(frm_option_next), frm_option_next}),
      .tmr_q      ({frm_tail_pieces, frm_option}),
      .tmr_fix    (frm_tmr_fix)
  );

  wire frm_is_se = frm_option == SE_CODE;
  wire frm_is_nc = frm_option > CMP_ID_FS + CMP_K_MAX;
  wire [CMP_K_W-1:0] frm_k = frm_is_se ? {CMP_K_W{1'b0}} : frm_option - CMP_ID_FS;

  // Sequence length, clipped to what the option allows
  // Each half of the lengths is summed while the positions take their first
  // step, and the two sums are added and clipped in the next cycle. Unlike
  // the positions, the sums do not saturate at 255, which makes no
  // difference after the clip to at most 192 bits.
  reg [HALF_SUM_W-1:0] frm_seq_low;
  reg [HALF_SUM_W-1:0] frm_seq_high;
  integer term;

  always @(*) begin
    frm_seq_low  = {HALF_SUM_W{1'b0}};
    frm_seq_high = {HALF_SUM_W{1'b0}};
    for (term = 0; term < PAIRS; term = term + 1) begin
      frm_seq_low = frm_seq_low + {{(HALF_SUM_W - POS_W) {1'b0}}, frm_pos_q[term]};
      if (!frm_is_se) begin
        frm_seq_high = frm_seq_high + {{(HALF_SUM_W - POS_W) {1'b0}}, frm_pos_q[PAIRS+term]};
      end
    end
  end

  reg [HALF_SUM_W-1:0] frm_seq_low_q;
  reg [HALF_SUM_W-1:0] frm_seq_high_q;
  wire [SUM_W-1:0] frm_seq_sum = {1'b0, frm_seq_low_q} + {1'b0, frm_seq_high_q};
  wire [FS_LEN_W-1:0] frm_seq_max = frm_is_se ? FS_MAX_SE : FS_MAX_SPLIT - {1'b0, frm_k, 4'b0000};
  wire frm_seq_clip = frm_seq_sum >= {{(SUM_W - FS_LEN_W) {1'b0}}, frm_seq_max};
  wire [FS_LEN_W-1:0] frm_seq_len_next = frm_seq_clip ? frm_seq_max : frm_seq_sum[FS_LEN_W-1:0] + 1'b1;
  wire [1:0] frm_seq_windows_next = frm_seq_len_next[7:6] + {1'b0, |frm_seq_len_next[5:0]};
  reg [FS_LEN_W-1:0] frm_seq_len_q;
  reg [1:0] frm_seq_final_q;

  // Length and last window index ready one cycle ahead of the first window
  always @(posedge clk) begin
    if (frm_phase_q == PHASE_LENGTHS) begin
      frm_seq_low_q  <= frm_seq_low;
      frm_seq_high_q <= frm_seq_high;
    end
    if (frm_phase_q == PHASE_HALF) begin
      frm_seq_len_q   <= frm_seq_len_next;
      frm_seq_final_q <= frm_seq_windows_next - 1'b1;
    end
  end

  wire [FS_LEN_W-1:0] frm_seq_len = frm_seq_len_q;
  wire [FS_LEN_W-1:0] frm_seq_left = frm_seq_len - {1'b0, frm_index_q, 6'd0};
  wire [LEN_W-1:0] frm_seq_piece_len = (frm_seq_left >= FULL_SPAN) ? FULL_LEN : frm_seq_left[LEN_W-1:0];
  wire frm_seq_last = frm_index_q == frm_seq_final_q;
  wire [WINDOW_INDEX_W-1:0] frm_seq_align = -frm_seq_len[WINDOW_INDEX_W-1:0];

  // Window of the sequence, first bit in bit 63
  reg [WINDOW_W-1:0] frm_window;
  integer slot;

  always @(*) begin
    frm_window = {WINDOW_W{1'b0}};
    for (slot = 0; slot < VALUES; slot = slot + 1) begin
      if ((!frm_is_se || slot < PAIRS) && frm_pos_q[slot][POS_W-1:WINDOW_INDEX_W] == frm_index_q) begin
        frm_window[WINDOW_W-1-frm_pos_q[slot][WINDOW_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  // Tail: remainders of k bits, or the raw values after the three that go with the head, first bit in bit 191
  wire [TAIL_W-1:0] frm_tail_split[1:CMP_K_MAX];
  wire [TAIL_W-1:0] frm_tail_raw;

  genvar split;
  generate
    for (split = 1; split <= CMP_K_MAX; split = split + 1) begin : g_tail
      for (value = 0; value < VALUES; value = value + 1) begin : g_value
        assign frm_tail_split[split][TAIL_W-1-value*split-:split] = frm_value_q[value][split-1:0];
      end
      assign frm_tail_split[split][TAIL_W-1-VALUES*split:0] = {(TAIL_W - VALUES * split) {1'b0}};
    end
    for (value = HEAD_VALUES; value < VALUES; value = value + 1) begin : g_raw
      assign frm_tail_raw[TAIL_W-1-(value-HEAD_VALUES)*CMP_DELTA_W-:CMP_DELTA_W] = frm_value_q[value];
    end
    assign frm_tail_raw[HEAD_RAW_W-1:0] = {HEAD_RAW_W{1'b0}};
  endgenerate

  reg [TAIL_W-1:0] frm_tail;
  reg [WINDOW_W-1:0] frm_tail_window;
  integer tail_k;

  always @(*) begin
    frm_tail = frm_tail_raw;
    for (tail_k = 1; tail_k <= CMP_K_MAX; tail_k = tail_k + 1) begin
      if (!frm_is_nc && frm_k == tail_k[CMP_K_W-1:0]) begin
        frm_tail = frm_tail_split[tail_k];
      end
    end
    case (frm_index_q)
      2'd0: frm_tail_window = frm_tail[TAIL_W-1-:WINDOW_W];
      2'd1: frm_tail_window = frm_tail[TAIL_W-1-WINDOW_W-:WINDOW_W];
      default: frm_tail_window = frm_tail[WINDOW_W-1:0];
    endcase
  end

  wire [FS_LEN_W-1:0] frm_tail_bits = frm_is_nc ? RAW_TAIL_BITS : {1'b0, frm_k, 4'b0000};
  wire [FS_LEN_W-1:0] frm_tail_left = frm_tail_bits - {1'b0, frm_index_q, 6'd0};
  wire [LEN_W-1:0] frm_tail_piece_len = (frm_tail_left >= FULL_SPAN) ? FULL_LEN : frm_tail_left[LEN_W-1:0];
  wire frm_tail_last = frm_index_q == frm_tail_pieces - 1'b1;
  wire [WINDOW_INDEX_W-1:0] frm_tail_align = -frm_tail_bits[WINDOW_INDEX_W-1:0];

  // Head: zero-block run code, then the option ID, then for no compression the first values
  wire frm_has_run = frm_run_q != {RUN_W{1'b0}};
  wire [LEN_W-1:0] frm_id_len = frm_block_q ? (frm_is_se ? RUN_ID_LEN : CMP_ID_W) : {LEN_W{1'b0}};
  wire [CMP_PIECE_W-1:0] frm_id_data = frm_block_q ? (frm_is_se ? 64'd1 : {60'd0, frm_option}) : 64'd0;
  wire frm_raw_head = frm_block_q & frm_is_nc;
  wire [CMP_PIECE_W-1:0] frm_code_head = (frm_has_run ? (64'd1 << frm_id_len) : 64'd0) | frm_id_data;
  wire [LEN_W-1:0] frm_code_head_len = (frm_has_run ? RUN_ID_LEN + {2'b00, frm_run_q} : {LEN_W{1'b0}}) + frm_id_len;
  wire [HEAD_RAW_W-1:0] frm_head_raw = {frm_value_q[0], frm_value_q[1], frm_value_q[2]};
  wire [CMP_PIECE_W-1:0] frm_head_data = frm_raw_head ? {frm_code_head[CMP_PIECE_W-HEAD_RAW_W-1:0], frm_head_raw} :
      frm_code_head;
  wire [LEN_W-1:0] frm_head_len = frm_code_head_len + (frm_raw_head ? HEAD_RAW_LEN : {LEN_W{1'b0}});

  // Next item. The reference and the head are LSB aligned already. A window
  // of the sequence or tail is shifted down only for its last piece, by the
  // low bits of its length's negation, so the shift does not wait for the
  // piece length.
  reg frm_item_piece;
  reg frm_item_last;
  reg frm_item_direct;
  reg [CMP_PIECE_W-1:0] frm_item_data;
  reg [WINDOW_W-1:0] frm_item_window;
  reg [WINDOW_INDEX_W-1:0] frm_item_align;
  reg [LEN_W-1:0] frm_item_len;
  reg [STEP_W-1:0] frm_step_next;
  reg [1:0] frm_index_next;

  always @(*) begin
    frm_item_piece  = 1'b0;
    frm_item_last   = 1'b0;
    frm_item_direct = 1'b1;
    frm_item_data   = {CMP_PIECE_W{1'b0}};
    frm_item_window = {WINDOW_W{1'b0}};
    frm_item_align  = {WINDOW_INDEX_W{1'b0}};
    frm_item_len    = {LEN_W{1'b0}};
    frm_step_next   = frm_step_q;
    frm_index_next  = frm_index_q;
    case (frm_step_q)
      STEP_REF: begin
        frm_item_piece = 1'b1;
        frm_item_data  = {{(CMP_PIECE_W - CMP_PIX_W) {1'b0}}, frm_ref_q};
        frm_item_len   = REF_LEN;
        frm_step_next  = STEP_HEAD;
      end
      STEP_HEAD: begin
        frm_item_piece = 1'b1;
        frm_item_data  = frm_head_data;
        frm_item_len   = frm_head_len;
        frm_item_last  = ~frm_block_q;
        frm_step_next  = frm_is_nc ? STEP_TAIL : STEP_SEQUENCE;
      end
      STEP_SEQUENCE: begin
        if (frm_phase_q == PHASE_READY) begin
          frm_item_piece  = 1'b1;
          frm_item_direct = 1'b0;
          frm_item_window = frm_window;
          frm_item_len    = frm_seq_piece_len;
          if (frm_seq_last) begin
            frm_item_align = frm_seq_align;
            frm_item_last  = frm_tail_pieces == 2'd0;
            frm_step_next  = STEP_TAIL;
            frm_index_next = 2'd0;
          end else begin
            frm_index_next = frm_index_q + 1'b1;
          end
        end
      end
      STEP_TAIL: begin
        frm_item_piece  = 1'b1;
        frm_item_direct = 1'b0;
        frm_item_window = frm_tail_window;
        frm_item_align  = frm_tail_last ? frm_tail_align : {WINDOW_INDEX_W{1'b0}};
        frm_item_len    = frm_tail_piece_len;
        frm_item_last   = frm_tail_last;
        frm_index_next  = frm_index_q + 1'b1;
      end
      default: begin
        frm_item_last = 1'b1;
      end
    endcase
  end

  wire frm_item_ready = frm_item_piece | frm_step_q == STEP_END;
  wire frm_advance = frm_active_q & frm_load_ok & frm_item_ready;
  wire frm_finish = frm_advance & frm_item_last;

  assign frm_pop = job_valid & (~frm_active_q | frm_finish);

  // Job control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_active_q <= 1'b0;
      frm_step_q <= STEP_END;
      frm_index_q <= 2'd0;
      frm_phase_q <= PHASE_LENGTHS;
      frm_ref_q <= {CMP_PIX_W{1'b0}};
      frm_run_q <= {RUN_W{1'b0}};
      frm_block_q <= 1'b0;
      frm_end_q <= 1'b0;
      frm_drop_q <= 1'b0;
      frm_poison_q <= 1'b0;
      frm_parity_event_q <= 1'b0;
    end else begin
      frm_parity_event_q <= frm_pop & frm_read_block & frm_parity_fail;
      if (frm_pop) begin
        frm_active_q <= 1'b1;
        frm_step_q <= job_drop ? STEP_END : (job_ref_flag ? STEP_REF : STEP_HEAD);
        frm_index_q <= 2'd0;
        frm_phase_q <= PHASE_LENGTHS;
        frm_ref_q <= job_ref;
        frm_run_q <= job_run;
        frm_block_q <= job_block;
        frm_end_q <= job_end;
        frm_drop_q <= job_drop;
      end else begin
        if (frm_finish) begin
          frm_active_q <= 1'b0;
        end
        if (frm_advance) begin
          frm_step_q  <= frm_step_next;
          frm_index_q <= frm_index_next;
        end
        if (frm_phase_q != PHASE_READY) begin
          frm_phase_q <= frm_phase_q + 1'b1;
        end
      end

      // Poison of the open tile; a job taken as the last one ends belongs to the next tile
      frm_poison_q <= (frm_poison_q & ~(frm_finish & frm_end_q)) | (frm_pop & frm_read_block & frm_parity_fail);
    end
  end

  // Values, lengths and positions
  integer entry;

  always @(posedge clk) begin
    if (frm_pop && frm_read_block) begin
      for (entry = 0; entry < VALUES; entry = entry + 1) begin
        frm_value_q[entry] <= frm_stored[entry];
        frm_pos_q[entry]   <= frm_length[entry];
      end
    end else if (frm_phase_q == PHASE_LENGTHS) begin
      for (entry = 0; entry < VALUES; entry = entry + 1) begin
        frm_pos_q[entry] <= frm_pos_half[entry];
      end
    end else if (frm_phase_q == PHASE_HALF) begin
      for (entry = 0; entry < VALUES; entry = entry + 1) begin
        frm_pos_q[entry] <= frm_pos_full[entry];
      end
    end
  end

  // Output register; a piece leaves LSB aligned
  wire [CMP_PIECE_W-1:0] frm_item_aligned = frm_item_direct ? frm_item_data : frm_item_window >> frm_item_align;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_piece_valid_q <= 1'b0;
      frm_piece_data_q  <= {CMP_PIECE_W{1'b0}};
      frm_piece_len_q   <= {LEN_W{1'b0}};
      frm_end_valid_q   <= 1'b0;
      frm_end_drop_q    <= 1'b0;
      frm_end_poison_q  <= 1'b0;
    end else if (frm_load_ok) begin
      frm_piece_valid_q <= frm_advance & frm_item_piece;
      frm_piece_data_q  <= frm_item_aligned;
      frm_piece_len_q   <= frm_item_len;
      frm_end_valid_q   <= frm_advance & frm_item_last & frm_end_q;
      frm_end_drop_q    <= frm_drop_q;
      frm_end_poison_q  <= frm_poison_q & ~frm_drop_q;
    end
  end

  assign frm_job_pop = frm_pop;
  assign cod_piece_valid = frm_piece_valid_q;
  assign cod_piece_data = frm_piece_data_q;
  assign cod_piece_len = frm_piece_len_q;
  assign cod_end_valid = frm_end_valid_q;
  assign cod_end_drop = frm_end_drop_q;
  assign cod_end_poison = frm_end_poison_q;
  assign cod_end_desc = end_desc;
  assign cod_end_crc = end_crc;
  assign cod_parity_event = frm_parity_event_q;
  assign frm_busy = frm_active_q | frm_piece_valid_q | frm_end_valid_q;

endmodule
