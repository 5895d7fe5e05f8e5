// Wrapper instructions and W_SAFE under traffic
#include <cstdio>

#include "cmp_tests.h"
#include "cmp_wrapper_cells.h"

namespace cmpdv {

using mlg::WrapperInstruction;

namespace {

std::vector<int> random_bits(Bench& bench, int n) {
  std::vector<int> v(n);
  for (int& b : v) b = static_cast<int>(bench.rng()() & 1);
  return v;
}

uint64_t output_pin(Bench& bench, const std::string& port) {
  Vmlg_cmp_top& t = bench.top();
  if (port == "til_tready") return t.til_tready;
  if (port == "pkt_tdata") return t.pkt_tdata;
  if (port == "pkt_tuser") return t.pkt_tuser;
  if (port == "pkt_tlast") return t.pkt_tlast;
  if (port == "pkt_tvalid") return t.pkt_tvalid;
  if (port == "apb_prdata") return t.apb_prdata;
  if (port == "apb_pready") return t.apb_pready;
  if (port == "apb_pslverr") return t.apb_pslverr;
  if (port == "irq_error") return t.irq_error;
  if (port == "irq_event") return t.irq_event;
  throw std::runtime_error("no output pin " + port);
}

uint64_t input_pin(Bench& bench, const std::string& port) {
  Vmlg_cmp_top& t = bench.top();
  if (port == "til_tdata") return t.til_tdata;
  if (port == "til_tuser") return t.til_tuser;
  if (port == "til_tlast") return t.til_tlast;
  if (port == "til_tvalid") return t.til_tvalid;
  if (port == "pkt_tready") return t.pkt_tready;
  if (port == "apb_paddr") return t.apb_paddr;
  if (port == "apb_psel") return t.apb_psel;
  if (port == "apb_penable") return t.apb_penable;
  if (port == "apb_pwrite") return t.apb_pwrite;
  if (port == "apb_pwdata") return t.apb_pwdata;
  if (port == "apb_pstrb") return t.apb_pstrb;
  if (port == "apb_pprot") return t.apb_pprot;
  throw std::runtime_error("no input pin " + port);
}

void drive_inputs(Bench& bench, const std::vector<int>& cells_value) {
  Vmlg_cmp_top& t = bench.top();
  const auto& cells = bench.wrapper().model().cells();
  std::map<std::string, uint64_t> value;
  for (size_t i = 0; i < cells.size(); ++i)
    if (cells[i].input && cells_value[i] == 1) value[cells[i].port] |= uint64_t{1} << cells[i].bit;
  t.til_tdata = static_cast<uint32_t>(value["til_tdata"]);
  t.til_tuser = value["til_tuser"] & 1;
  t.til_tlast = value["til_tlast"] & 1;
  t.til_tvalid = value["til_tvalid"] & 1;
  t.pkt_tready = value["pkt_tready"] & 1;
  t.apb_paddr = static_cast<uint32_t>(value["apb_paddr"]);
  t.apb_psel = value["apb_psel"] & 1;
  t.apb_penable = value["apb_penable"] & 1;
  t.apb_pwrite = value["apb_pwrite"] & 1;
  t.apb_pwdata = static_cast<uint32_t>(value["apb_pwdata"]);
  t.apb_pstrb = static_cast<uint32_t>(value["apb_pstrb"]);
  t.apb_pprot = static_cast<uint32_t>(value["apb_pprot"]);
  t.eval();
}

void expect_outputs(Bench& bench, const std::vector<int>& update, const std::string& where) {
  bench.top().eval();
  const auto& cells = bench.wrapper().model().cells();
  for (size_t i = 0; i < cells.size(); ++i) {
    if (cells[i].input || update[i] < 0) continue;
    const int pin = static_cast<int>((output_pin(bench, cells[i].port) >> cells[i].bit) & 1);
    if (pin != update[i])
      bench.fail(where + ": output pin " + cells[i].port + "[" + std::to_string(cells[i].bit) + "] is " +
                 std::to_string(pin) + ", update stage " + std::to_string(update[i]));
  }
}

std::vector<int> scan(Bench& bench, const std::vector<int>& cells_value, bool capture, bool update,
                      harness::Pulse pulse = harness::Pulse::None) {
  const int id = bench.wrapper().dr_scan(mlg::shift_order(cells_value), capture, update, pulse);
  bench.wrapper_wait();
  return mlg::cells_from_wso(bench.wrapper().result(id), bench.wrapper().model().data_register_length());
}

// Cells for an APB step in WS_INTEST_RING, every other input zero
std::vector<int> apb_cells(Bench& bench, bool sel, bool enable, uint32_t addr) {
  harness::WrapperPort& port = bench.wrapper();
  std::vector<int> v(cmp::kWbrCells, 0);
  auto set = [&](const std::string& name, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) v[port.model().cell_index(name, b)] = static_cast<int>((value >> b) & 1);
  };
  set("apb_psel", 1, sel);
  set("apb_penable", 1, enable);
  set("apb_paddr", 12, addr);
  return v;
}

uint64_t cells_value(Bench& bench, const std::vector<int>& seen, const std::string& name, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b)
    if (seen[bench.wrapper().model().cell_index(name, b)] == 1) value |= uint64_t{1} << b;
  return value;
}

void functional_check(Bench& bench, int serial) {
  bench.reset();
  bench.write(cmp::kRegCtrl, 1);
  send_all(bench, {with_desc(cmp::noise_tile(bench.rng(), 7), serial % 4, serial)});
  bench.check_registers();
}

}  // namespace

// Every instruction: the WIR and its capture, WBY, the WBR length, the
// output pins under WS_EXTEST and W_CLAMP, input capture, and an APB read
// through WS_INTEST_RING
CMP_TEST(wrapper_instructions, 400000) {
  start(bench);
  harness::WrapperPort& port = bench.wrapper();
  port.capture_source = [&bench, &port](int cell) {
    const mlg::WbrCell& c = port.model().cells()[cell];
    if (!c.input) return mlg::kUnknown;
    return static_cast<int>((input_pin(bench, c.port) >> c.bit) & 1);
  };
  send_all(bench, {with_desc(cmp::noise_tile(bench.rng(), 3), 0, 0)});

  // functional instructions: traffic goes on
  for (auto instruction : {WrapperInstruction::Bypass, WrapperInstruction::Preload}) {
    port.ir_scan(mlg::wrapper_opcode(instruction), true);
    bench.wrapper_wait();
    bench.require(bench.wrapper_instruction() == instruction, "WIR update");
    bench.send(with_desc(cmp::noise_tile(bench.rng(), 5), 1, 1));
    scan(bench, random_bits(bench, instruction == WrapperInstruction::Bypass ? 9 : cmp::kWbrCells), false, true);
    scan(bench, random_bits(bench, instruction == WrapperInstruction::Bypass ? 9 : cmp::kWbrCells), false, true);
    bench.drain();
  }

  // test instructions with the core clock stopped
  bench.stop_clock();
  const std::vector<int> preload = random_bits(bench, cmp::kWbrCells);
  scan(bench, preload, false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Extest), true);
  bench.wrapper_wait();
  expect_outputs(bench, port.model().wbr_update(), "WS_EXTEST after WS_PRELOAD");
  for (int step = 0; step < 6; ++step) {
    // APB stays idle, so the pulses leave the bus protocol intact
    std::vector<int> pins = random_bits(bench, cmp::kWbrCells);
    pins[port.model().cell_index("apb_psel", 0)] = 0;
    pins[port.model().cell_index("apb_penable", 0)] = 0;
    drive_inputs(bench, pins);
    scan(bench, random_bits(bench, cmp::kWbrCells), true, true, harness::Pulse::BeforeCapture);
    expect_outputs(bench, port.model().wbr_update(), "WS_EXTEST step " + std::to_string(step));
  }
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Preload), true);
  bench.wrapper_wait();
  const std::vector<int> clamp = random_bits(bench, cmp::kWbrCells);
  scan(bench, clamp, false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Clamp), true);
  bench.wrapper_wait();
  expect_outputs(bench, port.model().wbr_update(), "W_CLAMP");
  {
    const int id = port.dr_scan(random_bits(bench, 12), false, false);
    bench.wrapper_wait();
    bench.require(port.result(id).size() == 12, "W_CLAMP selects WBY");
  }

  // an APB read of ID through the ring: setup, access, idle
  drive_inputs(bench, std::vector<int>(cmp::kWbrCells, 0));
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Preload), true);
  bench.wrapper_wait();
  scan(bench, apb_cells(bench, false, false, 0), false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::IntestRing), true);
  bench.wrapper_wait();
  scan(bench, apb_cells(bench, true, false, cmp::kRegId), true, true, harness::Pulse::BeforeCapture);
  const std::vector<int> seen = scan(bench, apb_cells(bench, true, true, cmp::kRegId), true, true, harness::Pulse::BeforeCapture);
  scan(bench, apb_cells(bench, false, false, 0), true, true, harness::Pulse::BeforeCapture);
  const uint64_t rdata = cells_value(bench, seen, "apb_prdata", 32);
  const uint64_t ready = cells_value(bench, seen, "apb_pready", 1);
  if (rdata != cmp::kIdValue || ready != 1)
    bench.fail("WS_INTEST_RING read of ID captured PRDATA " + std::to_string(rdata) + " PREADY " +
               std::to_string(ready) + " in the first access cycle");
  bench.require(bench.clock_pulses() >= 9, "stimulus: clk pulses missing");

  // back to functional use through a core reset
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Bypass), true);
  bench.wrapper_wait();
  drive_inputs(bench, std::vector<int>(cmp::kWbrCells, 0));
  bench.start_clock();
  port.capture_source = nullptr;
  functional_check(bench, 2);
}

// W_SAFE entered and left under traffic, held past the hold-off limit with
// no hold-off event (C5)
CMP_TEST(wsafe_traffic, 600000) {
  start(bench);
  bench.write(cmp::kRegHoldoffLimit, 300);
  int serial = 0;
  std::vector<cmp::Tile> tiles;
  for (int round = 0; round < 4; ++round) {
    const size_t first = bench.received().size();
    tiles.clear();
    for (int i = 0; i < 12; ++i, ++serial)
      tiles.push_back(with_desc(cmp::noise_tile(bench.rng(), 1 + serial % 12), serial % 4, serial));
    for (const auto& t : tiles) bench.send(t, 0.1);
    bench.run(200 + 331 * round);
    bench.wrapper_load(WrapperInstruction::Safe);
    bench.run(round == 3 ? 20 : 3000);
    if (round == 1) {
      // an access begun under W_SAFE waits, and completes at the second
      // edge after the hold ends
      bench.apb_begin_write(cmp::kRegHoldoffLimit, 300);
      bench.run(50);
      bench.require(bench.apb_open(), "an APB write completed under W_SAFE");
      bench.wrapper_load(WrapperInstruction::Bypass);
      bench.apb_end_write();
      const uint64_t first = bench.wrapper_change_cycle() + kSelectSyncCycles + 2;
      if (bench.apb_done_edge() < first || bench.apb_done_edge() > first + 1)
        bench.fail("APB write held by W_SAFE completed " +
                   std::to_string(bench.apb_done_edge() - bench.wrapper_change_cycle()) +
                   " edges after the WIR update that ended W_SAFE, expected " +
                   std::to_string(first - bench.wrapper_change_cycle()) + " or one more");
    }
    bench.wrapper_load(WrapperInstruction::Bypass);
    bench.drain();
    expect_tiles(bench, first, tiles);
  }
  bench.finish();
  bench.require(bench.model().counter(cmp::kRegHoldoffs) == 0, "stimulus: the model saw a hold-off");
}

}  // namespace cmpdv
