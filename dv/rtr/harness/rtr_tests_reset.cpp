// Resets under traffic, W_SAFE and the wrapper instructions
#include <cstdio>
#include <map>

#include "rtr_bits.h"
#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;
using mlg::WrapperInstruction;

// Resets at random points of mixed traffic, each followed by packets that
// must come out whole
RTR_TEST(reset_midtraffic, 2000000) {
  for (int round = 0; round < 10; ++round) {
    start(bench);
    bench.set_sinks(random_sink(bench, 0.6));
    for (int i = 0; i < kInputs; ++i)
      for (int n = 0; n < 8; ++n) send_packet(bench, i, 0x50, random_length(bench, 64), 0.1);
    bench.run(100 + bench.rng()() % 1500);
    bench.assert_reset();
    bench.run(1 + bench.rng()() % 20);
    bench.release_reset();
    bench.run(kResetGrace);
    bench.check_registers();
    bench.write(kRegDefaultRoute, all_outputs_route());
    bench.write(kRegOutEnable, (1u << kOutputs) - 1);
    bench.write(kRegInEnable, (1u << kInputs) - 1);
    bench.set_sinks(nullptr);
    for (int i = 0; i < kInputs; ++i) send_packet(bench, i, 0x50, random_length(bench, 64));
    bench.finish();
  }
}

// Reset with the first, second, middle, last but one and last word of a
// packet on an output, and the next packet whole after it
RTR_TEST(reset_packet_positions, 1000000) {
  const int length = 41;
  for (int position : {0, 1, length / 2, length - 2, length - 1}) {
    for (bool held : {false, true}) {
      start(bench);
      bench.set_sink(0, [&bench, held](uint64_t) { return !held || bench.rng()() % 2; });
      send_packet(bench, 0, 0x51, length);
      const uint64_t cut_before = bench.packets_cut(0);
      // word position is on the port when rout_tvalid is high after that many were taken
      bench.wait_until([&] { return bench.output_valid(0) &&
                                    bench.model().counter(reg_words_out(0)) == static_cast<uint32_t>(position); },
                       5000, "word " + std::to_string(position) + " on the port");
      bench.assert_reset();
      bench.run(3);
      bench.release_reset();
      bench.run(kResetGrace);
      bench.write(kRegDefaultRoute, all_outputs_route());
      bench.write(kRegOutEnable, (1u << kOutputs) - 1);
      bench.write(kRegInEnable, 1);
      bench.set_sink(0, nullptr);
      const size_t before = bench.sent(0).size();
      send_packet(bench, 0, 0x51, 9);
      bench.finish();
      bench.require(whole_packets(bench, 0, before) == 1, "the packet after the reset whole");
      if (position > 0 && bench.packets_cut(0) != cut_before + 1)
        bench.fail("the packet cut at word " + std::to_string(position) + " was not dropped by the receiver");
    }
  }
}

// W_SAFE entered and left under traffic, and held past the hold-off limit
// with no flush
RTR_TEST(wsafe_traffic, 2000000) {
  start(bench);
  for (int o = 0; o < kOutputs; ++o) bench.write(reg_holdoff(o), 300);
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < kInputs; ++i)
      for (int n = 0; n < 10; ++n) send_packet(bench, i, 0x52, random_length(bench, 64), 0.1);
    bench.run(200 + 331 * static_cast<uint64_t>(round));
    bench.wrapper_load(WrapperInstruction::Safe);
    bench.run(round == 3 ? 20 : 3000);
    if (round == 1) {
      // an access begun under W_SAFE waits, and completes at the second
      // edge after the hold ends
      bench.apb_begin_write(reg_holdoff(0), 300);
      bench.run(50);
      bench.require(bench.apb_open(), "an APB write completed under W_SAFE");
      bench.wrapper_load(WrapperInstruction::Bypass);
      bench.apb_end_write();
      const uint64_t first = bench.wrapper_change_cycle() + kSelectSyncCycles + 2;
      if (bench.apb_done_edge() < first || bench.apb_done_edge() > first + 1)
        bench.fail("APB write held by W_SAFE completed " +
                   std::to_string(bench.apb_done_edge() - bench.wrapper_change_cycle()) +
                   " edges after the WIR update that ended W_SAFE");
    }
    bench.wrapper_load(WrapperInstruction::Bypass);
    bench.drain();
  }
  bench.finish();
  for (int o = 0; o < kOutputs; ++o)
    bench.require(bench.model().counter(reg_flushes(o)) == 0, "stimulus: the model saw a flush");
}

// Each reset alone under traffic: wrstn in WS_BYPASS changes nothing, wrstn
// under W_SAFE ends the forcing, and rst_n under W_SAFE keeps it
RTR_TEST(wrapper_resets, 1000000) {
  start(bench);
  for (int o = 0; o < kOutputs; ++o) bench.write(reg_holdoff(o), 500);
  bench.set_sinks(random_sink(bench, 0.8));
  auto traffic = [&bench] {
    for (int i = 0; i < kInputs; ++i)
      for (int n = 0; n < 6; ++n) send_packet(bench, i, 0x54, random_length(bench, 48), 0.1);
  };

  traffic();
  bench.run(400);
  bench.assert_wrapper_reset();
  bench.run(9);
  bench.release_wrapper_reset();
  bench.run(kSelectSyncCycles + 6);
  bench.read(kRegId);
  bench.drain();

  traffic();
  bench.run(300);
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(2000);
  bench.assert_wrapper_reset();
  bench.run(5);
  bench.release_wrapper_reset();
  bench.wrapper().wait_cycles(1);
  bench.wrapper_wait();
  bench.read(kRegId);
  bench.drain();
  bench.check_registers();

  traffic();
  bench.run(300);
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(40);
  bench.assert_reset();
  bench.run(7);
  bench.release_reset();
  bench.run(400);
  bench.require(bench.wrapper_instruction() == WrapperInstruction::Safe, "W_SAFE lost in a core reset");
  bench.apb_begin_write(kRegDefaultRoute, all_outputs_route());
  bench.run(100);
  bench.require(bench.apb_open(), "an APB write completed under W_SAFE after a core reset");
  bench.wrapper_load(WrapperInstruction::Bypass);
  bench.apb_end_write();
  bench.write(kRegOutEnable, (1u << kOutputs) - 1);
  bench.write(kRegInEnable, (1u << kInputs) - 1);
  traffic();
  bench.finish();
  for (int o = 0; o < kOutputs; ++o)
    bench.require(bench.model().counter(reg_flushes(o)) == 0, "stimulus: the model saw a flush");
}

namespace {

std::vector<int> random_bits(Bench& bench, int n) {
  std::vector<int> v(static_cast<size_t>(n));
  for (int& b : v) b = static_cast<int>(bench.rng()() & 1);
  return v;
}

uint64_t pin_bits(Bench& bench, const std::string& port, int bit) {
  Vmlg_rtr_top& t = bench.top();
  if (port == "rin_tdata") return get_bits(t.rin_tdata, bit, 1);
  if (port == "rin_tuser") return get_bits(t.rin_tuser, bit, 1);
  if (port == "rin_tlast") return get_bits(t.rin_tlast, bit, 1);
  if (port == "rin_tvalid") return get_bits(t.rin_tvalid, bit, 1);
  if (port == "rin_tready") return get_bits(t.rin_tready, bit, 1);
  if (port == "rout_tdata") return get_bits(t.rout_tdata, bit, 1);
  if (port == "rout_tuser") return get_bits(t.rout_tuser, bit, 1);
  if (port == "rout_tlast") return get_bits(t.rout_tlast, bit, 1);
  if (port == "rout_tvalid") return get_bits(t.rout_tvalid, bit, 1);
  if (port == "rout_tready") return get_bits(t.rout_tready, bit, 1);
  if (port == "apb_paddr") return get_bits(t.apb_paddr, bit, 1);
  if (port == "apb_psel") return get_bits(t.apb_psel, bit, 1);
  if (port == "apb_penable") return get_bits(t.apb_penable, bit, 1);
  if (port == "apb_pwrite") return get_bits(t.apb_pwrite, bit, 1);
  if (port == "apb_pwdata") return get_bits(t.apb_pwdata, bit, 1);
  if (port == "apb_pstrb") return get_bits(t.apb_pstrb, bit, 1);
  if (port == "apb_pprot") return get_bits(t.apb_pprot, bit, 1);
  if (port == "apb_prdata") return get_bits(t.apb_prdata, bit, 1);
  if (port == "apb_pready") return get_bits(t.apb_pready, bit, 1);
  if (port == "apb_pslverr") return get_bits(t.apb_pslverr, bit, 1);
  if (port == "irq_error") return get_bits(t.irq_error, bit, 1);
  if (port == "irq_event") return get_bits(t.irq_event, bit, 1);
  throw std::runtime_error("no pin " + port);
}

void drive_inputs(Bench& bench, const std::vector<int>& cells_value) {
  Vmlg_rtr_top& t = bench.top();
  const auto& cells = bench.wrapper().model().cells();
  for (size_t i = 0; i < cells.size(); ++i) {
    if (!cells[i].input) continue;
    const uint64_t v = cells_value[i] == 1;
    const std::string& p = cells[i].port;
    const int b = cells[i].bit;
    if (p == "rin_tdata") set_bits(t.rin_tdata, b, 1, v);
    if (p == "rin_tuser") set_bits(t.rin_tuser, b, 1, v);
    if (p == "rin_tlast") set_bits(t.rin_tlast, b, 1, v);
    if (p == "rin_tvalid") set_bits(t.rin_tvalid, b, 1, v);
    if (p == "rout_tready") set_bits(t.rout_tready, b, 1, v);
    if (p == "apb_paddr") set_bits(t.apb_paddr, b, 1, v);
    if (p == "apb_psel") set_bits(t.apb_psel, b, 1, v);
    if (p == "apb_penable") set_bits(t.apb_penable, b, 1, v);
    if (p == "apb_pwrite") set_bits(t.apb_pwrite, b, 1, v);
    if (p == "apb_pwdata") set_bits(t.apb_pwdata, b, 1, v);
    if (p == "apb_pstrb") set_bits(t.apb_pstrb, b, 1, v);
    if (p == "apb_pprot") set_bits(t.apb_pprot, b, 1, v);
  }
  t.eval();
}

void expect_outputs(Bench& bench, const std::vector<int>& update, const std::string& where) {
  bench.top().eval();
  const auto& cells = bench.wrapper().model().cells();
  for (size_t i = 0; i < cells.size(); ++i) {
    if (cells[i].input || update[i] < 0) continue;
    const int pin = static_cast<int>(pin_bits(bench, cells[i].port, cells[i].bit));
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

std::vector<int> apb_cells(Bench& bench, bool sel, bool enable, uint32_t addr) {
  harness::WrapperPort& port = bench.wrapper();
  std::vector<int> v(static_cast<size_t>(port.model().wbr_length()), 0);
  auto set = [&](const std::string& name, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) v[static_cast<size_t>(port.model().cell_index(name, b))] = (value >> b) & 1;
  };
  set("apb_psel", 1, sel);
  set("apb_penable", 1, enable);
  set("apb_paddr", 12, addr);
  return v;
}

uint64_t cells_value(Bench& bench, const std::vector<int>& seen, const std::string& name, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b)
    if (seen[static_cast<size_t>(bench.wrapper().model().cell_index(name, b))] == 1) value |= uint64_t{1} << b;
  return value;
}

}  // namespace

// Every instruction: the WIR and its capture, WBY, the WBR length and cell
// order, the output pins under WS_EXTEST and W_CLAMP, input capture, and an
// APB read of ID through WS_INTEST_RING
RTR_TEST(wrapper_instructions, 600000) {
  start(bench);
  harness::WrapperPort& port = bench.wrapper();
  const int cells = port.model().wbr_length();
  port.capture_source = [&bench, &port](int cell) {
    const mlg::WbrCell& c = port.model().cells()[static_cast<size_t>(cell)];
    if (!c.input) return mlg::kUnknown;
    return static_cast<int>(pin_bits(bench, c.port, c.bit));
  };
  send_packet(bench, 0, 0x53, 12);
  bench.drain();

  // functional instructions: traffic goes on
  for (auto instruction : {WrapperInstruction::Bypass, WrapperInstruction::Preload}) {
    port.ir_scan(mlg::wrapper_opcode(instruction), true);
    bench.wrapper_wait();
    bench.require(bench.wrapper_instruction() == instruction, "WIR update");
    send_packet(bench, kInputs - 1, 0x53, 20);
    scan(bench, random_bits(bench, instruction == WrapperInstruction::Bypass ? 9 : cells), false, true);
    scan(bench, random_bits(bench, instruction == WrapperInstruction::Bypass ? 9 : cells), false, true);
    bench.drain();
  }

  // test instructions with the core clock stopped
  bench.stop_clock();
  const std::vector<int> preload = random_bits(bench, cells);
  scan(bench, preload, false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Extest), true);
  bench.wrapper_wait();
  expect_outputs(bench, port.model().wbr_update(), "WS_EXTEST after WS_PRELOAD");
  for (int step = 0; step < 6; ++step) {
    std::vector<int> pins = random_bits(bench, cells);
    pins[static_cast<size_t>(port.model().cell_index("apb_psel", 0))] = 0;
    pins[static_cast<size_t>(port.model().cell_index("apb_penable", 0))] = 0;
    drive_inputs(bench, pins);
    scan(bench, random_bits(bench, cells), true, true, harness::Pulse::BeforeCapture);
    expect_outputs(bench, port.model().wbr_update(), "WS_EXTEST step " + std::to_string(step));
  }
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Preload), true);
  bench.wrapper_wait();
  scan(bench, random_bits(bench, cells), false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Clamp), true);
  bench.wrapper_wait();
  expect_outputs(bench, port.model().wbr_update(), "W_CLAMP");
  {
    const int id = port.dr_scan(random_bits(bench, 12), false, false);
    bench.wrapper_wait();
    bench.require(port.result(id).size() == 12, "W_CLAMP selects WBY");
  }

  // an APB read of ID through the ring: setup, access, idle
  drive_inputs(bench, std::vector<int>(static_cast<size_t>(cells), 0));
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Preload), true);
  bench.wrapper_wait();
  scan(bench, apb_cells(bench, false, false, 0), false, true);
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::IntestRing), true);
  bench.wrapper_wait();
  scan(bench, apb_cells(bench, true, false, kRegId), true, true, harness::Pulse::BeforeCapture);
  const std::vector<int> seen = scan(bench, apb_cells(bench, true, true, kRegId), true, true, harness::Pulse::BeforeCapture);
  scan(bench, apb_cells(bench, false, false, 0), true, true, harness::Pulse::BeforeCapture);
  const uint64_t rdata = cells_value(bench, seen, "apb_prdata", 32);
  const uint64_t ready = cells_value(bench, seen, "apb_pready", 1);
  if (rdata != kIdValue || ready != 1)
    bench.fail("WS_INTEST_RING read of ID captured PRDATA " + std::to_string(rdata) + " PREADY " +
               std::to_string(ready) + " in the first access cycle");
  bench.require(bench.clock_pulses() >= 9, "stimulus: clk pulses missing");

  // back to functional use through a core reset
  port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Bypass), true);
  bench.wrapper_wait();
  drive_inputs(bench, std::vector<int>(static_cast<size_t>(cells), 0));
  bench.start_clock();
  port.capture_source = nullptr;
  start(bench);
  for (int i = 0; i < kInputs; ++i) send_packet(bench, i, 0x53, 7 + i);
  bench.finish();
  bench.figure("boundary register of " + std::to_string(cells) + " cells");
}

}  // namespace rtrdv
