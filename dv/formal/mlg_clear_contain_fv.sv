// Partition containment of the channels' clear engines inside the scrubber
//
// A clear started on a legal partition writes only rows of the half (swap) or
// of the whole partition (host clear) that it was started on, and every bank
// walks that row range from its first row to its last before it goes idle.
// The partition registers are free between starts. Where they change only
// as the host allows, every row also lies in the partition in force.
module mlg_clear_contain_fv #(
    parameter int NUM_CHANNELS = 1,
    parameter int BANK_DEPTH   = 1024
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cfg_scrub_en,
    input logic [              15:0] cfg_scrub_interval,
    input logic [  NUM_CHANNELS-1:0] cfg_enable,
    input logic [NUM_CHANNELS*5-1:0] cfg_part_base,
    input logic [NUM_CHANNELS*3-1:0] cfg_part_size,
    input logic [  NUM_CHANNELS-1:0] lrn_clear_start,
    input logic [  NUM_CHANNELS-1:0] lrn_clear_half,
    input logic [  NUM_CHANNELS-1:0] hst_clear_start,
    input logic [               7:0] scr_req_ready,
    input logic [               7:0] scr_rsp_valid,
    input logic [               7:0] scr_rsp_corrected,
    input logic [               7:0] scr_rsp_uncorrectable,
    input logic [NUM_CHANNELS*8-1:0] clr_req_ready
);

  localparam int NUM_BANKS = 8;
  localparam int ROW_W = (BANK_DEPTH > 1024) ? 12 : 10;
  localparam int UNIT_ROWS = 1024 / NUM_BANKS;
  localparam int MEMORY_UNITS = BANK_DEPTH * NUM_BANKS / 1024;

  logic [      NUM_CHANNELS*8-1:0] clr_req_valid;
  logic [NUM_CHANNELS*8*ROW_W-1:0] clr_req_row;
  logic [        NUM_CHANNELS-1:0] scb_clear_busy;

  mlg_scrubber #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .BANK_DEPTH  (BANK_DEPTH)
  ) u_scrubber (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_scrub_en         (cfg_scrub_en),
      .cfg_scrub_interval   (cfg_scrub_interval),
      .cfg_enable           (cfg_enable),
      .cfg_part_base        (cfg_part_base),
      .cfg_part_size        (cfg_part_size),
      .lrn_clear_start      (lrn_clear_start),
      .lrn_clear_half       (lrn_clear_half),
      .hst_clear_start      (hst_clear_start),
      .scr_req_valid        (),
      .scr_req_ready        (scr_req_ready),
      .scr_req_clear        (),
      .scr_req_row          (),
      .scr_rsp_valid        (scr_rsp_valid),
      .scr_rsp_corrected    (scr_rsp_corrected),
      .scr_rsp_uncorrectable(scr_rsp_uncorrectable),
      .clr_req_valid        (clr_req_valid),
      .clr_req_ready        (clr_req_ready),
      .clr_req_row          (clr_req_row),
      .scb_init_done        (),
      .scb_clear_busy       (scb_clear_busy),
      .scb_corrected        (),
      .scb_uncorrectable    (),
      .scb_pass_done        (),
      .scb_degraded_set     ()
  );

  // Reset in the first cycle
  logic fv_first = 1'b1;
  always_ff @(posedge clk) fv_first <= 1'b0;
  always_comb if (fv_first) assume (!rst_n);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic [4:0] base;
    logic [2:0] size;
    logic [15:0] part_units;
    logic [15:0] part_row;
    logic [15:0] half_rows;
    logic [15:0] first_row;
    logic [15:0] last_row;
    logic start;
    logic go;

    assign base = cfg_part_base[c*5+:5];
    assign size = cfg_part_size[c*3+:3];
    assign part_units = 1 << size;
    assign part_row = base * UNIT_ROWS;
    assign half_rows = (UNIT_ROWS / 2) << size;
    assign start = lrn_clear_start[c] | hst_clear_start[c];
    assign go = start && !scb_clear_busy[c];

    // The host clears the whole partition, a swap the half it names
    always_comb begin
      if (hst_clear_start[c]) begin
        first_row = part_row;
        last_row  = part_row + 2 * half_rows - 1;
      end else begin
        first_row = part_row + (lrn_clear_half[c] ? half_rows : 0);
        last_row  = first_row + half_rows - 1;
      end
    end

    // A clear starts only on a legal partition
    always_comb begin
      if (rst_n && go) begin
        assume (size <= 3'd5);
        assume ((base & (part_units - 1)) == 0);
        assume (base + part_units <= MEMORY_UNITS);
      end
    end

    // Range of the clear that runs
    logic run_q;
    logic [15:0] run_first_q;
    logic [15:0] run_last_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= 1'b0;
        run_first_q <= 0;
        run_last_q <= 0;
      end else if (go) begin
        run_q <= 1'b1;
        run_first_q <= first_row;
        run_last_q <= last_row;
      end
    end

    logic go_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) go_q <= 1'b0;
      else go_q <= go;
    end

    // Partition changes in mid-run. The host changes the partition only
    // while the channel is disabled and its clear has ended. As long as the
    // registers kept to that, every clear row lies in the current partition.
    logic locked_q;
    logic [4:0] base_q;
    logic [2:0] size_q;
    logic lock_kept_q;
    logic lock_kept;
    logic [4:0] run_base_q;
    logic [2:0] run_size_q;
    assign lock_kept = lock_kept_q && !(locked_q && (base != base_q || size != size_q));

    always_ff @(posedge clk) begin
      locked_q <= rst_n && (scb_clear_busy[c] || go);
      base_q   <= base;
      size_q   <= size;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_kept_q <= 1'b1;
        run_base_q  <= '0;
        run_size_q  <= '0;
      end else begin
        lock_kept_q <= lock_kept;
        if (go) begin
          run_base_q <= base;
          run_size_q <= size;
        end
      end
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      localparam int PORT = c * NUM_BANKS + b;
      logic [15:0] row;
      logic valid_q;
      logic last_grant_q;
      assign row = clr_req_row[PORT*ROW_W+:ROW_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          last_grant_q <= 1'b0;
        end else begin
          valid_q <= clr_req_valid[PORT];
          last_grant_q <= clr_req_valid[PORT] && clr_req_ready[PORT] && row == run_last_q;
        end
      end

      always_comb begin
        if (rst_n) begin
          // Containment
          if (clr_req_valid[PORT]) begin
            assert (run_q);
            assert (row >= run_first_q && row <= run_last_q);
          end
          // Every bank starts at the first row and stops only after the last
          if (go_q) assert (clr_req_valid[PORT] && row == run_first_q);
          // Inside the partition in force
          if (clr_req_valid[PORT] && lock_kept) begin
            assert (row >= part_row && row < part_row + 2 * half_rows);
          end
          if (valid_q && !clr_req_valid[PORT] && !go_q) assert (last_grant_q);
        end
      end

      // Induction helpers on the engine's own state
      always_comb begin
        if (rst_n && u_scrubber.g_chan[c].u_clear.scb_active_r[b]) begin
          assert (run_q);
          assert (u_scrubber.g_chan[c].u_clear.scb_last_row_r == run_last_q);
          assert (u_scrubber.g_chan[c].u_clear.g_bank[b].scb_row_r >= run_first_q);
          assert (u_scrubber.g_chan[c].u_clear.g_bank[b].scb_row_r <= run_last_q);
          if (lock_kept) assert (base == run_base_q && size == run_size_q);
        end
      end
    end

    always_comb begin
      if (rst_n && run_q) begin
        assert (run_first_q <= run_last_q);
        assert (run_last_q < BANK_DEPTH);
        assert (run_first_q >= run_base_q * UNIT_ROWS);
        assert (run_last_q < run_base_q * UNIT_ROWS + (UNIT_ROWS << run_size_q));
      end
      if (rst_n && !fv_first && scb_clear_busy[c]) assert (locked_q);
    end

    // Reachability: a clear in a partition that has moved while unlocked
    logic moved_q;
    logic [1:0] age_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        moved_q <= 1'b0;
        age_q   <= '0;
      end else begin
        if (age_q != 2'd3) age_q <= age_q + 2'd1;
        if (age_q == 2'd3 && !locked_q && (base != base_q || size != size_q)) moved_q <= 1'b1;
      end
    end
    always_comb begin
      if (rst_n) cover (moved_q && lock_kept && clr_req_valid[c*NUM_BANKS] && base != 0);
    end

    // Reachability: the grant of the last row of an upper half
    always_comb begin
      if (rst_n) begin
        cover (clr_req_valid[c*NUM_BANKS+3] && clr_req_ready[c*NUM_BANKS+3] && run_q && base != 0 &&
               run_first_q != part_row &&
               clr_req_row[(c*NUM_BANKS+3)*ROW_W+:ROW_W] == run_last_q);
      end
    end
  end

endmodule
