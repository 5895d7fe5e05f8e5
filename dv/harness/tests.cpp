#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "tmr_access.h"

namespace harness {

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

void start(Bench& bench) {
  bench.reset(10);
  bench.wait_init_done();
}

uint32_t ctrl_value(const ChannelSetup& s, bool enable) {
  return (enable ? 1u : 0u) | (s.learn ? 2u : 0u) | (s.aging ? 4u : 0u) | (static_cast<uint32_t>(s.period) << 8);
}

void setup_channel(Bench& bench, int ch, const ChannelSetup& s) {
  bench.write_ok(ch_reg(ch, 0x08), static_cast<uint32_t>(s.width | (s.height << 16)));
  if (s.part_base >= 0) bench.write_ok(ch_reg(ch, 0x0C), static_cast<uint32_t>(s.part_base | (s.part_size << 8)));
  if (s.seeds) {
    bench.write_ok(enc_reg(ch, 0x60), s.weight_seed);
    weight_command(bench, ch, 4);
    bench.write_ok(ch_reg(ch, 0x14), s.hash_seed);
  }
  bench.write_ok(ch_reg(ch, 0x18), static_cast<uint32_t>(s.bands | (s.k << 8)));
  bench.write_ok(ch_reg(ch, 0x1C), static_cast<uint32_t>(s.sat_level | (s.fill << 16)));
  bench.write_ok(ch_reg(ch, 0x20), static_cast<uint32_t>(s.lthresh | (s.satlim << 16)));
  bench.write_ok(ch_reg(ch, 0x24), static_cast<uint32_t>(s.novelty));
  bench.write_ok(ch_reg(ch, 0x28), static_cast<uint32_t>(s.trig_on | (s.trig_off << 16)));
  bench.write_ok(ch_reg(ch, 0x2C), s.token_rate);
  bench.write_ok(ch_reg(ch, 0x30), s.token_depth);
  if (s.apid >= 0) bench.write_ok(ch_reg(ch, 0x34), static_cast<uint32_t>(s.apid));
  bench.write_ok(ch_reg(ch, 0x38), s.watchdog);
  for (int i = 0; i < 16; ++i)
    bench.write_ok(ch_reg(ch, 0x40 + 4 * i), i < static_cast<int>(s.dead.size()) ? s.dead[i] : 0);
  bench.write_ok(ch_reg(ch, 0x00), ctrl_value(s, true));
}

void weight_command(Bench& bench, int ch, uint32_t command) {
  bench.write_ok(enc_reg(ch, 0x7C), command);
  bench.wait_until([&] { return ((bench.apb_peek(ch_reg(ch, 0x04)) >> 8) & 1) == 0; }, 1000,
                   "WEIGHT_BUSY of channel " + std::to_string(ch) + " to fall");
}

void disable_channel(Bench& bench, int ch) {
  const uint32_t ctrl = bench.apb_peek(ch_reg(ch, 0x00));
  bench.write_ok(ch_reg(ch, 0x00), ctrl & ~(1u | 8u | 16u));
  bench.wait_until(
      [&] {
        const uint32_t status = bench.apb_peek(ch_reg(ch, 0x04));
        return ((status >> 1) & 1) == 0 && ((status >> 5) & 1) == 0;
      },
      200000, "channel " + std::to_string(ch) + " to go idle after disable");
  bench.model().channel_idle(ch);
}

void clear_partition(Bench& bench, int ch) {
  const uint32_t ctrl = bench.apb_peek(ch_reg(ch, 0x00));
  bench.write_ok(ch_reg(ch, 0x00), (ctrl & ~(1u | 8u)) | 16u);
  bench.wait_until([&] { return ((bench.apb_peek(ch_reg(ch, 0x04)) >> 5) & 1) == 0; }, 200000,
                   "channel " + std::to_string(ch) + " clear to finish");
  bench.model().channel_idle(ch);
}

void send(Bench& bench, int ch, const Image& img, const FrameOptions& opt) {
  bench.queue(ch, frame_beats(img, opt, bench.rng()));
}

void finish(Bench& bench) {
  bench.drain();
  bench.check_registers();
  bench.check_sram();
  bench.check_weight_sram();
}

void readback_touched(Bench& bench, int ch) {
  std::set<int> words;
  const mlg::Model& m = bench.model();
  const int first = m.partition_first_word(ch);
  const int half = m.partition_words(ch) / 2;
  for (const auto& t : m.trace(ch)) {
    for (int w : t.insert_words) words.insert(w);
    for (int b = 0; b < 8; ++b) {
      const int row = (first + t.active_half * half) / 8 + static_cast<int>(t.hash.idx[b]);
      words.insert(row * 8 + b);
    }
  }
  std::vector<int> sorted(words.begin(), words.end());
  size_t i = 0;
  while (i < sorted.size()) {
    size_t j = i;
    while (j + 1 < sorted.size() && sorted[j + 1] - sorted[i] < 32 && sorted[j + 1] / 512 == sorted[i] / 512) ++j;
    AxiRead r;
    r.id = static_cast<uint32_t>(bench.rng()() & 15);
    r.addr = static_cast<uint32_t>(sorted[i]) * 8;
    r.len = sorted[j] - sorted[i];
    bench.axi_queue_read(r);
    i = j + 1;
  }
  bench.axi_wait_idle(static_cast<uint64_t>(sorted.size()) * 200 + 20000);
}

AxiWrite upload(Bench& bench, int word, int beats) {
  AxiWrite w;
  w.id = static_cast<uint32_t>(bench.rng()() & 15);
  w.addr = static_cast<uint32_t>(word) * 8;
  w.len = beats - 1;
  for (int i = 0; i < beats; ++i) w.data.push_back(bench.rng()());
  w.strb.assign(beats, 0xFF);
  return w;
}

AxiWrite word_write(uint32_t id, int word, uint64_t value) {
  AxiWrite w;
  w.id = id;
  w.addr = static_cast<uint32_t>(word) * 8;
  w.data = {value};
  w.strb = {0xFF};
  return w;
}

namespace {

void wait_pixels(Bench& bench, int ch) {
  bench.wait_until([&] { return bench.pixels_idle(ch); }, 2000000, "channel " + std::to_string(ch) + " pixels");
  bench.run(8);
}

}  // namespace

// ---------------------------------------------------------------------------
// Reset values, register access rules and the first cycle after reset

HARNESS_TEST(reset_values, 200000) {
  bench.assert_reset();
  bench.run(6);
  bench.release_reset();

  // an access on every port in the first cycle after reset
  for (int c = 0; c < kChannels; ++c) send(bench, c, random_image(bench.rng(), 16, 16));
  bench.axi_queue_write(upload(bench, 40, 4));
  AxiRead r;
  r.id = 3;
  r.addr = 8 * 100;
  r.len = 7;
  bench.axi_queue_read(r);
  bench.set_sink([](uint64_t) { return true; });
  bench.apb_read(0x000);
  bench.write_refused(ch_reg(0, 0x00), 1);  // enable before the initial clear
  bench.check_registers();

  bench.wait_init_done();
  bench.axi_wait_idle(20000);
  bench.check_registers();

  // read-only, counters, unaligned and absent blocks ignore writes
  const uint32_t ignored[] = {0x000, 0x004, 0x008, 0x030, 0x034, 0x038, 0x03C, 0x040, 0x0FC,
                              ch_reg(0, 0x80), ch_reg(0, 0x90), ch_reg(0, 0x98), ch_reg(0, 0xA8), ch_reg(0, 0xB0)};
  for (uint32_t a : ignored) bench.write_ok(a, 0xFFFFFFFF);
  bench.write_ok(0x011, 0x12345678);
  bench.write_ok(ch_reg(0, 0x0A), 0x00400040);
  if (kChannels < 4) bench.write_ok(ch_reg(kChannels, 0x08), 0x00020002);
  bench.write_ok(0xF00, 1);
  bench.apb_read(0x011);
  bench.apb_read(ch_reg(0, 0x0A));
  bench.apb_read(0xF08);
  finish(bench);
}

// APB accesses work from the first cycle after reset release
HARNESS_TEST(apb_first_cycle, 100000) {
  bench.set_apb_strict(true);
  for (int round = 0; round < 2; ++round) {
    bench.assert_reset();
    bench.run(5 + round * 3);
    bench.release_reset();
    bench.apb_read(0x000);
    bench.write_ok(0x024, 0x1FF);
    bench.apb_read(0x024);
    bench.apb_read(ch_reg(0, 0x34));
  }
  bench.wait_init_done();
  finish(bench);
}

HARNESS_TEST(registers, 400000) {
  start(bench);
  auto& rng = bench.rng();

  // every RW field takes in-range values
  for (int c = 0; c < kChannels; ++c) {
    for (int round = 0; round < 3; ++round) {
      const int w = round == 0 ? 64 : 1 + static_cast<int>(rng() % 64);
      const int h = round == 1 ? 64 : 1 + static_cast<int>(rng() % 64);
      bench.write_ok(ch_reg(c, 0x08), static_cast<uint32_t>(w | (h << 16)));
      bench.write_ok(enc_reg(c, 0x60), static_cast<uint32_t>(rng()));
      bench.write_ok(ch_reg(c, 0x14), static_cast<uint32_t>(rng()));
      bench.write_ok(ch_reg(c, 0x18), static_cast<uint32_t>((1 + rng() % 8) | ((1 + rng() % 4) << 8)));
      bench.write_ok(ch_reg(c, 0x1C), static_cast<uint32_t>(rng()) & 0x0FFF0FFF);
      bench.write_ok(ch_reg(c, 0x20), static_cast<uint32_t>((rng() % 10) | ((rng() % 257) << 16)));
      bench.write_ok(ch_reg(c, 0x24), static_cast<uint32_t>(rng() % 9));
      bench.write_ok(ch_reg(c, 0x28), static_cast<uint32_t>((rng() % 4097) | ((rng() % 4097) << 16)));
      bench.write_ok(ch_reg(c, 0x2C), static_cast<uint32_t>(rng()));
      bench.write_ok(ch_reg(c, 0x30), static_cast<uint32_t>(104 + rng() % (65536 - 104)));
      bench.write_ok(ch_reg(c, 0x34), static_cast<uint32_t>(rng()));
      bench.write_ok(ch_reg(c, 0x38), static_cast<uint32_t>(rng()));
      for (int i = 0; i < 16; ++i) bench.write_ok(ch_reg(c, 0x40 + 4 * i), static_cast<uint32_t>(rng()));
      uint32_t ctrl = static_cast<uint32_t>(rng() & 0xFF06) | (round == 2 ? 0x200 : 0);
      if (((ctrl >> 8) & 0xFF) == 1) ctrl |= 0x200;
      bench.write_ok(ch_reg(c, 0x00), ctrl);
    }
    bench.write_ok(ch_reg(c, 0x20), 9 | (256 << 16));
    bench.write_ok(ch_reg(c, 0x28), 4096 | (4096 << 16));
    bench.write_ok(ch_reg(c, 0x30), 104);
  }
  bench.write_ok(0x010, static_cast<uint32_t>(rng()));
  bench.apb_write(0x014, static_cast<uint32_t>(rng()));
  bench.write_ok(0x018, 8 | (1 << 16));
  bench.write_ok(0x018, 0xFFFF);
  bench.write_ok(0x024, 0x1FF);
  bench.write_ok(0x02C, 0xFF);
  bench.check_registers();

  // out-of-range values are refused
  const uint32_t c0 = ch_reg(0, 0);
  const uint32_t bad[][2] = {
      {c0 + 0x08, 0x00010000}, {c0 + 0x08, 0x00010041}, {c0 + 0x08, 0x00000001}, {c0 + 0x08, 0x00410001},
      {c0 + 0x18, 0x00000400}, {c0 + 0x18, 0x00000409}, {c0 + 0x18, 0x00000008}, {c0 + 0x18, 0x00000508},
      {c0 + 0x20, 0x0000000A}, {c0 + 0x20, 0x01010000}, {c0 + 0x24, 0x00000009}, {c0 + 0x28, 0x00001001},
      {c0 + 0x28, 0x10010000}, {c0 + 0x30, 0x00000067}, {c0 + 0x30, 0x00000000}, {c0 + 0x0C, 0x00000600},
      {c0 + 0x00, 0x00000100}, {0x018, 0x00010007}, {0x018, 0x00000000}};
  for (const auto& b : bad) bench.write_refused(b[0], b[1]);
  if (kTotalWords < 32768) bench.write_refused(c0 + 0x0C, 0x00000400);
  bench.check_registers();

  // the refused writes set the CONFIG cause, which drives irq_error
  bench.write_ok(0x024, 1u << 6);
  bench.run(2);
  bench.check_irqs();
  bench.write_ok(0x020, 1u << 6);
  bench.run(2);
  bench.check_irqs();
  bench.check_registers();

  // locks while enabled
  ChannelSetup s;
  for (int c = 0; c < kChannels; ++c) bench.write_ok(ch_reg(c, 0x0C), bench.model().apb_expect(ch_reg(c, 0x0C)).value);
  setup_channel(bench, 0, s);
  const uint32_t locked[] = {0x08, 0x0C, 0x14, 0x18, 0x1C, 0x34, 0x40, 0x7C};
  for (uint32_t off : locked) bench.write_refused(c0 + off, off == 0x08 ? 0x00020002 : off == 0x18 ? 0x0101 : 0x3);
  bench.write_ok(c0 + 0x20, 5 | (100 << 16));
  bench.write_ok(c0 + 0x24, 4);
  bench.write_ok(c0 + 0x28, 3 | (2 << 16));
  bench.write_ok(c0 + 0x2C, 0x1234);
  bench.write_ok(c0 + 0x30, 2000);
  bench.write_ok(c0 + 0x38, 5000);
  bench.write_ok(c0 + 0x00, 1 | 4 | (7 << 8));
  bench.write_refused(c0 + 0x00, 1 | 16);  // clear while enabled
  bench.write_refused(c0 + 0x00, 1 | (1 << 8));

  // partition checks on enable
  if (kChannels >= 2) {
    const uint32_t c1 = ch_reg(1, 0);
    const uint32_t saved = bench.model().apb_expect(c1 + 0x0C).value;
    bench.write_ok(c1 + 0x0C, bench.model().apb_expect(c0 + 0x0C).value);
    bench.write_refused(c1, 1);  // overlaps enabled channel 0
    bench.write_ok(c1 + 0x0C, saved);
  }
  auto partition_refusals = [&](int ch) {
    const uint32_t base = ch_reg(ch, 0);
    const uint32_t saved = bench.model().apb_expect(base + 0x0C).value;
    bench.write_ok(base + 0x0C, 0x0101);  // base 1, size 1: misaligned
    bench.write_refused(base, 1);
    if (kTotalWords < 32768) {
      bench.write_ok(base + 0x0C, static_cast<uint32_t>(kTotalWords / 1024));  // past the memory
      bench.write_refused(base, 1);
    }
    bench.write_ok(base + 0x0C, saved);
  };
  if (kChannels >= 2) partition_refusals(kChannels - 1);

  // disabled and idle: unlocked again, clear accepted
  disable_channel(bench, 0);
  for (uint32_t off : locked) bench.write_ok(c0 + off, off == 0x08 ? 0x00020002 : off == 0x18 ? 0x0101 : 0x3);
  bench.write_ok(c0 + 0x0C, bench.model().apb_expect(c0 + 0x0C).value);
  if (kChannels == 1) {
    bench.write_ok(c0 + 0x0C, 0x0300);
    partition_refusals(0);
  }

  // a running clear keeps the channel busy, locked and out of other channels' way
  bench.write_ok(c0, 16);
  bench.apb_read(c0 + 0x04);
  bench.apb_read(0x008);
  bench.write_refused(c0, 1);
  bench.write_refused(c0 + 0x08, 0x00030003);
  bench.write_refused(c0, 16);
  if (kChannels >= 2) {
    const uint32_t c1 = ch_reg(1, 0);
    const uint32_t saved = bench.model().apb_expect(c1 + 0x0C).value;
    bench.write_ok(c1 + 0x0C, bench.model().apb_expect(c0 + 0x0C).value);
    bench.write_refused(c1, 1);
    bench.write_ok(c1 + 0x0C, saved);
  }
  bench.wait_until([&] { return ((bench.apb_peek(c0 + 0x04) >> 5) & 1) == 0; }, 200000, "clear to finish");
  bench.model().channel_idle(0);
  clear_partition(bench, 0);
  bench.write_ok(0x02C, 0xFF);
  bench.write_ok(0x028, 0xFF);
  finish(bench);
}

// ---------------------------------------------------------------------------
// Pixel to packet

HARNESS_TEST(learn_watch, 600000) {
  start(bench);
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const Image a = scene_image(bench.rng(), 64, 64);
  const Image b = scene_image(bench.rng(), 64, 64);
  const Image c = random_image(bench.rng(), 64, 64);
  send(bench, 0, a);
  send(bench, 0, b);
  send(bench, 0, a);
  wait_pixels(bench, 0);
  s.learn = false;
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, a);
  send(bench, 0, b);
  send(bench, 0, c);
  finish(bench);

  // the stimulus did what it is meant to
  const auto& trace = bench.model().trace(0);
  bench.require(trace.size() == 96, "model saw " + std::to_string(trace.size()) + " tiles");
  int known = 0, novel = 0;
  for (int i = 48; i < 64; ++i) known += trace[i].score == 0 ? 1 : 0;
  for (int i = 80; i < 96; ++i) novel += trace[i].score >= 6 ? 1 : 0;
  bench.require(known == 16 && novel >= 8, "stimulus: learned frame not known or random frame not novel");
  bench.require(bench.packets(0) == 6, "expected six packets, saw " + std::to_string(bench.packets(0)));
  readback_touched(bench, 0);
  finish(bench);
}

HARNESS_TEST(four_channels, 1500000) {
  start(bench);
  const int widths[] = {4, 2, 6, 1};
  const int heights[] = {4, 3, 2, 1};
  const int bands[] = {8, 5, 3, 1};
  const int ks[] = {4, 2, 3, 1};
  std::vector<std::vector<Image>> scenes(kChannels);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = widths[c];
    s.height = heights[c];
    s.bands = bands[c];
    s.k = ks[c];
    s.seeds = true;
    s.weight_seed = static_cast<uint32_t>(bench.rng()());
    s.hash_seed = static_cast<uint32_t>(bench.rng()());
    s.lthresh = 3 + c;
    s.novelty = 4;
    s.trig_on = 2;
    s.trig_off = 1;
    s.token_rate = 0x8000;
    setup_channel(bench, c, s);
    for (int i = 0; i < 3; ++i) scenes[c].push_back(scene_image(bench.rng(), 16 * s.width, 16 * s.height));
  }
  bench.set_sink([&bench](uint64_t) { return (bench.rng()() & 3) != 0; });
  for (int f = 0; f < 8; ++f)
    for (int c = 0; c < kChannels; ++c) {
      FrameOptions opt;
      opt.bubble_p = 0.1;
      opt.gap_before = static_cast<uint32_t>(bench.rng()() % 50);
      send(bench, c, scenes[c][bench.rng()() % 3], opt);
    }
  finish(bench);
  for (int c = 0; c < kChannels; ++c) {
    bench.require(bench.model().records(c) == 8, "channel " + std::to_string(c) + " records");
    readback_touched(bench, c);
  }
  finish(bench);
}

HARNESS_TEST(bands_k, 3000000) {
  start(bench);
  const int combos = 32;
  const Image img = scene_image(bench.rng(), 32, 32);
  for (int round = 0; round * kChannels < combos; ++round) {
    for (int c = 0; c < kChannels; ++c) {
      const int combo = round * kChannels + c;
      if (combo >= combos) break;
      if (round > 0) {
        disable_channel(bench, c);
        clear_partition(bench, c);
      }
      ChannelSetup s;
      s.width = 2;
      s.height = 2;
      s.bands = 1 + combo / 4;
      s.k = 1 + combo % 4;
      s.lthresh = 1 + combo % 9;
      s.novelty = s.bands;
      s.trig_on = 1;
      s.trig_off = 2;
      setup_channel(bench, c, s);
      const Image other = random_image(bench.rng(), 32, 32);
      send(bench, c, img);
      send(bench, c, img);
      send(bench, c, other);
      send(bench, c, img);
    }
    bench.drain();
    for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  }
  finish(bench);
}

HARNESS_TEST(frame_sizes, 2500000) {
  start(bench);
  struct Size {
    int w, h, frames;
  };
  const Size sizes[] = {{1, 1, 4}, {16, 16, 2}, {64, 1, 2}, {1, 64, 1}, {64, 2, 1}, {3, 5, 2}};
  bool first = true;
  for (const Size& z : sizes) {
    const int ch = kChannels > 1 ? (&z - sizes) % kChannels : 0;
    if (!first && bench.model().channel_enabled(ch)) {
      wait_pixels(bench, ch);
      bench.drain();
      disable_channel(bench, ch);
    }
    first = false;
    ChannelSetup s;
    s.width = z.w;
    s.height = z.h;
    s.token_rate = 0xFFFF;
    setup_channel(bench, ch, s);
    const Image img = scene_image(bench.rng(), 16 * z.w, 16 * z.h);
    for (int f = 0; f < z.frames; ++f) send(bench, ch, f == 1 ? random_image(bench.rng(), 16 * z.w, 16 * z.h) : img);
  }
  finish(bench);
}

// ---------------------------------------------------------------------------
// Malformed frames, dead pixels, watchdog

HARNESS_TEST(malformed, 2000000) {
  start(bench);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 3;
    s.height = 3;
    s.token_rate = 0x10000;
    setup_channel(bench, c, s);
  }
  for (int c = 0; c < kChannels; ++c) {
    auto& rng = bench.rng();
    const Image img = scene_image(rng, 48, 48);
    FrameOptions opt;
    opt.bubble_p = 0.05;

    // junk before the first frame
    std::vector<Beat> junk(5);
    for (auto& j : junk) j.data = static_cast<uint16_t>(rng());
    junk[2].eol = true;
    bench.queue(c, junk);
    send(bench, c, img, opt);

    struct Case {
      Defect d;
      int x, y;
    };
    const Case cases[] = {{Defect::ShortLine, 5, 3},  {Defect::ShortLine, 0, 30}, {Defect::LongLine, 47, 0},
                          {Defect::LongLine, 47, 16}, {Defect::EarlyEof, 3, 0},   {Defect::EarlyEof, 47, 17},
                          {Defect::EarlyEof, 47, 15}, {Defect::LateEof, 0, 0},    {Defect::SofInFrame, 0, 5},
                          {Defect::SofInFrame, 7, 40}, {Defect::SofInFrame, 0, 16}, {Defect::MissingSof, 0, 0},
                          {Defect::ShortLine, 46, 47}};
    for (const Case& k : cases) {
      FrameOptions o = opt;
      o.defect = k.d;
      o.defect_x = k.x;
      o.defect_y = k.y;
      send(bench, c, img, o);
      if (rng() & 1) send(bench, c, img, opt);
    }
    // several flags on one pixel: the priority decides
    auto combo = [&](int x, int y, int sof, int eol, int last) {
      auto beats = frame_beats(img, opt, rng);
      Beat& b = beats[static_cast<size_t>(y) * 48 + x];
      if (sof >= 0) b.sof = sof;
      if (eol >= 0) b.eol = eol;
      if (last >= 0) b.last = last;
      bench.queue(c, beats);
    };
    combo(10, 20, -1, 1, 1);  // short line before early end
    combo(47, 18, -1, 0, 1);  // long line before early end
    combo(0, 17, 1, 1, -1);   // start inside a frame, then a short line on the new frame's first pixel
    combo(0, 0, -1, 1, -1);   // a first pixel can fail
    combo(47, 47, -1, 0, 0);  // long line before late end
    send(bench, c, img, opt);

    // random defects
    for (int i = 0; i < 12; ++i) {
      FrameOptions o = opt;
      o.defect = static_cast<Defect>(1 + rng() % 6);
      o.defect_x = static_cast<int>(rng() % 48);
      o.defect_y = static_cast<int>(rng() % 48);
      send(bench, c, (rng() & 1) ? img : random_image(rng, 48, 48), o);
    }
    send(bench, c, img, opt);
  }
  finish(bench);
  bench.require(bench.model().irq_err_status() & 1, "stimulus: no malformed frame seen by the model");
}

HARNESS_TEST(dead_pixels, 1200000) {
  start(bench);
  ChannelSetup s;
  s.width = 3;
  s.height = 2;
  s.fill = 0x123;
  s.dead = {0x80000000u | (5u << 16) | 0u,  0x80000000u | 0x40000000u | 0u, 0x80000000u | (7u << 16) | 7u,
            0xC0000000u | 8u,               0x80000000u | 47u,              0xC0000000u | 100u,
            0x40000000u | 3u,               0x80000000u | (31u << 16) | 9u, 0x80000000u | (31u << 16) | 10u,
            0x80000000u | (1023u << 16) | 1u, 0x80000000u | (20u << 16) | 33u, 0x80000000u | (20u << 16) | 34u,
            0x80000000u | (20u << 16) | 35u};

  // learning makes every signature visible in the filter
  setup_channel(bench, 0, s);
  for (int f = 0; f < 4; ++f)
    send(bench, 0, f % 2 ? random_image(bench.rng(), 48, 32) : scene_image(bench.rng(), 48, 32));
  finish(bench);
  readback_touched(bench, 0);

  // saturated frames: only tiles with a dead pixel stay below the limit and are inserted
  disable_channel(bench, 0);
  s.sat_level = 0x800;
  s.satlim = 256;
  setup_channel(bench, 0, s);
  for (int f = 0; f < 3; ++f) {
    Image img = random_image(bench.rng(), 48, 32);
    for (auto& p : img.pix) p = static_cast<uint16_t>(0x800 | (p & 0x7FF));
    send(bench, 0, img);
  }
  finish(bench);
  int inserted = 0, kept_out = 0;
  const auto& trace = bench.model().trace(0);
  for (size_t i = trace.size() - 18; i < trace.size(); ++i) (trace[i].inserted ? inserted : kept_out)++;
  bench.require(inserted > 0 && kept_out > 0, "stimulus: saturation limit did not split the tiles");
  readback_touched(bench, 0);
  finish(bench);
}

HARNESS_TEST(watchdog, 800000) {
  start(bench);
  ChannelSetup s;
  s.width = 3;
  s.height = 3;
  s.watchdog = 3000;
  s.token_rate = 0xFFFF;
  setup_channel(bench, 0, s);
  const Image img = scene_image(bench.rng(), 48, 48);

  auto stalled = [&](int stall_row, uint32_t stall) {
    auto beats = frame_beats(img, FrameOptions(), bench.rng());
    beats[static_cast<size_t>(stall_row) * 48].gap = stall;
    bench.queue(0, beats);
  };
  stalled(20, 10000);  // after the first tile row: aborted record with the watchdog flag
  send(bench, 0, img);
  stalled(5, 10000);  // inside the first tile row: no record
  send(bench, 0, img);
  stalled(30, 1500);  // shorter than the limit
  finish(bench);
  bench.require(bench.model().records(0) == 4, "stimulus: expected four records");
  bench.require(bench.model().summaries(0)[0].rec.watchdog, "stimulus: first record not a watchdog abort");

  // watchdog off
  bench.write_ok(ch_reg(0, 0x38), 0);
  stalled(20, 10000);
  finish(bench);
}

// ---------------------------------------------------------------------------
// Telemetry

HARNESS_TEST(backpressure, 1500000) {
  start(bench);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 1;
    s.height = 1;
    s.token_rate = 0xFFFF;
    s.token_depth = 0xFFFF;
    s.trig_on = 1;
    s.novelty = 3;
    setup_channel(bench, c, s);
  }
  // held off for several frames, then random, then alternate cycles
  const uint64_t t0 = bench.cycle();
  bench.set_sink([t0, &bench](uint64_t edge) {
    const uint64_t t = edge - t0;
    if (t < 6000) return false;
    if (t < 20000) return (bench.rng()() % 10) < 3;
    if (t < 30000) return (edge & 1) == 0;
    if (t < 36000) return false;
    return true;
  });
  for (int f = 0; f < 120; ++f)
    for (int c = 0; c < kChannels; ++c) {
      FrameOptions opt;
      opt.gap_before = static_cast<uint32_t>(bench.rng()() % 40);
      send(bench, c, (f % 3) ? scene_image(bench.rng(), 16, 16) : random_image(bench.rng(), 16, 16), opt);
    }
  finish(bench);
  uint32_t drops = 0;
  for (int c = 0; c < kChannels; ++c) drops += bench.model().bp_drops(c);
  bench.require(drops > 0, "stimulus: no backpressure drop happened");
  bench.note("backpressure drops " + std::to_string(drops));
}

HARNESS_TEST(token_bucket, 1500000) {
  start(bench);
  const uint32_t rates[] = {0x2000, 0x1800, 0x6000, 0x0100};
  const uint32_t depths[] = {300, 104, 500, 2000};
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 1;
    s.height = 1;
    s.token_rate = rates[c];
    s.token_depth = depths[c];
    setup_channel(bench, c, s);
  }
  for (int phase = 0; phase < 3; ++phase) {
    for (int f = 0; f < 40; ++f)
      for (int c = 0; c < kChannels; ++c) {
        FrameOptions opt;
        opt.bubble_p = 0.2;
        opt.gap_before = static_cast<uint32_t>(bench.rng()() % 300);
        send(bench, c, scene_image(bench.rng(), 16, 16), opt);
      }
    // change rate and depth in the middle of the stream
    bench.run(12000);
    for (int c = 0; c < kChannels; ++c) {
      bench.write_ok(ch_reg(c, 0x2C), static_cast<uint32_t>(0x400 + bench.rng()() % 0x3000));
      bench.write_ok(ch_reg(c, 0x30), static_cast<uint32_t>(104 + bench.rng()() % 400));
    }
  }
  finish(bench);
  uint32_t drops = 0;
  for (int c = 0; c < kChannels; ++c) drops += bench.model().token_drops(c);
  bench.require(drops > 0, "stimulus: no token drop happened");
}

HARNESS_TEST(trigger, 800000) {
  start(bench);
  ChannelSetup s;
  s.novelty = 6;
  s.trig_on = 5;
  s.trig_off = 3;
  setup_channel(bench, 0, s);
  bench.write_ok(0x02C, 0xFF);
  // no tile may be saturated throughout, or it would never be learned, and
  // none reaches brightness code 15, which the noise tiles below have alone
  Image known = scene_image(bench.rng(), 64, 64);
  for (auto& p : known.pix) p = std::min<uint16_t>(p, 0xE00);
  send(bench, 0, known);
  finish(bench);

  // the known frame with `novel` of its tiles replaced by bright noise. Noise
  // tiles of one level share most band keys, so the brightness code keeps
  // them apart from the known tiles.
  auto with_novel = [&](int novel) {
    Image img = known;
    for (int t = 0; t < novel; ++t)
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x)
          img.pix[static_cast<size_t>(16 * (t / 4) + y) * 64 + 16 * (t % 4) + x] =
              static_cast<uint16_t>(0xF00 | (bench.rng()() & 0xFE));
    return img;
  };
  auto count_novel = [&]() {
    const auto& trace = bench.model().trace(0);
    int n = 0;
    for (size_t i = trace.size() - 16; i < trace.size(); ++i) n += trace[i].score >= 6 ? 1 : 0;
    return n;
  };
  s.learn = false;
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  const int counts[] = {0, 16, 3, 4, 2, 5, 3, 0};  // rise, stay at OFF, fall below OFF, rise at ON
  for (int n : counts) {
    send(bench, 0, with_novel(n));
    finish(bench);
    bench.require(count_novel() == n, "stimulus: frame built for " + std::to_string(n) + " novel tiles has " +
                                          std::to_string(count_novel()));
  }
  bench.write_ok(0x028, 0xFF);

  // ON = 0 turns the trigger off; ON above OFF rises and falls in one frame
  bench.write_ok(ch_reg(0, 0x28), static_cast<uint32_t>(0 | (3 << 16)));
  send(bench, 0, with_novel(16));
  finish(bench);
  bench.write_ok(ch_reg(0, 0x28), 10 | (12 << 16));
  send(bench, 0, with_novel(11));
  finish(bench);
}

// ---------------------------------------------------------------------------
// AXI window

HARNESS_TEST(axi_window, 1500000) {
  start(bench);
  auto& rng = bench.rng();

  // good bursts, reads and writes at the same time
  for (int i = 0; i < 40; ++i) {
    const int beats = 1 + static_cast<int>(rng() % 64);
    int word = static_cast<int>(rng() % (kTotalWords - beats));
    if (word / 512 != (word + beats - 1) / 512) word = (word / 512) * 512;
    bench.axi_queue_write(upload(bench, word, beats));
    AxiRead r;
    r.id = static_cast<uint32_t>(rng() & 15);
    r.len = static_cast<int>(rng() % 32);
    r.addr = static_cast<uint32_t>(((word + 2048) % (kTotalWords - 64)) / 32 * 32) * 8;
    bench.axi_queue_read(r);
    bench.axi_wait_idle(20000);
    AxiRead back;
    back.id = 5;
    back.addr = static_cast<uint32_t>(word) * 8;
    back.len = beats - 1;
    bench.axi_queue_read(back);
    bench.axi_wait_idle(20000);
  }
  bench.axi_wait_idle(100000);

  // bad bursts
  auto bad_write = [&](uint32_t addr, int len, int size, int burst) {
    AxiWrite w = upload(bench, 0, len + 1);
    w.addr = addr;
    w.size = size;
    w.burst = burst;
    bench.axi_queue_write(w);
    AxiRead r;
    r.addr = addr;
    r.len = len;
    r.size = size;
    r.burst = burst;
    r.id = 9;
    bench.axi_queue_read(r);
  };
  bad_write(0x100, 3, 3, 0);                                      // FIXED
  bad_write(0x100, 3, 3, 2);                                      // WRAP
  bad_write(0x100, 0, 3, 3);                                      // reserved
  bad_write(0x100, 3, 2, 1);                                      // narrow
  bad_write(0x100, 0, 0, 1);                                      // byte
  bad_write(0x104, 1, 3, 1);                                      // unaligned
  bad_write(static_cast<uint32_t>(kTotalWords - 2) * 8, 3, 3, 1);  // runs past the end
  bad_write(static_cast<uint32_t>(kTotalWords - 3) * 8, 3, 3, 1);  // last beat one past the end
  bench.axi_wait_idle(20000);
  bench.axi_queue_write(upload(bench, kTotalWords - 4, 4));  // last beat on the last word
  bench.axi_wait_idle(20000);
  bench.readback(kTotalWords - 4, 4);
  if (kTotalWords < 32768) bad_write(static_cast<uint32_t>(kTotalWords) * 8, 0, 3, 1);
  AxiWrite partial = upload(bench, 600, 4);
  partial.strb[2] = 0x7F;
  bench.axi_queue_write(partial);
  bench.axi_wait_idle(20000);
  bench.readback(596, 12);
  finish(bench);

  // upload of a learned partition image
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const Image a = scene_image(rng, 64, 64);
  send(bench, 0, a);
  send(bench, 0, random_image(rng, 64, 64));
  finish(bench);
  const int first = bench.model().partition_first_word(0);
  const int half = bench.model().partition_words(0) / 2;
  const size_t before = bench.axi_reads_done().size();
  bench.readback(first, half);
  std::vector<uint64_t> image;
  for (size_t i = before; i < bench.axi_reads_done().size(); ++i)
    for (const auto& b : bench.axi_reads_done()[i].seen) image.push_back(b.data);
  bench.require(static_cast<int>(image.size()) == half, "read back the whole filter half");
  disable_channel(bench, 0);
  clear_partition(bench, 0);
  for (int w = 0; w < half; w += 64) {
    AxiWrite up;
    up.id = 1;
    up.addr = static_cast<uint32_t>(first + w) * 8;
    up.len = 63;
    up.data.assign(image.begin() + w, image.begin() + w + 64);
    up.strb.assign(64, 0xFF);
    bench.axi_queue_write(up);
  }
  bench.axi_wait_idle(400000);
  s.learn = false;
  setup_channel(bench, 0, s);
  send(bench, 0, a);
  finish(bench);
  const auto& trace = bench.model().trace(0);
  int known = 0;
  for (size_t i = trace.size() - 16; i < trace.size(); ++i) known += trace[i].score == 0 ? 1 : 0;
  bench.require(known == 16, "stimulus: uploaded filter does not know the frame in the model");
}

HARNESS_TEST(axi_insert_race, 1500000) {
  start(bench);
  ChannelSetup s;
  s.token_rate = 0xFFFF;
  setup_channel(bench, 0, s);
  send(bench, 0, scene_image(bench.rng(), 64, 64));
  finish(bench);

  int host_last = 0, insert_last = 0;
  for (int round = 0; round < 8; ++round) {
    const Image b = random_image(bench.rng(), 64, 64);
    // pick a tile of the next frame whose band 0 word gets an insert and that no other tile uses
    const mlg::Model& m = bench.model();
    const int first = m.partition_first_word(0);
    const int active = (bench.model().apb_expect(ch_reg(0, 0x04)).value >> 2) & 1;
    std::vector<mlg::BandHash> hashes;
    for (int t = 0; t < 16; ++t) {
      mlg::TilePixels tile{};
      const int tx = t % 4, ty = t / 4;
      for (int r = 0; r < 16; ++r)
        for (int x = 0; x < 16; ++x) {
          tile.value[r][x] = b.at(16 * tx + x, 16 * ty + r);
          tile.sat[r][x] = tile.value[r][x] >= 0xFFF;
        }
      const mlg::TileFeatures f = mlg::encode_tile(tile, bench.model().encoder_weights(0));
      hashes.push_back(mlg::hash_tile(f.sig, f.bright, 0x4A5B0000u, 8, m.partition_words(0) == 8192 ? 3 : 3));
    }
    int target = -1;
    for (int t = 15; t >= 4 && target < 0; --t) {
      bool unique = true;
      for (int o = 0; o < 16; ++o)
        if (o != t && hashes[o].idx[0] == hashes[t].idx[0]) unique = false;
      const int word = ((first + active * m.partition_words(0) / 2) / 8 + static_cast<int>(hashes[t].idx[0])) * 8;
      uint64_t bits = 0;
      for (int k = 0; k < 4; ++k) bits |= 1ull << hashes[t].pos[0][k];
      if (unique && (m.memory().read(word).data & bits) != bits) target = t;
    }
    if (target < 0) continue;
    const int word =
        ((first + active * m.partition_words(0) / 2) / 8 + static_cast<int>(hashes[target].idx[0])) * 8;
    uint64_t bits = 0;
    for (int k = 0; k < 4; ++k) bits |= 1ull << hashes[target].pos[0][k];
    const uint64_t value = (m.memory().read(word).data | bench.rng()()) & ~bits;

    // the insert lands about when the tile's row is complete plus its pacing
    const uint64_t t0 = bench.cycle() + 2;
    const int tx = target % 4, ty = target / 4;
    const int offset = static_cast<int>(bench.rng()() % 120) - 50;
    const uint64_t when = t0 + static_cast<uint64_t>((16 * ty + 16) * 64 + 256 * tx + 30 + offset);
    bool queued = false;
    bench.on_edge = [&] {
      if (!queued && bench.cycle() >= when) {
        bench.set_axi_model_check(false);
        bench.axi_queue_write(word_write(7, word, value));
        queued = true;
      }
    };
    send(bench, 0, b);
    wait_pixels(bench, 0);
    bench.wait_until([&] { return queued && bench.axi_idle(); }, 100000, "race write");
    bench.on_edge = nullptr;
    bench.drain();

    // read the word back: either order is allowed
    AxiRead r;
    r.id = 2;
    r.addr = static_cast<uint32_t>(word) * 8;
    bench.axi_queue_read(r);
    bench.axi_wait_idle(10000);
    bench.set_axi_model_check(true);
    const uint64_t seen = bench.axi_reads_done().back().seen.at(0).data;
    const auto& last_write = bench.axi_writes_done().back();
    bench.require(last_write.seen_resp == 0, "race write answered with an error");
    if (seen == value)
      ++host_last;
    else if (seen == (value | bits))
      ++insert_last;
    else
      bench.fail("word " + std::to_string(word) + " after a host write racing an insert is neither order");
    bench.model().memory_mut().write(word, seen);
  }
  bench.note("race outcomes: host write last " + std::to_string(host_last) + ", insert last " +
             std::to_string(insert_last));
  bench.require(host_last + insert_last >= 4, "stimulus: too few race rounds");
  finish(bench);
}

// ---------------------------------------------------------------------------
// Reset, initial clear, SRAM upsets

HARNESS_TEST(reset_midtraffic, 1500000) {
  start(bench);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    setup_channel(bench, c, s);
    send(bench, c, scene_image(bench.rng(), 64, 64));
    send(bench, c, scene_image(bench.rng(), 64, 64));
  }
  for (int i = 0; i < 20; ++i) {
    const int words = bench.model().partition_words(0) / 2;
    bench.axi_queue_write(upload(bench, words + 64 * i, 64));
  }
  bench.set_sink([&bench](uint64_t) { return (bench.rng()() & 7) != 0; });
  bench.run(4096 + 1500);

  bench.assert_reset();
  bench.run(7);
  bench.release_reset();

  // first cycle after reset: every port
  for (int c = 0; c < kChannels; ++c) send(bench, c, scene_image(bench.rng(), 64, 64));
  bench.axi_queue_write(upload(bench, 8, 8));
  AxiRead r;
  r.id = 4;
  r.addr = 8 * 200;
  r.len = 31;
  bench.axi_queue_read(r);
  bench.apb_read(0x000);
  bench.wait_init_done();
  bench.axi_wait_idle(30000);
  bench.readback(bench.model().partition_words(0) / 2, 1280);
  finish(bench);

  // and it works as after any reset
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    setup_channel(bench, c, s);
    const Image img = scene_image(bench.rng(), 64, 64);
    send(bench, c, img);
    send(bench, c, img);
  }
  finish(bench);
}

// A core reset while a packet is on the downlink. The reset falls with word
// k of a packet on the bus and the words before it taken. The receiver keeps
// the cut packet open until the start flag of the next packet drops it, so
// only the cut packet is lost and the next one arrives whole.
HARNESS_TEST(reset_mid_packet, 1500000) {
  // first, second, middle, last but one and last word
  const int positions[] = {0, 1, 13, mlg::kPacketWords - 2, mlg::kPacketWords - 1};
  start(bench);
  for (int word : positions) {
    const size_t held = static_cast<size_t>(word);
    const uint64_t cut_before = bench.packets_cut();
    const uint64_t packets_before = bench.packets(0);
    ChannelSetup s;
    setup_channel(bench, 0, s);
    bench.set_sink([&bench, held](uint64_t) { return bench.open_packet_words() < held; });
    send(bench, 0, scene_image(bench.rng(), 16 * s.width, 16 * s.height));
    bench.wait_until([&bench, held] { return bench.top().tlm_tvalid && bench.open_packet_words() == held; }, 200000,
                     "word " + std::to_string(word) + " of the packet on the downlink");
    bench.run(3);
    bench.require(bench.top().tlm_tvalid && bench.top().tlm_tuser == (word == 0) &&
                      bench.top().tlm_tlast == (word == mlg::kPacketWords - 1),
                  "stimulus: the packet is not held at word " + std::to_string(word));

    bench.assert_reset();
    bench.run(4);
    bench.release_reset();
    bench.set_sink(nullptr);
    bench.wait_init_done();
    bench.require(bench.open_packet_words() == held, "the receiver lost the open packet before the next start");

    // the next packet drops the cut one and arrives whole
    setup_channel(bench, 0, s);
    send(bench, 0, scene_image(bench.rng(), 16 * s.width, 16 * s.height));
    finish(bench);
    bench.require(bench.packets(0) == packets_before + 1,
                  "after a reset at word " + std::to_string(word) + " " +
                      std::to_string(bench.packets(0) - packets_before) + " packets arrived, expected 1");
    bench.require(bench.packets_cut() == cut_before + (word > 0 ? 1 : 0),
                  "after a reset at word " + std::to_string(word) + " " +
                      std::to_string(bench.packets_cut() - cut_before) + " packets were dropped open");
    bench.require(bench.open_packet_words() == 0, "the receiver holds an open packet after a whole one");
    bench.require(bench.model().packets_seen(0) == 1, "the model did not check the packet after the reset");
    disable_channel(bench, 0);
  }
}

HARNESS_TEST(init_random, 400000) {
  // the simulator starts from random state (+verilator+rand+reset+2)
  start(bench);
  const int words = std::min(kTotalWords, 8192);
  const int stride = kTotalWords / words;
  for (int i = 0; i < words; i += 64) bench.readback(i * stride, 64);
  bench.run(20000);
  finish(bench);
}

HARNESS_TEST(init_garbage, 400000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  bench.assert_reset();
  bench.run(5);
  for (int bank = 0; bank < 8; ++bank)
    for (int row = 0; row < kBankDepth; ++row) {
      const int flips = 1 + static_cast<int>(bench.rng()() % 5);
      for (int f = 0; f < flips; ++f) bench.sram().flip(bank, row, static_cast<int>(bench.rng()() % 72));
    }
  bench.run(5);
  bench.release_reset();
  bench.wait_init_done();
  for (int bank = 0; bank < 8; ++bank)
    for (int row = 0; row < kBankDepth; ++row) {
      const Codeword w = bench.sram().read(bank, row);
      if (w.data != 0 || w.check != 0)
        bench.fail("bank " + std::to_string(bank) + " row " + std::to_string(row) + " not cleared");
    }
  bench.readback(0, 2048);
  bench.run(20000);
  finish(bench);
}

namespace {

void flip(Bench& bench, int word, int bit) {
  bench.sram().flip(word % 8, word / 8, bit);
  bench.model().flip(word % 8, word / 8, bit);
}

int lookup_word(const Bench& bench, int ch, const mlg::TileTrace& t, int band) {
  const mlg::Model& m = const_cast<Bench&>(bench).model();
  const int half = m.partition_words(ch) / 2;
  return ((m.partition_first_word(ch) + t.active_half * half) / 8 + static_cast<int>(t.hash.idx[band])) * 8 + band;
}

}  // namespace

HARNESS_TEST(ecc_flips, 1500000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  start(bench);
  bench.write_ok(0x018, 32);  // scrubber off: which reader finds an error is then fixed
  bench.write_ok(0x024, 0x1FF);
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const Image a = scene_image(bench.rng(), 64, 64);
  send(bench, 0, a);
  finish(bench);

  const auto trace = bench.model().trace(0);
  const int single_data = lookup_word(bench, 0, trace[0], 0);
  const int single_check = lookup_word(bench, 0, trace[1], 1);
  const int twice = lookup_word(bench, 0, trace[2], 2);
  flip(bench, single_data, 17);
  flip(bench, single_check, 66);
  flip(bench, twice, 3);
  flip(bench, twice, 70);

  // watch: corrected lookups, one invalid tile
  s.learn = false;
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, a);
  finish(bench);
  bench.require(bench.model().summaries(0).back().rec.hist[9] >= 1, "stimulus: no invalid tile");

  // learn a new frame over words with upsets: the insert repairs them
  const Image b = random_image(bench.rng(), 64, 64);
  s.learn = true;
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  std::vector<int> targets;
  {
    const mlg::Model& m = bench.model();
    for (int t = 0; t < 16; ++t) {
      mlg::TilePixels tile{};
      for (int r = 0; r < 16; ++r)
        for (int x = 0; x < 16; ++x) {
          tile.value[r][x] = b.at(16 * (t % 4) + x, 16 * (t / 4) + r);
          tile.sat[r][x] = tile.value[r][x] >= 0xFFF;
        }
      const mlg::TileFeatures f = mlg::encode_tile(tile, bench.model().encoder_weights(0));
      const mlg::BandHash h = mlg::hash_tile(f.sig, f.bright, 0x4A5B0000u, 8, 3);
      const int word = (m.partition_first_word(0) / 8 + static_cast<int>(h.idx[5])) * 8 + 5;
      if (m.memory().error_bits(word) == 0 && targets.size() < 3) targets.push_back(word);
    }
  }
  for (int w : targets) flip(bench, w, static_cast<int>(bench.rng()() % 72));
  send(bench, 0, b);
  finish(bench);
  readback_touched(bench, 0);

  // the double error reads as SLVERR with the raw data; a host write repairs it
  bench.readback(twice, 1);
  bench.axi_queue_write(upload(bench, twice, 1));
  bench.axi_wait_idle(10000);
  bench.readback(twice - 2, 5);
  // toggling bit 17 again either repairs the word or upsets it anew
  flip(bench, single_data, 17);
  bench.readback(single_data, 1);
  bench.readback(single_data, 1);
  finish(bench);
}

HARNESS_TEST(scrub_repair, 2500000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  start(bench);
  bench.write_ok(0x018, 8 | (1 << 16));
  bench.write_ok(0x02C, 0xFF);
  ChannelSetup s;
  for (int c = 0; c < kChannels; ++c) setup_channel(bench, c, s);
  finish(bench);

  // upsets ahead of the walk, which is still in its first pass
  const int ahead = bench.scrub_position_bound(8) + 2048;
  bench.require(ahead < kTotalWords / 2, "stimulus: scrub walk too far already");
  std::vector<std::pair<int, Codeword>> singles;
  for (int i = 0; i < 20; ++i) {
    const int word = ahead + static_cast<int>(bench.rng()() % (kTotalWords - ahead));
    if (bench.model().memory().error_bits(word)) continue;
    singles.emplace_back(word, bench.sram().read(word % 8, word / 8));
    flip(bench, word, static_cast<int>(bench.rng()() % 72));
  }
  std::vector<int> doubles = {bench.model().partition_first_word(0) + ahead + 77};
  if (kChannels > 1) doubles.push_back(bench.model().partition_first_word(kChannels - 1) + 1234);
  for (int w : doubles) {
    if (bench.model().memory().error_bits(w)) continue;
    flip(bench, w, 1);
    flip(bench, w, 40);
  }
  for (int c = 0; c < kChannels; ++c) bench.model().set_degraded_uncertain(c, true);
  bench.wait_until([&] { return (bench.apb_peek(0x034) & 0xFFFF) >= 1; },
                   static_cast<uint64_t>(kTotalWords) * 8 * 2 + 100000, "the first scrub pass");
  bench.model().scrub_pass();
  for (int c = 0; c < kChannels; ++c) bench.model().set_degraded_uncertain(c, false);

  const uint32_t ecc = bench.apb_peek(0x030);
  bench.require((ecc & 0xFFFF) == singles.size(),
                "scrubber corrected " + std::to_string(ecc & 0xFFFF) + ", injected " + std::to_string(singles.size()));
  bench.require((ecc >> 16) == doubles.size(), "scrubber found " + std::to_string(ecc >> 16) +
                                                   " uncorrectable words in one pass, injected " +
                                                   std::to_string(doubles.size()));
  for (const auto& sw : singles) {
    const Codeword now = bench.sram().read(sw.first % 8, sw.first / 8);
    bench.require(now.data == sw.second.data && now.check == sw.second.check,
                  "word " + std::to_string(sw.first) + " not repaired in the SRAM");
  }

  // degraded shows in status, interrupts and packets until cleared
  for (int c = 0; c < kChannels; ++c) send(bench, c, scene_image(bench.rng(), 64, 64));
  finish(bench);
  // repair the double errors by host writes, then clear the degraded state
  for (int w : doubles) bench.axi_queue_write(upload(bench, w, 1));
  bench.axi_wait_idle(20000);
  for (int c = 0; c < kChannels; ++c) bench.write_ok(ch_reg(c, 0x04), 8);
  bench.write_ok(0x028, 0xFF);
  for (int c = 0; c < kChannels; ++c) send(bench, c, scene_image(bench.rng(), 64, 64));
  finish(bench);
}

// ---------------------------------------------------------------------------
// Channel control

HARNESS_TEST(disable_reenable, 1500000) {
  start(bench);
  ChannelSetup s;
  for (int c = 0; c < kChannels; ++c) setup_channel(bench, c, s);
  const Image img = scene_image(bench.rng(), 64, 64);
  send(bench, 0, img);
  bench.drain();

  // disable in the first tile row of a frame
  auto beats = frame_beats(img, FrameOptions(), bench.rng());
  beats.resize(64 * 9);
  bench.queue(0, beats);
  wait_pixels(bench, 0);
  disable_channel(bench, 0);
  clear_partition(bench, 0);
  setup_channel(bench, 0, s);
  send(bench, 0, img);
  send(bench, 0, img);
  finish(bench);

  // hand a partition from one channel to another
  if (kChannels >= 2) {
    for (int c = 0; c < 2; ++c) {
      send(bench, c, scene_image(bench.rng(), 64, 64));
    }
    finish(bench);
    disable_channel(bench, 0);
    disable_channel(bench, 1);
    const uint32_t p0 = bench.model().apb_expect(ch_reg(0, 0x0C)).value;
    const uint32_t p1 = bench.model().apb_expect(ch_reg(1, 0x0C)).value;
    bench.write_ok(ch_reg(1, 0x0C), p0);
    bench.write_ok(ch_reg(0, 0x0C), p1);
    setup_channel(bench, 1, s);
    setup_channel(bench, 0, s);
    send(bench, 1, img);
    send(bench, 0, img);
    finish(bench);

    // resize channel 0's partition while the others stream
    for (int c = 1; c < kChannels; ++c)
      for (int f = 0; f < 4; ++f) send(bench, c, scene_image(bench.rng(), 64, 64));
    bench.run(3000);
    disable_channel(bench, 0);
    const uint32_t resized = (p1 & 0x1F) | (2u << 8);  // base kept, a quarter of the size
    bench.write_ok(ch_reg(0, 0x0C), resized);
    clear_partition(bench, 0);
    setup_channel(bench, 0, s);
    send(bench, 0, img);
    send(bench, 0, img);
    finish(bench);
  }
}

HARNESS_TEST(aging, 1500000) {
  start(bench);
  ChannelSetup s;
  s.width = 2;
  s.height = 2;
  s.aging = true;
  s.part_base = 0;
  s.part_size = 1;  // 2048 words: hold-off of two 32x32 frames
  setup_channel(bench, 0, s);
  std::vector<Image> scenes;
  for (int i = 0; i < 4; ++i) scenes.push_back(scene_image(bench.rng(), 32, 32));

  auto swap_then = [&](const Image& img) {
    wait_pixels(bench, 0);
    bench.write_ok(ch_reg(0, 0), ctrl_value(s, true) | 8);
    send(bench, 0, img);
  };
  send(bench, 0, scenes[0]);
  send(bench, 0, scenes[1]);
  swap_then(scenes[0]);  // taken
  swap_then(scenes[1]);  // in hold-off: deferred
  send(bench, 0, scenes[2]);
  send(bench, 0, scenes[0]);  // the deferred swap is taken here
  send(bench, 0, scenes[3]);
  finish(bench);

  // a swap requested in the middle of a tile row applies from the next frame
  send(bench, 0, scenes[1]);
  bench.run(16 * 32 + 7 * 32 + 5);
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true) | 8);
  wait_pixels(bench, 0);
  send(bench, 0, scenes[2]);
  finish(bench);

  // automatic swaps every three frames
  s.period = 3;
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  for (int f = 0; f < 12; ++f) send(bench, 0, scenes[f % 4]);
  finish(bench);
  readback_touched(bench, 0);
  bench.require((bench.model().apb_expect(ch_reg(0, 0xAC)).value & 0xFFFF) >= 3, "stimulus: too few swaps");
  finish(bench);
}

// ---------------------------------------------------------------------------
// Throughput

HARNESS_TEST(throughput, 3000000) {
  start(bench);
  const int frames = 4;
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 16;
    s.height = 16;
    s.token_rate = 0xFFFF;
    setup_channel(bench, c, s);
  }
  for (int c = 0; c < kChannels; ++c)
    for (int f = 0; f < frames; ++f) send(bench, c, scene_image(bench.rng(), 256, 256));
  bench.clear_pixel_stats();

  // continuous upload into the unused upper halves
  uint64_t uploaded = 0;
  int next = 0;
  bench.on_edge = [&] {
    if (!bench.axi_idle() || bench.pixels_idle()) return;
    const int c = next % kChannels;
    const int half = bench.model().partition_words(c) / 2;
    const int word = bench.model().partition_first_word(c) + half + (next / kChannels * 32) % half;
    bench.axi_queue_write(upload(bench, word, 32));
    uploaded += 32;
    ++next;
  };
  const uint64_t t0 = bench.cycle();
  bench.wait_until([&] { return bench.pixels_idle(); }, 2000000, "frames to stream in");
  const uint64_t t1 = bench.cycle();
  bench.on_edge = nullptr;
  finish(bench);

  uint64_t pixels = 0;
  uint64_t span = 0;
  for (int c = 0; c < kChannels; ++c) {
    pixels += bench.accepted(c);
    span = std::max(span, bench.last_accept(c) - bench.first_accept(c) + 1);
    bench.require(bench.accepted(c) == static_cast<uint64_t>(frames) * 65536, "pixel count");
  }
  uint32_t latency = 0;
  for (int c = 0; c < kChannels; ++c) latency = std::max(latency, bench.apb_peek(ch_reg(c, 0xA8)) & 0xFFFF);
  char line[256];
  std::snprintf(line, sizeof line,
                "throughput: channels=%d frames=%dx256x256 pixels=%llu cycles=%llu pixels_per_cycle_per_channel=%.4f "
                "stalls=%llu overruns=0 upload_words=%llu upload_words_per_cycle=%.3f max_latency=%u",
                kChannels, frames, static_cast<unsigned long long>(pixels), static_cast<unsigned long long>(span),
                static_cast<double>(pixels) / kChannels / static_cast<double>(span),
                static_cast<unsigned long long>(bench.stalls()), static_cast<unsigned long long>(uploaded),
                static_cast<double>(uploaded) / static_cast<double>(t1 - t0), latency);
  std::printf("%s\n", line);
  bench.require(latency <= 64, "tile-to-score latency " + std::to_string(latency) + " over 64 cycles");
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  finish(bench);
}

}  // namespace harness

namespace harness {

// Channel 0 floods: every tile novel and inserted, telemetry over its rate.
// The other channels keep their latency and get exactly their packets.
HARNESS_TEST(isolation, 2000000) {
  bench.require(kChannels >= 2, "isolation needs two channels or more");
  start(bench);
  ChannelSetup flood;
  flood.width = 16;
  flood.height = 16;
  flood.token_rate = 0x0040;
  flood.token_depth = 104;
  flood.trig_on = 1;
  flood.novelty = 0;
  setup_channel(bench, 0, flood);
  for (int c = 1; c < kChannels; ++c) {
    ChannelSetup s;
    s.token_rate = 0x2000 * c;
    setup_channel(bench, c, s);
  }
  for (int f = 0; f < 3; ++f) send(bench, 0, random_image(bench.rng(), 256, 256));
  std::vector<Image> scenes;
  for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(bench.rng(), 64, 64));
  for (int f = 0; f < 46; ++f)
    for (int c = 1; c < kChannels; ++c) {
      FrameOptions opt;
      opt.bubble_p = 0.02;
      send(bench, c, scenes[(f + c) % 3], opt);
    }
  finish(bench);
  for (int c = 1; c < kChannels; ++c) {
    const uint32_t latency = bench.apb_peek(ch_reg(c, 0xA8)) & 0xFFFF;
    bench.require(latency > 0 && latency <= 64,
                  "channel " + std::to_string(c) + " tile-to-score latency " + std::to_string(latency));
    bench.require(bench.model().bp_drops(c) == 0, "channel " + std::to_string(c) + " lost packets to backpressure");
  }
  bench.require(bench.model().token_drops(0) > 0, "stimulus: channel 0 telemetry not saturated");
}

}  // namespace harness

namespace harness {

// Random bursts of 1 to 256 beats with random stalls, reads and writes at once
HARNESS_TEST(axi_stress, 1500000) {
  start(bench);
  auto& rng = bench.rng();
  std::vector<int> written;
  for (int round = 0; round < 30; ++round) {
    bench.set_axi_ready_probability(0.3 + 0.7 * static_cast<double>(rng() % 100) / 100.0);
    const int beats = 1 + static_cast<int>(rng() % (round % 5 == 0 ? 256 : 16));
    const int half = kTotalWords / 2;
    int word = static_cast<int>(rng() % (half - beats));
    if (word / 512 != (word + beats - 1) / 512) word = (word + beats - 1) / 512 * 512;
    bench.axi_queue_write(upload(bench, word, beats));
    // read a region written earlier, in the other half
    AxiRead r;
    r.id = static_cast<uint32_t>(rng() & 15);
    r.len = static_cast<int>(rng() % 64);
    const int other = half + static_cast<int>(rng() % (half - 64)) / 64 * 64;
    r.addr = static_cast<uint32_t>(other) * 8;
    bench.axi_queue_read(r);
    if (round % 3 == 0) {
      AxiWrite bad = upload(bench, word, 2);
      bad.burst = static_cast<int>(rng() % 2) * 2;
      bench.axi_queue_write(bad);
    }
    bench.axi_wait_idle(50000);
    AxiWrite up = upload(bench, half + word, beats);
    bench.axi_queue_write(up);
    bench.axi_wait_idle(50000);
    bench.readback(word, beats);
  }
  bench.set_axi_ready_probability(0.8);
  finish(bench);
}

}  // namespace harness

namespace harness {

// Upsets every 10,000 cycles under traffic, in the unused upper halves: every
// single error is repaired by the scrubber, every double error flagged.
HARNESS_TEST(upsets, 3000000) {
  bench.require(bench.sram().bound(), "SRAM access not bound");
  start(bench);
  bench.write_ok(0x018, 8 | (1 << 16));
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.token_rate = 0xFFFF;
    setup_channel(bench, c, s);
    bench.model().set_degraded_uncertain(c, true);
  }
  std::vector<Image> scenes;
  for (int i = 0; i < 4; ++i) scenes.push_back(scene_image(bench.rng(), 64, 64));
  for (int f = 0; f < 24; ++f)
    for (int c = 0; c < kChannels; ++c) {
      FrameOptions opt;
      opt.gap_before = 200;
      send(bench, c, scenes[(f + c) % 4], opt);
    }

  int singles = 0;
  std::set<int> doubles;
  std::set<int> hit;
  // as many upsets, 10,000 cycles apart, as the first scrub pass has room for
  const int count = std::min(12, kTotalWords * 8 / 10000 - 1);
  for (int n = 0; n < count; ++n) {
    bench.run(10000);
    // a word of an unused upper half, ahead of the scrub walk's first pass
    const int ahead = bench.scrub_position_bound(8) + 512;
    int word = -1;
    for (int tries = 0; tries < 1000 && word < 0; ++tries) {
      const int c = static_cast<int>(bench.rng()() % kChannels);
      const int half = bench.model().partition_words(c) / 2;
      const int candidate = bench.model().partition_first_word(c) + half + static_cast<int>(bench.rng()() % half);
      if (candidate > ahead && !hit.count(candidate)) word = candidate;
    }
    bench.require(word >= 0, "stimulus: no word left ahead of the scrub walk");
    hit.insert(word);
    const int first = static_cast<int>(bench.rng()() % 72);
    flip(bench, word, first);
    if (n % 4 == 3) {
      flip(bench, word, (first + 1 + static_cast<int>(bench.rng()() % 71)) % 72);
      doubles.insert(word);
    } else {
      ++singles;
    }
  }
  bench.wait_until([&] { return (bench.apb_peek(0x034) & 0xFFFF) >= 1; },
                   static_cast<uint64_t>(kTotalWords) * 8 * 2 + 100000, "the first scrub pass");
  bench.model().scrub_pass();
  for (int c = 0; c < kChannels; ++c) bench.model().set_degraded_uncertain(c, false);
  const uint32_t ecc = bench.apb_peek(0x030);
  bench.require((ecc & 0xFFFF) == static_cast<uint32_t>(singles),
                "scrubber corrected " + std::to_string(ecc & 0xFFFF) + ", injected " + std::to_string(singles));
  bench.require((ecc >> 16) == doubles.size(), "scrubber flagged " + std::to_string(ecc >> 16) +
                                                   " uncorrectable words in one pass, injected " +
                                                   std::to_string(doubles.size()));
  finish(bench);
}

}  // namespace harness

namespace harness {

// A rate change that lands one cycle before or at a token decision: the
// decision is two cycles after the last pixel and sees the level at the
// start of its cycle, and a written rate applies from the cycle after the
// access.
HARNESS_TEST(token_exact, 400000) {
  start(bench);
  const uint32_t exact = 104 * 256;  // refills 104 bytes in exactly 256 cycles
  ChannelSetup s;
  s.width = 1;
  s.height = 1;
  s.token_rate = exact;
  s.token_depth = 104;
  setup_channel(bench, 0, s);
  const Image img = scene_image(bench.rng(), 16, 16);

  for (int offset = 1; offset >= 0; --offset) {
    const uint64_t before = bench.accepted(0);
    for (int f = 0; f < 3; ++f) send(bench, 0, img);
    // frames run back to back, so the third one ends 255 cycles after its first pixel
    bench.wait_until([&] { return bench.accepted(0) >= before + 2 * 256 + 1; }, 10000, "third frame");
    const uint64_t last_pixel = bench.cycle() + 255;
    const uint64_t write_edge = last_pixel + static_cast<uint64_t>(offset);
    bench.wait_until([&] { return bench.cycle() + 2 >= write_edge; }, 1000, "write time");
    bench.require(bench.cycle() + 2 == write_edge, "could not place the rate write");
    bench.write_ok(ch_reg(0, 0x2C), exact - 1);
    finish(bench);
    const auto& sums = bench.model().summaries(0);
    const int expect = offset == 1 ? 1 : 0;
    bench.require(sums.back().decision == expect, "stimulus: model decision is not the one this case is built for");
    bench.write_ok(ch_reg(0, 0x2C), exact);
    bench.run(600);
  }
  finish(bench);
}

}  // namespace harness

namespace harness {

// Everything at once on random settings: geometry, bands, k, thresholds,
// learn and watch, aging, malformed frames, bubbles, downlink stalls and
// host uploads into memory that no channel owns.
HARNESS_TEST(random_mix, 4000000) {
  start(bench);
  auto& rng = bench.rng();
  std::vector<ChannelSetup> setups(kChannels);
  std::vector<std::vector<Image>> scenes(kChannels);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup& s = setups[c];
    s.width = 1 + static_cast<int>(rng() % 5);
    s.height = 1 + static_cast<int>(rng() % 4);
    s.bands = 1 + static_cast<int>(rng() % 8);
    s.k = 1 + static_cast<int>(rng() % 4);
    s.part_base = 4 * c;
    s.part_size = 2;
    s.seeds = true;
    s.weight_seed = static_cast<uint32_t>(rng());
    s.hash_seed = static_cast<uint32_t>(rng());
    s.lthresh = static_cast<int>(rng() % 10);
    s.novelty = static_cast<int>(rng() % 9);
    s.trig_on = static_cast<int>(rng() % 8);
    s.trig_off = static_cast<int>(rng() % 8);
    s.token_rate = static_cast<uint32_t>(0x1000 + rng() % 0x8000);
    s.token_depth = static_cast<uint32_t>(104 + rng() % 600);
    s.aging = (c % 2) == 1 || kChannels == 1;
    s.period = (c == 3) ? 3 : 0;
    s.apid = static_cast<int>(rng() & 0x7FF);
    setup_channel(bench, c, s);
    for (int i = 0; i < 3; ++i) scenes[c].push_back(scene_image(rng, 16 * s.width, 16 * s.height));
  }
  bench.set_sink([&bench](uint64_t edge) { return ((edge >> 12) & 3) != 0 && (bench.rng()() % 4) != 0; });

  // uploads go above every channel's partition
  const int free_first = 4 * 1024 * kChannels;
  uint64_t uploads = 0;
  bench.on_edge = [&] {
    if (!bench.axi_idle() || free_first >= kTotalWords) return;
    const int word = free_first + static_cast<int>((uploads * 16) % static_cast<uint64_t>(kTotalWords - free_first));
    bench.axi_queue_write(upload(bench, word, 16));
    ++uploads;
  };

  for (int batch = 0; batch < 8; ++batch) {
    for (int c = 0; c < kChannels; ++c) {
      for (int f = 0; f < 4; ++f) {
        FrameOptions opt;
        opt.bubble_p = (rng() % 3) == 0 ? 0.1 : 0.0;
        opt.gap_before = static_cast<uint32_t>(rng() % 100);
        if (rng() % 7 == 0) {
          opt.defect = static_cast<Defect>(1 + rng() % 6);
          opt.defect_x = static_cast<int>(rng() % (16 * setups[c].width));
          opt.defect_y = static_cast<int>(rng() % (16 * setups[c].height));
        }
        const bool fresh = rng() % 4 == 0;
        const ChannelSetup& s = setups[c];
        send(bench, c, fresh ? random_image(rng, 16 * s.width, 16 * s.height) : scenes[c][rng() % 3], opt);
      }
    }
    bench.wait_until([&] { return bench.pixels_idle(); }, 2000000, "batch to stream in");
    bench.run(8);

    // settings sampled at the next frame start
    for (int c = 0; c < kChannels; ++c) {
      ChannelSetup& s = setups[c];
      s.learn = rng() % 3 != 0;
      uint32_t ctrl = ctrl_value(s, true);
      if (s.aging && s.period == 0 && bench.model().aging_idle(c) && rng() % 2 == 0) ctrl |= 8;
      bench.write_ok(ch_reg(c, 0x00), ctrl);
      bench.write_ok(ch_reg(c, 0x20), static_cast<uint32_t>((rng() % 10) | ((200 + rng() % 57) << 16)));
      bench.write_ok(ch_reg(c, 0x24), static_cast<uint32_t>(rng() % 9));
      bench.write_ok(ch_reg(c, 0x28), static_cast<uint32_t>((rng() % 8) | ((rng() % 8) << 16)));
    }
  }
  bench.on_edge = nullptr;
  finish(bench);
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  if (free_first < kTotalWords) bench.readback(free_first, std::min(2048, kTotalWords - free_first));
  finish(bench);
  uint32_t swaps = 0;
  for (int c = 0; c < kChannels; ++c) swaps += bench.model().apb_expect(ch_reg(c, 0xAC)).value & 0xFFFF;
  bench.note("random mix: " + std::to_string(uploads) + " uploads, " + std::to_string(swaps) + " swaps");
}

}  // namespace harness

namespace harness {

// One copy of a TMR register upset at a time, while nothing writes it: the
// vote hides it, TMR_FIXES counts it and behaviour is unchanged.
HARNESS_TEST(tmr_upset, 1000000) {
  start(bench);
  TmrAccess tmr;
  bench.require(tmr.registers() >= 8, "found only " + std::to_string(tmr.registers()) + " TMR registers");
  ChannelSetup s;
  for (int c = 0; c < kChannels; ++c) setup_channel(bench, c, s);
  bench.write_ok(0x024, 1u << 4);
  const Image img = scene_image(bench.rng(), 64, 64);
  for (int round = 0; round < 4; ++round) {
    for (int n = 0; n < 30; ++n) {
      const int reg = static_cast<int>(bench.rng()() % tmr.registers());
      tmr.flip(reg, static_cast<int>(bench.rng()() % 3), static_cast<int>(bench.rng()() % tmr.width(reg)));
      bench.model().tmr_fix();
      bench.run(3 + bench.rng()() % 20);
    }
    bench.check_registers();
    for (int c = 0; c < kChannels; ++c) send(bench, c, round % 2 ? img : random_image(bench.rng(), 64, 64));
    finish(bench);
  }
  bench.note(std::to_string(tmr.registers()) + " TMR registers");
}

}  // namespace harness

namespace harness {

// A full scrub pass at the reset interval, against the recovery limit of 25 ms
HARNESS_TEST(scrub_pass_time, 3000000) {
  constexpr uint64_t kCoreHz = 96000000;
  constexpr uint64_t kLimitCycles = kCoreHz / 1000 * 25;
  start(bench);
  const uint64_t begin = bench.cycle();
  bench.wait_until([&] { return (bench.apb_peek(0x034) & 0xFFFF) >= 1; }, kLimitCycles, "the first scrub pass");
  const uint64_t cycles = bench.cycle() - begin;
  bench.model().scrub_pass();
  std::printf("scrub_pass: words=%d interval=32 cycles=%llu ms=%.2f limit_ms=25\n", kTotalWords,
              static_cast<unsigned long long>(cycles), static_cast<double>(cycles) * 1000.0 / kCoreHz);
  bench.require(cycles <= kLimitCycles, "scrub pass longer than 25 ms");
  finish(bench);
}

}  // namespace harness
