// Compressor top-level test registry and shared steps
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "cmp_bench.h"

namespace cmpdv {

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

#define CMP_TEST(name, max_cycles)                                 \
  static void test_##name(Bench& bench);                           \
  static Register register_##name(#name, max_cycles, test_##name); \
  static void test_##name(Bench& bench)

// Reset, then enable the input with every interrupt cause enabled
void start(Bench& bench);
// A tile with its descriptor on channel, numbered by serial
cmp::Tile with_desc(cmp::Tile tile, int channel, int serial);
// Send tiles back to back and check every packet on the way
void send_all(Bench& bench, const std::vector<cmp::Tile>& tiles, double bubble_p = 0.0);
// Tiles as the driver sent them must come out in order, each whole
void expect_tiles(Bench& bench, size_t first_packet, const std::vector<cmp::Tile>& tiles);
// Random pkt_tready with the given probability of high
std::function<bool(uint64_t)> random_sink(Bench& bench, double p_high);

}  // namespace cmpdv
