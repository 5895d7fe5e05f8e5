// Top-level tests of the P1500 test wrapper
#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <type_traits>
#include <vector>

#include "tests.h"

namespace harness {

namespace {

using mlg::WrapperInstruction;

// Pin access by port name

struct PinAccess {
  std::function<uint64_t(const Vmlg_top&)> get;
  std::function<void(Vmlg_top&, uint64_t)> set;
};

#define MLG_PIN(name)                                                      \
  {                                                                        \
    #name, {                                                               \
      [](const Vmlg_top& t) { return static_cast<uint64_t>(t.name); },     \
          [](Vmlg_top& t, uint64_t v) { t.name = static_cast<std::remove_reference_t<decltype(t.name)>>(v); } \
    }                                                                      \
  }

const std::map<std::string, PinAccess>& pins() {
  static const std::map<std::string, PinAccess> table = {
      MLG_PIN(pix_tdata),   MLG_PIN(pix_tuser),   MLG_PIN(pix_tlast),   MLG_PIN(pix_tvalid),  MLG_PIN(pix_tready),
      MLG_PIN(tlm_tdata),   MLG_PIN(tlm_tlast),   MLG_PIN(tlm_tuser),   MLG_PIN(tlm_tvalid),  MLG_PIN(tlm_tready),  MLG_PIN(apb_paddr),
      MLG_PIN(apb_psel),    MLG_PIN(apb_penable), MLG_PIN(apb_pwrite),  MLG_PIN(apb_pwdata),  MLG_PIN(apb_pstrb),
      MLG_PIN(apb_pprot),   MLG_PIN(apb_prdata),  MLG_PIN(apb_pready),  MLG_PIN(apb_pslverr), MLG_PIN(axi_awid),
      MLG_PIN(axi_awaddr),  MLG_PIN(axi_awlen),   MLG_PIN(axi_awsize),  MLG_PIN(axi_awburst), MLG_PIN(axi_awvalid),
      MLG_PIN(axi_awready), MLG_PIN(axi_wdata),   MLG_PIN(axi_wstrb),   MLG_PIN(axi_wlast),   MLG_PIN(axi_wvalid),
      MLG_PIN(axi_wready),  MLG_PIN(axi_bid),     MLG_PIN(axi_bresp),   MLG_PIN(axi_bvalid),  MLG_PIN(axi_bready),
      MLG_PIN(axi_arid),    MLG_PIN(axi_araddr),  MLG_PIN(axi_arlen),   MLG_PIN(axi_arsize),  MLG_PIN(axi_arburst),
      MLG_PIN(axi_arvalid), MLG_PIN(axi_arready), MLG_PIN(axi_rid),     MLG_PIN(axi_rdata),   MLG_PIN(axi_rresp),
      MLG_PIN(axi_rlast),   MLG_PIN(axi_rvalid),  MLG_PIN(axi_rready),  MLG_PIN(irq_error),   MLG_PIN(irq_event),
  };
  return table;
}

#undef MLG_PIN

// Pin levels of every cell, cell order; inputs or outputs only, others unknown
std::vector<int> read_pins(Bench& bench, bool inputs) {
  const auto& cells = bench.wrapper().model().cells();
  std::vector<int> v(cells.size(), mlg::kUnknown);
  for (size_t i = 0; i < cells.size(); ++i)
    if (cells[i].input == inputs) v[i] = (pins().at(cells[i].port).get(bench.top()) >> cells[i].bit) & 1;
  return v;
}

// Drive the input pins from the input cells of a vector
void write_input_pins(Bench& bench, const std::vector<int>& v) {
  const auto& cells = bench.wrapper().model().cells();
  std::map<std::string, uint64_t> value;
  for (size_t i = 0; i < cells.size(); ++i)
    if (cells[i].input) value[cells[i].port] |= static_cast<uint64_t>(v[i] == 1) << cells[i].bit;
  for (const auto& [port, bits] : value) pins().at(port).set(bench.top(), bits);
  bench.top().eval();
}

std::string cell_name(Bench& bench, int i) {
  const auto& c = bench.wrapper().model().cells().at(i);
  return c.port + "[" + std::to_string(c.bit) + "]";
}

std::vector<int> random_vector(Bench& bench) {
  std::vector<int> v(bench.wrapper().model().wbr_length());
  for (auto& b : v) b = static_cast<int>(bench.rng()() & 1);
  return v;
}

std::vector<int> one_hot(int length, int hot) {
  std::vector<int> v(length, 0);
  if (hot >= 0 && hot < length) v[hot] = 1;
  return v;
}

// Load a WBR vector and return the cells seen on wso (what was captured or
// shifted in before)
std::vector<int> wbr_scan(Bench& bench, const std::vector<int>& vector, bool capture, bool update,
                          Pulse pulse = Pulse::None) {
  const int length = static_cast<int>(vector.size());
  const int id = bench.wrapper().dr_scan(mlg::shift_order(vector), capture, update, pulse);
  bench.wrapper_wait();
  return mlg::cells_from_wso(bench.wrapper().result(id), length);
}

// Compare the output pins with the output cells of a vector
void expect_output_pins(Bench& bench, const std::vector<int>& v, const std::string& when) {
  const std::vector<int> seen = read_pins(bench, false);
  for (size_t i = 0; i < v.size(); ++i) {
    if (bench.wrapper().model().cells()[i].input) continue;
    if (seen[i] != v[i])
      bench.fail(when + ": pin " + cell_name(bench, static_cast<int>(i)) + " is " + std::to_string(seen[i]) +
                 ", update stage " + std::to_string(v[i]));
  }
}

// Length of the register between wsi and wso, by a marker shifted through it
int measure_length(Bench& bench, int longest) {
  const std::vector<int> marker = {1, 1, 0, 1, 0, 0, 1, 1, 1, 0, 1, 0};
  std::vector<int> bits = marker;
  bits.resize(longest + 2 * marker.size(), 0);
  const int id = bench.wrapper().dr_scan(bits, false, false);
  bench.wrapper_wait();
  const auto& seen = bench.wrapper().result(id);
  for (size_t at = 0; at + marker.size() <= seen.size(); ++at)
    if (std::equal(marker.begin(), marker.end(), seen.begin() + static_cast<long>(at))) return static_cast<int>(at);
  return -1;
}

// Stop the core clock between accesses, for a test instruction
void enter_test_clocking(Bench& bench) {
  bench.run(4);
  bench.stop_clock();
}

// Back to functional mode: WS_BYPASS with clk stopped, then a core reset
// while clk starts again
void leave_test_clocking(Bench& bench) {
  bench.wrapper_load(WrapperInstruction::Bypass);
  bench.assert_reset();
  bench.start_clock();
  bench.run(10);
  bench.release_reset();
  bench.run(kResetGrace);
  bench.wait_init_done();
}

// Some functional traffic on every port, checked against the model
void functional_check(Bench& bench) {
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 2;
    s.height = 2;
    setup_channel(bench, c, s);
    send(bench, c, scene_image(bench.rng(), 32, 32));
  }
  bench.axi_queue_write(upload(bench, 64, 16));
  AxiRead r;
  r.addr = 64 * 8;
  r.len = 15;
  bench.axi_queue_read(r);
  finish(bench);
}

}  // namespace

// ---------------------------------------------------------------------------
// WIR, WBY and WBR: instructions read back, lengths and cell positions

HARNESS_TEST(wrapper_registers, 400000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  const int length = port.model().wbr_length();

  // the cell table against the figures of the specification
  const int n = kChannels;
  bench.require(length == 21 * n + 356, "WBR model has " + std::to_string(length) + " cells");
  bench.require(port.model().cell_index("pix_tready", 0) == 20 * n + 203, "first output cell");
  bench.require(port.model().cell_index("tlm_tready", 0) == 20 * n, "tlm_tready cell");
  bench.require(port.model().cell_index("axi_rready", 0) == 20 * n + 202, "axi_rready cell");
  bench.require(port.model().cell_index("irq_event", 0) == length - 1, "irq_event cell");

  // the instruction in force after the wrapper reset, by capture
  {
    const int id = port.ir_scan(0, true, false);
    bench.wrapper_wait();
    const auto& seen = port.result(id);
    bench.require(seen == std::vector<int>({0, 0, 0}), "WIR captures no WS_BYPASS after wrstn");
  }

  // Every opcode: read back the one before it by capture, and measure the
  // register between wsi and wso. clk stays stopped under test instructions.
  enter_test_clocking(bench);
  uint32_t previous = 0;
  for (uint32_t opcode : {1u, 2u, 3u, 4u, 5u, 6u, 7u, 0u, 5u, 3u, 1u, 4u, 2u, 0u}) {
    const int id = port.ir_scan(opcode, true, true);
    bench.wrapper_wait();
    std::vector<int> expect;
    for (int b = 0; b < mlg::kWirBits; ++b) expect.push_back(static_cast<int>((previous >> b) & 1));
    if (port.result(id) != expect)
      bench.fail("WIR capture after opcode " + std::to_string(previous) + " does not read it back");
    bench.require(bench.wrapper_instruction() == mlg::wrapper_decode(opcode), "WIR update not seen");
    const int want = port.model().data_register_length();
    const int seen = measure_length(bench, length);
    if (seen != want)
      bench.fail(std::string("register between wsi and wso under opcode ") + std::to_string(opcode) + " (" +
                 mlg::wrapper_name(mlg::wrapper_decode(opcode)) + ") has " + std::to_string(seen) + " cells, expected " +
                 std::to_string(want));
    previous = opcode;
  }

  // WBY captures zero and delays by one
  {
    const std::vector<int> bits = {1, 1, 0, 1, 0, 0, 1, 0, 1, 1};
    const int id = port.dr_scan(bits, true, false);
    bench.wrapper_wait();
    std::vector<int> expect = {0};
    expect.insert(expect.end(), bits.begin(), bits.end() - 1);
    bench.require(port.result(id) == expect, "WBY does not capture 0 and shift by one");
  }

  // WBR after wrstn: every shift stage clear
  bench.wrapper_load(WrapperInstruction::Preload);
  {
    const std::vector<int> seen = wbr_scan(bench, std::vector<int>(length, 0), false, false);
    for (int i = 0; i < length; ++i)
      if (seen[i] != 0) bench.fail("WBR cell " + cell_name(bench, i) + " not cleared by wrstn");
  }

  leave_test_clocking(bench);
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// WS_PRELOAD and WS_EXTEST: every output pin from its cell, every input pin
// captured in its cell

HARNESS_TEST(wrapper_extest, 400000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  const auto& cells = port.model().cells();
  const int length = port.model().wbr_length();
  std::vector<int> inputs, outputs;
  for (int i = 0; i < length; ++i) (cells[i].input ? inputs : outputs).push_back(i);

  enter_test_clocking(bench);
  const std::vector<int> before = read_pins(bench, false);

  // WS_PRELOAD changes nothing at the pins
  bench.wrapper_load(WrapperInstruction::Preload);
  std::vector<int> preload = random_vector(bench);
  wbr_scan(bench, preload, true, true);
  const std::vector<int> after = read_pins(bench, false);
  for (int i : outputs)
    if (after[i] != before[i]) bench.fail("WS_PRELOAD changed output pin " + cell_name(bench, i));

  // WS_EXTEST drives the preloaded values at the update edge of the WIR
  bench.wrapper_load(WrapperInstruction::Extest);
  expect_output_pins(bench, preload, "WS_EXTEST after WS_PRELOAD");

  // Walk a one through the output cells and the input pins at once, then
  // random vectors. One clk pulse follows every update, before the capture.
  const int steps = static_cast<int>(std::max(inputs.size(), outputs.size()));
  for (int k = 0; k < steps + 8; ++k) {
    std::vector<int> load, drive;
    if (k < steps) {
      load = one_hot(length, k < static_cast<int>(outputs.size()) ? outputs[k] : -1);
      drive = one_hot(length, k < static_cast<int>(inputs.size()) ? inputs[k] : -1);
    } else {
      load = random_vector(bench);
      drive = random_vector(bench);
    }
    write_input_pins(bench, drive);
    const std::vector<int> seen = wbr_scan(bench, load, true, true, Pulse::BeforeCapture);
    for (int i : inputs)
      if (seen[i] != drive[i])
        bench.fail("WS_EXTEST captured " + std::to_string(seen[i]) + " in input cell " + cell_name(bench, i) +
                   ", pin driven " + std::to_string(drive[i]) + " (step " + std::to_string(k) + ")");
    expect_output_pins(bench, load, "WS_EXTEST step " + std::to_string(k));
  }
  bench.require(bench.clock_pulses() >= static_cast<uint64_t>(steps), "stimulus: no clk pulses given");

  write_input_pins(bench, std::vector<int>(length, 0));
  leave_test_clocking(bench);
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// W_CLAMP: outputs held from the update stages while WBY is selected

HARNESS_TEST(wrapper_clamp, 400000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  enter_test_clocking(bench);

  bench.wrapper_load(WrapperInstruction::Preload);
  const std::vector<int> clamp = random_vector(bench);
  wbr_scan(bench, clamp, false, true);
  bench.wrapper_load(WrapperInstruction::Clamp);
  expect_output_pins(bench, clamp, "W_CLAMP");

  // WBY shifts, the core is clocked with changing input pins, the outputs stay
  for (int round = 0; round < 6; ++round) {
    write_input_pins(bench, random_vector(bench));
    std::vector<int> bits(16);
    for (auto& b : bits) b = static_cast<int>(bench.rng()() & 1);
    const int id = port.dr_scan(bits, true, true, Pulse::BeforeCapture);
    bench.wrapper_wait();
    std::vector<int> expect = {0};
    expect.insert(expect.end(), bits.begin(), bits.end() - 1);
    bench.require(port.result(id) == expect, "W_CLAMP does not select WBY");
    expect_output_pins(bench, clamp, "W_CLAMP round " + std::to_string(round));
  }

  write_input_pins(bench, std::vector<int>(port.model().wbr_length(), 0));
  leave_test_clocking(bench);
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// WS_INTEST_RING: APB writes and reads through the ring, one clk pulse per
// update, against the model

namespace {

struct RingApb {
  bool sel = false;
  bool enable = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
};

std::vector<int> ring_vector(Bench& bench, const RingApb& apb) {
  const mlg::WrapperModel& m = bench.wrapper().model();
  std::vector<int> v(m.wbr_length(), 0);
  auto put = [&](const char* port, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) v[m.cell_index(port, b)] = static_cast<int>((value >> b) & 1);
  };
  put("apb_psel", 1, apb.sel);
  put("apb_penable", 1, apb.enable);
  put("apb_pwrite", 1, apb.write);
  put("apb_paddr", 12, apb.addr);
  put("apb_pwdata", 32, apb.wdata);
  put("apb_pstrb", 4, bench.rng()() & 15);
  put("apb_pprot", 3, bench.rng()() & 7);
  return v;
}

uint64_t cells_value(Bench& bench, const std::vector<int>& v, const char* port, int width) {
  const mlg::WrapperModel& m = bench.wrapper().model();
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = v[m.cell_index(port, b)];
    if (bit == mlg::kUnknown) bench.fail(std::string("no capture in cell of ") + port);
    value |= static_cast<uint64_t>(bit) << b;
  }
  return value;
}

// One APB access through the ring: setup, access, idle, one clk pulse
// after each update. With Pulse::AfterCapture the core outputs of each
// vector's cycle are captured before its pulse, so the access cycle shows
// PREADY, PRDATA and PSLVERR. With Pulse::BeforeCapture, the order of the
// interface specification's example, the capture follows the pulse.
std::vector<int> ring_access_cells(Bench& bench, bool write, uint32_t addr, uint32_t wdata, Pulse pulse) {
  RingApb apb;
  apb.sel = true;
  apb.write = write;
  apb.addr = addr;
  apb.wdata = wdata;
  wbr_scan(bench, ring_vector(bench, apb), true, true, pulse);
  apb.enable = true;
  wbr_scan(bench, ring_vector(bench, apb), true, true, pulse);
  RingApb idle;
  idle.addr = static_cast<uint32_t>(bench.rng()() & 0xFFF);
  // pins that the ring must hide from the core
  write_input_pins(bench, random_vector(bench));
  return wbr_scan(bench, ring_vector(bench, idle), true, true, pulse);
}

std::pair<uint32_t, bool> ring_access(Bench& bench, bool write, uint32_t addr, uint32_t wdata) {
  const std::vector<int> seen = ring_access_cells(bench, write, addr, wdata, Pulse::AfterCapture);
  if (cells_value(bench, seen, "apb_pready", 1) != 1)
    bench.fail("WS_INTEST_RING: PREADY low in the access cycle of the access to " + std::to_string(addr));
  return {static_cast<uint32_t>(cells_value(bench, seen, "apb_prdata", 32)),
          cells_value(bench, seen, "apb_pslverr", 1) != 0};
}

}  // namespace

HARNESS_TEST(wrapper_intest, 400000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  mlg::Model& model = bench.model();
  enter_test_clocking(bench);

  // idle APB in the update stages before the ring takes the core's inputs
  bench.wrapper_load(WrapperInstruction::Preload);
  wbr_scan(bench, ring_vector(bench, RingApb()), false, true);
  bench.wrapper_load(WrapperInstruction::IntestRing);
  wbr_scan(bench, ring_vector(bench, RingApb()), true, true, Pulse::AfterCapture);

  struct Access {
    bool write;
    uint32_t addr;
  };
  const uint32_t seed_reg = enc_reg(0, 0x60);
  const std::vector<Access> accesses = {
      {false, 0x000}, {false, 0x004}, {true, 0x024}, {false, 0x024}, {true, seed_reg}, {false, seed_reg},
      {true, 0x02C},  {false, 0x02C}, {true, 0x024}, {false, 0x024}, {false, 0x010},   {true, 0x011},
      {false, 0x011}, {true, ch_reg(0, 0x18)},     {false, ch_reg(0, 0x18)},
  };
  for (const Access& a : accesses) {
    uint32_t data = static_cast<uint32_t>(bench.rng()());
    if (a.addr == ch_reg(0, 0x18)) data = static_cast<uint32_t>((1 + bench.rng()() % 8) | ((1 + bench.rng()() % 4) << 8));
    const auto [rdata, slverr] = ring_access(bench, a.write, a.addr, data);
    if (a.write) {
      model.apb_write(bench.cycle(), a.addr, data, slverr);
    } else {
      if (slverr) bench.fail("WS_INTEST_RING: read of " + std::to_string(a.addr) + " answered with PSLVERR");
      model.apb_read(bench.cycle(), a.addr, rdata);
    }
    if (!model.errors().empty()) bench.fail("WS_INTEST_RING: model: " + model.errors().front());
  }
  bench.require(port.model().instruction() == WrapperInstruction::IntestRing, "left WS_INTEST_RING");

  // Capture after the pulse: the interrupt level follows an enable write, a
  // refused write that sets the CONFIG cause, and its W1C clear
  struct Step {
    uint32_t addr;
    uint32_t data;
    bool refused;
  };
  const std::vector<Step> steps = {
      {0x024, 0x040, false}, {ch_reg(0, 0x00), 0x11, true}, {0x020, 0x040, false}, {ch_reg(0, 0x08), 0, true},
      {0x024, 0x000, false}, {0x024, 0x040, false},          {0x020, 0x040, false},
  };
  for (const Step& st : steps) {
    ring_access_cells(bench, true, st.addr, st.data, Pulse::BeforeCapture);
    model.apb_write(bench.cycle(), st.addr, st.data, st.refused);
    if (!model.errors().empty()) bench.fail("WS_INTEST_RING: model: " + model.errors().front());
    RingApb idle;
    const std::vector<int> seen = wbr_scan(bench, ring_vector(bench, idle), true, true, Pulse::BeforeCapture);
    const bool irq = cells_value(bench, seen, "irq_error", 1) != 0;
    if (irq != model.irq_error())
      bench.fail("WS_INTEST_RING: irq_error captured " + std::to_string(irq) + " after the write of " +
                 std::to_string(st.data) + " to " + std::to_string(st.addr) + ", model " +
                 std::to_string(model.irq_error()));
  }

  write_input_pins(bench, std::vector<int>(port.model().wbr_length(), 0));
  leave_test_clocking(bench);
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// W_SAFE under traffic on every port

namespace {

// Handshakes waiting at the pins, counted where W_SAFE starts or ends
struct Pending {
  enum { Pixels, Downlink, Aw, W, B, Ar, R, Apb, Kinds };
  uint64_t entered[Kinds] = {};
  uint64_t left[Kinds] = {};
  bool now[Kinds] = {};
  bool held[Kinds] = {};
  bool was_safe = false;

  // A transfer caught at the entry still waits at the exit, although W_SAFE
  // hides the valid of an output at the pins meanwhile
  void watch(Bench& bench) {
    const Vmlg_top& t = bench.top();
    const bool safe = bench.safe_possible();
    if (safe != was_safe) {
      for (int k = 0; k < Kinds; ++k) {
        if (safe) {
          entered[k] += now[k] ? 1 : 0;
          held[k] = now[k];
        } else {
          left[k] += (now[k] || held[k]) ? 1 : 0;
        }
      }
    }
    was_safe = safe;
    now[Pixels] = t.pix_tvalid != 0;
    now[Downlink] = t.tlm_tvalid;
    now[Aw] = t.axi_awvalid;
    now[W] = t.axi_wvalid;
    now[B] = t.axi_bvalid;
    now[Ar] = t.axi_arvalid;
    now[R] = t.axi_rvalid;
    now[Apb] = t.apb_psel;
  }

  void require_all(Bench& bench) const {
    static const char* names[] = {"pixel", "downlink", "AW", "W", "B", "AR", "R", "APB"};
    std::string counts = "W_SAFE entries and exits with a transfer waiting:";
    for (int k = 0; k < Kinds; ++k)
      counts += std::string(" ") + names[k] + " " + std::to_string(entered[k]) + "/" + std::to_string(left[k]);
    bench.note(counts);
    for (int k = 0; k < Kinds; ++k)
      if (entered[k] == 0 || left[k] == 0)
        bench.fail(std::string("stimulus: W_SAFE never entered and left with a ") + names[k] + " transfer waiting (" +
                   std::to_string(entered[k]) + " entries, " + std::to_string(left[k]) + " exits)");
  }
};

void queue_traffic(Bench& bench, int frames, int size = 64) {
  for (int c = 0; c < kChannels; ++c)
    for (int f = 0; f < frames; ++f) {
      FrameOptions opt;
      opt.bubble_p = 0.05;
      opt.gap_before = static_cast<uint32_t>(bench.rng()() % 64);
      send(bench, c, scene_image(bench.rng(), size, size), opt);
    }
}

// Bursts inside the shadow half of channel 0, which no tile touches while
// aging is off. Writes go to its lower half and reads to its upper half,
// because a read that overlaps a write to the same word may see either.
int shadow_burst_start(Bench& bench, int beats, bool upper) {
  const int quarter = bench.model().partition_words(0) / 4;
  const int base = bench.model().partition_first_word(0) + (upper ? 3 : 2) * quarter;
  const int placed = base + static_cast<int>(bench.rng()() % static_cast<uint64_t>(quarter - beats));
  return (placed / 512 != (placed + beats - 1) / 512) ? (placed / 512) * 512 : placed;
}

void queue_bursts(Bench& bench, int count, std::vector<std::pair<int, int>>& uploaded, int longest = 16) {
  for (int i = 0; i < count; ++i) {
    const int beats = 1 + static_cast<int>(bench.rng()() % static_cast<uint64_t>(longest));
    const int start = shadow_burst_start(bench, beats, false);
    bench.axi_queue_write(upload(bench, start, beats));
    uploaded.push_back({start, beats});
    AxiRead r;
    r.id = static_cast<uint32_t>(bench.rng()() & 15);
    r.len = static_cast<int>(bench.rng()() % static_cast<uint64_t>(longest));
    r.addr = static_cast<uint32_t>(shadow_burst_start(bench, r.len + 1, true)) * 8;
    bench.axi_queue_read(r);
  }
}

void random_apb(Bench& bench) {
  static const uint32_t readable[] = {0x000, 0x004, 0x010, 0x014, 0x018, 0x024, 0x02C};
  const uint64_t pick = bench.rng()() % 10;
  if (pick < 6) {
    bench.apb_read(readable[bench.rng()() % 7]);
  } else if (pick < 8) {
    bench.write_ok(0x02C, static_cast<uint32_t>(bench.rng()() & 0xFF));
  } else {
    bench.write_ok(0x024, static_cast<uint32_t>(bench.rng()() & 0x1FF));
  }
}

}  // namespace

HARNESS_TEST(wrapper_safe, 3000000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  // small frames and a generous token rate, so packets are frequent
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 2;
    s.height = 2;
    s.token_rate = 0x8000;
    s.token_depth = 4096;
    setup_channel(bench, c, s);
  }
  bool slow = false;
  bench.set_sink([&bench, &slow](uint64_t) { return (bench.rng()() % 8) < (slow ? 1u : 6u); });
  Pending pending;
  bench.on_edge = [&] { pending.watch(bench); };

  // data for the reads to find
  std::vector<std::pair<int, int>> uploaded;
  const int quarter = bench.model().partition_words(0) / 4;
  const int read_base = bench.model().partition_first_word(0) + 3 * quarter;
  for (int word = read_base; word < read_base + quarter; word += 64) {
    bench.axi_queue_write(upload(bench, word, 64));
    uploaded.push_back({word, 64});
  }
  bench.axi_wait_idle(100000);

  for (int round = 0; round < 8; ++round) {
    // slow rounds keep B, R and the downlink waiting for their ready, and
    // the last rounds send one-beat bursts back to back to catch AW and AR
    slow = round % 2 == 1;
    const bool short_bursts = round >= 6;
    bench.set_axi_ready_probability(slow ? 0.1 : 0.9);
    queue_traffic(bench, 6, 32);
    queue_bursts(bench, short_bursts ? 150 : 24, uploaded, short_bursts ? 1 : 16);

    // W_SAFE in and out at many offsets, short and long
    for (int i = 0; i < (short_bursts ? 60 : 24); ++i) {
      port.wait_cycles(1 + static_cast<int>(bench.rng()() % 40));
      port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Safe));
      port.wait_cycles(1 + static_cast<int>(bench.rng()() % (i % 4 == 0 ? 200 : 12)));
      port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Bypass));
    }
    // WS_PRELOAD shifts and updates under traffic without leaving functional mode
    port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Preload));
    port.dr_scan(mlg::shift_order(random_vector(bench)), true, true);
    port.ir_scan(mlg::wrapper_opcode(WrapperInstruction::Bypass));
    while (!port.idle()) {
      random_apb(bench);
      bench.run(bench.rng()() % 24);
    }
    bench.run(200);
  }
  // AW and AR are rarely waiting by chance, because the window accepts them
  // at once when idle, so bursts start at each edge around the switch. The
  // WIR update is normally seen coming one clk edge ahead. Its wrck edge
  // comes a quarter of a wrck period after the controls, less than one clk
  // period, so an update can also pass between two clk edges, and it is
  // then taken at the edge after it.
  bench.set_axi_ready_probability(0.9);
  for (int offset = 0; offset < 4; ++offset)
    for (WrapperInstruction at : {WrapperInstruction::Safe, WrapperInstruction::Bypass}) {
      bench.axi_wait_idle(200000);
      bool armed = true;
      bool started = false;
      int countdown = -1;
      WrapperInstruction last = bench.wrapper_instruction();
      bench.on_edge = [&, offset, at] {
        pending.watch(bench);
        const WrapperInstruction now = bench.wrapper_instruction();
        if (armed && now == at && last != at) {
          armed = false;
          countdown = std::max(offset - 1, 0);
        }
        last = now;
        if (armed && port.wir_update_next() && now != at) {
          armed = false;
          countdown = offset;
        }
        if (countdown == 0) {
          queue_bursts(bench, 1, uploaded, 2);
          started = true;
        }
        if (countdown >= 0) --countdown;
      };
      bench.wrapper_load(WrapperInstruction::Safe);
      bench.run(20);
      bench.wrapper_load(WrapperInstruction::Bypass);
      bench.run(20);
      bench.require(started, "stimulus: no burst started at the W_SAFE switch");
    }
  bench.on_edge = nullptr;
  pending.require_all(bench);
  finish(bench);
  for (const auto& [word, beats] : uploaded) bench.readback(word, beats);
  finish(bench);
}

// ---------------------------------------------------------------------------
// APB accesses started while W_SAFE holds the bus complete exactly once
// after it ends

namespace {

void enter_safe(Bench& bench) {
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(kSelectSyncCycles + 2);
  bench.require(bench.safe_certain(), "W_SAFE not in force");
}

// W_SAFE ends while the next APB access waits
void queue_safe_exit(Bench& bench, int wrck_cycles) {
  bench.wrapper().wait_cycles(wrck_cycles);
  bench.wrapper().ir_scan(mlg::wrapper_opcode(WrapperInstruction::Bypass));
}

}  // namespace

HARNESS_TEST(wrapper_safe_apb, 600000) {
  start(bench);
  const int first = bench.model().partition_first_word(0);
  for (int i = 0; i < 4; ++i) bench.axi_queue_write(upload(bench, first + 64 * i, 64));
  bench.axi_wait_idle(20000);

  // CTRL.CLEAR while held: a second execution would be refused and set the
  // CONFIG cause, a lost one would leave the uploaded words
  enter_safe(bench);
  queue_safe_exit(bench, 30);
  const uint64_t held_from = bench.cycle();
  bench.write_ok(ch_reg(0, 0x00), 0x10);
  bench.require(bench.cycle() > held_from + 30 * 3, "stimulus: the CLEAR write was not held");
  bench.wait_until([&] { return ((bench.apb_peek(ch_reg(0, 0x04)) >> 5) & 1) == 0; }, 200000, "clear to finish");
  bench.model().channel_idle(0);
  bench.check_registers();

  // a read, a refused write and a W1C write, each held
  bench.write_ok(enc_reg(0, 0x60), 0x1234ABCD);
  enter_safe(bench);
  queue_safe_exit(bench, 11);
  bench.apb_read(enc_reg(0, 0x60));
  enter_safe(bench);
  queue_safe_exit(bench, 7);
  bench.write_refused(ch_reg(0, 0x00), 0x11);
  bench.apb_read(0x020);
  enter_safe(bench);
  queue_safe_exit(bench, 19);
  bench.write_ok(0x020, 0x40);
  bench.apb_read(0x020);

  // held across a core reset: the access waits for W_SAFE, not for the reset
  enter_safe(bench);
  bench.assert_reset();
  bench.run(6);
  bench.release_reset();
  queue_safe_exit(bench, 5);
  bench.apb_read(0x000);
  bench.wait_init_done();
  finish(bench);
}

// ---------------------------------------------------------------------------
// Each reset alone in mid-traffic

HARNESS_TEST(wrapper_resets, 2000000) {
  start(bench);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    setup_channel(bench, c, s);
  }
  bench.set_sink([&bench](uint64_t) { return (bench.rng()() & 7) != 0; });
  std::vector<std::pair<int, int>> uploaded;
  queue_traffic(bench, 2);
  queue_bursts(bench, 16, uploaded);
  bench.run(3000);

  // wrstn alone in WS_BYPASS: nothing changes for the core
  bench.note("wrstn in WS_BYPASS");
  bench.assert_wrapper_reset();
  bench.run(9);
  bench.release_wrapper_reset();
  bench.run(kSelectSyncCycles + 6);
  bench.apb_read(0x000);
  bench.run(2000);

  // wrstn alone under W_SAFE: forcing ends through the synchronizer, and
  // an access follows in the first cycle after
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(300);
  bench.note("wrstn under W_SAFE");
  bench.assert_wrapper_reset();
  bench.run(5);
  bench.release_wrapper_reset();
  bench.wrapper().wait_cycles(1);
  bench.wrapper_wait();
  queue_bursts(bench, 2, uploaded);
  bench.apb_read(0x004);
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(100);
  bench.note("short wrstn under W_SAFE, APB access at once");
  bench.assert_wrapper_reset();
  bench.apb_read(0x010);
  bench.release_wrapper_reset();
  bench.run(500);
  finish(bench);
  for (const auto& [word, beats] : uploaded) bench.readback(word, beats);
  uploaded.clear();

  // rst_n alone under W_SAFE: the instruction stays and nothing is accepted
  // until W_SAFE ends; every port has an access waiting at reset release
  queue_traffic(bench, 1);
  bench.run(1500);
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(40);
  bench.note("rst_n under W_SAFE");
  bench.assert_reset();
  bench.run(7);
  bench.release_reset();
  for (int c = 0; c < kChannels; ++c) send(bench, c, scene_image(bench.rng(), 64, 64));
  queue_bursts(bench, 2, uploaded);
  const uint64_t accepted = bench.accepted(0);
  bench.run(400);
  bench.require(bench.wrapper_instruction() == WrapperInstruction::Safe, "W_SAFE lost in a core reset");
  bench.require(bench.accepted(0) == accepted, "a pixel was accepted under W_SAFE after a core reset");
  queue_safe_exit(bench, 3);
  bench.apb_read(0x000);
  bench.wait_init_done();
  finish(bench);
  for (const auto& [word, beats] : uploaded) bench.readback(word, beats);
  uploaded.clear();

  // rst_n alone keeps the WBR update stages
  bench.note("rst_n under WS_PRELOAD");
  bench.wrapper_load(WrapperInstruction::Preload);
  const std::vector<int> kept = random_vector(bench);
  wbr_scan(bench, kept, false, true);
  bench.assert_reset();
  bench.run(6);
  bench.release_reset();
  bench.run(20);
  enter_test_clocking(bench);
  bench.wrapper_load(WrapperInstruction::Extest);
  expect_output_pins(bench, kept, "WS_EXTEST after a core reset");

  // wrstn alone from a test instruction: the pins go back to the core at
  // once, here a core in reset with every valid and ready low
  bench.assert_reset();
  wbr_scan(bench, std::vector<int>(bench.wrapper().model().wbr_length(), 1), false, true);
  bench.require(bench.top().tlm_tvalid && bench.top().axi_rvalid && bench.top().irq_event,
                "WS_EXTEST does not drive the output pins");
  bench.note("wrstn under WS_EXTEST");
  bench.assert_wrapper_reset();
  const Vmlg_top& t = bench.top();
  if (t.pix_tready || t.tlm_tvalid || t.axi_awready || t.axi_wready || t.axi_bvalid || t.axi_arready ||
      t.axi_rvalid || t.apb_pready || t.irq_error || t.irq_event)
    bench.fail("a valid, ready or interrupt pin stays high after wrstn ended WS_EXTEST");
  bench.release_wrapper_reset();
  bench.start_clock();
  bench.run(10);
  bench.release_reset();
  bench.run(kResetGrace);
  bench.wait_init_done();
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// wrstn pulses between two edges of wrck, with no wrck edge while low

HARNESS_TEST(wrapper_reset_pulse, 600000) {
  start(bench);
  WrapperPort& port = bench.wrapper();
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    setup_channel(bench, c, s);
  }
  std::vector<std::pair<int, int>> uploaded;
  queue_traffic(bench, 1);
  queue_bursts(bench, 8, uploaded);
  bench.run(2000);

  // under W_SAFE, in mid-traffic
  bench.wrapper_load(WrapperInstruction::Safe);
  bench.run(200);
  bench.pulse_wrapper_reset();
  bench.apb_read(0x000);
  bench.run(200);
  const int id = port.ir_scan(0, true, false);
  bench.wrapper_wait();
  bench.require(port.result(id) == std::vector<int>({0, 0, 0}), "WIR not WS_BYPASS after a short wrstn");

  // under WS_PRELOAD: every stage cleared
  bench.wrapper_load(WrapperInstruction::Preload);
  wbr_scan(bench, random_vector(bench), false, true);
  bench.pulse_wrapper_reset();
  bench.wrapper_load(WrapperInstruction::Preload);
  const std::vector<int> seen = wbr_scan(bench, std::vector<int>(port.model().wbr_length(), 0), false, false);
  for (int i = 0; i < port.model().wbr_length(); ++i)
    if (seen[i] != 0) bench.fail("WBR cell " + cell_name(bench, i) + " not cleared by a short wrstn");
  bench.wrapper_load(WrapperInstruction::Bypass);
  finish(bench);
  for (const auto& [word, beats] : uploaded) bench.readback(word, beats);

  // under WS_EXTEST with clk stopped and the core in reset
  enter_test_clocking(bench);
  bench.wrapper_load(WrapperInstruction::Preload);
  wbr_scan(bench, std::vector<int>(port.model().wbr_length(), 1), false, true);
  bench.wrapper_load(WrapperInstruction::Extest);
  bench.assert_reset();
  bench.pulse_wrapper_reset();
  const Vmlg_top& t = bench.top();
  if (t.pix_tready || t.tlm_tvalid || t.axi_awready || t.axi_wready || t.axi_bvalid || t.axi_arready ||
      t.axi_rvalid || t.apb_pready || t.irq_error || t.irq_event)
    bench.fail("a valid, ready or interrupt pin stays high after a short wrstn ended WS_EXTEST");
  bench.start_clock();
  bench.run(10);
  bench.release_reset();
  bench.run(kResetGrace);
  bench.wait_init_done();
  functional_check(bench);
}

// ---------------------------------------------------------------------------
// The wrapper starts from random state, which wrstn clears

HARNESS_TEST(wrapper_random_start, 400000) {
  WrapperPort& port = bench.wrapper();
  bench.reset(10);
  const int id = port.ir_scan(0, true, false);
  bench.wrapper_wait();
  bench.require(port.result(id) == std::vector<int>({0, 0, 0}), "WIR not WS_BYPASS after wrstn");
  bench.require(measure_length(bench, port.model().wbr_length()) == 1, "WBY not selected after wrstn");
  bench.wrapper_load(WrapperInstruction::Preload);
  const std::vector<int> seen = wbr_scan(bench, random_vector(bench), false, false);
  for (int i = 0; i < port.model().wbr_length(); ++i)
    if (seen[i] != 0) bench.fail("WBR cell " + cell_name(bench, i) + " not cleared by wrstn");
  bench.wrapper_load(WrapperInstruction::Bypass);
  bench.wait_init_done();
  functional_check(bench);
}

}  // namespace harness
