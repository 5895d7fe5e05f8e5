// Drivers and monitors around the Verilated mlg_top, tied to the model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmlg_top.h"
#include "mlg_model.h"
#include "sram_access.h"
#include "verilated.h"
#include "weight_access.h"
#include "wrapper_port.h"

#ifndef HARNESS_CHANNELS
#define HARNESS_CHANNELS 4
#endif
#ifndef HARNESS_BANK_DEPTH
#define HARNESS_BANK_DEPTH 4096
#endif

namespace harness {

constexpr int kChannels = HARNESS_CHANNELS;
constexpr int kBankDepth = HARNESS_BANK_DEPTH;
constexpr int kTotalWords = kBankDepth * 8;
// Cycles after reset release in which outputs may still be held by the
// reset synchronizer
constexpr uint64_t kResetGrace = 8;
// The reset release is synchronized, so an access pending at release
// completes at the fourth edge after it and not before.
constexpr uint64_t kFirstAccessEdge = 4;
// Simulation time in 1/24 ns, so that clk (96 MHz) and wrck (25 MHz) both
// have whole half periods
constexpr uint64_t kClkHalfPeriod = 125;
constexpr uint64_t kWrckHalfPeriod = 480;
// The W_SAFE forcing switches just after the second clk edge that follows
// the wrck edge of the WIR update, or one edge later
constexpr uint64_t kSelectSyncCycles = 2;

struct TestFailure {
  std::string reason;
};

struct Beat {
  uint16_t data = 0;
  bool sof = false;
  bool eol = false;
  bool last = false;
  uint32_t gap = 0;  // idle cycles before this beat
};

struct AxiWrite {
  uint32_t id = 0;
  uint32_t addr = 0;
  int len = 0;
  int size = 3;
  int burst = 1;
  std::vector<uint64_t> data;
  std::vector<uint8_t> strb;
  int seen_resp = -1;
  uint64_t done_edge = 0;
};

struct AxiRead {
  uint32_t id = 0;
  uint32_t addr = 0;
  int len = 0;
  int size = 3;
  int burst = 1;
  std::vector<mlg::AxiBeat> seen;
  uint64_t done_edge = 0;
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

  // reset; with keep_apb an APB access in progress stays on the pins
  void assert_reset(bool keep_apb = false);
  void release_reset();
  void reset(int low_cycles = 10);
  bool in_reset() const { return !reset_released_; }
  // APB must work in the first cycle after reset release; tests of the reset
  // itself check that, the others start a few cycles later
  void set_apb_strict(bool on) { apb_strict_ = on; }
  uint64_t reset_release_edge() const { return release_edge_; }
  void wait_init_done(uint64_t timeout = 0);
  // The scrub walk starts at word 0 when the initial clear ends, one word per
  // interval at most, so it cannot be past this word yet
  int scrub_position_bound(int interval) const {
    return static_cast<int>((cycle_ - init_seen_) / static_cast<uint64_t>(interval)) + 1;
  }

  // APB
  bool apb_write(uint32_t addr, uint32_t data);
  // A write in two steps, so that a test can act while it is open: the
  // setup phase and the first access cycle, then the wait for PREADY
  void apb_begin_write(uint32_t addr, uint32_t data);
  bool apb_end_write();
  uint64_t apb_done_edge() const { return apb_done_edge_; }
  bool apb_open() const { return apb_phase_ == ApbPhase::Access && !apb_done_; }
  uint32_t apb_read(uint32_t addr);
  void write_ok(uint32_t addr, uint32_t data);
  void write_refused(uint32_t addr, uint32_t data);
  // A read the model cannot predict at this moment; no check
  uint32_t apb_peek(uint32_t addr);

  // pixel streams
  void queue(int ch, const std::vector<Beat>& beats);
  bool pixels_idle() const;
  bool pixels_idle(int ch) const;
  uint64_t stalls() const { return stalls_; }
  uint64_t accepted(int ch) const { return pix_accepted_[ch]; }
  uint64_t first_accept(int ch) const { return pix_first_[ch]; }
  uint64_t last_accept(int ch) const { return pix_last_[ch]; }
  void clear_pixel_stats();

  // downlink
  void set_sink(std::function<bool(uint64_t)> ready) { sink_ready_ = std::move(ready); }
  uint64_t packets(int ch) const { return packets_[ch]; }
  // Packets that the downlink receiver dropped open, because a start flag
  // came before their last word, and the words it holds of an open packet
  uint64_t packets_cut() const { return packets_cut_; }
  size_t open_packet_words() const { return tlm_words_.size(); }
  uint64_t downlink_busy_edge() const { return tlm_last_valid_; }

  // AXI
  void axi_queue_write(const AxiWrite& w);
  void axi_queue_read(const AxiRead& r);
  bool axi_idle() const;
  void axi_wait_idle(uint64_t timeout);
  const std::vector<AxiWrite>& axi_writes_done() const { return writes_done_; }
  const std::vector<AxiRead>& axi_reads_done() const { return reads_done_; }
  void set_axi_ready_probability(double p) { axi_ready_p_ = p; }
  void set_axi_model_check(bool on) { axi_model_check_ = on; }
  void readback(int first_word, int words);

  // quiescence and register checks
  void drain(uint64_t timeout = 400000);
  void check_registers();
  void check_irqs();
  // Compare every stored codeword with the model, when the SRAM is reachable
  void check_sram();
  // Compare every stored weight row with the model once its upsets are found
  void check_weight_sram();

  mlg::Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  SramAccess& sram() { return *sram_; }
  WeightAccess& weight_sram();
  Vmlg_top& top() { return *top_; }
  std::function<void()> on_edge;
  // Every complete downlink packet, before the model checks it
  std::function<void(const mlg::ObservedPacket&)> on_packet;

  // test wrapper
  WrapperPort& wrapper() { return *wrapper_; }
  // Run until the queued wrapper operations are done, on the running core
  // clock or, while it is stopped, on wrck alone
  void wrapper_wait(uint64_t timeout_wrck = 400000);
  void wrapper_load(mlg::WrapperInstruction instruction);
  void assert_wrapper_reset();
  // wrstn rises in the low phase of wrck, after at least one rising edge
  void release_wrapper_reset();
  // wrstn low for a moment between two edges of wrck
  void pulse_wrapper_reset();
  bool wrapper_in_reset() const { return !wrstn_; }
  mlg::WrapperInstruction wrapper_instruction() const { return wrapper_instruction_; }
  // cycle() at the wrck edge of the last WIR update or wrstn fall
  uint64_t wrapper_change_cycle() const { return wrapper_change_cycle_; }
  // The forcing of W_SAFE can be on at the pins, or is certainly on
  bool safe_possible() const;
  bool safe_certain() const;
  bool functional_certain() const;
  // Under test instructions the test controller stops clk and gives one
  // pulse per update; the port monitors and drivers pause meanwhile
  void stop_clock();
  void start_clock();
  bool clock_running() const { return clock_running_; }
  // The test controller may hold wrck low while the wrapper is idle in a
  // functional instruction. Long tests of the core do so, because every wrck
  // edge costs a full evaluation of the design.
  void hold_wrapper_clock(bool on);
  void set_pins_owned_by_wrapper(bool on) { pins_owned_ = on; }
  uint64_t clock_pulses() const { return pulses_; }

 private:
  void drive_inputs();
  void sample();
  void after_edge();
  void check_reset_outputs();
  void drive_pixels();
  void drive_apb();
  void drive_axi();
  void check_apb_late(uint32_t addr);
  void advance(uint64_t until);
  void wrck_event();
  void clock_pulse();
  void wait_apb_done(const char* what);
  void start_write(uint32_t addr, uint32_t data);

  VerilatedContext* context_;
  std::unique_ptr<Vmlg_top> top_;
  std::unique_ptr<SramAccess> sram_;
  std::unique_ptr<WeightAccess> weight_sram_;
  mlg::Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  bool reset_released_ = false;
  uint64_t release_edge_ = 0;
  uint64_t reset_asserted_ = 0;
  bool apb_strict_ = false;
  uint64_t init_seen_ = 0;
  bool apb_late_ = false;

  // time and the test wrapper
  uint64_t time_ = 0;
  uint64_t clk_rise_at_ = kClkHalfPeriod;
  bool clock_running_ = true;
  uint64_t wrck_event_at_ = kWrckHalfPeriod / 2;
  int wrck_phase_ = 0;  // next event: 0 drive, 1 rising edge, 2 falling edge
  bool wrck_held_ = false;
  bool wrstn_ = false;
  bool wrstn_release_pending_ = false;
  uint64_t wrck_seen_in_reset_ = 0;
  bool pins_owned_ = false;
  uint64_t pulses_ = 0;
  std::unique_ptr<WrapperPort> wrapper_;
  mlg::WrapperInstruction wrapper_instruction_ = mlg::WrapperInstruction::Bypass;
  mlg::WrapperInstruction wrapper_previous_ = mlg::WrapperInstruction::Bypass;
  uint64_t wrapper_change_cycle_ = 0;
  bool apb_held_ = false;
  bool apb_started_in_safe_ = false;
  uint64_t tlm_held_data_ = 0;

  // pixel drivers
  struct PixelLane {
    std::deque<Beat> beats;
    bool have = false;
    bool valid = false;
    Beat current;
    uint32_t wait = 0;
  };
  PixelLane lanes_[kChannels];
  bool pix_fire_[kChannels] = {};
  Beat pix_fired_[kChannels];
  uint64_t pix_accepted_[kChannels] = {};
  uint64_t pix_first_[kChannels] = {};
  uint64_t pix_last_[kChannels] = {};
  uint64_t stalls_ = 0;

  // APB master
  enum class ApbPhase { Idle, Setup, Access };
  ApbPhase apb_phase_ = ApbPhase::Idle;
  bool apb_is_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0;
  bool apb_done_ = false, apb_slverr_ = false;
  uint32_t apb_rdata_ = 0;
  uint64_t apb_done_edge_ = 0;
  int apb_wait_ = 0;
  bool apb_fire_ = false;
  bool apb_split_ = false;  // write begun by apb_begin_write
  bool apb_told_ = false;   // and already handed to the model

  // downlink sink
  std::function<bool(uint64_t)> sink_ready_;
  bool tlm_ready_ = true;
  bool tlm_prev_stall_ = false;
  uint32_t tlm_prev_data_ = 0;
  bool tlm_prev_last_ = false;
  bool tlm_prev_user_ = false;
  bool tlm_fire_ = false;
  uint32_t tlm_word_ = 0;
  bool tlm_last_ = false;
  bool tlm_user_ = false;
  std::vector<uint32_t> tlm_words_;
  uint64_t tlm_first_edge_ = 0;
  uint64_t tlm_last_valid_ = 0;
  uint64_t packets_[kChannels] = {};
  uint64_t packets_cut_ = 0;

  // AXI master
  std::deque<AxiWrite> write_queue_;
  std::deque<AxiRead> read_queue_;
  bool aw_active_ = false, w_active_ = false, b_wait_ = false;
  int w_beat_ = 0;
  bool ar_active_ = false, r_wait_ = false;
  int r_beat_ = 0;
  std::vector<mlg::AxiBeat> r_expect_;
  AxiWrite cur_write_;
  AxiRead cur_read_;
  bool aw_fire_ = false, w_fire_ = false, b_fire_ = false, ar_fire_ = false, r_fire_ = false;
  uint32_t b_id_ = 0, b_resp_ = 0, r_id_ = 0, r_resp_ = 0;
  uint64_t r_data_ = 0;
  bool r_last_ = false;
  bool b_prev_stall_ = false, r_prev_stall_ = false;
  uint64_t r_prev_data_ = 0;
  bool write_in_progress_ = false, read_in_progress_ = false;
  double axi_ready_p_ = 0.8;
  bool axi_model_check_ = true;
  std::vector<AxiWrite> writes_done_;
  std::vector<AxiRead> reads_done_;
};

// Frame and stream builders
struct Image {
  int w = 16;
  int h = 16;
  std::vector<uint16_t> pix;
  uint16_t at(int x, int y) const { return pix[static_cast<size_t>(y) * w + x]; }
};

Image random_image(std::mt19937_64& rng, int w, int h);
Image scene_image(std::mt19937_64& rng, int w, int h);
Image flat_image(int w, int h, uint16_t value);
// A random wave pattern in each tile. Plain noise gives tiles whose
// signatures share most band keys, so tests that need novel tiles use this.
Image texture_image(std::mt19937_64& rng, int w, int h);

enum class Defect { None, ShortLine, LongLine, EarlyEof, LateEof, SofInFrame, MissingSof };

struct FrameOptions {
  Defect defect = Defect::None;
  int defect_x = 0;
  int defect_y = 0;
  double bubble_p = 0.0;
  uint32_t max_bubble = 3;
  uint32_t gap_before = 0;
  bool upper_bits_noise = true;
};

std::vector<Beat> frame_beats(const Image& img, const FrameOptions& opt, std::mt19937_64& rng);

}  // namespace harness
