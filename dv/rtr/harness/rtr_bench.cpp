#include "rtr_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "rtr_bits.h"

namespace rtrdv {

namespace {

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

std::string packet_name(const rtr::Packet& p) {
  return "packet " + std::to_string(p.serial) + " of input " + std::to_string(p.input) + " (" +
         std::to_string(p.words.size()) + " words)";
}

rtr::Config build_config() {
  rtr::Config c;
  c.inputs = kInputs;
  c.outputs = kOutputs;
  c.ring_addr_w = kRingAddrW;
  return c;
}

}  // namespace

Bench::Bench(VerilatedContext* context, uint64_t seed, uint64_t max_cycles)
    : context_(context),
      top_(new Vmlg_rtr_top(context, "mlg_rtr_top")),
      model_(build_config()),
      rng_(seed),
      max_cycles_(max_cycles),
      wrapper_(new harness::WrapperPort(rtr::wbr_cells(kInputs, kOutputs))) {
  trace_ = std::getenv("RTR_HARNESS_TRACE") != nullptr;
  Vmlg_rtr_top& t = *top_;
  t.clk = 0;
  t.wrck = 0;
  t.wsi = 0;
  t.selectwir = 0;
  t.capturewr = 0;
  t.shiftwr = 0;
  t.updatewr = 0;
  set_bits(t.rin_tdata, 0, 32 * kInputs, 0);
  t.rin_tuser = 0;
  t.rin_tlast = 0;
  t.rin_tvalid = 0;
  t.rout_tready = 0;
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

void Bench::figure(const std::string& text) { std::printf("figure: %s\n", text.c_str()); }

void Bench::trace(const std::string& text) {
  if (trace_) note(text);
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
  Vmlg_rtr_top& t = *top_;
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
  Vmlg_rtr_top& t = *top_;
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

bool Bench::ready_in(int input) const { return get_bits(top_->rin_tready, input, 1); }
bool Bench::valid_in(int input) const { return get_bits(top_->rin_tvalid, input, 1); }
bool Bench::output_valid(int output) const { return get_bits(top_->rout_tvalid, output, 1); }

void Bench::sample() {
  Vmlg_rtr_top& t = *top_;
  const bool out_of_reset = reset_released_ && cycle_ >= release_edge_ + kResetGrace;
  const bool safe = safe_possible();
  sample_safe_ = safe;

  if (!reset_released_ && t.rst_n == 0 && cycle_ >= reset_asserted_ + 2) {
    if (t.rin_tready || t.rout_tvalid || t.apb_pready || t.irq_error || t.irq_event)
      fail("rin_tready, rout_tvalid, apb_pready or an interrupt high while the core is in reset");
  }
  if (safe_certain() && (t.rin_tready || t.rout_tvalid || t.irq_error || t.irq_event))
    fail("rin_tready, rout_tvalid or an interrupt high at the pins under W_SAFE");
  if (safe && apb_phase_ != ApbPhase::Idle) apb_held_ = true;

  // inputs
  const bool settled = out_of_reset && !safe && cycle_ > in_enable_edge_ + 2;
  for (int i = 0; i < kInputs; ++i) {
    InputDriver& in = inputs_[i];
    const bool valid = valid_in(i), ready = ready_in(i);
    in.fire = reset_released_ && valid && ready;
    if (in.fire) in.fired = in.current.word;
    if (out_of_reset && !safe && valid && !ready) ++in.stalls;
    if (trace_ && out_of_reset && valid && !ready && in.current.word.first)
      trace("input " + std::to_string(i) + " start word held off, " + std::to_string(model_.queue(i).size()) +
            " packets in the model's queue");
    if (!settled) continue;
    const rtr::InputState state = model_.input_state(i);
    if (state == rtr::InputState::InPacket && !ready)
      fail("rin_tready of input " + std::to_string(i) + " low inside a packet");
    if (state == rtr::InputState::Disabled && !ready)
      fail("rin_tready of input " + std::to_string(i) + " low while the input is disabled");
    if (state == rtr::InputState::InPacket || state == rtr::InputState::Disabled) continue;
    if (ready && model_.admission_certain_low(i))
      fail("rin_tready of input " + std::to_string(i) + " high with the queue or ring full (" +
           std::to_string(model_.queue(i).size()) + " entries held)");
    if (!ready && model_.admission_certain_high(i))
      fail("rin_tready of input " + std::to_string(i) + " low with room in its ring and queue");
  }

  // APB
  apb_fire_ = false;
  if (apb_phase_ == ApbPhase::Access) {
    if (t.apb_pready) {
      apb_fire_ = true;
      apb_rdata_ = t.apb_prdata;
      apb_slverr_ = t.apb_pslverr;
    } else if (apb_wait_ == 0 && !apb_held_ && out_of_reset) {
      fail("PREADY low in the first access cycle of the access to " + hex(apb_addr_));
    }
    ++apb_wait_;
  }

  for (int o = 0; o < kOutputs; ++o) sample_output(o, out_of_reset, safe);
}

void Bench::match_packet(int output) {
  OutputMonitor& m = outputs_[output];
  rtr::Packet* found = nullptr;
  for (rtr::Packet* p : model_.candidates(output))
    if (p->sent_words()[0] == m.data) {
      found = p;
      break;
    }
  if (!found) {
    std::string offered;
    for (rtr::Packet* p : model_.candidates(output)) offered += " " + packet_name(*p);
    fail("output " + std::to_string(output) + " presents first word " + hex(m.data) +
         ", which begins no packet the model has waiting (offered:" + (offered.empty() ? " none" : offered) + ")");
  }
  model_.begin_packet(output, found);
  trace("output " + std::to_string(output) + " presents " + packet_name(*found));
  m.packet = found;
  m.expect = found->sent_words();
  m.index = 0;
  m.current = Sent();
  m.current.output = output;
  m.current.input = found->input;
  m.current.serial = found->serial;
  m.current.length = static_cast<int>(found->words.size());
  m.current.poisoned = found->poisoned();
  m.current.input_last_edge = found->last_edge;
  m.current.presented = cycle_;

  // first-word latency
  auto it = m.latency_from.find(found);
  if (it != m.latency_from.end()) {
    if (m.last_ready_low <= it->second) {
      const uint64_t latency = cycle_ - it->second;
      ++latency_samples_;
      max_latency_ = std::max(max_latency_, latency);
      if (latency > kLatencyLimit)
        fail("first word of " + packet_name(*found) + " presented " + std::to_string(latency) +
             " cycles after its last input word at an idle output " + std::to_string(output));
    }
    m.latency_from.erase(it);
  }

  // service bound, from the later of its arrival and the end of the input's previous packet
  if (service_check_) {
    const uint64_t from = std::max(found->last_edge, m.last_end[found->input]);
    if (m.last_ready_low <= from && model_.output_open(output)) {
      const uint64_t bound = model_.service_bound(found->input, output) + kLatencyLimit;
      const uint64_t wait = cycle_ > from ? cycle_ - from : 0;
      ++service_samples_;
      worst_service_ratio_ = std::max(worst_service_ratio_, static_cast<double>(wait) / bound);
      if (wait > bound)
        fail(packet_name(*found) + " waited " + std::to_string(wait) + " cycles at output " + std::to_string(output) +
             ", past the service bound of " + std::to_string(bound));
    }
  }
}

void Bench::sample_output(int output, bool out_of_reset, bool safe) {
  Vmlg_rtr_top& t = *top_;
  OutputMonitor& m = outputs_[output];
  m.valid = get_bits(t.rout_tvalid, output, 1);
  m.data = static_cast<uint32_t>(get_bits(t.rout_tdata, 32 * output, 32));
  m.first = get_bits(t.rout_tuser, 2 * output, 1);
  m.poison = get_bits(t.rout_tuser, 2 * output + 1, 1);
  m.last = get_bits(t.rout_tlast, output, 1);
  const std::string name = "output " + std::to_string(output);

  // a held word stays as it is, also through a flush
  const bool gap = m.prev_stall && !m.valid && safe;
  if (m.prev_stall && !gap &&
      (!m.valid || m.data != m.prev_data || m.first != m.prev_first || m.poison != m.prev_poison ||
       m.last != m.prev_last))
    fail(name + ": rout_tvalid, rout_tdata, rout_tuser or rout_tlast changed while the word was held off");
  if (reset_released_ && out_of_reset && m.packet && !m.valid && !safe)
    fail(name + ": rout_tvalid fell inside " + packet_name(*m.packet) + " after " + std::to_string(m.index) +
         " words");

  if (m.valid && reset_released_ && out_of_reset) {
    if (!m.packet) {
      if (!m.first) fail(name + ": word " + hex(m.data) + " without a start flag outside a packet");
      match_packet(output);
    }
    const size_t length = m.expect.size();
    if (m.index >= length) fail(name + ": word past the end of " + packet_name(*m.packet));
    if (m.data != m.expect[m.index])
      fail(name + ": word " + std::to_string(m.index) + " of " + packet_name(*m.packet) + " is " + hex(m.data) +
           ", model " + hex(m.expect[m.index]) + (m.current.poisoned ? " (poisoned)" : ""));
    if (m.first != (m.index == 0))
      fail(name + ": start flag " + std::to_string(m.first) + " on word " + std::to_string(m.index) + " of " +
           packet_name(*m.packet));
    const bool is_last = m.index + 1 == length;
    if (m.last != is_last)
      fail(name + ": rout_tlast " + std::to_string(m.last) + " on word " + std::to_string(m.index) + " of " +
           packet_name(*m.packet));
    const bool poison = is_last && m.current.poisoned;
    if (m.poison != poison)
      fail(name + ": poison bit " + std::to_string(m.poison) + " on word " + std::to_string(m.index) + " of " +
           packet_name(*m.packet) + (m.current.poisoned ? ", which the model poisons" : ", which is clean"));
  }

  m.fire = m.valid && m.ready && reset_released_;
  if (!gap) {
    m.prev_stall = m.valid && !m.ready && reset_released_;
    m.prev_data = m.data;
    m.prev_first = m.first;
    m.prev_poison = m.poison;
    m.prev_last = m.last;
  }
  if (!m.ready) m.last_ready_low = cycle_ + 1;
}

// ---------------------------------------------------------------------------
// After the edge

void Bench::after_output(int output, bool safe) {
  OutputMonitor& m = outputs_[output];
  const uint64_t edge = cycle_;
  if (m.fire && m.packet && reset_released_) {
    model_.output_word(output);
    m.receiver.word(m.data, m.first, m.last);
    if (m.index == 0) m.current.first_edge = edge;
    ++m.index;
    m.last_accept_edge = edge;
    const bool whole = m.index == m.expect.size();
    if (whole || m.flush_pending) {
      m.current.last_edge = edge;
      m.current.whole = whole;
      if (whole)
        model_.end_packet(output, m.packet);
      else
        model_.cut_packet(output, m.packet);
      if (m.flush_pending) {
        model_.flush_word_accepted(output);
        m.flush_pending = false;
      }
      trace("output " + std::to_string(output) + (whole ? " sent " : " cut ") + packet_name(*m.packet));
      m.last_end[m.packet->input] = edge;
      m.packet = nullptr;
      m.sent.push_back(m.current);
      if (on_sent) on_sent(m.current);
    }
  }
  if (reset_released_) {
    model_.holdoff_edge(output, m.valid, m.ready, safe);
    if (model_.flushing(output) && model_.flush_edge(output) == edge && m.packet) m.flush_pending = true;
    if (model_.flushing(output) && !m.packet) model_.flush_word_accepted(output);
  }
}

void Bench::after_edge() {
  const uint64_t edge = cycle_;
  if (reset_released_) model_.begin_edge(edge);

  // words first, then the register write of the same edge
  std::vector<rtr::Packet*> ended;
  for (int i = 0; i < kInputs; ++i) {
    InputDriver& in = inputs_[i];
    if (!in.fire) continue;
    const uint64_t queued = model_.packets_queued(i);
    model_.word(i, in.fired.data, in.fired.first, in.fired.last);
    ++in.accepted;
    in.last_edge = edge;
    in.have = false;
    if (in.fired.first) trace("input " + std::to_string(i) + " start word " + hex(in.fired.data));
    if (model_.packets_queued(i) != queued) {
      ended.push_back(model_.queue(i).back().get());
      trace("input " + std::to_string(i) + " queued " + packet_name(*ended.back()) + " for outputs " +
            std::to_string(ended.back()->dest));
    }
  }
  // a packet that ends at an idle output, with no other waiting there, is
  // presented within the limit
  for (rtr::Packet* p : ended)
    for (int o = 0; o < kOutputs; ++o) {
      OutputMonitor& m = outputs_[o];
      if (!((p->dest >> o) & 1) || p->fate[o] != rtr::Fate::Send) continue;
      const auto waiting = model_.waiting(o);
      if (!m.packet && !m.valid && m.last_accept_edge != edge && waiting.size() == 1 && waiting[0] == p &&
          model_.output_open(o) && !model_.flushing(o))
        m.latency_from[p] = edge;
    }

  if (apb_fire_) {
    apb_done_ = true;
    apb_done_edge_ = edge;
    apb_phase_ = ApbPhase::Idle;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    top_->apb_pwrite = 0;
    if (apb_write_) {
      rtr::Refusal expect = model_.write_refusal(apb_addr_, apb_wdata_);
      if (apb_expect_ >= 0) {
        const rtr::Refusal stated = apb_expect_ ? rtr::Refusal::Refused : rtr::Refusal::Accepted;
        if (expect != rtr::Refusal::Either && expect != stated)
          fail("stimulus: the test and the model disagree on the refusal of the write to " + hex(apb_addr_));
        expect = stated;
      }
      if (expect == rtr::Refusal::Refused && !apb_slverr_)
        fail("write of " + hex(apb_wdata_) + " to " + hex(apb_addr_) + " accepted, which must be refused");
      if (expect == rtr::Refusal::Accepted && apb_slverr_)
        fail("write of " + hex(apb_wdata_) + " to " + hex(apb_addr_) + " refused with PSLVERR");
      model_.write(apb_addr_, apb_wdata_, apb_slverr_);
      trace("write " + hex(apb_wdata_) + " to " + hex(apb_addr_) + (apb_slverr_ ? " refused" : ""));
      if ((apb_addr_ & 0xFFF) == rtr::kRegInEnable) in_enable_edge_ = edge;
    } else if (apb_slverr_) {
      fail("PSLVERR on the read of " + hex(apb_addr_));
    }
  }
  if (reset_released_) model_.end_edge();

  for (int o = 0; o < kOutputs; ++o) after_output(o, sample_safe_);

  drive_inputs();
  for (int o = 0; o < kOutputs; ++o) {
    OutputMonitor& m = outputs_[o];
    m.ready = m.sink ? m.sink(edge) : true;
    set_bits(top_->rout_tready, o, 1, m.ready);
  }
  if (on_edge) on_edge();
}

void Bench::drive_inputs() {
  Vmlg_rtr_top& t = *top_;
  for (int i = 0; i < kInputs; ++i) {
    InputDriver& in = inputs_[i];
    if (!reset_released_) {
      set_bits(t.rin_tvalid, i, 1, 0);
      continue;
    }
    if (!in.have && !in.words.empty()) {
      in.current = in.words.front();
      in.words.pop_front();
      in.have = true;
      in.wait = in.current.gap;
    }
    if (in.have && in.wait > 0) {
      --in.wait;
      set_bits(t.rin_tvalid, i, 1, 0);
      set_bits(t.rin_tdata, 32 * i, 32, static_cast<uint32_t>(rng_()));
      set_bits(t.rin_tuser, i, 1, rng_() & 1);
      set_bits(t.rin_tlast, i, 1, rng_() & 1);
      continue;
    }
    set_bits(t.rin_tvalid, i, 1, in.have);
    if (in.have) {
      set_bits(t.rin_tdata, 32 * i, 32, in.current.word.data);
      set_bits(t.rin_tuser, i, 1, in.current.word.first);
      set_bits(t.rin_tlast, i, 1, in.current.word.last);
    } else {
      set_bits(t.rin_tdata, 32 * i, 32, static_cast<uint32_t>(rng_()));
      set_bits(t.rin_tuser, i, 1, rng_() & 1);
      set_bits(t.rin_tlast, i, 1, rng_() & 1);
    }
  }
}

// ---------------------------------------------------------------------------
// Reset

void Bench::assert_reset(bool keep_apb) {
  top_->rst_n = 0;
  top_->eval();
  reset_asserted_ = cycle_;
  reset_released_ = false;
  for (auto& in : inputs_) {
    in.words.clear();
    in.have = false;
    in.fire = false;
  }
  set_bits(top_->rin_tvalid, 0, kInputs, 0);
  for (auto& m : outputs_) {
    // the packet on the wire is cut, and the receiver drops it at the next
    // start flag
    m.prev_stall = false;
    m.packet = nullptr;
    m.flush_pending = false;
    m.latency_from.clear();
    m.last_end.fill(0);
  }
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
  for (auto& in : inputs_) in.serial = 0;
}

void Bench::reset(int low_cycles) {
  assert_reset();
  run(static_cast<uint64_t>(low_cycles));
  release_reset();
  if (!apb_strict_) run(kResetGrace);
}

// ---------------------------------------------------------------------------
// APB master

void Bench::start_access(bool write, uint32_t addr, uint32_t data) {
  Vmlg_rtr_top& t = *top_;
  if (apb_phase_ != ApbPhase::Idle) fail("APB access started while another is open");
  apb_held_ = false;
  apb_write_ = write;
  apb_addr_ = addr & 0xFFF;
  apb_wdata_ = data;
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
  apb_expect_ = -1;
  start_access(true, addr, data);
  wait_access("APB write never completed");
}

void Bench::write_expect(uint32_t addr, uint32_t data, bool refused) {
  apb_expect_ = refused ? 1 : 0;
  start_access(true, addr, data);
  wait_access("APB write never completed");
  apb_expect_ = -1;
}

void Bench::apb_begin_write(uint32_t addr, uint32_t data) {
  apb_expect_ = -1;
  start_access(true, addr, data);
}

void Bench::apb_end_write() { wait_access("APB write never completed"); }

uint32_t Bench::peek(uint32_t addr) {
  start_access(false, addr, 0);
  wait_access("APB read never completed");
  return apb_rdata_;
}

uint32_t Bench::read(uint32_t addr) {
  const uint32_t v = peek(addr);
  const rtr::Expect e = model_.read(addr & 0xFFF);
  if ((v & e.mask) != (e.value & e.mask))
    fail("read of " + hex(addr) + " gave " + hex(v) + ", model " + hex(e.value) + " in bits " + hex(e.mask));
  return v;
}

void Bench::check_registers() {
  for (uint32_t addr = 0; addr < 0x80; addr += 4) read(addr);
  for (uint32_t addr = 0x100; addr < 0x180; addr += 4) read(addr);
  for (uint32_t addr = 0x200; addr < 0x300; addr += 4) read(addr);
  for (uint32_t addr = 0x300; addr < 0x340; addr += 4) read(addr);
  for (uint32_t addr : {0x005u, 0x00Au, 0x0FCu, 0x180u, 0x3FCu, 0x7FCu, 0xFFCu, 0xFFFu}) read(addr);
  run(2);
  if (top_->irq_error != model_.irq_error())
    fail("irq_error " + std::to_string(top_->irq_error) + ", model " + std::to_string(model_.irq_error()));
  if (top_->irq_event != model_.irq_event())
    fail("irq_event " + std::to_string(top_->irq_event) + ", model " + std::to_string(model_.irq_event()));
}

// ---------------------------------------------------------------------------
// Inputs

void Bench::queue(int input, const std::vector<TxWord>& words) {
  for (const TxWord& w : words) inputs_[input].words.push_back(w);
}

void Bench::send(int input, const std::vector<rtr::Word>& words, double bubble_p, uint32_t max_bubble,
                 uint32_t gap_before) {
  std::vector<TxWord> tx;
  std::bernoulli_distribution bubble(bubble_p);
  for (const rtr::Word& w : words) {
    TxWord t;
    t.word = w;
    if (bubble_p > 0 && bubble(rng_)) t.gap = 1 + static_cast<uint32_t>(rng_() % max_bubble);
    tx.push_back(t);
  }
  if (!tx.empty()) tx.front().gap += gap_before;
  queue(input, tx);
}

std::vector<uint32_t> Bench::packet(int input, uint16_t apid, int length) {
  return rtr::make_packet(rng_, input, inputs_[input].serial++, apid, length);
}

bool Bench::inputs_idle() const {
  for (int i = 0; i < kInputs; ++i)
    if (!input_idle(i)) return false;
  return true;
}

void Bench::clear_stats() {
  for (auto& in : inputs_) in.stalls = 0;
  max_latency_ = 0;
  latency_samples_ = 0;
  service_samples_ = 0;
  worst_service_ratio_ = 0;
}

void Bench::drain(uint64_t timeout) {
  wait_until([this] { return inputs_idle(); }, timeout, "the input drivers to finish");
  auto sending = [this] {
    for (int o = 0; o < kOutputs; ++o) {
      if (outputs_[o].packet) return true;
      for (rtr::Packet* p : model_.waiting(o))
        if (p->fate[o] == rtr::Fate::Send) return true;
    }
    return false;
  };
  wait_until([&] { return !sending(); }, timeout, "every packet the model expects to be sent");
  // packets that a closed output may still send, and the counters, which
  // follow their events within four cycles
  run(300);
  wait_until([&] { return !sending(); }, timeout, "every packet the model expects to be sent");
  model_.settle();
  run(64);
  const uint32_t status = peek(rtr::kRegStatus);
  for (int i = 0; i < kInputs; ++i)
    if (!((status >> i) & 1)) fail("STATUS.EMPTY" + std::to_string(i) + " clear with every packet sent or released");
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

}  // namespace rtrdv
