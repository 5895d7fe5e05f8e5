// Top-level test registry and shared steps
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace harness {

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

#define HARNESS_TEST(name, max_cycles)                                    \
  static void test_##name(Bench& bench);                                  \
  static Register register_##name(#name, max_cycles, test_##name);        \
  static void test_##name(Bench& bench)

inline uint32_t ch_reg(int ch, uint32_t offset) { return 0x100 + 0x100 * ch + offset; }
inline uint32_t enc_reg(int ch, uint32_t offset) { return 0x800 + 0x100 * ch + offset; }

struct ChannelSetup {
  int width = 4;
  int height = 4;
  bool learn = true;
  bool aging = false;
  int period = 0;
  int bands = 8;
  int k = 4;
  int part_base = -1;
  int part_size = -1;
  bool seeds = false;
  uint32_t weight_seed = 0;
  uint32_t hash_seed = 0;
  int lthresh = 9;
  int satlim = 256;
  int novelty = 8;
  int trig_on = 16;
  int trig_off = 8;
  uint32_t token_rate = 0x100;
  uint32_t token_depth = 1024;
  int sat_level = 0xFFF;
  int fill = 0;
  std::vector<uint32_t> dead;
  uint32_t watchdog = 0x100000;
  int apid = -1;
};

// Reset, wait for the initial clear
void start(Bench& bench);
// Program a disabled, idle channel and enable it
void setup_channel(Bench& bench, int ch, const ChannelSetup& s);
uint32_t ctrl_value(const ChannelSetup& s, bool enable);
// Start a weight command (1 WRITE, 2 READ, 4 FILL) of a disabled, idle
// channel and wait until WEIGHT_BUSY falls
void weight_command(Bench& bench, int ch, uint32_t command);
// Disable a channel and wait until it is idle
void disable_channel(Bench& bench, int ch);
// Clear the partition of a disabled channel and wait until it is done
void clear_partition(Bench& bench, int ch);
void send(Bench& bench, int ch, const Image& img, const FrameOptions& opt = FrameOptions());
// Drain, compare every register and the interrupts
void finish(Bench& bench);
// Read back through AXI every word the channel's tiles touched
void readback_touched(Bench& bench, int ch);
// An AXI write of random words from a word address, with a random ID
AxiWrite upload(Bench& bench, int word, int beats);
// A one-beat AXI write of a whole word
AxiWrite word_write(uint32_t id, int word, uint64_t value);

}  // namespace harness
