// Output rates, back-to-back packets, first-word latency, full queues and rings
#include <cstdio>

#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

std::function<bool(uint64_t)> stuck_low() {
  return [](uint64_t) { return false; };
}

std::string rate(uint64_t words, uint64_t cycles) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "%.3f", cycles ? static_cast<double>(words) / static_cast<double>(cycles) : 0.0);
  return buf;
}

}  // namespace

// Multicast with the two outputs at different rates
RTR_TEST(multicast_rates, 3000000) {
  start(bench);
  bench.set_sink(0, random_sink(bench, 0.95));
  bench.set_sink(1, random_sink(bench, 0.35));
  const uint64_t begin = bench.cycle();
  for (int n = 0; n < 80; ++n)
    for (int i = 0; i < kInputs; ++i) send_packet(bench, i, 0x30, random_length(bench, 128), 0.05);
  bench.drain();
  const uint64_t cycles = bench.cycle() - begin;
  uint64_t words[kOutputs] = {};
  for (int o = 0; o < kOutputs; ++o)
    for (const Sent& s : bench.sent(o)) words[o] += static_cast<uint64_t>(s.length);
  bench.require(whole_packets(bench, 0) == 80u * kInputs && whole_packets(bench, 1) == 80u * kInputs,
                "every multicast packet on both outputs");
  bench.figure("multicast words per cycle, output 0 at 95% ready " + rate(words[0], cycles) + ", output 1 at 35% " +
               rate(words[1], cycles));
  bench.finish();
}

// Odd and even lengths back to back from a backlogged input: each packet
// takes at most L + (L mod 2) cycles at an output whose ready stays high (P4)
RTR_TEST(back_to_back, 2000000) {
  start(bench);
  for (int o = 0; o < kOutputs; ++o) bench.write(reg_quantum(0, o), 4000);
  // a short MAX_WORDS keeps the small ring ahead of the output
  bench.write(kRegInEnable, 0);
  bench.write_expect(reg_max_words(0), 40, false);
  bench.write(kRegInEnable, (1u << kInputs) - 1);
  bench.set_sinks(stuck_low());
  std::vector<int> lengths;
  for (int n = 0; n < 400; ++n) lengths.push_back(4 + static_cast<int>(bench.rng()() % 37));
  for (int L : lengths) send_packet(bench, 0, 0x30, L);
  // build a backlog, then let every output run
  bench.run(600);
  bench.set_sinks(nullptr);
  bench.drain();
  for (int o = 0; o < kOutputs; ++o) {
    const auto& sent = bench.sent(o);
    uint64_t checked = 0, cycles = 0, words = 0, odd = 0, odd_with_gap = 0, late = 0;
    std::string first_late;
    for (size_t k = 0; k + 1 < sent.size(); ++k) {
      const Sent& a = sent[k];
      const Sent& b = sent[k + 1];
      // only packets that were queued, within the latency limit of their
      // last word, when the one before them began
      if (b.input_last_edge + kLatencyLimit > a.first_edge) continue;
      const uint64_t bound = static_cast<uint64_t>(a.length + a.length % 2);
      const uint64_t seen = b.first_edge - a.first_edge;
      if (seen < static_cast<uint64_t>(a.length))
        bench.fail("output " + std::to_string(o) + ": next first word inside a packet of " + std::to_string(a.length) +
                   " words");
      if (seen > bound && late++ == 0)
        first_late = "packet " + std::to_string(k) + " of " + std::to_string(a.length) + " words took " +
                     std::to_string(seen) + " cycles to the next first word, expected at most " + std::to_string(bound);
      ++checked;
      cycles += seen;
      words += static_cast<uint64_t>(a.length);
      if (a.length % 2) {
        ++odd;
        odd_with_gap += seen > static_cast<uint64_t>(a.length);
      }
    }
    bench.figure("output " + std::to_string(o) + ": " + std::to_string(checked) +
                 " back-to-back packets of 4 to 40 words within L + (L mod 2) cycles, " + rate(words, cycles) +
                 " words per cycle, " + std::to_string(odd_with_gap) + " of " + std::to_string(odd) +
                 " odd lengths with the idle cycle, " + std::to_string(late) + " over the bound (target 0)");
    bench.require(checked > 300, "stimulus: too few back-to-back packets at output " + std::to_string(o));
    if (late)
      bench.fail("output " + std::to_string(o) + ": " + std::to_string(late) + " of " + std::to_string(checked) +
                 " packets over L + (L mod 2) cycles, the first: " + first_late);
  }
  bench.finish();
}

// First word within 10 cycles of the last input word at an idle output
RTR_TEST(latency, 400000) {
  start(bench);
  for (int n = 0; n < 40; ++n) {
    const int input = n % kInputs;
    send_packet(bench, input, 0x30, 2 + n % 30, n % 3 ? 0.3 : 0.0);
    bench.drain();
  }
  bench.finish();
  bench.require(bench.latency_samples() >= 40u, "stimulus: too few latency samples");
  bench.figure("first-word latency at an idle output, worst " + std::to_string(bench.max_latency()) +
               " cycles over " + std::to_string(bench.latency_samples()) + " packets (limit 10)");
}

// Review case P2: with 15 entries valid, a 2-word packet takes the last
// entry at its first word and the next first word sees rin_tready low
RTR_TEST(full_queue, 400000) {
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  bench.set_sinks(stuck_low());
  for (int round = 0; round < 2; ++round) {
    const uint64_t queued = bench.model().packets_queued(0);
    for (int n = 0; n < kQueueEntries + 2; ++n) send_packet(bench, 0, 0x30, 2);
    bench.wait_until([&] { return bench.model().packets_queued(0) == queued + kQueueEntries; }, 2000,
                     "16 packets queued");
    bench.run(300);
    if (bench.model().packets_queued(0) != queued + kQueueEntries || bench.ready_in(0))
      bench.fail("a 2-word packet admitted with 16 entries held, or rin_tready high (" +
                 std::to_string(bench.model().packets_queued(0) - queued) + " queued)");
    // another input is not held by input 0's queue
    if (kInputs > 1) {
      bench.write(kRegOutEnable, (1u << kOutputs) - 1);
      send_packet(bench, 1, 0x30, 6);
      bench.wait_until([&] { return bench.input_idle(1); }, 200, "input 1 to take its packet");
    }
    bench.set_sinks(round ? random_sink(bench, 0.5) : nullptr);
    bench.drain();
    bench.set_sinks(stuck_low());
  }
  bench.set_sinks(nullptr);
  bench.finish();
}

// Full rings: packets of MAX_WORDS until ceil(MAX_WORDS / 2) ring words are
// no longer free, on every input at once; with a short MAX_WORDS the queue
// fills first
RTR_TEST(full_ring, 1500000) {
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  bench.set_sinks(stuck_low());
  struct Case {
    int max_words;
    int length;
    int admitted;
  };
  const Case cases[] = {{256, 256, kRingWords / 128},
                        {100, 100, (kRingWords - 50) / 50 + 1},
                        {99, 99, (kRingWords - 50) / 50 + 1},
                        {100, 7, kQueueEntries}};
  for (const Case& c : cases) {
    bench.write(kRegInEnable, 0);
    for (int i = 0; i < kInputs; ++i) bench.write_expect(reg_max_words(i), static_cast<uint32_t>(c.max_words), false);
    bench.write(kRegInEnable, (1u << kInputs) - 1);
    for (int i = 0; i < kInputs; ++i)
      for (int n = 0; n < c.admitted + 2; ++n) send_packet(bench, i, 0x30, c.length);
    bench.run(static_cast<uint64_t>(c.length * (c.admitted + 1) + 400));
    for (int i = 0; i < kInputs; ++i) {
      const uint64_t queued = bench.model().packets_queued(i);
      if (queued != static_cast<uint64_t>(c.admitted) || bench.ready_in(i))
        bench.fail("input " + std::to_string(i) + " admitted " + std::to_string(queued) + " packets of " +
                   std::to_string(c.length) + " words at MAX_WORDS " + std::to_string(c.max_words) + ", expected " +
                   std::to_string(c.admitted) + " and then rin_tready low");
    }
    bench.set_sinks(nullptr);
    bench.drain();
    bench.set_sinks(stuck_low());
    bench.reset();
    bench.write(kRegErrEnable, 0x3F);
    bench.write(kRegDefaultRoute, 0x55 & ((1u << (2 * kInputs)) - 1));
    bench.write(kRegOutEnable, (1u << kOutputs) - 1);
  }
  bench.set_sinks(nullptr);
  bench.write(kRegInEnable, (1u << kInputs) - 1);
  send_packet(bench, 0, 0x30, 10);
  bench.finish();
}

}  // namespace rtrdv
