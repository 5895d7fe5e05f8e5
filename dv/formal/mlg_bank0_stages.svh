// Reads in flight, response checks and induction helpers of bank 0 shared by
// the grant-order and presence proofs. The wrapper gives the access read at
// bank 0 in this cycle (read_*), whether its data is checked (read_checked),
// the watched value and its writes on their way to the SRAM (write_landing,
// rmw_landing_value). Checks hold where checks_on is set.

  // Reads in flight, with the value they must return
  logic [2:0] pipe_src[RSP_DELAY];
  logic [ROW_W-1:0] pipe_row[RSP_DELAY];
  logic pipe_rmw[RSP_DELAY];
  logic [63:0] pipe_bits[RSP_DELAY];
  logic pipe_valid[RSP_DELAY];
  logic pipe_check[RSP_DELAY];
  logic [63:0] pipe_value[RSP_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RSP_DELAY; s++) begin
        pipe_valid[s] <= 1'b0;
        pipe_check[s] <= 1'b0;
      end
    end else begin
      pipe_valid[0] <= read_grant;
      pipe_check[0] <= read_checked;
      for (int s = 1; s < RSP_DELAY; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_check[s] <= pipe_check[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_src[0]   <= read_src;
    pipe_row[0]   <= read_row;
    pipe_rmw[0]   <= read_rmw;
    pipe_bits[0]  <= read_bits;
    pipe_value[0] <= value;
    for (int s = 1; s < RSP_DELAY; s++) begin
      pipe_src[s]   <= pipe_src[s-1];
      pipe_row[s]   <= pipe_row[s-1];
      pipe_rmw[s]   <= pipe_rmw[s-1];
      pipe_bits[s]  <= pipe_bits[s-1];
      pipe_value[s] <= pipe_value[s-1];
    end
  end

  // Responses due now
  logic [2:0] due_src;
  logic due;
  logic due_check;
  logic [63:0] due_value;
  assign due = pipe_valid[RSP_DELAY-1];
  assign due_src = pipe_src[RSP_DELAY-1];
  assign due_check = pipe_check[RSP_DELAY-1];
  assign due_value = pipe_value[RSP_DELAY-1];

  always_comb begin
    if (checks_on) begin
      // One access per cycle at the bank
      assert ((grants & (grants - 1'b1)) == '0);

      // Every read is answered five cycles after its grant, to its requester,
      // with the value at its grant
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (rsp_valid[c] == (due && due_src == 3'(c)));
        if (due && due_src == 3'(c) && due_check) begin
          assert (rsp_data[c] == due_value && !rsp_unc[c]);
        end
      end
      assert (scr_rsp_valid[0] == (due && due_src == SRC_SCRUB));
      if (due && due_src == SRC_SCRUB && due_check) assert (!scr_rsp_uncorrectable[0]);
      if (due && due_src == SRC_HOST) begin
        assert (hst_rsp_valid[0]);
        if (due_check) assert (hst_rsp_data[0+:64] == due_value && !hst_rsp_uncorrectable[0]);
      end
    end
  end

  // Induction helpers: reads are granted in even cycles and writes in odd
  // ones, the bank's stages and the arbiter's slot records hold the reads we
  // saw granted
  function automatic logic at_most_one(logic [7:0] bits);
    return (bits & (bits - 8'd1)) == 8'd0;
  endfunction

  logic odd;
  assign odd = u_memory.mem_cycle_r[0];

  always_comb begin
    if (checks_on) begin
      if (odd) begin
        assert (u_memory.g_bank[0].u_arbiter.arb_rd_ch_r == '0);
        assert (!u_memory.g_bank[0].u_arbiter.arb_rd_scr_r);
        assert (!u_memory.g_bank[0].u_arbiter.arb_rd_hst_r);
        assert (!u_memory.g_bank[0].u_arbiter.arb_rd_writes_r);
      end else begin
        assert (u_memory.g_bank[0].u_arbiter.arb_wr_clr_r == '0);
        assert (!u_memory.g_bank[0].u_arbiter.arb_wr_scr_r);
        assert (!u_memory.g_bank[0].u_arbiter.arb_wr_hst_r);
      end
      assert (at_most_one(
          {u_memory.mem_owner_ch_r, u_memory.mem_owner_scrub_r, u_memory.mem_owner_host_r}
      ));
      assert (at_most_one(
          {
            u_memory.g_bank[0].u_arbiter.arb_rd_ch_r,
            u_memory.g_bank[0].u_arbiter.arb_rd_scr_r,
            u_memory.g_bank[0].u_arbiter.arb_rd_hst_r
          }
      ));
      assert (at_most_one(
          {
            u_memory.g_bank[0].u_arbiter.arb_wr_clr_r,
            u_memory.g_bank[0].u_arbiter.arb_wr_scr_r,
            u_memory.g_bank[0].u_arbiter.arb_wr_hst_r
          }
      ));
      for (int r = 0; r < 2; r++) begin
        assert (at_most_one(
            {
              u_memory.g_bank[0].u_arbiter.arb_rec_owner_ch_r[r*NUM_CHANNELS+:NUM_CHANNELS],
              u_memory.g_bank[0].u_arbiter.arb_rec_owner_scrub_r[r]
            }
        ));
      end
      if (read_grant) assert (!odd);
      if (write_grant) assert (odd);
      for (int r = 0; r < 2; r++) begin
        automatic int s = 2 * r + (odd ? 0 : 1);
        assert (u_memory.g_bank[0].u_arbiter.arb_rec_write_r[r] == (pipe_valid[s] && pipe_rmw[s]));
        if (pipe_valid[s] && pipe_rmw[s]) begin
          assert (u_memory.g_bank[0].u_arbiter.arb_rec_row_r[r*ROW_W+:ROW_W] == pipe_row[s]);
        end
      end
    end
  end

  logic stage_valid[RSP_DELAY];
  logic [ROW_W-1:0] stage_row[RSP_DELAY];
  logic [2:0] stage_src[RSP_DELAY];
  logic [1:0] stage_op[RSP_DELAY];
  assign stage_valid[0] = u_memory.g_bank[0].u_bank.bnk_valid_s1;
  assign stage_valid[1] = u_memory.g_bank[0].u_bank.bnk_valid_s2;
  assign stage_valid[2] = u_memory.g_bank[0].u_bank.bnk_valid_s3;
  assign stage_valid[3] = u_memory.g_bank[0].u_bank.bnk_valid_s4;
  assign stage_valid[4] = u_memory.g_bank[0].u_bank.bnk_valid_s5;
  assign stage_row[0] = u_memory.g_bank[0].u_bank.bnk_row_s1;
  assign stage_row[1] = u_memory.g_bank[0].u_bank.bnk_row_s2;
  assign stage_row[2] = u_memory.g_bank[0].u_bank.bnk_row_s3;
  assign stage_row[3] = u_memory.g_bank[0].u_bank.bnk_row_s4;
  assign stage_row[4] = u_memory.g_bank[0].u_bank.bnk_row_s5;
  assign stage_src[0] = u_memory.g_bank[0].u_bank.bnk_src_s1;
  assign stage_src[1] = u_memory.g_bank[0].u_bank.bnk_src_s2;
  assign stage_src[2] = u_memory.g_bank[0].u_bank.bnk_src_s3;
  assign stage_src[3] = u_memory.g_bank[0].u_bank.bnk_src_s4;
  assign stage_src[4] = u_memory.g_bank[0].u_bank.bnk_src_s5;
  assign stage_op[0] = u_memory.g_bank[0].u_bank.bnk_op_s1;
  assign stage_op[1] = u_memory.g_bank[0].u_bank.bnk_op_s2;
  assign stage_op[2] = u_memory.g_bank[0].u_bank.bnk_op_s3;
  assign stage_op[3] = u_memory.g_bank[0].u_bank.bnk_op_s4;
  assign stage_op[4] = u_memory.g_bank[0].u_bank.bnk_op_s5;

  logic [63:0] landing_value;
  logic [ 7:0] landing_check;
  logic [ 7:0] read_check_s2;
  logic [ 7:0] read_check_s3;
  assign landing_value = write_landing ? write_landing_value : rmw_landing_value[RMW_LAND-1];

  mlg_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_landing_check (
      .enc_data (landing_value),
      .enc_check(landing_check)
  );

  mlg_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_read_check_s2 (
      .enc_data (pipe_value[1]),
      .enc_check(read_check_s2)
  );

  mlg_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_read_check_s3 (
      .enc_data (pipe_value[2]),
      .enc_check(read_check_s3)
  );

  logic [23:0] stage_pos  [RSP_DELAY-1];
  logic [ 1:0] stage_kcode[RSP_DELAY-1];
  assign stage_pos[0]   = u_memory.g_bank[0].u_bank.bnk_pos_s1;
  assign stage_pos[1]   = u_memory.g_bank[0].u_bank.bnk_pos_s2;
  assign stage_pos[2]   = u_memory.g_bank[0].u_bank.bnk_pos_s3;
  assign stage_pos[3]   = u_memory.g_bank[0].u_bank.bnk_pos_s4;
  assign stage_kcode[0] = u_memory.g_bank[0].u_bank.bnk_kcode_s1;
  assign stage_kcode[1] = u_memory.g_bank[0].u_bank.bnk_kcode_s2;
  assign stage_kcode[2] = u_memory.g_bank[0].u_bank.bnk_kcode_s3;
  assign stage_kcode[3] = u_memory.g_bank[0].u_bank.bnk_kcode_s4;
