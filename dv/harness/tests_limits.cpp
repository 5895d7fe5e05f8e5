// Top-level tests of the isolation target and the requirements' corner cases
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "tests.h"
#include "tmr_access.h"

namespace harness {

void clear_partition(Bench& bench, int ch);

namespace {

constexpr uint32_t kCtrl = 0x00;
constexpr uint32_t kStatus = 0x04;
constexpr uint32_t kPartition = 0x0C;
constexpr uint32_t kFrames = 0x90;
constexpr uint32_t kLatency = 0xA8;
constexpr uint32_t kAging = 0xAC;
constexpr uint32_t kSwapBit = 8;

std::string str(uint64_t v) { return std::to_string(v); }

void wait_pixels(Bench& bench, int ch) {
  bench.wait_until([&] { return bench.pixels_idle(ch); }, 4000000, "channel " + str(ch) + " pixels");
  bench.run(8);
}

// Wait until telemetry has handled every record the model expects
void wait_records(Bench& bench, int ch) {
  bench.wait_until(
      [&] { return (bench.apb_peek(ch_reg(ch, kFrames)) & 0xFFFF) >= std::min<uint32_t>(bench.model().records(ch), 0xFFFF); },
      400000, "channel " + str(ch) + " records");
}

// Program a channel like setup_channel, but leave ENABLE as asked
void configure(Bench& bench, int ch, const ChannelSetup& s, bool enable) {
  bench.write_ok(ch_reg(ch, 0x08), static_cast<uint32_t>(s.width | (s.height << 16)));
  if (s.part_base >= 0) bench.write_ok(ch_reg(ch, kPartition), static_cast<uint32_t>(s.part_base | (s.part_size << 8)));
  bench.write_ok(ch_reg(ch, 0x18), static_cast<uint32_t>(s.bands | (s.k << 8)));
  bench.write_ok(ch_reg(ch, 0x20), static_cast<uint32_t>(s.lthresh | (s.satlim << 16)));
  bench.write_ok(ch_reg(ch, 0x24), static_cast<uint32_t>(s.novelty));
  bench.write_ok(ch_reg(ch, 0x28), static_cast<uint32_t>(s.trig_on | (s.trig_off << 16)));
  bench.write_ok(ch_reg(ch, 0x2C), s.token_rate);
  bench.write_ok(ch_reg(ch, 0x30), s.token_depth);
  bench.write_ok(ch_reg(ch, 0x38), s.watchdog);
  bench.write_ok(ch_reg(ch, kCtrl), ctrl_value(s, enable));
}

// Continuous host upload into a list of word ranges, one 32-beat burst at a time
struct Uploader {
  std::vector<std::pair<int, int>> ranges;  // first word, words
  uint64_t words = 0;
  int next = 0;
  void step(Bench& bench) {
    if (ranges.empty() || !bench.axi_idle()) return;
    const auto& r = ranges[next % ranges.size()];
    const int offset = static_cast<int>((static_cast<uint64_t>(next / ranges.size()) * 32) % r.second);
    bench.axi_queue_write(upload(bench, r.first + offset, 32));
    words += 32;
    ++next;
  }
};

std::vector<mlg::BandHash> frame_hashes(const Image& img, const mlg::EncoderWeights& weights, uint32_t hash_seed,
                                        int bands, int size_code) {
  std::vector<mlg::BandHash> hashes;
  for (int ty = 0; ty < img.h / 16; ++ty)
    for (int tx = 0; tx < img.w / 16; ++tx) {
      mlg::TilePixels tile{};
      for (int r = 0; r < 16; ++r)
        for (int x = 0; x < 16; ++x) {
          tile.value[r][x] = img.at(16 * tx + x, 16 * ty + r);
          tile.sat[r][x] = tile.value[r][x] >= 0xFFF;
        }
      const mlg::TileFeatures f = mlg::encode_tile(tile, weights);
      hashes.push_back(mlg::hash_tile(f.sig, f.bright, hash_seed, bands, size_code));
    }
  return hashes;
}

// Noise tiles at random brightness, so that the brightness code varies too
Image patchwork_image(std::mt19937_64& rng, int w, int h) {
  Image img = random_image(rng, w, h);
  for (int ty = 0; ty < h / 16; ++ty)
    for (int tx = 0; tx < w / 16; ++tx) {
      const uint16_t base = static_cast<uint16_t>((rng() % 14) * 256);
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) {
          uint16_t& p = img.pix[static_cast<size_t>(16 * ty + y) * w + 16 * tx + x];
          p = static_cast<uint16_t>(base + (p & 0x1FF));
        }
    }
  return img;
}

// Conv1 thresholds at about one standard deviation of each reset kernel's
// response to the noise of patchwork_image (block sums of four pixels over
// 512 levels vary by 296). With the reset thresholds of zero the pooled map
// of any noise tile is nearly all ones, and such tiles share most band keys.
void noise_thresholds(Bench& bench, int ch) {
  for (int f = 0; f < mlg::kConv1Filters; ++f) {
    int weight_sum = 0;
    for (int k = 0; k < 9; ++k) weight_sum += ((mlg::kResetKernels[f] >> k) & 1) ? 1 : -1;
    double squares = 0;
    for (int k = 0; k < 9; ++k) {
      const int centred = 9 * (((mlg::kResetKernels[f] >> k) & 1) ? 1 : -1) - weight_sum;
      squares += centred * centred;
    }
    const int32_t threshold = static_cast<int32_t>(0.9 * 296 * std::sqrt(squares));
    bench.write_ok(enc_reg(ch, 0x20 + 4 * f), static_cast<uint32_t>(threshold));
  }
}

int count_novel(const std::vector<mlg::TileTrace>& trace, uint32_t frame_no, int at_least) {
  int n = 0;
  for (const auto& t : trace)
    if (t.frame_no == frame_no && t.score >= at_least) ++n;
  return n;
}

}  // namespace

// ---------------------------------------------------------------------------
// Isolation

// Channel 0 floods (random frames, every tile novel and inserted, telemetry
// far over its rate) while the scrubber runs at its reset rate and the host
// uploads without pause. Channels 1 to 3 are offered far more summaries than
// their token rates allow; their delivered packets over a long window must be
// within 5% of the rate, and their latency within 64 cycles.
HARNESS_TEST(isolation_rate, 1300000) {
  bench.require(kChannels == 4, "the isolation target is stated for four channels");
  start(bench);
  // Swaps every second frame keep channel 0's filter nearly empty, so its
  // tiles stay novel with all eight bands, and every tile needs RMWs in both
  // halves.
  ChannelSetup flood;
  flood.width = 4;
  flood.height = 4;
  flood.aging = true;
  flood.period = 2;
  flood.token_rate = 0x0100;
  flood.token_depth = 104;
  flood.novelty = 0;
  flood.trig_on = 1;
  noise_thresholds(bench, 0);
  setup_channel(bench, 0, flood);

  // one packet per 1,000, 1,600 and 2,600 cycles
  const uint64_t periods[4] = {0, 1000, 1600, 2600};
  uint32_t rates[4] = {flood.token_rate, 0, 0, 0};
  for (int c = 1; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 1;
    s.height = 1;
    rates[c] = static_cast<uint32_t>((mlg::kPacketBytes * 65536ull + periods[c] / 2) / periods[c]);
    s.token_rate = rates[c];
    s.token_depth = 1024;
    setup_channel(bench, c, s);
  }

  const uint64_t run_cycles = 340000;
  const uint64_t t0 = bench.cycle();
  for (uint64_t f = 0; f < run_cycles / 4096; ++f) send(bench, 0, patchwork_image(bench.rng(), 64, 64));
  std::vector<Image> scenes;
  for (int i = 0; i < 4; ++i) scenes.push_back(scene_image(bench.rng(), 16, 16));
  for (uint64_t f = 0; f < run_cycles / 262; ++f)
    for (int c = 1; c < kChannels; ++c) {
      FrameOptions opt;
      opt.bubble_p = 0.01;
      send(bench, c, scenes[(f + c) % scenes.size()], opt);
    }

  // packets delivered in the window, which starts once the full buckets have drained
  const uint64_t window_start = t0 + 30000;
  const uint64_t window_end = t0 + run_cycles - 10000;
  uint64_t delivered[4] = {};
  bench.on_packet = [&](const mlg::ObservedPacket& p) {
    if (p.last_edge >= window_start && p.last_edge < window_end && p.bytes[11] < kChannels) ++delivered[p.bytes[11]];
  };
  // into the halves that channels 1 to 3 leave unused, because a host write
  // and a channel access to one word may land in either order
  Uploader uploader;
  for (int c = 1; c < kChannels; ++c) {
    const int half = bench.model().partition_words(c) / 2;
    uploader.ranges.emplace_back(bench.model().partition_first_word(c) + half, half);
  }
  bench.on_edge = [&] {
    if (!bench.pixels_idle()) uploader.step(bench);
  };
  bench.wait_until([&] { return bench.pixels_idle(); }, run_cycles + 100000, "frames to stream in");
  bench.on_edge = nullptr;
  bench.require(bench.cycle() > window_end, "stimulus: streams ended before the window");
  finish(bench);
  bench.on_packet = nullptr;

  // channel 0 flooded as intended
  const auto& trace = bench.model().trace(0);
  int novel = 0, inserted = 0;
  for (const auto& t : trace) {
    novel += t.score == 8 ? 1 : 0;
    inserted += t.inserted ? 1 : 0;
  }
  bench.require(!trace.empty() && novel * 100 >= static_cast<int>(trace.size()) * 90 &&
                    inserted == static_cast<int>(trace.size()),
                "stimulus: channel 0 tiles not all novel and inserted (" + str(novel) + " novel, " + str(inserted) +
                    " inserted of " + str(trace.size()) + ")");
  bench.require(bench.model().token_drops(0) > 0, "stimulus: channel 0 telemetry not over its rate");

  const double window = static_cast<double>(window_end - window_start);
  std::string line = "isolation_rate: window=" + str(window_end - window_start) + " cycles";
  bool rate_ok = true;
  uint32_t worst_latency = 0;
  for (int c = 0; c < kChannels; ++c) {
    const double expected = window * rates[c] / (mlg::kPacketBytes * 65536.0);
    const double error = (static_cast<double>(delivered[c]) - expected) / expected;
    const uint32_t latency = bench.apb_peek(ch_reg(c, kLatency)) & 0xFFFF;
    char part[200];
    std::snprintf(part, sizeof part, " ch%d: token_rate=0x%04x expected=%.1f delivered=%llu error=%+.2f%% latency=%u", c,
                  rates[c], expected, static_cast<unsigned long long>(delivered[c]), 100.0 * error, latency);
    line += part;
    if (c == 0) continue;
    worst_latency = std::max(worst_latency, latency);
    if (std::fabs(error) > 0.05 || bench.model().summaries(c).size() < 2 * delivered[c]) rate_ok = false;
    bench.require(latency > 0 && latency <= 64, "channel " + str(c) + " tile-to-score latency " + str(latency));
  }
  std::printf("%s\n", line.c_str());
  std::printf("isolation_rate: channels 1-3 max latency %u cycles (limit 64); channel 0 %d of %zu tiles novel in "
              "all bands, all inserted; upload %llu words\n",
              worst_latency, novel, trace.size(), static_cast<unsigned long long>(uploader.words));
  bench.require(rate_ok, "a channel's delivered telemetry is more than 5% off its token rate, or was not offered "
                         "twice its rate");
  bench.require(uploader.words > 0, "stimulus: no host upload");
}

// The same stimulus on channels 1 to 3 twice, once with channel 0 idle and
// once with channel 0 flooding, malformed, timed out by its watchdog,
// disabled, resized and enabled again. Every packet and counter of channels
// 1 to 3 must be the same in both runs.
HARNESS_TEST(isolation_differential, 900000) {
  bench.require(kChannels >= 2, "needs two channels or more");
  std::mt19937_64 stimulus(0x150A7E);
  std::vector<std::vector<Beat>> others(kChannels);
  for (int c = 1; c < kChannels; ++c) {
    std::vector<Image> scenes;
    for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(stimulus, 32, 32));
    for (int f = 0; f < 64; ++f) {
      FrameOptions opt;
      opt.bubble_p = 0.03;
      opt.gap_before = static_cast<uint32_t>(stimulus() % 40);
      const bool fresh = stimulus() % 5 == 0;
      const auto beats = frame_beats(fresh ? random_image(stimulus, 32, 32) : scenes[f % 3], opt, stimulus);
      others[c].insert(others[c].end(), beats.begin(), beats.end());
    }
  }
  ChannelSetup flood;
  flood.width = 4;
  flood.height = 4;
  flood.token_rate = 0x0800;
  flood.token_depth = 208;
  flood.watchdog = 3000;
  std::vector<ChannelSetup> setups(kChannels);
  for (int c = 1; c < kChannels; ++c) {
    setups[c].width = 2;
    setups[c].height = 2;
    setups[c].token_rate = 0x1000 + 0x800 * c;
    setups[c].token_depth = 300;
    setups[c].novelty = 5;
    setups[c].trig_on = 2;
    setups[c].trig_off = 1;
  }

  struct Outcome {
    std::vector<std::vector<std::vector<uint8_t>>> packets;
    std::vector<std::vector<uint32_t>> counters;
    uint64_t start = 0;
  };
  auto run = [&](bool flooding) {
    Outcome out;
    out.packets.resize(kChannels);
    out.counters.resize(kChannels);
    start(bench);
    configure(bench, 0, flood, flooding);
    for (int c = 1; c < kChannels; ++c) setup_channel(bench, c, setups[c]);
    out.start = bench.cycle() - bench.reset_release_edge();
    bench.on_packet = [&](const mlg::ObservedPacket& p) {
      if (p.bytes[11] >= 1 && p.bytes[11] < kChannels)
        out.packets[p.bytes[11]].emplace_back(p.bytes.begin(), p.bytes.end());
    };
    for (int c = 1; c < kChannels; ++c) bench.queue(c, others[c]);

    if (flooding) {
      auto& rng = bench.rng();
      // random frames with malformed ones among them, then a stall past the watchdog
      for (int f = 0; f < 6; ++f) {
        FrameOptions opt;
        if (f == 2) {
          opt.defect = Defect::ShortLine;
          opt.defect_x = 9;
          opt.defect_y = 20;
        }
        if (f == 4) {
          opt.defect = Defect::SofInFrame;
          opt.defect_x = 0;
          opt.defect_y = 40;
        }
        send(bench, 0, random_image(rng, 64, 64), opt);
      }
      auto stalled = frame_beats(random_image(rng, 64, 64), FrameOptions(), rng);
      stalled[static_cast<size_t>(24) * 64].gap = 8000;
      bench.queue(0, stalled);
      send(bench, 0, random_image(rng, 64, 64));
      wait_pixels(bench, 0);
      wait_records(bench, 0);
      bench.require(bench.model().summaries(0).size() >= 6, "stimulus: channel 0 made too few records");

      // smaller partition at another base, cleared, enabled again
      disable_channel(bench, 0);
      bench.write_ok(ch_reg(0, kPartition), 2u | (1u << 8));
      clear_partition(bench, 0);
      setup_channel(bench, 0, flood);
      for (int f = 0; f < 5; ++f) send(bench, 0, random_image(rng, 64, 64));
      wait_pixels(bench, 0);
    }
    for (int c = 1; c < kChannels; ++c) wait_pixels(bench, c);
    finish(bench);
    bench.on_packet = nullptr;
    for (int c = 1; c < kChannels; ++c)
      for (uint32_t off = 0x80; off <= 0xA4; off += 4) out.counters[c].push_back(bench.apb_peek(ch_reg(c, off)));
    for (int c = 1; c < kChannels; ++c) out.counters[c].push_back(bench.apb_peek(ch_reg(c, kAging)));
    return out;
  };

  const Outcome quiet = run(false);
  const uint32_t quiet_records = bench.model().records(1);
  const Outcome loud = run(true);
  bench.require(bench.model().summaries(0).size() >= 10, "stimulus: channel 0 flood made too few records");
  bench.require(bench.apb_peek(ch_reg(0, 0x8C)) >> 16 >= 1, "stimulus: channel 0 watchdog did not fire");
  bench.require(quiet.start == loud.start, "stimulus: channels 1 to 3 did not start at the same cycle in both runs");
  bench.require(quiet_records >= 60, "stimulus: channel 1 made only " + str(quiet_records) + " records");

  size_t compared = 0;
  for (int c = 1; c < kChannels; ++c) {
    const auto& a = quiet.packets[c];
    const auto& b = loud.packets[c];
    bench.require(a.size() == b.size(), "channel " + str(c) + " sent " + str(a.size()) + " packets with channel 0 idle and " +
                                            str(b.size()) + " with channel 0 flooding");
    for (size_t i = 0; i < a.size(); ++i)
      for (size_t j = 0; j < a[i].size(); ++j)
        if (a[i][j] != b[i][j])
          bench.fail("channel " + str(c) + " packet " + str(i) + " byte " + str(j) + " differs between the runs");
    for (size_t k = 0; k < quiet.counters[c].size(); ++k)
      bench.require(quiet.counters[c][k] == loud.counters[c][k],
                    "channel " + str(c) + " counter " + str(k) + " differs between the runs");
    compared += a.size();
  }
  bench.note("compared " + str(compared) + " packets of channels 1 to " + str(kChannels - 1));
}

// ---------------------------------------------------------------------------
// An upset in a word during an insert's read-modify-write

// A first run finds the edge at which the insert's write-back lands in the
// SRAM. Each later run repeats the same stimulus after a core reset and flips
// bits a fixed distance before or after that edge: between the lookup and the
// RMW's read, between the read and the write-back, or after the write-back.
HARNESS_TEST(rmw_upset, 900000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  using Point = mlg::Model::RmwPoint;
  struct Case {
    Point point;
    std::vector<int> bits;
    const char* name;
  };
  const std::vector<Case> cases = {
      {Point::BeforeRead, {13}, "single data bit before the read"},
      {Point::BeforeRead, {69}, "single check bit before the read"},
      {Point::BeforeRead, {5, 44}, "double before the read"},
      {Point::BeforeWrite, {30}, "single between read and write"},
      {Point::BeforeWrite, {2, 66}, "double between read and write"},
      {Point::AfterWrite, {51}, "single after the write"},
      {Point::AfterWrite, {7, 60}, "double after the write"},
  };

  std::mt19937_64 stimulus(0xB10C);
  std::vector<Image> known;
  for (int i = 0; i < 3; ++i) known.push_back(scene_image(stimulus, 64, 64));
  const Image fresh = random_image(stimulus, 64, 64);
  ChannelSetup s;

  // the lookups of 'fresh' all miss; pick a late tile whose band word no other tile uses
  int word = -1;
  int scored_by = 0;
  uint64_t prior = 0;
  int64_t write_offset = -1;

  for (size_t round = 0; round <= cases.size(); ++round) {
    const Case* k = round == 0 ? nullptr : &cases[round - 1];
    start(bench);
    bench.write_ok(0x018, 32);  // scrub walk off, so only the channel reads the word
    setup_channel(bench, 0, s);
    for (const Image& img : known) send(bench, 0, img);
    wait_pixels(bench, 0);
    bench.drain();

    if (word < 0) {
      const mlg::Model& m = bench.model();
      const int size_code = 3;
      bench.require(m.partition_words(0) == 8192, "stimulus: reset partition is not 8192 words");
      const auto hashes = frame_hashes(fresh, bench.model().encoder_weights(0), 0x4A5B0000u, 8, size_code);
      for (int t = 15; t >= 4 && word < 0; --t)
        for (int b = 0; b < 8 && word < 0; ++b) {
          bool unique = true;
          for (int o = 0; o < 16; ++o)
            if (o != t && hashes[o].idx[b] == hashes[t].idx[b]) unique = false;
          const int w = (m.partition_first_word(0) / 8 + static_cast<int>(hashes[t].idx[b])) * 8 + b;
          uint64_t bits = 0;
          for (int j = 0; j < 4; ++j) bits |= 1ull << hashes[t].pos[b][j];
          if (unique && (m.memory().read(w).data & bits) != bits && m.memory().data(w) != 0) {
            word = w;
            scored_by = static_cast<int>(m.trace(0).size()) + 4 * (t / 4 + 1);
          }
        }
      bench.require(word >= 0, "stimulus: no insert word of its own with earlier content");
    }
    prior = bench.model().memory().data(word);
    const Codeword before = bench.sram().read(word % 8, word / 8);
    bench.require(before.data == prior, "stimulus: SRAM word differs from the model before the insert");

    const uint64_t t0 = bench.cycle();
    int64_t changed = -1;
    uint64_t flip_at = 0;
    if (k && write_offset >= 0) {
      if (k->point == Point::BeforeRead) flip_at = t0 + write_offset - 7;
      if (k->point == Point::BeforeWrite) flip_at = t0 + write_offset - 3;
      if (k->point == Point::AfterWrite) flip_at = t0 + write_offset + 1;
    }
    bool flipped = false;
    Codeword baseline = before;
    bench.on_edge = [&] {
      const Codeword now = bench.sram().read(word % 8, word / 8);
      if (changed < 0 && (now.data != baseline.data || now.check != baseline.check))
        changed = static_cast<int64_t>(bench.cycle() - t0);
      if (k && !flipped && bench.cycle() == flip_at) {
        bench.require(bench.model().trace(0).size() >= static_cast<size_t>(scored_by),
                      "stimulus: the model has not scored the tile yet");
        for (int b : k->bits) bench.sram().flip(word % 8, word / 8, b);
        bench.model().insert_upset(0, word, prior, k->bits, k->point);
        baseline = bench.sram().read(word % 8, word / 8);
        flipped = true;
      }
    };
    send(bench, 0, fresh);
    wait_pixels(bench, 0);
    bench.drain();
    bench.on_edge = nullptr;

    if (!k) {
      bench.require(changed > 0, "the insert never wrote word " + str(word));
      write_offset = changed;
      bench.note("insert write-back of word " + str(word) + " lands " + str(write_offset) + " cycles after the frame");
      continue;
    }
    bench.require(flipped, std::string("flip not placed: ") + k->name);
    const bool lost = k->point == Point::BeforeRead && k->bits.size() == 2;
    if (k->point == Point::AfterWrite) {
      bench.require(changed == write_offset, std::string(k->name) + ": write-back moved to offset " + str(changed));
    } else if (lost) {
      bench.require(changed < 0, std::string(k->name) + ": an uncorrectable RMW wrote the word");
    } else {
      bench.require(changed == write_offset, std::string(k->name) + ": write-back moved to offset " + str(changed));
    }
    finish(bench);

    // a later lookup meets what the RMW left behind
    ChannelSetup watch = s;
    watch.learn = false;
    bench.write_ok(ch_reg(0, kCtrl), ctrl_value(watch, true));
    send(bench, 0, fresh);
    finish(bench);
    const uint32_t ecc_insert = bench.apb_peek(ch_reg(0, 0xA4));
    bench.note(std::string(k->name) + ": ECC_INSERT " + str(ecc_insert & 0xFFFF) + "/" + str(ecc_insert >> 16) +
               ", ECC_LOOKUP " + str(bench.apb_peek(ch_reg(0, 0xA0)) & 0xFFFF) + "/" +
               str(bench.apb_peek(ch_reg(0, 0xA0)) >> 16));
  }
}

// ---------------------------------------------------------------------------
// Partition hand-over while the other channels run

// Channel 1 is disabled while the clear after its swap still runs. Channel 2
// is moved onto the released range and grows, channel 1 shrinks onto channel
// 2's old range, and channels 0 and 3 stream throughout. Host data written
// into a range that nobody owns must survive.
HARNESS_TEST(handover, 1200000) {
  bench.require(kChannels == 4 && kTotalWords == 32768, "written for the default build");
  start(bench);
  ChannelSetup base;
  base.token_rate = 0x4000;
  ChannelSetup s0 = base, s1 = base, s2 = base, s3 = base;
  s0.part_base = 0;
  s0.part_size = 3;
  s2.part_base = 8;
  s2.part_size = 2;
  s3.part_base = 12;
  s3.part_size = 2;
  s1.part_base = 16;
  s1.part_size = 4;
  s1.width = 1;
  s1.height = 1;
  s1.aging = true;
  setup_channel(bench, 0, s0);
  setup_channel(bench, 2, s2);
  setup_channel(bench, 3, s3);
  setup_channel(bench, 1, s1);

  auto& rng = bench.rng();
  std::vector<Image> scenes;
  for (int i = 0; i < 4; ++i) scenes.push_back(scene_image(rng, 64, 64));
  for (int f = 0; f < 30; ++f)
    for (int c : {0, 3}) send(bench, c, (f % 5 == 4) ? random_image(rng, 64, 64) : scenes[(f + c) % 4]);
  for (int f = 0; f < 3; ++f) send(bench, 2, scenes[f]);
  for (int f = 0; f < 8; ++f) send(bench, 1, f % 2 ? random_image(rng, 16, 16) : scene_image(rng, 16, 16));

  // channel 2 stops first
  wait_pixels(bench, 2);
  wait_records(bench, 2);
  disable_channel(bench, 2);

  // channel 1 swaps, so its old active half is being cleared when it is disabled
  wait_pixels(bench, 1);
  bench.write_ok(ch_reg(1, kCtrl), ctrl_value(s1, true) | kSwapBit);
  send(bench, 1, scene_image(rng, 16, 16));
  wait_pixels(bench, 1);
  bench.wait_until([&] { return (bench.apb_peek(ch_reg(1, kAging)) & 0xFFFF) == 1; }, 20000, "channel 1 swap");
  wait_records(bench, 1);
  bench.write_ok(ch_reg(1, kCtrl), ctrl_value(s1, false));
  const uint32_t status_at_disable = bench.apb_peek(ch_reg(1, kStatus));
  bench.require((status_at_disable & 0x22) == 0x22, "stimulus: channel 1 clear not running at the disable (STATUS " +
                                                        str(status_at_disable) + ")");

  // while it clears: no enable, no partition change, no other channel on its range
  bench.write_refused(ch_reg(1, kCtrl), ctrl_value(s1, true));
  bench.write_refused(ch_reg(1, kPartition), 8u | (2u << 8));
  bench.write_ok(ch_reg(2, kPartition), 16u | (3u << 8));
  bench.write_refused(ch_reg(2, kCtrl), ctrl_value(s2, true));
  bench.require((bench.apb_peek(ch_reg(1, kStatus)) & 0x20) != 0,
                "stimulus: channel 1 clear ended before the refused accesses");
  bench.wait_until(
      [&] { return (bench.apb_peek(ch_reg(1, kStatus)) & 0x22) == 0; }, 200000, "channel 1 clear to land");
  bench.model().channel_idle(1);

  // host data in the half that nobody will own
  const int spare = 24 * 1024;
  for (int w = 0; w < 2048; w += 64) bench.axi_queue_write(upload(bench, spare + w, 64));
  bench.axi_wait_idle(100000);

  // channel 2 takes the released range at twice its old size, cleared first
  clear_partition(bench, 2);
  s2.part_base = 16;
  s2.part_size = 3;
  setup_channel(bench, 2, s2);
  for (int f = 0; f < 4; ++f) send(bench, 2, f == 2 ? random_image(rng, 64, 64) : scenes[f]);

  // channel 1 shrinks onto channel 2's old range; its hold-off ended at the disable
  s1.part_base = 8;
  s1.part_size = 2;
  setup_channel(bench, 1, s1);
  for (int f = 0; f < 10; ++f) send(bench, 1, scene_image(rng, 16, 16));
  finish(bench);
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  bench.readback(spare, 2048);
  finish(bench);
  bench.require(bench.model().records(0) == 30 && bench.model().records(3) == 30, "stimulus: channels 0 and 3 records");
}

// ---------------------------------------------------------------------------
// Filter swaps

// SWAP written at several points against the frame starts: the edges around
// the sample at the first pixel, inside the first tile row, at the end of a
// tile row, at the last pixel and while the last row's tiles are released.
// Each frame pair is built so that the frame at which the swap is taken shows
// in the scores. Then deferred swaps, and swaps across disable and enable.
HARNESS_TEST(swap_points, 1500000) {
  start(bench);
  ChannelSetup s;
  s.width = 2;
  s.height = 2;
  s.aging = true;
  s.part_base = 0;
  s.part_size = 2;  // 4096 words: a hold-off of four 32x32 frames
  s.token_rate = 0xFFFF;
  setup_channel(bench, 0, s);
  auto& rng = bench.rng();

  auto swaps = [&] { return bench.model().apb_expect(ch_reg(0, kAging)).value & 0xFFFF; };
  auto deferred = [&] { return bench.model().apb_expect(ch_reg(0, kAging)).value >> 16; };
  auto write_swap = [&] { bench.write_ok(ch_reg(0, kCtrl), ctrl_value(s, true) | kSwapBit); };
  auto frame_no = [&] { return bench.model().records(0); };

  // learn a little, then one swap to start from
  send(bench, 0, scene_image(rng, 32, 32));
  send(bench, 0, scene_image(rng, 32, 32));
  wait_pixels(bench, 0);
  write_swap();
  send(bench, 0, random_image(rng, 32, 32));
  wait_pixels(bench, 0);
  bench.require(swaps() == 1, "stimulus: first swap not taken");

  const int offsets[] = {-2, -1, 0, 1, 512, 511, 1023, 1100};
  for (int rel : offsets) {
    // two images learned only during the hold-off, so only the active half knows them
    const Image h = texture_image(rng, 32, 32);
    const Image g = texture_image(rng, 32, 32);
    int sent = 0;
    do {
      bench.require(!bench.model().aging_idle(0), "stimulus: hold-off too short to learn both images in it");
      send(bench, 0, sent % 2 ? g : h);
      wait_pixels(bench, 0);
      ++sent;
      bench.require(sent <= 6, "stimulus: hold-off does not end");
    } while (!bench.model().aging_idle(0) || sent < 2);
    // the test frame shows h, its successor g
    const uint32_t swaps_before = swaps();
    const uint32_t frame_k = frame_no();
    bench.clear_pixel_stats();
    const uint32_t gap = 40;
    const uint64_t queued = bench.cycle();
    FrameOptions first;
    first.gap_before = gap;
    send(bench, 0, h, first);
    FrameOptions second;
    second.gap_before = 300;
    send(bench, 0, g, second);
    const uint64_t sof = queued + gap + 2;
    const uint64_t land = static_cast<uint64_t>(static_cast<int64_t>(sof) + rel);
    bench.wait_until([&] { return bench.cycle() + 2 >= land; }, 4000, "swap write time");
    bench.require(bench.cycle() + 2 == land, "could not place the swap write");
    write_swap();
    wait_pixels(bench, 0);
    bench.require(bench.first_accept(0) == sof, "stimulus: frame start accepted at " + str(bench.first_accept(0)) +
                                                    ", planned " + str(sof));
    bench.drain();
    const auto& trace = bench.model().trace(0);
    const int novel_k = count_novel(trace, frame_k, 6);
    const int novel_next = count_novel(trace, frame_k + 1, 6);
    const bool early = rel < 0;
    bench.require(swaps() == swaps_before + 1, "stimulus: model took no swap for offset " + std::to_string(rel));
    bench.require(early ? novel_k >= 3 : (novel_k == 0 && novel_next >= 3),
                  "stimulus: offset " + std::to_string(rel) + " does not show the swap frame (" + str(novel_k) + ", " +
                      str(novel_next) + " novel tiles)");
    bench.note("swap written " + std::to_string(rel) + " cycles from the frame start: taken at frame " +
               str(early ? frame_k : frame_k + 1));
    bench.check_registers();
  }

  // requests sampled by the three frames after a swap join one deferral
  while (!bench.model().aging_idle(0)) {
    send(bench, 0, random_image(rng, 32, 32));
    wait_pixels(bench, 0);
  }
  const uint32_t swaps_before = swaps();
  const uint32_t deferred_before = deferred();
  write_swap();
  for (int f = 0; f < 4; ++f) {
    send(bench, 0, random_image(rng, 32, 32));
    wait_pixels(bench, 0);
    if (f < 3) write_swap();
  }
  send(bench, 0, random_image(rng, 32, 32));
  finish(bench);
  bench.require(swaps() == swaps_before + 2 && deferred() == deferred_before + 1,
                "stimulus: model shows " + str(swaps() - swaps_before) + " swaps and " +
                    str(deferred() - deferred_before) + " deferrals");

  // a disable ends the hold-off; the next frame has shadow inserts
  while (!bench.model().aging_idle(0)) {
    send(bench, 0, random_image(rng, 32, 32));
    wait_pixels(bench, 0);
  }
  write_swap();
  send(bench, 0, random_image(rng, 32, 32));
  finish(bench);
  disable_channel(bench, 0);
  setup_channel(bench, 0, s);
  send(bench, 0, random_image(rng, 32, 32));
  finish(bench);
  bench.require(bench.model().trace(0).back().shadow_on, "stimulus: no shadow inserts after the enable");

  // a deferred swap waits across disable and enable
  write_swap();
  send(bench, 0, random_image(rng, 32, 32));
  wait_pixels(bench, 0);
  write_swap();
  send(bench, 0, random_image(rng, 32, 32));
  wait_pixels(bench, 0);
  const uint32_t deferred_mid = deferred();
  bench.require(deferred_mid == deferred_before + 2, "stimulus: swap not deferred before the disable");
  finish(bench);
  disable_channel(bench, 0);
  setup_channel(bench, 0, s);
  const uint32_t swaps_mid = swaps();
  send(bench, 0, random_image(rng, 32, 32));
  finish(bench);
  bench.require(swaps() == swaps_mid + 1, "stimulus: deferred swap not taken after the enable");

  // a request that no frame sampled stays pending while disabled
  while (!bench.model().aging_idle(0)) {
    send(bench, 0, random_image(rng, 32, 32));
    wait_pixels(bench, 0);
  }
  finish(bench);
  disable_channel(bench, 0);
  bench.write_ok(ch_reg(0, kCtrl), ctrl_value(s, false) | kSwapBit);
  bench.apb_read(ch_reg(0, kCtrl));
  setup_channel(bench, 0, s);
  const uint32_t swaps_late = swaps();
  send(bench, 0, random_image(rng, 32, 32));
  send(bench, 0, random_image(rng, 32, 32));
  finish(bench);
  bench.require(swaps() == swaps_late + 1, "stimulus: pending request not taken after the enable");
  readback_touched(bench, 0);
  finish(bench);
}

// ---------------------------------------------------------------------------
// Telemetry held off

// The downlink is held off for several frames of every channel, first with
// the smallest frames (a summary every 256 cycles per channel, the worst case
// for the encoder's marker queue and the decision queue) while the host
// uploads and the scrubber walks at its fastest, then with the widest frames.
// Packets are dropped whole and counted, and delivery resumes in step.
HARNESS_TEST(telemetry_holdoff, 700000) {
  start(bench);
  bench.write_ok(0x018, 8 | (1 << 16));
  auto& rng = bench.rng();
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 1;
    s.height = 1;
    s.token_rate = 0xFFFF;
    s.token_depth = 0xFFFF;
    s.novelty = 2;
    s.trig_on = 1;
    setup_channel(bench, c, s);
  }
  Uploader uploader;
  for (int c = 0; c < kChannels; ++c) {
    const int half = bench.model().partition_words(c) / 2;
    uploader.ranges.emplace_back(bench.model().partition_first_word(c) + half, half);
  }
  bench.on_edge = [&] { uploader.step(bench); };

  const uint64_t t0 = bench.cycle();
  bench.set_sink([t0, &bench](uint64_t edge) {
    const uint64_t t = edge - t0;
    if (t < 3000) return false;
    if (t < 4000) return true;
    if (t < 9000) return false;
    if (t < 12000) return (bench.rng()() % 10) < 3;
    return true;
  });
  for (int f = 0; f < 60; ++f)
    for (int c = 0; c < kChannels; ++c)
      send(bench, c, (f % 3) ? scene_image(rng, 16, 16) : random_image(rng, 16, 16));
  bench.wait_until([&] { return bench.pixels_idle(); }, 200000, "frames to stream in");
  bench.on_edge = nullptr;
  finish(bench);
  uint32_t small_drops = 0;
  for (int c = 0; c < kChannels; ++c) {
    bench.require(bench.model().bp_drops(c) >= 4, "stimulus: channel " + str(c) + " lost too few packets");
    bench.require(bench.model().records(c) == 60, "stimulus: channel " + str(c) + " records");
    small_drops += bench.model().bp_drops(c);
  }

  // widest frames: one tile row of 64 tiles, 16,384 cycles each
  for (int c = 0; c < kChannels; ++c) {
    disable_channel(bench, c);
    ChannelSetup s;
    s.width = 64;
    s.height = 1;
    s.token_rate = 0xFFFF;
    s.token_depth = 0xFFFF;
    setup_channel(bench, c, s);
  }
  const uint64_t t1 = bench.cycle();
  bench.set_sink([t1](uint64_t edge) { return edge - t1 > 3 * 16384 + 2000; });
  for (int f = 0; f < 5; ++f)
    for (int c = 0; c < kChannels; ++c) send(bench, c, scene_image(rng, 1024, 16));
  finish(bench);
  uint32_t wide_drops = 0;
  for (int c = 0; c < kChannels; ++c) {
    wide_drops += bench.model().bp_drops(c);
    bench.require(bench.model().packets_seen(c) >= 1, "stimulus: channel " + str(c) + " sent nothing after the hold-off");
  }
  wide_drops -= small_drops;
  bench.require(wide_drops >= static_cast<uint32_t>(kChannels), "stimulus: too few drops with the widest frames");
  bench.note("backpressure drops: " + str(small_drops) + " with 16x16 frames, " + str(wide_drops) +
             " with 1024x16 frames; upload " + str(uploader.words) + " words");
}

// ---------------------------------------------------------------------------
// Aging at full rate on every channel

// Four channels swap in the same frame boundary with learning on at one
// pixel per cycle, first on 64x64 frames (a hold-off of two frames), then on
// 256x256 frames with a swap every second frame. No tile may wait for a
// clear, which would show as a latency far above 64 cycles or an overrun.
HARNESS_TEST(aging_full_rate, 1000000) {
  start(bench);
  auto& rng = bench.rng();
  auto run_phase = [&](int side, int period, int frames) {
    for (int c = 0; c < kChannels; ++c) {
      ChannelSetup s;
      s.width = side / 16;
      s.height = side / 16;
      s.aging = true;
      s.period = period;
      s.token_rate = 0xFFFF;
      s.token_depth = 0xFFFF;
      setup_channel(bench, c, s);
    }
    std::vector<Image> scenes;
    for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(rng, side, side));
    for (int c = 0; c < kChannels; ++c)
      for (int f = 0; f < frames; ++f) {
        FrameOptions opt;
        opt.gap_before = f == 0 ? static_cast<uint32_t>(40 * (kChannels - c)) : 0;
        send(bench, c, (f % 3 == 2) ? random_image(rng, side, side) : scenes[(f + c) % 3], opt);
      }
    finish(bench);
  };
  run_phase(64, 3, 12);
  std::vector<uint32_t> swap_frames;
  for (int c = 0; c < kChannels; ++c) {
    const auto& trace = bench.model().trace(c);
    uint32_t first_swap = 0;
    for (size_t i = 1; i < trace.size() && first_swap == 0; ++i)
      if (trace[i].active_half != trace[i - 1].active_half) first_swap = trace[i].frame_no;
    swap_frames.push_back(first_swap);
    bench.require(first_swap > 0, "stimulus: channel " + str(c) + " never swapped");
  }
  bench.require(std::all_of(swap_frames.begin(), swap_frames.end(), [&](uint32_t f) { return f == swap_frames[0]; }),
                "stimulus: channels did not swap at the same frame");
  uint32_t worst = 0;
  for (int c = 0; c < kChannels; ++c) worst = std::max(worst, bench.apb_peek(ch_reg(c, kLatency)) & 0xFFFF);
  bench.require(worst <= 64, "tile-to-score latency " + str(worst) + " with swaps on short frames");

  for (int c = 0; c < kChannels; ++c) disable_channel(bench, c);
  run_phase(256, 2, 5);
  for (int c = 0; c < kChannels; ++c) {
    worst = std::max(worst, bench.apb_peek(ch_reg(c, kLatency)) & 0xFFFF);
    bench.require((bench.model().apb_expect(ch_reg(c, kAging)).value & 0xFFFF) >= 5,
                  "stimulus: channel " + str(c) + " swapped too rarely");
  }
  std::printf("aging_full_rate: channels=%d swaps_per_channel=%u max_latency=%u stalls=%llu\n", kChannels,
              bench.model().apb_expect(ch_reg(0, kAging)).value & 0xFFFF, worst,
              static_cast<unsigned long long>(bench.stalls()));
  bench.require(worst <= 64, "tile-to-score latency " + str(worst) + " with swaps on 256x256 frames");
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  finish(bench);
}

// ---------------------------------------------------------------------------
// Upsets in learning control's state registers

HARNESS_TEST(learn_tmr_upset, 900000) {
  start(bench);
  TmrAccess tmr;
  std::vector<int> regs;
  for (int r = 0; r < tmr.registers(); ++r)
    if (tmr.name(r).find(".u_learn.") != std::string::npos) regs.push_back(r);
  std::string names;
  for (int r : regs) names += " " + tmr.name(r);
  bench.require(static_cast<int>(regs.size()) >= kChannels,
                "found " + str(regs.size()) + " TMR registers in learning control:" + names);
  bench.write_ok(0x024, 1u << 4);
  ChannelSetup s;
  s.width = 2;
  s.height = 2;
  s.aging = true;
  s.period = 2;
  s.part_size = 0;
  for (int c = 0; c < kChannels; ++c) {
    s.part_base = c;
    setup_channel(bench, c, s);
  }
  auto& rng = bench.rng();
  int flips = 0;
  for (int round = 0; round < 6; ++round) {
    for (int c = 0; c < kChannels; ++c)
      for (int f = 0; f < 3; ++f) send(bench, c, (f + round) % 2 ? random_image(rng, 32, 32) : scene_image(rng, 32, 32));
    while (!bench.pixels_idle()) {
      const int reg = regs[rng() % regs.size()];
      tmr.flip(reg, static_cast<int>(rng() % 3), static_cast<int>(rng() % tmr.width(reg)));
      bench.model().tmr_fix();
      ++flips;
      bench.run(5 + rng() % 300);
    }
    finish(bench);
  }
  uint32_t swaps = 0;
  for (int c = 0; c < kChannels; ++c) swaps += bench.model().apb_expect(ch_reg(c, kAging)).value & 0xFFFF;
  bench.require(swaps >= static_cast<uint32_t>(4 * kChannels), "stimulus: too few swaps");
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  finish(bench);
  bench.note(str(flips) + " upsets in" + names);
}

// ---------------------------------------------------------------------------
// Sequence count wrap

// More than 16,384 packets of one channel, on the smallest frames
HARNESS_TEST(sequence_wrap, 4600000) {
  start(bench);
  bench.hold_wrapper_clock(true);
  ChannelSetup s;
  s.width = 1;
  s.height = 1;
  s.token_rate = 0xFFFF;
  s.token_depth = 0xFFFF;
  setup_channel(bench, 0, s);
  uint64_t seen = 0;
  bench.on_packet = [&](const mlg::ObservedPacket& p) {
    if (p.bytes[11] != 0) return;
    const uint32_t seq = ((p.bytes[2] & 0x3Fu) << 8) | p.bytes[3];
    if (seq != seen % 16384) bench.fail("packet " + str(seen) + " carries sequence count " + str(seq));
    ++seen;
  };
  std::vector<Image> scenes;
  for (int i = 0; i < 8; ++i) scenes.push_back(scene_image(bench.rng(), 16, 16));
  const int frames = 16384 + 40;
  for (int f = 0; f < frames; f += 512) {
    for (int i = f; i < std::min(frames, f + 512); ++i) send(bench, 0, scenes[i % 8]);
    bench.wait_until([&] { return bench.pixels_idle(0); }, 512 * 300, "frames to stream in");
  }
  finish(bench);
  bench.on_packet = nullptr;
  bench.require(seen == static_cast<uint64_t>(frames), "saw " + str(seen) + " packets of " + str(frames));
}

// ---------------------------------------------------------------------------
// Frames in flight

namespace {

// Two tiles of one tile row: tile 0 from a pool of 16 noise tiles, so that
// later frames repeat earlier tiles, and tile 1 fresh noise
Image numbered_frame(std::mt19937_64& rng, const std::vector<Image>& pool, int id) {
  Image img;
  img.w = 32;
  img.h = 16;
  img.pix.resize(32 * 16);
  const int high = (id >> 4) & 15;
  for (int y = 0; y < 16; ++y)
    for (int x = 0; x < 16; ++x) {
      img.pix[y * 32 + x] = pool[id & 15].at(x, y);
      img.pix[y * 32 + 16 + x] = static_cast<uint16_t>(256 * high + 64 + rng() % 128);
    }
  return img;
}

}  // namespace

// Ingest drops a frame when four of its channel are in flight, but only a
// long stall of learning control can get there, and a legal slot table rules
// that out. The table that would do it, channel 0 in one slot of sixteen, is
// refused. The test then runs channel 0 as close to the limit as a legal
// table allows: three slots six apart, a partition of 16,384 words and a
// swap at the first of a long run of 32x16 frames at one pixel per cycle, so
// that the clear of the old half must land within the 32-frame hold-off while
// channels 1 to 3 clear their partitions without pause, the host uploads and
// the scrubber runs at its shortest interval. No frame may be dropped or
// overrun, every packet and counter must match the model, and no STATUS read
// may show SHADOW_ON while the clear still runs. The packet times give an
// upper bound on the frames in flight at each record, which the test reports.
HARNESS_TEST(frames_in_flight, 400000) {
  bench.require(kChannels == 4, "the other channels' clears are needed to slow channel 0's clear");
  constexpr int kFrameCount = 60;
  constexpr int kPartitionCode = 4;
  const uint64_t starved = 0x5413213213213210ull;  // channel 0 in slot 0 only
  const uint64_t lean = 0x2312031250132410ull;     // channel 0 in 0, 6 and 11
  int lean_slots = 0;
  for (int slot = 0; slot < mlg::kSlots; ++slot) lean_slots += ((lean >> (4 * slot)) & 0xF) == 0;
  bench.require(!mlg::slot_table_legal(starved, kChannels) && mlg::slot_table_legal(lean, kChannels) &&
                    mlg::slot_table_gap(lean, 0) == 6 && lean_slots == 3,
                "stimulus: slot tables");

  std::mt19937_64& rng = bench.rng();
  std::vector<Image> pool;
  for (int i = 0; i < 16; ++i) {
    Image tile = flat_image(16, 16, 0);
    for (auto& p : tile.pix) p = static_cast<uint16_t>(256 * i + 64 + rng() % 128);
    pool.push_back(tile);
  }
  std::vector<Image> frames;
  for (int i = 0; i < kFrameCount; ++i) frames.push_back(numbered_frame(rng, pool, i));

  start(bench);
  mlg::Model& model = bench.model();
  std::map<uint32_t, uint64_t> packet_start;
  bench.on_packet = [&packet_start](const mlg::ObservedPacket& p) {
    if (p.bytes[11] != 0) return;
    packet_start[(static_cast<uint32_t>(p.bytes[6]) << 24) | (p.bytes[7] << 16) | (p.bytes[8] << 8) | p.bytes[9]] =
        p.first_edge;
  };

  bench.write_ok(0x010, static_cast<uint32_t>(starved));
  bench.write_refused(0x014, static_cast<uint32_t>(starved >> 32));
  bench.write_ok(0x010, static_cast<uint32_t>(lean));
  bench.write_ok(0x014, static_cast<uint32_t>(lean >> 32));
  bench.write_ok(0x018, 8 | (1 << 16));
  const int other_base[] = {0, 16, 24, 28};
  const int other_size[] = {0, 3, 2, 0};
  for (int c = 1; c < kChannels; ++c)
    bench.write_ok(ch_reg(c, kPartition), static_cast<uint32_t>(other_base[c] | (other_size[c] << 8)));
  auto restart_clears = [&] {
    for (int c = 1; c < kChannels; ++c) {
      if ((bench.apb_peek(ch_reg(c, kStatus)) & 0x22) != 0) continue;
      model.channel_idle(c);
      bench.write_ok(ch_reg(c, kCtrl), 16);
    }
  };
  restart_clears();
  Uploader uploader;
  uploader.ranges.emplace_back(30 * 1024, 2048);
  bench.on_edge = [&] { uploader.step(bench); };

  ChannelSetup s;
  s.width = 2;
  s.height = 1;
  s.aging = true;
  s.part_base = 0;
  s.part_size = kPartitionCode;
  s.token_rate = 0xFFFF;
  s.token_depth = 0xFFFF;
  setup_channel(bench, 0, s);
  bench.write_ok(ch_reg(0, kCtrl), ctrl_value(s, true) | kSwapBit);
  for (const Image& img : frames) send(bench, 0, img);

  // STATUS of channel 0: CLEARING is bit 5, SHADOW_ON bit 6
  // polls around the end of the clear and the rise of SHADOW_ON
  uint64_t last_clearing = 0, first_idle = 0, before_shadow = 0, first_shadow = 0, previous = 0;
  while (!bench.pixels_idle(0)) {
    restart_clears();
    const uint32_t status = bench.apb_peek(ch_reg(0, kStatus));
    const bool clearing = (status >> 5) & 1;
    const bool shadow = (status >> 6) & 1;
    if (clearing && shadow)
      bench.fail("channel 0 shows SHADOW_ON while its clear still runs (STATUS " + str(status) + ")");
    if (clearing) {
      last_clearing = bench.cycle();
      first_idle = 0;
    } else if (last_clearing != 0 && first_idle == 0) {
      first_idle = bench.cycle();
    }
    if (shadow && first_shadow == 0 && last_clearing != 0) {
      first_shadow = bench.cycle();
      before_shadow = previous;
    }
    previous = bench.cycle();
    bench.run(8);
  }
  bench.on_edge = nullptr;
  finish(bench);
  bench.on_packet = nullptr;
  bench.require(first_idle != 0 && first_shadow != 0, "stimulus: the clear or the end of the hold-off was not seen");

  // A summary is taken no later than the start of its own packet or of any
  // later one, so a record counts as in flight at most until then
  const auto& summaries = model.summaries(0);
  bench.require(summaries.size() == static_cast<size_t>(kFrameCount), "stimulus: channel 0 records");
  std::vector<uint64_t> taken_by(summaries.size(), UINT64_MAX);
  uint64_t bound = UINT64_MAX;
  for (size_t r = summaries.size(); r-- > 0;) {
    const auto found = packet_start.find(static_cast<uint32_t>(r));
    if (found != packet_start.end()) bound = std::min(bound, found->second);
    taken_by[r] = bound;
  }
  size_t most = 0;
  for (size_t j = 0; j < summaries.size(); ++j) {
    size_t in_flight = 0;
    for (size_t r = 0; r < j; ++r) in_flight += taken_by[r] >= summaries[j].end_edge;
    most = std::max(most, in_flight);
  }
  const uint32_t latency = bench.apb_peek(ch_reg(0, kLatency)) & 0xFFFF;
  std::printf("frames_in_flight: starving table refused; with three slots the clear ended %lld to %llu cycles before "
              "SHADOW_ON rose, at most %zu earlier frames in flight at any record, latency %u cycles, %u packets\n",
              static_cast<long long>(before_shadow) - static_cast<long long>(first_idle),
              static_cast<unsigned long long>(first_shadow - last_clearing), most, latency, model.packets_seen(0));
}

}  // namespace harness
