// Unit test of the router's register block against a register model, in the
// default build and in the small build

module rtr_host_bench #(
    parameter IN = 4,
    parameter OUT = 2,
    parameter AW = 9,
    parameter string NAME = "default"
) (
    output int errors,
    output bit done
);

  localparam IN_COUNTERS = 12;
  localparam OUT_COUNTERS = 5;
  localparam DROP_KINDS = 10;
  localparam ROUTES = 16;
  localparam WATCHDOG_CYCLES = 400000;
  localparam MAX_WORDS_LIMIT = 256;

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

  reg [IN-1:0] que_empty = '1;
  reg [OUT-1:0] out_closed = '1;
  reg [IN-1:0] ing_count_packet = '0;
  reg [IN*9-1:0] ing_count_words = '0;
  reg [IN*DROP_KINDS-1:0] ing_drop = '0;
  reg [IN*OUT-1:0] que_flushed = '0;
  reg [IN*OUT-1:0] que_flushed_write = '0;
  reg [IN*2-1:0] que_uncorrectable = '0;
  reg [IN*2-1:0] wlk_corrected = '0;
  reg [OUT-1:0] out_count_packet = '0;
  reg [OUT-1:0] out_count_word = '0;
  reg [OUT-1:0] out_count_poisoned = '0;
  reg [OUT-1:0] out_count_flush = '0;
  reg [OUT*2-1:0] out_count_flushed = '0;
  reg [IN*8-1:0] ing_tmr_fixes = '0;
  reg [IN*8-1:0] que_tmr_fixes = '0;
  reg [OUT*8-1:0] sch_tmr_fixes = '0;
  reg [OUT*8-1:0] out_tmr_fixes = '0;
  reg core_tmr_fix = 1'b0;

  wire [IN-1:0] cfg_in_enable;
  wire [OUT-1:0] cfg_out_enable;
  wire [IN*9-1:0] cfg_max_words;
  wire [OUT*24-1:0] cfg_holdoff;
  wire [IN*2-1:0] cfg_default_route;
  wire [OUT*IN*12-1:0] cfg_quantum;
  wire [ROUTES-1:0] cfg_route_valid;
  wire [ROUTES*11-1:0] cfg_route_apid;
  wire [ROUTES*11-1:0] cfg_route_mask;
  wire [ROUTES*4-1:0] cfg_route_inputs;
  wire [ROUTES*2-1:0] cfg_route_dest;
  wire irq_error;
  wire irq_event;

  always #5 clk = ~clk;

  mlg_rtr_host #(
      .RTR_INPUTS     (IN),
      .RTR_OUTPUTS    (OUT),
      .RTR_RING_ADDR_W(AW)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .que_empty         (que_empty),
      .out_closed        (out_closed),
      .ing_count_packet  (ing_count_packet),
      .ing_count_words   (ing_count_words),
      .ing_drop          (ing_drop),
      .que_flushed       (que_flushed),
      .que_flushed_write (que_flushed_write),
      .que_uncorrectable (que_uncorrectable),
      .wlk_corrected     (wlk_corrected),
      .out_count_packet  (out_count_packet),
      .out_count_word    (out_count_word),
      .out_count_poisoned(out_count_poisoned),
      .out_count_flush   (out_count_flush),
      .out_count_flushed (out_count_flushed),
      .ing_tmr_fixes     (ing_tmr_fixes),
      .que_tmr_fixes     (que_tmr_fixes),
      .sch_tmr_fixes     (sch_tmr_fixes),
      .out_tmr_fixes     (out_tmr_fixes),
      .core_tmr_fix      (core_tmr_fix),
      .cfg_in_enable     (cfg_in_enable),
      .cfg_out_enable    (cfg_out_enable),
      .cfg_max_words     (cfg_max_words),
      .cfg_holdoff       (cfg_holdoff),
      .cfg_default_route (cfg_default_route),
      .cfg_quantum       (cfg_quantum),
      .cfg_route_valid   (cfg_route_valid),
      .cfg_route_apid    (cfg_route_apid),
      .cfg_route_mask    (cfg_route_mask),
      .cfg_route_inputs  (cfg_route_inputs),
      .cfg_route_dest    (cfg_route_dest),
      .irq_error         (irq_error),
      .irq_event         (irq_event)
  );

  int cycle = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 20) $display("tb_rtr_host %s: cycle %0d: %s", NAME, cycle, reason);
  endtask

  // Register model
  reg [3:0] m_in_enable;
  reg [1:0] m_out_enable;
  reg [8:0] m_max_words[4];
  reg [23:0] m_holdoff[2];
  reg [7:0] m_default_route;
  reg [5:0] m_err_status;
  reg [5:0] m_err_enable;
  reg [1:0] m_evt_status;
  reg [1:0] m_evt_enable;
  reg [11:0] m_quantum[4][2];
  reg m_route_valid[ROUTES];
  reg [10:0] m_route_apid[ROUTES];
  reg [10:0] m_route_mask[ROUTES];
  reg [3:0] m_route_inputs[ROUTES];
  reg [1:0] m_route_dest[ROUTES];
  reg [31:0] m_in_counter[4][IN_COUNTERS];
  reg [31:0] m_out_counter[2][OUT_COUNTERS];
  reg [31:0] m_corrected;
  reg [31:0] m_uncorrectable;
  reg [31:0] m_tmr_fixes;

  // Counters take their increments two edges after the event cycle ends
  longint p_in[4][IN_COUNTERS];
  longint p_out[2][OUT_COUNTERS];
  longint p_corrected;
  longint p_uncorrectable;
  longint p_tmr;

  // A refusal is decided in the setup phase, the write lands after the access
  bit m_refuse;
  bit m_write_pending;
  int tmr_event_cycle = -1;
  int refused_writes = 0;
  int accepted_limit_writes = 0;

  localparam [3:0] IN_MASK = 4'((1 << IN) - 1);
  localparam [1:0] OUT_MASK = 2'((1 << OUT) - 1);

  task automatic model_reset();
    m_in_enable  = '0;
    m_out_enable = '0;
    for (int i = 0; i < 4; i++) m_max_words[i] = (i < IN) ? 9'(MAX_WORDS_LIMIT) : 9'd0;
    for (int o = 0; o < 2; o++) m_holdoff[o] = '0;
    m_default_route = '0;
    m_err_status = '0;
    m_err_enable = '0;
    m_evt_status = '0;
    m_evt_enable = '0;
    for (int i = 0; i < 4; i++)
      for (int o = 0; o < 2; o++) m_quantum[i][o] = (i < IN && o < OUT) ? 12'd256 : 12'd0;
    for (int n = 0; n < ROUTES; n++) begin
      m_route_valid[n]  = 1'b0;
      m_route_apid[n]   = '0;
      m_route_mask[n]   = '0;
      m_route_inputs[n] = '0;
      m_route_dest[n]   = '0;
    end
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < IN_COUNTERS; k++) begin
        m_in_counter[i][k] = '0;
        p_in[i][k] = 0;
      end
    for (int o = 0; o < 2; o++)
      for (int k = 0; k < OUT_COUNTERS; k++) begin
        m_out_counter[o][k] = '0;
        p_out[o][k] = 0;
      end
    m_corrected = '0;
    m_uncorrectable = '0;
    m_tmr_fixes = '0;
    p_corrected = 0;
    p_uncorrectable = 0;
    p_tmr = 0;
    m_refuse = 1'b0;
    m_write_pending = 1'b0;
  endtask

  function automatic [31:0] saturate(input [31:0] value, input longint amount);
    longint sum;
    sum = longint'(value) + amount;
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic [31:0] model_read(input [11:0] addr);
    reg [31:0] word;
    word = '0;
    if (addr[1:0] != 2'b00) return 0;
    if (addr == 12'h000) return 32'h4D4C_4752;
    if (addr == 12'h004) return {28'b0, m_in_enable};
    if (addr == 12'h008) return {30'b0, m_out_enable};
    if (addr == 12'h00C) begin
      word[IN-1:0] = que_empty;
      word[8+:OUT] = out_closed;
      return word;
    end
    if (addr >= 12'h010 && addr <= 12'h01C) return {23'b0, m_max_words[addr[3:2]]};
    if (addr == 12'h020 || addr == 12'h024) return {8'b0, m_holdoff[addr[2]]};
    if (addr == 12'h028) return {24'b0, m_default_route};
    if (addr == 12'h02C) return {20'b0, 4'(AW), 2'b0, 2'(OUT), 1'b0, 3'(IN)};
    if (addr == 12'h030) return {26'b0, m_err_status};
    if (addr == 12'h034) return {26'b0, m_err_enable};
    if (addr == 12'h038) return {30'b0, m_evt_status};
    if (addr == 12'h03C) return {30'b0, m_evt_enable};
    if (addr >= 12'h040 && addr <= 12'h05C) return {20'b0, m_quantum[addr[4:3]][addr[2]]};
    if (addr == 12'h060) return m_corrected;
    if (addr == 12'h064) return m_uncorrectable;
    if (addr == 12'h068) return m_tmr_fixes;
    if (addr >= 12'h100 && addr <= 12'h17C) begin
      if (!addr[2])
        return {
          m_route_valid[addr[6:3]], 4'b0, m_route_mask[addr[6:3]], 5'b0, m_route_apid[addr[6:3]]
        };
      return {22'b0, m_route_dest[addr[6:3]], 4'b0, m_route_inputs[addr[6:3]]};
    end
    if (addr >= 12'h200 && addr <= 12'h2FC) begin
      if (addr[7:6] < IN && addr[5:2] < IN_COUNTERS) return m_in_counter[addr[7:6]][addr[5:2]];
      return 0;
    end
    if (addr >= 12'h300 && addr <= 12'h3FC) begin
      if (addr[7:5] < OUT && addr[4:2] < OUT_COUNTERS) return m_out_counter[addr[5]][addr[4:2]];
      return 0;
    end
    return 0;
  endfunction

  // Refusal rules of the specification, from the model before the setup edge
  function automatic bit model_refuses(input [11:0] addr, input [31:0] data);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr >= 12'h010 && addr <= 12'h01C && addr[3:2] < IN) begin
      int i = addr[3:2];
      int value = data[8:0];
      if (m_in_enable[i] || !que_empty[i]) return 1'b1;
      if (value < 2 || value > MAX_WORDS_LIMIT) return 1'b1;
      for (int o = 0; o < OUT; o++) if (value > m_quantum[i][o]) return 1'b1;
      return 1'b0;
    end
    if (addr >= 12'h040 && addr <= 12'h05C && addr[4:3] < IN && addr[2] < OUT) begin
      return data[11:0] < m_max_words[addr[4:3]];
    end
    return 1'b0;
  endfunction

  task automatic model_write(input [11:0] addr, input [31:0] data);
    if (addr[1:0] != 2'b00) return;
    case (addr)
      12'h004: m_in_enable = data[3:0] & IN_MASK;
      12'h008: m_out_enable = data[1:0] & OUT_MASK;
      12'h028: begin
        m_default_route = '0;
        for (int i = 0; i < IN; i++) m_default_route[2*i+:2] = data[2*i+:2] & OUT_MASK;
      end
      12'h034: m_err_enable = data[5:0];
      12'h03C: m_evt_enable = data[1:0] & OUT_MASK;
      default: begin
        if (addr >= 12'h010 && addr <= 12'h01C && addr[3:2] < IN)
          m_max_words[addr[3:2]] = data[8:0];
        if ((addr == 12'h020 || addr == 12'h024) && addr[2] < OUT) m_holdoff[addr[2]] = data[23:0];
        if (addr >= 12'h040 && addr <= 12'h05C && addr[4:3] < IN && addr[2] < OUT)
          m_quantum[addr[4:3]][addr[2]] = data[11:0];
        if (addr >= 12'h100 && addr <= 12'h17C) begin
          if (!addr[2]) begin
            m_route_valid[addr[6:3]] = data[31];
            m_route_mask[addr[6:3]]  = data[26:16];
            m_route_apid[addr[6:3]]  = data[10:0];
          end else begin
            m_route_inputs[addr[6:3]] = data[3:0] & IN_MASK;
            m_route_dest[addr[6:3]]   = data[9:8] & OUT_MASK;
          end
        end
      end
    endcase
  endtask

  // Configuration outputs against the model
  task automatic check_config();
    for (int i = 0; i < IN; i++) begin
      if (cfg_in_enable[i] !== m_in_enable[i]) fail($sformatf("cfg_in_enable[%0d]", i));
      if (cfg_max_words[i*9+:9] !== m_max_words[i]) fail($sformatf("cfg_max_words[%0d]", i));
      if (cfg_default_route[i*2+:2] !== m_default_route[2*i+:2])
        fail($sformatf("cfg_default_route[%0d]", i));
      for (int o = 0; o < OUT; o++) begin
        if (cfg_quantum[(o*IN+i)*12+:12] !== m_quantum[i][o])
          fail($sformatf("cfg_quantum of input %0d output %0d", i, o));
      end
    end
    for (int o = 0; o < OUT; o++) begin
      if (cfg_out_enable[o] !== m_out_enable[o]) fail($sformatf("cfg_out_enable[%0d]", o));
      if (cfg_holdoff[o*24+:24] !== m_holdoff[o]) fail($sformatf("cfg_holdoff[%0d]", o));
    end
    for (int n = 0; n < ROUTES; n++) begin
      if (cfg_route_valid[n] !== m_route_valid[n] || cfg_route_apid[n*11+:11] !== m_route_apid[n] ||
          cfg_route_mask[n*11+:11] !== m_route_mask[n] || cfg_route_inputs[n*4+:4] !== m_route_inputs[n] ||
          cfg_route_dest[n*2+:2] !== m_route_dest[n])
        fail($sformatf("route entry %0d outputs", n));
    end
  endtask

  // Model at every edge, from the values before it
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (apb_pready || apb_pslverr || irq_error || irq_event) fail("outputs not low in reset");
    end else begin
      reg [5:0] err_set;
      reg [1:0] evt_set;
      bit write_now;
      longint fixes;
      cycle++;

      if (irq_error !== |(m_err_status & m_err_enable))
        fail($sformatf("irq_error %0b, status %b enable %b", irq_error, m_err_status, m_err_enable
             ));
      if (irq_event !== |(m_evt_status & m_evt_enable))
        fail($sformatf("irq_event %0b, status %b enable %b", irq_event, m_evt_status, m_evt_enable
             ));
      check_config();

      // Counters: last edge's increments land now
      for (int i = 0; i < IN; i++)
      for (int k = 0; k < IN_COUNTERS; k++)
      m_in_counter[i][k] = saturate(m_in_counter[i][k], p_in[i][k]);
      for (int o = 0; o < OUT; o++)
      for (int k = 0; k < OUT_COUNTERS; k++)
      m_out_counter[o][k] = saturate(m_out_counter[o][k], p_out[o][k]);
      m_corrected = saturate(m_corrected, p_corrected);
      m_uncorrectable = saturate(m_uncorrectable, p_uncorrectable);
      m_tmr_fixes = saturate(m_tmr_fixes, p_tmr);

      // Events of the cycle that ends at this edge
      err_set = '0;
      evt_set = '0;
      fixes = core_tmr_fix + (cycle == tmr_event_cycle);
      for (int i = 0; i < IN; i++) begin
        p_in[i][0] = ing_count_packet[i];
        p_in[i][1] = ing_count_words[i*9+:9];
        for (int k = 0; k < DROP_KINDS; k++) p_in[i][2+k] = ing_drop[i*DROP_KINDS+k];
        if (|ing_drop[i*DROP_KINDS+:6]) err_set[0] = 1'b1;
        if (ing_drop[i*DROP_KINDS+8] || ing_drop[i*DROP_KINDS+9]) err_set[1] = 1'b1;
        fixes += ing_tmr_fixes[i*8+:8] + que_tmr_fixes[i*8+:8];
      end
      p_corrected = 0;
      p_uncorrectable = 0;
      for (int i = 0; i < IN; i++) begin
        p_corrected += wlk_corrected[i*2+:2];
        p_uncorrectable += que_uncorrectable[i*2+:2];
      end
      if (p_corrected != 0) err_set[2] = 1'b1;
      if (p_uncorrectable != 0) err_set[3] = 1'b1;
      for (int o = 0; o < OUT; o++) begin
        p_out[o][0] = out_count_packet[o];
        p_out[o][1] = out_count_word[o];
        p_out[o][2] = out_count_flushed[o*2+:2];
        for (int i = 0; i < IN; i++)
        p_out[o][2] += que_flushed[i*OUT+o] + que_flushed_write[i*OUT+o];
        p_out[o][3] = out_count_poisoned[o];
        p_out[o][4] = out_count_flush[o];
        if (out_count_poisoned[o]) err_set[5] = 1'b1;
        evt_set[o] = out_count_flush[o];
        fixes += sch_tmr_fixes[o*8+:8] + out_tmr_fixes[o*8+:8];
      end
      p_tmr = fixes;
      if (fixes != 0) err_set[4] = 1'b1;

      // Accesses: the refusal is taken from the model at the setup edge
      if (apb_psel && !apb_penable) begin
        m_refuse = apb_pwrite && model_refuses(apb_paddr, apb_pwdata);
      end
      write_now = apb_psel && apb_penable && apb_pready && apb_pwrite;
      if (apb_psel && apb_penable && apb_pready) begin
        if (apb_pslverr !== (apb_pwrite && m_refuse))
          fail($sformatf("PSLVERR %0b at %h, expected %0b", apb_pslverr, apb_paddr, m_refuse));
        if (apb_pwrite && m_refuse) refused_writes++;
      end
      if (write_now && !m_refuse) begin
        if (apb_paddr == 12'h030) m_err_status &= ~apb_pwdata[5:0];
        if (apb_paddr == 12'h038) m_evt_status &= ~(apb_pwdata[1:0] & OUT_MASK);
      end
      m_err_status |= err_set;
      m_evt_status |= evt_set;
      if (write_now && !m_refuse) model_write(apb_paddr, apb_pwdata);
    end
  end

  // APB access with its timing checked; returns the read data and PSLVERR
  task automatic apb(input bit write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata,
                     output bit slverr);
    reg [31:0] expected;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = 4'($urandom);
    apb_pprot = 3'($urandom);
    expected = write ? 32'h0 : model_read(addr);
    #1;
    if (apb_pready !== 1'b0) fail("PREADY high in the setup phase");
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    if (apb_pready !== 1'b1) fail($sformatf("PREADY low in the first access cycle at %h", addr));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    if (!write && rdata !== expected)
      fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    bit slverr;
    apb(1'b1, addr, data, unused, slverr);
  endtask

  // A write that the test expects refused or accepted, besides the model
  task automatic write_expect(input [11:0] addr, input [31:0] data, input bit refused,
                              input string what);
    reg [31:0] unused;
    bit slverr;
    apb(1'b1, addr, data, unused, slverr);
    if (slverr !== refused)
      fail($sformatf("%s: PSLVERR %0b, the rules give %0b", what, slverr, refused));
  endtask

  task automatic read_reg(input [11:0] addr);
    reg [31:0] unused;
    bit slverr;
    apb(1'b0, addr, '0, unused, slverr);
  endtask

  task automatic quiet(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Every mapped word, and unused and unaligned addresses
  task automatic read_all();
    for (int addr = 0; addr < 12'h070; addr += 4) read_reg(12'(addr));
    for (int addr = 12'h100; addr < 12'h180; addr += 4) read_reg(12'(addr));
    for (int addr = 12'h200; addr < 12'h400; addr += 4) read_reg(12'(addr));
    read_reg(12'h005);
    read_reg(12'h032);
    read_reg(12'h180);
    read_reg(12'h800);
    read_reg(12'hFFC);
  endtask

  // Random event pulses for one cycle
  task automatic random_events();
    for (int i = 0; i < IN; i++) begin
      ing_count_packet[i] = $urandom_range(0, 3) == 0;
      ing_count_words[i*9+:9] = ing_count_packet[i] ? 9'($urandom_range(2, 256)) : 9'd0;
      ing_drop[i*DROP_KINDS+:DROP_KINDS] = 10'($urandom) & 10'($urandom) & 10'($urandom);
      wlk_corrected[i*2+:2] = $urandom_range(0, 4) == 0 ? 2'($urandom) : 2'd0;
      que_uncorrectable[i*2+:2] = $urandom_range(0, 5) == 0 ? 2'($urandom) : 2'd0;
      ing_tmr_fixes[i*8+:8] = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
      que_tmr_fixes[i*8+:8] = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
    end
    que_flushed = $urandom_range(0, 3) == 0 ? (IN * OUT)'($urandom) : '0;
    que_flushed_write = $urandom_range(0, 3) == 0 ? (IN * OUT)'($urandom) : '0;
    for (int o = 0; o < OUT; o++) begin
      out_count_packet[o] = $urandom_range(0, 3) == 0;
      out_count_word[o] = $urandom_range(0, 1);
      out_count_poisoned[o] = $urandom_range(0, 7) == 0;
      out_count_flush[o] = $urandom_range(0, 9) == 0;
      out_count_flushed[o*2+:2] = $urandom_range(0, 5) == 0 ? 2'($urandom) : 2'd0;
      sch_tmr_fixes[o*8+:8] = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
      out_tmr_fixes[o*8+:8] = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'd0;
    end
    core_tmr_fix = $urandom_range(0, 9) == 0;
    @(negedge clk);
    clear_events();
  endtask

  task automatic clear_events();
    ing_count_packet = '0;
    ing_count_words = '0;
    ing_drop = '0;
    wlk_corrected = '0;
    que_uncorrectable = '0;
    ing_tmr_fixes = '0;
    que_tmr_fixes = '0;
    que_flushed = '0;
    que_flushed_write = '0;
    out_count_packet = '0;
    out_count_word = '0;
    out_count_poisoned = '0;
    out_count_flush = '0;
    out_count_flushed = '0;
    sch_tmr_fixes = '0;
    out_tmr_fixes = '0;
    core_tmr_fix = 1'b0;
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

  // One copy of one configuration register, between edges. The copy
  // disagrees until the next edge, and its fix pulse fills the cycle after,
  // which ends two edges from now.
  task automatic upset_tmr();
    int register;
    int copy;
    int bit_index;
    register = $urandom_range(0, 13);
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 31);
    case (register)
      0: `FLIP_COPY(u_dut.u_regs.u_in_enable)
      1: `FLIP_COPY(u_dut.u_regs.u_out_enable)
      2: `FLIP_COPY(u_dut.u_regs.u_default_route)
      3: `FLIP_COPY(u_dut.u_regs.u_err_enable)
      4: `FLIP_COPY(u_dut.u_regs.u_evt_enable)
      5: `FLIP_COPY(u_dut.u_regs.g_input[0].u_max_words)
      6: `FLIP_COPY(u_dut.u_regs.g_input[IN-1].u_max_words)
      7: `FLIP_COPY(u_dut.u_regs.g_output[0].u_holdoff)
      8: `FLIP_COPY(u_dut.u_regs.g_output[OUT-1].u_holdoff)
      9: `FLIP_COPY(u_dut.u_regs.g_quantum_input[0].g_quantum[0].u_quantum)
      10: `FLIP_COPY(u_dut.u_regs.g_quantum_input[IN-1].g_quantum[OUT-1].u_quantum)
      11: `FLIP_COPY(u_dut.u_regs.g_route[0].u_match)
      12: `FLIP_COPY(u_dut.u_regs.g_route[9].u_dest)
      default: `FLIP_COPY(u_dut.u_regs.g_route[15].u_match)
    endcase
    tmr_event_cycle = cycle + 2;
  endtask

  // Every counter set through its array between edges, as a shortcut to
  // the limit. The high part's next value follows one edge later, so the
  // test waits before the next event.
  event set_event;
  reg [31:0] set_value;

  task automatic set_counters(input [31:0] value);
    set_value = value;
    ->set_event;
    for (int i = 0; i < IN; i++) for (int k = 0; k < IN_COUNTERS; k++) m_in_counter[i][k] = value;
    for (int o = 0; o < OUT; o++)
      for (int k = 0; k < OUT_COUNTERS; k++) m_out_counter[o][k] = value;
    m_corrected = value;
    m_uncorrectable = value;
    m_tmr_fixes = value;
  endtask

  generate
    for (genvar counter = 0; counter < IN * IN_COUNTERS; counter++) begin : g_set_in
      always @(set_event) u_dut.u_in_counters.g_counter[counter].cnt_r = set_value;
    end
    for (genvar counter = 0; counter < OUT * OUT_COUNTERS; counter++) begin : g_set_out
      always @(set_event) u_dut.u_out_counters.g_counter[counter].cnt_r = set_value;
    end
    for (genvar counter = 0; counter < 3; counter++) begin : g_set_global
      always @(set_event) u_dut.u_global_counters.g_counter[counter].cnt_r = set_value;
    end
  endgenerate

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      done = 1'b1;
    end
  end

  initial begin
    reg [31:0] data;
    bit slverr;
    int value;
    errors = 0;
    done = 1'b0;

    // An access held across the reset release is taken up at the first edge
    // out of reset and completes at the next one
    apb_psel = 1'b1;
    apb_paddr = 12'h000;
    repeat (3) @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (apb_pready !== 1'b0) fail("PREADY before the first edge out of reset");
    @(negedge clk);
    if (apb_pready !== 1'b1) fail("held access not completed at the second edge out of reset");
    if (apb_prdata !== 32'h4D4C_4752) fail($sformatf("held access read %h", apb_prdata));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    quiet(2);

    // An access whose setup phase is the first cycle out of reset
    rst_n = 1'b0;
    quiet(2);
    rst_n = 1'b1;
    read_reg(12'h02C);
    quiet(2);

    // Reset values, unused and unaligned addresses
    read_all();

    // Every writable register, with the refusal rules in force, and writes to
    // read-only, unused and unaligned addresses
    repeat (20) begin
      que_empty  = IN'($urandom);
      out_closed = OUT'($urandom);
      for (int addr = 0; addr < 12'h070; addr += 4) begin
        if (addr == 12'h030 || addr == 12'h038) continue;
        if (addr >= 12'h010 && addr < 12'h020) data = $urandom_range(0, 300);
        else if (addr >= 12'h040 && addr < 12'h060) data = $urandom_range(0, 400);
        else data = $urandom;
        write_reg(12'(addr), data);
      end
      for (int addr = 12'h100; addr < 12'h180; addr += 4) write_reg(12'(addr), $urandom);
      write_reg(12'h204, $urandom);
      write_reg(12'h300, $urandom);
      write_reg(12'h005, $urandom);
      write_reg(12'h802, $urandom);
      read_all();
    end

    // MAX_WORDS: each rule of the refusal alone
    write_reg(12'h004, 32'h0);
    que_empty = '1;
    for (int i = 0; i < IN; i++) begin
      for (int o = 0; o < OUT; o++)
      write_expect(12'(12'h040 + 8 * i + 4 * o), 32'd300, 1'b0, "QUANTUM up");
      write_expect(12'(12'h010 + 4 * i), 32'd100, 1'b0, "MAX_WORDS inside every limit");
      write_expect(12'(12'h010 + 4 * i), 32'd1, 1'b1, "MAX_WORDS of 1");
      write_expect(12'(12'h010 + 4 * i), 32'd0, 1'b1, "MAX_WORDS of 0");
      write_expect(12'(12'h010 + 4 * i), 32'd2, 1'b0, "MAX_WORDS of 2");
      write_expect(12'(12'h010 + 4 * i), 32'd257, 1'b1, "MAX_WORDS of 257");
      write_expect(12'(12'h010 + 4 * i), 32'd256, 1'b0, "MAX_WORDS of 256");
      write_expect(12'(12'h040 + 8 * i), 32'd255, 1'b1, "QUANTUM below MAX_WORDS");
      write_expect(12'(12'h040 + 8 * i + 4 * (OUT - 1)), 32'd256, 1'b0,
                   "QUANTUM equal to MAX_WORDS");
      write_expect(12'(12'h010 + 4 * i), 32'd100, 1'b0, "MAX_WORDS down");
      write_expect(12'(12'h040 + 8 * i + 4 * (OUT - 1)), 32'd120, 1'b0, "QUANTUM down to 120");
      write_expect(12'(12'h010 + 4 * i), 32'd121, 1'b1, "MAX_WORDS above one quantum");
      write_expect(12'(12'h010 + 4 * i), 32'd120, 1'b0, "MAX_WORDS equal to the quantum");
      write_reg(12'h004, 32'(1 << i));
      write_expect(12'(12'h010 + 4 * i), 32'd64, 1'b1, "MAX_WORDS of an enabled input");
      write_reg(12'h004, 32'h0);
      que_empty[i] = 1'b0;
      write_expect(12'(12'h010 + 4 * i), 32'd64, 1'b1, "MAX_WORDS of a queue not empty");
      que_empty[i] = 1'b1;
      write_expect(12'(12'h010 + 4 * i), 32'd64, 1'b0, "MAX_WORDS of an empty, disabled input");
      read_reg(12'(12'h010 + 4 * i));
    end

    // Unaligned and absent addresses of the checked registers are ignored
    write_expect(12'h012, 32'd1, 1'b0, "unaligned MAX_WORDS");
    write_expect(12'h041, 32'd0, 1'b0, "unaligned QUANTUM");
    if (IN < 4) write_expect(12'h01C, 32'd1, 1'b0, "MAX_WORDS of an input the build lacks");
    if (OUT < 2) write_expect(12'h044, 32'd0, 1'b0, "QUANTUM of an output the build lacks");
    read_all();

    // Every other input's state leaves the rules of input 0 alone
    write_reg(12'h004, 32'(IN_MASK & 4'b1110));
    que_empty = IN'(1);
    write_expect(12'h010, 32'd50, 1'b0, "MAX_WORDS with other inputs busy");

    // Random refusal traffic against the model
    repeat (400) begin
      case ($urandom_range(
          0, 5
      ))
        0: write_reg(12'h004, $urandom);
        1: que_empty = IN'($urandom);
        2, 3: begin
          value = $urandom_range(0, 3) == 0 ? $urandom_range(0, 511) : $urandom_range(0, 300);
          write_reg(12'(12'h010 + 4 * $urandom_range(0, 3)), 32'(value));
        end
        default: begin
          value = $urandom_range(0, 3) == 0 ? $urandom_range(0, 4095) : $urandom_range(0, 300);
          write_reg(12'(12'h040 + 4 * $urandom_range(0, 7)), 32'(value));
        end
      endcase
      if ($urandom_range(0, 7) == 0) read_all();
    end
    write_reg(12'h004, 32'h0);
    que_empty = '1;
    read_all();
    if (refused_writes < 100) fail($sformatf("only %0d refused writes", refused_writes));

    // Status inputs
    repeat (20) begin
      que_empty  = IN'($urandom);
      out_closed = OUT'($urandom);
      read_reg(12'h00C);
    end

    // Events, causes and interrupts, with enables and clears in between
    repeat (400) begin
      repeat ($urandom_range(1, 6)) random_events();
      if ($urandom_range(0, 3) == 0) write_reg(12'h034, $urandom);
      if ($urandom_range(0, 3) == 0) write_reg(12'h03C, $urandom);
      if ($urandom_range(0, 2) == 0) write_reg(12'h030, $urandom);
      if ($urandom_range(0, 2) == 0) write_reg(12'h038, $urandom);
      quiet(3);
      read_reg(12'h030);
      read_reg(12'h038);
      read_reg(12'(12'h060 + 4 * $urandom_range(0, 2)));
      read_reg(12'(12'h200 + 12'h40 * $urandom_range(0, IN - 1) + 4 * $urandom_range(0, 11)));
      read_reg(12'(12'h300 + 12'h20 * $urandom_range(0, OUT - 1) + 4 * $urandom_range(0, 4)));
    end
    read_all();

    // Events in every cycle of an access, counted exactly
    repeat (50) begin
      fork
        repeat (6) random_events();
        read_reg(12'(12'h200 + 4 * $urandom_range(0, 11)));
      join
    end
    quiet(4);
    read_all();

    // A clear at the edge of a new event leaves the cause set
    write_reg(12'h034, 32'h3F);
    wlk_corrected = 2'b01;
    quiet(1);
    wlk_corrected = '0;
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h030;
    apb_pwdata = 32'h3F;
    @(negedge clk);
    apb_penable   = 1'b1;
    wlk_corrected = 2'b01;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    wlk_corrected = '0;
    if (irq_error !== 1'b1) fail("a cleared cause dropped an event of the same edge");
    quiet(4);
    read_reg(12'h030);
    write_reg(12'h030, 32'h3F);
    write_reg(12'h038, 32'h3);

    // Each cause alone, with its interrupt enabled and then disabled
    write_reg(12'h03C, 32'h3);
    for (int cause = 0; cause < 6 + OUT; cause++) begin
      case (cause)
        0: ing_drop[DROP_KINDS*(IN-1)+$urandom_range(0, 5)] = 1'b1;
        1: ing_drop[$urandom_range(8, 9)] = 1'b1;
        2: wlk_corrected[2*(IN-1)+:2] = 2'd3;
        3: que_uncorrectable[1:0] = 2'd1;
        4: out_tmr_fixes[8*(OUT-1)+:8] = 8'd1;
        5: out_count_poisoned[OUT-1] = 1'b1;
        default: out_count_flush[cause-6] = 1'b1;
      endcase
      @(negedge clk);
      clear_events();
      #1;
      if (cause < 6 && irq_error !== 1'b1)
        fail($sformatf("error cause %0d raised no interrupt", cause));
      if (cause >= 6 && irq_event !== 1'b1)
        fail($sformatf("event cause %0d raised no interrupt", cause - 6));
      read_reg(12'h030);
      read_reg(12'h038);
      write_reg(12'h030, 32'h3F);
      write_reg(12'h038, 32'h3);
    end
    // Drops that set no cause
    ing_drop[6] = 1'b1;
    ing_drop[7] = 1'b1;
    quiet(1);
    clear_events();
    quiet(2);
    read_reg(12'h030);

    // One copy of a configuration register flipped: outvoted, counted once
    write_reg(12'h034, 32'h10);
    repeat (150) begin
      quiet($urandom_range(3, 10));
      upset_tmr();
      quiet(5);
      read_reg(12'h068);
      read_reg(12'h030);
      if ($urandom_range(0, 1)) write_reg(12'h030, 32'h10);
    end
    read_all();

    // Saturation at 0xFFFFFFFF
    quiet(4);
    set_counters(32'hFFFF_FFF0);
    quiet(2);
    repeat (400) random_events();
    quiet(4);
    for (int i = 0; i < IN; i++) begin
      for (int k = 0; k < IN_COUNTERS; k++) begin
        if (m_in_counter[i][k] != 32'hFFFF_FFFF)
          fail($sformatf("input %0d counter %0d not driven to saturation by the test", i, k));
      end
    end
    read_all();

    done = 1'b1;
  end

endmodule

module tb;

  int errors_default;
  int errors_small;
  bit done_default;
  bit done_small;

  rtr_host_bench #(
      .IN  (4),
      .OUT (2),
      .AW  (9),
      .NAME("default")
  ) u_default (
      .errors(errors_default),
      .done  (done_default)
  );

  rtr_host_bench #(
      .IN  (2),
      .OUT (1),
      .AW  (8),
      .NAME("small")
  ) u_small (
      .errors(errors_small),
      .done  (done_small)
  );

  initial begin
    wait (done_default && done_small);
    if (errors_default == 0 && errors_small == 0) begin
      $display("PASS tb_rtr_host");
      $finish;
    end else begin
      $display("FAIL tb_rtr_host: %0d errors in the default build, %0d in the small one",
               errors_default, errors_small);
      $fatal(1);
    end
  end

endmodule
