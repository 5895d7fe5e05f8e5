// Self-test of the router model: hand-worked cases from the specification
#include <cstdio>
#include <random>
#include <string>

#include "rtr_model.h"
#include "rtr_packets.h"

using namespace rtr;

namespace {

int failures = 0;
int checks = 0;

void check(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

template <typename T>
void check_eq(T seen, T expect, const std::string& what) {
  ++checks;
  if (seen != expect) {
    ++failures;
    std::printf("FAIL: %s: %lld, expected %lld\n", what.c_str(), static_cast<long long>(seen),
                static_cast<long long>(expect));
  }
}

// A model with its own edge count, driven one event per edge
struct Driver {
  Model model;
  uint64_t edge = 0;
  explicit Driver(const Config& c) : model(c) {}

  void write(uint32_t addr, uint32_t data) {
    model.begin_edge(++edge);
    const Refusal r = model.write_refusal(addr, data);
    model.write(addr, data, r == Refusal::Refused);
    model.end_edge();
  }
  Refusal refusal(uint32_t addr, uint32_t data) const { return model.write_refusal(addr, data); }
  void words(int input, const std::vector<Word>& words) {
    for (const Word& w : words) {
      model.begin_edge(++edge);
      model.word(input, w.data, w.first, w.last);
      model.end_edge();
    }
  }
  void idle(int cycles) {
    for (int k = 0; k < cycles; ++k) {
      model.begin_edge(++edge);
      model.end_edge();
    }
  }
  uint32_t drops(int input, int kind) const { return model.counter(reg_drop(input, kind)); }
};

std::mt19937_64 rng(7);

Config default_build() { return Config(); }

Config small_build() {
  Config c;
  c.inputs = 2;
  c.outputs = 1;
  c.ring_addr_w = 8;
  return c;
}

void open_all(Driver& d) {
  d.write(kRegDefaultRoute, 0xFF);
  d.write(kRegOutEnable, 3);
  d.write(kRegInEnable, 0xF);
}

// SECDED columns: weight-3 values in increasing order, then weight 5

void test_secded() {
  check_eq<int>(ring_column(0), 0x07, "column of data bit 0");
  check_eq<int>(ring_column(1), 0x0B, "column of data bit 1");
  check_eq<int>(ring_column(55), 0xE0, "column of data bit 55, the last of weight 3");
  check_eq<int>(ring_column(56), 0x1F, "column of data bit 56, the first of weight 5");
  check_eq<int>(ring_column(64), 0x01, "column of check bit 0");
  check_eq<int>(ring_column(71), 0x80, "column of check bit 7");
  check_eq<int>(ring_check(0), 0, "check bits of zero");
  check_eq<int>(ring_check(3), 0x07 ^ 0x0B, "check bits of 3");
  const uint64_t data = 0x0123456789ABCDEFull;
  const uint8_t c = ring_check(data);
  bool singles = true, doubles = true;
  for (int b = 0; b < 72; ++b) {
    const uint64_t d1 = b < 64 ? data ^ (uint64_t{1} << b) : data;
    const uint8_t c1 = b < 64 ? c : static_cast<uint8_t>(c ^ (1u << (b - 64)));
    singles = singles && ring_syndrome_class(d1, c1) == 1 && ring_correct(d1, c1) == data;
    for (int b2 = b + 1; b2 < 72; ++b2) {
      const uint64_t d2 = b2 < 64 ? d1 ^ (uint64_t{1} << b2) : d1;
      const uint8_t c2 = b2 < 64 ? c1 : static_cast<uint8_t>(c1 ^ (1u << (b2 - 64)));
      doubles = doubles && ring_syndrome_class(d2, c2) == 2;
    }
  }
  check(singles, "every single error found and corrected");
  check(doubles, "every double error found as uncorrectable");
}

// Registers and refusals

void test_registers() {
  for (const Config& c : {default_build(), small_build()}) {
    Driver d(c);
    d.idle(4);
    const std::string b = c.inputs == 4 ? "default: " : "small: ";
    check_eq<uint32_t>(d.model.read(kRegId).value, kIdValue, b + "ID");
    check_eq<uint32_t>(d.model.read(kRegBuild).value, c.inputs == 4 ? 0x924u : 0x812u, b + "BUILD");
    const uint32_t status = c.inputs == 4 ? 0x30Fu : 0x103u;
    check_eq<uint32_t>(d.model.read(kRegStatus).value & d.model.read(kRegStatus).mask, status, b + "STATUS at reset");
    check_eq<uint32_t>(d.model.read(reg_max_words(0)).value, 256, b + "MAX_WORDS0 at reset");
    check_eq<uint32_t>(d.model.read(reg_quantum(0, 0)).value, 256, b + "QUANTUM00 at reset");
    check_eq<uint32_t>(d.model.read(reg_max_words(3)).value, c.inputs == 4 ? 256u : 0u, b + "MAX_WORDS3");
    check_eq<uint32_t>(d.model.read(reg_quantum(1, 1)).value, c.outputs == 2 ? 256u : 0u, b + "QUANTUM11");
    check_eq<uint32_t>(d.model.read(0x005).value, 0, b + "unaligned read");

    // MAX_WORDS: range, quantum, enable and empty
    check(d.refusal(reg_max_words(0), 257) == Refusal::Refused, b + "MAX_WORDS 257 refused");
    check(d.refusal(reg_max_words(0), 1) == Refusal::Refused, b + "MAX_WORDS 1 refused");
    check(d.refusal(reg_max_words(0), 2) == Refusal::Accepted, b + "MAX_WORDS 2 accepted");
    check(d.refusal(reg_max_words(0), 256) == Refusal::Accepted, b + "MAX_WORDS 256 accepted");
    check(d.refusal(reg_max_words(0), 0x300) == Refusal::Accepted, b + "MAX_WORDS field of 0x300 is 256");
    check(d.refusal(reg_quantum(0, 0), 0x1000) == Refusal::Refused, b + "QUANTUM field of 0x1000 is 0");
    d.write(reg_max_words(0), 64);
    d.write(reg_quantum(0, 0), 64);
    check_eq<uint32_t>(d.model.read(reg_quantum(0, 0)).value, 64, b + "QUANTUM00 at MAX_WORDS");
    check(d.refusal(reg_quantum(0, 0), 63) == Refusal::Refused, b + "QUANTUM below MAX_WORDS refused");
    // the P6 sequence: MAX_WORDS above a quantum
    check(d.refusal(reg_max_words(0), 256) == Refusal::Refused, b + "MAX_WORDS above QUANTUM00 refused");
    check(d.refusal(reg_max_words(0), 65) == Refusal::Refused, b + "MAX_WORDS 65 above QUANTUM00 64 refused");
    d.write(kRegInEnable, 1);
    check(d.refusal(reg_max_words(0), 32) == Refusal::Refused, b + "MAX_WORDS while enabled refused");
    d.write(kRegInEnable, 0);
    check(d.refusal(reg_max_words(0), 32) == Refusal::Accepted, b + "MAX_WORDS while disabled and empty accepted");
    // while not empty: a packet waits for a closed-free output that is stalled
    d.write(kRegDefaultRoute, 0x55);
    d.write(kRegOutEnable, 1);
    d.write(kRegInEnable, 1);
    d.words(0, framed(make_packet(rng, 0, 0, 0x10, 8)));
    d.write(kRegInEnable, 0);
    d.idle(20);
    check(d.model.certainly_not_empty(0), b + "a waiting packet keeps EMPTY0 clear");
    check(d.refusal(reg_max_words(0), 32) == Refusal::Refused, b + "MAX_WORDS while not empty refused");
  }
}

// Input rules, drop kinds and routing

void test_inputs() {
  Driver d(default_build());
  open_all(d);
  auto pkt = [&](int input, uint16_t apid, int length) { return framed(make_packet(rng, input, 0, apid, length)); };

  d.words(0, pkt(0, 0x10, 5));
  check_eq<uint32_t>(d.model.counter(reg_packets_in(0)), 1, "a good packet counts");
  check_eq<uint32_t>(d.model.counter(reg_words_in(0)), 5, "its words count");

  // version, idle and early last at word 0
  auto v = pkt(0, 0x10, 5);
  v[0].data |= 1u << 29;
  d.words(0, v);
  check_eq<uint32_t>(d.drops(0, kDropVersion), 1, "VERSION");
  d.words(0, pkt(0, kIdleApid, 5));
  check_eq<uint32_t>(d.drops(0, kDropIdle), 1, "IDLE");
  check_eq<uint32_t>(d.model.read(kRegErrStatus).value & 3, 1, "VERSION sets MALFORMED, IDLE no cause");
  auto early0 = pkt(0, 0x10, 5);
  early0.resize(1);
  early0[0].last = true;
  d.words(0, early0);
  check_eq<uint32_t>(d.drops(0, kDropEarlyLast), 1, "EARLY_LAST at word 0");
  check(d.model.input_state(0) == InputState::Idle, "idle after a drop at a last word");

  // length: not a multiple of four, too long for MAX_WORDS, the largest length field
  auto len = pkt(0, 0x10, 5);
  len[1].data += 1u << 16;
  d.words(0, len);
  check_eq<uint32_t>(d.drops(0, kDropLength), 1, "LENGTH, field not 4 L - 7");
  auto longp = make_packet(rng, 0, 0, 0x10, 4);
  longp[1] = (length_field(257) << 16);
  d.words(0, framed(longp));
  check_eq<uint32_t>(d.drops(0, kDropLength), 2, "LENGTH, 257 words");
  longp[1] = 0xFFFD0000u;
  d.words(0, framed(longp));
  check_eq<uint32_t>(d.drops(0, kDropLength), 3, "LENGTH, the largest field");

  // early and missing last
  auto early = pkt(0, 0x10, 6);
  early.resize(4);
  early[3].last = true;
  d.words(0, early);
  check_eq<uint32_t>(d.drops(0, kDropEarlyLast), 2, "EARLY_LAST at word 3 of 6");
  auto missing = pkt(0, 0x10, 6);
  missing[5].last = false;
  missing.push_back({0x1234, false, true});
  d.words(0, missing);
  check_eq<uint32_t>(d.drops(0, kDropMissingLast), 1, "MISSING_LAST");
  check(d.model.input_state(0) == InputState::Idle, "discarding ends at the next last word");
  auto two = pkt(0, 0x10, 2);
  two[1].last = false;
  d.words(0, two);
  check_eq<uint32_t>(d.drops(0, kDropMissingLast), 2, "MISSING_LAST at word 1 of 2");
  check(d.model.input_state(0) == InputState::Discarding, "discarding after a drop without last");

  // a start flag inside a packet cuts it and the new one counts from word 0
  const uint32_t before = d.model.counter(reg_packets_in(0));
  auto cut = pkt(0, 0x10, 6);
  cut.resize(3);
  d.words(0, cut);
  d.words(0, pkt(0, 0x10, 4));
  check_eq<uint32_t>(d.drops(0, kDropCut), 1, "CUT");
  check_eq<uint32_t>(d.model.counter(reg_packets_in(0)), before + 1, "the packet after a cut is good");

  // no start: one count per run, up to a last word
  d.words(0, {{1, false, false}, {2, false, false}, {3, false, true}, {4, false, false}});
  check_eq<uint32_t>(d.drops(0, kDropNoStart), 2, "NO_START counted once per run");
  d.words(0, pkt(0, 0x10, 3));
  check(d.model.input_state(0) == InputState::Idle, "a start flag ends discarding");

  // disable drops an open packet, without a cause
  const uint32_t causes = d.model.read(kRegErrStatus).value;
  auto open = pkt(0, 0x10, 9);
  open.resize(4);
  d.words(0, open);
  d.write(kRegInEnable, 0xE);
  check_eq<uint32_t>(d.drops(0, kDropDisabled), 1, "DISABLED");
  check_eq<uint32_t>(d.model.read(kRegErrStatus).value, causes, "DISABLED sets no cause");
  const uint32_t packets = d.model.counter(reg_packets_in(0));
  d.words(0, pkt(0, 0x10, 3));
  d.words(0, {{6, false, false}});
  check(d.model.counter(reg_packets_in(0)) == packets && d.drops(0, kDropNoStart) == 2,
        "a disabled input counts nothing");
  d.write(kRegInEnable, 0xF);
  d.words(0, {{5, false, true}});
  check_eq<uint32_t>(d.drops(0, kDropNoStart), 2, "waiting discards silently");
}

void test_routing() {
  Driver d(default_build());
  d.write(kRegOutEnable, 3);
  d.write(kRegInEnable, 0xF);
  int drop = -1;
  // the worked case: entry 3 permits input 0 only, input 2 defaults to output 1
  d.write(reg_route_match(3), route_match(0x123, 0x7FF, true));
  d.write(reg_route_dest(3), route_dest(1, 1));
  d.write(kRegDefaultRoute, 2u << 4);
  check_eq<uint32_t>(d.model.route(2, 0x123, &drop), 0, "P3: APID 0x123 on input 2 not routed");
  check_eq<int>(drop, kDropUnpermitted, "P3: UNPERMITTED");
  check_eq<uint32_t>(d.model.route(0, 0x123, &drop), 1, "APID 0x123 on input 0 to output 0");
  check_eq<uint32_t>(d.model.route(2, 0x124, &drop), 2, "unmatched APID on input 2 takes the default");
  check_eq<uint32_t>(d.model.route(1, 0x124, &drop), 0, "empty default");
  check_eq<int>(drop, kDropUnrouted, "UNROUTED");

  // first match, masks, invalid entries
  d.write(reg_route_match(1), route_match(0x100, 0x700, true));
  d.write(reg_route_dest(1), route_dest(0xF, 2));
  check_eq<uint32_t>(d.model.route(2, 0x123, &drop), 2, "entry 1 matches by mask ahead of entry 3");
  d.write(reg_route_match(0), route_match(0x123, 0x7FF, false));
  d.write(reg_route_dest(0), route_dest(0xF, 3));
  check_eq<uint32_t>(d.model.route(2, 0x123, &drop), 2, "an invalid entry never matches");
  d.write(reg_route_match(0), route_match(0x000, 0x000, true));
  check_eq<uint32_t>(d.model.route(2, 0x555, &drop), 3, "mask zero matches every APID");

  // the decision takes the table after word 0's edge
  Driver e(default_build());
  e.write(kRegOutEnable, 3);
  e.write(kRegInEnable, 1);
  auto w = framed(make_packet(rng, 0, 0, 0x40, 4));
  e.model.begin_edge(++e.edge);
  e.model.word(0, w[0].data, true, false);
  e.model.write(kRegDefaultRoute, 1, false);
  e.model.end_edge();
  e.words(0, {w[1], w[2], w[3]});
  check_eq<uint32_t>(e.model.counter(reg_packets_in(0)), 1, "a route written at word 0's edge applies");
  check_eq<uint32_t>(e.model.queue(0).back()->dest, 1, "its destination");
  e.model.begin_edge(++e.edge);
  e.model.word(0, w[0].data, true, false);
  e.model.end_edge();
  e.write(kRegDefaultRoute, 0);
  e.words(0, {w[1], w[2], w[3]});
  check_eq<uint32_t>(e.model.counter(reg_packets_in(0)), 2, "a route change after word 0 does not apply");

  // outputs the small build lacks are masked off
  Driver s(small_build());
  s.write(kRegDefaultRoute, 0x2);
  check_eq<uint32_t>(s.model.route(0, 0x10, &drop), 0, "small: output 1 only is unrouted");
}

// Outputs: order, fates, flush accounting

void test_outputs() {
  Driver d(default_build());
  open_all(d);
  d.words(0, framed(make_packet(rng, 0, 0, 0x10, 4)));
  d.words(1, framed(make_packet(rng, 1, 0, 0x10, 5)));
  d.words(0, framed(make_packet(rng, 0, 1, 0x10, 6)));
  auto c = d.model.candidates(0);
  check_eq<size_t>(c.size(), 2, "one candidate per input with a waiting packet");
  check(c[0]->serial == 0 && c[0]->words.size() == 4, "input 0 offers its oldest packet");
  d.model.begin_packet(0, c[1]);
  for (int k = 0; k < 5; ++k) d.model.output_word(0);
  d.model.end_packet(0, c[1]);
  check_eq<uint32_t>(d.model.counter(reg_words_out(0)), 5, "WORDS_OUT");
  check(d.model.errors().empty(), "no model error on a legal order");

  // closing: a packet written while output 1 is closed is released
  d.write(kRegOutEnable, 1);
  d.idle(50);
  d.words(2, framed(make_packet(rng, 2, 0, 0x10, 4)));
  d.idle(50);
  bool offered = false;
  for (Packet* p : d.model.candidates(1)) offered = offered || p->input == 2;
  check(!offered, "a packet written while the output is closed is not offered");

  // hold-off: the flush is at the edge that reaches HOLDOFF
  d.write(reg_holdoff(0), 5);
  for (int k = 0; k < 4; ++k) d.model.holdoff_edge(0, true, false, false);
  check(!d.model.flushing(0), "no flush below HOLDOFF");
  d.model.holdoff_edge(0, true, false, true);
  check(!d.model.flushing(0), "W_SAFE stops the count");
  d.model.holdoff_edge(0, true, false, false);
  check(d.model.flushing(0), "flush at HOLDOFF");
  check_eq<uint32_t>(d.model.counter(reg_flushes(0)), 1, "FLUSHES");
  check_eq<uint32_t>(d.model.read(kRegEvtStatus).value, 1, "FLUSH0 cause");
  d.model.holdoff_edge(0, true, false, false);
  check_eq<uint32_t>(d.model.counter(reg_flushes(0)), 1, "one flush per stall");
  d.model.flush_word_accepted(0);
  check(!d.model.flushing(0), "open after the presented word");

  // at the end every unsent packet counts once in FLUSHED
  d.idle(100);
  d.model.settle();
  uint32_t covered = 0;
  for (int o = 0; o < 2; ++o) covered += d.model.counter(reg_packets_out(o)) + d.model.counter(reg_flushed(o));
  check_eq<uint32_t>(covered, 8, "PACKETS_OUT and FLUSHED cover every queued packet once per destination");
  check_eq<size_t>(d.model.errors().size(), 0, "model errors");
  check(d.model.errors().empty() || (std::printf("%s\n", d.model.errors()[0].c_str()), false), "first model error");

  // a disabled output sends what it had begun to read, at most three after
  // the one at its port, and a flushing one begins nothing
  Driver closing(default_build());
  open_all(closing);
  for (uint32_t s = 0; s < 6; ++s) closing.words(0, framed(make_packet(rng, 0, s, 0x10, 4)));
  Packet* current = closing.model.candidates(1)[0];
  closing.model.begin_packet(1, current);
  closing.write(kRegOutEnable, 1);
  for (int k = 0; k < 4; ++k) {
    for (int w = 0; w < 4; ++w) closing.model.output_word(1);
    closing.model.end_packet(1, current);
    if (k == 3) break;
    current = closing.model.candidates(1)[0];
    closing.model.begin_packet(1, current);
  }
  check(closing.model.errors().empty(), "three packets after the one at the port of a disabled output");
  closing.model.begin_packet(1, closing.model.candidates(1)[0]);
  check(!closing.model.errors().empty(), "a fourth packet after the disable is an error");
  Driver flush(default_build());
  open_all(flush);
  flush.write(reg_holdoff(0), 3);
  for (uint32_t s = 0; s < 2; ++s) flush.words(0, framed(make_packet(rng, 0, s, 0x10, 4)));
  Packet* held = flush.model.candidates(0)[0];
  flush.model.begin_packet(0, held);
  for (int w = 0; w < 3; ++w) flush.model.output_word(0);
  for (int k = 0; k < 3; ++k) flush.model.holdoff_edge(0, true, false, false);
  check(flush.model.flushing(0), "flush with the last word on the port");
  flush.model.output_word(0);
  flush.model.end_packet(0, held);
  flush.model.flush_word_accepted(0);
  check_eq<uint32_t>(flush.model.counter(reg_packets_out(0)), 1, "a last word on the port at the flush counts as sent");
  check_eq<uint32_t>(flush.model.counter(reg_flushed(0)), 0, "and not as flushed");

  // a held last word never keeps its entry: it leaves once its other
  // outputs are done, and the word counts as sent if it is taken later
  Driver dead(default_build());
  dead.write(kRegDefaultRoute, 0x1);
  dead.write(kRegOutEnable, 3);
  dead.write(kRegInEnable, 1);
  dead.write(reg_holdoff(0), 3);
  dead.words(0, framed(make_packet(rng, 0, 0, 0x10, 4)));
  dead.words(0, framed(make_packet(rng, 0, 1, 0x10, 4)));
  held = dead.model.candidates(0)[0];
  dead.model.begin_packet(0, held);
  for (int w = 0; w < 3; ++w) dead.model.output_word(0);
  for (int k = 0; k < 3; ++k) dead.model.holdoff_edge(0, true, false, false);
  check(held->done[0], "a last word on the port is done for its output at the flush");
  dead.idle(200);
  check_eq<size_t>(dead.model.queue(0).size(), 0, "entries of a dead output leave with its last word still held");
  check(dead.model.certainly_empty(0), "the input is empty behind a held last word");
  dead.model.output_word(0);
  dead.model.end_packet(0, held);
  dead.model.flush_word_accepted(0);
  check_eq<uint32_t>(dead.model.counter(reg_packets_out(0)), 1, "a held last word taken late counts as sent");
  check_eq<uint32_t>(dead.model.counter(reg_flushed(0)), 1, "the packet behind it counts as flushed");
  check(dead.model.errors().empty(), "no model error behind a held last word");

  // a cut packet counts as flushed at the flush
  Driver cut(default_build());
  cut.write(kRegDefaultRoute, 0x1);
  cut.write(kRegOutEnable, 3);
  cut.write(kRegInEnable, 1);
  cut.write(reg_holdoff(0), 3);
  cut.words(0, framed(make_packet(rng, 0, 0, 0x10, 4)));
  Packet* cut_packet = cut.model.candidates(0)[0];
  cut.model.begin_packet(0, cut_packet);
  cut.model.output_word(0);
  for (int k = 0; k < 3; ++k) cut.model.holdoff_edge(0, true, false, false);
  check_eq<uint32_t>(cut.model.counter(reg_flushed(0)), 1, "a packet cut by the flush counts at once");
  cut.model.output_word(0);
  cut.model.cut_packet(0, cut_packet);
  check_eq<uint32_t>(cut.model.counter(reg_flushed(0)), 1, "and once");

  // passing over a packet that had to be sent is an error
  Driver e(default_build());
  open_all(e);
  e.words(0, framed(make_packet(rng, 0, 0, 0x10, 4)));
  e.words(0, framed(make_packet(rng, 0, 1, 0x10, 4)));
  e.idle(20);
  Packet* second = e.model.queue(0)[1].get();
  e.model.begin_packet(0, second);
  check(!e.model.errors().empty(), "order kept per input and output");
}

void test_upsets() {
  Driver d(default_build());
  open_all(d);
  d.words(0, framed(make_packet(rng, 0, 0, 0x10, 7)));
  Packet* p = d.model.queue(0).back().get();
  d.model.ring_flip(p, 1, uint64_t{1} << 40, 0);
  check_eq<uint32_t>(d.model.counter(kRegCorrected), 1, "single error counted");
  check(!p->poisoned() && p->sent_words() == p->words, "single error corrected in what is sent");
  d.model.ring_flip(p, 3, uint64_t{1} << 33, 0);
  check(!p->poisoned() && d.model.counter(kRegCorrected) == 2, "a flip in the padding of an odd last word is a single error");
  d.model.ring_flip(p, 2, 3, 0);
  check(p->poisoned(), "double error poisons");
  check_eq<uint32_t>(p->sent_words()[4], p->words[4] ^ 3, "double error sent as stored");
  check_eq<uint32_t>(d.model.counter(kRegUncorrectable), 1, "UNCORRECTABLE once per packet");
  // the specification's example: four inputs, MAX_WORDS = QUANTUM = 256
  check_eq<uint64_t>(d.model.service_bound(0, 0), 3074, "B_io at reset");
}

void test_admission() {
  for (const Config& c : {default_build(), small_build()}) {
    Driver d(c);
    d.write(kRegDefaultRoute, 0x55);
    d.write(kRegOutEnable, 1);
    d.write(kRegInEnable, 1);
    // P2: 15 entries valid and one reserved by a 2-word packet
    for (uint32_t s = 0; s < 16; ++s) {
      check(!d.model.admission_certain_low(0), "room for packet " + std::to_string(s));
      d.words(0, framed(make_packet(rng, 0, s, 0x10, 2)));
    }
    check(d.model.admission_certain_low(0), "16 entries: rin_tready low before the next first word");
    Driver r(c);
    r.write(kRegDefaultRoute, 0x55);
    r.write(kRegOutEnable, 1);
    r.write(kRegInEnable, 1);
    const int fit = c.ring_words() / 128;
    for (int s = 0; s < fit; ++s) r.words(0, framed(make_packet(rng, 0, static_cast<uint32_t>(s), 0x10, 256)));
    check(r.model.admission_certain_low(0), "ring full after " + std::to_string(fit) + " packets of 256 words");
  }
}

// Boundary cells: the first cell of each port in the specification's table

void test_cells() {
  struct First {
    const char* port;
    int full, small;
  };
  const First firsts[] = {{"rin_tdata", 0, 0},        {"rin_tuser", 128, 64},    {"rin_tlast", 132, 66},
                          {"rin_tvalid", 136, 68},    {"rout_tready", 140, 70},  {"apb_paddr", 142, 71},
                          {"apb_psel", 154, 83},      {"apb_penable", 155, 84},  {"apb_pwrite", 156, 85},
                          {"apb_pwdata", 157, 86},    {"apb_pstrb", 189, 118},   {"apb_pprot", 193, 122},
                          {"rin_tready", 196, 125},   {"rout_tdata", 200, 127},  {"rout_tuser", 264, 159},
                          {"rout_tlast", 268, 161},   {"rout_tvalid", 270, 162}, {"apb_prdata", 272, 163},
                          {"apb_pready", 304, 195},   {"apb_pslverr", 305, 196}, {"irq_error", 306, 197},
                          {"irq_event", 307, 198}};
  const mlg::WrapperModel full(wbr_cells(4, 2)), small(wbr_cells(2, 1));
  check_eq<int>(full.wbr_length(), 308, "default build WBR length");
  check_eq<int>(small.wbr_length(), 199, "small build WBR length");
  for (const First& f : firsts) {
    check_eq<int>(full.cell_index(f.port, 0), f.full, std::string("default build first cell of ") + f.port);
    check_eq<int>(small.cell_index(f.port, 0), f.small, std::string("small build first cell of ") + f.port);
  }
}

}  // namespace

int main() {
  test_secded();
  test_registers();
  test_inputs();
  test_routing();
  test_outputs();
  test_upsets();
  test_admission();
  test_cells();
  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    std::printf("FAIL rtr_model_selftest\n");
    return 1;
  }
  std::printf("PASS rtr_model_selftest\n");
  return 0;
}
