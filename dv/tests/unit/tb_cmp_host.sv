// Unit test of the compressor's register block against a register model
module tb;

  localparam COD_FIX_W = 2;
  localparam NUM_COUNTERS = 19;
  localparam CNT_TILES = 0;
  localparam CNT_PACKETS = 1;
  localparam CNT_WORDS = 2;
  localparam CNT_CORRECTED = 3;
  localparam CNT_UNCORRECTABLE = 4;
  localparam CNT_POISONED = 5;
  localparam CNT_PARITY = 6;
  localparam CNT_TMR_FIXES = 7;
  localparam CNT_OVERRUNS = 8;
  localparam CNT_HOLDOFFS = 9;
  localparam CNT_DROP0 = 10;
  localparam WATCHDOG_CYCLES = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg [11:0] apb_paddr = '0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [31:0] apb_pwdata = '0;
  reg [3:0] apb_pstrb = '0;
  reg [2:0] apb_pprot = '0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  reg ing_tile_accepted = 1'b0;
  reg [8:0] ing_drop_event = '0;
  reg ing_busy = 1'b0;
  reg cod_parity_event = 1'b0;
  reg [COD_FIX_W-1:0] cod_tmr_fix = '0;
  reg cod_busy = 1'b0;
  reg pck_overrun_event = 1'b0;
  reg pck_busy = 1'b0;
  reg pkt_word_sent = 1'b0;
  reg pkt_packet_sent = 1'b0;
  reg pkt_corrected_event = 1'b0;
  reg pkt_uncorrectable_event = 1'b0;
  reg pkt_poisoned_event = 1'b0;
  reg pkt_parity_event = 1'b0;
  reg [15:0] pkt_tmr_fix = '0;
  reg pkt_busy = 1'b0;
  reg [55:0] pkt_seq_count = '0;
  reg pkt_tvalid = 1'b0;
  reg pkt_tready = 1'b0;
  reg wrp_force = 1'b0;
  wire cfg_enable;
  wire [3:0] cfg_channel_mask;
  wire [43:0] cfg_apid;
  wire irq_error;
  wire irq_event;

  always #5 clk = ~clk;

  mlg_cmp_host #(
      .COD_FIX_W(COD_FIX_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_paddr              (apb_paddr),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .ing_tile_accepted      (ing_tile_accepted),
      .ing_drop_event         (ing_drop_event),
      .ing_busy               (ing_busy),
      .cod_parity_event       (cod_parity_event),
      .cod_tmr_fix            (cod_tmr_fix),
      .cod_busy               (cod_busy),
      .pck_overrun_event      (pck_overrun_event),
      .pck_busy               (pck_busy),
      .pkt_word_sent          (pkt_word_sent),
      .pkt_packet_sent        (pkt_packet_sent),
      .pkt_corrected_event    (pkt_corrected_event),
      .pkt_uncorrectable_event(pkt_uncorrectable_event),
      .pkt_poisoned_event     (pkt_poisoned_event),
      .pkt_parity_event       (pkt_parity_event),
      .pkt_tmr_fix            (pkt_tmr_fix),
      .pkt_busy               (pkt_busy),
      .pkt_seq_count          (pkt_seq_count),
      .pkt_tvalid             (pkt_tvalid),
      .pkt_tready             (pkt_tready),
      .wrp_force              (wrp_force),
      .cfg_enable             (cfg_enable),
      .cfg_channel_mask       (cfg_channel_mask),
      .cfg_apid               (cfg_apid),
      .irq_error              (irq_error),
      .irq_event              (irq_event)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_cmp_host: cycle %0d: %s", cycle, reason);
  endtask

  // Register model
  reg [31:0] m_counter[NUM_COUNTERS];
  reg m_enable;
  reg [3:0] m_mask;
  reg [10:0] m_apid[4];
  reg [23:0] m_limit;
  reg [6:0] m_err_status;
  reg [6:0] m_err_enable;
  reg [1:0] m_evt_status;
  reg [1:0] m_evt_enable;
  reg [23:0] m_holdoff;
  int tmr_set_cycle = -1;
  int holdoff_events = 0;

  task automatic model_reset();
    for (int counter = 0; counter < NUM_COUNTERS; counter++) m_counter[counter] = '0;
    m_enable = 1'b0;
    m_mask   = 4'hF;
    for (int channel = 0; channel < 4; channel++) m_apid[channel] = 11'h7E0 + 11'(channel);
    m_limit = '0;
    m_err_status = '0;
    m_err_enable = '0;
    m_evt_status = '0;
    m_evt_enable = '0;
    m_holdoff = '0;
  endtask

  function automatic void count(input int counter, input int amount);
    longint sum;
    sum = longint'(m_counter[counter]) + amount;
    m_counter[counter] = sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic [31:0] model_read(input [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    case (addr)
      12'h000: return 32'h4D4C_4743;
      12'h004: return {31'b0, m_enable};
      12'h008: return {28'b0, m_mask};
      12'h00C: return {30'b0, !(ing_busy || cod_busy || pck_busy || pkt_busy), m_enable};
      12'h010, 12'h014, 12'h018, 12'h01C: return {21'b0, m_apid[addr[3:2]]};
      12'h020: return {8'b0, m_limit};
      12'h030: return {25'b0, m_err_status};
      12'h034: return {25'b0, m_err_enable};
      12'h038: return {30'b0, m_evt_status};
      12'h03C: return {30'b0, m_evt_enable};
      12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC: return {18'b0, pkt_seq_count[addr[3:2]*14+:14]};
      default: begin
        if (addr >= 12'h040 && addr <= 12'h064) return m_counter[(addr-12'h040)/4];
        if (addr >= 12'h080 && addr <= 12'h0A0) return m_counter[CNT_DROP0+(addr-12'h080)/4];
        return 0;
      end
    endcase
  endfunction

  // Model at every edge, from the values before it
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (apb_pready || irq_error || irq_event) fail("outputs not low in reset");
    end else begin
      reg [6:0] err_set;
      reg [1:0] evt_set;
      reg write_now;
      int fixes;
      cycle++;

      // Interrupts follow the status and enables in the same cycle
      if (irq_error !== |(m_err_status & m_err_enable))
        fail($sformatf("irq_error %0b, status %b enable %b", irq_error, m_err_status, m_err_enable
             ));
      if (irq_event !== |(m_evt_status & m_evt_enable))
        fail($sformatf("irq_event %0b, status %b enable %b", irq_event, m_evt_status, m_evt_enable
             ));
      if (apb_pslverr !== 1'b0) fail("PSLVERR high");
      if (cfg_enable !== m_enable || cfg_channel_mask !== m_mask ||
          cfg_apid !== {m_apid[3], m_apid[2], m_apid[1], m_apid[0]})
        fail("configuration outputs differ from the registers");

      // Events
      fixes = $countones(pkt_tmr_fix) + $countones(cod_tmr_fix);
      err_set = '0;
      err_set[0] = |ing_drop_event[7:0];
      err_set[1] = pkt_corrected_event;
      err_set[2] = pkt_uncorrectable_event;
      err_set[3] = cod_parity_event || pkt_parity_event;
      err_set[4] = fixes != 0 || cycle == tmr_set_cycle;
      err_set[5] = pkt_poisoned_event;
      err_set[6] = pck_overrun_event;
      evt_set = {pkt_packet_sent, 1'b0};
      count(CNT_TILES, ing_tile_accepted);
      count(CNT_PACKETS, pkt_packet_sent);
      count(CNT_WORDS, pkt_word_sent);
      count(CNT_CORRECTED, pkt_corrected_event);
      count(CNT_UNCORRECTABLE, pkt_uncorrectable_event);
      count(CNT_POISONED, pkt_poisoned_event);
      count(CNT_PARITY, cod_parity_event + pkt_parity_event);
      count(CNT_TMR_FIXES, fixes);
      count(CNT_OVERRUNS, pck_overrun_event);
      for (int kind = 0; kind < 9; kind++) count(CNT_DROP0 + kind, ing_drop_event[kind]);

      // Hold-off count
      if (!wrp_force) begin
        if (!pkt_tvalid || pkt_tready) begin
          m_holdoff = '0;
        end else if (!(m_limit != 0 && m_holdoff == m_limit) && m_holdoff != 24'hFF_FFFF) begin
          m_holdoff++;
          if (m_limit != 0 && m_holdoff == m_limit) begin
            evt_set[0] = 1'b1;
            count(CNT_HOLDOFFS, 1);
            holdoff_events++;
          end
        end
      end

      // Writes completing at this edge; a new cause wins over its clear
      write_now = apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr[1:0] == 2'b00;
      m_err_status = m_err_status & ~((write_now && apb_paddr == 12'h030) ? apb_pwdata[6:0] : 7'b0);
      m_evt_status = m_evt_status & ~((write_now && apb_paddr == 12'h038) ? apb_pwdata[1:0] : 2'b0);
      m_err_status |= err_set;
      m_evt_status |= evt_set;
      if (write_now) begin
        case (apb_paddr)
          12'h004: m_enable = apb_pwdata[0];
          12'h008: m_mask = apb_pwdata[3:0];
          12'h010, 12'h014, 12'h018, 12'h01C: m_apid[apb_paddr[3:2]] = apb_pwdata[10:0];
          12'h020: m_limit = apb_pwdata[23:0];
          12'h034: m_err_enable = apb_pwdata[6:0];
          12'h03C: m_evt_enable = apb_pwdata[1:0];
          default: ;
        endcase
      end
    end
  end

  // APB access with its timing checked; returns the read data
  task automatic apb(input bit write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata);
    reg [31:0] expected;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = 4'($urandom);
    apb_pprot = 3'($urandom);
    expected = model_read(addr);
    #1;
    if (apb_pready !== 1'b0) fail("PREADY high in the setup phase");
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (apb_pready !== 1'b1) fail($sformatf("PREADY low in the first access cycle at %h", addr));
    rdata = apb_prdata;
    if (!write && rdata !== expected)
      fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(input [11:0] addr);
    reg [31:0] unused;
    apb(1'b0, addr, '0, unused);
  endtask

  task automatic quiet(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Every register of the map, and some unused and unaligned addresses
  task automatic read_all();
    for (int addr = 0; addr <= 12'h0D0; addr += 4) read_reg(12'(addr));
    read_reg(12'h005);
    read_reg(12'h032);
    read_reg(12'h800);
    read_reg(12'hFFC);
  endtask

  // Random event pulses for one cycle
  task automatic random_events();
    ing_tile_accepted = $urandom_range(0, 3) == 0;
    ing_drop_event = 9'($urandom) & 9'($urandom) & 9'($urandom);
    cod_parity_event = $urandom_range(0, 5) == 0;
    pkt_parity_event = $urandom_range(0, 5) == 0;
    pck_overrun_event = $urandom_range(0, 7) == 0;
    pkt_word_sent = $urandom_range(0, 1);
    pkt_packet_sent = $urandom_range(0, 5) == 0;
    pkt_corrected_event = $urandom_range(0, 5) == 0;
    pkt_uncorrectable_event = $urandom_range(0, 7) == 0;
    pkt_poisoned_event = $urandom_range(0, 7) == 0;
    pkt_tmr_fix = $urandom_range(0, 3) == 0 ? 16'($urandom) : 16'h0;
    cod_tmr_fix = 2'($urandom);
    @(negedge clk);
    ing_tile_accepted = 1'b0;
    ing_drop_event = '0;
    cod_parity_event = 1'b0;
    pkt_parity_event = 1'b0;
    pck_overrun_event = 1'b0;
    pkt_word_sent = 1'b0;
    pkt_packet_sent = 1'b0;
    pkt_corrected_event = 1'b0;
    pkt_uncorrectable_event = 1'b0;
    pkt_poisoned_event = 1'b0;
    pkt_tmr_fix = '0;
    cod_tmr_fix = '0;
  endtask

  `define FLIP_COPY(path) \
  case (copy) \
    0: path.u_copy0.copy_q_r[bit_index % $bits(path.u_copy0.copy_q_r)] = \
        ~path.u_copy0.copy_q_r[bit_index % $bits(path.u_copy0.copy_q_r)]; \
    1: path.u_copy1.copy_q_r[bit_index % $bits(path.u_copy1.copy_q_r)] = \
        ~path.u_copy1.copy_q_r[bit_index % $bits(path.u_copy1.copy_q_r)]; \
    default: path.u_copy2.copy_q_r[bit_index % $bits(path.u_copy2.copy_q_r)] = \
        ~path.u_copy2.copy_q_r[bit_index % $bits(path.u_copy2.copy_q_r)]; \
  endcase

  // One copy of one configuration register, between edges
  task automatic upset_tmr();
    int register;
    int copy;
    int bit_index;
    register = $urandom_range(0, 8);
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 31);
    case (register)
      0: `FLIP_COPY(u_dut.u_ctrl)
      1: `FLIP_COPY(u_dut.u_channel_mask)
      2: `FLIP_COPY(u_dut.g_apid[0].u_apid)
      3: `FLIP_COPY(u_dut.g_apid[1].u_apid)
      4: `FLIP_COPY(u_dut.g_apid[2].u_apid)
      5: `FLIP_COPY(u_dut.g_apid[3].u_apid)
      6: `FLIP_COPY(u_dut.u_holdoff_limit)
      7: `FLIP_COPY(u_dut.u_err_enable)
      default: `FLIP_COPY(u_dut.u_evt_enable)
    endcase
    // The copy disagrees until the next edge, its fix pulse follows, and the
    // cause is set at the edge after that
    count(CNT_TMR_FIXES, 1);
    tmr_set_cycle = cycle + 2;
  endtask

  // Every counter set through the array, as a test shortcut to the limit
  task automatic set_counters(input [31:0] value);
    u_dut.u_counters.g_counter[0].cnt_r  = value;
    u_dut.u_counters.g_counter[1].cnt_r  = value;
    u_dut.u_counters.g_counter[2].cnt_r  = value;
    u_dut.u_counters.g_counter[3].cnt_r  = value;
    u_dut.u_counters.g_counter[4].cnt_r  = value;
    u_dut.u_counters.g_counter[5].cnt_r  = value;
    u_dut.u_counters.g_counter[6].cnt_r  = value;
    u_dut.u_counters.g_counter[7].cnt_r  = value;
    u_dut.u_counters.g_counter[8].cnt_r  = value;
    u_dut.u_counters.g_counter[9].cnt_r  = value;
    u_dut.u_counters.g_counter[10].cnt_r = value;
    u_dut.u_counters.g_counter[11].cnt_r = value;
    u_dut.u_counters.g_counter[12].cnt_r = value;
    u_dut.u_counters.g_counter[13].cnt_r = value;
    u_dut.u_counters.g_counter[14].cnt_r = value;
    u_dut.u_counters.g_counter[15].cnt_r = value;
    u_dut.u_counters.g_counter[16].cnt_r = value;
    u_dut.u_counters.g_counter[17].cnt_r = value;
    u_dut.u_counters.g_counter[18].cnt_r = value;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) m_counter[counter] = value;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cmp_host: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    reg [31:0] data;
    int stall;

    // An access held across the reset release is taken up at the first edge
    // out of reset and completes at the next one
    apb_psel  = 1'b1;
    apb_paddr = 12'h000;
    repeat (3) @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (apb_pready !== 1'b0) fail("PREADY before the first edge out of reset");
    @(negedge clk);
    if (apb_pready !== 1'b1) fail("held access not completed at the second edge out of reset");
    if (apb_prdata !== 32'h4D4C_4743) fail($sformatf("held access read %h", apb_prdata));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    quiet(2);

    // Reset values, unused and unaligned addresses
    read_all();

    // Read and write every register; writes to read-only ones are ignored
    repeat (20) begin
      for (int addr = 0; addr <= 12'h0D0; addr += 4) begin
        if (addr == 12'h030 || addr == 12'h038) continue;
        write_reg(12'(addr), $urandom);
      end
      write_reg(12'h005, $urandom);
      write_reg(12'h802, $urandom);
      read_all();
    end

    // Status inputs
    repeat (20) begin
      {ing_busy, cod_busy, pck_busy, pkt_busy} = 4'($urandom);
      pkt_seq_count = {$urandom, $urandom};
      read_reg(12'h00C);
      for (int channel = 0; channel < 4; channel++) read_reg(12'h0C0 + 12'(4 * channel));
    end
    {ing_busy, cod_busy, pck_busy, pkt_busy} = '0;

    // Events, causes and interrupts, with enables and clears in between
    repeat (400) begin
      repeat ($urandom_range(1, 6)) random_events();
      if ($urandom_range(0, 3) == 0) write_reg(12'h034, $urandom);
      if ($urandom_range(0, 3) == 0) write_reg(12'h03C, $urandom);
      if ($urandom_range(0, 2) == 0) write_reg(12'h030, $urandom);
      if ($urandom_range(0, 2) == 0) write_reg(12'h038, $urandom);
      quiet(4);
      read_reg(12'h030);
      read_reg(12'h038);
      read_reg(12'(12'h040 + 4 * $urandom_range(0, 9)));
      read_reg(12'(12'h080 + 4 * $urandom_range(0, 8)));
    end
    read_all();

    // A clear in the cycle of a new event leaves the cause set
    write_reg(12'h034, 32'h7F);
    pkt_corrected_event = 1'b1;
    quiet(1);
    pkt_corrected_event = 1'b0;
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h030;
    apb_pwdata = 32'h7F;
    @(negedge clk);
    apb_penable = 1'b1;
    pkt_corrected_event = 1'b1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    pkt_corrected_event = 1'b0;
    if (irq_error !== 1'b1) fail("a cleared cause dropped an event of the same cycle");
    quiet(4);
    read_reg(12'h030);
    write_reg(12'h030, 32'h7F);
    write_reg(12'h038, 32'h3);

    // Counters follow their events within four cycles
    pkt_poisoned_event = 1'b1;
    @(negedge clk);
    pkt_poisoned_event = 1'b0;
    quiet(3);
    read_reg(12'h054);

    // Hold-off: one event per hold-off, none while W_SAFE forces the handshakes
    write_reg(12'h03C, 32'h3);
    write_reg(12'h020, 32'd50);
    pkt_tvalid = 1'b1;
    pkt_tready = 1'b0;
    quiet(120);
    pkt_tready = 1'b1;
    quiet(1);
    pkt_tready = 1'b0;
    quiet(49);
    pkt_tvalid = 1'b0;
    quiet(1);
    pkt_tvalid = 1'b1;
    quiet(30);
    wrp_force = 1'b1;
    quiet(200);
    wrp_force = 1'b0;
    quiet(30);
    pkt_tvalid = 1'b0;
    quiet(4);
    read_reg(12'h064);
    read_reg(12'h038);
    if (holdoff_events != 2)
      fail($sformatf("%0d hold-off events in the directed run, expected 2", holdoff_events));

    // W_SAFE held past the limit from the start of a stall
    write_reg(12'h038, 32'h3);
    pkt_tvalid = 1'b1;
    wrp_force  = 1'b1;
    quiet(300);
    pkt_tvalid = 1'b0;
    quiet(2);
    wrp_force = 1'b0;
    quiet(4);
    read_reg(12'h064);
    read_reg(12'h038);

    // Random stalls and forcing against the model
    for (int round = 0; round < 200; round++) begin
      if (round % 50 == 0) write_reg(12'h020, round == 150 ? 0 : $urandom_range(1, 25));
      stall = $urandom_range(1, 60);
      repeat (stall) begin
        pkt_tvalid = $urandom_range(0, 9) != 0;
        pkt_tready = $urandom_range(0, 29) == 0;
        wrp_force  = $urandom_range(0, 19) == 0;
        @(negedge clk);
      end
      pkt_tvalid = 1'b0;
      wrp_force  = 1'b0;
      quiet(4);
      read_reg(12'h064);
      read_reg(12'h038);
    end
    if (holdoff_events < 20) fail($sformatf("only %0d hold-off events", holdoff_events));

    // One copy of a configuration register flipped
    write_reg(12'h034, 32'h10);
    repeat (100) begin
      quiet($urandom_range(3, 10));
      upset_tmr();
      quiet(5);
      read_reg(12'h05C);
      read_reg(12'h030);
      if ($urandom_range(0, 1)) write_reg(12'h030, 32'h10);
    end
    read_all();

    // Saturation at 0xFFFFFFFF
    set_counters(32'hFFFF_FFFE);
    repeat (100) random_events();
    for (int counter = 0; counter < 10; counter++) begin
      if (m_counter[counter] != 32'hFFFF_FFFF && counter != CNT_HOLDOFFS)
        fail($sformatf("counter %0d not driven to saturation by the test", counter));
    end
    quiet(4);
    read_all();

    if (errors == 0) begin
      $display("PASS tb_cmp_host");
      $finish;
    end else begin
      $display("FAIL tb_cmp_host: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
