// A bank of saturating event counters, each advanced by a small count per
// cycle. With LOW_W below CNT_W a counter adds in two parts: the low LOW_W
// bits take the count, and the low carry selects the high part plus one,
// which a register takes from the high part of the cycle before.
module mlg_sat_counters #(
    parameter COUNT = 1,
    parameter INC_W = 1,
    parameter CNT_W = 16,
    parameter LOW_W = CNT_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [COUNT*INC_W-1:0] cnt_inc,
    output wire [COUNT*CNT_W-1:0] cnt_q
);

  localparam HIGH_W = CNT_W - LOW_W;

  genvar counter;
  generate
    for (counter = 0; counter < COUNT; counter = counter + 1) begin : g_counter
      reg  [CNT_W-1:0] cnt_r;
      wire [CNT_W-1:0] cnt_next;
      wire             cnt_full;

      if (HIGH_W == 0) begin : g_whole
        wire [CNT_W:0] cnt_step = {{(CNT_W + 1 - INC_W) {1'b0}}, cnt_inc[counter*INC_W+:INC_W]};
        wire [CNT_W:0] cnt_sum = {1'b0, cnt_r} + cnt_step;

        assign cnt_next = cnt_sum[CNT_W-1:0];
        assign cnt_full = cnt_sum[CNT_W];
      end else begin : g_split
        wire [   LOW_W:0] cnt_step = {{(LOW_W + 1 - INC_W) {1'b0}}, cnt_inc[counter*INC_W+:INC_W]};
        wire [   LOW_W:0] cnt_low_sum = {1'b0, cnt_r[LOW_W-1:0]} + cnt_step;
        wire [HIGH_W-1:0] cnt_high = cnt_r[CNT_W-1:LOW_W];
        wire              cnt_carry = cnt_low_sum[LOW_W];
        reg  [HIGH_W-1:0] cnt_high_up_r;
        reg               cnt_high_full_r;

        // The high part is one cycle old here. It only differs from the
        // current one after a carry, and since INC_W is below LOW_W a carry
        // never follows a carry, except at the limit, where it stays.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cnt_high_up_r   <= {{(HIGH_W - 1) {1'b0}}, 1'b1};
            cnt_high_full_r <= 1'b0;
          end else begin
            cnt_high_up_r   <= cnt_high + 1'b1;
            cnt_high_full_r <= &cnt_high;
          end
        end

        assign cnt_next = {cnt_carry ? cnt_high_up_r : cnt_high, cnt_low_sum[LOW_W-1:0]};
        assign cnt_full = cnt_carry & cnt_high_full_r;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_r <= {CNT_W{1'b0}};
        end else if (cnt_full) begin
          cnt_r <= {CNT_W{1'b1}};
        end else begin
          cnt_r <= cnt_next;
        end
      end

      assign cnt_q[counter*CNT_W+:CNT_W] = cnt_r;
    end
  endgenerate

endmodule
