// Unit test of mlg_ram_2p against a reference array
module tb;

  localparam DEPTH = 512;
  localparam WIDTH = 39;
  localparam ADDR_W = 9;
  localparam NUM_OPS = 20000;
  localparam NUM_UPSETS = 50;
  localparam WATCHDOG_CYCLES = 100000;

  reg clk = 1'b0;
  reg ram_wr_en = 1'b0;
  reg [ADDR_W-1:0] ram_wr_addr = '0;
  reg [WIDTH-1:0] ram_wr_data = '0;
  reg ram_rd_en = 1'b0;
  reg [ADDR_W-1:0] ram_rd_addr = '0;
  wire [WIDTH-1:0] ram_rd_data;

  reg [WIDTH-1:0] ref_mem[DEPTH];
  reg [WIDTH-1:0] held;
  int errors = 0;
  int reads = 0;
  int both = 0;
  int cycles = 0;

  always #5 clk = ~clk;

  mlg_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  function automatic [WIDTH-1:0] random_word();
    return {$urandom, $urandom} & {WIDTH{1'b1}};
  endfunction

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $display("tb_ram_2p: %0t %s", $time, reason);
  endtask

  // One cycle: drive after the falling edge, check after the next one
  task automatic cycle(input bit wr, input [ADDR_W-1:0] waddr, input [WIDTH-1:0] wdata,
                       input bit rd, input [ADDR_W-1:0] raddr);
    ram_wr_en   = wr;
    ram_wr_addr = waddr;
    ram_wr_data = wdata;
    ram_rd_en   = rd;
    ram_rd_addr = raddr;
    #1;
    if (ram_rd_data !== held)
      fail($sformatf("read data changed before the read edge: %h, held %h", ram_rd_data, held));
    @(posedge clk);
    if (rd) begin
      held = ref_mem[raddr];
      reads++;
    end
    if (wr) ref_mem[waddr] = wdata;
    @(negedge clk);
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;
    if (ram_rd_data !== held)
      fail($sformatf("read %0b addr %0d: data %h, expected %h", rd, raddr, ram_rd_data, held));
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_ram_2p: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  initial begin
    int waddr;
    int raddr;
    int bit_index;
    @(negedge clk);

    // Fill every word, then read one back so the read data is known
    for (waddr = 0; waddr < DEPTH; waddr++) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = waddr[ADDR_W-1:0];
      ram_wr_data = random_word();
      @(posedge clk);
      ref_mem[waddr] = ram_wr_data;
      @(negedge clk);
    end
    ram_wr_en   = 1'b0;
    ram_rd_en   = 1'b1;
    ram_rd_addr = '0;
    @(posedge clk);
    held = ref_mem[0];
    @(negedge clk);
    ram_rd_en = 1'b0;
    if (ram_rd_data !== held) fail("first read");

    // Random mix of writes and reads on both ports, never one address twice
    repeat (NUM_OPS) begin
      bit wr;
      bit rd;
      wr = $urandom_range(0, 1);
      rd = $urandom_range(0, 1);
      waddr = $urandom_range(0, DEPTH - 1);
      raddr = $urandom_range(0, DEPTH - 1);
      if (raddr == waddr) raddr = (raddr + 1) % DEPTH;
      if (wr && rd) both++;
      cycle(wr, waddr[ADDR_W-1:0], random_word(), rd, raddr[ADDR_W-1:0]);
    end

    // Read in the cycle right after a write to the same word
    repeat (200) begin
      reg [WIDTH-1:0] data;
      waddr = $urandom_range(0, DEPTH - 1);
      data  = random_word();
      cycle(1'b1, waddr[ADDR_W-1:0], data, 1'b0, '0);
      cycle(1'b0, '0, '0, 1'b1, waddr[ADDR_W-1:0]);
      if (held !== data) fail("reference lost a write");
    end

    // Upsets through the array, as the harness makes them
    repeat (NUM_UPSETS) begin
      raddr = $urandom_range(0, DEPTH - 1);
      bit_index = $urandom_range(0, WIDTH - 1);
      u_ram.mem[raddr][bit_index] = ~u_ram.mem[raddr][bit_index];
      ref_mem[raddr][bit_index] = ~ref_mem[raddr][bit_index];
      cycle(1'b0, '0, '0, 1'b1, raddr[ADDR_W-1:0]);
    end

    if (reads < NUM_OPS / 3) fail($sformatf("only %0d reads ran", reads));
    if (both < NUM_OPS / 5) fail($sformatf("only %0d cycles used both ports", both));
    if (errors == 0) begin
      $display("PASS tb_ram_2p");
      $finish;
    end else begin
      $display("FAIL tb_ram_2p: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
