// Assertions for the Bloom memory and its banks, and the channel service
// bound of every arbiter

module mlg_memory_chk #(
    parameter NUM_CHANNELS = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               7:0] hst_req_valid,
    input logic [               7:0] hst_req_ready,
    input logic [               7:0] hst_req_write,
    input logic [          8*64-1:0] hst_req_wdata,
    input logic [               4:0] mem_cycle,
    input logic [              63:0] mem_table,
    input logic [NUM_CHANNELS*8-1:0] ch_req_valid,
    input logic [NUM_CHANNELS*8-1:0] ch_req_ready,
    input logic [NUM_CHANNELS*8-1:0] ch_rsp_valid,
    input logic [               7:0] scr_rsp_valid,
    input logic [               7:0] hst_rsp_valid
);

  localparam NUM_BANKS = 8;
  localparam NUM_SLOTS = 16;
  localparam WHEEL_LAST = 31;
  // A request first raised in a read cycle is seen by the decision before
  // the next one.
  localparam SEEN_LATE = 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int owner_of(logic [63:0] table_bits, int slot_index);
    return int'(table_bits[4*slot_index+:4]);
  endfunction

  // Largest distance in slots between consecutive slots of an owner (0 if none)
  function automatic int largest_gap(logic [63:0] table_bits, int who);
    int first = -1;
    int last = -1;
    int gap = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (owner_of(table_bits, s) == who) begin
        if (first < 0) first = s;
        else if (s - last > gap) gap = s - last;
        last = s;
      end
    end
    if (first < 0) return 0;
    if (first + NUM_SLOTS - last > gap) gap = first + NUM_SLOTS - last;
    return gap;
  endfunction

  // Out of reset for a whole cycle
  // The reset synchronizer releases at an edge whose flip-flops still see
  // reset, so a check that looks one cycle back starts an edge later.
  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // The wheel runs freely from reset
  a_wheel_counts :
  assert property (settled |=> mem_cycle == $past(mem_cycle) + 1'b1);

  // Table in force, from the start of the wheel after its sample
  logic [63:0] table_now;
  int          table_age;
  wire         read_cycle = !mem_cycle[0];
  wire  [ 3:0] slot = mem_cycle[4:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_now <= '1;
      table_age <= 0;
    end else if (mem_cycle == WHEEL_LAST && mem_table != table_now) begin
      table_now <= mem_table;
      table_age <= 0;
    end else begin
      table_age <= table_age + 1;
    end
  end

  // Channel service: granted within 2G + 1 cycles, or 4G + 1 after a
  // refusal at one of its own slots, while the table stays the same
  genvar p;
  generate
    for (p = 0; p < NUM_CHANNELS * NUM_BANKS; p++) begin : g_port
      localparam CHANNEL = p / NUM_BANKS;
      int ch_wait;
      bit ch_refused;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ch_wait    <= 0;
          ch_refused <= 1'b0;
        end else if (!ch_req_valid[p] || ch_req_ready[p]) begin
          ch_wait    <= 0;
          ch_refused <= 1'b0;
        end else begin
          ch_wait <= ch_wait + 1;
          // a refusal counts where the decision saw the request
          if (read_cycle && owner_of(table_now, int'(slot)) == CHANNEL && ch_wait > 0) begin
            ch_refused <= 1'b1;
          end
        end
      end

      wire [31:0] gap = largest_gap(table_now, CHANNEL);
      wire [31:0] bound = (ch_refused ? 4 * gap : 2 * gap) + SEEN_LATE;
      a_channel_service :
      assert property (ch_req_valid[p] && gap != 0 && table_age > ch_wait + 2 * NUM_SLOTS
          |-> ch_wait < bound);
    end
  endgenerate

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic [NUM_CHANNELS-1:0] ch_valid;
      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
        assign ch_valid[c] = ch_rsp_valid[c*NUM_BANKS+b];
      end

      a_host_wdata_held :
      assert property (hst_req_valid[b] && hst_req_write[b] && !hst_req_ready[b] |=> $stable(
          hst_req_wdata[64*b+:64]
      ));
      a_one_read_response :
      assert property ($onehot0({ch_valid, scr_rsp_valid[b]}));
    end
  endgenerate

endmodule

// Bank pipeline: fixed latencies, one SRAM access per cycle, no write-back
// of an uncorrectable word
module mlg_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic bnk_rd_valid,
    input logic bnk_wr_valid,
    input logic bnk_wr_host,
    input logic bnk_rsp_valid,
    input logic bnk_hst_done,
    input logic bnk_valid_s1,
    input logic bnk_we_s6,
    input logic bnk_write_back_s5,
    input logic bnk_uncorrectable_s5,
    input logic bnk_rmw_s5
);

  localparam RESPONSE_DELAY = 5;
  localparam HOST_WRITE_RESPONSE_DELAY = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_response_latency :
  assert property (bnk_rd_valid |-> ##RESPONSE_DELAY bnk_rsp_valid);
  a_response_has_grant :
  assert property (##RESPONSE_DELAY bnk_rsp_valid |-> $past(bnk_rd_valid, RESPONSE_DELAY));
  a_host_write_latency :
  assert property (bnk_wr_valid && bnk_wr_host |-> ##HOST_WRITE_RESPONSE_DELAY bnk_hst_done);
  a_read_or_write :
  assert property (!(bnk_valid_s1 && bnk_we_s6));
  a_write_back_only_rmw :
  assert property (bnk_write_back_s5 |-> bnk_rmw_s5 && !bnk_uncorrectable_s5);

endmodule

bind mlg_memory mlg_memory_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_memory_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hst_req_valid(hst_req_valid),
    .hst_req_ready(hst_req_ready),
    .hst_req_write(hst_req_write),
    .hst_req_wdata(hst_req_wdata),
    .mem_cycle    (mem_cycle_r),
    .mem_table    (mem_table_r),
    .ch_req_valid (ch_req_valid),
    .ch_req_ready (ch_req_ready),
    .ch_rsp_valid (ch_rsp_valid),
    .scr_rsp_valid(scr_rsp_valid),
    .hst_rsp_valid(hst_rsp_valid)
);

bind mlg_bank mlg_bank_chk u_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bnk_rd_valid        (bnk_rd_valid),
    .bnk_wr_valid        (bnk_wr_valid),
    .bnk_wr_host         (bnk_wr_host),
    .bnk_rsp_valid       (bnk_rsp_valid),
    .bnk_hst_done        (bnk_hst_done),
    .bnk_valid_s1        (bnk_valid_s1),
    .bnk_we_s6           (bnk_we_s6),
    .bnk_write_back_s5   (bnk_write_back_s5),
    .bnk_uncorrectable_s5(bnk_uncorrectable_s5),
    .bnk_rmw_s5          (bnk_rmw_s5)
);
