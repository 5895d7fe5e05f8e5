// Drivers and monitors around the Verilated mlg_cmp_top, tied to the model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmlg_cmp_top.h"
#include "cmp_content.h"
#include "cmp_model.h"
#include "verilated.h"
#include "wrapper_port.h"

namespace cmpdv {

// Cycles after reset release in which outputs may still be held by the
// reset synchronizer
constexpr uint64_t kResetGrace = 8;
constexpr uint64_t kFirstAccessEdge = 4;
// Simulation time in 1/24 ns, so that clk (96 MHz) and wrck (25 MHz) both
// have whole half periods
constexpr uint64_t kClkHalfPeriod = 125;
constexpr uint64_t kWrckHalfPeriod = 480;
constexpr uint64_t kSelectSyncCycles = 2;
constexpr uint64_t kLatencyLimit = 40;

struct TestFailure {
  std::string reason;
};

// One beat for the tile driver, with idle cycles before it
struct TxBeat {
  cmp::Beat beat;
  uint32_t gap = 0;
};

// A packet as it was received and checked
struct Received {
  cmp::ExpectedPacket expect;
  std::vector<uint32_t> words;
  uint64_t first_edge = 0;  // edge after which the first word was presented
  uint64_t last_edge = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, uint64_t max_cycles);
  ~Bench();

  // time and failure
  void tick();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t timeout, const std::string& what);
  uint64_t cycle() const { return cycle_; }
  [[noreturn]] void fail(const std::string& reason);
  void require(bool ok, const std::string& reason) {
    if (!ok) fail(reason);
  }
  void note(const std::string& text);

  // reset
  void assert_reset(bool keep_apb = false);
  void release_reset();
  void reset(int low_cycles = 10);
  bool in_reset() const { return !reset_released_; }
  uint64_t reset_release_edge() const { return release_edge_; }
  void set_apb_strict(bool on) { apb_strict_ = on; }

  // APB
  void write(uint32_t addr, uint32_t data);
  void apb_begin_write(uint32_t addr, uint32_t data);
  void apb_end_write();
  bool apb_open() const { return apb_phase_ != ApbPhase::Idle && !apb_done_; }
  uint64_t apb_done_edge() const { return apb_done_edge_; }
  // A read compared with the model in the bits it predicts
  uint32_t read(uint32_t addr);
  uint32_t peek(uint32_t addr);
  // Every register against the model, once the block is quiet
  void check_registers();

  // tiles
  void queue(const std::vector<TxBeat>& beats);
  // A tile's beats with random bubbles of up to max_bubble cycles, taken
  // with probability bubble_p before each beat
  void send(const cmp::Tile& tile, double bubble_p = 0.0, uint32_t max_bubble = 3, uint32_t gap_before = 0);
  bool input_idle() const { return beats_.empty() && !have_beat_; }
  uint64_t stalls() const { return stalls_; }
  uint64_t beats_accepted() const { return beats_accepted_; }
  uint64_t last_beat_edge() const { return last_beat_edge_; }
  uint64_t last_descriptor_edge() const { return last_desc_edge_; }
  // Bubble-free run: every stall is counted from here
  void clear_stats();

  // packet output
  void set_sink(std::function<bool(uint64_t)> ready) { sink_ready_ = std::move(ready); }
  const std::vector<Received>& received() const { return received_; }
  uint64_t packets_cut() const { return receiver_.dropped(); }
  bool packet_open() const { return receiver_.open() && !cut_open_; }
  int open_words() const { return static_cast<int>(receiver_.open_words().size()); }
  bool output_presented() const { return expect_open_; }
  uint64_t max_latency() const { return max_latency_; }
  // Packets the independent decoder checked, when it is in the build
  uint64_t decoded() const { return decoded_; }
  uint64_t latency_samples() const { return latency_samples_; }
  std::function<void(const Received&)> on_packet;
  // Called after every edge, once transfers are handed on
  std::function<void()> on_edge;

  // Wait for every queued beat, packet and counter to settle
  void drain(uint64_t timeout = 200000);
  // drain, then compare every register and the interrupts
  void finish();

  cmp::Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  Vmlg_cmp_top& top() { return *top_; }

  // test wrapper
  harness::WrapperPort& wrapper() { return *wrapper_; }
  void wrapper_wait(uint64_t timeout_wrck = 400000);
  void wrapper_load(mlg::WrapperInstruction instruction);
  mlg::WrapperInstruction wrapper_instruction() const { return wrapper_instruction_; }
  uint64_t wrapper_change_cycle() const { return wrapper_change_cycle_; }
  bool safe_possible() const;
  bool safe_certain() const;
  void stop_clock();
  void start_clock();
  bool clock_running() const { return clock_running_; }
  uint64_t clock_pulses() const { return pulses_; }
  // Pins are driven by the test itself (wrapper tests under test clocking)
  void set_pins_owned(bool on) { pins_owned_ = on; }

 private:
  enum class ApbPhase { Idle, Setup, Access };

  void sample();
  void after_edge();
  void drive_tiles();
  void advance(uint64_t until);
  void wrck_event();
  void clock_pulse();
  void start_access(bool write, uint32_t addr, uint32_t data);
  void wait_access(const char* what);
  void check_word(uint32_t data, bool first, bool last);

  VerilatedContext* context_;
  std::unique_ptr<Vmlg_cmp_top> top_;
  cmp::Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  bool reset_released_ = false;
  uint64_t release_edge_ = 0;
  uint64_t reset_asserted_ = 0;
  bool apb_strict_ = false;

  // time and the wrapper
  uint64_t time_ = 0;
  uint64_t clk_rise_at_ = kClkHalfPeriod;
  bool clock_running_ = true;
  uint64_t wrck_event_at_ = kWrckHalfPeriod / 2;
  int wrck_phase_ = 0;
  bool wrstn_ = false;
  bool wrstn_release_pending_ = false;
  uint64_t wrck_seen_in_reset_ = 0;
  bool pins_owned_ = false;
  uint64_t pulses_ = 0;
  std::unique_ptr<harness::WrapperPort> wrapper_;
  mlg::WrapperInstruction wrapper_instruction_ = mlg::WrapperInstruction::Bypass;
  mlg::WrapperInstruction wrapper_previous_ = mlg::WrapperInstruction::Bypass;
  uint64_t wrapper_change_cycle_ = 0;

  // tile driver
  std::deque<TxBeat> beats_;
  bool have_beat_ = false;
  TxBeat current_;
  uint32_t wait_ = 0;
  bool til_fire_ = false;
  cmp::Beat fired_;
  uint64_t stalls_ = 0;
  uint64_t beats_accepted_ = 0;
  uint64_t last_beat_edge_ = 0;
  uint64_t last_desc_edge_ = 0;

  // APB master
  ApbPhase apb_phase_ = ApbPhase::Idle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
  bool apb_done_ = false, apb_fire_ = false, apb_held_ = false, apb_told_ = false;
  uint64_t apb_done_edge_ = 0;
  int apb_wait_ = 0;

  // packet sink
  std::function<bool(uint64_t)> sink_ready_;
  bool pkt_ready_ = true;
  bool pkt_fire_ = false;
  uint32_t pkt_word_ = 0;
  bool pkt_first_ = false, pkt_last_ = false;
  bool prev_stall_ = false;
  uint32_t prev_data_ = 0;
  bool prev_user_ = false, prev_last_ = false;
  cmp::Receiver receiver_;
  bool expect_open_ = false;
  bool cut_open_ = false;
  Received current_packet_;
  std::vector<Received> received_;
  uint64_t last_ready_low_ = 0;
  uint64_t output_idle_since_ = 0;
  uint64_t max_latency_ = 0;
  uint64_t decoded_ = 0;
  uint64_t latency_samples_ = 0;
  // tiles whose last beat met an idle output, by serial number
  std::map<uint64_t, bool> idle_at_last_beat_;
};

// Register offset of drop kind k
inline uint32_t drop_reg(int kind) { return cmp::kRegDrop0 + 4 * kind; }

}  // namespace cmpdv
