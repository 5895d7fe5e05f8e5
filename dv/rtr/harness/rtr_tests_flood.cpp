// Inputs at their quantum share beside a flood, and a flush beside a busy output
#include <cstdio>

#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

std::string percent(double v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "%.2f%%", 100 * v);
  return buf;
}

// Packets of even length at a set share of one word per cycle, from their
// own generator so that two runs offer the same traffic
struct Paced {
  std::mt19937_64 rng;
  double load = 0;
  int min_words = 2;
  int max_words = 2;
  uint16_t apid = 0;
  uint64_t next = 0;
  uint32_t serial = 0;
  int packets = 0;
};

void pace(Bench& bench, int input, Paced& s) {
  if (s.load <= 0 || bench.cycle() < s.next) return;
  const int pairs = (s.max_words - s.min_words) / 2 + 1;
  const int length = s.min_words + 2 * static_cast<int>(s.rng() % static_cast<uint64_t>(pairs));
  bench.send(input, framed(make_packet(s.rng, input, s.serial++, s.apid, length)));
  ++s.packets;
  s.next += static_cast<uint64_t>(length / s.load);
}

}  // namespace

// Input 0 floods both outputs with 256-word packets at full rate while every
// other input offers exactly its quantum share, first in 64-word packets and
// then in even lengths of 4 to 256 words. None of them may stall, and no
// packet may wait past the service bound.
RTR_TEST(flood_share, 3000000) {
  const double share = 1.0 / kInputs;
  const uint64_t phase = 60000;
  // The small ring holds one largest packet beside the room kept for the
  // next, so its random lengths stop at 128 words.
  const int longest = kRingWords / 2;
  uint64_t stalled = 0;
  for (int step = 0; step < 2; ++step) {
    start(bench);
    bench.set_service_check(true);
    bench.clear_stats();
    std::vector<Paced> sources(static_cast<size_t>(kInputs));
    for (int i = 1; i < kInputs; ++i) {
      Paced& s = sources[static_cast<size_t>(i)];
      s.rng.seed(bench.rng()());
      s.load = share;
      s.min_words = step == 0 ? 64 : 4;
      s.max_words = step == 0 ? 64 : longest;
      s.apid = 0x68;
      s.next = bench.cycle() + 50 * static_cast<uint64_t>(i);
    }
    bench.on_edge = [&] {
      if (bench.input_backlog(0) < 300) send_packet(bench, 0, 0x68, 256);
      for (int i = 1; i < kInputs; ++i) pace(bench, i, sources[static_cast<size_t>(i)]);
    };
    const uint64_t begin = bench.cycle();
    bench.run(phase);
    bench.on_edge = nullptr;

    const std::string name = step == 0 ? "64-word packets" : "even lengths of 4 to " + std::to_string(longest) + " words";
    for (int i = 1; i < kInputs; ++i) {
      uint64_t words[kOutputs] = {};
      for (int o = 0; o < kOutputs; ++o)
        for (const Sent& s : bench.sent(o))
          if (s.input == i && s.first_edge >= begin) words[o] += static_cast<uint64_t>(s.length);
      std::string line = "flood on input 0, " + name + ": input " + std::to_string(i) + " offered " +
                         percent(share) + ", stalled " + std::to_string(bench.stalls(i)) + " cycles over " +
                         std::to_string(sources[static_cast<size_t>(i)].packets) + " packets (target 0)";
      for (int o = 0; o < kOutputs; ++o)
        line += ", output " + std::to_string(o) + " carried " + percent(static_cast<double>(words[o]) / phase);
      bench.figure(line);
      stalled += bench.stalls(i);
    }
    bench.figure("flood on input 0, " + name + ": worst wait " + percent(bench.worst_service_ratio()) +
                 " of the service bound over " + std::to_string(bench.service_samples()) +
                 " packets (target at most 100%)");
    bench.require(bench.service_samples() > 200, "stimulus: too few packets under the service check");
    if (stalled) bench.fail("an input at its quantum share stalled while input 0 floods");
    bench.drain();
    bench.finish();
  }
}

// Output 1's ready stuck low under multicast traffic while a burst of short
// packets for output 1 alone fills the last input's queue. The flush at the
// hold-off limit must give that queue its room back within the bound (16
// cycles to mark, 16 to release, 4 to show at rin_tready), and output 0's
// rate must stay within 5% of a run in which output 1 is ready.
RTR_TEST(flush_beside, 3000000) {
  const uint64_t window = 20000;
  const uint32_t limit = 2000;
  const int burst_input = kInputs - 1;
  const uint16_t burst_apid = 0x6F;
  double rates[2] = {};
  uint64_t room_after = 0;
  if (kOutputs < 2) bench.fail("the test needs two outputs");
  for (int run = 0; run < 2; ++run) {
    start(bench);
    bench.write(reg_route_match(0), route_match(burst_apid, 0x7FF, true));
    bench.write(reg_route_dest(0), route_dest(1u << burst_input, 2));
    bench.write(reg_holdoff(1), limit);
    std::vector<Paced> sources(static_cast<size_t>(kInputs));
    for (int i = 0; i < burst_input; ++i) {
      Paced& s = sources[static_cast<size_t>(i)];
      s.rng.seed(101 + static_cast<uint64_t>(i));
      s.load = 0.18;
      s.min_words = 2;
      s.max_words = 120;
      s.apid = 0x69;
      s.next = bench.cycle() + 17 * static_cast<uint64_t>(i);
    }
    bench.clear_stats();
    const uint64_t begin = bench.cycle() + 200;
    const uint64_t burst_at = begin + limit - 400;
    const uint64_t burst_packets = kQueueEntries + 4;
    uint64_t admitted = 0, seventeenth = 0;
    bench.on_edge = [&] {
      for (int i = 0; i < burst_input; ++i) pace(bench, i, sources[static_cast<size_t>(i)]);
      if (bench.cycle() == burst_at)
        for (uint64_t n = 0; n < burst_packets; ++n) send_packet(bench, burst_input, burst_apid, 4);
      // the first word of the packet past a full queue
      if (bench.model().packets_queued(burst_input) > admitted) {
        admitted = bench.model().packets_queued(burst_input);
        if (admitted == kQueueEntries + 1) seventeenth = bench.model().queue(burst_input).back()->first_edge;
      }
    };
    bench.run(200);
    if (run == 1) bench.set_sink(1, [](uint64_t) { return false; });
    bench.run(window);
    bench.set_sink(1, nullptr);
    bench.on_edge = nullptr;

    for (const Sent& s : bench.sent(0))
      if (s.first_edge >= begin && s.first_edge < begin + window) rates[run] += s.length;
    rates[run] /= static_cast<double>(window);
    for (int i = 0; i < burst_input; ++i)
      if (bench.stalls(i) != 0)
        bench.fail("input " + std::to_string(i) + " stalled " + std::to_string(bench.stalls(i)) + " cycles" +
                   (run ? " with output 1 stuck" : " with both outputs ready"));
    if (run == 1) {
      bench.require(bench.model().counter(reg_flushes(1)) == 1, "one flush of output 1");
      const uint64_t flush = bench.model().flush_edge(1);
      if (seventeenth == 0 || seventeenth <= flush)
        bench.fail("stimulus: the burst's queue was not full at the flush");
      room_after = seventeenth - flush;
    }
    bench.finish();
  }

  const double change = rates[1] / rates[0] - 1;
  char text[200];
  std::snprintf(text, sizeof text,
                "output 0 rate %.4f words per cycle with output 1 ready, %.4f with output 1 stuck (%+.2f%%, target "
                "within 5%%)",
                rates[0], rates[1], 100 * change);
  bench.figure(text);
  bench.figure("flush of output 1 to the first word taken past input " + std::to_string(burst_input) +
               "'s full queue: " + std::to_string(room_after) + " cycles (target at most 37)");
  if (room_after > 37)
    bench.fail("input " + std::to_string(burst_input) + "'s queue held its room " + std::to_string(room_after) +
               " cycles after the flush");
  if (change > 0.05 || change < -0.05) bench.fail(std::string("output 0's rate moved more than 5%: ") + text);
}

}  // namespace rtrdv
