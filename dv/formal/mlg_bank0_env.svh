// Environment of bank 0 shared by the service proofs: the slot wheel, held
// requests, disjoint partitions, the RMW grant history and the slot owner
// decode. Included inside a wrapper that instances mlg_memory as u_memory.

  // Wheel from reset; the table owns slots from the second wheel on
  logic [4:0] wheel;
  logic table_live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wheel <= 5'd0;
      table_live <= 1'b0;
    end else begin
      wheel <= wheel + 5'd1;
      if (wheel == 5'd31) table_live <= 1'b1;
    end
  end

  logic read_cycle;
  logic [3:0] owner;
  assign read_cycle = !wheel[0];
  assign owner = table_live ? SLOT_TABLE[4*wheel[4:1]+:4] : 4'hF;

  // Requests at bank 0 are held with their fields until ready
  logic [NUM_CHANNELS-1:0] valid;
  logic [NUM_CHANNELS-1:0] ready;
  logic [NUM_CHANNELS-1:0] rmw;
  logic [ROW_W-1:0] row[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] clr_valid;
  logic [NUM_CHANNELS-1:0] clr_ready;
  logic [ROW_W-1:0] clr_row[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port
    localparam int PORT = c * NUM_BANKS;
    assign valid[c] = ch_req_valid[PORT];
    assign ready[c] = ch_req_ready[PORT];
    assign rmw[c] = ch_req_rmw[PORT];
    assign row[c] = ch_req_row[PORT*ROW_W+:ROW_W];
    assign clr_valid[c] = clr_req_valid[PORT];
    assign clr_ready[c] = clr_req_ready[PORT];
    assign clr_row[c] = clr_req_row[PORT*ROW_W+:ROW_W];
  end

  logic [NUM_CHANNELS-1:0] wait_q;
  logic [NUM_CHANNELS-1:0] clr_wait_q;
  logic [NUM_CHANNELS-1:0] rmw_q;
  logic [ROW_W-1:0] row_q[NUM_CHANNELS];
  logic [ROW_W-1:0] clr_row_q[NUM_CHANNELS];
  logic scr_wait_q;
  logic scr_clear_q;
  logic [ROW_W-1:0] scr_row_q;
  logic hst_wait_q;
  logic hst_write_q;
  logic [ROW_W-1:0] hst_row_q;

  always_ff @(posedge clk) begin
    wait_q <= rst_n ? valid & ~ready : '0;
    clr_wait_q <= rst_n ? clr_valid & ~clr_ready : '0;
    rmw_q <= rmw;
    row_q <= row;
    clr_row_q <= clr_row;
    scr_wait_q <= rst_n && scr_req_valid[0] && !scr_req_ready[0];
    scr_clear_q <= scr_req_clear[0];
    scr_row_q <= scr_req_row[0+:ROW_W];
    hst_wait_q <= rst_n && hst_req_valid[0] && !hst_req_ready[0];
    hst_write_q <= hst_req_write[0];
    hst_row_q <= hst_req_row[0+:ROW_W];
  end

  always_comb begin
    if (!fv_first) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (wait_q[c]) assume (valid[c] && rmw[c] == rmw_q[c] && row[c] == row_q[c]);
        if (clr_wait_q[c]) assume (clr_valid[c] && clr_row[c] == clr_row_q[c]);
      end
      if (scr_wait_q) begin
        assume (scr_req_valid[0] && scr_req_clear[0] == scr_clear_q && scr_req_row[0+:ROW_W] == scr_row_q);
      end
      if (hst_wait_q) begin
        assume (hst_req_valid[0] && hst_req_write[0] == hst_write_q && hst_req_row[0+:ROW_W] == hst_row_q);
      end
    end
  end

  // Disjoint partitions, and no channel request before the table is live
  localparam int CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (NUM_CHANNELS > 1) begin
        assume (row[c][ROW_W-1-:CHANNEL_BITS] == c[CHANNEL_BITS-1:0]);
        assume (clr_row[c][ROW_W-1-:CHANNEL_BITS] == c[CHANNEL_BITS-1:0]);
      end
      if (!table_live) assume (!valid[c]);
    end
  end

  // Interlock table: RMWs granted in the read cycles of the two slots before
  logic rmw_grant;
  logic [ROW_W-1:0] rmw_row;
  logic [3:0] rmw_grant_q;
  logic [ROW_W-1:0] rmw_row_q[4];
  always_comb begin
    rmw_grant = 1'b0;
    rmw_row   = scr_req_row[0+:ROW_W];
    if (scr_req_ready[0] && !scr_req_clear[0]) rmw_grant = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ready[c] && rmw[c]) begin
        rmw_grant = 1'b1;
        rmw_row   = row[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_grant_q <= '0;
    end else begin
      rmw_grant_q  <= {rmw_grant_q[2:0], rmw_grant};
      rmw_row_q[0] <= rmw_row;
      for (int s = 1; s < 4; s++) rmw_row_q[s] <= rmw_row_q[s-1];
    end
  end

  // Induction helpers: the memory's wheel, table and owners follow ours,
  // and the arbiter's interlock records are the RMW grants we saw
  localparam logic [63:0] NO_TABLE = '1;
  logic [3:0] next_slot;
  logic [3:0] decoded;
  logic [NUM_CHANNELS-1:0] owner_ch;
  assign next_slot = wheel[4:1] + wheel[0];
  assign decoded   = (table_live || wheel == 5'd31) ? SLOT_TABLE[4*next_slot+:4] : 4'hF;
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_owner
    assign owner_ch[c] = decoded == c;
  end
