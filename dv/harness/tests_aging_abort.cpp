// Top-level test of the aging hold-off with aborted frames
#include <string>

#include "tests.h"

namespace harness {

void clear_partition(Bench& bench, int ch);

namespace {

constexpr uint32_t kCtrl = 0x00;
constexpr uint32_t kStatus = 0x04;
constexpr uint32_t kPartition = 0x0C;
constexpr uint32_t kAging = 0xAC;
constexpr uint32_t kSwapBit = 8;
constexpr uint32_t kWatchdog = 4000;

enum class Ending { Complete, ShortLine, SofInFrame, Watchdog, NoRecord };

const char* ending_name(Ending e) {
  switch (e) {
    case Ending::Complete: return "complete";
    case Ending::ShortLine: return "short line";
    case Ending::SofInFrame: return "SOF in frame";
    case Ending::Watchdog: return "watchdog";
    case Ending::NoRecord: return "aborted without record";
  }
  return "";
}

struct AgingAbort {
  Bench& bench;
  ChannelSetup setup;
  // a frame cut short by SOF_IN_FRAME ends only when the next one starts
  bool open_frame = false;
  // record number of the next frame that gets a record
  uint32_t next_record = 0;

  uint32_t swaps() { return bench.model().apb_expect(ch_reg(0, kAging)).value & 0xFFFF; }
  uint32_t deferred() { return bench.model().apb_expect(ch_reg(0, kAging)).value >> 16; }

  // Shadow inserts of one frame as the model has them; -1 without tiles
  int shadow_of(uint32_t frame_no) {
    int seen = -1;
    for (const auto& t : bench.model().trace(0))
      if (t.frame_no == frame_no) seen = t.shadow_on ? 1 : 0;
    return seen;
  }

  // Sends one 32x32 frame, optionally after a SWAP write, and returns its record number
  uint32_t frame(Ending ending, bool swap = false) {
    if (swap) {
      bench.wait_until([&] { return bench.pixels_idle(0); }, 400000, "channel 0 pixels before the SWAP write");
      bench.run(8);
      bench.write_ok(ch_reg(0, kCtrl), ctrl_value(setup, true) | kSwapBit);
    }
    const uint32_t frame_no = next_record;
    if (ending != Ending::NoRecord) ++next_record;
    const Image img = random_image(bench.rng(), 32, 32);
    FrameOptions opt;
    switch (ending) {
      case Ending::Complete:
        break;
      case Ending::ShortLine:
        opt.defect = Defect::ShortLine;
        opt.defect_x = 7;
        opt.defect_y = 16 + static_cast<int>(bench.rng()() % 16);
        break;
      case Ending::SofInFrame:
      case Ending::Watchdog:
        opt.defect = Defect::SofInFrame;
        opt.defect_x = static_cast<int>(bench.rng()() % 32);
        opt.defect_y = 16 + static_cast<int>(bench.rng()() % 16);
        break;
      case Ending::NoRecord:
        opt.defect = Defect::ShortLine;
        opt.defect_x = 3;
        opt.defect_y = 9;
        break;
    }
    send(bench, 0, img, opt);
    open_frame = ending == Ending::SofInFrame;
    if (ending == Ending::Watchdog) {
      bench.wait_until([&] { return bench.pixels_idle(0); }, 400000, "channel 0 pixels before the watchdog");
      bench.run(kWatchdog + 64);
    }
    return frame_no;
  }

  // Drains, checks registers, SRAM and STATUS.SHADOW_ON against the model
  void check() {
    bench.require(!open_frame, "stimulus: checked with a frame still open");
    finish(bench);
    bench.apb_read(ch_reg(0, kStatus));
    bench.require(bench.model().records(0) == next_record, "stimulus: records do not match the frames sent");
  }

  void expect_shadow(uint32_t frame_no, bool on, const std::string& what) {
    const int seen = shadow_of(frame_no);
    bench.require(seen >= 0, "stimulus: frame " + std::to_string(frame_no) + " has no tiles (" + what + ")");
    bench.require((seen == 1) == on, "stimulus: model has shadow inserts " + std::string(seen ? "on" : "off") +
                                         " in frame " + std::to_string(frame_no) + " (" + what + ")");
  }

  void expect_watchdog(uint32_t frame_no) {
    bool seen = false;
    for (const auto& summary : bench.model().summaries(0))
      if (summary.frame_no == frame_no) seen = summary.rec.watchdog;
    bench.require(seen, "stimulus: frame " + std::to_string(frame_no) + " was not aborted by the watchdog");
  }

  void configure(int part_size) {
    setup.part_size = part_size;
    setup_channel(bench, 0, setup);
    next_record = bench.model().records(0);
  }
};

}  // namespace

// A camera that aborts frames in the hold-off keeps shadow inserts off until
// HOLD frames have ended complete. Frames of 32x32 pixels with a partition
// of 1024 words give HOLD = 1, with 2048 words HOLD = 2.
HARNESS_TEST(aging_abort, 600000) {
  start(bench);
  AgingAbort t{bench, ChannelSetup{}};
  t.setup.width = 2;
  t.setup.height = 2;
  t.setup.aging = true;
  t.setup.part_base = 0;
  t.setup.token_rate = 0xFFFF;
  t.setup.watchdog = kWatchdog;
  t.configure(0);

  // HOLD = 1, the example of the specification
  t.frame(Ending::Complete);
  t.frame(Ending::Complete);
  t.check();
  const uint32_t k = t.frame(Ending::ShortLine, true);
  t.check();
  bench.require(t.swaps() == 1, "stimulus: no swap at frame k");
  t.expect_shadow(k, false, "swap frame");
  const uint32_t k1 = t.frame(Ending::Complete);
  t.check();
  t.expect_shadow(k1, false, "complete frame after an aborted swap frame");
  const uint32_t k2 = t.frame(Ending::ShortLine);
  t.check();
  t.expect_shadow(k2, true, "frame after the first complete frame");

  // HOLD = 1, a swap at each kind of aborted frame and a deferred SWAP in the hold-off
  const Ending kinds[] = {Ending::SofInFrame, Ending::ShortLine, Ending::Watchdog};
  for (Ending kind : kinds) {
    const std::string name = ending_name(kind);
    const uint32_t swaps_before = t.swaps();
    const uint32_t deferred_before = t.deferred();
    const uint32_t s = t.frame(kind, true);
    t.frame(Ending::NoRecord);
    const uint32_t r = t.frame(Ending::ShortLine, true);
    t.check();
    bench.require(t.swaps() == swaps_before + 1 && t.deferred() == deferred_before + 1,
                  "stimulus: " + name + ", swap or deferral missing");
    t.expect_shadow(s, false, name + ", swap frame");
    t.expect_shadow(r, false, name + ", aborted frame in the hold-off");
    if (kind == Ending::Watchdog) t.expect_watchdog(s);
    const uint32_t c = t.frame(Ending::Complete);
    t.check();
    t.expect_shadow(c, false, name + ", first complete frame");
    const uint32_t d = t.frame(Ending::SofInFrame);
    const uint32_t e = t.frame(Ending::Complete);
    const uint32_t f = t.frame(Ending::ShortLine);
    t.check();
    bench.require(t.swaps() == swaps_before + 2, "stimulus: " + name + ", deferred swap not taken");
    t.expect_shadow(d, false, name + ", deferred swap frame");
    t.expect_shadow(e, false, name + ", complete frame after the deferred swap");
    t.expect_shadow(f, true, name + ", after the hold-off");
  }
  readback_touched(bench, 0);
  finish(bench);

  // HOLD = 2 on a partition of 2048 words
  disable_channel(bench, 0);
  bench.write_ok(ch_reg(0, kPartition), 0u | (1u << 8));
  clear_partition(bench, 0);
  t.configure(1);
  t.frame(Ending::Complete);
  t.frame(Ending::Complete);
  t.check();

  // swap at a complete frame, then aborted, complete, aborted, complete
  const uint32_t a = t.frame(Ending::Complete, true);
  const uint32_t a1 = t.frame(Ending::ShortLine);
  t.check();
  t.expect_shadow(a1, false, "HOLD 2, aborted second frame");
  const uint32_t a2 = t.frame(Ending::Complete);
  t.check();
  t.expect_shadow(a2, false, "HOLD 2, one complete frame after the swap frame");
  const uint32_t a3 = t.frame(Ending::SofInFrame);
  const uint32_t a4 = t.frame(Ending::Complete);
  t.check();
  t.expect_shadow(a3, true, "HOLD 2, after two complete frames");
  t.expect_shadow(a4, true, "HOLD 2, shadow inserts stay on");
  t.expect_shadow(a, false, "HOLD 2, swap frame");

  // swap at an aborted frame, aborts only, then SWAP requests join the deferral
  const uint32_t swaps_before = t.swaps();
  const uint32_t b = t.frame(Ending::Watchdog, true);
  t.frame(Ending::ShortLine, true);
  t.frame(Ending::SofInFrame);
  t.frame(Ending::ShortLine);
  t.check();
  bench.require(t.swaps() == swaps_before + 1, "stimulus: HOLD 2, swaps while only aborted frames came");
  const uint32_t b1 = t.frame(Ending::Complete, true);
  t.check();
  t.expect_shadow(b1, false, "HOLD 2, first complete frame");
  const uint32_t b2 = t.frame(Ending::Complete);
  t.check();
  t.expect_shadow(b2, false, "HOLD 2, second complete frame");
  bench.require(t.swaps() == swaps_before + 1, "stimulus: HOLD 2, deferred swap taken early");
  const uint32_t b3 = t.frame(Ending::ShortLine);
  t.check();
  bench.require(t.swaps() == swaps_before + 2, "stimulus: HOLD 2, deferred swap not taken after the hold-off");
  t.expect_shadow(b3, false, "HOLD 2, deferred swap frame");
  t.expect_shadow(b, false, "HOLD 2, swap at a watchdog abort");
  t.expect_watchdog(b);

  // PERIOD counts aborted frames with a record
  t.setup.period = 3;
  const uint32_t period_swaps = t.swaps();
  const uint32_t period_deferred = t.deferred();
  bench.write_ok(ch_reg(0, kCtrl), ctrl_value(t.setup, true));
  for (int f = 0; f < 12; ++f) {
    const Ending kind = f % 4 == 3 ? Ending::Complete : (f % 2 ? Ending::SofInFrame : Ending::ShortLine);
    t.frame(kind);
  }
  t.frame(Ending::Complete);
  t.check();
  bench.require(t.swaps() == period_swaps + 1 && t.deferred() == period_deferred + 2,
                "stimulus: PERIOD over aborted frames gave " + std::to_string(t.swaps() - period_swaps) +
                    " swaps and " + std::to_string(t.deferred() - period_deferred) + " deferrals");
  readback_touched(bench, 0);
  finish(bench);
  bench.note("HOLD 2: swaps " + std::to_string(t.swaps()) + ", deferred " + std::to_string(t.deferred()));
}

}  // namespace harness
