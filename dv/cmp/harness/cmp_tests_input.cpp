// Input rules: malformed beats, descriptors inside tiles, and the enable
// cut point
#include <cstdio>

#include "cmp_tests.h"

namespace cmpdv {

using cmp::Beat;
using cmp::Tile;

namespace {

std::vector<TxBeat> tx(const std::vector<Beat>& beats) {
  std::vector<TxBeat> out;
  for (const Beat& b : beats) out.push_back({b, 0});
  return out;
}

std::vector<Beat> prefix(const Tile& tile, int pixel_beats) {
  const auto beats = cmp::tile_beats(tile);
  return std::vector<Beat>(beats.begin(), beats.begin() + 1 + pixel_beats);
}

Tile next_tile(Bench& bench, int& serial) {
  Tile t = with_desc(cmp::noise_tile(bench.rng(), 1 + static_cast<int>(bench.rng()() % 10)), serial % 4, serial);
  ++serial;
  return t;
}

// A malformed sequence, then a good tile that must come out whole
void malformed_then_good(Bench& bench, const std::vector<Beat>& bad, int& serial) {
  const size_t first = bench.received().size();
  std::string shape;
  for (const Beat& b : bad) shape += b.user ? (b.last ? 'L' : 'D') : (b.last ? 'l' : ((b.data & 0xF000F000u) ? 'r' : 'p'));
  if (shape.size() > 12) shape = shape.substr(0, 4) + "..(" + std::to_string(shape.size()) + ").." + shape.substr(shape.size() - 4);
  bench.note("malformed sequence " + shape);
  bench.queue(tx(bad));
  const Tile good = next_tile(bench, serial);
  bench.send(good);
  bench.drain();
  const size_t got = bench.received().size() - first;
  bench.require(got >= 1 && bench.received().back().expect.tile.pix == good.pix &&
                    bench.received().back().expect.tile.desc == good.desc,
                "the good tile after a malformed sequence did not come out last");
}

}  // namespace

// Every malformed kind at several beat positions, each followed by a good tile
CMP_TEST(malformed, 1500000) {
  start(bench);
  int serial = 0;
  const int positions[] = {0, 1, 7, 8, 63, 120, 126, 127};

  // pixel beats with no tile open: the first is counted, the rest discarded
  for (int n : {1, 2, 40}) {
    bench.send(next_tile(bench, serial));
    std::vector<Beat> stray;
    for (int i = 0; i < n; ++i) stray.push_back({static_cast<uint32_t>(bench.rng()() & 0x0FFF0FFF), false, i == n - 1});
    malformed_then_good(bench, stray, serial);
  }

  // a descriptor inside a tile, good or malformed itself
  for (int b : positions) {
    const Tile cut = next_tile(bench, serial);
    malformed_then_good(bench, prefix(cut, b), serial);
    std::vector<Beat> bad = prefix(next_tile(bench, serial), b);
    Beat desc = cmp::tile_beats(next_tile(bench, serial))[0];
    desc.data |= 1u << 30;
    bad.push_back(desc);
    malformed_then_good(bench, bad, serial);
  }

  // early tlast, missing tlast
  for (int b : positions) {
    if (b == 127) continue;
    std::vector<Beat> bad = prefix(next_tile(bench, serial), b + 1);
    bad.back().last = true;
    malformed_then_good(bench, bad, serial);
  }
  {
    std::vector<Beat> bad = prefix(next_tile(bench, serial), 128);
    bad.back().last = false;
    malformed_then_good(bench, bad, serial);
  }

  // tlast on a descriptor, alone and inside a tile; reserved bits; pixel range
  for (int b : {-1, 0, 64}) {
    std::vector<Beat> bad = b < 0 ? std::vector<Beat>() : prefix(next_tile(bench, serial), b);
    Beat desc = cmp::tile_beats(next_tile(bench, serial))[0];
    desc.last = true;
    bad.push_back(desc);
    malformed_then_good(bench, bad, serial);
  }
  for (int bit : {30, 31}) {
    Beat desc = cmp::tile_beats(next_tile(bench, serial))[0];
    desc.data |= 1u << bit;
    malformed_then_good(bench, {desc}, serial);
  }
  for (int b : positions)
    for (int bit : {12, 15, 28, 31}) {
      if (bench.rng()() % 3 != 0 && b != 0 && b != 127) continue;
      std::vector<Beat> bad = prefix(next_tile(bench, serial), b + 1);
      bad.back().data |= 1u << bit;
      if (b == 127 && bit == 31) bad.back().last = false;
      malformed_then_good(bench, bad, serial);
    }

  // a masked channel, then the mask opened again
  bench.write(cmp::kRegChannelMask, 0xB);
  {
    Tile t = with_desc(cmp::flat_tile(9), 2, serial++);
    std::vector<Beat> bad = cmp::tile_beats(t);
    malformed_then_good(bench, bad, serial);
  }
  bench.write(cmp::kRegChannelMask, 0xF);

  bench.finish();
  for (int kind = 0; kind < cmp::kDropDisabled; ++kind)
    bench.require(bench.model().counter(drop_reg(kind)) > 0, "stimulus: no drop of kind " + std::to_string(kind));
}

// The enable cleared at every cycle from a tile's last beat to its first
// packet word, and set again inside a tile
CMP_TEST(disable_cut, 1500000) {
  start(bench);
  int serial = 0;
  for (int delay = -3; delay <= 45; ++delay) {
    const Tile t = next_tile(bench, serial);
    const uint64_t base = bench.beats_accepted();
    const size_t packets = bench.received().size();
    bench.send(t);
    // the write completes two edges after it starts
    if (delay < 2) {
      bench.wait_until([&] { return bench.beats_accepted() == base + 127 + delay; }, 2000, "the tile's beats");
    } else {
      bench.wait_until([&] { return bench.beats_accepted() == base + 129; }, 2000, "the tile's last beat");
      const uint64_t last = bench.last_beat_edge();
      bench.wait_until([&] { return bench.cycle() == last + delay - 2; }, 100, "the disabling cycle");
    }
    const uint64_t intended = delay < 2 ? 0 : bench.last_beat_edge() + delay;
    bench.note("enable cleared " + std::to_string(delay) + " cycles after the last beat");
    bench.write(cmp::kRegCtrl, 0);
    if (delay >= 2 && bench.apb_done_edge() != intended) bench.fail("stimulus: disable write off its edge");
    if (delay == 0 && bench.apb_done_edge() != bench.last_beat_edge())
      bench.fail("stimulus: disable write not at the last beat's edge");
    // beats while disabled are discarded with no count
    bench.queue(tx(prefix(next_tile(bench, serial), 20)));
    bench.drain();
    const bool sent = bench.received().size() == packets + 1;
    bench.require(sent == (delay >= 0), "tile with the enable cleared " + std::to_string(delay) +
                                            " cycles after its last beat: " + (sent ? "sent" : "not sent"));
    bench.write(cmp::kRegCtrl, 1);
  }

  // re-enabled in mid-tile: the rest of that tile is discarded with no count
  for (int b : {1, 60, 126}) {
    bench.write(cmp::kRegCtrl, 0);
    const Tile t = next_tile(bench, serial);
    const uint64_t base = bench.beats_accepted();
    bench.send(t);
    bench.wait_until([&] { return bench.beats_accepted() >= base + 1 + b; }, 2000, "beats of the tile");
    bench.write(cmp::kRegCtrl, 1);
    bench.send(next_tile(bench, serial));
    bench.drain();
  }
  bench.finish();
  bench.require(bench.model().counter(drop_reg(cmp::kDropDisabled)) == 3, "three tiles cut by the disable");
}

}  // namespace cmpdv
