// Register reset values and access types, refusals, the first APB access,
// counters and interrupts
#include <cstdio>

#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

RTR_TEST(reset_values, 40000) {
  bench.reset();
  for (int i = 0; i < kInputs; ++i) bench.require(bench.ready_in(i), "rin_tready high after reset (inputs disabled)");
  bench.check_registers();

  // RW fields take exactly their bits, RO and RC ignore writes, W1C clears only
  bench.write(kRegInEnable, 0xFFFFFFFF);
  bench.write(kRegOutEnable, 0xFFFFFFFF);
  bench.check_registers();
  bench.write(kRegInEnable, 0xFFFFFFF0);
  bench.write(kRegOutEnable, 0xFFFFFFFC);
  for (int o = 0; o < kOutputs; ++o) bench.write(reg_holdoff(o), 0xFFFFFFFF);
  bench.write(kRegDefaultRoute, 0xFFFFFFFF);
  bench.write(kRegErrEnable, 0xFFFFFFFF);
  bench.write(kRegEvtEnable, 0xFFFFFFFF);
  bench.write(kRegErrStatus, 0xFFFFFFFF);
  bench.write(kRegEvtStatus, 0xFFFFFFFF);
  for (int i = 0; i < kInputs; ++i)
    for (int o = 0; o < kOutputs; ++o) bench.write(reg_quantum(i, o), 0xFFFFF000u | (0x300u + 0x11u * i + o));
  for (int i = 0; i < kInputs; ++i) bench.write(reg_max_words(i), 100u + static_cast<uint32_t>(i));
  for (int n = 0; n < kRoutes; ++n) {
    bench.write(reg_route_match(n), 0xFFFFFFFF ^ (0x10001u << (n % 11)));
    bench.write(reg_route_dest(n), 0xFFFFFFFF ^ (1u << (n % 4)));
  }
  bench.write(kRegId, 0);
  bench.write(kRegBuild, 0);
  bench.write(kRegStatus, 0);
  bench.write(kRegCorrected, 0x1234);
  bench.write(reg_packets_in(0), 0x55);
  bench.write(reg_flushes(0), 0x55);
  bench.write(0x0FC, 0xFFFFFFFF);
  bench.write(0x7FC, 0xFFFFFFFF);
  // unaligned addresses ignore writes
  bench.write(kRegInEnable + 1, 0xF);
  bench.write(kRegOutEnable + 2, 3);
  bench.write(reg_holdoff(0) + 3, 0);
  bench.write(reg_route_match(0) + 1, 0);
  bench.check_registers();

  // a second reset brings every value back
  bench.reset();
  bench.check_registers();
}

// An access that starts in the core's first cycle out of reset, and ones
// that start earlier or later, complete at edge 4 after rst_n rises at the
// earliest
RTR_TEST(apb_first_cycle, 40000) {
  bench.set_apb_strict(true);
  for (int start = 0; start <= 4; ++start) {
    bench.assert_reset();
    bench.run(5);
    bench.release_reset();
    bench.run(static_cast<uint64_t>(start));
    const uint32_t id = bench.peek(kRegId);
    const uint64_t edge = bench.apb_done_edge() - bench.reset_release_edge();
    const uint64_t expect = std::max<uint64_t>(kFirstAccessEdge, static_cast<uint64_t>(start) + 2);
    if (id != kIdValue || edge != expect)
      bench.fail("read of ID starting " + std::to_string(start) + " cycles after rst_n rose gave " +
                 std::to_string(id) + " at edge " + std::to_string(edge) + ", expected edge " + std::to_string(expect));
  }
  // a write in the first cycle takes effect, and so does a refused one's refusal
  bench.assert_reset();
  bench.run(5);
  bench.release_reset();
  bench.run(2);
  bench.write(kRegDefaultRoute, all_outputs_route());
  bench.require(bench.apb_done_edge() - bench.reset_release_edge() == kFirstAccessEdge, "first-cycle write edge");
  bench.write_expect(reg_max_words(0), 300, true);
  bench.set_apb_strict(false);
  bench.write(kRegOutEnable, (1u << kOutputs) - 1);
  bench.write(kRegInEnable, 1);
  send_packet(bench, 0, 0x42, 9);
  bench.finish();
}

// Every refusal: MAX_WORDS out of range, above a quantum, while the input
// is enabled and while it is not empty, and a quantum below MAX_WORDS
RTR_TEST(refusals, 200000) {
  bench.reset();
  const int last_output = kOutputs - 1;

  // range
  for (uint32_t v : {257u, 300u, 511u, 0u, 1u}) bench.write_expect(reg_max_words(0), v, true);
  bench.write_expect(reg_max_words(0), 2, false);
  bench.write_expect(reg_max_words(0), 256, false);
  // the field as it would be stored decides: bits above it are ignored
  bench.write_expect(reg_max_words(0), 0x201, true);
  bench.write_expect(reg_max_words(0), 0xFFFFFE80u, false);
  bench.write_expect(reg_quantum(0, 0), 0x1000, true);
  bench.write_expect(reg_quantum(0, 0), 0x7000 | 200u, false);
  bench.write_expect(reg_quantum(0, 0), 256, false);
  bench.write_expect(reg_max_words(0), 0x300, false);
  bench.write_expect(reg_max_words(1), 200, false);

  // the sequence of review case P6: quantum and MAX_WORDS at 64, then MAX_WORDS raised
  bench.write_expect(reg_max_words(0), 64, false);
  for (int o = 0; o < kOutputs; ++o) bench.write_expect(reg_quantum(0, o), 64, false);
  bench.write_expect(reg_max_words(0), 256, true);
  bench.write_expect(reg_max_words(0), 65, true);
  bench.write_expect(reg_quantum(0, 0), 63, true);
  bench.write_expect(reg_quantum(0, 0), 0, true);
  bench.write_expect(reg_max_words(0), 64, false);
  // one output's quantum is enough to refuse
  for (int o = 0; o < kOutputs; ++o) bench.write_expect(reg_quantum(0, o), 200, false);
  bench.write_expect(reg_quantum(0, last_output), 120, false);
  bench.write_expect(reg_max_words(0), 150, true);
  bench.write_expect(reg_max_words(0), 120, false);
  bench.write_expect(reg_quantum(0, last_output), 119, true);
  bench.check_registers();

  // while enabled, and another input's enable does not matter
  bench.write(kRegInEnable, 1);
  bench.write_expect(reg_max_words(0), 100, true);
  bench.write(kRegInEnable, 2);
  bench.write_expect(reg_max_words(0), 100, false);
  bench.write_expect(reg_max_words(1), 100, true);
  bench.write(kRegInEnable, 0);

  // while not empty: a packet waits at a stalled output
  bench.write(kRegDefaultRoute, all_outputs_route());
  bench.write(kRegOutEnable, 1);
  bench.set_sink(0, [](uint64_t) { return false; });
  bench.write(kRegInEnable, 1);
  send_packet(bench, 0, 0x10, 20);
  bench.wait_until([&] { return bench.input_idle(0); }, 2000, "the packet to be accepted");
  bench.write(kRegInEnable, 0);
  bench.run(20);
  bench.require(!(bench.peek(kRegStatus) & 1), "EMPTY0 set with a packet waiting");
  bench.write_expect(reg_max_words(0), 50, true);
  bench.set_sink(0, nullptr);
  bench.drain();
  bench.write_expect(reg_max_words(0), 50, false);

  // the new limit holds: 50 words pass, 51 are dropped
  bench.write(kRegInEnable, 1);
  send_packet(bench, 0, 0x10, 50);
  send_packet(bench, 0, 0x10, 51);
  bench.finish();
  bench.require(bench.model().counter(reg_drop(0, kDropLength)) == 1, "stimulus: the 51-word packet not dropped");
}

// Counters within four cycles of their events, causes, the interrupt lines
// and their enables
RTR_TEST(counters_irq, 200000) {
  start(bench);
  bench.write(kRegErrEnable, 0);
  bench.write(kRegEvtEnable, 0);

  auto check_within_four = [&](uint32_t addr, uint32_t expect, uint64_t event_edge, const std::string& what) {
    // the read shows its setup cycle, which starts after the edge before it
    bench.wait_until([&] { return bench.cycle() >= event_edge + 4; }, 100, "four cycles");
    const uint32_t v = bench.peek(addr);
    if (v != expect)
      bench.fail(what + " is " + std::to_string(v) + " four cycles after its event, expected " +
                 std::to_string(expect));
  };

  // a good packet
  send_packet(bench, 0, 0x21, 7);
  bench.wait_until([&] { return bench.input_idle(0) && bench.model().packets_queued(0) == 1; }, 200, "the packet");
  check_within_four(reg_packets_in(0), 1, bench.last_word_edge(0), "PACKETS_IN0");
  check_within_four(reg_words_in(0), 7, bench.last_word_edge(0), "WORDS_IN0");

  // a drop of each cause class
  auto bad = bench.packet(1, 0x21, 6);
  bad[0] |= 1u << 29;
  bench.send(1, framed(bad));
  bench.wait_until([&] { return bench.input_idle(1); }, 200, "the malformed packet");
  check_within_four(reg_drop(1, kDropVersion), 1, bench.last_word_edge(1) - 5, "DROP VERSION of input 1");
  bench.require((bench.peek(kRegErrStatus) & 1) && !bench.top().irq_error, "MALFORMED set, irq_error masked");
  bench.write(kRegErrEnable, 1);
  bench.run(2);
  bench.require(bench.top().irq_error, "irq_error with MALFORMED enabled");
  bench.write(kRegErrStatus, 1);
  bench.run(2);
  bench.require(!bench.top().irq_error, "irq_error after MALFORMED cleared");

  bench.write(kRegDefaultRoute, 0);
  send_packet(bench, kInputs - 1, 0x33, 5);
  bench.wait_until([&] { return bench.input_idle(kInputs - 1); }, 200, "the unrouted packet");
  check_within_four(reg_drop(kInputs - 1, kDropUnrouted), 1, bench.last_word_edge(kInputs - 1) - 3,
                    "DROP UNROUTED");
  bench.write(kRegErrEnable, 2);
  bench.run(2);
  bench.require(bench.top().irq_error, "irq_error with UNROUTED enabled");
  bench.write(kRegDefaultRoute, all_outputs_route());

  // an idle packet counts but sets no cause
  bench.write(kRegErrStatus, 0x3F);
  send_packet(bench, 0, kIdleApid, 4);
  bench.drain();
  bench.require(bench.peek(kRegErrStatus) == 0, "an idle packet set an error cause");

  // a flush event
  bench.write(reg_holdoff(0), 40);
  bench.set_sink(0, [](uint64_t) { return false; });
  send_packet(bench, 0, 0x21, 30);
  bench.wait_until([&] { return bench.model().flushing(0); }, 2000, "the flush");
  check_within_four(reg_flushes(0), 1, bench.model().flush_edge(0), "FLUSHES0");
  bench.require(bench.peek(kRegEvtStatus) == 1 && !bench.top().irq_event, "FLUSH0 set, irq_event masked");
  bench.write(kRegEvtEnable, 1);
  bench.run(2);
  bench.require(bench.top().irq_event, "irq_event with FLUSH0 enabled");
  bench.set_sink(0, nullptr);
  bench.write(kRegEvtStatus, 1);
  bench.run(2);
  bench.require(!bench.top().irq_event, "irq_event after FLUSH0 cleared");
  bench.write(kRegErrEnable, 0x3F);
  bench.finish();
}

}  // namespace rtrdv
