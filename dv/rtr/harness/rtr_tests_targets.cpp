// Measured targets: no input stall under the payload mix, and the share and
// service bound of each input while one input floods
#include <cstdio>

#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

struct Source {
  uint16_t apid = 0;
  int min_words = 2;
  int max_words = 2;
  // cycles per packet, or per word when load is set
  uint64_t period = 0;
  double load = 0;
  uint64_t next = 0;
  int packets = 0;
};

void pace(Bench& bench, std::vector<Source>& sources) {
  for (int i = 0; i < kInputs; ++i) {
    Source& s = sources[static_cast<size_t>(i)];
    if (bench.cycle() < s.next) continue;
    const int span = s.max_words - s.min_words + 1;
    const int length = s.min_words + static_cast<int>(bench.rng()() % static_cast<uint64_t>(span));
    send_packet(bench, i, s.apid, length);
    ++s.packets;
    s.next += s.load > 0 ? static_cast<uint64_t>(length / s.load) : s.period;
  }
}

std::string percent(double v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "%.2f%%", 100 * v);
  return buf;
}

}  // namespace

// Zero input stalls over at least 1,000 packets per input: 26-word packets
// on input 0, packets of up to 104 words one per 129 cycles multicast on
// input 1, inputs 2 and 3 at 10% each, both outputs ready
RTR_TEST(throughput, 3000000) {
  start(bench, 0);
  const uint32_t both = (1u << kOutputs) - 1, last = 1u << (kOutputs - 1);
  const uint32_t dest[] = {1, both, last, both};
  for (int i = 0; i < kInputs; ++i) {
    bench.write(reg_route_match(i), route_match(static_cast<uint16_t>(0x70 + i), 0x7FF, true));
    bench.write(reg_route_dest(i), route_dest(1u << i, dest[i]));
  }
  std::vector<Source> sources(static_cast<size_t>(kInputs));
  sources[0] = {0x70, 26, 26, 129, 0, 0, 0};
  sources[1] = {0x71, 4, 104, 129, 0, 0, 0};
  for (int i = 2; i < kInputs; ++i) sources[static_cast<size_t>(i)] = {static_cast<uint16_t>(0x70 + i), 4, 20, 0, 0.1, 0, 0};
  for (int i = 0; i < kInputs; ++i) sources[static_cast<size_t>(i)].next = bench.cycle() + 5 + 37 * i;
  bench.clear_stats();
  bench.on_edge = [&] {
    bool more = false;
    for (const Source& s : sources) more = more || s.packets < 1000;
    if (more) pace(bench, sources);
  };
  const uint64_t begin = bench.cycle();
  bench.wait_until([&] {
    for (const Source& s : sources)
      if (s.packets < 1000) return false;
    return true;
  }, 2000000, "1,000 packets on every input");
  bench.on_edge = nullptr;
  bench.drain();
  const uint64_t cycles = bench.cycle() - begin;
  uint64_t stalls = 0;
  for (int i = 0; i < kInputs; ++i) {
    stalls += bench.stalls(i);
    bench.figure("input " + std::to_string(i) + ": " + std::to_string(sources[static_cast<size_t>(i)].packets) +
                 " packets, " + std::to_string(bench.words_accepted(i)) + " words, " + std::to_string(bench.stalls(i)) +
                 " stall cycles");
  }
  for (int o = 0; o < kOutputs; ++o) {
    uint64_t words = 0;
    for (const Sent& s : bench.sent(o)) words += static_cast<uint64_t>(s.length);
    bench.figure("output " + std::to_string(o) + ": " + percent(static_cast<double>(words) / cycles) + " of its cycles busy");
  }
  bench.figure("input stalls over " + std::to_string(cycles) + " cycles: " + std::to_string(stalls) + " (target 0)");
  if (stalls) bench.fail(std::to_string(stalls) + " input stall cycles under the payload mix");
  bench.finish();
}

// Input 0 floods both outputs with 256-word packets while the others offer
// less than their quantum share: none of them stalls or waits past the
// service bound. Then every input is backlogged and each gets its quantum
// share of each output within 5%, whatever its packet length.
RTR_TEST(fairness, 3000000) {
  start(bench);
  bench.set_service_check(true);
  bench.clear_stats();
  std::vector<Source> sources(static_cast<size_t>(kInputs));
  for (int i = 1; i < kInputs; ++i) sources[static_cast<size_t>(i)] = {0x60, 64, 64, 320, 0, 0, 0};
  for (int i = 1; i < kInputs; ++i) sources[static_cast<size_t>(i)].next = bench.cycle() + 100 * static_cast<uint64_t>(i);
  sources[0].next = ~uint64_t{0};
  bench.on_edge = [&] {
    if (bench.input_backlog(0) < 300) send_packet(bench, 0, 0x60, 256);
    pace(bench, sources);
  };
  bench.run(60000);
  bench.on_edge = nullptr;
  for (int i = 1; i < kInputs; ++i) {
    bench.figure("flood on input 0: input " + std::to_string(i) + " stalled " + std::to_string(bench.stalls(i)) +
                 " cycles over " + std::to_string(sources[static_cast<size_t>(i)].packets) + " packets (target 0)");
    if (bench.stalls(i)) bench.fail("input " + std::to_string(i) + " stalled while input 0 floods");
  }
  bench.figure("worst wait against the service bound " + percent(bench.worst_service_ratio()) + " over " +
               std::to_string(bench.service_samples()) + " packets (target at most 100%)");
  bench.require(bench.service_samples() > 200, "stimulus: too few packets under the service check");
  bench.drain();
  bench.finish();

  // every input backlogged, with lengths that leave part of each quantum to
  // carry over to the next turn
  start(bench);
  bench.set_service_check(true);
  const int lengths[] = {200, 99, 150, 50};
  const int quanta[] = {256, 512, 768, 1024};
  const int small_quanta[] = {256, 768};
  bench.write(kRegInEnable, 0);
  double total = 0;
  for (int i = 0; i < kInputs; ++i) {
    const int q = kInputs == 2 ? small_quanta[i] : quanta[i];
    bench.write_expect(reg_max_words(i), static_cast<uint32_t>(lengths[i]), false);
    for (int o = 0; o < kOutputs; ++o) bench.write(reg_quantum(i, o), static_cast<uint32_t>(q));
    total += q;
  }
  bench.write(kRegInEnable, (1u << kInputs) - 1);
  bench.on_edge = [&] {
    for (int i = 0; i < kInputs; ++i)
      if (bench.input_backlog(i) < 600) send_packet(bench, i, 0x60, lengths[i]);
  };
  bench.run(5000);
  const uint64_t from = bench.cycle(), window = 300000;
  bench.run(window);
  bench.on_edge = nullptr;
  std::string unfair;
  for (int o = 0; o < kOutputs; ++o) {
    std::vector<uint64_t> words(static_cast<size_t>(kInputs));
    uint64_t all = 0;
    for (const Sent& s : bench.sent(o))
      if (s.first_edge >= from && s.first_edge < from + window) {
        words[static_cast<size_t>(s.input)] += static_cast<uint64_t>(s.length);
        all += static_cast<uint64_t>(s.length);
      }
    for (int i = 0; i < kInputs; ++i) {
      const double expect = (kInputs == 2 ? small_quanta[i] : quanta[i]) / total;
      const double seen = all ? static_cast<double>(words[static_cast<size_t>(i)]) / all : 0;
      bench.figure("backlogged, output " + std::to_string(o) + ", input " + std::to_string(i) + ": share " +
                   percent(seen) + ", quantum share " + percent(expect) + " (target within 5%)");
      if ((seen < expect * 0.95 || seen > expect * 1.05) && unfair.empty())
        unfair = "input " + std::to_string(i) + " got " + percent(seen) + " of output " + std::to_string(o) +
                 ", quantum share " + percent(expect);
    }
  }
  if (!unfair.empty()) bench.fail(unfair);
  bench.drain();
  bench.finish();
}

}  // namespace rtrdv
