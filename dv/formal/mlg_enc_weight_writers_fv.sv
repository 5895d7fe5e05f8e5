// Writers of one conv2 weight row
//
// The weight memory of one channel runs with free host commands, conv2
// streams and seed. We watch one symbolic row and keep the code word that
// its last host WRITE or FILL put there. The SRAM array is removed, and the
// harness answers every read: the watched row returns its content with up
// to two bits flipped, so that reads queue write-backs and mark the row bad,
// and every other row returns free data. The SECDED decoder is replaced by
// its specified outcome on the watched row (no flip: the data, one flip:
// the data corrected, two flips: uncorrectable) and is free on the others.
// Once a host WRITE has landed, every later write of the row that is not
// the next WRITE of it or part of a FILL must carry exactly that code word,
// so no write-back of an older content lands over it. The same holds after
// a FILL for the code word that the fill wrote.
module mlg_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] dec_data,
    input  logic [CHECK_W-1:0] dec_syndrome,
    output logic [ DATA_W-1:0] dec_fixed_data,
    output logic               dec_corrected,
    output logic               dec_uncorrectable
);
  // The proof drives the outputs
endmodule

module mlg_enc_weight_writers_fv (
    input logic clk,
    input logic rst_n,

    // Configuration and host commands
    input logic [ 31:0] cfg_weight_seed,
    input logic         hst_wcmd_write,
    input logic         hst_wcmd_read,
    input logic         hst_wcmd_fill,
    input logic [  5:0] hst_wrow,
    input logic [151:0] hst_wdata,

    // Conv2 and the channel enable
    input logic cv2_w_start,
    input logic fv_enable,

    // The watched row, and up to two bits that a read of it sees flipped
    input logic [5:0] fv_row,
    input logic       fv_flip_on0,
    input logic [7:0] fv_flip_at0,
    input logic       fv_flip_on1,
    input logic [7:0] fv_flip_at1,

    // Decoder outcome
    input logic [151:0] fv_dec_data,
    input logic         fv_dec_corrected,
    input logic         fv_dec_uncorrectable
);

  localparam int DATA_W = 152;
  localparam int CHECK_W = 9;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int FILL_MAX = 80;

  logic         wt_rd_done;
  logic [151:0] wt_rd_data;
  logic         wt_rd_error;
  logic         wt_busy;
  logic         wt_corrected_evt;
  logic         wt_uncorr_evt;
  logic         wt_row_valid;
  logic         wt_row_bad;

  mlg_enc_weights u_weights (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_weight_seed (cfg_weight_seed),
      .hst_wcmd_write  (hst_wcmd_write),
      .hst_wcmd_read   (hst_wcmd_read),
      .hst_wcmd_fill   (hst_wcmd_fill),
      .hst_wrow        (hst_wrow),
      .hst_wdata       (hst_wdata),
      .wt_rd_done      (wt_rd_done),
      .wt_rd_data      (wt_rd_data),
      .wt_rd_error     (wt_rd_error),
      .wt_busy         (wt_busy),
      .wt_error        (),
      .wt_corrected_evt(wt_corrected_evt),
      .wt_uncorr_evt   (wt_uncorr_evt),
      .wt_tmr_fix      (),
      .cv2_w_start     (cv2_w_start),
      .wt_row_valid    (wt_row_valid),
      .wt_row_data     (),
      .wt_row_bad      (wt_row_bad)
  );

  assign u_weights.u_rd_dec.dec_fixed_data    = fv_dec_data;
  assign u_weights.u_rd_dec.dec_corrected     = fv_dec_corrected;
  assign u_weights.u_rd_dec.dec_uncorrectable = fv_dec_uncorrectable;

  // SRAM port
  logic              ram_ce;
  logic              ram_we;
  logic [       5:0] ram_addr;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  assign ram_ce    = u_weights.u_weight_ram.ram_ce;
  assign ram_we    = u_weights.u_weight_ram.ram_we;
  assign ram_addr  = u_weights.u_weight_ram.ram_addr;
  assign ram_wdata = u_weights.u_weight_ram.ram_wdata;
  assign ram_rdata = u_weights.u_weight_ram.ram_rdata;

  logic row_write;
  logic row_read;
  assign row_write = ram_ce && ram_we && ram_addr == fv_row;
  assign row_read  = ram_ce && !ram_we && ram_addr == fv_row;

  // Reset in the first cycle only
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb assume (rst_n == !fv_first);

  // Host side. The APB front end refuses encoder block writes, commands
  // among them, while the channel is enabled or weight busy, and the enable
  // while weight busy. A command pulse follows its write by one cycle. Conv2
  // asks for rows only while the channel is enabled.
  logic         enable_q;
  logic         locked_q;
  logic [  5:0] row_q;
  logic         write_cmd_q;
  logic [151:0] wdata_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) locked_q <= 1'b1;
    else locked_q <= wt_busy || fv_enable;
  end
  always_ff @(posedge clk) begin
    enable_q    <= fv_enable;
    row_q       <= fv_row;
    write_cmd_q <= hst_wcmd_write;
    wdata_q     <= hst_wdata;
  end

  always_comb begin
    if (!fv_first) begin
      assume (fv_row == row_q);
      if (fv_enable && !enable_q) assume (!locked_q);
      if (write_cmd_q) assume (hst_wdata == wdata_q);
    end
    assume (32'(hst_wcmd_write) + 32'(hst_wcmd_read) + 32'(hst_wcmd_fill) <= 1);
    if (hst_wcmd_write || hst_wcmd_read || hst_wcmd_fill) begin
      assume (rst_n && !fv_first && !locked_q && !fv_enable);
    end
    if (cv2_w_start) assume (fv_enable);
  end

  // Memory model of the watched row: its content, which starts free, and
  // the reads of it in flight with the content they saw and their upsets
  logic [CODE_W-1:0] stored_q;
  logic              stored_known_q;
  logic              read1_q;
  logic              read2_q;
  logic [CODE_W-1:0] base1_q;
  logic [CODE_W-1:0] base2_q;
  logic [CODE_W-1:0] base3_q;
  logic              known1_q;
  logic              known2_q;
  logic              known3_q;
  logic              flip2_on0_q;
  logic              flip2_on1_q;
  logic [       7:0] flip2_at0_q;
  logic [       7:0] flip2_at1_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_known_q <= 1'b0;
      read1_q        <= 1'b0;
      read2_q        <= 1'b0;
    end else begin
      if (row_write) stored_known_q <= 1'b1;
      read1_q <= row_read;
      read2_q <= read1_q;
    end
  end
  always_ff @(posedge clk) begin
    if (row_write) stored_q <= ram_wdata;
    base1_q     <= stored_q;
    base2_q     <= base1_q;
    base3_q     <= base2_q;
    known1_q    <= stored_known_q;
    known2_q    <= known1_q;
    known3_q    <= known2_q;
    flip2_on0_q <= fv_flip_on0;
    flip2_on1_q <= fv_flip_on1;
    flip2_at0_q <= fv_flip_at0;
    flip2_at1_q <= fv_flip_at1;
  end

  // Upsets: a read of the watched row returns its content with at most two
  // bits flipped, the cycle after the read
  logic [CODE_W-1:0] fv_flip;
  assign fv_flip = (CODE_W'(fv_flip_on0) << fv_flip_at0) | (CODE_W'(fv_flip_on1) << fv_flip_at1);
  always_comb begin
    if (rst_n && read1_q) assume (ram_rdata == (base1_q ^ fv_flip));
  end

  // Decoder outcome on a read of the watched row whose content the memory
  // wrote, by the number of bits flipped
  logic flip2_one0;
  logic flip2_one1;
  logic flip2_same;
  int   flip2_count;
  assign flip2_one0  = flip2_on0_q && int'(flip2_at0_q) < CODE_W;
  assign flip2_one1  = flip2_on1_q && int'(flip2_at1_q) < CODE_W;
  assign flip2_same  = flip2_one0 && flip2_one1 && flip2_at0_q == flip2_at1_q;
  assign flip2_count = flip2_same ? 0 : int'(flip2_one0) + int'(flip2_one1);
  always_comb begin
    if (rst_n && read2_q && known2_q) begin
      if (flip2_count < 2) begin
        assume (fv_dec_data == base2_q[DATA_W-1:0] && !fv_dec_uncorrectable);
        assume (fv_dec_corrected == (flip2_count == 1));
      end else begin
        assume (fv_dec_uncorrectable && !fv_dec_corrected);
      end
    end
  end

  // Host WRITE of the watched row: from its command until its data lands
  logic host_open_q;
  logic host_lands;
  assign host_lands = host_open_q && row_write && ram_wdata[DATA_W-1:0] == hst_wdata;

  // Fill: from its command, or reset, until the weight memory is idle again
  logic              fill_open_q;
  logic [       6:0] fill_age_q;
  logic              fill_wrote_q;
  logic [CODE_W-1:0] fill_code_q;

  // Code word that the watched row must hold
  logic              shadow_valid_q;
  logic [CODE_W-1:0] shadow_q;
  logic              host_landed_q;
  logic              kept;
  assign kept = shadow_valid_q && !host_open_q && !fill_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q    <= 1'b0;
      fill_open_q    <= 1'b1;
      fill_age_q     <= '0;
      fill_wrote_q   <= 1'b0;
      shadow_valid_q <= 1'b0;
      host_landed_q  <= 1'b0;
    end else begin
      if (hst_wcmd_write && hst_wrow == fv_row) begin
        host_open_q <= 1'b1;
      end else if (host_lands) begin
        host_open_q    <= 1'b0;
        shadow_valid_q <= 1'b1;
        host_landed_q  <= 1'b1;
      end

      if (hst_wcmd_fill) begin
        fill_open_q    <= 1'b1;
        fill_age_q     <= '0;
        fill_wrote_q   <= 1'b0;
        shadow_valid_q <= 1'b0;
        host_landed_q  <= 1'b0;
      end else if (fill_open_q) begin
        if (row_write) fill_wrote_q <= 1'b1;
        if (!wt_busy) begin
          fill_open_q    <= 1'b0;
          shadow_valid_q <= fill_wrote_q;
        end else if (fill_age_q != '1) begin
          fill_age_q <= fill_age_q + 7'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_open_q && row_write) fill_code_q <= ram_wdata;
    if (!(hst_wcmd_write && hst_wrow == fv_row) && host_lands) shadow_q <= ram_wdata;
    if (!hst_wcmd_fill && fill_open_q && !wt_busy) shadow_q <= fill_code_q;
  end

  // Writers
  always_comb begin
    if (rst_n && !fv_first) begin
      // No other writer changes the row's code word. Every write carries
      // its data with the check bits of the memory's own encoder, so the
      // data decides the code word.
      if (row_write && kept) assert (ram_wdata[DATA_W-1:0] == shadow_q[DATA_W-1:0]);

      // A fill writes the row once, and ends in time
      if (row_write && fill_open_q && fill_wrote_q)
        assert (ram_wdata[DATA_W-1:0] == fill_code_q[DATA_W-1:0]);
      if (fill_open_q && !wt_busy) assert (fill_wrote_q);
      if (fill_open_q) assert (fill_age_q < FILL_MAX);

      // A host WRITE lands in the cycle after its command
      if (host_open_q) assert (host_lands);
    end
  end

  // A READ of the watched row returns its data, corrected, or reports it
  // uncorrectable
  logic read_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_open_q <= 1'b0;
    else if (hst_wcmd_read) read_open_q <= hst_wrow == fv_row;
    else if (wt_rd_done) read_open_q <= 1'b0;
  end
  always_comb begin
    if (rst_n && wt_rd_done && read_open_q && kept) begin
      assert (wt_rd_error || wt_rd_data == shadow_q[DATA_W-1:0]);
    end
  end

  // Inductive strengthening: the command, fill and read pipeline state of
  // the weight memory against the model

  logic       cmd_write;
  logic [5:0] cmd_row;
  logic       fill_active;
  logic       fill_have;
  logic [6:0] fill_count;
  logic       rd_valid_s1;
  logic       rd_valid_s2;
  logic       rd_valid_s3;
  logic [5:0] rd_row_s1;
  logic [5:0] rd_row_s2;
  logic [5:0] rd_row_s3;
  logic       wb_valid;
  logic [5:0] wb_row;
  assign cmd_write   = u_weights.wt_cmd_write_r;
  assign cmd_row     = u_weights.wt_cmd_row_r;
  assign fill_active = u_weights.wt_fill_active_r;
  assign fill_have   = u_weights.wt_fill_have_r;
  assign fill_count  = u_weights.wt_fill_count_r;
  assign rd_valid_s1 = u_weights.wt_rd_valid_s1;
  assign rd_valid_s2 = u_weights.wt_rd_valid_s2;
  assign rd_valid_s3 = u_weights.wt_rd_valid_s3;
  assign rd_row_s1   = u_weights.wt_rd_row_s1;
  assign rd_row_s2   = u_weights.wt_rd_row_s2;
  assign rd_row_s3   = u_weights.wt_rd_row_s3;
  assign wb_valid    = u_weights.wt_wb_valid_r;
  assign wb_row      = u_weights.wt_wb_row_r;

  always_comb begin
    if (rst_n && !fv_first) begin
      if (kept) assert (stored_known_q && stored_q[DATA_W-1:0] == shadow_q[DATA_W-1:0]);
      if (kept && wb_valid && wb_row == fv_row)
        assert (u_weights.wt_wb_data_r == shadow_q[DATA_W-1:0]);

      if (u_weights.wt_busy_state) assert (locked_q);
      assert (host_open_q == (cmd_write && cmd_row == fv_row));
      if (host_open_q) assert (!fill_open_q);
      if (cmd_write || fill_active) assert (!rd_valid_s1 && !rd_valid_s2 && !rd_valid_s3);

      if (fill_have) assert (fill_active);
      if (fill_active)
        assert (fill_open_q && !wb_valid && fill_count <= 7'd64 && fill_have == (fill_count != '0));
      if (fill_open_q) begin
        assert (!cmd_write && !u_weights.wt_cmd_read_r && !u_weights.wt_cmd_wait_r);
        if (fill_active) begin
          assert (fill_age_q == fill_count);
        end else begin
          assert (fill_age_q == 7'd65 && fill_count == 7'd64 && !fill_have);
        end
        assert (fill_wrote_q == ({1'b0, fv_row} < fill_count - 7'(fill_have)));
        if (fill_wrote_q)
          assert (stored_known_q && stored_q[DATA_W-1:0] == fill_code_q[DATA_W-1:0]);
      end

      if (rd_valid_s1 && rd_row_s1 == fv_row)
        assert (read1_q && base1_q == stored_q && known1_q == stored_known_q);
      if (rd_valid_s2 && rd_row_s2 == fv_row)
        assert (read2_q && base2_q == stored_q && known2_q == stored_known_q);
      if (rd_valid_s3 && rd_row_s3 == fv_row) begin
        assert (base3_q == stored_q && known3_q == stored_known_q);
        if (known3_q) begin
          assert (!(u_weights.wt_rd_corrected_s3 && u_weights.wt_rd_uncorr_s3));
          assert (u_weights.wt_rd_uncorr_s3 || u_weights.wt_rd_data_s3 == base3_q[DATA_W-1:0]);
        end
      end
    end
  end

  // Reachability: a write-back of the watched row queued before a host
  // WRITE or FILL is dropped, a later upset is written back, and a READ
  // finds the row uncorrectable
  logic wb_old_q;
  logic wb_over_host_q;
  logic wb_over_fill_q;
  logic wb_after_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_old_q       <= 1'b0;
      wb_over_host_q <= 1'b0;
      wb_over_fill_q <= 1'b0;
      wb_after_q     <= 1'b0;
    end else begin
      wb_old_q <= wb_valid && wb_row == fv_row;
      if (host_lands && wb_old_q) wb_over_host_q <= 1'b1;
      if (hst_wcmd_fill && wb_old_q) wb_over_fill_q <= 1'b1;
      if (row_write && kept) wb_after_q <= 1'b1;
    end
  end
  always_comb begin
    if (rst_n && !fv_first) begin
      cover (wb_over_host_q && !host_open_q && !wt_busy);
      cover (wb_over_fill_q && fill_open_q && fill_wrote_q && !row_write);
      cover (host_landed_q && wb_after_q);
      cover (read_open_q && wt_rd_done && wt_rd_error && host_landed_q);
    end
  end

endmodule
