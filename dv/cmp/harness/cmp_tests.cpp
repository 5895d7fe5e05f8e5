// Coding, throughput and output flow tests
#include "cmp_tests.h"

#include <cstdio>
#include <map>

namespace cmpdv {

using cmp::Tile;

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

void start(Bench& bench) {
  bench.reset();
  bench.write(cmp::kRegErrEnable, 0x7F);
  bench.write(cmp::kRegEvtEnable, 0x3);
  bench.write(cmp::kRegCtrl, 1);
}

Tile with_desc(Tile tile, int channel, int serial) {
  tile.desc = cmp::make_desc(channel, serial >> 6, (serial >> 3) & 0x3F, serial & 0x3F, serial & 0xF);
  return tile;
}

void send_all(Bench& bench, const std::vector<Tile>& tiles, double bubble_p) {
  const size_t first = bench.received().size();
  for (const Tile& t : tiles) bench.send(t, bubble_p);
  bench.drain(400000 + 400 * tiles.size());
  expect_tiles(bench, first, tiles);
}

void expect_tiles(Bench& bench, size_t first_packet, const std::vector<Tile>& tiles) {
  const auto& got = bench.received();
  if (got.size() - first_packet != tiles.size())
    bench.fail(std::to_string(got.size() - first_packet) + " packets for " + std::to_string(tiles.size()) + " tiles");
  for (size_t i = 0; i < tiles.size(); ++i) {
    const cmp::ExpectedPacket& e = got[first_packet + i].expect;
    if (e.tile.desc != tiles[i].desc || e.tile.pix != tiles[i].pix)
      bench.fail("packet " + std::to_string(i) + " carries another tile than the one sent in its place");
  }
}

std::function<bool(uint64_t)> random_sink(Bench& bench, double p_high) {
  auto* rng = &bench.rng();
  return [rng, p_high](uint64_t) { return std::bernoulli_distribution(p_high)(*rng); };
}

namespace {

struct Coverage {
  int options[cmp::kOptions] = {};
  int ties = 0;
  int runs_inner = 0;
  int runs_end = 0;
};

void cover(Coverage& c, const Tile& tile) {
  const cmp::Code code = cmp::encode_tile(tile);
  for (const cmp::BlockCode& p : code.pieces) {
    if (p.option == cmp::kZeroRun) {
      ++(p.block + p.run == cmp::kBlocks ? c.runs_end : c.runs_inner);
      continue;
    }
    ++c.options[p.option];
    for (int o = p.option + 1; o < cmp::kOptions; ++o)
      if (p.costs[o] == p.costs[p.option]) {
        ++c.ties;
        break;
      }
  }
}

// Natural content, quick to make: no tile built from chosen δ
Tile mixed_tile(std::mt19937_64& rng, int i) {
  switch (i % 6) {
    case 0: return cmp::random_tile(rng);
    case 1: return cmp::noise_tile(rng, 1 + static_cast<int>(rng() % 12));
    case 2:
      return cmp::gradient_tile(static_cast<int>(rng() % 4096), static_cast<int>(rng() % 19) - 9,
                                static_cast<int>(rng() % 19) - 9);
    case 3: return cmp::spike_tile(rng, static_cast<uint16_t>(rng() % 4096), 1 + static_cast<int>(rng() % 6));
    case 4: return cmp::flat_tile(static_cast<uint16_t>(rng() % 4096));
    default: return cmp::edge_tile(rng() & 1, 1 + static_cast<int>(rng() % 15), rng() % 4096, rng() % 4096);
  }
}

}  // namespace

// Every content class, each packet against the model; cover counts of the
// options and runs, and the compression ratio of each class
CMP_TEST(content, 600000) {
  start(bench);
  Coverage coverage;
  int serial = 0;
  bool bubbles = false;
  for (const auto& c : cmp::content_classes(bench.rng()())) {
    std::vector<Tile> tiles;
    for (const Tile& t : c.tiles) {
      tiles.push_back(with_desc(t, serial % 4, serial));
      ++serial;
      cover(coverage, t);
    }
    const size_t first = bench.received().size();
    send_all(bench, tiles, bubbles ? 0.2 : 0.0);
    bubbles = !bubbles;
    uint64_t code_bits = 0, packet_words = 0;
    for (size_t i = first; i < bench.received().size(); ++i) {
      const auto& r = bench.received()[i];
      code_bits += (r.words[2] & 0xFFFF);
      packet_words += r.words.size();
    }
    const double raw = 3072.0 * static_cast<double>(tiles.size());
    std::printf("ratio: %-18s %3zu tiles, code %.2f, packet %.2f\n", c.name.c_str(), tiles.size(),
                raw / static_cast<double>(code_bits), raw / (32.0 * static_cast<double>(packet_words)));
  }
  std::printf("cover:");
  for (int o = 0; o < cmp::kOptions; ++o) std::printf(" %s=%d", cmp::option_name(o).c_str(), coverage.options[o]);
  std::printf(" ties=%d runs_at_block=%d runs_at_end=%d\n", coverage.ties, coverage.runs_inner, coverage.runs_end);
  std::printf("decoded: %llu packets checked by the independent decoder\n",
              static_cast<unsigned long long>(bench.decoded()));
  for (int o = 0; o < cmp::kOptions; ++o)
    bench.require(coverage.options[o] > 0, "stimulus: no block coded with " + cmp::option_name(o));
  bench.require(coverage.ties > 0 && coverage.runs_inner > 0 && coverage.runs_end > 0,
                "stimulus: ties or runs missing");
  bench.check_registers();
}

// Back-to-back tiles with and without bubbles, on every channel
CMP_TEST(back_to_back, 600000) {
  start(bench);
  for (double bubbles : {0.0, 0.1, 0.5}) {
    std::vector<Tile> tiles;
    for (int i = 0; i < 40; ++i) tiles.push_back(with_desc(mixed_tile(bench.rng(), i), i % 4, i));
    send_all(bench, tiles, bubbles);
  }
  bench.finish();
}

// At least 1,000 tiles of mixed content at one beat per cycle with
// pkt_tready high: no stall, and the first-word latency within its limit
CMP_TEST(throughput, 400000) {
  start(bench);
  std::vector<Tile> tiles;
  for (int i = 0; i < 1200; ++i) tiles.push_back(with_desc(mixed_tile(bench.rng(), i), i % 4, i));
  bench.clear_stats();
  const uint64_t begin = bench.cycle();
  const size_t first = bench.received().size();
  for (const Tile& t : tiles) bench.send(t);
  bench.drain();
  expect_tiles(bench, first, tiles);
  std::printf("throughput: %zu tiles in %llu cycles, %llu stalls, largest first-word latency %llu cycles (%llu samples)\n",
              tiles.size(), static_cast<unsigned long long>(bench.cycle() - begin),
              static_cast<unsigned long long>(bench.stalls()), static_cast<unsigned long long>(bench.max_latency()),
              static_cast<unsigned long long>(bench.latency_samples()));
  bench.require(bench.stalls() == 0, std::to_string(bench.stalls()) + " input stalls with pkt_tready high");
  bench.require(bench.latency_samples() > 0, "stimulus: no tile met an idle output");
  bench.require(bench.max_latency() <= kLatencyLimit,
                "first packet word " + std::to_string(bench.max_latency()) + " cycles after the tile's last beat");
  bench.finish();
}

// Single tiles of every class on an idle output: the first-word latency
CMP_TEST(latency, 400000) {
  start(bench);
  bench.clear_stats();
  int serial = 0;
  for (const auto& c : cmp::content_classes(7)) {
    uint64_t worst = 0;
    for (const Tile& t : c.tiles) {
      bench.send(with_desc(t, serial % 4, serial));
      ++serial;
      bench.drain();
      worst = std::max(worst, bench.max_latency());
    }
    std::printf("latency: %-18s largest %llu cycles\n", c.name.c_str(), static_cast<unsigned long long>(worst));
  }
  bench.require(bench.latency_samples() == static_cast<uint64_t>(serial),
                "latency measured for " + std::to_string(bench.latency_samples()) + " of " + std::to_string(serial) +
                    " tiles");
  bench.require(bench.max_latency() <= kLatencyLimit,
                "first packet word " + std::to_string(bench.max_latency()) + " cycles after the tile's last beat");
  bench.check_registers();
}

// The packet counters and the PACKET cause follow the last word within
// four cycles
CMP_TEST(counter_delay, 200000) {
  start(bench);
  for (int i = 0; i < 20; ++i) {
    const size_t before = bench.received().size();
    bench.send(with_desc(cmp::noise_tile(bench.rng(), 1 + i % 12), i % 4, i));
    bench.wait_until([&] { return bench.received().size() > before; }, 2000, "the packet");
    bench.run(4);
    bench.read(i % 2 ? cmp::kRegWordsSent : cmp::kRegPacketsSent);
    bench.read(cmp::kRegEvtStatus);
    bench.write(cmp::kRegEvtStatus, 0x2);
  }
  bench.finish();
}

// Random output backpressure of several patterns
CMP_TEST(backpressure, 1500000) {
  start(bench);
  int serial = 0;
  for (double p : {0.9, 0.5, 0.2}) {
    bench.set_sink(random_sink(bench, p));
    std::vector<Tile> tiles;
    for (int i = 0; i < 30; ++i, ++serial) tiles.push_back(with_desc(mixed_tile(bench.rng(), serial), serial % 4, serial));
    send_all(bench, tiles, 0.1);
  }
  // bursts: long low and high stretches
  auto* rng = &bench.rng();
  bench.set_sink([rng](uint64_t edge) { return ((edge / 300) % 3 != 0) || ((*rng)() % 8 == 0); });
  std::vector<Tile> tiles;
  for (int i = 0; i < 40; ++i, ++serial) tiles.push_back(with_desc(mixed_tile(bench.rng(), serial), serial % 4, serial));
  send_all(bench, tiles);
  bench.set_sink(nullptr);
  bench.finish();
}

// A hold-off of many tiles: the queue fills with small tiles and the ring
// with incompressible ones, the input stalls at the next descriptor, and
// every packet follows once the output is released
CMP_TEST(holdoff_full, 600000) {
  start(bench);
  bench.write(cmp::kRegHoldoffLimit, 2000);
  for (int phase = 0; phase < 2; ++phase) {
    const int room = phase == 0 ? cmp::kQueueEntries : 5;
    std::vector<Tile> tiles;
    for (int i = 0; i < 14; ++i)
      tiles.push_back(with_desc(phase == 0 ? cmp::flat_tile(static_cast<uint16_t>(i)) : cmp::random_tile(bench.rng()),
                                i % 4, 100 * phase + i));
    bench.set_sink([](uint64_t) { return false; });
    const size_t first = bench.received().size();
    const uint64_t accepted = bench.model().tiles_accepted();
    bench.clear_stats();
    for (const Tile& t : tiles) bench.send(t);
    bench.run(5000);
    const uint64_t held = bench.model().tiles_accepted() - accepted;
    bench.require(held == static_cast<uint64_t>(room), std::to_string(held) + " tiles admitted while held off, room for " +
                                                           std::to_string(room));
    bench.require(bench.stalls() > 1000, "the input did not stall at the descriptor");
    // the room of the first packet shows at til_tready within four cycles
    // of its last word
    const uint64_t stalled_since = bench.last_descriptor_edge();
    bench.set_sink(nullptr);
    bench.wait_until([&] { return bench.last_descriptor_edge() != stalled_since; }, 2000, "the stalled descriptor");
    const uint64_t freed = bench.received().at(first).last_edge;
    std::printf("room: descriptor accepted %lld cycles after the first packet's last word\n",
                static_cast<long long>(bench.last_descriptor_edge()) - static_cast<long long>(freed));
    bench.require(bench.last_descriptor_edge() <= freed + 5,
                  "the stalled descriptor was accepted " + std::to_string(bench.last_descriptor_edge() - freed) +
                      " cycles after the first packet's last word freed its room");
    bench.drain();
    expect_tiles(bench, first, tiles);
    bench.require(bench.model().counter(cmp::kRegHoldoffs) == static_cast<uint32_t>(phase + 1),
                  "hold-off events in the model");
  }
  bench.finish();
}

// An APID change between two packets of one channel
CMP_TEST(apid_change, 200000) {
  start(bench);
  bench.set_sink([](uint64_t) { return false; });
  std::mt19937_64& rng = bench.rng();
  for (int i = 0; i < 3; ++i) bench.send(with_desc(cmp::noise_tile(rng, 4), 2, i));
  bench.wait_until([&] { return bench.output_presented(); }, 2000, "the first packet");
  bench.run(50);
  const uint32_t status = bench.read(cmp::kRegStatus);
  bench.require((status & 2) == 0, "STATUS.IDLE set with packets held at the output");
  bench.write(cmp::kRegApid0 + 8, 0x155);
  bench.set_sink(nullptr);
  bench.drain();
  const auto& got = bench.received();
  bench.require(got.size() == 3, "three packets");
  bench.require((got[0].words[0] >> 16) == (0x0800u | 0x7E2u), "first packet keeps the old APID");
  bench.require((got[1].words[0] >> 16) == (0x0800u | 0x155u), "second packet has the new APID");
  bench.finish();
}

// The sequence count of one channel wraps from 16,383 to 0
CMP_TEST(sequence_wrap, 2600000) {
  start(bench);
  const int count = cmp::kSeqModulo + 3;
  for (int i = 0; i < count; ++i) {
    bench.send(with_desc(cmp::flat_tile(static_cast<uint16_t>(i & 0xFFF)), 1, i));
    if (i % 64 == 63) bench.wait_until([&] { return bench.input_idle(); }, 100000, "the driver");
  }
  bench.drain();
  bench.require(bench.received().size() == static_cast<size_t>(count), "every packet");
  const auto& last = bench.received().back();
  bench.require((last.words[0] & 0x3FFF) == 2, "last sequence count after the wrap");
  bench.finish();
}

}  // namespace cmpdv
