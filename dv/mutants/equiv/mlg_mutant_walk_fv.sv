// A walk mutant beside the walk it was taken from
module mlg_mutant_walk_fv #(
    parameter int RTR_OUTPUTS = 2,
    parameter int RTR_RING_ADDR_W = 9,
    parameter int QUIET_CYCLES = 0,
    parameter int ROW = 0
) (
    clk,
    rst_n,
    slot_phase,
    ing_wr_en,
    ing_wr_addr,
    ing_wr_data,
    out_rd_en,
    out_rd_addr,
    out_rd_candidate,
    out_rd_candidate_addr,
    out_fix_en,
    out_fix_addr,
    out_fix_data,
    out_fix_index,
    que_entry_valid,
    que_entry_start,
    que_entry_length,
    que_release_index,
    ram_rd_data
);

  `include "mlg_rtr_params.vh"

  localparam int OUT = RTR_OUTPUTS;
  localparam int AW = RTR_RING_ADDR_W;
  localparam int INDEX_W = RTR_QUEUE_INDEX_W;
  localparam int ENTRIES = RTR_QUEUE_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic slot_phase;
  input logic ing_wr_en;
  input logic [AW-1:0] ing_wr_addr;
  input logic [RTR_RING_W-1:0] ing_wr_data;
  input logic [OUT-1:0] out_rd_en;
  input logic [OUT*AW-1:0] out_rd_addr;
  input logic [OUT-1:0] out_rd_candidate;
  input logic [OUT*AW-1:0] out_rd_candidate_addr;
  input logic [OUT-1:0] out_fix_en;
  input logic [OUT*AW-1:0] out_fix_addr;
  input logic [OUT*RTR_RING_W-1:0] out_fix_data;
  input logic [OUT*INDEX_W-1:0] out_fix_index;
  input logic [ENTRIES-1:0] que_entry_valid;
  input logic [ENTRIES*AW-1:0] que_entry_start;
  input logic [ENTRIES*RTR_LENGTH_W-1:0] que_entry_length;
  input logic [INDEX_W-1:0] que_release_index;
  input logic [RTR_RING_W-1:0] ram_rd_data;

  typedef struct packed {
    logic                  ram_wr_en;
    logic [AW-1:0]         ram_wr_addr;
    logic [RTR_RING_W-1:0] ram_wr_data;
    logic                  ram_rd_en;
    logic [AW-1:0]         ram_rd_addr;
    logic [1:0]            corrected;
    logic                  poison_set;
    logic [INDEX_W-1:0]    poison_index;
  } ports_t;

  ports_t gold;
  ports_t mutant;

  mlg_rtr_walk #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot_phase           (slot_phase),
      .ing_wr_en            (ing_wr_en),
      .ing_wr_addr          (ing_wr_addr),
      .ing_wr_data          (ing_wr_data),
      .out_rd_en            (out_rd_en),
      .out_rd_addr          (out_rd_addr),
      .out_rd_candidate     (out_rd_candidate),
      .out_rd_candidate_addr(out_rd_candidate_addr),
      .out_fix_en           (out_fix_en),
      .out_fix_addr         (out_fix_addr),
      .out_fix_data         (out_fix_data),
      .out_fix_index        (out_fix_index),
      .que_entry_valid      (que_entry_valid),
      .que_entry_start      (que_entry_start),
      .que_entry_length     (que_entry_length),
      .que_release_index    (que_release_index),
      .ram_wr_en            (gold.ram_wr_en),
      .ram_wr_addr          (gold.ram_wr_addr),
      .ram_wr_data          (gold.ram_wr_data),
      .ram_rd_en            (gold.ram_rd_en),
      .ram_rd_addr          (gold.ram_rd_addr),
      .ram_rd_data          (ram_rd_data),
      .wlk_corrected        (gold.corrected),
      .wlk_poison_set       (gold.poison_set),
      .wlk_poison_index     (gold.poison_index)
  );

  mlg_rtr_walk_mutant #(
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_mutant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot_phase           (slot_phase),
      .ing_wr_en            (ing_wr_en),
      .ing_wr_addr          (ing_wr_addr),
      .ing_wr_data          (ing_wr_data),
      .out_rd_en            (out_rd_en),
      .out_rd_addr          (out_rd_addr),
      .out_rd_candidate     (out_rd_candidate),
      .out_rd_candidate_addr(out_rd_candidate_addr),
      .out_fix_en           (out_fix_en),
      .out_fix_addr         (out_fix_addr),
      .out_fix_data         (out_fix_data),
      .out_fix_index        (out_fix_index),
      .que_entry_valid      (que_entry_valid),
      .que_entry_start      (que_entry_start),
      .que_entry_length     (que_entry_length),
      .que_release_index    (que_release_index),
      .ram_wr_en            (mutant.ram_wr_en),
      .ram_wr_addr          (mutant.ram_wr_addr),
      .ram_wr_data          (mutant.ram_wr_data),
      .ram_rd_en            (mutant.ram_rd_en),
      .ram_rd_addr          (mutant.ram_rd_addr),
      .ram_rd_data          (ram_rd_data),
      .wlk_corrected        (mutant.corrected),
      .wlk_poison_set       (mutant.poison_set),
      .wlk_poison_index     (mutant.poison_index)
  );

  // Reset in the first cycle and free after it
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  // The router's queue holds no valid entry during a reset and for
  // QUIET_CYCLES cycles after it, which mlg_mutant_m61_window_fv proves for
  // four. The age is counted there in the same way.
  logic [2:0] fv_age = 3'd0;
  always_ff @(posedge clk) begin
    if (!rst_n) fv_age <= 3'd0;
    else if (fv_age != 3'd7) fv_age <= fv_age + 3'd1;
  end
  always_comb begin
    if (QUIET_CYCLES > 0 && (!rst_n || fv_age < QUIET_CYCLES)) assume (que_entry_valid == '0);
  end

  // Payloads only while enabled, because unreset registers start apart in
  // the two copies
  always_comb begin
    if (!fv_first) begin
      assert (gold.ram_wr_en == mutant.ram_wr_en);
      assert (gold.ram_rd_en == mutant.ram_rd_en);
      assert (gold.corrected == mutant.corrected);
      assert (gold.poison_set == mutant.poison_set);
      if (gold.ram_wr_en) begin
        assert (gold.ram_wr_addr == mutant.ram_wr_addr);
        assert (gold.ram_wr_data == mutant.ram_wr_data);
      end
      if (gold.ram_rd_en) assert (gold.ram_rd_addr == mutant.ram_rd_addr);
      if (gold.poison_set) assert (gold.poison_index == mutant.poison_index);
    end
  end

  // Finds, write-backs and walk reads in either slot phase are reached
  always_comb begin
    cover (gold.poison_set);
    cover (gold.corrected != 2'd0);
    cover (gold.ram_wr_en && !ing_wr_en);
    cover (slot_phase && gold.ram_rd_en && !out_rd_en[OUT-1]);
  end

  // The rows that differ after reset do so in the quiet cycles
  if (ROW == 57) begin : g_cover_m57
    always_comb cover (u_mutant.wlk_active_r && !u_gold.wlk_active_r);
  end
  if (ROW == 61) begin : g_cover_m61
    always_comb begin
      cover (u_mutant.wlk_double_s3 && !u_gold.wlk_double_s3);
      cover (u_mutant.wlk_single_s3 && !u_gold.wlk_single_s3);
    end
  end

endmodule
