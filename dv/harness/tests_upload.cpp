// Host uploads over signatures that learning has inserted
#include <algorithm>
#include <string>

#include "tests.h"

namespace harness {

namespace {

constexpr uint32_t kStatus = 0x04;
constexpr int kBurstBeats = 256;

int active_half(Bench& bench) { return (bench.model().apb_expect(ch_reg(0, kStatus)).value >> 2) & 1; }

// First word of the active half of channel 0's partition
int active_first_word(Bench& bench) {
  const mlg::Model& m = bench.model();
  return m.partition_first_word(0) + active_half(bench) * m.partition_words(0) / 2;
}

// Word of band 0 of a tile in the active half, which lies in bank 0
int band0_word(Bench& bench, const mlg::TileTrace& t) {
  return (active_first_word(bench) / mlg::kBanks + static_cast<int>(t.hash.idx[0])) * mlg::kBanks;
}

uint64_t band0_bits(const mlg::TileTrace& t, int k) {
  uint64_t bits = 0;
  for (int m = 0; m < k; ++m) bits |= uint64_t{1} << t.hash.pos[0][m];
  return bits;
}

ChannelSetup one_tile_frames() {
  ChannelSetup s;
  s.width = 1;
  s.height = 1;
  s.token_rate = 0xFFFF;
  s.lthresh = 9;
  return s;
}

}  // namespace

// A tile is learned, then an upload writes zeros over the whole active half.
// The upload replaced the inserted bits, so the same tile then scores 8,
// with every band absent, and is inserted again.
HARNESS_TEST(upload_learned, 600000) {
  start(bench);
  setup_channel(bench, 0, one_tile_frames());
  const auto& trace = bench.model().trace(0);
  const Image tile = texture_image(bench.rng(), 16, 16);
  send(bench, 0, tile);
  bench.drain();
  bench.require(trace.size() == 1 && trace[0].inserted && !trace[0].insert_words.empty(),
                "stimulus: the model did not insert the first tile");

  const int words = bench.model().partition_words(0) / 2;
  const int first = active_first_word(bench);
  for (int w = 0; w < words; w += kBurstBeats) {
    AxiWrite burst;
    burst.id = static_cast<uint32_t>(w / kBurstBeats) & 15;
    burst.addr = static_cast<uint32_t>(first + w) * 8;
    burst.len = std::min(kBurstBeats, words - w) - 1;
    burst.data.assign(static_cast<size_t>(burst.len) + 1, 0);
    burst.strb.assign(static_cast<size_t>(burst.len) + 1, 0xFF);
    bench.axi_queue_write(burst);
  }
  bench.axi_wait_idle(40 * static_cast<uint64_t>(words) + 20000);
  for (const AxiWrite& w : bench.axi_writes_done())
    bench.require(w.seen_resp == 0, "upload burst at " + std::to_string(w.addr) + " answered with an error");

  send(bench, 0, tile);
  bench.drain();
  bench.require(trace.size() == 2 && trace[1].score == 8 && trace[1].inserted,
                "stimulus: the model does not score the tile 8 after the upload and insert it");
  finish(bench);
}

// One-tile frames under traffic, each round with a new tile whose band 0
// word gets an insert, and a host write of that word with the tile's bits
// clear issued 0 to 120 cycles after the tile's last pixel, or 400 cycles
// after it. Either order of the write and the insert is legal, so the word
// is read back and must hold the host word alone or with the inserted bits.
// The same tile is then sent again and scores to match.
HARNESS_TEST(upload_after_insert, 2000000) {
  start(bench);
  const ChannelSetup setup = one_tile_frames();
  setup_channel(bench, 0, setup);
  const auto& trace = bench.model().trace(0);

  // traffic: a tile learned first, sent again behind every round's tile
  const Image background = texture_image(bench.rng(), 16, 16);
  send(bench, 0, background);
  bench.drain();
  bench.require(trace.size() == 1 && trace[0].inserted, "stimulus: the model did not insert the traffic tile");
  const int background_word = band0_word(bench, trace[0]);

  const int rounds = 12;
  int host_last = 0, insert_last = 0, skipped = 0;
  for (int round = 0; round < rounds; ++round) {
    const uint64_t delay = round + 1 < rounds ? 12 * static_cast<uint64_t>(round) : 400;
    const Image tile = texture_image(bench.rng(), 16, 16);
    const size_t index = trace.size();
    uint64_t tile_edge = 0, bits = 0, value = 0;
    int word = -1;
    bool queued = false;

    // the model scores the tile at its last pixel, the RTL some cycles later
    bench.set_axi_model_check(false);
    bench.on_edge = [&] {
      if (tile_edge == 0 && trace.size() > index) {
        tile_edge = bench.cycle();
        const mlg::TileTrace& t = trace[index];
        const int target = band0_word(bench, t);
        const bool inserted = std::find(t.insert_words.begin(), t.insert_words.end(), target) != t.insert_words.end();
        if (inserted && target != background_word) {
          word = target;
          bits = band0_bits(t, setup.k);
          value = bench.rng()() & ~bits;
        }
      }
      if (!queued && word >= 0 && bench.cycle() >= tile_edge + delay) {
        bench.axi_queue_write(word_write(5, word, value));
        queued = true;
      }
    };
    send(bench, 0, tile);
    for (int n = 0; n < 3; ++n) send(bench, 0, background);
    bench.wait_until([&] { return bench.pixels_idle(0) && tile_edge != 0 && (word < 0 || queued); }, 100000,
                     "the round's frames and host write");
    bench.on_edge = nullptr;
    bench.drain();
    if (word < 0) {
      bench.set_axi_model_check(true);
      ++skipped;
      continue;
    }
    bench.require(bench.axi_writes_done().back().seen_resp == 0, "host write answered with an error");

    // read the word back: either order is allowed
    AxiRead r;
    r.id = 6;
    r.addr = static_cast<uint32_t>(word) * 8;
    bench.axi_queue_read(r);
    bench.axi_wait_idle(10000);
    bench.set_axi_model_check(true);
    const mlg::AxiBeat seen = bench.axi_reads_done().back().seen.at(0);
    bench.require(seen.resp == 0, "read-back of word " + std::to_string(word) + " answered with an error");
    if (seen.data == value)
      ++host_last;
    else if (seen.data == (value | bits))
      ++insert_last;
    else
      bench.fail("word " + std::to_string(word) + " is neither the host word nor the host word with the inserted bits");
    bench.model().memory_mut().write(word, seen.data);
    bench.note("round " + std::to_string(round) + ": host write of word " + std::to_string(word) + " issued " +
               std::to_string(delay) + " cycles after the tile's last pixel, " +
               (seen.data == value ? "host write last" : "insert last"));

    // band 0 of the tile is absent exactly when the host write came last
    send(bench, 0, tile);
    bench.drain();
    bench.require(trace.back().score == (seen.data == value ? 1 : 0) && trace.back().inserted,
                  "stimulus: the model scores the repeated tile " + std::to_string(trace.back().score));
  }
  bench.note("host write last " + std::to_string(host_last) + ", insert last " + std::to_string(insert_last) +
             ", rounds skipped " + std::to_string(skipped));
  bench.require(host_last >= 1, "stimulus: no host write landed after its insert");
  bench.require(host_last + insert_last >= rounds / 2, "stimulus: too few rounds raced");
  finish(bench);
}

}  // namespace harness
