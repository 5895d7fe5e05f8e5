#include "cmp_bench.h"

#include <cstdio>
#include <cstdlib>

#include "cmp_wrapper_cells.h"

#include "cmp_decode_hook.h"

namespace cmpdv {

namespace {

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

const char* word_field(size_t index, size_t words) {
  if (index == 0) return "APID and sequence count";
  if (index == 1) return "length and descriptor";
  if (index == 2) return "descriptor and code length";
  if (index == 3) return "raw-pixel CRC";
  if (index + 1 == words) return "error control word";
  return "code word";
}

}  // namespace

Bench::Bench(VerilatedContext* context, uint64_t seed, uint64_t max_cycles)
    : context_(context),
      top_(new Vmlg_cmp_top(context, "mlg_cmp_top")),
      rng_(seed),
      max_cycles_(max_cycles),
      wrapper_(new harness::WrapperPort(cmp::wbr_cells())) {
  Vmlg_cmp_top& t = *top_;
  t.clk = 0;
  t.wrck = 0;
  t.wsi = 0;
  t.selectwir = 0;
  t.capturewr = 0;
  t.shiftwr = 0;
  t.updatewr = 0;
  t.til_tdata = 0;
  t.til_tuser = 0;
  t.til_tlast = 0;
  t.til_tvalid = 0;
  t.pkt_tready = 0;
  t.apb_paddr = 0;
  t.apb_psel = 0;
  t.apb_penable = 0;
  t.apb_pwrite = 0;
  t.apb_pwdata = 0;
  t.apb_pstrb = 0;
  t.apb_pprot = 0;
  // Power-on: both resets fall before the first edge, so the asynchronous
  // resets act on the random start state at once
  t.rst_n = 1;
  t.wrstn = 1;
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

void Bench::fail(const std::string& reason) { throw TestFailure{reason + " (cycle " + std::to_string(cycle_) + ")"}; }

void Bench::note(const std::string& text) {
  std::printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

// ---------------------------------------------------------------------------
// Clocks

void Bench::advance(uint64_t until) {
  while (wrck_event_at_ < until) {
    context_->timeInc(wrck_event_at_ - time_);
    time_ = wrck_event_at_;
    wrck_event();
  }
  context_->timeInc(until - time_);
  time_ = until;
}

void Bench::wrck_event() {
  Vmlg_cmp_top& t = *top_;
  harness::WrapperPort& port = *wrapper_;
  switch (wrck_phase_) {
    case 0: {
      if (wrstn_release_pending_ && wrck_seen_in_reset_ >= 2) {
        t.wrstn = 1;
        wrstn_ = true;
        wrstn_release_pending_ = false;
      }
      const harness::WrapperControls c = wrstn_ ? port.drive() : harness::WrapperControls();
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

void Bench::clock_pulse() {
  Vmlg_cmp_top& t = *top_;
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
// Before the edge

void Bench::sample() {
  Vmlg_cmp_top& t = *top_;
  const bool out_of_reset = reset_released_ && cycle_ >= release_edge_ + kResetGrace;
  const bool safe = safe_possible();

  if (!reset_released_ && t.rst_n == 0 && cycle_ >= reset_asserted_ + 2) {
    if (t.til_tready || t.pkt_tvalid || t.apb_pready || t.irq_error || t.irq_event)
      fail("til_tready, pkt_tvalid, apb_pready or an interrupt high while the core is in reset");
  }
  if (safe_certain() && (t.til_tready || t.pkt_tvalid || t.irq_error || t.irq_event))
    fail("til_tready, pkt_tvalid or an interrupt high at the pins under W_SAFE");
  if (safe && apb_phase_ != ApbPhase::Idle) apb_held_ = true;

  // tile input
  til_fire_ = reset_released_ && t.til_tvalid && t.til_tready;
  if (til_fire_) fired_ = current_.beat;
  if (out_of_reset && !safe && t.til_tvalid && !t.til_tready) {
    ++stalls_;
  }
  if (out_of_reset && !safe && !t.til_tready && !t.til_tuser) fail("til_tready low with til_tuser low");
  if (out_of_reset && !safe && !t.til_tready && !model_.enabled()) fail("til_tready low while ENABLE is clear");

  // APB
  apb_fire_ = false;
  if (apb_phase_ == ApbPhase::Access) {
    if (t.apb_pready) {
      apb_fire_ = true;
      apb_rdata_ = t.apb_prdata;
      if (t.apb_pslverr) fail("PSLVERR high on the access to " + hex(apb_addr_));
    } else if (apb_wait_ == 0 && !apb_held_ && out_of_reset) {
      // every access takes exactly two cycles; the reset tests check the
      // first accesses after reset by their completing edge
      fail("PREADY low in the first access cycle of the access to " + hex(apb_addr_));
    }
    ++apb_wait_;
  }

  // packet output: a held word stays as it is
  const bool valid = t.pkt_tvalid;
  const bool gap = prev_stall_ && !valid && safe;
  if (prev_stall_ && !gap && (!valid || t.pkt_tdata != prev_data_ || t.pkt_tuser != prev_user_ ||
                              t.pkt_tlast != prev_last_))
    fail("pkt_tvalid, pkt_tdata, pkt_tuser or pkt_tlast changed while the word was held off");
  if (reset_released_ && out_of_reset && receiver_.open() && !cut_open_ && !valid && !safe)
    fail("pkt_tvalid fell inside a packet after " + std::to_string(receiver_.open_words().size()) + " words");
  if (valid && t.pkt_tuser && !expect_open_ && reset_released_) {
    // the first word is presented: the APID and sequence count are fixed now
    current_packet_ = Received();
    current_packet_.expect = model_.start_packet();
    current_packet_.first_edge = cycle_;
    expect_open_ = true;
    const cmp::ExpectedPacket& e = current_packet_.expect;
    auto it = idle_at_last_beat_.find(e.serial);
    if (it != idle_at_last_beat_.end()) {
      if (it->second && last_ready_low_ < e.last_beat_edge) {
        const uint64_t latency = cycle_ - e.last_beat_edge;
        ++latency_samples_;
        if (latency > max_latency_) max_latency_ = latency;
      }
      idle_at_last_beat_.erase(it);
    }
  }
  pkt_fire_ = valid && pkt_ready_ && reset_released_;
  pkt_word_ = t.pkt_tdata;
  pkt_first_ = t.pkt_tuser;
  pkt_last_ = t.pkt_tlast;
  if (!gap) {
    prev_stall_ = valid && !pkt_ready_ && reset_released_;
    prev_data_ = t.pkt_tdata;
    prev_user_ = t.pkt_tuser;
    prev_last_ = t.pkt_tlast;
  }
  if (reset_released_) model_.holdoff_edge(valid, pkt_ready_, safe);
  if (!pkt_ready_) last_ready_low_ = cycle_ + 1;
}

// ---------------------------------------------------------------------------
// After the edge

void Bench::check_word(uint32_t data, bool first, bool last) {
  if (!receiver_.open() && !first) fail("packet word " + hex(data) + " without pkt_tuser outside a packet");
  if (receiver_.open() && first && !cut_open_) {
    // only a reset may cut a packet
    fail("pkt_tuser inside a packet after " + std::to_string(receiver_.open_words().size()) + " words");
  }
  if (!expect_open_) fail("packet word accepted with no packet expected");
  const cmp::ExpectedPacket& e = current_packet_.expect;
  const size_t index = current_packet_.words.size();
  if (index >= e.words.size()) fail("packet longer than the model's " + std::to_string(e.words.size()) + " words");
  if (data != e.words[index])
    fail("packet of tile " + std::to_string(e.serial) + " (descriptor " + hex(e.tile.desc) + "): word " +
         std::to_string(index) + " (" + word_field(index, e.words.size()) + ") is " + hex(data) + ", model " +
         hex(e.words[index]) + (e.poisoned ? ", poisoned" : ""));
  const bool expect_last = index + 1 == e.words.size();
  if (last != expect_last)
    fail("pkt_tlast " + std::to_string(last) + " on word " + std::to_string(index) + " of " +
         std::to_string(e.words.size()));
  current_packet_.words.push_back(data);
}

void Bench::after_edge() {
  const uint64_t edge = cycle_;

  // beats first, then the register write of the same edge
  if (til_fire_) {
    model_.beat(edge, fired_);
    ++beats_accepted_;
    last_beat_edge_ = edge;
    if (fired_.user) last_desc_edge_ = edge;
    have_beat_ = false;
    // the first-word latency is specified for an idle output
    if (fired_.last && !fired_.user && !model_.pending().empty() &&
        model_.pending().back().last_beat_edge == edge) {
      const bool idle = !expect_open_ && model_.pending().size() == 1 && !receiver_.open();
      idle_at_last_beat_[model_.pending().back().serial] = idle;
    }
  }

  if (apb_fire_) {
    apb_done_ = true;
    apb_done_edge_ = edge;
    apb_phase_ = ApbPhase::Idle;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    top_->apb_pwrite = 0;
    if (apb_write_) {
      model_.write(apb_addr_, apb_wdata_);
      apb_told_ = true;
    }
  }

  if (pkt_fire_) {
    check_word(pkt_word_, pkt_first_, pkt_last_);
    if (pkt_first_) cut_open_ = false;
    if (receiver_.word(pkt_word_, pkt_first_, pkt_last_)) {
      current_packet_.last_edge = edge;
      const cmp::ExpectedPacket& e = current_packet_.expect;
      model_.packet_sent(e);
      expect_open_ = false;
      // raw-pixel CRC of the tile as the driver sent it
      if ((current_packet_.words[3] >> 16) != cmp::raw_crc(e.tile))
        fail("raw-pixel CRC field " + hex(current_packet_.words[3] >> 16) + " does not match the tile sent");
      if (!e.poisoned) {
        const Decoded decoded = decode_tile(current_packet_.words);
        if (decoded.available && !decoded.ok)
          fail("the decoder rejected the packet of tile " + std::to_string(e.serial) + ": " + decoded.why);
        if (decoded.available && decoded.pixels != e.tile.pix)
          fail("the decoded tile differs from the tile sent, tile " + std::to_string(e.serial));
        if (decoded.available && !decoded.canonical)
          fail("the decoder found a block option the coding rules do not choose, tile " + std::to_string(e.serial));
        if (decoded.available) ++decoded_;
      }
      received_.push_back(current_packet_);
      if (on_packet) on_packet(current_packet_);
    }
  }

  drive_tiles();
  pkt_ready_ = sink_ready_ ? sink_ready_(edge) : true;
  top_->pkt_tready = pkt_ready_;
  if (on_edge) on_edge();
}

void Bench::drive_tiles() {
  Vmlg_cmp_top& t = *top_;
  if (!reset_released_) {
    t.til_tvalid = 0;
    return;
  }
  if (!have_beat_ && !beats_.empty()) {
    current_ = beats_.front();
    beats_.pop_front();
    have_beat_ = true;
    wait_ = current_.gap;
  }
  if (have_beat_ && wait_ > 0) {
    --wait_;
    t.til_tvalid = 0;
    t.til_tdata = static_cast<uint32_t>(rng_());
    t.til_tuser = rng_() & 1;
    t.til_tlast = rng_() & 1;
    return;
  }
  t.til_tvalid = have_beat_;
  if (have_beat_) {
    t.til_tdata = current_.beat.data;
    t.til_tuser = current_.beat.user;
    t.til_tlast = current_.beat.last;
  } else {
    t.til_tuser = 0;
    t.til_tlast = 0;
  }
}

// ---------------------------------------------------------------------------
// Reset

void Bench::assert_reset(bool keep_apb) {
  top_->rst_n = 0;
  top_->eval();
  reset_asserted_ = cycle_;
  reset_released_ = false;
  beats_.clear();
  have_beat_ = false;
  top_->til_tvalid = 0;
  prev_stall_ = false;
  // the packet on the wire is cut, and the receiver drops it at the next
  // first word
  expect_open_ = false;
  cut_open_ = receiver_.open();
  idle_at_last_beat_.clear();
  if (!keep_apb) {
    apb_phase_ = ApbPhase::Idle;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
  }
}

void Bench::release_reset() {
  top_->rst_n = 1;
  reset_released_ = true;
  release_edge_ = cycle_;
  model_.reset();
}

void Bench::reset(int low_cycles) {
  assert_reset();
  run(low_cycles);
  release_reset();
  if (!apb_strict_) run(kResetGrace);
}

// ---------------------------------------------------------------------------
// APB master

void Bench::start_access(bool write, uint32_t addr, uint32_t data) {
  Vmlg_cmp_top& t = *top_;
  if (apb_phase_ != ApbPhase::Idle) fail("APB access started while another is open");
  apb_held_ = false;
  apb_write_ = write;
  apb_addr_ = addr & 0xFFF;
  apb_wdata_ = data;
  apb_told_ = false;
  t.apb_psel = 1;
  t.apb_penable = 0;
  t.apb_pwrite = write;
  t.apb_paddr = addr & 0xFFF;
  t.apb_pwdata = write ? data : static_cast<uint32_t>(rng_());
  t.apb_pstrb = static_cast<uint32_t>(rng_() & 0xF);
  t.apb_pprot = static_cast<uint32_t>(rng_() & 7);
  apb_phase_ = ApbPhase::Setup;
  apb_done_ = false;
  tick();
  t.apb_penable = 1;
  apb_phase_ = ApbPhase::Access;
  apb_wait_ = 0;
}

void Bench::wait_access(const char* what) {
  while (!apb_done_) {
    if (!apb_held_ && apb_wait_ > 64) fail(what);
    if (apb_held_ && apb_wait_ > 100000) fail(what);
    tick();
  }
}

void Bench::write(uint32_t addr, uint32_t data) {
  start_access(true, addr, data);
  wait_access("APB write never completed");
}

void Bench::apb_begin_write(uint32_t addr, uint32_t data) { start_access(true, addr, data); }

void Bench::apb_end_write() { wait_access("APB write never completed"); }

uint32_t Bench::peek(uint32_t addr) {
  start_access(false, addr, 0);
  wait_access("APB read never completed");
  return apb_rdata_;
}

uint32_t Bench::read(uint32_t addr) {
  const uint32_t v = peek(addr);
  const cmp::Expect e = model_.read(addr & 0xFFF);
  if ((v & e.mask) != (e.value & e.mask))
    fail("read of " + hex(addr) + " gave " + hex(v) + ", model " + hex(e.value) + " in bits " + hex(e.mask));
  return v;
}

void Bench::check_registers() {
  for (uint32_t addr = 0; addr < 0x100; addr += 4) read(addr);
  // a few unused and unaligned offsets
  for (uint32_t addr : {0x101u, 0x102u, 0x0C1u, 0x200u, 0x7FCu, 0xFFCu, 0xFFFu}) read(addr);
  run(2);
  if (top_->irq_error != model_.irq_error())
    fail("irq_error " + std::to_string(top_->irq_error) + ", model " + std::to_string(model_.irq_error()));
  if (top_->irq_event != model_.irq_event())
    fail("irq_event " + std::to_string(top_->irq_event) + ", model " + std::to_string(model_.irq_event()));
}

// ---------------------------------------------------------------------------
// Tiles

void Bench::queue(const std::vector<TxBeat>& beats) {
  for (const TxBeat& b : beats) beats_.push_back(b);
}

void Bench::send(const cmp::Tile& tile, double bubble_p, uint32_t max_bubble, uint32_t gap_before) {
  std::vector<TxBeat> beats;
  std::bernoulli_distribution bubble(bubble_p);
  for (const cmp::Beat& b : cmp::tile_beats(tile)) {
    TxBeat tx;
    tx.beat = b;
    if (bubble_p > 0 && bubble(rng_)) tx.gap = 1 + static_cast<uint32_t>(rng_() % max_bubble);
    beats.push_back(tx);
  }
  beats.front().gap += gap_before;
  queue(beats);
}

void Bench::clear_stats() {
  stalls_ = 0;
  max_latency_ = 0;
  latency_samples_ = 0;
}

void Bench::drain(uint64_t timeout) {
  wait_until([this] { return input_idle(); }, timeout, "the tile driver to finish");
  wait_until([this] { return model_.pending().empty() && !expect_open_ && (!receiver_.open() || cut_open_); }, timeout,
             std::to_string(model_.pending().size()) + " packets still expected");
  // counters follow their events within four cycles
  run(16);
  const uint32_t status = peek(cmp::kRegStatus);
  if (!(status & 2)) fail("STATUS.IDLE clear with every packet sent");
}

void Bench::finish() {
  drain();
  check_registers();
}

// ---------------------------------------------------------------------------
// Wrapper

void Bench::wrapper_wait(uint64_t timeout_wrck) {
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

bool Bench::safe_possible() const {
  const uint64_t since = cycle_ - wrapper_change_cycle_;
  if (wrapper_instruction_ == mlg::WrapperInstruction::Safe)
    return wrapper_previous_ == mlg::WrapperInstruction::Safe || since >= kSelectSyncCycles;
  return wrapper_previous_ == mlg::WrapperInstruction::Safe && since <= kSelectSyncCycles + 1;
}

bool Bench::safe_certain() const {
  const uint64_t since = cycle_ - wrapper_change_cycle_;
  if (wrapper_instruction_ == mlg::WrapperInstruction::Safe)
    return wrapper_previous_ == mlg::WrapperInstruction::Safe || since > kSelectSyncCycles;
  return wrapper_previous_ == mlg::WrapperInstruction::Safe && since < kSelectSyncCycles;
}

}  // namespace cmpdv
