#include "bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace harness {

namespace {

template <typename T>
uint64_t get(const T& v) {
  return static_cast<uint64_t>(v);
}

template <typename T>
void set_bits(T& field, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  uint64_t v = static_cast<uint64_t>(field);
  v = (v & ~mask) | ((value << lsb) & mask);
  field = static_cast<T>(v);
}

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

}  // namespace

Bench::Bench(VerilatedContext* context, uint64_t seed, uint64_t max_cycles)
    : context_(context),
      top_(new Vmlg_top(context, "mlg_top")),
      sram_(make_sram_access(top_.get())),
      model_(mlg::Build{kChannels, kBankDepth}),
      rng_(seed),
      max_cycles_(max_cycles),
      wrapper_(new WrapperPort(kChannels)) {
  Vmlg_top& t = *top_;
  t.clk = 0;
  t.rst_n = 1;
  t.wrck = 0;
  t.wrstn = 1;
  t.wsi = 0;
  t.selectwir = 0;
  t.capturewr = 0;
  t.shiftwr = 0;
  t.updatewr = 0;
  t.pix_tdata = 0;
  t.pix_tuser = 0;
  t.pix_tlast = 0;
  t.pix_tvalid = 0;
  t.tlm_tready = 0;
  t.apb_paddr = 0;
  t.apb_psel = 0;
  t.apb_penable = 0;
  t.apb_pwrite = 0;
  t.apb_pwdata = 0;
  t.apb_pstrb = 0;
  t.apb_pprot = 0;
  t.axi_awid = 0;
  t.axi_awaddr = 0;
  t.axi_awlen = 0;
  t.axi_awsize = 0;
  t.axi_awburst = 0;
  t.axi_awvalid = 0;
  t.axi_wdata = 0;
  t.axi_wstrb = 0;
  t.axi_wlast = 0;
  t.axi_wvalid = 0;
  t.axi_bready = 0;
  t.axi_arid = 0;
  t.axi_araddr = 0;
  t.axi_arlen = 0;
  t.axi_arsize = 0;
  t.axi_arburst = 0;
  t.axi_arvalid = 0;
  t.axi_rready = 0;
  // Power-on reset: both reset pins fall before the first clock edge, so the
  // asynchronous resets act on the random start state at once. wrstn rises
  // after a few cycles of wrck.
  t.rst_n = 1;
  t.eval();
  t.rst_n = 0;
  t.wrstn = 0;
  t.eval();
  wrapper_->reset();
  wrstn_release_pending_ = true;
  wrapper_->on_instruction = [this](mlg::WrapperInstruction instruction) {
    wrapper_previous_ = wrapper_instruction_;
    wrapper_instruction_ = instruction;
    wrapper_change_cycle_ = cycle_;
  };
}

Bench::~Bench() { top_->final(); }

void Bench::fail(const std::string& reason) {
  // HARNESS_DUMP=1 lists every frame summary of the model, for debugging
  if (std::getenv("HARNESS_DUMP")) {
    for (int c = 0; c < kChannels; ++c)
      for (const auto& s : model_.summaries(c))
        std::printf("summary ch %d frame %u end %llu decision %d packet %d bp_drop %d tiles %d aborted %d\n", c,
                    s.frame_no, static_cast<unsigned long long>(s.end_edge), s.decision, s.packet_seen ? 1 : 0,
                    s.bp_dropped ? 1 : 0, s.rec.tiles, s.rec.aborted ? 1 : 0);
  }
  throw TestFailure{reason + " (cycle " + std::to_string(cycle_) + ")"};
}

void Bench::note(const std::string& text) { std::printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str()); }

// ---------------------------------------------------------------------------
// Clock

void Bench::advance(uint64_t until) {
  while (wrck_event_at_ < until && !(wrck_held_ && wrck_phase_ == 0)) {
    context_->timeInc(wrck_event_at_ - time_);
    time_ = wrck_event_at_;
    wrck_event();
  }
  context_->timeInc(until - time_);
  time_ = until;
}

// A held wrck stops low, after its falling edge
void Bench::hold_wrapper_clock(bool on) {
  if (on && (!wrstn_ || !wrapper_->idle() || wrapper_instruction_ != mlg::WrapperInstruction::Bypass))
    fail("wrck held while the wrapper is in reset, busy or out of WS_BYPASS");
  if (!on && wrck_held_) wrck_event_at_ = std::max(wrck_event_at_, time_ + 1);
  wrck_held_ = on;
}

void Bench::wrck_event() {
  Vmlg_top& t = *top_;
  WrapperPort& port = *wrapper_;
  switch (wrck_phase_) {
    case 0: {
      if (wrstn_release_pending_ && wrck_seen_in_reset_ >= 2) {
        t.wrstn = 1;
        wrstn_ = true;
        wrstn_release_pending_ = false;
      }
      const WrapperControls c = wrstn_ ? port.drive() : WrapperControls();
      t.wsi = c.wsi;
      t.selectwir = c.select;
      t.capturewr = c.capture;
      t.shiftwr = c.shift;
      t.updatewr = c.update;
      t.eval();
      if (c.pulse && clock_running_) fail("wrapper step asks for a clk pulse while the clock runs");
      if (c.pulse) clock_pulse();
      wrck_event_at_ += kWrckHalfPeriod / 2;
      wrck_phase_ = 1;
      break;
    }
    case 1:
      if (wrstn_) port.before_rise(t.wso);
      t.wrck = 1;
      t.eval();
      if (!wrstn_) ++wrck_seen_in_reset_;
      wrck_event_at_ += kWrckHalfPeriod;
      wrck_phase_ = 2;
      break;
    default:
      t.wrck = 0;
      t.eval();
      if (wrstn_) port.after_fall();
      if (!port.errors().empty()) fail("wrapper: " + port.errors().front());
      wrck_event_at_ += kWrckHalfPeriod / 2;
      wrck_phase_ = 0;
      break;
  }
}

// One pulse of the stopped core clock, inside the low phase of wrck
void Bench::clock_pulse() {
  Vmlg_top& t = *top_;
  context_->timeInc(kWrckHalfPeriod / 8);
  t.clk = 1;
  t.eval();
  context_->timeInc(kWrckHalfPeriod / 8);
  t.clk = 0;
  t.eval();
  time_ += kWrckHalfPeriod / 4;
  ++pulses_;
}

void Bench::stop_clock() {
  advance(clk_rise_at_ - kClkHalfPeriod);
  top_->clk = 0;
  top_->eval();
  clock_running_ = false;
}

void Bench::start_clock() {
  clock_running_ = true;
  clk_rise_at_ = time_ + 2 * kClkHalfPeriod;
}

void Bench::tick() {
  if (cycle_ >= max_cycles_) fail("cycle watchdog expired");
  if (!clock_running_) fail("tick while the core clock is stopped");
  advance(clk_rise_at_ - kClkHalfPeriod);
  top_->clk = 0;
  top_->eval();
  advance(clk_rise_at_);
  clk_rise_at_ += 2 * kClkHalfPeriod;
  if (pins_owned_) {
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    return;
  }
  sample();
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  after_edge();
  if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  if (context_->gotError()) fail("assertion or $error in the design");
  if (context_->gotFinish()) fail("simulation finished ($finish or $stop)");
  if (reset_released_ && model_.init_done_known_false() && cycle_ >= release_edge_ + kBankDepth)
    model_.set_init_either();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Bench::wait_until(const std::function<bool()>& done, uint64_t timeout, const std::string& what) {
  const uint64_t until = cycle_ + timeout;
  while (!done()) {
    if (cycle_ >= until) fail("timeout waiting for " + what);
    tick();
  }
}

// ---------------------------------------------------------------------------
// Sampling before the edge

void Bench::check_reset_outputs() {
  const Vmlg_top& t = *top_;
  if (get(t.pix_tready) || t.tlm_tvalid || t.apb_pready || t.axi_awready || t.axi_wready || t.axi_bvalid ||
      t.axi_arready || t.axi_rvalid || t.irq_error || t.irq_event)
    fail("a ready, valid or interrupt output is high while the core is in reset");
}

void Bench::sample() {
  Vmlg_top& t = *top_;
  const bool out_of_reset = reset_released_ && cycle_ >= release_edge_ + kResetGrace;
  // an asynchronous reset needs an edge to reach state that random init left unknown
  if (!reset_released_ && top_->rst_n == 0 && cycle_ >= reset_asserted_ + 2) check_reset_outputs();
  // W_SAFE: every handshake output and both interrupts low at the pins
  const bool safe = safe_possible();
  if (safe_certain()) {
    if (get(t.pix_tready) || t.tlm_tvalid || t.axi_awready || t.axi_wready || t.axi_bvalid || t.axi_arready ||
        t.axi_rvalid || t.irq_error || t.irq_event)
      fail("a valid, ready or interrupt output is high at the pins under W_SAFE");
  }
  if (safe && apb_phase_ != ApbPhase::Idle) apb_held_ = true;

  // pixel handshakes
  const uint64_t ready = get(t.pix_tready);
  for (int c = 0; c < kChannels; ++c) {
    const bool r = (ready >> c) & 1;
    pix_fire_[c] = reset_released_ && lanes_[c].valid && r;
    if (pix_fire_[c]) pix_fired_[c] = lanes_[c].current;
    if (out_of_reset && !r && !safe) {
      ++stalls_;
      fail("pix_tready[" + std::to_string(c) + "] low out of reset");
    }
  }

  // APB
  apb_fire_ = false;
  if (apb_phase_ == ApbPhase::Access) {
    if (t.apb_pready) {
      apb_fire_ = true;
      apb_slverr_ = t.apb_pslverr;
      apb_rdata_ = t.apb_prdata;
    } else if (apb_wait_ == 0 && reset_released_ && !apb_held_) {
      if (apb_strict_ || cycle_ >= release_edge_ + kResetGrace) apb_late_ = true;
    }
    ++apb_wait_;
  }

  // downlink
  // W_SAFE takes tvalid away at the pins, and the word the core still holds
  // must come back unchanged when it ends
  const bool tvalid = t.tlm_tvalid;
  const bool tlm_gap = tlm_prev_stall_ && !tvalid && safe;
  if (tlm_prev_stall_ && !tlm_gap &&
      (!tvalid || t.tlm_tdata != tlm_prev_data_ || t.tlm_tlast != tlm_prev_last_ || t.tlm_tuser != tlm_prev_user_))
    fail("downlink changed tvalid, tdata, tlast or tuser while stalled");
  tlm_fire_ = tvalid && tlm_ready_ && reset_released_;
  tlm_word_ = t.tlm_tdata;
  tlm_last_ = t.tlm_tlast;
  tlm_user_ = t.tlm_tuser;
  if (!tlm_gap) {
    tlm_prev_stall_ = tvalid && !tlm_ready_ && reset_released_;
    tlm_prev_data_ = t.tlm_tdata;
    tlm_prev_last_ = t.tlm_tlast;
    tlm_prev_user_ = t.tlm_tuser;
  }
  if (tvalid) tlm_last_valid_ = cycle_;

  // AXI
  const bool init_floor = !reset_released_ || cycle_ < release_edge_ + kBankDepth;
  if (init_floor && (t.axi_awready || t.axi_arready) && reset_released_)
    fail("AXI AWREADY or ARREADY high before the initial clear can have finished");
  if (write_in_progress_ && !aw_active_ && t.axi_awready) fail("AWREADY high while a write burst is in progress");
  if (read_in_progress_ && !ar_active_ && t.axi_arready) fail("ARREADY high while a read burst is in progress");
  const bool b_gap = b_prev_stall_ && !t.axi_bvalid && safe;
  const bool r_gap = r_prev_stall_ && !t.axi_rvalid && safe;
  if (b_prev_stall_ && !b_gap && (!t.axi_bvalid || t.axi_bid != b_id_ || t.axi_bresp != b_resp_))
    fail("BVALID, BID or BRESP changed while stalled");
  if (r_prev_stall_ && !r_gap && (!t.axi_rvalid || get(t.axi_rdata) != r_prev_data_ || t.axi_rid != r_id_ ||
                                  t.axi_rresp != r_resp_ || t.axi_rlast != r_last_))
    fail("R channel changed while stalled");
  aw_fire_ = t.axi_awvalid && t.axi_awready;
  w_fire_ = t.axi_wvalid && t.axi_wready;
  b_fire_ = t.axi_bvalid && t.axi_bready;
  ar_fire_ = t.axi_arvalid && t.axi_arready;
  r_fire_ = t.axi_rvalid && t.axi_rready;
  if (!b_gap) {
    b_id_ = t.axi_bid;
    b_resp_ = t.axi_bresp;
    b_prev_stall_ = reset_released_ && t.axi_bvalid && !t.axi_bready;
  }
  if (!r_gap) {
    r_id_ = t.axi_rid;
    r_resp_ = t.axi_rresp;
    r_data_ = get(t.axi_rdata);
    r_last_ = t.axi_rlast;
    r_prev_data_ = r_data_;
    r_prev_stall_ = reset_released_ && t.axi_rvalid && !t.axi_rready;
  }
  if (reset_released_ && t.axi_bvalid && !write_in_progress_) fail("BVALID without a write burst");
  if (reset_released_ && t.axi_rvalid && !read_in_progress_) fail("RVALID without a read burst");
}

// ---------------------------------------------------------------------------
// After the edge: transfers complete, drivers move on

void Bench::after_edge() {
  const uint64_t edge = cycle_;

  // pixels
  for (int c = 0; c < kChannels; ++c) {
    if (!pix_fire_[c]) continue;
    const Beat& b = pix_fired_[c];
    model_.pixel(edge, c, b.data, b.sof, b.eol, b.last);
    if (pix_accepted_[c] == 0) pix_first_[c] = edge;
    pix_last_[c] = edge;
    ++pix_accepted_[c];
    lanes_[c].valid = false;
    lanes_[c].have = false;
  }

  // APB
  if (apb_fire_) {
    apb_done_ = true;
    apb_done_edge_ = edge;
    apb_phase_ = ApbPhase::Idle;
  }

  // downlink
  // The receiver frames packets by their start flag: one that arrives while
  // a packet is open drops the open packet, which a core reset cut short.
  if (tlm_fire_) {
    if (tlm_user_ && !tlm_words_.empty()) {
      note("downlink: packet dropped after " + std::to_string(tlm_words_.size()) + " words, cut by a reset");
      ++packets_cut_;
      tlm_words_.clear();
    }
    if (tlm_words_.empty() && !tlm_user_) fail("downlink word without tuser outside a packet");
    if (tlm_words_.empty()) tlm_first_edge_ = edge;
    tlm_words_.push_back(tlm_word_);
    if (tlm_last_) {
      if (tlm_words_.size() != mlg::kPacketWords)
        fail("downlink packet of " + std::to_string(tlm_words_.size()) + " words");
      mlg::ObservedPacket p;
      for (int i = 0; i < mlg::kPacketWords; ++i)
        for (int j = 0; j < 4; ++j) p.bytes[4 * i + j] = static_cast<uint8_t>(tlm_words_[i] >> (24 - 8 * j));
      p.first_edge = tlm_first_edge_;
      p.last_edge = edge;
      if (p.bytes[11] < kChannels) ++packets_[p.bytes[11]];
      tlm_words_.clear();
      if (on_packet) on_packet(p);
      model_.packet(p);
    } else if (tlm_words_.size() >= mlg::kPacketWords) {
      fail("downlink packet without tlast on word 26");
    }
  }

  // AXI write
  if (aw_fire_) aw_active_ = false;
  if (w_fire_) {
    if (!w_active_) fail("W beat accepted that was not offered");
    ++w_beat_;
    w_active_ = w_beat_ <= cur_write_.len;
  }
  if (b_fire_) {
    if (aw_active_ || w_active_) fail("B response before the burst's address and data were accepted");
    if (b_id_ != cur_write_.id) fail("BID " + std::to_string(b_id_) + ", expected " + std::to_string(cur_write_.id));
    cur_write_.seen_resp = static_cast<int>(b_resp_);
    cur_write_.done_edge = edge;
    if (axi_model_check_) {
      const int expect = model_.axi_write(edge, cur_write_.addr, cur_write_.len, cur_write_.size, cur_write_.burst,
                                          cur_write_.data, cur_write_.strb);
      if (expect != static_cast<int>(b_resp_))
        fail("write burst at " + hex(cur_write_.addr) + " len " + std::to_string(cur_write_.len) + " got BRESP " +
             std::to_string(b_resp_) + ", model " + std::to_string(expect));
    }
    writes_done_.push_back(cur_write_);
    write_in_progress_ = false;
  }

  // AXI read
  if (ar_fire_) {
    ar_active_ = false;
    r_beat_ = 0;
  }
  if (r_fire_) {
    if (ar_active_) fail("R beat before the read address was accepted");
    if (r_beat_ == 0 && axi_model_check_)
      r_expect_ = model_.axi_read(edge, cur_read_.addr, cur_read_.len, cur_read_.size, cur_read_.burst);
    if (r_id_ != cur_read_.id) fail("RID " + std::to_string(r_id_) + ", expected " + std::to_string(cur_read_.id));
    if (r_beat_ > cur_read_.len) fail("more R beats than the burst length");
    const bool last = r_beat_ == cur_read_.len;
    if (r_last_ != last) fail("RLAST " + std::to_string(r_last_) + " on beat " + std::to_string(r_beat_));
    mlg::AxiBeat seen;
    seen.data = r_data_;
    seen.resp = static_cast<int>(r_resp_);
    cur_read_.seen.push_back(seen);
    if (axi_model_check_) {
      const mlg::AxiBeat& e = r_expect_.at(r_beat_);
      if (e.resp != seen.resp || e.data != seen.data)
        fail("read of word " + std::to_string((cur_read_.addr >> 3) + r_beat_) + " gave " + hex(seen.data) +
             " resp " + std::to_string(seen.resp) + ", model " + hex(e.data) + " resp " + std::to_string(e.resp));
    }
    ++r_beat_;
    if (last) {
      cur_read_.done_edge = edge;
      reads_done_.push_back(cur_read_);
      read_in_progress_ = false;
    }
  }

  // drivers
  drive_pixels();
  drive_axi();
  tlm_ready_ = sink_ready_ ? sink_ready_(edge) : true;
  top_->tlm_tready = tlm_ready_;

  model_.sync(edge);
  if (on_edge) on_edge();

  // a split write ends on the bus and meets the model at its own edge,
  // whatever the test does before it ends the write
  if (apb_fire_ && apb_split_) {
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    top_->apb_pwrite = 0;
    model_.apb_write(edge, apb_addr_, apb_wdata_, apb_slverr_);
    apb_split_ = false;
    apb_told_ = true;
  }
}

void Bench::drive_pixels() {
  Vmlg_top& t = *top_;
  uint64_t data = get(t.pix_tdata);
  uint64_t user = get(t.pix_tuser);
  uint64_t last = get(t.pix_tlast);
  uint64_t valid = 0;
  for (int c = 0; c < kChannels; ++c) {
    PixelLane& lane = lanes_[c];
    if (!lane.have && !lane.beats.empty()) {
      lane.current = lane.beats.front();
      lane.beats.pop_front();
      lane.have = true;
      lane.wait = lane.current.gap;
    }
    if (lane.have && !lane.valid) {
      if (lane.wait == 0)
        lane.valid = true;
      else
        --lane.wait;
    }
    const bool v = lane.valid && reset_released_;
    if (v) {
      set_bits(data, 16 * c, 16, lane.current.data);
      set_bits(user, 2 * c, 2, (lane.current.sof ? 1u : 0u) | (lane.current.eol ? 2u : 0u));
      set_bits(last, c, 1, lane.current.last ? 1 : 0);
    }
    valid |= (v ? 1ull : 0ull) << c;
  }
  set_bits(t.pix_tdata, 0, 16 * kChannels, data);
  set_bits(t.pix_tuser, 0, 2 * kChannels, user);
  set_bits(t.pix_tlast, 0, kChannels, last);
  set_bits(t.pix_tvalid, 0, kChannels, valid);
}

void Bench::drive_axi() {
  Vmlg_top& t = *top_;
  std::uniform_real_distribution<double> u(0.0, 1.0);

  // start bursts
  if (reset_released_ && !write_in_progress_ && !write_queue_.empty()) {
    cur_write_ = write_queue_.front();
    write_queue_.pop_front();
    write_in_progress_ = true;
    aw_active_ = true;
    w_active_ = true;
    w_beat_ = 0;
  }
  if (reset_released_ && !read_in_progress_ && !read_queue_.empty()) {
    cur_read_ = read_queue_.front();
    read_queue_.pop_front();
    cur_read_.seen.clear();
    read_in_progress_ = true;
    ar_active_ = true;
    r_beat_ = 0;
  }

  // address channels
  t.axi_awvalid = aw_active_ && reset_released_;
  t.axi_awid = cur_write_.id;
  t.axi_awaddr = cur_write_.addr;
  t.axi_awlen = cur_write_.len;
  t.axi_awsize = cur_write_.size;
  t.axi_awburst = cur_write_.burst;
  t.axi_arvalid = ar_active_ && reset_released_;
  t.axi_arid = cur_read_.id;
  t.axi_araddr = cur_read_.addr;
  t.axi_arlen = cur_read_.len;
  t.axi_arsize = cur_read_.size;
  t.axi_arburst = cur_read_.burst;

  // write data: once offered, a beat stays until accepted
  const bool offering = t.axi_wvalid && !w_fire_ && w_active_;
  if (w_active_ && reset_released_ && (offering || u(rng_) < 0.85)) {
    t.axi_wvalid = 1;
    t.axi_wdata = cur_write_.data.at(w_beat_);
    t.axi_wstrb = cur_write_.strb.at(w_beat_);
    t.axi_wlast = w_beat_ == cur_write_.len;
  } else {
    t.axi_wvalid = 0;
  }

  t.axi_bready = reset_released_ && u(rng_) < axi_ready_p_;
  t.axi_rready = reset_released_ && u(rng_) < axi_ready_p_;
}

// ---------------------------------------------------------------------------
// Reset

void Bench::assert_reset(bool keep_apb) {
  top_->rst_n = 0;
  reset_asserted_ = cycle_;
  reset_released_ = false;
  // abandon everything in flight on the bus side
  for (auto& lane : lanes_) {
    lane.valid = false;
    lane.have = false;
    lane.beats.clear();
  }
  write_queue_.clear();
  read_queue_.clear();
  write_in_progress_ = read_in_progress_ = false;
  aw_active_ = w_active_ = ar_active_ = false;
  b_prev_stall_ = r_prev_stall_ = tlm_prev_stall_ = false;
  if (!keep_apb) {
    apb_phase_ = ApbPhase::Idle;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
  }
  top_->pix_tvalid = 0;
  top_->axi_awvalid = 0;
  top_->axi_wvalid = 0;
  top_->axi_arvalid = 0;
}

void Bench::release_reset() {
  top_->rst_n = 1;
  reset_released_ = true;
  release_edge_ = cycle_;
  model_.reset(cycle_);
  model_.set_init_done(false);
}

void Bench::reset(int low_cycles) {
  init_seen_ = cycle_;
  assert_reset();
  run(low_cycles);
  release_reset();
  if (!apb_strict_) run(kResetGrace);
}

// ---------------------------------------------------------------------------
// Test wrapper

void Bench::wrapper_wait(uint64_t timeout_wrck) {
  if (wrck_held_) fail("wrapper operations wait while wrck is held");
  const uint64_t start = wrapper_->wrck_cycles();
  while (!wrapper_->idle() || wrck_phase_ != 0) {
    if (wrapper_->wrck_cycles() > start + timeout_wrck) fail("wrapper operations did not finish");
    if (clock_running_)
      tick();
    else
      advance(wrck_event_at_ + 1);
  }
}

void Bench::wrapper_load(mlg::WrapperInstruction instruction) {
  wrapper_->ir_scan(mlg::wrapper_opcode(instruction));
  wrapper_wait();
  if (wrapper_instruction_ != instruction)
    fail(std::string("WIR update to ") + mlg::wrapper_name(instruction) + " not seen");
}

void Bench::assert_wrapper_reset() {
  top_->wrstn = 0;
  top_->eval();
  wrstn_ = false;
  wrstn_release_pending_ = false;
  wrck_seen_in_reset_ = 0;
  wrapper_->reset();
  if (wrapper_instruction_ != mlg::WrapperInstruction::Bypass) {
    wrapper_previous_ = wrapper_instruction_;
    wrapper_instruction_ = mlg::WrapperInstruction::Bypass;
    wrapper_change_cycle_ = cycle_;
  }
}

void Bench::release_wrapper_reset() {
  wrstn_release_pending_ = true;
  wrck_seen_in_reset_ = std::max<uint64_t>(wrck_seen_in_reset_, 1);
}

void Bench::pulse_wrapper_reset() {
  if (wrck_held_) fail("wrstn pulsed while wrck is held");
  auto step = [this] {
    if (clock_running_)
      tick();
    else
      advance(wrck_event_at_ + 1);
  };
  // just after a falling edge of wrck, so that wrstn rises again at the next
  // drive point, before the rising edge
  while (wrck_phase_ != 0) step();
  assert_wrapper_reset();
  wrstn_release_pending_ = true;
  wrck_seen_in_reset_ = 2;
  while (!wrstn_) step();
}

// The select change at the wrck edge is sampled at the next clk edge and
// switches the forcing just after the one after it; edges too close to
// resolve add one clk edge. Samples are taken before edge cycle_ + 1.
bool Bench::safe_possible() const {
  const uint64_t since = cycle_ - wrapper_change_cycle_;
  if (wrapper_instruction_ == mlg::WrapperInstruction::Safe)
    return wrapper_previous_ == mlg::WrapperInstruction::Safe || since >= kSelectSyncCycles;
  return wrapper_previous_ == mlg::WrapperInstruction::Safe && since <= kSelectSyncCycles;
}

bool Bench::safe_certain() const {
  const uint64_t since = cycle_ - wrapper_change_cycle_;
  if (wrapper_instruction_ == mlg::WrapperInstruction::Safe)
    return wrapper_previous_ == mlg::WrapperInstruction::Safe || since > kSelectSyncCycles;
  return wrapper_previous_ == mlg::WrapperInstruction::Safe && since < kSelectSyncCycles;
}

bool Bench::functional_certain() const {
  return mlg::wrapper_functional(wrapper_instruction_) && !safe_possible();
}

void Bench::wait_init_done(uint64_t timeout) {
  if (timeout == 0) timeout = 4ull * kBankDepth + 2000;
  const uint64_t start = cycle_;
  while (true) {
    const uint32_t status = apb_peek(0x008);
    if (status & 1) break;
    if (cycle_ - start > timeout) fail("initial clear did not finish");
    init_seen_ = cycle_;
    run(64);
  }
  model_.set_init_done(true);
  apb_read(0x008);
}

// ---------------------------------------------------------------------------
// APB master

void Bench::check_apb_late(uint32_t addr) {
  // an access that waited for the end of W_SAFE completes at the second edge
  // after the hold ends
  if (apb_started_in_safe_ && wrapper_instruction_ != mlg::WrapperInstruction::Safe) {
    const uint64_t first = wrapper_change_cycle_ + kSelectSyncCycles + 2;
    if (apb_done_edge_ < first || apb_done_edge_ > first + 1)
      fail("APB access to " + hex(addr) + " held by W_SAFE completed at edge " +
           std::to_string(apb_done_edge_ - wrapper_change_cycle_) + " after the WIR update that ended W_SAFE, " +
           "expected " + std::to_string(first - wrapper_change_cycle_) + " or " +
           std::to_string(first + 1 - wrapper_change_cycle_));
  }
  if (!apb_late_) return;
  apb_late_ = false;
  if (apb_done_edge_ == release_edge_ + kFirstAccessEdge) return;
  fail("PREADY low in the first access cycle of the access to " + hex(addr) + " (access phase took " +
       std::to_string(apb_wait_) + " cycles, reset released " + std::to_string(apb_done_edge_ - release_edge_) +
       " edges before it completed)");
}

void Bench::wait_apb_done(const char* what) {
  while (!apb_done_) {
    if (apb_held_) {
      // once the hold has ended, a fresh setup and access phase follow
      if (!safe_possible() && cycle_ > wrapper_change_cycle_ + kSelectSyncCycles + 3)
        fail(std::string(what) + ": an access held by W_SAFE did not complete after W_SAFE ended");
    } else if (apb_wait_ > 64) {
      fail(what);
    }
    tick();
  }
}

bool Bench::apb_write(uint32_t addr, uint32_t data) {
  start_write(addr, data);
  return apb_end_write();
}

void Bench::apb_begin_write(uint32_t addr, uint32_t data) {
  start_write(addr, data);
  apb_split_ = true;
}

void Bench::start_write(uint32_t addr, uint32_t data) {
  Vmlg_top& t = *top_;
  apb_held_ = false;
  apb_started_in_safe_ = safe_certain();
  t.apb_psel = 1;
  t.apb_penable = 0;
  t.apb_pwrite = 1;
  t.apb_paddr = addr & 0xFFF;
  t.apb_pwdata = data;
  t.apb_pstrb = static_cast<uint32_t>(rng_() & 0xF);
  t.apb_pprot = static_cast<uint32_t>(rng_() & 7);
  apb_phase_ = ApbPhase::Setup;
  tick();
  t.apb_penable = 1;
  apb_phase_ = ApbPhase::Access;
  apb_done_ = false;
  apb_wait_ = 0;
  apb_addr_ = addr & 0xFFF;
  apb_wdata_ = data;
  apb_split_ = false;
  apb_told_ = false;
}

bool Bench::apb_end_write() {
  Vmlg_top& t = *top_;
  const uint32_t addr = apb_addr_;
  const uint32_t data = apb_wdata_;
  wait_apb_done("APB write never completed");
  t.apb_psel = 0;
  t.apb_penable = 0;
  t.apb_pwrite = 0;
  check_apb_late(addr);
  if (!apb_told_) model_.apb_write(apb_done_edge_, addr, data, apb_slverr_);
  apb_told_ = false;
  if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  return apb_slverr_;
}

uint32_t Bench::apb_peek(uint32_t addr) {
  Vmlg_top& t = *top_;
  apb_held_ = false;
  apb_started_in_safe_ = safe_certain();
  t.apb_psel = 1;
  t.apb_penable = 0;
  t.apb_pwrite = 0;
  t.apb_paddr = addr & 0xFFF;
  t.apb_pwdata = static_cast<uint32_t>(rng_());
  t.apb_pstrb = 0;
  t.apb_pprot = static_cast<uint32_t>(rng_() & 7);
  apb_phase_ = ApbPhase::Setup;
  tick();
  t.apb_penable = 1;
  apb_phase_ = ApbPhase::Access;
  apb_done_ = false;
  apb_wait_ = 0;
  wait_apb_done("APB read never completed");
  t.apb_psel = 0;
  t.apb_penable = 0;
  check_apb_late(addr);
  if (apb_slverr_) fail("APB read of " + hex(addr) + " answered with PSLVERR");
  return apb_rdata_;
}

uint32_t Bench::apb_read(uint32_t addr) {
  const uint32_t v = apb_peek(addr);
  model_.apb_read(apb_done_edge_, addr, v);
  if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  return v;
}

void Bench::write_ok(uint32_t addr, uint32_t data) {
  if (apb_write(addr, data)) fail("APB write " + hex(data) + " to " + hex(addr) + " refused");
}

void Bench::write_refused(uint32_t addr, uint32_t data) {
  if (!apb_write(addr, data)) fail("APB write " + hex(data) + " to " + hex(addr) + " accepted, must be refused");
}

// ---------------------------------------------------------------------------
// Pixels

void Bench::queue(int ch, const std::vector<Beat>& beats) {
  for (const auto& b : beats) lanes_[ch].beats.push_back(b);
}

bool Bench::pixels_idle(int ch) const { return lanes_[ch].beats.empty() && !lanes_[ch].have; }

bool Bench::pixels_idle() const {
  for (int c = 0; c < kChannels; ++c)
    if (!pixels_idle(c)) return false;
  return true;
}

void Bench::clear_pixel_stats() {
  for (int c = 0; c < kChannels; ++c) pix_accepted_[c] = pix_first_[c] = pix_last_[c] = 0;
  stalls_ = 0;
}

// ---------------------------------------------------------------------------
// AXI

void Bench::axi_queue_write(const AxiWrite& w) {
  AxiWrite copy = w;
  copy.data.resize(w.len + 1, 0);
  copy.strb.resize(w.len + 1, 0xFF);
  write_queue_.push_back(copy);
}

void Bench::axi_queue_read(const AxiRead& r) { read_queue_.push_back(r); }

bool Bench::axi_idle() const {
  return write_queue_.empty() && read_queue_.empty() && !write_in_progress_ && !read_in_progress_;
}

void Bench::axi_wait_idle(uint64_t timeout) {
  wait_until([this] { return axi_idle(); }, timeout, "AXI bursts to complete");
}

void Bench::readback(int first_word, int words) {
  int word = first_word;
  const int end = first_word + words;
  while (word < end) {
    const int to_boundary = 512 - (word % 512);
    const int beats = std::min({64, end - word, to_boundary});
    AxiRead r;
    r.id = static_cast<uint32_t>(rng_() & 15);
    r.addr = static_cast<uint32_t>(word) * 8;
    r.len = beats - 1;
    axi_queue_read(r);
    word += beats;
  }
  axi_wait_idle(static_cast<uint64_t>(words) * 64 + 20000);
}

// ---------------------------------------------------------------------------
// Quiescence and register checks

void Bench::drain(uint64_t timeout) {
  wait_until([this] { return pixels_idle(); }, timeout, "pixel streams to finish");
  axi_wait_idle(timeout);

  // tiles of a row are paced out 256 cycles apart, also in a frame that never ends
  const uint64_t paced = model_.tiles_due_by() + 200;
  if (cycle_ < paced) run(paced - cycle_);

  // every record the model expects has been handled
  const uint64_t start = cycle_;
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t want = std::min<uint32_t>(model_.records(c), 0xFFFF);
    while (true) {
      const uint32_t seen = apb_peek(0x190 + 0x100 * c) & 0xFFFF;
      if (seen == want) break;
      if (seen > want) fail("channel " + std::to_string(c) + " counted " + std::to_string(seen) + " records, model " +
                            std::to_string(want));
      if (cycle_ - start > timeout)
        fail("channel " + std::to_string(c) + " counted " + std::to_string(seen) + " records, model " +
             std::to_string(want) + ", after waiting");
      run(100);
    }
  }

  // empty the downlink
  auto saved = sink_ready_;
  sink_ready_ = nullptr;
  wait_until([this] { return cycle_ > tlm_last_valid_ + 400; }, timeout, "downlink to go idle");
  sink_ready_ = saved;

  // disabled channels idle, clears done
  wait_until(
      [this] {
        const uint32_t status = apb_peek(0x008);
        for (int c = 0; c < kChannels; ++c) {
          const bool enabled = (status >> (4 + c)) & 1;
          if (!enabled && ((status >> (8 + c)) & 1)) return false;
          if ((apb_peek(0x104 + 0x100 * c) >> 5) & 1) return false;
        }
        return true;
      },
      timeout, "channels to go idle");
  run(300);
  model_.finish_packets(cycle_);
  model_.quiesce(cycle_);
  if (!model_.errors().empty()) fail("model: " + model_.errors().front());
}

void Bench::check_irqs() {
  // the causes of a weight upset follow once a reader has found it
  if (!model_.weights_quiet()) return;
  if (safe_possible()) {
    if (safe_certain() && (top_->irq_error || top_->irq_event)) fail("an interrupt is high at the pins under W_SAFE");
    return;
  }
  if (top_->irq_error != model_.irq_error())
    fail("irq_error is " + std::to_string(top_->irq_error) + ", model " + std::to_string(model_.irq_error()));
  if (top_->irq_event != model_.irq_event())
    fail("irq_event is " + std::to_string(top_->irq_event) + ", model " + std::to_string(model_.irq_event()));
}

void Bench::check_sram() {
  if (!sram_->bound()) return;
  for (int word = 0; word < kTotalWords; ++word) {
    uint64_t data = 0;
    uint8_t check = 0;
    model_.memory().stored(word, &data, &check);
    const Codeword seen = sram_->read(word % 8, word / 8);
    if (seen.data != data || seen.check != check)
      fail("SRAM word " + std::to_string(word) + " holds " + hex(seen.data) + "/" + hex(seen.check) + ", model " +
           hex(data) + "/" + hex(check));
  }
}

WeightAccess& Bench::weight_sram() {
  if (!weight_sram_) weight_sram_ = make_weight_access(kChannels);
  return *weight_sram_;
}

void Bench::check_weight_sram() {
  for (int c = 0; c < kChannels; ++c) {
    if (!model_.weight_settled(c)) continue;
    for (int row = 0; row < mlg::kConv2Filters; ++row) {
      const mlg::WeightWord seen = weight_sram().read(c, row);
      const mlg::WeightWord& want = model_.weight_stored(c, row);
      bool same = seen.check == want.check && seen.data.t2 == want.data.t2;
      for (int i = 0; i < 3; ++i) same = same && seen.data.w[i] == want.data.w[i];
      if (!same)
        fail("weight row " + std::to_string(row) + " of channel " + std::to_string(c) + " holds " +
             hex(seen.data.w[2]) + ":" + hex(seen.data.w[1]) + ":" + hex(seen.data.w[0]) + " T2 " +
             hex(static_cast<uint64_t>(seen.data.t2)) + " check " + hex(seen.check) + ", model " + hex(want.data.w[2]) +
             ":" + hex(want.data.w[1]) + ":" + hex(want.data.w[0]) + " T2 " +
             hex(static_cast<uint64_t>(want.data.t2)) + " check " + hex(want.check));
    }
  }
}

void Bench::check_registers() {
  static const uint32_t global[] = {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24,
                                    0x28, 0x2C, 0x30, 0x34, 0x38, 0x3C, 0x40, 0x44, 0x80, 0xFC};
  for (uint32_t off : global) apb_read(off);
  for (int c = 0; c <= kChannels && c < 15; ++c) {
    const uint32_t base = 0x100 + 0x100 * c;
    for (uint32_t off = 0; off <= 0xB0; off += 4) apb_read(base + off);
    apb_read(base + 0xFC);
  }
  for (int c = 0; c <= kChannels && c < 4; ++c) {
    const uint32_t base = 0x800 + 0x100 * c;
    for (uint32_t off = 0; off <= 0x8C; off += 4) apb_read(base + off);
    apb_read(base + 0xFC);
  }
  check_irqs();
}

// ---------------------------------------------------------------------------
// Images and streams

Image random_image(std::mt19937_64& rng, int w, int h) {
  Image img;
  img.w = w;
  img.h = h;
  img.pix.resize(static_cast<size_t>(w) * h);
  for (auto& p : img.pix) p = static_cast<uint16_t>(rng() & 0xFFF);
  return img;
}

Image scene_image(std::mt19937_64& rng, int w, int h) {
  Image img;
  img.w = w;
  img.h = h;
  img.pix.resize(static_cast<size_t>(w) * h);
  const int gx = static_cast<int>(rng() % 9) - 4;
  const int gy = static_cast<int>(rng() % 9) - 4;
  const int base = static_cast<int>(rng() % 3000) + 400;
  struct Blob {
    int x, y, r, v;
  };
  std::vector<Blob> blobs;
  const int count = 3 + static_cast<int>(rng() % 12);
  for (int i = 0; i < count; ++i)
    blobs.push_back({static_cast<int>(rng() % w), static_cast<int>(rng() % h), 4 + static_cast<int>(rng() % 40),
                     static_cast<int>(rng() % 2400) - 1200});
  for (int y = 0; y < h; ++y)
    for (int x = 0; x < w; ++x) {
      int v = base + gx * x / 2 + gy * y / 2;
      for (const auto& b : blobs) {
        const int dx = x - b.x, dy = y - b.y;
        if (dx * dx + dy * dy < b.r * b.r) v += b.v;
      }
      v += static_cast<int>(rng() % 64) - 32;
      // stay below the reset saturation level, so whole tiles never saturate by accident
      img.pix[static_cast<size_t>(y) * w + x] = static_cast<uint16_t>(std::min(0xFF0, std::max(0, v)));
    }
  return img;
}

Image texture_image(std::mt19937_64& rng, int w, int h) {
  Image img;
  img.w = w;
  img.h = h;
  img.pix.resize(static_cast<size_t>(w) * h);
  for (int ty = 0; ty < h / 16; ++ty)
    for (int tx = 0; tx < w / 16; ++tx) {
      const int base = 600 + static_cast<int>(rng() % 2400);
      const double amplitude = 200 + static_cast<double>(rng() % 1200);
      const double fx = static_cast<double>(rng() % 100) * 0.008;
      const double fy = static_cast<double>(rng() % 100) * 0.008;
      const double phase = static_cast<double>(rng() % 628) * 0.01;
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) {
          const double wave = std::sin(fx * x + phase) * std::cos(fy * y + phase);
          const int v = base + static_cast<int>(amplitude * wave) + static_cast<int>(rng() % 64);
          img.pix[static_cast<size_t>(16 * ty + y) * w + 16 * tx + x] =
              static_cast<uint16_t>(std::min(0xFF0, std::max(0, v)));
        }
    }
  return img;
}

Image flat_image(int w, int h, uint16_t value) {
  Image img;
  img.w = w;
  img.h = h;
  img.pix.assign(static_cast<size_t>(w) * h, value);
  return img;
}

std::vector<Beat> frame_beats(const Image& img, const FrameOptions& opt, std::mt19937_64& rng) {
  std::vector<Beat> beats;
  beats.reserve(img.pix.size());
  std::uniform_real_distribution<double> u(0.0, 1.0);
  for (int y = 0; y < img.h; ++y)
    for (int x = 0; x < img.w; ++x) {
      Beat b;
      b.data = img.at(x, y);
      if (opt.upper_bits_noise) b.data |= static_cast<uint16_t>((rng() & 0xF) << 12);
      b.sof = x == 0 && y == 0;
      b.eol = x == img.w - 1;
      b.last = b.eol && y == img.h - 1;
      if (opt.bubble_p > 0 && u(rng) < opt.bubble_p) b.gap = 1 + static_cast<uint32_t>(rng() % opt.max_bubble);
      if (beats.empty()) b.gap += opt.gap_before;
      const bool here = x == opt.defect_x && y == opt.defect_y;
      switch (opt.defect) {
        case Defect::ShortLine:
          if (here) b.eol = true;
          break;
        case Defect::LongLine:
          if (here) b.eol = false;
          break;
        case Defect::EarlyEof:
          if (here) b.last = true;
          break;
        case Defect::LateEof:
          if (b.last) b.last = false;
          break;
        case Defect::SofInFrame:
          if (here) return beats;
          break;
        case Defect::MissingSof:
          b.sof = false;
          break;
        case Defect::None:
          break;
      }
      beats.push_back(b);
    }
  return beats;
}

}  // namespace harness
