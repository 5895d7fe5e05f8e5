#include <algorithm>
#include <bitset>
#include <cstdio>
#include <stdexcept>

#include "mlg_model.h"

namespace mlg {

namespace {

// Malformed kinds, in priority order
enum Malformed { kSofInFrame, kShortLine, kLongLine, kEarlyEof, kLateEof, kMissingSof };

// Error causes
enum ErrCause {
  kErrMalformed,
  kErrOverrun,
  kErrCorrected,
  kErrUncorrectable,
  kErrTmr,
  kErrWatchdog,
  kErrConfig,
  kErrAxi,
  kErrDrop,
  kErrEncoder
};

constexpr uint32_t kErrCauses = 0x3FF;

void inc(uint32_t& counter) {
  if (counter < 0xFFFF) ++counter;
}

Tri tri_or(Tri a, Tri b) {
  if (a == Tri::Yes || b == Tri::Yes) return Tri::Yes;
  if (a == Tri::Either || b == Tri::Either) return Tri::Either;
  return Tri::No;
}

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

int popcount64(uint64_t v) { return static_cast<int>(std::bitset<64>(v).count()); }

WeightWord fill_word(uint32_t seed, int g) {
  WeightWord w;
  w.data = fill_row(seed, g);
  w.check = weight_check(w.data);
  return w;
}

}  // namespace

Model::Model(Build build)
    : build_(build),
      mem_(build.total_words()),
      chan_(build.channels),
      oracle_(build.channels) {
  reset(0);
}

// ---------------------------------------------------------------------------
// Slot table

namespace {

std::vector<int> owner_slots(uint64_t table, int owner) {
  std::vector<int> slots;
  for (int s = 0; s < kSlots; ++s)
    if (static_cast<int>((table >> (4 * s)) & 0xF) == owner) slots.push_back(s);
  return slots;
}

}  // namespace

bool slot_table_legal(uint64_t table, int channels) {
  std::vector<int> owners;
  for (int c = 0; c < channels; ++c) owners.push_back(c);
  owners.push_back(kOwnerScrub);
  owners.push_back(kOwnerHost);
  for (int owner : owners) {
    const std::vector<int> slots = owner_slots(table, owner);
    if (slots.empty()) return false;
    if (owner < kOwnerScrub && slot_table_gap(table, owner) > 6) return false;
    if (owner == kOwnerHost && slots.size() > 2) return false;
    for (size_t i = 0; i < slots.size(); ++i)
      for (size_t j = i + 1; j < slots.size(); ++j) {
        const int d = slots[j] - slots[i];
        if (std::min(d, kSlots - d) < 3) return false;
      }
  }
  return true;
}

int slot_table_gap(uint64_t table, int owner) {
  const std::vector<int> slots = owner_slots(table, owner);
  if (slots.empty()) return 0;
  int gap = 0;
  for (size_t i = 0; i < slots.size(); ++i) {
    const int next = i + 1 < slots.size() ? slots[i + 1] : slots[0] + kSlots;
    gap = std::max(gap, next - slots[i]);
  }
  return gap;
}

void Model::set_flight_oracle(int ch, FlightOracle oracle) { oracle_.at(ch) = std::move(oracle); }

void Model::error(const std::string& text) {
  if (errors_.size() < 200) errors_.push_back(text);
}

void Model::set_err(int cause) { irq_err_status_ |= 1u << cause; }

void Model::count_ecc(Ecc status, uint32_t* corrected, uint32_t* uncorrectable) {
  if (status == Ecc::Corrected) {
    inc(*corrected);
    set_err(kErrCorrected);
  } else if (status == Ecc::Uncorrectable) {
    inc(*uncorrectable);
    set_err(kErrUncorrectable);
  }
}

// ---------------------------------------------------------------------------
// Reset and time

void Model::reset(uint64_t edge) {
  now_ = edge;
  mem_.clear_all();
  quiet_ = true;
  init_done_ = Tri::Either;

  slot_next_low_ = static_cast<uint32_t>(kResetSlotTable);
  slot_table_ = kResetSlotTable;
  scrub_interval_ = 32;
  scrub_enable_ = true;
  irq_err_status_ = irq_err_enable_ = irq_evt_status_ = irq_evt_enable_ = 0;
  scrub_corrected_ = scrub_uncorrectable_ = 0;
  host_corr_ = host_unc_ = axi_errors_ = 0;
  flips_ = 0;
  tmr_fixes_ = 0;

  int share = build_.total_words() / build_.channels / 1024;
  int size_code = 0;
  while ((1 << size_code) < share) ++size_code;
  for (int c = 0; c < build_.channels; ++c) {
    Channel fresh;
    fresh.part_size = size_code;
    fresh.part_base = c << size_code;
    fresh.hash_seed = 0x4A5B0000u + c;
    for (int f = 0; f < kConv1Filters; ++f) fresh.kernel[f] = kResetKernels[f];
    fresh.weight_seed = 0x3B1D0000u + static_cast<uint32_t>(c);
    for (int g = 0; g < kConv2Filters; ++g) fresh.weight_mem[g] = fill_word(fresh.weight_seed, g);
    // the fill starts when the core leaves reset, two edges after the release
    fresh.weight_busy_until = edge + 2 + kWeightFillCycles + 1;
    fresh.apid = 0x100 + c;
    chan_[c] = std::move(fresh);
    chan_[c].bucket.reset(chan_[c].token_depth, edge);
    chan_[c].bucket.set(edge, false, chan_[c].token_rate, chan_[c].token_depth);
  }
}

void Model::set_init_done(bool done) { init_done_ = done ? Tri::Yes : Tri::No; }

void Model::quiesce(uint64_t edge) {
  sync(edge);
  for (auto& c : chan_) {
    c.busy_after_disable = Tri::No;
    c.clearing = Tri::No;
  }
  quiet_ = true;
}

void Model::channel_idle(int ch) {
  if (now_ < chan_[ch].clearing_until) error("channel " + std::to_string(ch) + " reads idle during its clear");
  chan_[ch].busy_after_disable = Tri::No;
  chan_[ch].clearing = Tri::No;
}

void Model::sync(uint64_t edge) {
  if (edge < now_) error("model: time went backwards");
  now_ = edge;
  for (int ch = 0; ch < build_.channels; ++ch) {
    check_watchdog(ch, edge);
    chan_[ch].bucket.run_to(edge);
    settle(ch);
    if (chan_[ch].weight_upset_rows && edge > chan_[ch].weight_upset_edge) decode_weight_upsets(ch);
  }
}

void Model::settle(int ch) {
  Channel& c = chan_[ch];
  while (c.decided < c.summaries.size() && c.summaries[c.decided].decision >= 0) {
    if (c.summaries[c.decided].decision == 0) {
      inc(c.token_drops);
      set_err(kErrDrop);
    }
    ++c.decided;
  }
}

// ---------------------------------------------------------------------------
// Ingest

void Model::check_watchdog(int ch, uint64_t edge) {
  Channel& c = chan_[ch];
  if (!c.enable || c.state != Ingest::InFrame || c.watchdog == 0) return;
  const uint64_t fire = c.last_accept + c.watchdog + kWatchdogOffset;
  if (fire > edge) return;
  c.bucket.run_to(fire);
  inc(c.watchdogs);
  set_err(kErrWatchdog);
  abort_frame(ch, fire, true);
  c.state = Ingest::Dropping;
}

void Model::pixel(uint64_t edge, int ch, uint16_t data, bool sof, bool eol, bool last) {
  sync(edge);
  quiet_ = false;
  Channel& c = chan_[ch];
  if (!c.enable) return;
  ++c.pixels;
  c.last_accept = edge;
  const uint16_t value = data & 0xFFF;

  switch (c.state) {
    case Ingest::Idle:
      if (sof) {
        start_frame(ch);
        check_pixel(ch, edge, value, eol, last);
      } else {
        malformed(ch, kMissingSof);
        c.state = Ingest::Dropping;
      }
      break;
    case Ingest::Dropping:
      if (sof) {
        start_frame(ch);
        check_pixel(ch, edge, value, eol, last);
      }
      break;
    case Ingest::InFrame:
      if (sof) {
        malformed(ch, kSofInFrame);
        abort_frame(ch, edge, false);
        start_frame(ch);
      }
      check_pixel(ch, edge, value, eol, last);
      break;
  }
}

void Model::start_frame(int ch) {
  Channel& c = chan_[ch];
  c.state = Ingest::InFrame;
  ++c.frame_starts;
  c.x = 0;
  c.y = 0;
  c.frame_w = 16 * c.width;
  c.frame_h = 16 * c.height;
  c.frame_cfg.learn = c.learn;
  c.frame_cfg.aging = c.aging;
  c.frame_cfg.swap = c.swap_pending;
  c.frame_cfg.lthresh = c.lthresh;
  c.frame_cfg.satlim = c.satlim;
  c.frame_cfg.novelty = c.novelty;
  c.frame_cfg.trig_on = c.trig_on;
  c.frame_cfg.trig_off = c.trig_off;
  c.frame_cfg.period = c.period;
  c.swap_pending = false;
  c.row_pixels.assign(static_cast<size_t>(16) * c.frame_w, 0);
  c.row_sat.assign(static_cast<size_t>(16) * c.frame_w, 0);
  c.prev_out = 0;
  c.rec = Record{};
  c.trig_count = 0;
}

void Model::malformed(int ch, int kind) {
  Channel& c = chan_[ch];
  switch (kind) {
    case kSofInFrame: inc(c.sof_in_frame); break;
    case kShortLine: inc(c.short_lines); break;
    case kLongLine: inc(c.long_lines); break;
    case kEarlyEof: inc(c.early_eof); break;
    case kLateEof: inc(c.late_eof); break;
    case kMissingSof: inc(c.missing_sof); break;
    default: break;
  }
  set_err(kErrMalformed);
}

void Model::check_pixel(int ch, uint64_t edge, uint16_t value, bool eol, bool last) {
  Channel& c = chan_[ch];
  const int w = c.frame_w;
  const int h = c.frame_h;
  const bool last_column = c.x == w - 1;
  const bool last_pixel = last_column && c.y == h - 1;

  int kind = -1;
  if (eol && !last_column)
    kind = kShortLine;
  else if (last_column && !eol)
    kind = kLongLine;
  else if (last && !last_pixel)
    kind = kEarlyEof;
  else if (last_pixel && !last)
    kind = kLateEof;
  if (kind >= 0) {
    malformed(ch, kind);
    abort_frame(ch, edge, false);
    c.state = Ingest::Dropping;
    return;
  }

  // four frames in flight: the frame is dropped here instead of getting its record
  const FlightOracle& oracle = oracle_[ch];
  if (c.y == 15 && last_column && oracle.limit_drop && oracle.limit_drop(c.frame_starts - 1, edge)) {
    inc(c.overruns);
    set_err(kErrOverrun);
    c.state = Ingest::Dropping;
    c.rec = Record{};
    c.trig_count = 0;
    return;
  }

  // dead pixels and saturation
  bool dead = false;
  for (uint32_t e : c.dead) {
    if (!(e >> 31)) continue;
    const int column = e & 0x3FF;
    const int row = (e >> 16) & 0x3FF;
    const bool whole = (e >> 30) & 1;
    if (c.x == column && (whole || c.y == row)) dead = true;
  }
  uint16_t out = value;
  bool sat = value >= c.sat_level;
  if (dead) {
    out = c.x == 0 ? static_cast<uint16_t>(c.fill) : c.prev_out;
    sat = false;
  }
  const size_t at = static_cast<size_t>(c.y % 16) * w + c.x;
  c.row_pixels[at] = out;
  c.row_sat[at] = sat;
  c.prev_out = out;

  if (++c.x < w) return;
  c.x = 0;
  ++c.y;
  if (c.y % 16 == 0) {
    c.last_row_due = edge + 256ull * static_cast<uint64_t>(w / 16);
    if (oracle.encoder_overrun && oracle.encoder_overrun(c.frame_starts - 1, c.y / 16 - 1, edge)) {
      inc(c.overruns);
      set_err(kErrOverrun);
      process_marker(ch, edge, true, false, true);
      c.state = Ingest::Dropping;
      return;
    }
    tile_row_done(ch);
  }
  if (c.y == h) {
    end_frame(ch, edge);
    c.state = Ingest::Idle;
  }
}

void Model::abort_frame(int ch, uint64_t edge, bool watchdog) {
  Channel& c = chan_[ch];
  if (c.y >= 16) process_marker(ch, edge, true, watchdog);
}

void Model::end_frame(int ch, uint64_t edge) { process_marker(ch, edge, false, false); }

// ---------------------------------------------------------------------------
// Encoder, hasher, learning and scorer

void Model::tile_row_done(int ch) {
  Channel& c = chan_[ch];
  const int tile_row = c.y / 16 - 1;
  const int w = c.frame_w;
  const EncoderWeights weights = encoder_weights(ch);
  const FlightOracle& oracle = oracle_[ch];
  for (int col = 0; col < w / 16; ++col) {
    TilePixels tile;
    for (int r = 0; r < 16; ++r)
      for (int x = 0; x < 16; ++x) {
        const size_t at = static_cast<size_t>(r) * w + col * 16 + x;
        tile.value[r][x] = c.row_pixels[at];
        tile.sat[r][x] = c.row_sat[at] != 0;
      }
    // conv2 reads every row for every tile, so one uncorrectable row spoils them all
    const bool parity = oracle.encoder_invalid && oracle.encoder_invalid(c.frame_starts - 1, col, tile_row);
    if (parity) {
      inc(c.parity_errors);
      set_err(kErrEncoder);
    }
    process_tile(ch, col, tile_row, encode_tile(tile, weights), parity || c.weight_bad != 0);
  }
}

uint64_t Model::tiles_due_by() const {
  uint64_t due = 0;
  for (const auto& c : chan_) due = std::max(due, c.last_row_due);
  return due;
}

int Model::partition_first_word(int ch) const { return chan_[ch].part_base * 1024; }

int Model::partition_words(int ch) const { return 1024 << chan_[ch].part_size; }

int Model::half_row(int ch, int half, uint32_t idx) const {
  const int half_words = partition_words(ch) / 2;
  return (partition_first_word(ch) + half * half_words) / 8 + static_cast<int>(idx);
}

void Model::learn_boundary(int ch) {
  Channel& c = chan_[ch];
  const FrameCfg& cfg = c.frame_cfg;

  // without aging a sampled request is discarded and a deferred one waits
  if (!cfg.aging) {
    c.shadow_on = false;
    return;
  }
  const bool due = cfg.swap || c.swap_deferred || (cfg.period != 0 && c.frames_since_swap >= cfg.period);
  if (due) {
    if (c.holdoff == 0) {
      c.active_half ^= 1;
      const int half_words = partition_words(ch) / 2;
      mem_.clear_range(partition_first_word(ch) + (c.active_half ^ 1) * half_words, half_words);
      const int pixels = c.frame_w * c.frame_h;
      c.holdoff = std::max(1, (partition_words(ch) + pixels - 1) / pixels);
      c.frames_since_swap = 0;
      c.swap_deferred = false;
      inc(c.swaps);
    } else if (!c.swap_deferred) {
      c.swap_deferred = true;
      inc(c.deferred);
    }
  }
  c.shadow_on = c.holdoff == 0;
}

void Model::process_tile(int ch, int col, int row, const TileFeatures& f, bool encoder_invalid) {
  Channel& c = chan_[ch];
  if (c.boundary_pending) {
    learn_boundary(ch);
    c.boundary_pending = false;
  }

  TileTrace t;
  t.frame_no = c.records_emitted;
  t.col = col;
  t.row = row;
  t.features = f;
  t.hash = hash_tile(f.sig, f.bright, c.hash_seed, c.bands, c.part_size);
  t.active_half = c.active_half;
  t.shadow_on = c.shadow_on;

  // lookups in the active half
  const int n = c.bands;
  uint64_t bits[kMaxBands] = {};
  bool present[kMaxBands] = {};
  bool invalid = encoder_invalid;
  int missing = 0;
  for (int b = 0; b < n; ++b) {
    for (int m = 0; m < c.k; ++m) bits[b] |= 1ull << t.hash.pos[b][m];
    const int addr = half_row(ch, c.active_half, t.hash.idx[b]) * kBanks + b;
    const WordRead r = mem_.read(addr);
    count_ecc(r.status, &c.lookup_corr, &c.lookup_unc);
    if (r.status == Ecc::Uncorrectable) invalid = true;
    present[b] = (r.data & bits[b]) == bits[b];
    if (!present[b]) ++missing;
  }
  t.score = missing;
  t.invalid = invalid;
  t.encoder_invalid = encoder_invalid;

  // insert
  const FrameCfg& cfg = c.frame_cfg;
  if (cfg.learn && !invalid && f.satcnt < cfg.satlim && missing < cfg.lthresh) {
    t.inserted = true;
    inc(c.inserted);
    for (int b = 0; b < n; ++b) {
      if (!present[b]) {
        const int addr = half_row(ch, c.active_half, t.hash.idx[b]) * kBanks + b;
        count_ecc(mem_.rmw_set(addr, bits[b]), &c.insert_corr, &c.insert_unc);
        t.insert_words.push_back(addr);
      }
      if (c.shadow_on) {
        const int addr = half_row(ch, c.active_half ^ 1, t.hash.idx[b]) * kBanks + b;
        count_ecc(mem_.rmw_set(addr, bits[b]), &c.insert_corr, &c.insert_unc);
        t.insert_words.push_back(addr);
      }
    }
  }

  // scorer
  inc(c.scored);
  ++c.rec.tiles;
  if (invalid) {
    ++c.rec.hist[kHistBins - 1];
  } else {
    ++c.rec.hist[missing];
    TopEntry e;
    e.score = missing;
    e.bright = f.bright;
    e.col = col;
    e.row = row;
    e.valid = true;
    auto& top = c.rec.top;
    if (c.rec.top_count < kTopN || missing > top[kTopN - 1].score) {
      int at = std::min(c.rec.top_count, kTopN - 1);
      while (at > 0 && top[at - 1].score < missing) {
        top[at] = top[at - 1];
        --at;
      }
      top[at] = e;
      if (c.rec.top_count < kTopN) ++c.rec.top_count;
    }
    if (missing >= cfg.novelty) ++c.trig_count;
  }
  if (!c.trigger && cfg.trig_on != 0 && c.trig_count >= cfg.trig_on) {
    c.trigger = true;
    irq_evt_status_ |= 1u << ch;
  }
  c.trace.push_back(std::move(t));
}

void Model::process_marker(int ch, uint64_t edge, bool aborted, bool watchdog, bool overrun) {
  Channel& c = chan_[ch];
  if (c.boundary_pending) {
    learn_boundary(ch);
    c.boundary_pending = false;
  }
  if (c.trig_count < c.frame_cfg.trig_off) c.trigger = false;

  Summary s;
  s.frame_no = c.records_emitted++;
  s.end_edge = edge;
  s.decision_edge = edge + kDecisionDelay;
  s.rec = c.rec;
  s.rec.aborted = aborted;
  s.rec.watchdog = watchdog;
  s.rec.overrun = overrun;
  s.rec.trigger = c.trigger;
  s.degraded = c.degraded_uncertain ? -1 : (c.degraded ? 1 : 0);
  c.summaries.push_back(s);
  if (s.decision_edge < c.bucket.at()) error("model: token decision edge already passed (events out of order)");
  c.bucket.push_decision(s.decision_edge, &c.summaries.back());

  inc(c.records);
  if (aborted) inc(c.aborted);

  // an aborted frame can end early, so only complete frames serve the hold-off
  ++c.frames_since_swap;
  if (c.holdoff > 0 && !aborted) --c.holdoff;
  c.boundary_pending = true;
  c.rec = Record{};
  c.trig_count = 0;
}

// ---------------------------------------------------------------------------
// Telemetry packets

void Model::packet(const ObservedPacket& p) {
  const int ch = p.bytes[11];
  if (ch >= build_.channels) {
    error("packet names channel " + std::to_string(ch) + " which the build does not have");
    return;
  }
  Channel& c = chan_[ch];
  c.bucket.run_to(now_);
  settle(ch);
  const uint32_t frame = (static_cast<uint32_t>(p.bytes[6]) << 24) | (p.bytes[7] << 16) | (p.bytes[8] << 8) | p.bytes[9];
  const std::string who = "channel " + std::to_string(ch) + " packet seq " + std::to_string(c.seq_seen) + " frame " +
                          std::to_string(frame);
  if (frame < c.next_summary || frame >= c.summaries.size()) {
    error(who + ": frame number not expected (next expected frame " + std::to_string(c.next_summary) + ", " +
          std::to_string(c.summaries.size()) + " records so far)");
    return;
  }

  // summaries skipped before this packet
  uint32_t token_before = 0;
  for (size_t i = 0; i < c.next_summary; ++i)
    if (c.summaries[i].decision == 0) ++token_before;
  while (c.next_summary < frame) {
    Summary& s = c.summaries[c.next_summary];
    if (s.decision < 0) {
      error(who + ": earlier frame " + std::to_string(s.frame_no) + " has no token decision yet");
    } else if (s.decision == 0) {
      ++token_before;
    } else {
      if (!c.have_packet || c.last_packet_end < s.end_edge)
        error(who + ": frame " + std::to_string(s.frame_no) +
              " had tokens but no packet, and the packet buffer was already empty when it ended");
      s.bp_dropped = true;
      inc(c.bp_drops);
      set_err(kErrDrop);
    }
    ++c.next_summary;
  }

  Summary& s = c.summaries[frame];
  s.packet_seen = true;
  if (s.decision != 1) {
    error(who + ": packet sent for a frame whose token decision was " +
          (s.decision == 0 ? std::string("drop") : std::string("not yet taken")));
  }
  const auto expected = build_packet(s, c.apid, ch, c.seq_seen, token_before, c.bp_drops);
  for (int i = 0; i < kPacketBytes; ++i) {
    uint8_t mask = 0xFF;
    if (i == 10 && s.degraded < 0) mask = 0xFB;
    if ((expected[i] ^ p.bytes[i]) & mask) {
      char buf[160];
      std::snprintf(buf, sizeof buf, ": byte %d is 0x%02x, model 0x%02x", i, p.bytes[i], expected[i]);
      std::string dump = " (seen";
      for (int j = 0; j < kPacketBytes; ++j) {
        char b[4];
        std::snprintf(b, sizeof b, "%02x", p.bytes[j]);
        dump += (j % 4 == 0 ? " " : "") + std::string(b);
      }
      dump += "; model";
      for (int j = 0; j < kPacketBytes; ++j) {
        char b[4];
        std::snprintf(b, sizeof b, "%02x", expected[j]);
        dump += (j % 4 == 0 ? " " : "") + std::string(b);
      }
      error(who + buf + dump + ")");
      break;
    }
  }
  ++c.seq_seen;
  inc(c.sent);
  c.have_packet = true;
  c.last_packet_end = p.last_edge;
  c.next_summary = frame + 1;
}

void Model::finish_packets(uint64_t edge) {
  sync(edge);
  for (int ch = 0; ch < build_.channels; ++ch) {
    Channel& c = chan_[ch];
    while (c.next_summary < c.summaries.size()) {
      Summary& s = c.summaries[c.next_summary];
      if (s.decision < 0) break;
      if (s.decision == 1) {
        if (!c.have_packet || c.last_packet_end < s.end_edge)
          error("channel " + std::to_string(ch) + " frame " + std::to_string(s.frame_no) +
                " had tokens but no packet arrived, and the packet buffer was empty when it ended");
        s.bp_dropped = true;
        inc(c.bp_drops);
        set_err(kErrDrop);
      }
      ++c.next_summary;
    }
  }
}

// ---------------------------------------------------------------------------
// SRAM and scrubber

void Model::flip(int bank, int row, int bit) {
  mem_.flip(row * kBanks + bank, bit);
  ++flips_;
}

void Model::scrub_pass() {
  for (int addr = 0; addr < mem_.size(); ++addr) {
    const Ecc st = mem_.scrub(addr);
    if (st == Ecc::Clean) continue;
    count_ecc(st, &scrub_corrected_, &scrub_uncorrectable_);
    if (st != Ecc::Uncorrectable) continue;
    for (int ch = 0; ch < build_.channels; ++ch) {
      const int first = partition_first_word(ch);
      if (chan_[ch].enable && addr >= first && addr < first + partition_words(ch)) {
        chan_[ch].degraded = true;
        irq_evt_status_ |= 1u << (4 + ch);
      }
    }
  }
}

void Model::insert_upset(int ch, int addr, uint64_t prior, const std::vector<int>& bits, RmwPoint point) {
  Channel& c = chan_[ch];
  flips_ += bits.size();
  const bool merged = mem_.data(addr) != prior;
  switch (point) {
    case RmwPoint::AfterWrite:
      for (int b : bits) mem_.flip(addr, b);
      return;
    case RmwPoint::BeforeWrite:
      // the write-back carries the merge of what the read saw
      if (!merged)
        for (int b : bits) mem_.flip(addr, b);
      return;
    case RmwPoint::BeforeRead: {
      Memory probe(1);
      probe.write(0, prior);
      for (int b : bits) probe.flip(0, b);
      const Ecc status = probe.read(0).status;
      count_ecc(status, &c.insert_corr, &c.insert_unc);
      if (status == Ecc::Uncorrectable) {
        mem_.write(addr, prior);
        for (int b : bits) mem_.flip(addr, b);
      }
      return;
    }
  }
}

void Model::set_degraded_uncertain(int ch, bool uncertain) { chan_[ch].degraded_uncertain = uncertain; }

void Model::tmr_fix() {
  inc(tmr_fixes_);
  set_err(kErrTmr);
}

// ---------------------------------------------------------------------------
// AXI window

bool Model::axi_burst_bad(uint32_t addr, int len, int size, int burst) const {
  return burst != 1 || size != 3 || (addr & 7) != 0 || static_cast<int>(addr >> 3) + len >= build_.total_words();
}

int Model::axi_write(uint64_t edge, uint32_t addr, int len, int size, int burst, const std::vector<uint64_t>& data,
                     const std::vector<uint8_t>& strb) {
  sync(edge);
  int resp = 0;
  if (axi_burst_bad(addr, len, size, burst)) {
    resp = 2;
  } else {
    const int word = static_cast<int>(addr >> 3);
    for (int i = 0; i <= len; ++i) {
      if (strb.at(i) == 0xFF)
        mem_.write(word + i, data.at(i));
      else
        resp = 2;
    }
  }
  if (resp) {
    inc(axi_errors_);
    set_err(kErrAxi);
  }
  return resp;
}

std::vector<AxiBeat> Model::axi_read(uint64_t edge, uint32_t addr, int len, int size, int burst) {
  sync(edge);
  std::vector<AxiBeat> beats(len + 1);
  bool slverr = false;
  if (axi_burst_bad(addr, len, size, burst)) {
    for (auto& b : beats) b.resp = 2;
    slverr = true;
  } else {
    const int word = static_cast<int>(addr >> 3);
    for (int i = 0; i <= len; ++i) {
      const WordRead r = mem_.read(word + i);
      beats[i].data = r.data;
      count_ecc(r.status, &host_corr_, &host_unc_);
      if (r.status == Ecc::Uncorrectable) {
        beats[i].resp = 2;
        slverr = true;
      }
    }
  }
  if (slverr) {
    inc(axi_errors_);
    set_err(kErrAxi);
  }
  return beats;
}

// ---------------------------------------------------------------------------
// Registers

Tri Model::channel_busy(int ch) const {
  const Channel& c = chan_[ch];
  if (c.enable || now_ < c.clearing_until) return Tri::Yes;
  return tri_or(c.busy_after_disable, c.clearing);
}

bool Model::partition_usable(int ch, Tri* overlap) const {
  const Channel& c = chan_[ch];
  const int blocks = 1 << c.part_size;
  *overlap = Tri::No;
  if (c.part_base % blocks != 0) return false;
  if ((c.part_base + blocks) * 1024 > build_.total_words()) return false;
  const int first = partition_first_word(ch);
  const int last = first + partition_words(ch);
  for (int o = 0; o < build_.channels; ++o) {
    if (o == ch) continue;
    const int of = partition_first_word(o);
    const int ol = of + partition_words(o);
    if (first < ol && of < last) *overlap = tri_or(*overlap, channel_busy(o));
  }
  return true;
}

Tri Model::ctrl_refused(int ch, uint32_t data) const {
  const Channel& c = chan_[ch];
  const bool new_enable = data & 1;
  const bool clear = (data >> 4) & 1;
  Tri refused = ((data >> 8) & 0xFF) == 1 ? Tri::Yes : Tri::No;
  if (new_enable && !c.enable) {
    Tri overlap = Tri::No;
    if (init_done_ == Tri::No) refused = Tri::Yes;
    if (init_done_ == Tri::Either) refused = tri_or(refused, Tri::Either);
    refused = tri_or(refused, channel_busy(ch));
    refused = tri_or(refused, weight_busy(ch));
    if (!partition_usable(ch, &overlap)) refused = Tri::Yes;
    refused = tri_or(refused, overlap);
  }

  // a clear gets the enable's partition checks, so that it never wraps
  // past the memory or lands in another channel's filter
  if (clear) {
    Tri overlap = Tri::No;
    refused = tri_or(refused, channel_busy(ch));
    if (new_enable) refused = Tri::Yes;
    if (!partition_usable(ch, &overlap)) refused = Tri::Yes;
    refused = tri_or(refused, overlap);
  }
  return refused;
}

bool Model::resolve(Tri refused, bool seen_slverr, uint32_t addr, uint32_t data) {
  const std::string what = "APB write " + hex(data) + " to " + hex(addr);
  if (refused == Tri::Yes && !seen_slverr) error(what + " should be refused with PSLVERR");
  if (refused == Tri::No && seen_slverr) error(what + " was refused with PSLVERR, model accepts it");
  const bool refuse = refused == Tri::Either ? seen_slverr : refused == Tri::Yes;
  if (refuse) set_err(kErrConfig);
  return !refuse;
}

void Model::update_bucket_settings(uint64_t edge, int ch) {
  Channel& c = chan_[ch];
  c.bucket.set(edge, c.enable, c.token_rate, c.token_depth);
  settle(ch);
}

void Model::apb_write(uint64_t edge, uint32_t addr, uint32_t data, bool seen_slverr) {
  sync(edge);
  addr &= 0xFFF;
  if (addr & 3) {
    if (seen_slverr) error("APB write to unaligned address " + hex(addr) + " answered with PSLVERR");
    return;
  }
  if (addr < 0x100) {
    write_global(addr, data, seen_slverr);
    return;
  }
  if (addr >= 0x800 && addr < 0x800 + 0x100u * build_.channels) {
    write_encoder(edge, static_cast<int>((addr - 0x800) >> 8), addr & 0xFF, data, seen_slverr);
    return;
  }
  const int ch = static_cast<int>((addr - 0x100) >> 8);
  if (ch >= build_.channels) {
    if (seen_slverr) error("APB write to absent channel block " + hex(addr) + " answered with PSLVERR");
    return;
  }
  write_channel(edge, ch, addr & 0xFF, data, seen_slverr);
}

void Model::write_global(uint32_t offset, uint32_t data, bool seen_slverr) {
  Tri refused = Tri::No;
  const uint32_t addr = offset;
  switch (offset) {
    case 0x10:
      if (resolve(refused, seen_slverr, addr, data)) slot_next_low_ = data;
      return;
    case 0x14: {
      const uint64_t table = (static_cast<uint64_t>(data) << 32) | slot_next_low_;
      if (!slot_table_legal(table, build_.channels)) refused = Tri::Yes;
      if (resolve(refused, seen_slverr, addr, data)) slot_table_ = table;
      return;
    }
    case 0x18:
      if ((data & 0xFFFF) < 8) refused = Tri::Yes;
      if (resolve(refused, seen_slverr, addr, data)) {
        scrub_interval_ = data & 0xFFFF;
        scrub_enable_ = (data >> 16) & 1;
      }
      return;
    case 0x20:
      if (resolve(refused, seen_slverr, addr, data)) irq_err_status_ &= ~(data & kErrCauses);
      return;
    case 0x24:
      if (resolve(refused, seen_slverr, addr, data)) irq_err_enable_ = data & kErrCauses;
      return;
    case 0x28:
      if (resolve(refused, seen_slverr, addr, data)) irq_evt_status_ &= ~(data & 0xFF);
      return;
    case 0x2C:
      if (resolve(refused, seen_slverr, addr, data)) irq_evt_enable_ = data & 0xFF;
      return;
    default:
      if (seen_slverr) error("APB write to read-only or unused global offset " + hex(offset) + " answered with PSLVERR");
      return;
  }
}

void Model::write_channel(uint64_t edge, int ch, uint32_t offset, uint32_t data, bool seen_slverr) {
  Channel& c = chan_[ch];
  const uint32_t addr = 0x100 + 0x100 * ch + offset;
  const Tri locked = channel_busy(ch);
  Tri refused = Tri::No;
  auto range = [&refused](bool bad) {
    if (bad) refused = Tri::Yes;
  };

  if (offset >= 0x40 && offset < 0x80) {
    refused = locked;
    if (resolve(refused, seen_slverr, addr, data)) c.dead[(offset - 0x40) / 4] = data & 0xC3FF03FF;
    return;
  }

  switch (offset) {
    case 0x00: {
      const bool new_enable = data & 1;
      const bool clear = (data >> 4) & 1;
      const int period = (data >> 8) & 0xFF;
      refused = ctrl_refused(ch, data);
      if (!resolve(refused, seen_slverr, addr, data)) return;
      quiet_ = false;
      if (c.enable && !new_enable) {
        // disable: the partial frame is dropped
        if (c.state == Ingest::InFrame && c.y >= 16)
          error("test: channel " + std::to_string(ch) +
                " disabled after tiles of the frame were released, the model cannot follow");
        c.state = Ingest::Idle;
        c.rec = Record{};
        c.trig_count = 0;
        c.boundary_pending = true;
        c.busy_after_disable = Tri::Either;
        // the clear lands before any enable, so the hold-off ends here
        c.holdoff = 0;
      }
      if (!c.enable && new_enable) {
        c.state = Ingest::Idle;
        c.boundary_pending = true;
      }
      c.enable = new_enable;
      c.learn = (data >> 1) & 1;
      c.aging = (data >> 2) & 1;
      if ((data >> 3) & 1) c.swap_pending = true;
      c.period = period;
      if (clear) {
        mem_.clear_range(partition_first_word(ch), partition_words(ch));
        c.clearing = Tri::Either;
        // half the shortest clear: P/8 rows per bank at one write per two cycles
        c.clearing_until = edge + static_cast<uint64_t>(partition_words(ch) / kBanks);
      }
      update_bucket_settings(edge, ch);
      return;
    }
    case 0x04:
      if (resolve(refused, seen_slverr, addr, data) && ((data >> 3) & 1)) c.degraded = false;
      return;
    case 0x08: {
      const int w = data & 0x7F;
      const int h = (data >> 16) & 0x7F;
      refused = locked;
      range(w < 1 || w > 64 || h < 1 || h > 64);
      if (resolve(refused, seen_slverr, addr, data)) {
        c.width = w;
        c.height = h;
      }
      return;
    }
    case 0x0C: {
      const int base = data & 0x1F;
      const int size = (data >> 8) & 7;
      refused = locked;
      range(size > 5 || (1024 << size) > build_.total_words());
      if (resolve(refused, seen_slverr, addr, data)) {
        c.part_base = base;
        c.part_size = size;
      }
      return;
    }
    case 0x14:
      refused = locked;
      if (resolve(refused, seen_slverr, addr, data)) c.hash_seed = data;
      return;
    case 0x18: {
      const int bands = data & 0xF;
      const int k = (data >> 8) & 7;
      refused = locked;
      range(bands < 1 || bands > 8 || k < 1 || k > 4);
      if (resolve(refused, seen_slverr, addr, data)) {
        c.bands = bands;
        c.k = k;
      }
      return;
    }
    case 0x1C:
      refused = locked;
      if (resolve(refused, seen_slverr, addr, data)) {
        c.sat_level = data & 0xFFF;
        c.fill = (data >> 16) & 0xFFF;
      }
      return;
    case 0x20: {
      const int thresh = data & 0xF;
      const int satlim = (data >> 16) & 0x1FF;
      range(thresh > 9 || satlim > 256);
      if (resolve(refused, seen_slverr, addr, data)) {
        c.lthresh = thresh;
        c.satlim = satlim;
      }
      return;
    }
    case 0x24:
      range((data & 0xF) > 8);
      if (resolve(refused, seen_slverr, addr, data)) c.novelty = data & 0xF;
      return;
    case 0x28: {
      const int on = data & 0x1FFF;
      const int off = (data >> 16) & 0x1FFF;
      range(on > 4096 || off > 4096);
      if (resolve(refused, seen_slverr, addr, data)) {
        c.trig_on = on;
        c.trig_off = off;
      }
      return;
    }
    case 0x2C:
      if (resolve(refused, seen_slverr, addr, data)) {
        c.token_rate = data & 0xFFFF;
        update_bucket_settings(edge, ch);
      }
      return;
    case 0x30:
      range((data & 0xFFFF) < 104);
      if (resolve(refused, seen_slverr, addr, data)) {
        c.token_depth = data & 0xFFFF;
        update_bucket_settings(edge, ch);
      }
      return;
    case 0x34:
      refused = locked;
      if (resolve(refused, seen_slverr, addr, data)) c.apid = data & 0x7FF;
      return;
    case 0x38:
      if (resolve(refused, seen_slverr, addr, data)) c.watchdog = data & 0xFFFFFF;
      return;
    default:
      if (seen_slverr) error("APB write to read-only or unused channel offset " + hex(addr) + " answered with PSLVERR");
      return;
  }
}

Expect Model::apb_expect(uint32_t addr) const {
  addr &= 0xFFF;
  if (addr & 3) return {0, 0xFFFFFFFF};
  if (addr < 0x100) return read_global(addr);
  if (addr >= 0x800 && addr < 0x800 + 0x100u * build_.channels)
    return read_encoder(static_cast<int>((addr - 0x800) >> 8), addr & 0xFF);
  const int ch = static_cast<int>((addr - 0x100) >> 8);
  if (ch >= build_.channels) return {0, 0xFFFFFFFF};
  return read_channel(ch, addr & 0xFF);
}

void Model::apb_read(uint64_t edge, uint32_t addr, uint32_t seen) {
  sync(edge);
  const Expect e = apb_expect(addr);
  if ((seen ^ e.value) & e.mask) {
    error("APB read of " + hex(addr) + " returned " + hex(seen) + ", model " + hex(e.value) + " (checked bits " +
          hex(e.mask) + ")");
  }
  if (addr == 0x008 && (seen & 1) && init_done_ != Tri::Yes) init_done_ = Tri::Yes;
}

Expect Model::read_global(uint32_t offset) const {
  const uint32_t all = 0xFFFFFFFF;
  const uint32_t if_quiet = quiet_ ? all : 0;
  switch (offset) {
    case 0x00: return {kIdValue, all};
    case 0x04:
      return {static_cast<uint32_t>(build_.channels) | (static_cast<uint32_t>(build_.log2_depth()) << 8) | (1024u << 16),
              all};
    case 0x08: {
      Expect e{0, all};
      for (int c = 0; c < build_.channels; ++c)
        if (now_ < chan_[c].clearing_until) e.value |= 1u << (8 + c);
      if (init_done_ == Tri::Yes) e.value |= 1;
      if (init_done_ == Tri::Either) e.mask &= ~1u;
      for (int c = 0; c < build_.channels; ++c) {
        if (chan_[c].enable) e.value |= 1u << (4 + c);
        const Tri busy = chan_[c].enable ? Tri::Either : channel_busy(c);
        if ((busy == Tri::Either || !quiet_) && now_ >= chan_[c].clearing_until) e.mask &= ~(1u << (8 + c));
      }
      return e;
    }
    case 0x10: return {slot_next_low_, all};
    case 0x14: return {static_cast<uint32_t>(slot_table_ >> 32), all};
    case 0x18: return {scrub_interval_ | (scrub_enable_ ? 1u << 16 : 0), all};
    case 0x20: {
      // weight upsets set CORRECTED and ENCODER when a reader finds them
      Expect e{irq_err_status_, if_quiet};
      if (!weights_quiet()) e.mask &= ~((1u << kErrCorrected) | (1u << kErrEncoder));
      return e;
    }
    case 0x24: return {irq_err_enable_, all};
    case 0x28: return {irq_evt_status_, if_quiet};
    case 0x2C: return {irq_evt_enable_, all};
    case 0x30: return {0, flips_ == 0 ? all : 0};
    case 0x34: return {0, 0};
    case 0x38: return {tmr_fixes_, all};
    case 0x3C: return {host_corr_ | (host_unc_ << 16), if_quiet};
    case 0x40: return {axi_errors_, if_quiet};
    default: return {0, all};
  }
}

Expect Model::read_channel(int ch, uint32_t offset) const {
  const Channel& c = chan_[ch];
  const uint32_t all = 0xFFFFFFFF;
  const uint32_t if_quiet = quiet_ ? all : 0;
  auto pair = [if_quiet](uint32_t low, uint32_t high) { return Expect{low | (high << 16), if_quiet}; };
  if (offset >= 0x40 && offset < 0x80) return {c.dead[(offset - 0x40) / 4], all};
  switch (offset) {
    case 0x00: {
      Expect e{(c.enable ? 1u : 0) | (c.learn ? 2u : 0) | (c.aging ? 4u : 0) | (c.swap_pending ? 8u : 0) |
                   (static_cast<uint32_t>(c.period) << 8),
               all};
      if (!quiet_) e.mask &= ~8u;
      return e;
    }
    case 0x04: {
      Expect e{0, all};
      if (c.enable) e.value |= 1;
      const Tri busy = c.enable ? Tri::Either : channel_busy(ch);
      if (busy == Tri::Either || !quiet_) e.mask &= ~2u;
      if (busy == Tri::Yes) e.value |= 2;
      if (c.active_half) e.value |= 4;
      if (c.degraded) e.value |= 8;
      if (c.degraded_uncertain) e.mask &= ~8u;
      if (c.trigger) e.value |= 16;
      if (c.clearing != Tri::No || !quiet_) e.mask &= ~32u;
      if (c.shadow_on) e.value |= 64;
      // SHADOW_ON changes only at a frame's first item, not at the end of the hold-off
      if (c.swap_pending) e.value |= 128;
      // whether a deferred swap shows as pending is not specified
      if (c.swap_deferred && !c.swap_pending) e.mask &= ~128u;
      if (!quiet_) e.mask &= ~(4u | 16u | 64u | 128u);
      if (now_ < c.clearing_until) {
        e.value |= 2u | 32u;
        e.mask |= 2u | 32u;
      }
      if (weight_busy(ch) != Tri::No) e.mask &= ~0x100u;
      return e;
    }
    case 0x08: return {static_cast<uint32_t>(c.width | (c.height << 16)), all};
    case 0x0C: return {static_cast<uint32_t>(c.part_base | (c.part_size << 8)), all};
    case 0x14: return {c.hash_seed, all};
    case 0x18: return {static_cast<uint32_t>(c.bands | (c.k << 8)), all};
    case 0x1C: return {static_cast<uint32_t>(c.sat_level | (c.fill << 16)), all};
    case 0x20: return {static_cast<uint32_t>(c.lthresh | (c.satlim << 16)), all};
    case 0x24: return {static_cast<uint32_t>(c.novelty), all};
    case 0x28: return {static_cast<uint32_t>(c.trig_on | (c.trig_off << 16)), all};
    case 0x2C: return {c.token_rate, all};
    case 0x30: return {c.token_depth, all};
    case 0x34: return {static_cast<uint32_t>(c.apid), all};
    case 0x38: return {c.watchdog, all};
    case 0x80: return pair(c.short_lines, c.long_lines);
    case 0x84: return pair(c.missing_sof, c.sof_in_frame);
    case 0x88: return pair(c.early_eof, c.late_eof);
    case 0x8C: return pair(c.overruns, c.watchdogs);
    case 0x90: return pair(c.records, c.aborted);
    case 0x94: return pair(c.scored, c.inserted);
    case 0x98: return pair(c.sent, c.token_drops);
    case 0x9C: return pair(c.bp_drops, 0);
    case 0xA0: return pair(c.lookup_corr, c.lookup_unc);
    case 0xA4: return pair(c.insert_corr, c.insert_unc);
    case 0xA8: return {0, 0};
    case 0xAC: return pair(c.swaps, c.deferred);
    default: return {0, all};
  }
}

// ---------------------------------------------------------------------------
// Encoder block and weight memory

namespace {

int bit_of(const Conv2Row& row, int bit) {
  if (bit < kMapBits) return static_cast<int>((row.w[bit / 64] >> (bit % 64)) & 1);
  return (row.t2 >> (bit - kMapBits)) & 1;
}

uint32_t row_field(const Conv2Row& row, int first) {
  uint32_t v = 0;
  for (int i = 0; i < 32 && first + i < kMapBits + 8; ++i) v |= static_cast<uint32_t>(bit_of(row, first + i)) << i;
  return v;
}

}  // namespace

Tri Model::weight_busy(int ch) const {
  return now_ <= chan_[ch].weight_busy_until + kHostFlagDelay ? Tri::Either : Tri::No;
}

bool Model::weights_quiet() const {
  for (int ch = 0; ch < build_.channels; ++ch)
    if (!weight_settled(ch) || chan_[ch].weight_upset_rows) return false;
  return true;
}

EncoderWeights Model::encoder_weights(int ch) const {
  const Channel& c = chan_[ch];
  EncoderWeights w{};
  for (int f = 0; f < kConv1Filters; ++f) {
    w.kernel[f] = c.kernel[f];
    // sign-extend the 21-bit threshold
    w.t1[f] = static_cast<int32_t>(c.t1[f] << 11) >> 11;
  }
  for (int g = 0; g < kConv2Filters; ++g) {
    // an uncorrectable row keeps its stored bits; such tiles are invalid
    Conv2Row row = c.weight_mem[g].data;
    weight_decode(row, c.weight_mem[g].check);
    w.rows[g] = row;
  }
  return w;
}

void Model::weight_flip(int ch, int row, int bit) {
  Channel& c = chan_.at(ch);
  WeightWord& w = c.weight_mem.at(row);
  if (bit < kMapBits)
    w.data.w[bit / 64] ^= uint64_t{1} << (bit % 64);
  else if (bit < kMapBits + 8)
    w.data.t2 ^= 1 << (bit - kMapBits);
  else if (bit < kMapBits + 8 + 9)
    w.check ^= static_cast<uint16_t>(1u << (bit - kMapBits - 8));
  else
    error("test: weight bit " + std::to_string(bit) + " out of range");

  // every row is read within the walk bound; a queued write-back of another
  // row can hold a single error back for one more pass
  if (!((c.weight_upset_rows >> row) & 1)) c.weight_settle_at = std::max(c.weight_settle_at, now_) + kWeightWalkCycles;
  c.weight_upset_rows |= uint64_t{1} << row;
  c.weight_open_rows |= uint64_t{1} << row;
  c.weight_upset_edge = now_;
}

void Model::decode_weight_upsets(int ch) {
  Channel& c = chan_[ch];
  for (int g = 0; g < kConv2Filters; ++g) {
    if (!((c.weight_upset_rows >> g) & 1)) continue;
    WeightWord& w = c.weight_mem[g];
    Conv2Row row = w.data;
    const int status = weight_decode(row, w.check);
    if (status == 1) {
      // found by some reader, queued and written back corrected
      w.data = row;
      w.check = weight_check(row);
      inc(c.weight_corrected);
      set_err(kErrCorrected);
    } else if (status == 2 && !((c.weight_bad >> g) & 1)) {
      c.weight_bad |= uint64_t{1} << g;
      inc(c.weight_uncorrectable);
      set_err(kErrEncoder);
    }
  }
  c.weight_upset_rows = 0;
}

void Model::weight_settle(int ch) {
  Channel& c = chan_[ch];
  decode_weight_upsets(ch);
  c.weight_settle_at = std::min(c.weight_settle_at, now_);
  c.weight_open_rows = 0;
}

void Model::weight_rewrite(int ch, uint64_t rows) {
  Channel& c = chan_[ch];
  if (!weight_settled(ch) && (c.weight_open_rows & rows)) {
    // the row may be rewritten before or after a reader found its upset
    c.weight_count_unknown = true;
  }
  c.weight_open_rows &= ~rows;
  c.weight_bad &= ~rows;
}

void Model::weight_command(uint64_t edge, int ch, uint32_t command) {
  Channel& c = chan_[ch];
  if (c.weight_upset_rows) decode_weight_upsets(ch);
  const uint64_t row_bit = uint64_t{1} << c.weight_row;
  switch (command) {
    case 1: {
      Conv2Row row;
      row.w[0] = c.weight_data[0] | (static_cast<uint64_t>(c.weight_data[1]) << 32);
      row.w[1] = c.weight_data[2] | (static_cast<uint64_t>(c.weight_data[3]) << 32);
      row.w[2] = c.weight_data[4] & 0xFFFF;
      row.t2 = static_cast<int>((c.weight_data[4] >> 16) & 0xFF);
      weight_rewrite(ch, row_bit);
      c.weight_mem[c.weight_row].data = row;
      c.weight_mem[c.weight_row].check = weight_check(row);
      c.weight_busy_until = edge + kWeightCmdCycles + 1;
      return;
    }
    case 2: {
      const WeightWord& w = c.weight_mem[c.weight_row];
      Conv2Row row = w.data;
      const int status = weight_decode(row, w.check);
      if (status == 2) {
        row = w.data;
        if (!(c.weight_bad & row_bit)) {
          c.weight_bad |= row_bit;
          inc(c.weight_uncorrectable);
          set_err(kErrEncoder);
        }
      }
      c.read_error = status == 2;
      for (int i = 0; i < kWeightDataRegs; ++i) c.weight_data[i] = row_field(row, 32 * i);
      c.weight_busy_until = edge + kWeightCmdCycles + 1;
      c.weight_read_until = c.weight_busy_until;
      return;
    }
    case 4:
      weight_rewrite(ch, ~uint64_t{0});
      for (int g = 0; g < kConv2Filters; ++g) c.weight_mem[g] = fill_word(c.weight_seed, g);
      c.weight_busy_until = edge + kWeightFillCycles + 1;
      return;
    default:
      return;
  }
}

void Model::write_encoder(uint64_t edge, int ch, uint32_t offset, uint32_t data, bool seen_slverr) {
  Channel& c = chan_[ch];
  const uint32_t addr = 0x800 + 0x100 * ch + offset;
  const Tri locked = tri_or(channel_busy(ch), weight_busy(ch));
  Tri refused = locked;

  if (offset < 0x20) {
    if (resolve(refused, seen_slverr, addr, data)) {
      c.kernel[2 * (offset / 4)] = static_cast<uint16_t>(data & 0x1FF);
      c.kernel[2 * (offset / 4) + 1] = static_cast<uint16_t>((data >> 16) & 0x1FF);
    }
    return;
  }
  if (offset < 0x60) {
    if (resolve(refused, seen_slverr, addr, data)) c.t1[(offset - 0x20) / 4] = data & 0x1FFFFF;
    return;
  }
  if (offset >= 0x68 && offset < 0x7C) {
    const int i = static_cast<int>((offset - 0x68) / 4);
    if (resolve(refused, seen_slverr, addr, data)) c.weight_data[i] = i == 4 ? data & 0xFFFFFF : data;
    return;
  }
  switch (offset) {
    case 0x60:
      if (resolve(refused, seen_slverr, addr, data)) c.weight_seed = data;
      return;
    case 0x64:
      if (resolve(refused, seen_slverr, addr, data)) c.weight_row = static_cast<int>(data & 0x3F);
      return;
    case 0x7C: {
      const uint32_t command = data & 7;
      if (popcount64(command) > 1) refused = Tri::Yes;
      if (resolve(refused, seen_slverr, addr, data) && command) weight_command(edge, ch, command);
      return;
    }
    default:
      // whether the block's lock also answers writes of its read-only and
      // unused offsets is left open
      if (locked != Tri::No) refused = Tri::Either;
      resolve(refused, seen_slverr, addr, data);
      return;
  }
}

Expect Model::read_encoder(int ch, uint32_t offset) const {
  const Channel& c = chan_[ch];
  const uint32_t all = 0xFFFFFFFF;
  const bool reading = now_ <= c.weight_read_until;
  if (offset < 0x20) {
    const int f = 2 * static_cast<int>(offset / 4);
    return {static_cast<uint32_t>(c.kernel[f]) | (static_cast<uint32_t>(c.kernel[f + 1]) << 16), all};
  }
  if (offset < 0x60) return {c.t1[(offset - 0x20) / 4], all};
  if (offset >= 0x68 && offset < 0x7C) return {c.weight_data[(offset - 0x68) / 4], reading ? 0 : all};
  switch (offset) {
    case 0x60: return {c.weight_seed, all};
    case 0x64: return {static_cast<uint32_t>(c.weight_row), all};
    case 0x80: {
      Expect e{(c.weight_bad ? 1u : 0) | (c.read_error ? 2u : 0), all};
      if (!weight_settled(ch) || c.weight_upset_rows) e.mask &= ~1u;
      if (reading) e.mask &= ~2u;
      return e;
    }
    case 0x84: {
      Expect e{c.weight_corrected | (c.weight_uncorrectable << 16), all};
      if (!weight_settled(ch) || c.weight_upset_rows || c.weight_count_unknown) e.mask = 0;
      return e;
    }
    case 0x88: return {c.parity_errors, quiet_ ? all : 0};
    default: return {0, all};
  }
}

}  // namespace mlg
