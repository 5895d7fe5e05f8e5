// Router top-level test registry and shared steps
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "rtr_bench.h"

namespace rtrdv {

struct TestCase {
  std::string name;
  uint64_t max_cycles;
  std::function<void(Bench&)> body;
};

std::vector<TestCase>& registry();

struct Register {
  Register(const std::string& name, uint64_t max_cycles, std::function<void(Bench&)> body) {
    registry().push_back({name, max_cycles, std::move(body)});
  }
};

#define RTR_TEST(name, max_cycles)                                 \
  static void test_##name(Bench& bench);                           \
  static Register register_##name(#name, max_cycles, test_##name); \
  static void test_##name(Bench& bench)

// Every input's unmatched packets to every output
uint32_t all_outputs_route();
// Reset, then open the outputs and enable the inputs, every interrupt
// cause enabled
void start(Bench& bench, uint32_t default_route = 0xFFFFFFFF);
// A well formed packet on input, framed and queued
std::vector<uint32_t> send_packet(Bench& bench, int input, uint16_t apid, int length, double bubble_p = 0.0,
                                  uint32_t gap_before = 0);
// Random lengths of at least 2 words with a bias to the short ones
int random_length(Bench& bench, int max_words);
// Random rout_tready with the given probability of high
std::function<bool(uint64_t)> random_sink(Bench& bench, double p_high);
// Packets sent whole on an output since index first
size_t whole_packets(const Bench& bench, int output, size_t first = 0);
// Send a batch of random packets on every input and check them all out
void random_batch(Bench& bench, int packets_per_input, int max_words, double bubble_p);

}  // namespace rtrdv
