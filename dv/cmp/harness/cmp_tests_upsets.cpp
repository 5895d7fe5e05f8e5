// Upsets in the ring SRAM, the block store and the TMR registers
#include <bitset>
#include <cstdio>
#include <set>

#include "cmp_access.h"
#include "cmp_tests.h"
#include "tmr_access.h"

namespace cmpdv {

using cmp::Tile;

namespace {

// The stored word at addr must be the model's code word with its check bits
void expect_ring_word(Bench& bench, RingAccess& ring, int addr) {
  size_t index = 0;
  int word = 0;
  if (!bench.model().ring_owner(addr, index, word)) bench.fail("stimulus: ring address holds no waiting word");
  const cmp::Pending& p = bench.model().pending()[index];
  uint32_t data = 0;
  uint8_t check = 0;
  ring.read(addr, data, check);
  const uint32_t expect = p.code.words[word];
  if (data != expect || check != cmp::ring_check_bits(expect))
    bench.fail("ring address " + std::to_string(addr) + " (tile " + std::to_string(p.serial) + ", code word " +
               std::to_string(word + 1) + ") holds data " + std::to_string(data) + " check " + std::to_string(check) +
               ", model " + std::to_string(expect) + " check " + std::to_string(cmp::ring_check_bits(expect)));
}

// Hold the output and fill the queue with complete packets
void fill_held(Bench& bench, int tiles, int& serial) {
  bench.set_sink([](uint64_t) { return false; });
  for (int i = 0; i < tiles; ++i, ++serial)
    bench.send(with_desc(cmp::noise_tile(bench.rng(), 2 + serial % 5), serial % 4, serial));
  bench.wait_until([&] { return bench.input_idle(); }, 20000, "the tiles to be admitted");
  bench.run(200);
}

}  // namespace

// Single and double errors in waiting ring words: corrected and counted
// once, or sent as stored in a poisoned packet
CMP_TEST(ring_upsets, 400000) {
  start(bench);
  RingAccess ring;
  int serial = 0;
  for (int round = 0; round < 4; ++round) {
    fill_held(bench, 6, serial);
    const auto& pending = bench.model().pending();
    for (size_t i = 0; i < pending.size(); ++i) {
      const int words = static_cast<int>(pending[i].code.words.size());
      const int addr = (pending[i].ring_start + static_cast<int>(bench.rng()() % words)) % cmp::kRingWords;
      expect_ring_word(bench, ring, addr);
      // even tiles a single error, odd ones a double error, in data or check bits
      const int first = static_cast<int>(bench.rng()() % 39);
      uint64_t bits = uint64_t{1} << first;
      if (i % 2) bits |= uint64_t{1} << ((first + 1 + bench.rng()() % 38) % 39);
      for (int b = 0; b < 39; ++b)
        if ((bits >> b) & 1) ring.flip(addr, b);
      bench.model().ring_flip(addr, bits);
    }
    bench.run(500);
    bench.set_sink(round % 2 ? random_sink(bench, 0.5) : nullptr);
    bench.drain();
    bench.set_sink(nullptr);
  }
  bench.finish();
  bench.require(bench.model().counter(cmp::kRegPoisoned) > 0 && bench.model().counter(cmp::kRegRingCorrected) > 0,
                "stimulus: no poisoned or corrected packet");
}

// A hold-off of several frames with a single upset every 10,000 cycles:
// the walk corrects each before the next, every packet is sent clean and
// every correction is counted once (C6)
CMP_TEST(scrub_holdoff, 700000) {
  start(bench);
  RingAccess ring;
  int serial = 0;
  fill_held(bench, 8, serial);
  std::vector<int> dirty;
  int upsets = 0;
  for (int n = 0; n < 50; ++n) {
    // every earlier upset must have been written back by now
    for (int addr : dirty) {
      uint32_t data = 0;
      uint8_t check = 0;
      ring.read(addr, data, check);
      if (cmp::ring_syndrome_class(data, check) != 0)
        bench.fail("single error at ring address " + std::to_string(addr) + " not corrected within 10,000 cycles");
      bench.model().ring_scrubbed(addr);
    }
    dirty.clear();
    const auto& pending = bench.model().pending();
    const auto& p = pending[bench.rng()() % pending.size()];
    const int addr = (p.ring_start + static_cast<int>(bench.rng()() % p.code.words.size())) % cmp::kRingWords;
    expect_ring_word(bench, ring, addr);
    const int bit = static_cast<int>(bench.rng()() % 39);
    ring.flip(addr, bit);
    bench.model().ring_flip(addr, uint64_t{1} << bit);
    dirty.push_back(addr);
    ++upsets;
    bench.run(10000);
  }
  for (int addr : dirty) bench.model().ring_scrubbed(addr);
  bench.set_sink(nullptr);
  bench.drain();
  for (const auto& r : bench.received())
    bench.require(!r.expect.poisoned, "a packet poisoned by single upsets");
  bench.finish();
  bench.require(bench.model().counter(cmp::kRegRingCorrected) == static_cast<uint32_t>(upsets), "corrections counted");
}

// Parity errors in the block store: the block is sent with no compression
// from the stored values and the packet is poisoned, no other packet
// changes (C2)
CMP_TEST(store_parity, 600000) {
  start(bench);
  StoreAccess store;
  int serial = 0;
  int injected = 0;
  for (int round = 0; round < 24; ++round) {
    const Tile t = with_desc(cmp::noise_tile(bench.rng(), 2 + round % 8), round % 4, serial++);
    const cmp::Deltas d = cmp::tile_deltas(t);
    const int block = static_cast<int>(bench.rng()() % 16);
    const int index = static_cast<int>(bench.rng()() % 16);
    const int bit = static_cast<int>(bench.rng()() % 13);
    const uint64_t target = bench.model().tiles_accepted();
    bool flipped = false, told = false;
    std::array<uint16_t, 16> stored{};
    // the block's values reach the store from its last beat on
    const uint64_t armed = bench.beats_accepted() + 1 + 8 * (block + 1);
    bench.on_edge = [&] {
      if (!flipped && bench.beats_accepted() >= armed && bench.beats_accepted() < armed + 64) {
        for (int half = 0; half < 2 && !flipped; ++half) {
          bool match = true;
          for (int i = 0; i < 16 && match; ++i) match = store.value(half, i) == d[16 * block + i];
          if (!match) continue;
          store.flip(half, index, bit);
          for (int i = 0; i < 16; ++i) stored[i] = store.value(half, i);
          flipped = true;
        }
      }
      if (flipped && !told && !bench.model().pending().empty() && bench.model().pending().back().serial == target) {
        bench.model().block_parity_error(bench.model().pending().size() - 1, block, stored);
        told = true;
      }
    };
    bench.send(t);
    bench.drain();
    bench.on_edge = nullptr;
    bench.require(flipped == told, "stimulus: flipped store value not handed to the model");
    if (flipped) ++injected;
    // a tile between, untouched
    send_all(bench, {with_desc(cmp::noise_tile(bench.rng(), 4), 0, serial++)}, 0.2);
  }
  std::printf("store_parity: %d blocks with a parity error in %s\n", injected, store.name().c_str());
  bench.require(injected >= 12, "stimulus: the store held too few blocks at the flip");
  bench.finish();
}

// One copy of every TMR register of the compressor flipped under traffic:
// each vote counts once and no packet changes (C2, C3, C7)
CMP_TEST(tmr_upsets, 1500000) {
  start(bench);
  TmrAccess tmr;
  bench.require(tmr.registers() > 0, "no TMR register found");
  std::set<std::string> seen;
  int serial = 0;
  int flips = 0;
  uint32_t counted = 0;
  std::vector<std::string> missed;
  for (int reg = 0; reg < tmr.registers(); ++reg) {
    // the output held off with packets queued, or moving at random
    if (reg % 2 == 0)
      bench.set_sink([](uint64_t) { return false; });
    else
      bench.set_sink(random_sink(bench, 0.5));
    for (int i = 0; i < 3; ++i, ++serial)
      bench.send(with_desc(cmp::noise_tile(bench.rng(), 1 + serial % 12), serial % 4, serial), 0.05);
    bench.run(60 + bench.rng()() % 400);
    tmr.flip(reg, static_cast<int>(bench.rng()() % 3), static_cast<int>(bench.rng()() % tmr.width(reg)));
    bench.model().tmr_fix();
    ++flips;
    seen.insert(tmr.name(reg));
    bench.run(8);
    const uint32_t fixes = bench.peek(cmp::kRegTmrFixes);
    if (fixes != counted + 1) missed.push_back(tmr.name(reg) + " (" + std::to_string(fixes - counted) + " fixes)");
    counted = fixes;
    bench.set_sink(random_sink(bench, 0.7));
    bench.run(200);
  }
  bench.set_sink(nullptr);
  for (const auto& name : seen) std::printf("tmr: %s\n", name.c_str());
  if (!missed.empty()) {
    std::string list;
    for (const auto& m : missed) list += " " + m;
    bench.fail("a single-copy flip did not count once in TMR_FIXES in" + list);
  }
  bench.finish();
  bench.require(bench.model().counter(cmp::kRegTmrFixes) == static_cast<uint32_t>(flips), "flips counted");
}

}  // namespace cmpdv
