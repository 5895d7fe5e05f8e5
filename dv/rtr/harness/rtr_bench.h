// Drivers and monitors around the Verilated mlg_rtr_top, tied to the model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmlg_rtr_top.h"
#include "rtr_model.h"
#include "rtr_packets.h"
#include "verilated.h"
#include "wrapper_port.h"

namespace rtrdv {

constexpr int kInputs = RTR_HARNESS_INPUTS;
constexpr int kOutputs = RTR_HARNESS_OUTPUTS;
constexpr int kRingAddrW = RTR_HARNESS_RING_ADDR_W;
constexpr int kRingWords = 1 << kRingAddrW;

// Cycles after reset release in which outputs may still be held by the
// reset synchronizer
constexpr uint64_t kResetGrace = 8;
constexpr uint64_t kFirstAccessEdge = 4;
// Simulation time in 1/24 ns, so that clk (96 MHz) and wrck (25 MHz) both
// have whole half periods
constexpr uint64_t kClkHalfPeriod = 125;
constexpr uint64_t kWrckHalfPeriod = 480;
constexpr uint64_t kSelectSyncCycles = 2;
constexpr uint64_t kLatencyLimit = 10;

struct TestFailure {
  std::string reason;
};

// One input word with idle cycles before it
struct TxWord {
  rtr::Word word;
  uint32_t gap = 0;
};

// A packet as an output sent it
struct Sent {
  int output = 0;
  int input = 0;
  uint64_t serial = 0;
  int length = 0;
  bool poisoned = false;
  bool whole = false;
  uint64_t input_last_edge = 0;
  uint64_t presented = 0;  // edges before its first word was presented
  uint64_t first_edge = 0;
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
  void figure(const std::string& text);
  // Events of every port, printed when RTR_HARNESS_TRACE is set
  void trace(const std::string& text);

  // reset
  void assert_reset(bool keep_apb = false);
  void release_reset();
  void reset(int low_cycles = 10);
  bool in_reset() const { return !reset_released_; }
  uint64_t reset_release_edge() const { return release_edge_; }
  void set_apb_strict(bool on) { apb_strict_ = on; }

  // APB. A write is checked against the model's refusal rule.
  void write(uint32_t addr, uint32_t data);
  // A write whose refusal the test states
  void write_expect(uint32_t addr, uint32_t data, bool refused);
  void apb_begin_write(uint32_t addr, uint32_t data);
  void apb_end_write();
  bool apb_open() const { return apb_phase_ != ApbPhase::Idle && !apb_done_; }
  uint64_t apb_done_edge() const { return apb_done_edge_; }
  bool last_slverr() const { return apb_slverr_; }
  uint32_t read(uint32_t addr);
  uint32_t peek(uint32_t addr);
  void check_registers();

  // inputs
  void queue(int input, const std::vector<TxWord>& words);
  void send(int input, const std::vector<rtr::Word>& words, double bubble_p = 0.0, uint32_t max_bubble = 3,
            uint32_t gap_before = 0);
  // A well formed packet with the next serial of the input
  std::vector<uint32_t> packet(int input, uint16_t apid, int length);
  bool input_idle(int input) const { return inputs_[input].words.empty() && !inputs_[input].have; }
  bool inputs_idle() const;
  size_t input_backlog(int input) const { return inputs_[input].words.size(); }
  uint64_t stalls(int input) const { return inputs_[input].stalls; }
  uint64_t words_accepted(int input) const { return inputs_[input].accepted; }
  uint64_t last_word_edge(int input) const { return inputs_[input].last_edge; }
  bool ready_in(int input) const;
  bool valid_in(int input) const;
  void clear_stats();

  // outputs
  void set_sink(int output, std::function<bool(uint64_t)> ready) { outputs_[output].sink = std::move(ready); }
  void set_sinks(const std::function<bool(uint64_t)>& ready) {
    for (int o = 0; o < kOutputs; ++o) set_sink(o, ready);
  }
  const std::vector<Sent>& sent(int output) const { return outputs_[output].sent; }
  bool output_busy(int output) const { return outputs_[output].packet != nullptr; }
  bool output_valid(int output) const;
  bool output_ready(int output) const { return outputs_[output].ready; }
  uint64_t packets_cut(int output) const { return outputs_[output].receiver.dropped(); }
  uint64_t max_latency() const { return max_latency_; }
  uint64_t latency_samples() const { return latency_samples_; }
  // Service bound of the specification checked on every packet while the
  // output's ready stays high
  void set_service_check(bool on) { service_check_ = on; }
  uint64_t service_samples() const { return service_samples_; }
  double worst_service_ratio() const { return worst_service_ratio_; }
  std::function<void(const Sent&)> on_sent;
  std::function<void()> on_edge;

  // Wait for every queued word, packet and counter to settle
  void drain(uint64_t timeout = 400000);
  // drain, then compare every register and the interrupts
  void finish();

  rtr::Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  Vmlg_rtr_top& top() { return *top_; }

  // test wrapper
  harness::WrapperPort& wrapper() { return *wrapper_; }
  void wrapper_wait(uint64_t timeout_wrck = 400000);
  void wrapper_load(mlg::WrapperInstruction instruction);
  // wrstn alone: the WIR returns to WS_BYPASS at once
  void assert_wrapper_reset();
  void release_wrapper_reset();
  mlg::WrapperInstruction wrapper_instruction() const { return wrapper_instruction_; }
  uint64_t wrapper_change_cycle() const { return wrapper_change_cycle_; }
  bool safe_possible() const;
  bool safe_certain() const;
  void stop_clock();
  void start_clock();
  uint64_t clock_pulses() const { return pulses_; }
  void set_pins_owned(bool on) { pins_owned_ = on; }

 private:
  enum class ApbPhase { Idle, Setup, Access };

  struct InputDriver {
    std::deque<TxWord> words;
    bool have = false;
    TxWord current;
    uint32_t wait = 0;
    bool fire = false;
    rtr::Word fired;
    uint64_t stalls = 0;
    uint64_t accepted = 0;
    uint64_t last_edge = 0;
    uint32_t serial = 0;
  };

  struct OutputMonitor {
    std::function<bool(uint64_t)> sink;
    bool ready = true;
    bool fire = false;
    bool valid = false;
    uint32_t data = 0;
    bool first = false, poison = false, last = false;
    bool prev_stall = false;
    uint32_t prev_data = 0;
    bool prev_first = false, prev_poison = false, prev_last = false;
    rtr::Packet* packet = nullptr;
    std::vector<uint32_t> expect;
    size_t index = 0;
    bool flush_pending = false;
    uint64_t last_accept_edge = 0;
    uint64_t last_ready_low = 0;
    Sent current;
    std::vector<Sent> sent;
    rtr::Receiver receiver;
    // packets whose first word must come within the latency limit
    std::map<rtr::Packet*, uint64_t> latency_from;
    // last input edge after which each input's next packet waits
    std::array<uint64_t, rtr::kMaxInputs> last_end{};
  };

  void sample();
  void sample_output(int output, bool out_of_reset, bool safe);
  void after_edge();
  void after_output(int output, bool safe);
  void drive_inputs();
  void match_packet(int output);
  void advance(uint64_t until);
  void wrck_event();
  void clock_pulse();
  void start_access(bool write, uint32_t addr, uint32_t data);
  void wait_access(const char* what);

  VerilatedContext* context_;
  std::unique_ptr<Vmlg_rtr_top> top_;
  rtr::Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  bool reset_released_ = false;
  uint64_t release_edge_ = 0;
  uint64_t reset_asserted_ = 0;
  bool apb_strict_ = false;
  bool sample_safe_ = false;
  bool trace_ = false;
  uint64_t in_enable_edge_ = 0;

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

  std::array<InputDriver, kInputs> inputs_;
  std::array<OutputMonitor, kOutputs> outputs_;

  // APB master
  ApbPhase apb_phase_ = ApbPhase::Idle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
  bool apb_done_ = false, apb_fire_ = false, apb_held_ = false;
  bool apb_slverr_ = false;
  int apb_expect_ = -1;
  uint64_t apb_done_edge_ = 0;
  int apb_wait_ = 0;

  uint64_t max_latency_ = 0;
  uint64_t latency_samples_ = 0;
  bool service_check_ = false;
  uint64_t service_samples_ = 0;
  double worst_service_ratio_ = 0;
};

}  // namespace rtrdv
