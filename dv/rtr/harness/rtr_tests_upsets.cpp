// Upsets in the ring SRAM models and the TMR copies
#include <algorithm>
#include <cstdio>

#include "rtr_access.h"
#include "rtr_tests.h"
#include "tmr_access.h"

namespace rtrdv {

using namespace rtr;

namespace {

std::function<bool(uint64_t)> stuck_low() {
  return [](uint64_t) { return false; };
}

struct Injected {
  int ring = 0;
  int addr = 0;
  Packet* packet = nullptr;
  int word = 0;
  int bits = 0;
};

// Flip bits (0 to 71) of ring word w of a waiting packet, found by its
// content, and tell the model
Injected inject(Bench& bench, RingAccess& ring, Packet* p, int w, const std::vector<int>& bits, bool begun_ok = false) {
  Injected at;
  const uint64_t pair = p->pair(w);
  if (!ring.find({pair, ring_check(pair)}, at.ring, at.addr))
    bench.fail("ring word " + std::to_string(w) + " of packet " + std::to_string(p->serial) + " of input " +
               std::to_string(p->input) + " (data " + std::to_string(pair) + " with its check bits) is in no ring");
  uint64_t data_bits = 0;
  uint8_t check_bits = 0;
  for (int b : bits) {
    ring.flip(at.ring, at.addr, b);
    if (b < 64)
      data_bits |= uint64_t{1} << b;
    else
      check_bits = static_cast<uint8_t>(check_bits | (1u << (b - 64)));
  }
  bench.model().ring_flip(p, w, data_bits, check_bits, begun_ok);
  at.packet = p;
  at.word = w;
  at.bits = static_cast<int>(bits.size());
  return at;
}

std::vector<int> random_bits(Bench& bench, int count) {
  std::vector<int> bits;
  while (static_cast<int>(bits.size()) < count) {
    const int b = static_cast<int>(bench.rng()() % 72);
    if (std::find(bits.begin(), bits.end(), b) == bits.end()) bits.push_back(b);
  }
  return bits;
}

// Waiting packets that no output has begun or chosen: behind another
// waiting packet of their input at every destination, and sent on one
std::vector<Packet*> untouched(Bench& bench) {
  std::vector<Packet*> found;
  for (int i = 0; i < kInputs; ++i)
    for (const auto& q : bench.model().queue(i)) {
      Packet* p = q.get();
      if (!p->flips.empty()) continue;
      bool ok = false, behind = true;
      for (int o = 0; o < kOutputs; ++o) {
        if (!((p->dest >> o) & 1)) continue;
        const auto waiting = bench.model().waiting(i, o);
        const auto it = std::find(waiting.begin(), waiting.end(), p);
        behind = behind && it != waiting.end() && it != waiting.begin() && !p->begun[o];
        ok = ok || p->fate[o] == Fate::Send;
      }
      if (ok && behind) found.push_back(p);
    }
  return found;
}

bool clean(RingAccess& ring, const Injected& at) {
  const RingWord w = ring.read(at.ring, at.addr);
  const uint64_t pair = at.packet->pair(at.word);
  return w.data == pair && w.check == ring_check(pair);
}

}  // namespace

// Single and double errors in waiting ring words: corrected, written back
// and counted once, or sent as stored in a poisoned packet
RTR_TEST(ring_upsets, 2000000) {
  start(bench);
  RingAccess ring(kRingWords);
  int singles = 0, doubles = 0;
  for (int round = 0; round < 4; ++round) {
    bench.set_sinks(stuck_low());
    // six packets must fit a ring beside the room for a largest one
    const uint64_t longest = kRingWords >= 512 ? 60 : 28;
    for (int i = 0; i < kInputs; ++i)
      for (int n = 0; n < 6; ++n) send_packet(bench, i, 0x40, 4 + static_cast<int>(bench.rng()() % (longest - 3)));
    bench.wait_until([&] { return bench.inputs_idle(); }, 20000, "the packets to be admitted");
    bench.run(100);
    std::vector<Injected> fixed;
    int k = 0;
    for (Packet* p : untouched(bench)) {
      const int w = static_cast<int>(bench.rng()() % static_cast<uint64_t>(p->ring_words()));
      const bool one = k++ % 2 == 0;
      const Injected at = inject(bench, ring, p, w, random_bits(bench, one ? 1 : 2));
      if (one) fixed.push_back(at);
      ++(one ? singles : doubles);
    }
    // the walk writes every single error back while the packets wait
    bench.run(3000);
    for (const Injected& at : fixed)
      if (!clean(ring, at))
        bench.fail("single error at ring " + ring.name(at.ring) + " address " + std::to_string(at.addr) +
                   " not written back after 3,000 cycles");
    bench.set_sinks(round % 2 ? random_sink(bench, 0.5) : nullptr);
    bench.drain();
  }
  bench.set_sinks(nullptr);
  bench.finish();
  bench.figure(std::to_string(singles) + " single errors corrected and counted once, " + std::to_string(doubles) +
               " double errors sent poisoned");
  bench.require(singles >= 4 * kInputs && doubles >= 4 * kInputs, "stimulus: too few upsets");
}

// Review case P7: a single error in a multicast word, read by output 0 and
// by output 1 from 0 to 4 cycles later, counted once
RTR_TEST(multicast_upset, 1000000) {
  start(bench);
  RingAccess ring(kRingWords);
  for (int behind = 0; behind <= 4; ++behind) {
    bench.set_sinks(stuck_low());
    send_packet(bench, 1, 0x41, 120);
    bench.wait_until([&] { return bench.output_busy(0) && bench.output_busy(1); }, 2000, "both outputs to begin");
    bench.run(50);
    Packet* p = bench.model().queue(1).back().get();
    // far beyond what an output holds ahead of its port
    inject(bench, ring, p, 50, random_bits(bench, 1), true);
    const uint64_t now = bench.cycle();
    bench.set_sink(0, nullptr);
    bench.set_sink(1, [now, behind](uint64_t edge) { return edge >= now + static_cast<uint64_t>(behind); });
    bench.drain();
    const uint32_t corrected = bench.peek(kRegCorrected);
    if (corrected != static_cast<uint32_t>(behind + 1))
      bench.fail("CORRECTED is " + std::to_string(corrected) + " after the upset with output 1 " +
                 std::to_string(behind) + " cycles behind, expected " + std::to_string(behind + 1));
  }
  bench.set_sinks(nullptr);
  bench.finish();
}

// Single errors in two to four neighbouring words of a multicast packet,
// read back to back by output 0 and again by output 1 well behind it, more
// than the two write-backs a ring holds pending: each is counted once
RTR_TEST(writeback_queue, 600000) {
  start(bench);
  RingAccess ring(kRingWords);
  for (int errors : {2, 3, 4}) {
    bench.set_sinks(stuck_low());
    send_packet(bench, 2, 0x46, 120);
    bench.wait_until([&] { return bench.output_busy(0) && bench.output_busy(1); }, 2000, "both outputs to begin");
    bench.run(50);
    Packet* p = bench.model().queue(2).back().get();
    const uint32_t before = bench.model().counter(kRegCorrected);
    for (int k = 0; k < errors; ++k) inject(bench, ring, p, 40 + k, random_bits(bench, 1), true);
    const uint64_t now = bench.cycle();
    bench.set_sink(0, nullptr);
    bench.set_sink(1, [now](uint64_t edge) { return edge >= now + 60; });
    bench.drain();
    const uint32_t corrected = bench.peek(kRegCorrected);
    if (corrected != before + static_cast<uint32_t>(errors))
      bench.fail(std::to_string(errors) + " neighbouring single errors counted " + std::to_string(corrected - before) +
                 " times");
  }
  bench.set_sinks(nullptr);
  bench.finish();
}

// Review case P8: a double error waits through a hold of 10,000 cycles
// while the walk passes it again and again, and counts once
RTR_TEST(poison_holdoff, 400000) {
  start(bench, 0x55 & ((1u << (2 * kInputs)) - 1));
  RingAccess ring(kRingWords);
  bench.set_sinks(stuck_low());
  // the packet on the port is long enough that no word of the two behind it
  // can be read ahead
  send_packet(bench, 0, 0x42, 64);
  for (int n = 0; n < 2; ++n) send_packet(bench, 0, 0x42, 20);
  bench.wait_until([&] { return bench.input_idle(0) && bench.output_busy(0); }, 2000, "the packets");
  bench.run(50);
  const auto waiting = bench.model().waiting(0, 0);
  bench.require(waiting.size() == 2, "stimulus: two packets waiting behind the one on the port");
  inject(bench, ring, waiting[0], 3, random_bits(bench, 2));
  inject(bench, ring, waiting[1], 2, random_bits(bench, 1));
  bench.run(10000);
  const uint32_t uncorrectable = bench.peek(kRegUncorrectable);
  const uint32_t corrected = bench.peek(kRegCorrected);
  bench.figure("after 10,000 cycles of hold: UNCORRECTABLE " + std::to_string(uncorrectable) + ", CORRECTED " +
               std::to_string(corrected));
  if (uncorrectable != 1 || corrected != 1)
    bench.fail("one double and one single error counted " + std::to_string(uncorrectable) + " and " +
               std::to_string(corrected) + " times over the hold");
  bench.set_sinks(nullptr);
  bench.finish();
}

namespace {

// TMR registers of the router core, which count in its TMR_FIXES
std::vector<int> core_registers(Bench& bench, TmrAccess& tmr) {
  std::vector<int> regs;
  for (int r = 0; r < tmr.registers(); ++r) {
    bench.trace("TMR register " + tmr.name(r) + " of " + std::to_string(tmr.width(r)) + " bits");
    if (tmr.name(r).find("wrap") == std::string::npos) regs.push_back(r);
  }
  if (regs.empty()) bench.fail("no TMR register found through VPI");
  return regs;
}

void flip_one(Bench& bench, TmrAccess& tmr, int reg) {
  const int copy = static_cast<int>(bench.rng()() % 3);
  const int bit = static_cast<int>(bench.rng()() % static_cast<uint64_t>(tmr.width(reg)));
  tmr.flip(reg, copy, bit);
  bench.model().tmr_fix();
}

}  // namespace

// One copy of every TMR register of the core flipped under traffic: the vote
// wins, TMR_FIXES counts each once, and no packet or counter changes
RTR_TEST(tmr_upsets, 3000000) {
  start(bench);
  TmrAccess tmr;
  std::vector<int> regs = core_registers(bench, tmr);
  std::shuffle(regs.begin(), regs.end(), bench.rng());
  bench.set_sinks(random_sink(bench, 0.7));
  size_t next = 0;
  while (next < regs.size()) {
    for (int i = 0; i < kInputs; ++i)
      for (int k = 0; k < 2; ++k) send_packet(bench, i, 0x43, random_length(bench, 40), 0.1);
    for (int k = 0; k < 10 && next < regs.size(); ++k) {
      bench.run(15 + bench.rng()() % 30);
      flip_one(bench, tmr, regs[next++]);
      // two registers voted at the same edge count twice
      if (k == 5 && next < regs.size()) flip_one(bench, tmr, regs[next++]);
    }
  }
  bench.set_sinks(nullptr);
  bench.finish();
  bench.figure(std::to_string(regs.size()) + " TMR registers flipped once each under traffic");
}

// Review case P9: while an output holds a word through a stall, one copy of
// every TMR register is flipped in turn and the port does not change
RTR_TEST(tmr_held_output, 1500000) {
  start(bench);
  TmrAccess tmr;
  const std::vector<int> regs = core_registers(bench, tmr);
  bench.set_sinks(stuck_low());
  for (int i = 0; i < kInputs; ++i) send_packet(bench, i, 0x44, 30);
  bench.wait_until([&] { return bench.output_busy(0); }, 2000, "a word on the port");
  bench.run(40);
  for (int round = 0; round < 3; ++round)
    for (int r : regs) {
      tmr.flip(r, round, static_cast<int>(bench.rng()() % static_cast<uint64_t>(tmr.width(r))));
      bench.model().tmr_fix();
      bench.run(3);
    }
  const uint32_t fixes = bench.peek(kRegTmrFixes);
  if (fixes != 3 * regs.size())
    bench.fail("TMR_FIXES " + std::to_string(fixes) + " after " + std::to_string(3 * regs.size()) + " flips");
  bench.set_sinks(nullptr);
  bench.finish();
  bench.figure(std::to_string(3 * regs.size()) + " flips during the stall, the held word unchanged");
}

// Upsets every 10,000 cycles under traffic: every single error corrected
// and every double error poisoned, each counted once
RTR_TEST(upset_rate, 3000000) {
  start(bench);
  RingAccess ring(kRingWords);
  bench.set_sinks(random_sink(bench, 0.8));
  int singles = 0, doubles = 0;
  std::vector<Injected> done;
  for (int n = 0; n < 16; ++n) {
    const uint64_t until = bench.cycle() + 10000;
    while (bench.cycle() + 400 < until) {
      for (int i = 0; i < kInputs; ++i)
        if (bench.input_backlog(i) < 40) send_packet(bench, i, 0x45, random_length(bench, 48), 0.1, 20);
      bench.run(100);
    }
    // a short stall builds a backlog to put the upset in
    bench.set_sinks(stuck_low());
    for (int i = 0; i < kInputs; ++i)
      for (int k = 0; k < 3; ++k) send_packet(bench, i, 0x45, random_length(bench, 24));
    bench.run(400);
    const auto waiting = untouched(bench);
    if (waiting.empty()) bench.fail("stimulus: no waiting packet for the upset");
    Packet* p = waiting[bench.rng()() % waiting.size()];
    const bool one = n % 2 == 0;
    done.push_back(inject(bench, ring, p, static_cast<int>(bench.rng()() % static_cast<uint64_t>(p->ring_words())),
                          random_bits(bench, one ? 1 : 2)));
    ++(one ? singles : doubles);
    bench.set_sinks(random_sink(bench, 0.8));
    bench.wait_until([&] { return bench.cycle() >= until; }, 20000, "the next upset");
  }
  bench.set_sinks(nullptr);
  bench.finish();
  bench.figure("upsets every 10,000 cycles: " + std::to_string(singles) + " single errors, each corrected and counted once, " +
               std::to_string(doubles) + " double errors, each poisoned (target every one)");
}

}  // namespace rtrdv
