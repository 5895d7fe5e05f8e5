#include "rtr_tests.h"

namespace rtrdv {

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

uint32_t all_outputs_route() {
  uint32_t route = 0;
  for (int i = 0; i < kInputs; ++i) route |= rtr::Config{kInputs, kOutputs, kRingAddrW}.output_mask() << (2 * i);
  return route;
}

void start(Bench& bench, uint32_t default_route) {
  bench.reset();
  bench.write(rtr::kRegErrEnable, 0x3F);
  bench.write(rtr::kRegEvtEnable, 3);
  bench.write(rtr::kRegDefaultRoute, default_route == 0xFFFFFFFF ? all_outputs_route() : default_route);
  bench.write(rtr::kRegOutEnable, (1u << kOutputs) - 1);
  bench.write(rtr::kRegInEnable, (1u << kInputs) - 1);
}

std::vector<uint32_t> send_packet(Bench& bench, int input, uint16_t apid, int length, double bubble_p,
                                  uint32_t gap_before) {
  const std::vector<uint32_t> words = bench.packet(input, apid, length);
  bench.send(input, rtr::framed(words), bubble_p, 3, gap_before);
  return words;
}

int random_length(Bench& bench, int max_words) {
  const uint64_t r = bench.rng()();
  if (r % 4 == 0) return 2 + static_cast<int>((r >> 8) % 6);
  return 2 + static_cast<int>((r >> 8) % static_cast<uint64_t>(max_words - 1));
}

std::function<bool(uint64_t)> random_sink(Bench& bench, double p_high) {
  return [&bench, p_high](uint64_t) { return std::bernoulli_distribution(p_high)(bench.rng()); };
}

size_t whole_packets(const Bench& bench, int output, size_t first) {
  size_t n = 0;
  const auto& sent = bench.sent(output);
  for (size_t k = first; k < sent.size(); ++k) n += sent[k].whole;
  return n;
}

void random_batch(Bench& bench, int packets_per_input, int max_words, double bubble_p) {
  for (int n = 0; n < packets_per_input; ++n)
    for (int i = 0; i < kInputs; ++i)
      send_packet(bench, i, static_cast<uint16_t>(bench.rng()() % 0x7FF), random_length(bench, max_words), bubble_p,
                  static_cast<uint32_t>(bench.rng()() % 8));
  bench.drain();
}

}  // namespace rtrdv
