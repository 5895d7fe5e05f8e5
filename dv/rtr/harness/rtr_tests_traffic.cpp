// Random traffic, malformed packets and the route table
#include <cstdio>

#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

// A route table over a few APIDs, so that entries, masks and the default
// route all decide some packets
void random_table(Bench& bench) {
  for (int n = 0; n < kRoutes; ++n) {
    const bool valid = bench.rng()() % 3 != 0;
    const uint16_t apid = static_cast<uint16_t>(bench.rng()() % 64);
    const uint16_t mask = bench.rng()() % 2 ? 0x7FF : static_cast<uint16_t>(0x7C0 | (bench.rng()() % 64));
    const uint32_t inputs = bench.rng()() % 4 ? 0xF : static_cast<uint32_t>(bench.rng()() % 16);
    const uint32_t outputs = 1 + static_cast<uint32_t>(bench.rng()() % 3);
    bench.write(reg_route_match(n), route_match(apid, mask, valid));
    bench.write(reg_route_dest(n), route_dest(inputs, outputs));
  }
}

uint16_t table_apid(Bench& bench) { return static_cast<uint16_t>(bench.rng()() % 80); }

// A packet broken in the way that drop kind names, at a position picked by
// variant; the words are framed as they go on the wire
std::vector<Word> malformed(Bench& bench, int input, int kind, int variant) {
  const int length = 3 + variant % 12;
  std::vector<Word> w = framed(bench.packet(input, 0x20, length));
  switch (kind) {
    case kDropNoStart: {
      std::vector<Word> run;
      const int words = 1 + variant % 7;
      for (int k = 0; k < words; ++k)
        run.push_back({static_cast<uint32_t>(bench.rng()()), false, k > 0 && k + 1 == words && variant % 2});
      return run;
    }
    case kDropCut:
      w.resize(static_cast<size_t>(1 + variant % (length - 1)));
      w.back().last = false;
      return w;
    case kDropVersion:
      w[0].data |= static_cast<uint32_t>(1 + variant % 7) << 29;
      return w;
    case kDropLength: {
      const uint32_t fields[] = {length_field(length) + 1, length_field(length) + 2, length_field(length) + 3,
                                 length_field(257), 0xFFFD, 0xFFFF, 0, 1};
      w[1].data = (fields[variant % 8] << 16) | (w[1].data & 0xFFFF);
      return w;
    }
    case kDropEarlyLast: {
      const size_t at = static_cast<size_t>(variant % (length - 1));
      w.resize(at + 1);
      w.back().last = true;
      return w;
    }
    case kDropMissingLast:
      w.back().last = false;
      for (int k = 0; k < variant % 4; ++k) w.push_back({static_cast<uint32_t>(bench.rng()()), false, false});
      if (variant % 3) w.push_back({static_cast<uint32_t>(bench.rng()()), false, true});
      return w;
    case kDropIdle:
      w[0].data |= uint32_t{kIdleApid} << 16;
      return w;
    default:
      return w;
  }
}

}  // namespace

// Random legal packets on every input with bubbles, random backpressure on
// every output and a random route table with multicast
RTR_TEST(traffic, 3000000) {
  start(bench);
  bench.set_sinks(random_sink(bench, 0.7));
  if (kOutputs > 1) bench.set_sink(1, random_sink(bench, 0.45));
  for (int round = 0; round < 3; ++round) {
    random_table(bench);
    for (int n = 0; n < 60; ++n)
      for (int i = 0; i < kInputs; ++i) {
        const uint16_t apid = n % 5 == 0 ? static_cast<uint16_t>(0x100 + bench.rng()() % 0x600) : table_apid(bench);
        send_packet(bench, i, apid, random_length(bench, 96), 0.2, static_cast<uint32_t>(bench.rng()() % 6));
      }
    bench.drain();
  }
  bench.finish();
  uint64_t sent = 0;
  for (int o = 0; o < kOutputs; ++o) sent += whole_packets(bench, o);
  bench.figure("packets sent whole " + std::to_string(sent));
  bench.require(sent > 60u * kInputs, "stimulus: too few packets routed");
}

// Every malformed kind at several positions, with good packets between
// them that must come out whole
RTR_TEST(malformed, 3000000) {
  start(bench);
  bench.set_sinks(random_sink(bench, 0.8));
  const int kinds[] = {kDropNoStart, kDropCut,         kDropVersion, kDropLength,
                       kDropEarlyLast, kDropMissingLast, kDropIdle};
  for (int variant = 0; variant < 12; ++variant)
    for (int kind : kinds) {
      const int input = (variant + kind) % kInputs;
      bench.send(input, malformed(bench, input, kind, variant), 0.15);
      send_packet(bench, input, 0x20, random_length(bench, 40), 0.15);
    }
  bench.drain();

  // an input disabled at several words of an open packet
  for (int at = 0; at < 6; ++at) {
    const int input = at % kInputs;
    std::vector<Word> w = framed(bench.packet(input, 0x20, 8));
    w.resize(static_cast<size_t>(at + 1));
    bench.send(input, w);
    bench.wait_until([&] { return bench.input_idle(input); }, 1000, "the open packet");
    bench.run(static_cast<uint64_t>(at % 3));
    bench.write(kRegInEnable, ((1u << kInputs) - 1) & ~(1u << input));
    bench.write(kRegInEnable, (1u << kInputs) - 1);
    // words before the next start flag are discarded silently
    bench.send(input, {{0x1111, false, false}, {0x2222, false, true}});
    send_packet(bench, input, 0x20, 5);
  }
  bench.finish();
  for (int kind : kinds) {
    uint32_t total = 0;
    for (int i = 0; i < kInputs; ++i) total += bench.model().counter(reg_drop(i, kind));
    bench.require(total >= 8, std::string("stimulus: few drops of kind ") + drop_name(kind));
  }
  uint32_t disabled = 0;
  for (int i = 0; i < kInputs; ++i) disabled += bench.model().counter(reg_drop(i, kDropDisabled));
  bench.require(disabled == 6, "stimulus: DISABLED drops");
}

// Every route table case: first match, masks, invalid entries, the default
// route, the permitted-input mask of review case P3, unrouted packets, and
// table and quantum changes under traffic
RTR_TEST(routing, 3000000) {
  start(bench);
  const uint32_t both = (1u << kOutputs) - 1;
  const uint32_t last = 1u << (kOutputs - 1);
  bench.write(reg_route_match(0), route_match(0x100, 0x7FF, true));
  bench.write(reg_route_dest(0), route_dest(0xF, 1));
  bench.write(reg_route_match(1), route_match(0x200, 0x700, true));
  bench.write(reg_route_dest(1), route_dest(0xF, last));
  bench.write(reg_route_match(2), route_match(0x100, 0x700, false));
  bench.write(reg_route_dest(2), route_dest(0xF, both));
  // the example of the specification
  bench.write(reg_route_match(3), route_match(0x123, 0x7FF, true));
  bench.write(reg_route_dest(3), route_dest(1, 1));
  bench.write(reg_route_match(4), route_match(0x140, 0x7F0, true));
  bench.write(reg_route_dest(4), route_dest(0xA, both));
  // input i defaults to: 0 output 0, 1 both, 2 the last output, 3 nowhere
  uint32_t defaults = 1;
  if (kInputs > 1) defaults |= both << 2;
  if (kInputs > 2) defaults |= (kOutputs > 1 ? 2u : 1u) << 4;
  bench.write(kRegDefaultRoute, defaults);

  const uint16_t apids[] = {0x100, 0x2AB, 0x200, 0x123, 0x124, 0x14F, 0x150, 0x1FF, 0x555, 0x0};
  for (int n = 0; n < 8; ++n)
    for (uint16_t apid : apids)
      for (int i = 0; i < kInputs; ++i) send_packet(bench, i, apid, random_length(bench, 20), 0.1);
  bench.drain();
  const int p3_input = kInputs > 2 ? 2 : 1;
  bench.require(bench.model().counter(reg_drop(p3_input, kDropUnpermitted)) >= 8,
                "stimulus: APID 0x123 not unpermitted on input " + std::to_string(p3_input));
  bench.check_registers();

  // a mask of zero at the end of the table catches what no entry above matches
  bench.write(reg_route_match(15), route_match(0, 0, true));
  bench.write(reg_route_dest(15), route_dest(0x3, both));
  for (uint16_t apid : apids)
    for (int i = 0; i < kInputs; ++i) send_packet(bench, i, apid, random_length(bench, 20));
  bench.drain();

  // table, default route and quantum changes under traffic, with backpressure
  bench.set_sinks(random_sink(bench, 0.6));
  for (int step = 0; step < 40; ++step) {
    for (int i = 0; i < kInputs; ++i)
      for (int k = 0; k < 3; ++k)
        send_packet(bench, i, apids[bench.rng()() % 10], random_length(bench, 64), 0.1,
                    static_cast<uint32_t>(bench.rng()() % 4));
    bench.run(50 + bench.rng()() % 150);
    const int n = static_cast<int>(bench.rng()() % 5);
    bench.write(reg_route_dest(n), route_dest(static_cast<uint32_t>(bench.rng()() % 16),
                                              static_cast<uint32_t>(bench.rng()() % 4)));
    bench.write(reg_route_match(n), route_match(apids[bench.rng()() % 10], bench.rng()() % 2 ? 0x7FF : 0x700,
                                                bench.rng()() % 4 != 0));
    bench.write(kRegDefaultRoute, static_cast<uint32_t>(bench.rng()()) & ((1u << (2 * kInputs)) - 1));
    bench.write(reg_quantum(static_cast<int>(bench.rng()() % kInputs), static_cast<int>(bench.rng()() % kOutputs)),
                256 + static_cast<uint32_t>(bench.rng()() % 2000));
  }
  bench.finish();
}

// The route of a packet is the table as it is after the edge that accepts
// word 0: a write there applies, one an edge later does not
RTR_TEST(route_timing, 400000) {
  start(bench);
  const uint32_t first = kOutputs > 1 ? 1u : 1u;
  const uint32_t second = kOutputs > 1 ? 2u : 0u;
  for (int input = 0; input < kInputs; ++input)
    for (int offset = -3; offset <= 3; ++offset) {
      bench.write(kRegDefaultRoute, first << (2 * input));
      bench.drain();
      // word 0 is accepted at the edge gap + 2 edges from now, and a write
      // begun after k cycles lands at edge k + 2
      const uint32_t gap = 6;
      send_packet(bench, input, 0x77, 6, 0.0, gap);
      const uint64_t now = bench.cycle();
      const uint64_t word0_edge = now + gap + 2;
      bench.run(gap - static_cast<uint64_t>(offset));
      bench.write(kRegDefaultRoute, second << (2 * input));
      const int64_t seen = static_cast<int64_t>(word0_edge) - static_cast<int64_t>(bench.apb_done_edge());
      if (seen != offset)
        bench.fail("stimulus: write landed " + std::to_string(seen) + " edges before word 0, planned " +
                   std::to_string(offset));
      bench.drain();
    }
  bench.finish();
}

}  // namespace rtrdv

namespace rtrdv {

using namespace rtr;

// An input enabled from three edges before to three edges after a start
// flag, and disabled around a packet's last word: a word is handled in the
// state before its edge, and a last word taken at the disabling edge queues
// its packet
RTR_TEST(enable_edges, 600000) {
  start(bench);
  const uint32_t all = (1u << kInputs) - 1;
  for (int input = 0; input < kInputs; ++input)
    for (int offset = -3; offset <= 3; ++offset) {
      // enable: word 0 is accepted at the edge gap + 2 from now
      bench.write(kRegInEnable, all & ~(1u << input));
      bench.drain();
      const uint32_t gap = 6;
      send_packet(bench, input, 0x78, 5, 0.0, gap);
      const uint64_t word0_edge = bench.cycle() + gap + 2;
      bench.run(gap - static_cast<uint64_t>(offset));
      bench.write(kRegInEnable, all);
      if (static_cast<int64_t>(word0_edge) - static_cast<int64_t>(bench.apb_done_edge()) != offset)
        bench.fail("stimulus: IN_ENABLE set off the planned edge");
      bench.drain();

      // disable: the last of 9 words is accepted at the edge gap + 10 from now
      send_packet(bench, input, 0x78, 9, 0.0, gap);
      const uint64_t last_edge = bench.cycle() + gap + 10;
      bench.run(static_cast<uint64_t>(static_cast<int>(gap) + 8 + offset));
      bench.write(kRegInEnable, all & ~(1u << input));
      if (static_cast<int64_t>(bench.apb_done_edge()) - static_cast<int64_t>(last_edge) != offset)
        bench.fail("stimulus: IN_ENABLE cleared off the planned edge");
      bench.write(kRegInEnable, all);
      bench.drain();
    }
  bench.finish();
  uint32_t disabled = 0;
  for (int i = 0; i < kInputs; ++i) disabled += bench.model().counter(reg_drop(i, kDropDisabled));
  bench.require(disabled == 3u * kInputs, "stimulus: DISABLED drops at the offsets before the last word");
}

}  // namespace rtrdv
