// Upsets every 10,000 cycles at the reset scrub rate, over live partitions
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests.h"

namespace harness {

namespace {

constexpr uint32_t kScrubCtrl = 0x018;
constexpr uint32_t kIrqErrEnable = 0x024;
constexpr uint32_t kIrqEvtEnable = 0x02C;
constexpr uint32_t kScrubEcc = 0x030;
constexpr uint32_t kScrubPasses = 0x034;
constexpr uint32_t kEccLookup = 0xA0;
constexpr uint32_t kEccInsert = 0xA4;

constexpr int kResetInterval = 32;
constexpr uint64_t kUpsetSpacing = 10000;
constexpr int kUpsets = 105;
// One upset in five flips two bits of its word
constexpr int kDoubleEvery = 5;
// A tile's lookups and inserts have landed this long after the model scored
// it: the row's tiles leave 256 cycles apart and each needs a few slots
constexpr uint64_t kInFlight = 8192;
constexpr int kLearning[] = {1, 3};
constexpr int kPoolScenes = 4;
constexpr int kTileWidth = 2;

enum class Target { Anywhere, LearnedTile, NextTile };

struct Upset {
  int word = 0;
  int channel = -1;
  uint64_t edge = 0;
  int bits = 1;
  Target target = Target::Anywhere;
};

struct Counts {
  uint32_t low = 0;
  uint32_t high = 0;
};

std::string str(uint64_t v) { return std::to_string(v); }

int owner(Bench& bench, int word) {
  const mlg::Model& m = bench.model();
  for (int c = 0; c < kChannels; ++c) {
    const int first = m.partition_first_word(c);
    if (word >= first && word < first + m.partition_words(c)) return c;
  }
  return -1;
}

// Words the tiles of an image look up in the active half, band order
std::vector<int> lookup_words(Bench& bench, int ch, const Image& img) {
  const mlg::Model& m = bench.model();
  int size_code = 0;
  while ((1024 << size_code) < m.partition_words(ch)) ++size_code;
  std::vector<int> words;
  for (int col = 0; col < img.w / 16; ++col) {
    mlg::TilePixels tile{};
    for (int r = 0; r < 16; ++r)
      for (int x = 0; x < 16; ++x) {
        tile.value[r][x] = img.at(16 * col + x, r);
        tile.sat[r][x] = tile.value[r][x] >= 0xFFF;
      }
    const mlg::TileFeatures f = mlg::encode_tile(tile, m.encoder_weights(ch));
    const mlg::BandHash h = mlg::hash_tile(f.sig, f.bright, 0x4A5B0000u + static_cast<uint32_t>(ch), 8, size_code);
    for (int b = 0; b < 8; ++b) words.push_back((m.partition_first_word(ch) / 8 + static_cast<int>(h.idx[b])) * 8 + b);
  }
  return words;
}

// Every register of check_registers but the per-channel Bloom ECC counters,
// which the model predicts only as bounds here
void check_registers_but_ecc(Bench& bench) {
  static const uint32_t global[] = {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24,
                                    0x28, 0x2C, 0x30, 0x34, 0x38, 0x3C, 0x40, 0x44, 0x80, 0xFC};
  for (uint32_t off : global) bench.apb_read(off);
  for (int c = 0; c <= kChannels && c < 15; ++c) {
    for (uint32_t off = 0; off <= 0xB0; off += 4)
      if (c == kChannels || (off != kEccLookup && off != kEccInsert)) bench.apb_read(ch_reg(c, off));
    bench.apb_read(ch_reg(c, 0xFC));
  }
  for (int c = 0; c <= kChannels && c < 4; ++c) {
    for (uint32_t off = 0; off <= 0x8C; off += 4) bench.apb_read(enc_reg(c, off));
    bench.apb_read(enc_reg(c, 0xFC));
  }
  bench.check_irqs();
}

void require_within(Bench& bench, uint32_t seen, const Counts& bound, const std::string& what) {
  bench.require(seen >= bound.low && seen <= bound.high,
                what + " is " + str(seen) + ", bounds " + str(bound.low) + " to " + str(bound.high));
}

}  // namespace

// Upsets once per 10,000 cycles through the first scrub pass, into any word,
// also those that the learning channels look up and insert. Each upset
// keeps clear of tiles in flight, so the model knows its order against every
// lookup and insert, but not against the scrubber: counts by source are
// checked against bounds, and corrections by inserts and scrubber exactly.
HARNESS_TEST(upset_rate, 2600000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  bench.require(kChannels == 4, "stimulus: needs the four channels of the default build");
  start(bench);
  bench.hold_wrapper_clock(true);
  mlg::Model& model = bench.model();
  auto& rng = bench.rng();
  const int total = kTotalWords;
  // the walk visits word v of pass p no earlier than 32 (p * total + v)
  // cycles after the initial clear, which ends 2 * BANK_DEPTH cycles after
  // the reset release at the earliest
  const uint64_t clear_end = bench.reset_release_edge() + 2ull * kBankDepth;
  auto walked_by = [&](uint64_t edge) {
    return edge < clear_end ? uint64_t{0} : (edge - clear_end) / kResetInterval + 1;
  };
  auto earliest_visit = [&](int word) { return clear_end + static_cast<uint64_t>(kResetInterval) * word; };

  bench.require((bench.apb_read(kScrubCtrl) & 0x1FFFF) == (kResetInterval | (1u << 16)),
                "scrubber not at its reset interval");
  bench.write_ok(kIrqErrEnable, (1u << 2) | (1u << 3));
  bench.write_ok(kIrqEvtEnable, 0xF0);

  // all four partitions live, two of them learning
  ChannelSetup setup;
  setup.width = kTileWidth;
  setup.height = 1;
  setup.token_rate = 0xFFFF;
  for (int c = 0; c < kChannels; ++c) setup_channel(bench, c, setup);
  std::map<int, std::vector<Image>> pool;
  std::map<int, std::vector<int>> pool_words;
  for (int c : kLearning) {
    for (int i = 0; i < kPoolScenes; ++i) {
      pool[c].push_back(texture_image(rng, 16 * kTileWidth, 16));
      const std::vector<int> words = lookup_words(bench, c, pool[c].back());
      pool_words[c].insert(pool_words[c].end(), words.begin(), words.end());
    }
  }

  // the edge at which the model scored each tile
  std::map<int, std::vector<uint64_t>> scored_at;
  bench.on_edge = [&] {
    for (int c : kLearning)
      while (scored_at[c].size() < model.trace(c).size()) scored_at[c].push_back(bench.cycle());
  };
  auto in_flight = [&](int word) {
    for (int c : kLearning) {
      const auto& trace = model.trace(c);
      const int half = model.partition_words(c) / 2;
      for (size_t i = trace.size(); i-- > 0;) {
        if (scored_at[c][i] + kInFlight <= bench.cycle()) break;
        for (int b = 0; b < 8; ++b)
          if (((model.partition_first_word(c) + trace[i].active_half * half) / 8 +
               static_cast<int>(trace[i].hash.idx[b])) * 8 + b == word)
            return true;
        for (int w : trace[i].insert_words)
          if (w == word) return true;
      }
    }
    return false;
  };

  // one frame per learning channel per step: a learned scene, or a new one
  // every third step
  uint64_t step = 0;
  auto queue_frames = [&](std::map<int, std::vector<int>>* next_words) {
    for (int c : kLearning) {
      bench.require(bench.pixels_idle(c), "stimulus: frame of channel " + str(c) + " still streaming");
      FrameOptions opt;
      opt.gap_before = static_cast<uint32_t>(rng() % 4000);
      if ((step + static_cast<uint64_t>(c)) % 3 == 0) {
        const Image fresh = texture_image(rng, 16 * kTileWidth, 16);
        if (next_words) (*next_words)[c] = lookup_words(bench, c, fresh);
        send(bench, c, fresh, opt);
      } else {
        send(bench, c, pool[c][(step / 2 + static_cast<uint64_t>(c)) % kPoolScenes], opt);
      }
    }
    ++step;
  };

  // learn the scenes once before the first upset
  for (int i = 0; i < kPoolScenes; ++i) {
    for (int c : kLearning) {
      FrameOptions opt;
      opt.gap_before = 100;
      send(bench, c, pool[c][i], opt);
    }
  }
  bench.wait_until([&] { return bench.pixels_idle(); }, 100000, "the scenes to stream in");

  // upsets, one per 10,000 cycles
  std::vector<Upset> upsets;
  std::set<int> hit;
  auto fresh_word = [&](int word) {
    return !hit.count(word) && model.memory().error_bits(word) == 0 && !in_flight(word);
  };
  const uint64_t first_upset = bench.cycle() + 1000;
  for (int c = 0; c < kChannels; ++c) model.set_degraded_uncertain(c, true);
  for (int n = 0; n < kUpsets; ++n) {
    const uint64_t at = first_upset + kUpsetSpacing * static_cast<uint64_t>(n);
    bench.run(at - bench.cycle());
    bench.require((bench.apb_peek(kScrubPasses) & 0xFFFF) == 0, "stimulus: first scrub pass ended before the upsets");
    std::map<int, std::vector<int>> next_words;
    queue_frames(&next_words);

    Upset u;
    u.edge = bench.cycle();
    u.bits = n % kDoubleEvery == kDoubleEvery - 1 ? 2 : 1;
    u.target = n % 4 == 1 ? Target::LearnedTile : n % 4 == 3 ? Target::NextTile : Target::Anywhere;
    std::vector<int> candidates;
    if (u.target == Target::NextTile)
      for (const auto& nw : next_words) candidates.insert(candidates.end(), nw.second.begin(), nw.second.end());
    if (u.target == Target::NextTile && candidates.empty()) u.target = Target::LearnedTile;
    if (u.target == Target::LearnedTile)
      for (const auto& pw : pool_words) candidates.insert(candidates.end(), pw.second.begin(), pw.second.end());
    std::shuffle(candidates.begin(), candidates.end(), rng);
    int word = -1;
    for (int w : candidates)
      if (word < 0 && fresh_word(w)) word = w;
    if (word < 0) {
      // anywhere in the memory, also when every targeted word is taken
      u.target = Target::Anywhere;
      for (int tries = 0; tries < 1000 && word < 0; ++tries) {
        const int candidate = static_cast<int>(rng() % static_cast<uint64_t>(total));
        if (fresh_word(candidate)) word = candidate;
      }
    }
    bench.require(word >= 0, "stimulus: no clean word for an upset");
    u.word = word;
    u.channel = owner(bench, u.word);
    hit.insert(u.word);
    const int first_bit = static_cast<int>(rng() % 72);
    std::vector<int> bits = {first_bit};
    if (u.bits == 2) bits.push_back((first_bit + 1 + static_cast<int>(rng() % 71)) % 72);
    for (int bit : bits) {
      bench.sram().flip(u.word % 8, u.word / 8, bit);
      model.flip(u.word % 8, u.word / 8, bit);
    }
    upsets.push_back(u);
  }
  const uint64_t last_upset = upsets.back().edge;
  bench.require(walked_by(last_upset) < static_cast<uint64_t>(total), "stimulus: an upset fell after the first pass");

  // learning goes on until the second pass has visited every word
  while (true) {
    bench.run(first_upset + kUpsetSpacing * step - bench.cycle());
    if ((bench.apb_peek(kScrubPasses) & 0xFFFF) >= 2) break;
    queue_frames(nullptr);
  }
  bench.drain();
  bench.on_edge = nullptr;
  const uint64_t read_edge = bench.cycle();
  const uint32_t scrub_ecc = bench.apb_peek(kScrubEcc);
  const uint32_t passes = bench.apb_peek(kScrubPasses) & 0xFFFF;

  // The ledger follows every upset through the model's tiles in order. A
  // single error is counted by each lookup until the first writer corrects
  // it, an insert or the scrubber, so the model, which scrubs only at the
  // end, gives the upper bounds for lookups and inserts. An access counts
  // for certain when it landed before the scrubber could reach the word.
  std::map<int, Counts> lookup_corrected, insert_corrected;
  std::map<int, uint32_t> lookup_uncorrectable, insert_uncorrectable;
  Counts scrub_corrected, scrub_uncorrectable;
  uint32_t singles = 0, doubles = 0, met_by_tiles = 0;
  std::map<Target, int> by_target;
  std::set<int> degraded_channels;
  for (const Upset& u : upsets) {
    ++by_target[u.target];
    if (u.bits == 1)
      ++singles;
    else
      ++doubles;
    bool corrected_by_insert = false;
    bool certain_insert = false;
    bool met = false;
    for (int c : kLearning) {
      if (u.channel != c) continue;
      const auto& trace = model.trace(c);
      const int half = model.partition_words(c) / 2;
      for (size_t i = 0; i < trace.size() && !corrected_by_insert; ++i) {
        if (scored_at[c][i] <= u.edge) continue;
        const bool certain = scored_at[c][i] + kInFlight < earliest_visit(u.word);
        for (int b = 0; b < 8; ++b) {
          const int word = ((model.partition_first_word(c) + trace[i].active_half * half) / 8 +
                            static_cast<int>(trace[i].hash.idx[b])) * 8 + b;
          if (word != u.word) continue;
          met = true;
          if (u.bits == 2) {
            ++lookup_uncorrectable[c];
          } else {
            ++lookup_corrected[c].high;
            if (certain) ++lookup_corrected[c].low;
          }
        }
        for (int w : trace[i].insert_words) {
          if (w != u.word) continue;
          met = true;
          if (u.bits == 2) {
            ++insert_uncorrectable[c];
          } else {
            ++insert_corrected[c].high;
            if (certain) ++insert_corrected[c].low;
            corrected_by_insert = true;
            certain_insert = certain;
          }
        }
      }
    }
    if (met) ++met_by_tiles;
    if (u.bits == 1) {
      if (!corrected_by_insert) ++scrub_corrected.low;
      if (!certain_insert) ++scrub_corrected.high;
    } else {
      // pass 1 if the walk was certainly short of the word, pass 2 always,
      // pass 3 if it may have got there by the read
      scrub_uncorrectable.low += 1 + (walked_by(u.edge) < static_cast<uint64_t>(u.word) ? 1 : 0);
      scrub_uncorrectable.high += 2 + (walked_by(read_edge) > static_cast<uint64_t>(2 * total + u.word) ? 1 : 0);
      if (u.channel >= 0) degraded_channels.insert(u.channel);
    }
  }

  // the ledger and the model agree where the model is exact
  model.scrub_pass();
  for (int c = 0; c < kChannels; ++c) model.set_degraded_uncertain(c, false);
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t lookup = model.apb_expect(ch_reg(c, kEccLookup)).value;
    const uint32_t insert = model.apb_expect(ch_reg(c, kEccInsert)).value;
    bench.require((lookup & 0xFFFF) == lookup_corrected[c].high && (lookup >> 16) == lookup_uncorrectable[c] &&
                      (insert & 0xFFFF) == insert_corrected[c].high && (insert >> 16) == insert_uncorrectable[c],
                  "ledger and model disagree on the lookups and inserts of channel " + str(c));
  }
  bench.require(model.scrub_corrected() == scrub_corrected.low, "ledger and model disagree on the scrubber's share");

  // counters by source
  uint32_t inserts_seen = 0, lookups_seen = 0, lookup_doubles_seen = 0;
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t lookup = bench.apb_peek(ch_reg(c, kEccLookup));
    const uint32_t insert = bench.apb_peek(ch_reg(c, kEccInsert));
    require_within(bench, lookup & 0xFFFF, lookup_corrected[c], "ECC_LOOKUP.CORRECTED of channel " + str(c));
    require_within(bench, insert & 0xFFFF, insert_corrected[c], "ECC_INSERT.CORRECTED of channel " + str(c));
    bench.require((lookup >> 16) == lookup_uncorrectable[c],
                  "ECC_LOOKUP.UNCORRECTABLE of channel " + str(c) + " is " + str(lookup >> 16) + ", model " +
                      str(lookup_uncorrectable[c]));
    bench.require((insert >> 16) == insert_uncorrectable[c],
                  "ECC_INSERT.UNCORRECTABLE of channel " + str(c) + " is " + str(insert >> 16) + ", model " +
                      str(insert_uncorrectable[c]));
    inserts_seen += insert & 0xFFFF;
    lookups_seen += lookup & 0xFFFF;
    lookup_doubles_seen += lookup >> 16;
  }
  require_within(bench, scrub_ecc & 0xFFFF, scrub_corrected, "SCRUB_ECC.CORRECTED");
  require_within(bench, scrub_ecc >> 16, scrub_uncorrectable, "SCRUB_ECC.UNCORRECTABLE");
  bench.require(inserts_seen + (scrub_ecc & 0xFFFF) == singles,
                "inserts corrected " + str(inserts_seen) + " and the scrubber " + str(scrub_ecc & 0xFFFF) +
                    " single errors, injected " + str(singles));

  // no single error left in the SRAM, every double still there
  std::set<int> uncorrectable_words;
  for (int word = 0; word < total; ++word) {
    const Codeword seen = bench.sram().read(word % 8, word / 8);
    const uint8_t syndrome = static_cast<uint8_t>(mlg::hsiao_check(seen.data) ^ seen.check);
    if (syndrome == 0) continue;
    bool single = false;
    for (int bit = 0; bit < 72; ++bit) single = single || mlg::hsiao_column(bit) == syndrome;
    bench.require(!single, "SRAM word " + str(word) + " still holds a single-bit error");
    uncorrectable_words.insert(word);
  }
  for (const Upset& u : upsets)
    bench.require((u.bits == 2) == (uncorrectable_words.count(u.word) == 1),
                  "SRAM word " + str(u.word) + " after a " + str(u.bits) + "-bit upset");
  bench.require(uncorrectable_words.size() == doubles, "uncorrectable words " + str(uncorrectable_words.size()) +
                                                           ", double upsets " + str(doubles));
  bench.check_sram();

  // degraded state, events and the stored words through the host
  for (int c = 0; c < kChannels; ++c)
    bench.require(((bench.apb_peek(ch_reg(c, 0x04)) >> 3) & 1) == (degraded_channels.count(c) ? 1u : 0u),
                  "STATUS.DEGRADED of channel " + str(c));
  for (const Upset& u : upsets) bench.readback(u.word, 1);
  check_registers_but_ecc(bench);

  // the next frames carry the degraded flag and the invalid tiles as predicted
  for (int c : kLearning)
    for (int i = 0; i < kPoolScenes; ++i) send(bench, c, pool[c][i]);
  bench.drain();
  check_registers_but_ecc(bench);
  bench.check_sram();

  uint32_t invalid_tiles = 0;
  for (int c : kLearning)
    for (const auto& t : model.trace(c)) invalid_tiles += t.invalid ? 1 : 0;
  std::printf("upset_rate: %d upsets (%u single, %u double) at one per %llu cycles from cycle %llu to %llu, "
              "scrub interval %d, %u scrub passes by cycle %llu\n",
              kUpsets, singles, doubles, static_cast<unsigned long long>(kUpsetSpacing),
              static_cast<unsigned long long>(upsets.front().edge), static_cast<unsigned long long>(last_upset),
              kResetInterval, passes, static_cast<unsigned long long>(read_edge));
  std::printf("upset_rate: targets %d anywhere, %d learned tiles, %d next tiles; %u met by tiles\n",
              by_target[Target::Anywhere], by_target[Target::LearnedTile], by_target[Target::NextTile], met_by_tiles);
  Counts lookups, inserts;
  for (int c : kLearning) {
    lookups.low += lookup_corrected[c].low;
    lookups.high += lookup_corrected[c].high;
    inserts.low += insert_corrected[c].low;
    inserts.high += insert_corrected[c].high;
  }
  std::printf("upset_rate: singles corrected %u by inserts (bounds %u to %u) and %u by the scrubber (%u to %u), "
              "%u corrected lookups (%u to %u)\n",
              inserts_seen, inserts.low, inserts.high, scrub_ecc & 0xFFFF, scrub_corrected.low, scrub_corrected.high,
              lookups_seen, lookups.low, lookups.high);
  std::printf("upset_rate: doubles found %u times by the scrubber (%u to %u) and %u by lookups, %u invalid tiles, "
              "%zu channels degraded\n",
              scrub_ecc >> 16, scrub_uncorrectable.low, scrub_uncorrectable.high, lookup_doubles_seen, invalid_tiles,
              degraded_channels.size());
}

}  // namespace harness
