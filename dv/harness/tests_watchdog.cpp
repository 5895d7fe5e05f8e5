// Top-level tests of the watchdog's firing cycle
#include <cstdio>
#include <string>

#include "tests.h"

namespace harness {

namespace {

constexpr uint32_t kWatchdog = 0x38;
constexpr int kSide = 32;

struct Cut {
  uint64_t last_edge = 0;  // last pixel before the gap
  uint64_t next_edge = 0;  // first pixel after it
};

// Sends the first lines and pixels of a frame one per cycle, then after gap
// idle cycles the beats of next, and returns the edges around the gap
Cut cut_frame(Bench& bench, const Image& img, int lines, int pixels, uint32_t gap, std::vector<Beat> next) {
  std::vector<Beat> beats = frame_beats(img, FrameOptions(), bench.rng());
  beats.resize(static_cast<size_t>(lines * kSide + pixels));
  next.front().gap = gap;
  const uint64_t base = bench.accepted(0);
  bench.queue(0, beats);
  bench.queue(0, next);
  Cut cut;
  bench.wait_until([&] { return bench.accepted(0) == base + beats.size(); }, 4 * beats.size() + 1000,
                   "the pixels before the gap");
  cut.last_edge = bench.last_accept(0);
  bench.wait_until([&] { return bench.accepted(0) == base + beats.size() + 1; }, gap + 1000, "the pixel after the gap");
  cut.next_edge = bench.last_accept(0);
  return cut;
}

// The model must see the cut frame as a watchdog abort at the given edge
void expect_abort(Bench& bench, uint32_t record, uint64_t edge, const std::string& what) {
  const auto& summaries = bench.model().summaries(0);
  const bool found = record < summaries.size() && summaries[record].frame_no == record;
  if (!found || !summaries[record].rec.watchdog || summaries[record].end_edge != edge)
    bench.fail("stimulus: " + what + " is not a watchdog abort at edge " + std::to_string(edge) + " in the model");
}

// The frame after the cut completes with its four tiles, learned
void expect_complete(Bench& bench, uint32_t record, const std::string& what) {
  const auto& summaries = bench.model().summaries(0);
  bench.require(record < summaries.size() && !summaries[record].rec.aborted && summaries[record].rec.tiles == 4,
                "stimulus: the model does not complete the frame " + what);
  int inserted = 0;
  for (const auto& t : bench.model().trace(0)) inserted += t.frame_no == record && t.inserted;
  bench.require(inserted > 0, "stimulus: the model learns nothing from the frame " + what);
}

// Counters of channel 0 against the model once every tile is due, so that a
// failure names the register before the drain waits for records
void compare_counters(Bench& bench, const std::string& what) {
  bench.wait_until([&] { return bench.pixels_idle(0); }, 100000, "channel 0 pixels");
  const uint64_t settled = bench.model().tiles_due_by() + 1000;
  if (bench.cycle() < settled) bench.run(settled - bench.cycle());
  const struct {
    uint32_t offset;
    const char* name;
  } counters[] = {{0x80, "ERR_LINE"}, {0x84, "ERR_FRAME"}, {0x8C, "ERR_PIPE"}, {0x90, "FRAMES"}};
  for (const auto& c : counters) {
    const uint32_t seen = bench.apb_peek(ch_reg(0, c.offset));
    const uint32_t model = bench.model().apb_expect(ch_reg(0, c.offset)).value;
    if (seen != model) {
      char text[96];
      std::snprintf(text, sizeof text, "%s reads 0x%08x, model 0x%08x", c.name, seen, model);
      bench.fail(what + ": " + text);
    }
  }
  bench.drain(50000);
  finish(bench);
}

}  // namespace

// The watchdog fires in the cycle after its count reaches WATCHDOG. A SOF
// pixel in that cycle starts a new frame after the abort, with no
// SOF_IN_FRAME, and an EOL pixel there is discarded, with no SHORT_LINE.
HARNESS_TEST(watchdog_fire_pixel, 600000) {
  start(bench);
  ChannelSetup s;
  s.width = 2;
  s.height = 2;
  s.token_rate = 0xFFFF;
  s.watchdog = 10;
  setup_channel(bench, 0, s);

  // lines 0 to 15, 10 idle cycles, then the SOF of a whole frame
  uint32_t record = bench.model().records(0);
  const Image next = texture_image(bench.rng(), kSide, kSide);
  Cut cut = cut_frame(bench, texture_image(bench.rng(), kSide, kSide), 16, 0, 10,
                      frame_beats(next, FrameOptions(), bench.rng()));
  if (cut.next_edge != cut.last_edge + 11)
    bench.fail("stimulus: the SOF came " + std::to_string(cut.next_edge - cut.last_edge) +
               " edges after the last pixel, planned 11");
  expect_abort(bench, record, cut.next_edge, "the frame cut by the SOF in the firing cycle of WATCHDOG 10");
  compare_counters(bench, "SOF in the firing cycle of WATCHDOG 10");
  expect_complete(bench, record + 1, "whose SOF came in the firing cycle");

  // WATCHDOG 33: lines 0 to 19 and ten pixels, 33 idle cycles, then an EOL
  // pixel, and a whole frame later
  bench.write_ok(ch_reg(0, kWatchdog), 33);
  record = bench.model().records(0);
  Beat eol;
  eol.data = static_cast<uint16_t>(bench.rng()());
  eol.eol = true;
  std::vector<Beat> after{eol};
  FrameOptions later;
  later.gap_before = 200;
  const std::vector<Beat> whole = frame_beats(texture_image(bench.rng(), kSide, kSide), later, bench.rng());
  after.insert(after.end(), whole.begin(), whole.end());
  cut = cut_frame(bench, texture_image(bench.rng(), kSide, kSide), 20, 10, 33, after);
  if (cut.next_edge != cut.last_edge + 34)
    bench.fail("stimulus: the EOL pixel came " + std::to_string(cut.next_edge - cut.last_edge) +
               " edges after the last pixel, planned 34");
  expect_abort(bench, record, cut.next_edge, "the frame cut before the EOL pixel in the firing cycle of WATCHDOG 33");
  compare_counters(bench, "EOL pixel in the firing cycle of WATCHDOG 33");
  expect_complete(bench, record + 1, "after the discarded EOL pixel");
}

// WATCHDOG of 1 and 2: one abort and one count per cut frame, and the next
// frame, two or 50 idle cycles after the cut frame's last pixel, handled as
// usual with its record and packet
HARNESS_TEST(watchdog_short_limit, 800000) {
  start(bench);
  ChannelSetup s;
  s.width = 2;
  s.height = 2;
  s.token_rate = 0xFFFF;
  s.watchdog = 1;
  setup_channel(bench, 0, s);

  for (uint32_t limit : {1u, 2u}) {
    bench.write_ok(ch_reg(0, kWatchdog), limit);
    for (uint32_t gap : {2u, 50u}) {
      const std::string what = "WATCHDOG " + std::to_string(limit) + ", SOF after " + std::to_string(gap) + " idle cycles";
      const uint32_t record = bench.model().records(0);
      const Image next = texture_image(bench.rng(), kSide, kSide);
      const Cut cut = cut_frame(bench, texture_image(bench.rng(), kSide, kSide), 20, 0, gap,
                                frame_beats(next, FrameOptions(), bench.rng()));
      if (cut.next_edge != cut.last_edge + gap + 1) bench.fail("stimulus: " + what + ": the SOF is off its cycle");
      expect_abort(bench, record, cut.last_edge + limit + 1, "the frame cut with " + what);
      compare_counters(bench, what);
      expect_complete(bench, record + 1, "after the cut with " + what);
    }
  }
}

}  // namespace harness
