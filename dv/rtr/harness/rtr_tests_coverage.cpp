// Short drops that end on their tlast word, and a flush over a held last word
#include "rtr_bits.h"
#include "rtr_tests.h"

namespace rtrdv {

using namespace rtr;

namespace {

// A word without the start flag, which an idle input counts as NO_START
Word stray_word(Bench& bench) { return {static_cast<uint32_t>(bench.rng()()), false, (bench.rng()() & 1) != 0}; }

}  // namespace

// Packets of one and two words dropped at a word that carries tlast: an idle
// APID, a bad version and a bad length. Each leaves the input idle, not
// discarding, so a stray word right after it must count as NO_START.
RTR_TEST(tlast_drops, 400000) {
  start(bench);
  bench.set_sinks(random_sink(bench, 0.8));
  std::array<std::array<uint32_t, kDropKinds>, kInputs> planned{};

  for (int variant = 0; variant < 8; ++variant)
    for (int i = 0; i < kInputs; ++i) {
      // one word, idle APID
      std::vector<uint32_t> idle = bench.packet(i, kIdleApid, 2);
      bench.send(i, {{idle[0], true, true}, stray_word(bench)}, 0.2);
      ++planned[i][kDropIdle];
      ++planned[i][kDropNoStart];

      // one word, version not 0
      std::vector<uint32_t> version = bench.packet(i, 0x30, 2);
      version[0] |= static_cast<uint32_t>(1 + variant % 7) << 29;
      bench.send(i, {{version[0], true, true}, stray_word(bench)}, 0.2);
      ++planned[i][kDropVersion];
      ++planned[i][kDropNoStart];

      // two words, a length field that breaks one rule each
      const uint32_t fields[] = {length_field(2) + 1, length_field(2) + 2, length_field(2) + 3, length_field(257),
                                 0xFFFF, 0xFFFD, 0, 2};
      std::vector<uint32_t> length = bench.packet(i, 0x30, 2);
      length[1] = (fields[variant] << 16) | (length[1] & 0xFFFF);
      bench.send(i, {{length[0], true, false}, {length[1], false, true}, stray_word(bench)}, 0.2);
      ++planned[i][kDropLength];
      ++planned[i][kDropNoStart];

      send_packet(bench, i, 0x30, 2 + variant, 0.2);
    }
  bench.finish();

  for (int i = 0; i < kInputs; ++i)
    for (int kind : {kDropIdle, kDropVersion, kDropLength, kDropNoStart, kDropCut, kDropEarlyLast, kDropMissingLast}) {
      const uint32_t counted = bench.model().counter(reg_drop(i, kind));
      if (counted != planned[i][kind])
        bench.fail("stimulus: the model counts " + std::to_string(counted) + " " + drop_name(kind) +
                   " drops on input " + std::to_string(i) + ", planned " + std::to_string(planned[i][kind]));
    }
  for (int i = 0; i < kInputs; ++i)
    bench.require(bench.model().counter(reg_packets_in(i)) == 8, "stimulus: eight good packets per input");
}

// A flush that finds a packet's last word held at the port, with one to
// four packets read or chosen behind it. The held packet keeps its tlast and
// counts as sent once the word is taken, and every packet behind it is
// flushed.
RTR_TEST(flush_held_last, 600000) {
  const uint32_t holdoff = 40;
  for (int behind = 1; behind <= 4; ++behind) {
    start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
    bench.write(reg_holdoff(0), holdoff);
    const int input = behind % kInputs;
    const size_t first = bench.sent(0).size();

    // stall on the first last word presented, until the flush has run
    bool released = false;
    bench.set_sink(0, [&bench, &released](uint64_t) {
      const Vmlg_rtr_top& t = bench.top();
      return released || !(get_bits(t.rout_tvalid, 0, 1) && get_bits(t.rout_tlast, 0, 1));
    });

    send_packet(bench, input, 0x31, 9);
    for (int n = 0; n < behind; ++n) send_packet(bench, input, 0x31, 4 + n);
    bench.wait_until([&] { return bench.model().flushing(0); }, 4000, "the flush");
    bench.require(bench.output_valid(0) && get_bits(bench.top().rout_tlast, 0, 1),
                  "stimulus: no last word held at the flush");
    bench.require(bench.sent(0).size() == first, "stimulus: a packet left before the flush");

    bench.run(30);
    released = true;
    bench.drain();
    bench.set_sink(0, nullptr);
    bench.finish();

    const std::vector<Sent>& sent = bench.sent(0);
    bench.require(sent.size() == first + 1 && sent.back().whole && sent.back().length == 9,
                  "the packet whose last word was held is not sent whole");
    const uint32_t flushed = bench.peek(reg_flushed(0));
    if (flushed != static_cast<uint32_t>(behind))
      bench.fail("FLUSHED0 is " + std::to_string(flushed) + " with " + std::to_string(behind) +
                 " packets behind the held last word");
    bench.require(bench.peek(reg_packets_out(0)) == 1, "PACKETS_OUT0 counts the packet whose last word was held");
  }
}

}  // namespace rtrdv
