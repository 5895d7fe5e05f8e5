// Equivalence of mutant M13, the reset value of the last-column register,
// with the ingest it was taken from
//
// Both copies see the same inputs and are reset in the first cycle. The
// register is reloaded from the frame width on every clock edge out of
// reset, and in the cycle after reset no pixel is in stage 1, so the reset
// value must never reach an output. Handshakes and events are compared on
// every cycle, a payload only while its valid is high, because unreset
// payload registers start with unrelated values in the two copies.
module mlg_mutant_m13_fv #(
    parameter int NUM_CHANNELS = 4,
    parameter int BANK_DEPTH   = 4096
) (
    clk,
    rst_n,
    pix_tdata,
    pix_tuser,
    pix_tlast,
    pix_tvalid,
    cfg_enable,
    cfg_width_tiles,
    cfg_height_tiles,
    cfg_sat_level,
    cfg_fill,
    cfg_dead_table,
    cfg_frame_cfg,
    hst_wdg_fire,
    tlm_frame_done
);

  `include "mlg_params.vh"
  `include "mlg_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PIX_BUS_W-1:0] pix_tdata;
  input logic [1:0] pix_tuser;
  input logic pix_tlast;
  input logic pix_tvalid;
  input logic cfg_enable;
  input logic [FRAME_TILES_W-1:0] cfg_width_tiles;
  input logic [FRAME_TILES_W-1:0] cfg_height_tiles;
  input logic [PIX_W-1:0] cfg_sat_level;
  input logic [PIX_W-1:0] cfg_fill;
  input logic [DEAD_TABLE_W-1:0] cfg_dead_table;
  input logic [FCFG_W-1:0] cfg_frame_cfg;
  input logic hst_wdg_fire;
  input logic tlm_frame_done;

  typedef struct packed {
    logic               pix_tready;
    logic               pix_valid;
    logic [PIX_W-1:0]   pix_data;
    logic               pix_sat;
    logic               pix_sof;
    logic               pix_eol;
    logic               pix_eof;
    logic [FCFG_W-1:0]  frame_cfg;
    logic               abort;
    logic [FFLAG_W-1:0] abort_flags;
    logic               frame_end;
    logic               err_valid;
    logic [MAL_W-1:0]   err_kind;
    logic               sof_taken;
    logic               in_frame;
    logic               pix_accepted;
    logic               overload;
  } ports_t;

  ports_t gold;
  ports_t mutant;

  mlg_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .pix_tdata       (pix_tdata),
      .pix_tuser       (pix_tuser),
      .pix_tlast       (pix_tlast),
      .pix_tvalid      (pix_tvalid),
      .pix_tready      (gold.pix_tready),
      .cfg_enable      (cfg_enable),
      .cfg_width_tiles (cfg_width_tiles),
      .cfg_height_tiles(cfg_height_tiles),
      .cfg_sat_level   (cfg_sat_level),
      .cfg_fill        (cfg_fill),
      .cfg_dead_table  (cfg_dead_table),
      .cfg_frame_cfg   (cfg_frame_cfg),
      .hst_wdg_fire    (hst_wdg_fire),
      .tlm_frame_done  (tlm_frame_done),
      .ing_pix_valid   (gold.pix_valid),
      .ing_pix_data    (gold.pix_data),
      .ing_pix_sat     (gold.pix_sat),
      .ing_pix_sof     (gold.pix_sof),
      .ing_pix_eol     (gold.pix_eol),
      .ing_pix_eof     (gold.pix_eof),
      .ing_frame_cfg   (gold.frame_cfg),
      .ing_abort       (gold.abort),
      .ing_abort_flags (gold.abort_flags),
      .ing_frame_end   (gold.frame_end),
      .ing_err_valid   (gold.err_valid),
      .ing_err_kind    (gold.err_kind),
      .ing_sof_taken   (gold.sof_taken),
      .ing_in_frame    (gold.in_frame),
      .ing_pix_accepted(gold.pix_accepted),
      .ing_overload    (gold.overload)
  );

  mlg_ingest_mutant #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .pix_tdata       (pix_tdata),
      .pix_tuser       (pix_tuser),
      .pix_tlast       (pix_tlast),
      .pix_tvalid      (pix_tvalid),
      .pix_tready      (mutant.pix_tready),
      .cfg_enable      (cfg_enable),
      .cfg_width_tiles (cfg_width_tiles),
      .cfg_height_tiles(cfg_height_tiles),
      .cfg_sat_level   (cfg_sat_level),
      .cfg_fill        (cfg_fill),
      .cfg_dead_table  (cfg_dead_table),
      .cfg_frame_cfg   (cfg_frame_cfg),
      .hst_wdg_fire    (hst_wdg_fire),
      .tlm_frame_done  (tlm_frame_done),
      .ing_pix_valid   (mutant.pix_valid),
      .ing_pix_data    (mutant.pix_data),
      .ing_pix_sat     (mutant.pix_sat),
      .ing_pix_sof     (mutant.pix_sof),
      .ing_pix_eol     (mutant.pix_eol),
      .ing_pix_eof     (mutant.pix_eof),
      .ing_frame_cfg   (mutant.frame_cfg),
      .ing_abort       (mutant.abort),
      .ing_abort_flags (mutant.abort_flags),
      .ing_frame_end   (mutant.frame_end),
      .ing_err_valid   (mutant.err_valid),
      .ing_err_kind    (mutant.err_kind),
      .ing_sof_taken   (mutant.sof_taken),
      .ing_in_frame    (mutant.in_frame),
      .ing_pix_accepted(mutant.pix_accepted),
      .ing_overload    (mutant.overload)
  );

  // Reset in the first cycle
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  always_comb begin
    if (!fv_first) begin
      assert (gold.pix_tready == mutant.pix_tready);
      assert (gold.pix_valid == mutant.pix_valid);
      assert (gold.abort == mutant.abort);
      assert (gold.frame_end == mutant.frame_end);
      assert (gold.err_valid == mutant.err_valid);
      assert (gold.sof_taken == mutant.sof_taken);
      assert (gold.in_frame == mutant.in_frame);
      assert (gold.pix_accepted == mutant.pix_accepted);
      assert (gold.overload == mutant.overload);
      if (gold.pix_valid) begin
        assert (gold.pix_data == mutant.pix_data);
        assert (gold.pix_sat == mutant.pix_sat);
        assert (gold.pix_sof == mutant.pix_sof);
        assert (gold.pix_eol == mutant.pix_eol);
        assert (gold.pix_eof == mutant.pix_eof);
        assert (gold.frame_cfg == mutant.frame_cfg);
      end
      if (gold.abort) assert (gold.abort_flags == mutant.abort_flags);
      if (gold.err_valid) assert (gold.err_kind == mutant.err_kind);
    end
  end

  // The two registers differ only while stage 1 is empty
  always_comb begin
    if (u_gold.ing_last_x_r != u_mutant.ing_last_x_r) begin
      assert (!u_gold.ing_valid_s1 && !u_mutant.ing_valid_s1);
    end
  end

  // The comparison is reached: a whole line of pixels and an error report
  always_comb begin
    cover (gold.pix_valid && gold.pix_eol);
    cover (gold.err_valid);
  end

endmodule
