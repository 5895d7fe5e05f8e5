// Hold-off flushes, closed outputs and re-enabling
#include <cstdio>

#include "rtr_bits.h"
#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

// Packets at a set share of one word per cycle, from their own generator so
// that two runs offer the same traffic
struct Offered {
  std::mt19937_64 rng;
  double load;
  int max_words;
  uint64_t next = 0;
  uint32_t serial = 0;
};

void offer(Bench& bench, std::vector<Offered>& sources, uint16_t apid) {
  for (int i = 0; i < kInputs; ++i) {
    Offered& s = sources[static_cast<size_t>(i)];
    if (bench.cycle() < s.next || !bench.input_idle(i)) continue;
    const int length = 2 + static_cast<int>(s.rng() % static_cast<uint64_t>(s.max_words - 1));
    const std::vector<uint32_t> words = make_packet(s.rng, i, s.serial++, apid, length);
    bench.send(i, framed(words));
    s.next = bench.cycle() + static_cast<uint64_t>(length / s.load);
  }
}

std::vector<Offered> sources(uint64_t seed, double load, int max_words) {
  std::vector<Offered> v;
  for (int i = 0; i < kInputs; ++i) v.push_back({std::mt19937_64(seed + static_cast<uint64_t>(i)), load, max_words, 0, 0});
  return v;
}

uint64_t words_between(const Bench& bench, int output, uint64_t from, uint64_t to) {
  uint64_t words = 0;
  for (const Sent& s : bench.sent(output))
    if (s.first_edge >= from && s.first_edge < to) words += static_cast<uint64_t>(s.length);
  return words;
}

}  // namespace

// Output 1's ready stuck low for 20,000 cycles under multicast traffic:
// output 0 keeps within 5% of its rate without the stall, every waiting
// packet is released and no input stalls (P1)
RTR_TEST(holdoff_flush, 3000000) {
  const uint64_t window = 20000;
  double rates[2] = {};
  for (int run = 0; run < 2; ++run) {
    start(bench);
    bench.write(reg_holdoff(1), 1000);
    std::vector<Offered> src = sources(77, 0.18, 120);
    bench.clear_stats();
    const uint64_t begin = bench.cycle() + 200;
    bench.on_edge = [&] { offer(bench, src, 0x61); };
    bench.run(200);
    if (run == 1) bench.set_sink(1, [](uint64_t) { return false; });
    bench.run(window);
    bench.set_sink(1, nullptr);
    bench.on_edge = nullptr;
    rates[run] = static_cast<double>(words_between(bench, 0, begin, begin + window)) / window;
    for (int i = 0; i < kInputs; ++i)
      if (bench.stalls(i) != 0)
        bench.fail("input " + std::to_string(i) + " stalled " + std::to_string(bench.stalls(i)) + " cycles" +
                   (run ? " with output 1 stuck" : " with both outputs ready"));
    bench.finish();
    if (run == 1) {
      bench.require(bench.model().counter(reg_flushes(1)) == 1, "one flush of output 1");
      bench.require(bench.model().counter(reg_flushed(1)) > 20, "stimulus: few packets flushed at output 1");
    }
  }
  const double change = rates[1] / rates[0] - 1;
  char text[160];
  std::snprintf(text, sizeof text, "output 0 rate %.4f words per cycle without the stall, %.4f with output 1 stuck (%+.2f%%, target within 5%%)",
                rates[0], rates[1], 100 * change);
  bench.figure(text);
  if (change > 0.05 || change < -0.05) bench.fail(std::string("output 0's rate moved more than 5%: ") + text);
}

// The only output stuck for 20,000 cycles: a flush releases every waiting
// packet, the inputs go on, and the output resumes when its word is taken
RTR_TEST(holdoff_single, 3000000) {
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  bench.write(reg_holdoff(0), 1500);
  std::vector<Offered> src = sources(91, 0.06, 60);
  bench.on_edge = [&] { offer(bench, src, 0x62); };
  bench.run(500);
  bench.set_sink(0, [](uint64_t) { return false; });
  // a higher limit written in the stall counts from where the count stands
  bench.run(800);
  bench.write(reg_holdoff(0), 3000);
  bench.run(1800);
  bench.require(bench.model().counter(reg_flushes(0)) == 0, "stimulus: flushed before the raised limit");
  bench.clear_stats();
  bench.run(20000);
  for (int i = 0; i < kInputs; ++i)
    if (bench.stalls(i) != 0)
      bench.fail("input " + std::to_string(i) + " stalled " + std::to_string(bench.stalls(i)) +
                 " cycles behind a flushed output");
  const size_t before = bench.sent(0).size();
  bench.set_sink(0, random_sink(bench, 0.7));
  bench.run(5000);
  bench.on_edge = nullptr;
  bench.set_sink(0, nullptr);
  bench.finish();
  bench.require(bench.model().counter(reg_flushes(0)) == 1, "one flush");
  bench.require(whole_packets(bench, 0, before) >= 10, "stimulus: few packets after the output resumed");
}

// Every waiting packet of a flushed output is marked within 16 cycles of
// the limit and leaves within 16 more: full queues on every input give
// back their room in time
RTR_TEST(flush_release, 600000) {
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  bench.set_sink(0, [](uint64_t) { return false; });
  const uint32_t limit = 3000;
  bench.write(reg_holdoff(0), limit);
  for (int i = 0; i < kInputs; ++i)
    for (int n = 0; n < kQueueEntries + 1; ++n) send_packet(bench, i, 0x63, 3 + n % 5);
  bench.wait_until([&] { return bench.model().flushing(0); }, limit + 2000, "the flush");
  const uint64_t flush = bench.model().flush_edge(0);
  for (int i = 0; i < kInputs; ++i)
    bench.require(bench.model().packets_queued(static_cast<int>(i)) == static_cast<uint64_t>(kQueueEntries),
                  "stimulus: queue of input " + std::to_string(i) + " not full at the flush");
  uint64_t worst = 0;
  for (int i = 0; i < kInputs; ++i) {
    bench.wait_until([&] { return bench.input_idle(i); }, 200, "input " + std::to_string(i) + " to take its packet");
  }
  for (int i = 0; i < kInputs; ++i) {
    // the 17th packet's first word was accepted once room showed
    const uint64_t taken = bench.last_word_edge(i) - static_cast<uint64_t>(3 + kQueueEntries % 5) + 1;
    worst = std::max(worst, taken - flush);
  }
  bench.figure("flush at the limit to the last input taking its next packet: " + std::to_string(worst) +
               " cycles (bound 16 + 16 + 4, and the accepting edge)");
  if (worst > 37) bench.fail("a queue held its room " + std::to_string(worst) + " cycles after the flush");
  bench.set_sink(0, nullptr);
  bench.finish();
}

// Review case P1: an output disabled at every offset from -4 to +4 cycles
// around the edge that accepts a packet's last word. The packet's entry
// must be released, or the input would stall for good.
RTR_TEST(disable_offsets, 1500000) {
  const int closing = kOutputs - 1;
  for (int offset = -4; offset <= 4; ++offset) {
    start(bench);
    bench.set_sinks(random_sink(bench, 0.8));
    send_packet(bench, 0, 0x64, 12);
    bench.drain();
    // the last word of 12 is accepted gap + 13 edges from now
    const uint32_t gap = 8;
    send_packet(bench, 0, 0x64, 12, 0.0, gap);
    const uint64_t last_edge = bench.cycle() + gap + 13;
    bench.run(static_cast<uint64_t>(static_cast<int>(gap) + 11 + offset));
    bench.write(kRegOutEnable, ((1u << kOutputs) - 1) & ~(1u << closing));
    const int64_t seen = static_cast<int64_t>(bench.apb_done_edge()) - static_cast<int64_t>(last_edge);
    if (seen != offset)
      bench.fail("stimulus: OUT_ENABLE cleared " + std::to_string(seen) + " edges after the last word, planned " +
                 std::to_string(offset));
    // more than a queue of packets must pass input 0 while the output is closed
    for (int n = 0; n < 2 * kQueueEntries; ++n) send_packet(bench, 0, 0x64, 2 + n % 9);
    bench.drain();
    bench.check_registers();
    // opened again, the output sends what is written after
    bench.write(kRegOutEnable, (1u << kOutputs) - 1);
    for (int n = 0; n < 4; ++n) send_packet(bench, 0, 0x64, 5);
    bench.finish();
    bench.require(bench.model().counter(reg_packets_out(closing)) >= 5, "packets on the reopened output");
  }
}

// Outputs and inputs disabled and enabled again under traffic
RTR_TEST(reenable, 3000000) {
  start(bench);
  bench.set_sinks(random_sink(bench, 0.75));
  for (int step = 0; step < 30; ++step) {
    for (int i = 0; i < kInputs; ++i)
      for (int k = 0; k < 4; ++k)
        send_packet(bench, i, 0x65, random_length(bench, 48), 0.1, static_cast<uint32_t>(bench.rng()() % 8));
    bench.run(100 + bench.rng()() % 600);
    bench.write(kRegOutEnable, static_cast<uint32_t>(bench.rng()()) & ((1u << kOutputs) - 1));
    bench.run(bench.rng()() % 400);
    if (step % 3 == 0) {
      const int input = static_cast<int>(bench.rng()() % kInputs);
      bench.write(kRegInEnable, ((1u << kInputs) - 1) & ~(1u << input));
      bench.run(bench.rng()() % 50);
      bench.write(kRegInEnable, (1u << kInputs) - 1);
    }
    bench.write(kRegOutEnable, (1u << kOutputs) - 1);
  }
  bench.finish();
}

}  // namespace rtrdv

namespace rtrdv {

using namespace rtr;

// The hold-off count at its limit: a stall of HOLDOFF - 1 edges leaves the
// packet whole, one of HOLDOFF edges flushes it, and an accepted word
// starts the count again
RTR_TEST(holdoff_exact, 600000) {
  for (uint32_t limit : {1u, 2u, 7u, 50u}) {
    for (uint32_t stall : {limit - 1, limit, limit + 3}) {
      start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
      bench.write(reg_holdoff(0), limit);
      const uint32_t flushes = bench.model().counter(reg_flushes(0));
      // ready rises at the edge after the count reaches the stall length
      bench.set_sink(0, [&bench, stall](uint64_t) { return bench.model().holdoff_count(0) >= stall; });
      send_packet(bench, 0, 0x66, 20);
      bench.wait_until([&] { return bench.output_busy(0); }, 200, "the first word");
      bench.wait_until([&] { return !bench.output_busy(0); }, 2000, "the packet to end or be cut");
      bench.set_sink(0, nullptr);
      const bool flushed = bench.model().counter(reg_flushes(0)) != flushes;
      if (flushed != (stall >= limit))
        bench.fail("stimulus: the model's flush after a stall of " + std::to_string(stall) + " edges at a limit of " +
                   std::to_string(limit));
      bench.finish();
    }

    // stalls one edge short of the limit, each ended by an accepted word
    if (limit < 2) continue;
    start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
    bench.write(reg_holdoff(0), limit);
    bench.set_sink(0, [&bench, limit](uint64_t) { return bench.model().holdoff_count(0) >= limit - 1; });
    send_packet(bench, 0, 0x66, 30);
    send_packet(bench, 0, 0x66, 9);
    bench.finish();
    bench.require(bench.model().counter(reg_flushes(0)) == 0, "stimulus: the model flushed on short stalls");
  }

  // a limit written below the count as it stands flushes at the next
  // stalled edge
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  bench.write(reg_holdoff(0), 1000);
  bench.set_sink(0, [](uint64_t) { return false; });
  send_packet(bench, 0, 0x66, 20);
  bench.wait_until([&] { return bench.model().holdoff_count(0) >= 100; }, 2000, "a stall of 100 edges");
  bench.write(reg_holdoff(0), 50);
  bench.run(5);
  bench.require(bench.model().flushing(0), "stimulus: the model did not flush at the lowered limit");
  bench.set_sink(0, nullptr);
  bench.finish();
}

}  // namespace rtrdv

namespace rtrdv {

using namespace rtr;

// The counterexamples of the router ordering models in the specification:
// an output disabled and enabled again at once, an output disabled while a
// long packet is on its port and the ring is written over, and packets for
// one output only released at the head while the other output's send
// pointer is still there
RTR_TEST(ordering_cases, 2000000) {
  const int closing = kOutputs - 1;
  const uint32_t all = (1u << kOutputs) - 1;
  start(bench);
  bench.write(reg_route_match(0), route_match(0x101, 0x7FF, true));
  bench.write(reg_route_dest(0), route_dest(0xF, 1));
  bench.write(reg_route_match(1), route_match(0x102, 0x7FF, true));
  bench.write(reg_route_dest(1), route_dest(0xF, 2));

  // disabled and enabled again by back-to-back writes, with packets waiting
  bench.set_sinks(random_sink(bench, 0.6));
  for (int n = 0; n < 12; ++n) {
    for (int i = 0; i < kInputs; ++i)
      for (int k = 0; k < 3; ++k) send_packet(bench, i, 0x100, 2 + static_cast<int>(bench.rng()() % 6));
    bench.run(20 + bench.rng()() % 40);
    bench.write(kRegOutEnable, all & ~(1u << closing));
    bench.write(kRegOutEnable, all);
  }
  bench.drain();

  // disabled with a long packet on the port, while more packets fill the
  // ring and queue behind it: its words must stay until its last is taken
  for (int n = 0; n < 3; ++n) {
    bench.set_sink(closing, [](uint64_t) { return false; });
    send_packet(bench, 0, 0x100, 200);
    bench.wait_until([&] { return bench.output_busy(closing); }, 2000, "the long packet on the port");
    bench.run(10 + static_cast<uint64_t>(n) * 7);
    bench.write(kRegOutEnable, all & ~(1u << closing));
    for (int k = 0; k < 30; ++k) send_packet(bench, 0, 0x100, 40);
    bench.run(3000);
    bench.set_sink(closing, random_sink(bench, 0.5));
    bench.wait_until([&] { return !bench.output_busy(closing); }, 10000, "the long packet to end");
    bench.write(kRegOutEnable, all);
    bench.drain();
  }

  // packets for each output alone, alternating, with both outputs busy
  if (kOutputs > 1) {
    bench.set_sink(0, random_sink(bench, 0.4));
    bench.set_sink(1, random_sink(bench, 0.9));
    for (int n = 0; n < 200; ++n)
      for (int i = 0; i < kInputs; ++i)
        send_packet(bench, i, static_cast<uint16_t>(n % 2 ? 0x101 : 0x102), 2 + static_cast<int>(bench.rng()() % 3));
    bench.drain();
  }
  bench.set_sinks(nullptr);
  bench.finish();
  bench.require(whole_packets(bench, closing) > 50, "stimulus: few packets on the output that closes");
}

}  // namespace rtrdv

namespace rtrdv {

using namespace rtr;

// Output 1 takes words 0 to 6 of an 8-word multicast packet and then stays
// not ready for good, so it flushes with the last word on its port. Input 1
// then offers 40 six-word packets back to back. The dead output must not
// stall the input beyond a run of the same traffic in which output 1 stays
// ready, and its held word must stay on the port until it is taken.
RTR_TEST(flush_dead_last, 400000) {
  if (kOutputs < 2) bench.fail("the test needs two outputs");
  const int input = 1;
  const uint32_t holdoff = 20;
  const int packets = 40;
  const int length = 6;
  // the burst starts this long after the first packet's last input word,
  // past the flush and its 37-cycle bound
  const uint64_t burst_delay = 120;
  const uint16_t apid = 0x2A;
  uint64_t stalls[2] = {};

  for (int run = 0; run < 2; ++run) {
    const bool dead = run == 1;
    start(bench);
    const size_t sent0 = bench.sent(0).size(), sent1 = bench.sent(1).size();
    bench.write(reg_holdoff(1), holdoff);
    bench.set_sink(1, [&bench, dead](uint64_t) { return !dead || bench.model().counter(reg_words_out(1)) < 7; });

    const std::vector<uint32_t> first = send_packet(bench, input, apid, 8);
    bench.wait_until([&] { return bench.input_idle(input); }, 200, "input 1 to take the first packet");
    const uint64_t burst_at = bench.last_word_edge(input) + burst_delay;

    if (dead) {
      bench.wait_until([&] { return bench.model().flushing(1); }, burst_delay, "the flush of output 1");
      bench.require(bench.output_valid(1) && get_bits(bench.top().rout_tlast, 1, 1) == 1 &&
                        get_bits(bench.top().rout_tdata, 32, 32) == first[7] && bench.model().words_taken(1) == 7,
                    "stimulus: output 1 does not present word 7 of the first packet at the flush");
      bench.require(bench.model().flush_edge(1) + 37 < burst_at, "stimulus: the burst starts inside the flush bound");
    }
    bench.require(bench.cycle() <= burst_at, "stimulus: the burst is late");
    bench.run(burst_at - bench.cycle());

    bench.clear_stats();
    for (int n = 0; n < packets; ++n) send_packet(bench, input, apid, length);
    bench.wait_until([&] { return bench.input_idle(input); }, 20000, "input 1 to take the burst");
    stalls[run] = bench.stalls(input);
    bench.figure("input 1 stalled " + std::to_string(stalls[run]) + " cycles over the burst with output 1 " +
                 (dead ? "dead" : "ready"));
    bench.wait_until([&] { return whole_packets(bench, 0, sent0) == static_cast<size_t>(packets + 1); }, 2000,
                     "every packet of input 1 whole on output 0");

    if (dead) {
      bench.wait_until([&] { return (bench.peek(kRegStatus) >> input) & 1; }, 400, "STATUS.EMPTY1");
      bench.read(kRegStatus);
      bench.require(bench.output_valid(1) && get_bits(bench.top().rout_tdata, 32, 32) == first[7] &&
                        get_bits(bench.top().rout_tlast, 1, 1) == 1,
                    "output 1 no longer presents the held last word");
      for (uint32_t addr : {reg_packets_out(1), reg_flushed(1), reg_flushes(1), reg_words_out(1)}) bench.read(addr);
      bench.require(bench.model().counter(reg_flushed(1)) == static_cast<uint32_t>(packets) &&
                        bench.model().counter(reg_packets_out(1)) == 0,
                    "stimulus: the model did not release the burst at output 1");

      // the receiver comes back and takes the held word
      bench.set_sink(1, nullptr);
      bench.wait_until([&] { return !bench.output_busy(1); }, 100, "output 1 to take its held word");
      bench.require(bench.sent(1).size() == sent1 + 1 && bench.sent(1).back().whole,
                    "the held packet did not end whole on output 1");
    } else {
      bench.wait_until([&] { return whole_packets(bench, 1, sent1) == static_cast<size_t>(packets + 1); }, 2000,
                       "every packet of input 1 whole on output 1 in the reference run");
    }
    bench.set_sinks(nullptr);
    bench.finish();
    if (dead) {
      bench.require(bench.peek(reg_packets_out(1)) == 1, "PACKETS_OUT1 does not count the held packet once taken");
      bench.require(bench.peek(reg_flushed(1)) == static_cast<uint32_t>(packets), "FLUSHED1 is not the burst");
    }
  }

  if (stalls[1] > stalls[0])
    bench.fail("input 1 stalled " + std::to_string(stalls[1]) + " cycles behind the dead output, " +
               std::to_string(stalls[0]) + " with output 1 ready");
}

}  // namespace rtrdv
