#include "rtr_model.h"

#include <algorithm>
#include <bitset>
#include <cstdio>

namespace rtr {

namespace {

// An entry is written at most this many edges after its last input word,
// because its first word can be presented 10 cycles after that edge
constexpr uint64_t kWriteWindow = 10;
// A closed output has marked every waiting entry by then: 16 entries at
// one per cycle, with room for the close to take effect
constexpr uint64_t kSweepWindow = 40;
// Room given back shows at rin_tready within four cycles. The time from the
// last done bit to the release is not specified, so it gets as long again
// and more.
constexpr uint64_t kReturnMargin = 8;
constexpr uint64_t kReleaseMargin = 16;

}  // namespace

const char* drop_name(int kind) {
  static const char* names[kDropKinds] = {"NO_START",     "CUT",      "VERSION", "LENGTH",   "EARLY_LAST",
                                          "MISSING_LAST", "DISABLED", "IDLE",    "UNROUTED", "UNPERMITTED"};
  return kind >= 0 && kind < kDropKinds ? names[kind] : "?";
}

// ---------------------------------------------------------------------------
// SECDED

uint8_t ring_column(int bit) {
  static uint8_t columns[72];
  static bool made = false;
  if (!made) {
    int n = 0;
    for (int weight : {3, 5})
      for (int v = 0; v < 256 && n < 64; ++v)
        if (static_cast<int>(std::bitset<8>(v).count()) == weight) columns[n++] = static_cast<uint8_t>(v);
    for (int j = 0; j < 8; ++j) columns[64 + j] = static_cast<uint8_t>(1u << j);
    made = true;
  }
  return columns[bit];
}

uint8_t ring_check(uint64_t data) {
  uint8_t check = 0;
  for (int i = 0; i < 64; ++i)
    if ((data >> i) & 1) check ^= ring_column(i);
  return check;
}

int ring_syndrome_class(uint64_t data, uint8_t check) {
  const uint8_t syndrome = ring_check(data) ^ check;
  if (syndrome == 0) return 0;
  for (int i = 0; i < 72; ++i)
    if (ring_column(i) == syndrome) return 1;
  return 2;
}

uint64_t ring_correct(uint64_t data, uint8_t check) {
  const uint8_t syndrome = ring_check(data) ^ check;
  for (int i = 0; i < 64; ++i)
    if (syndrome != 0 && ring_column(i) == syndrome) return data ^ (uint64_t{1} << i);
  return data;
}

// ---------------------------------------------------------------------------
// Packets

uint64_t Packet::pair(int w) const {
  const size_t low = 2 * static_cast<size_t>(w);
  uint64_t v = words.at(low);
  if (low + 1 < words.size()) v |= uint64_t{words[low + 1]} << 32;
  return v;
}

bool Packet::poisoned() const {
  for (const auto& [w, bits] : flips) {
    const uint64_t data = pair(w);
    if (ring_syndrome_class(data ^ bits.first, ring_check(data) ^ bits.second) == 2) return true;
  }
  return false;
}

std::vector<uint32_t> Packet::sent_words() const {
  std::vector<uint32_t> out = words;
  for (const auto& [w, bits] : flips) {
    const uint64_t data = pair(w);
    if (ring_syndrome_class(data ^ bits.first, ring_check(data) ^ bits.second) != 2) continue;
    const uint64_t stored = data ^ bits.first;
    out[2 * w] = static_cast<uint32_t>(stored);
    if (2 * static_cast<size_t>(w) + 1 < out.size()) out[2 * w + 1] = static_cast<uint32_t>(stored >> 32);
  }
  return out;
}

// ---------------------------------------------------------------------------
// Model

Model::Model(const Config& config) : config_(config) { reset(); }

void Model::reset() {
  in_enable_ = 0;
  out_enable_ = 0;
  max_words_.fill(kMaxWordsCap);
  holdoff_.fill(0);
  default_route_ = 0;
  err_status_ = err_enable_ = evt_status_ = evt_enable_ = 0;
  for (auto& row : quantum_) row.fill(kQuantumReset);
  route_match_.fill(0);
  route_dest_.fill(0);
  counters_.clear();
  for (auto& in : inputs_) in = Input();
  for (auto& q : queues_) q.clear();
  flushing_.fill(false);
  flush_edge_.fill(0);
  holdoff_count_.fill(0);
  current_.fill(nullptr);
  taken_.fill(0);
  held_.clear();
  was_closed_.fill(true);
  closed_change_.fill(edge_);
  begun_closed_.fill(0);
  last_end_.fill(edge_);
}

void Model::count(uint32_t addr, uint32_t n) {
  uint64_t v = uint64_t{counters_[addr]} + n;
  counters_[addr] = static_cast<uint32_t>(std::min<uint64_t>(v, 0xFFFFFFFFu));
}

uint32_t Model::counter(uint32_t addr) const {
  auto it = counters_.find(addr);
  return it == counters_.end() ? 0 : it->second;
}

void Model::begin_edge(uint64_t edge) {
  if (edge <= edge_ && edge != 0) error("edges out of order");
  edge_ = edge;
}

// Drops and input framing

void Model::drop(int input, int kind) {
  count(reg_drop(input, kind));
  if (kind == kDropUnrouted || kind == kDropUnpermitted)
    err_status_ |= 1u << kErrUnrouted;
  else if (kind != kDropIdle && kind != kDropDisabled)
    err_status_ |= 1u << kErrMalformed;
  Input& in = inputs_[input];
  in.words.clear();
  in.route_pending = false;
  in.reservation_until = edge_ + kReturnMargin;
  in.returns.push_back({in.reservation_until, (max_words_[input] + 1) / 2, 1});
}

uint32_t Model::route(int input, uint16_t apid, int* drop_kind) const {
  *drop_kind = -1;
  uint32_t dest = 0;
  bool matched = false;
  for (int n = 0; n < kRoutes && !matched; ++n) {
    const uint32_t m = route_match_[n];
    if (!(m >> 31)) continue;
    const uint32_t value = m & 0x7FF, mask = (m >> 16) & 0x7FF;
    if ((apid & mask) != (value & mask)) continue;
    matched = true;
    if (!((route_dest_[n] >> input) & 1)) {
      *drop_kind = kDropUnpermitted;
      return 0;
    }
    dest = (route_dest_[n] >> 8) & 3;
  }
  if (!matched) dest = (default_route_ >> (2 * input)) & 3;
  dest &= config_.output_mask();
  if (dest == 0) *drop_kind = kDropUnrouted;
  return dest;
}

void Model::begin(int input, uint32_t data) {
  Input& in = inputs_[input];
  in.words.assign(1, data);
  in.first_edge = edge_;
  in.apid = static_cast<uint16_t>((data >> 16) & 0x7FF);
  in.route_pending = true;
  in.route_drop = -1;
  in.dest = 0;
  in.length = 0;
  in.state = InputState::InPacket;
  in.reservation_until = kNever;
}

void Model::word(int input, uint32_t data, bool first, bool last) {
  Input& in = inputs_[input];
  switch (in.state) {
    case InputState::Disabled:
      return;
    case InputState::Waiting:
    case InputState::Discarding:
      if (!first) {
        if (in.state == InputState::Discarding && last) in.state = InputState::Idle;
        return;
      }
      break;
    case InputState::Idle:
      if (!first) {
        drop(input, kDropNoStart);
        in.state = last ? InputState::Idle : InputState::Discarding;
        return;
      }
      break;
    case InputState::InPacket:
      if (first) {
        drop(input, kDropCut);
        break;
      }
      check_word(input, data, last);
      return;
  }

  // a start flag: word 0 of a new packet
  begin(input, data);
  int kind = -1;
  if ((data >> 29) != 0)
    kind = kDropVersion;
  else if (in.apid == kIdleApid)
    kind = kDropIdle;
  else if (last)
    kind = kDropEarlyLast;
  if (kind >= 0) {
    drop(input, kind);
    in.state = last ? InputState::Idle : InputState::Discarding;
  }
}

void Model::check_word(int input, uint32_t data, bool last) {
  Input& in = inputs_[input];
  const size_t index = in.words.size();
  in.words.push_back(data);
  int kind = -1;
  if (index == 1) {
    const uint32_t length_field = data >> 16;
    const uint32_t total = length_field + 7;
    const uint32_t length = total / 4;
    if (in.route_pending) error("route of input " + std::to_string(input) + " not decided at word 1");
    if (total % 4 != 0 || length < kMinWords || length > static_cast<uint32_t>(max_words_[input]))
      kind = kDropLength;
    else if (in.route_drop >= 0)
      kind = in.route_drop;
    else {
      in.length = static_cast<int>(length);
      if (length == 2 && !last) kind = kDropMissingLast;
      if (length > 2 && last) kind = kDropEarlyLast;
    }
  } else if (static_cast<int>(index) < in.length - 1) {
    if (last) kind = kDropEarlyLast;
  } else if (!last) {
    kind = kDropMissingLast;
  }
  if (kind >= 0) {
    drop(input, kind);
    in.state = last ? InputState::Idle : InputState::Discarding;
    return;
  }
  if (static_cast<int>(index) == in.length - 1) queue_packet(input);
}

void Model::queue_packet(int input) {
  Input& in = inputs_[input];
  auto p = std::make_unique<Packet>();
  p->serial = in.serial++;
  p->input = input;
  p->words = in.words;
  p->dest = in.dest;
  p->first_edge = in.first_edge;
  p->last_edge = edge_;
  for (int o = 0; o < kMaxOutputs; ++o) {
    const bool dest = o < config_.outputs && ((in.dest >> o) & 1);
    p->done[o] = !dest;
    p->done_edge[o] = edge_;
    p->fate[o] = was_closed_[o] ? Fate::Release : Fate::Send;
    if (dest && edge_ < closed_change_[o] + 2) p->fate[o] = Fate::Either;
  }
  count(reg_packets_in(input));
  count(reg_words_in(input), static_cast<uint32_t>(in.words.size()));
  queues_[input].push_back(std::move(p));
  in.words.clear();
  in.state = InputState::Idle;
  in.reservation_until = edge_ + kReturnMargin;
  in.returns.push_back({in.reservation_until, (max_words_[input] + 1) / 2 - queues_[input].back()->ring_words(), 0});
}

void Model::end_edge() {
  for (int i = 0; i < config_.inputs; ++i) {
    Input& in = inputs_[i];
    while (!in.returns.empty() && in.returns.front().until <= edge_) in.returns.pop_front();
    if (!in.route_pending || in.state != InputState::InPacket) continue;
    in.route_pending = false;
    in.dest = route(i, in.apid, &in.route_drop);
  }
  release_done();
}

// Registers

Refusal Model::write_refusal(uint32_t addr, uint32_t data) const {
  addr &= 0xFFF;
  if (addr & 3) return Refusal::Accepted;
  if (addr >= kRegMaxWords0 && addr < kRegMaxWords0 + 4 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegMaxWords0) / 4);
    if (i >= config_.inputs) return Refusal::Accepted;
    const uint32_t v = data & 0x1FF;
    bool refused = input_enabled(i) || v < kMinWords || v > kMaxWordsCap || certainly_not_empty(i);
    for (int o = 0; o < config_.outputs; ++o) refused = refused || v > quantum_[i][o];
    if (refused) return Refusal::Refused;
    return certainly_empty(i) ? Refusal::Accepted : Refusal::Either;
  }
  if (addr >= kRegQuantum0 && addr < kRegQuantum0 + 8 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegQuantum0) / 8);
    const int o = static_cast<int>((addr - kRegQuantum0) / 4 % 2);
    if (i >= config_.inputs || o >= config_.outputs) return Refusal::Accepted;
    return (data & 0xFFF) < static_cast<uint32_t>(max_words_[i]) ? Refusal::Refused : Refusal::Accepted;
  }
  return Refusal::Accepted;
}

void Model::write(uint32_t addr, uint32_t data, bool refused) {
  addr &= 0xFFF;
  if (refused || (addr & 3)) return;
  const uint32_t imask = config_.input_mask(), omask = config_.output_mask();
  if (addr == kRegInEnable) {
    const uint32_t now = data & imask;
    for (int i = 0; i < config_.inputs; ++i) {
      const bool was = (in_enable_ >> i) & 1, is = (now >> i) & 1;
      Input& in = inputs_[i];
      if (!was && is) in.state = InputState::Waiting;
      if (was && !is) {
        if (in.state == InputState::InPacket) {
          drop(i, kDropDisabled);
        }
        in.state = InputState::Disabled;
      }
    }
    in_enable_ = now;
  } else if (addr == kRegOutEnable) {
    out_enable_ = data & omask;
    for (int o = 0; o < config_.outputs; ++o) update_closed(o);
  } else if (addr >= kRegMaxWords0 && addr < kRegMaxWords0 + 4 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegMaxWords0) / 4);
    if (i < config_.inputs) max_words_[i] = static_cast<int>(data & 0x1FF);
  } else if (addr >= kRegHoldoff0 && addr < kRegHoldoff0 + 4 * kMaxOutputs) {
    const int o = static_cast<int>((addr - kRegHoldoff0) / 4);
    if (o < config_.outputs) holdoff_[o] = data & 0xFFFFFF;
  } else if (addr == kRegDefaultRoute) {
    default_route_ = data & ((1u << (2 * config_.inputs)) - 1);
  } else if (addr == kRegErrStatus) {
    err_status_ &= ~data;
  } else if (addr == kRegErrEnable) {
    err_enable_ = data & 0x3F;
  } else if (addr == kRegEvtStatus) {
    evt_status_ &= ~data;
  } else if (addr == kRegEvtEnable) {
    evt_enable_ = data & omask;
  } else if (addr >= kRegQuantum0 && addr < kRegQuantum0 + 8 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegQuantum0) / 8);
    const int o = static_cast<int>((addr - kRegQuantum0) / 4 % 2);
    if (i < config_.inputs && o < config_.outputs) quantum_[i][o] = data & 0xFFF;
  } else if (addr >= kRegRoute0 && addr < kRegRoute0 + 8 * kRoutes) {
    const int n = static_cast<int>((addr - kRegRoute0) / 8);
    if (addr & 4)
      route_dest_[n] = data & 0x30F;
    else
      route_match_[n] = data & 0x87FF07FF;
  }
}

Expect Model::read(uint32_t addr) const {
  addr &= 0xFFF;
  Expect e;
  e.mask = 0xFFFFFFFF;
  if (addr & 3) return e;
  const int N = config_.inputs, M = config_.outputs;
  auto input_field = [&](uint32_t base, uint32_t stride, int count) {
    return addr >= base && addr < base + stride * count && (addr - base) % stride == 0;
  };
  if (addr == kRegId) {
    e.value = kIdValue;
  } else if (addr == kRegInEnable) {
    e.value = in_enable_;
  } else if (addr == kRegOutEnable) {
    e.value = out_enable_;
  } else if (addr == kRegStatus) {
    for (int i = 0; i < N; ++i) {
      if (certainly_empty(i))
        e.value |= 1u << i;
      else if (!certainly_not_empty(i))
        e.mask &= ~(1u << i);
    }
    for (int o = 0; o < M; ++o) {
      if (was_closed_[o]) e.value |= 1u << (8 + o);
      // a read shows the state of its setup cycle
      if (edge_ < closed_change_[o] + 4) e.mask &= ~(1u << (8 + o));
    }
  } else if (input_field(kRegMaxWords0, 4, kMaxInputs)) {
    const int i = static_cast<int>((addr - kRegMaxWords0) / 4);
    e.value = i < N ? static_cast<uint32_t>(max_words_[i]) : 0;
  } else if (input_field(kRegHoldoff0, 4, kMaxOutputs)) {
    const int o = static_cast<int>((addr - kRegHoldoff0) / 4);
    e.value = o < M ? holdoff_[o] : 0;
  } else if (addr == kRegDefaultRoute) {
    e.value = default_route_;
    // the destination bit of an output the build lacks may be kept or not
    if (M < 2)
      for (int i = 0; i < N; ++i) e.mask &= ~(2u << (2 * i));
    if (M < 2) e.value &= e.mask;
  } else if (addr == kRegBuild) {
    e.value = static_cast<uint32_t>(N) | (static_cast<uint32_t>(M) << 4) |
              (static_cast<uint32_t>(config_.ring_addr_w) << 8);
  } else if (addr == kRegErrStatus) {
    e.value = err_status_;
  } else if (addr == kRegErrEnable) {
    e.value = err_enable_;
  } else if (addr == kRegEvtStatus) {
    e.value = evt_status_;
  } else if (addr == kRegEvtEnable) {
    e.value = evt_enable_;
  } else if (addr >= kRegQuantum0 && addr < kRegQuantum0 + 8 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegQuantum0) / 8);
    const int o = static_cast<int>((addr - kRegQuantum0) / 4 % 2);
    e.value = (i < N && o < M) ? quantum_[i][o] : 0;
  } else if (addr == kRegCorrected || addr == kRegUncorrectable || addr == kRegTmrFixes) {
    e.value = counter(addr);
  } else if (addr >= kRegRoute0 && addr < kRegRoute0 + 8 * kRoutes) {
    const int n = static_cast<int>((addr - kRegRoute0) / 8);
    if (addr & 4) {
      e.value = route_dest_[n];
      // permit bits of inputs and destination bits of outputs the build lacks
      e.mask &= ~((0xFu & ~config_.input_mask()) | ((3u & ~config_.output_mask()) << 8));
      e.value &= e.mask;
    } else {
      e.value = route_match_[n];
    }
  } else if (addr >= kRegInputCounters0 && addr < kRegInputCounters0 + 0x40 * kMaxInputs) {
    const int i = static_cast<int>((addr - kRegInputCounters0) / 0x40);
    const uint32_t word = (addr - kRegInputCounters0) % 0x40 / 4;
    e.value = (i < N && word < 12) ? counter(addr) : 0;
  } else if (addr >= kRegOutputCounters0 && addr < kRegOutputCounters0 + 0x20 * kMaxOutputs) {
    const int o = static_cast<int>((addr - kRegOutputCounters0) / 0x20);
    const uint32_t word = (addr - kRegOutputCounters0) % 0x20 / 4;
    e.value = (o < M && word < 5) ? counter(addr) : 0;
  }
  return e;
}

// Outputs

bool Model::output_open(int output) const { return !was_closed_[output]; }

void Model::update_closed(int output) {
  const bool closed = !((out_enable_ >> output) & 1) || flushing_[output];
  if (closed) {
    if (was_closed_[output]) return;
    was_closed_[output] = true;
    closed_change_[output] = edge_;
    begun_closed_[output] = 0;
    for (int i = 0; i < config_.inputs; ++i)
      for (auto& p : queues_[i])
        if (!p->done[output] && !p->begun[output]) p->fate[output] = Fate::Either;
    return;
  }
  // closed is a level: an output enabled again takes no new packet before
  // its current one ends, but entries written from now on wait for it
  if (!was_closed_[output]) return;
  was_closed_[output] = false;
  closed_change_[output] = edge_;
  for (int i = 0; i < config_.inputs; ++i)
    for (auto& p : queues_[i])
      if (!p->done[output] && !p->begun[output] && p->fate[output] == Fate::Release &&
          p->last_edge + kWriteWindow >= edge_)
        p->fate[output] = Fate::Either;
}

std::vector<Packet*> Model::waiting(int input, int output) const {
  std::vector<Packet*> v;
  for (const auto& p : queues_[input])
    if (!p->done[output] && !p->begun[output]) v.push_back(p.get());
  return v;
}

std::vector<Packet*> Model::waiting(int output) const {
  std::vector<Packet*> v;
  for (int i = 0; i < config_.inputs; ++i)
    for (Packet* p : waiting(i, output)) v.push_back(p);
  return v;
}

std::vector<Packet*> Model::candidates(int output) {
  std::vector<Packet*> v;
  for (int i = 0; i < config_.inputs; ++i)
    for (const auto& p : queues_[i]) {
      if (p->done[output] || p->begun[output]) continue;
      if (p->fate[output] != Fate::Release) v.push_back(p.get());
      if (p->fate[output] == Fate::Send) break;
    }
  return v;
}

void Model::begin_packet(int output, Packet* packet) {
  if (current_[output]) error("output " + std::to_string(output) + " began a packet inside another");
  if (packet->fate[output] == Fate::Release)
    error("output " + std::to_string(output) + " sends packet " + std::to_string(packet->serial) + " of input " +
          std::to_string(packet->input) + ", written while the output was closed");
  for (auto& p : queues_[packet->input]) {
    if (p.get() == packet) break;
    if (p->done[output] || p->begun[output]) continue;
    if (p->fate[output] == Fate::Send)
      error("output " + std::to_string(output) + " passed over packet " + std::to_string(p->serial) + " of input " +
            std::to_string(p->input) + " for a later one");
    p->done[output] = true;
    p->done_edge[output] = edge_;
    count(reg_flushed(output));
  }
  // a closed output sends only what it had begun to read: the packet at the
  // port and up to three after it, and none once it flushes
  if (was_closed_[output]) {
    if (flushing_[output])
      error("output " + std::to_string(output) + " began a packet while flushing");
    else if (++begun_closed_[output] > 3)
      error("output " + std::to_string(output) + " began more than three packets after it was disabled");
  }
  packet->begun[output] = true;
  current_[output] = packet;
  taken_[output] = 0;
}

void Model::output_word(int output) {
  count(reg_words_out(output));
  ++taken_[output];
}

void Model::end_packet(int output, Packet* packet) {
  if (!packet->done[output]) {
    packet->done[output] = true;
    packet->done_edge[output] = edge_;
  }
  count(reg_packets_out(output));
  if (packet->poisoned()) {
    count(reg_poisoned(output));
    err_status_ |= 1u << kErrPoisoned;
  }
  current_[output] = nullptr;
  last_end_[output] = edge_;
  update_closed(output);
  release_done();
}

void Model::cut_packet(int output, Packet* packet) {
  if (!packet->done[output]) {
    packet->done[output] = true;
    packet->done_edge[output] = edge_;
    count(reg_flushed(output));
  }
  current_[output] = nullptr;
  last_end_[output] = edge_;
  update_closed(output);
  release_done();
}

void Model::holdoff_edge(int output, bool tvalid, bool tready, bool forced) {
  if (forced) return;
  if (!tvalid || tready) {
    holdoff_count_[output] = 0;
    return;
  }
  ++holdoff_count_[output];
  // a limit written below the count flushes at the next stalled edge
  if (holdoff_[output] == 0 || flushing_[output] || holdoff_count_[output] < holdoff_[output]) return;
  flushing_[output] = true;
  flush_edge_[output] = edge_;
  count(reg_flushes(output));
  evt_status_ |= 1u << output;

  // The packet on the port needs no more ring words for this output, so the
  // flush marks it done like every other packet waiting here, also when the
  // held word is its last. Only a cut packet counts as flushed. The edge is
  // the latest at which the mark is certain.
  if (Packet* p = current_[output]) {
    p->done[output] = true;
    p->done_edge[output] = edge_ + kSweepWindow;
    if (taken_[output] + 1 < p->words.size()) count(reg_flushed(output));
  }
  update_closed(output);
}

void Model::flush_word_accepted(int output) {
  if (!flushing_[output]) return;
  flushing_[output] = false;
  update_closed(output);
}

void Model::release_done() {
  for (int o = 0; o < config_.outputs; ++o) {
    if (!was_closed_[o]) continue;
    // a disabled output may still send what it had begun to read, so the
    // sweep is certain only once it has been idle; a flush releases at once
    if (!flushing_[o] && current_[o] != nullptr) continue;
    const uint64_t closed_at = flushing_[o] ? closed_change_[o] : std::max(closed_change_[o], last_end_[o]);
    for (int i = 0; i < config_.inputs; ++i)
      for (auto& p : queues_[i]) {
        if (p->done[o] || p->begun[o] || p->fate[o] == Fate::Send) continue;
        const uint64_t by = std::max(closed_at + kSweepWindow, p->last_edge + kWriteWindow + 1);
        if (edge_ < by) continue;
        p->done[o] = true;
        p->done_edge[o] = by;
        count(reg_flushed(o));
      }
  }
  for (int i = 0; i < config_.inputs; ++i) {
    auto& q = queues_[i];
    while (!q.empty()) {
      const Packet& p = *q.front();
      bool all = true;
      for (int o = 0; o < config_.outputs; ++o) all = all && p.done[o];
      if (!all) break;
      // keep it while the admission checks may still see it
      uint64_t last = 0;
      for (int o = 0; o < config_.outputs; ++o) last = std::max(last, p.done_edge[o]);
      if (edge_ < last + kReleaseMargin + kQueueEntries) break;
      retire(std::move(q.front()));
      q.pop_front();
    }
  }
}

void Model::retire(std::unique_ptr<Packet> packet) {
  for (int o = 0; o < config_.outputs; ++o)
    if (current_[o] == packet.get()) {
      held_.push_back(std::move(packet));
      return;
    }
}

void Model::settle() {
  for (int i = 0; i < config_.inputs; ++i)
    for (auto& p : queues_[i])
      for (int o = 0; o < config_.outputs; ++o) {
        if (p->done[o]) continue;
        if (p->begun[o]) {
          error("packet " + std::to_string(p->serial) + " of input " + std::to_string(i) +
                " still open at output " + std::to_string(o));
          continue;
        }
        if (p->fate[o] == Fate::Send)
          error("packet " + std::to_string(p->serial) + " of input " + std::to_string(i) + " never sent on output " +
                std::to_string(o));
        p->done[o] = true;
        p->done_edge[o] = edge_;
        count(reg_flushed(o));
      }
  for (auto& q : queues_) {
    for (auto& p : q) retire(std::move(p));
    q.clear();
  }
}

// Faults

void Model::ring_flip(Packet* packet, int ring_word, uint64_t data_bits, uint8_t check_bits, bool begun_ok) {
  if (packet->flips.count(ring_word)) error("a ring word flipped twice in one test step");
  for (int o = 0; o < config_.outputs; ++o)
    if (packet->begun[o] && !begun_ok) error("upset in a packet that an output has begun");
  const bool was_poisoned = packet->poisoned();
  const uint64_t data = packet->pair(ring_word);
  const int cls = ring_syndrome_class(data ^ data_bits, ring_check(data) ^ check_bits);
  packet->flips[ring_word] = {data_bits, check_bits};
  if (cls == 1) {
    count(kRegCorrected);
    err_status_ |= 1u << kErrCorrected;
  }
  if (cls == 2 && !was_poisoned) {
    count(kRegUncorrectable);
    err_status_ |= 1u << kErrUncorrectable;
  }
}

void Model::tmr_fix(int n) {
  count(kRegTmrFixes, static_cast<uint32_t>(n));
  err_status_ |= 1u << kErrTmr;
}

// Admission

namespace {

bool certainly_present(const Packet& p, int outputs, const std::array<bool, kMaxOutputs>& flushing) {
  for (int o = 0; o < outputs; ++o) {
    if (p.done[o]) continue;
    if (p.begun[o] && !flushing[o]) return true;
    if (!p.begun[o] && p.fate[o] == Fate::Send) return true;
  }
  return false;
}

bool certainly_gone(const Packet& p, int outputs, uint64_t edge, uint64_t position) {
  for (int o = 0; o < outputs; ++o)
    if (!p.done[o] || p.done_edge[o] + kReleaseMargin + position > edge) return false;
  return true;
}

}  // namespace

bool Model::admission_certain_low(int input) const {
  const Input& in = inputs_[input];
  if (in.state == InputState::Disabled || in.state == InputState::InPacket) return false;
  int entries = 0, words = 0;
  bool present = false;
  for (const auto& p : queues_[input]) {
    present = present || certainly_present(*p, config_.outputs, flushing_);
    if (!present) continue;
    ++entries;
    words += p->ring_words();
  }
  const int need = (max_words_[input] + 1) / 2;
  return entries >= kQueueEntries || words > config_.ring_words() - need;
}

bool Model::admission_certain_high(int input) const {
  const Input& in = inputs_[input];
  if (in.state == InputState::Disabled || in.state == InputState::InPacket) return true;
  int entries = 0, words = 0;
  bool gone = true;
  uint64_t position = 0;
  for (const auto& p : queues_[input]) {
    gone = gone && certainly_gone(*p, config_.outputs, edge_, position++);
    if (gone) continue;
    ++entries;
    words += p->ring_words();
  }
  const int need = (max_words_[input] + 1) / 2;
  for (const auto& r : in.returns)
    if (edge_ < r.until) {
      entries += r.entries;
      words += r.words;
    }
  return entries < kQueueEntries && words <= config_.ring_words() - need;
}

bool Model::certainly_empty(int input) const {
  const Input& in = inputs_[input];
  if (in.state == InputState::InPacket || edge_ < in.reservation_until) return false;
  uint64_t position = 0;
  for (const auto& p : queues_[input])
    if (!certainly_gone(*p, config_.outputs, edge_, position++)) return false;
  return true;
}

bool Model::certainly_not_empty(int input) const {
  const Input& in = inputs_[input];
  if (in.state == InputState::InPacket && in.words.size() > 0 && edge_ > in.first_edge + 4) return true;
  for (const auto& p : queues_[input])
    if (certainly_present(*p, config_.outputs, flushing_) && p->last_edge + kWriteWindow < edge_) return true;
  return false;
}

uint64_t Model::service_bound(int input, int output) const {
  uint64_t largest = 0;
  for (int j = 0; j < config_.inputs; ++j) largest = std::max<uint64_t>(largest, static_cast<uint64_t>(max_words_[j]));
  uint64_t bound = 7 + 4 * (largest + largest % 2);
  for (int j = 0; j < config_.inputs; ++j) {
    if (j == input) continue;
    const uint64_t w = quantum_[j][output] + static_cast<uint64_t>(max_words_[j]) - 1;
    bound += w + w / 3;
  }
  return bound;
}

// ---------------------------------------------------------------------------
// Receiver

bool Receiver::word(uint32_t data, bool first, bool last) {
  if (first) {
    if (!words_.empty()) ++dropped_;
    words_.clear();
  } else if (words_.empty()) {
    return false;
  }
  words_.push_back(data);
  if (!last) return false;
  done_ = words_;
  words_.clear();
  return true;
}

}  // namespace rtr
