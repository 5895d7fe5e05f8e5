// Script and expected results of the netlist test, taken from the reference model

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "mlg_model.h"

namespace {

enum Op : uint32_t {
  kOpWrite = 1,
  kOpRead = 2,
  kOpWaitInit = 3,
  kOpFrame = 4,
  kOpPackets = 5,
  kOpUpset = 6,
  kOpIdle = 7,
  kOpEnd = 8,
  kOpWaitPixels = 9,
  kOpPacketBase = 10,
  kOpAxiWriteBeat = 11,
  kOpAxiWrite = 12,
  kOpAxiReadBeat = 13,
  kOpAxiRead = 14,
};

constexpr int kUpsetChannel = 0;
constexpr int kTilesWide = 2;
constexpr int kTilesHigh = 2;
constexpr int kWidth = 16 * kTilesWide;
constexpr int kHeight = 16 * kTilesHigh;
constexpr uint32_t kWeightSeed = 0x13579BDF;
constexpr uint32_t kHashSeed = 0x2468ACE0;
constexpr int kUpsetBit = 5;
constexpr uint64_t kApbCycles = 3;
constexpr uint64_t kFrameGap = 40;

struct Step {
  uint32_t op, addr, data, mask;
};

uint32_t channel_reg(int ch, uint32_t offset) { return 0x100 + 0x100 * static_cast<uint32_t>(ch) + offset; }
uint32_t encoder_reg(int ch, uint32_t offset) { return 0x800 + 0x100 * static_cast<uint32_t>(ch) + offset; }

class Script {
 public:
  explicit Script(mlg::Build build) : model_(build), channels_(build.channels), expected_(build.channels) {}

  void reset() {
    edge_ = 20;
    model_.reset(edge_);
    model_.set_init_done(false);
  }

  void wait_init(uint64_t bank_depth) {
    steps_.push_back({kOpWaitInit, 0x008, 1, 1});
    edge_ += 2 * bank_depth + 100;
    model_.sync(edge_);
    model_.set_init_done(true);
  }

  void write(uint32_t addr, uint32_t data) {
    edge_ += kApbCycles;
    model_.apb_write(edge_, addr, data, false);
    check_model();
    steps_.push_back({kOpWrite, addr, data, 0});
  }

  void read(uint32_t addr) {
    edge_ += kApbCycles;
    model_.sync(edge_);
    const mlg::Expect e = model_.apb_expect(addr);
    steps_.push_back({kOpRead, addr, e.value, e.mask});
  }

  // One frame on every channel, in step
  void frames(const std::vector<std::vector<uint16_t>>& images) {
    edge_ += kFrameGap;
    const uint64_t start = edge_;
    for (int ch = 0; ch < channels_; ++ch) {
      const uint32_t first = static_cast<uint32_t>(pixels_.size());
      for (int y = 0; y < kHeight; ++y) {
        for (int x = 0; x < kWidth; ++x) {
          const bool sof = x == 0 && y == 0;
          const bool eol = x == kWidth - 1;
          const bool last = eol && y == kHeight - 1;
          const uint16_t value = images[ch][static_cast<size_t>(y) * kWidth + x];
          pixels_.push_back((sof ? 1u << 18 : 0) | (eol ? 1u << 17 : 0) | (last ? 1u << 16 : 0) | value);
        }
      }
      steps_.push_back({kOpFrame, first, static_cast<uint32_t>(pixels_.size()) - first, static_cast<uint32_t>(ch)});
    }
    for (int i = 0; i < kWidth * kHeight; ++i) {
      for (int ch = 0; ch < channels_; ++ch) {
        const uint32_t word = pixels_[pixels_.size() - static_cast<size_t>(channels_ - ch) * kWidth * kHeight + i];
        model_.pixel(start + 1 + i, ch, static_cast<uint16_t>(word & 0xFFFF), (word >> 18) & 1, (word >> 17) & 1,
                     (word >> 16) & 1);
      }
    }
    edge_ = start + kWidth * kHeight;
    check_model();
    steps_.push_back({kOpWaitPixels, 0, 0, 0});
  }

  // Every summary so far is sent, because the bucket starts full and holds
  // more than the test's packets, so no outcome depends on timing.
  void packets(uint64_t drain_cycles) {
    edge_ += drain_cycles;
    model_.sync(edge_);
    for (int ch = 0; ch < channels_; ++ch) {
      const auto& summaries = model_.summaries(ch);
      for (size_t i = expected_[ch].size() / mlg::kPacketWords; i < summaries.size(); ++i) {
        const mlg::Summary& s = summaries[i];
        if (s.decision != 1) fail("summary " + std::to_string(i) + " has no send decision");
        mlg::ObservedPacket p;
        p.bytes = mlg::build_packet(s, 0x100 + ch, ch, static_cast<uint32_t>(i), 0, 0);
        p.first_edge = edge_;
        p.last_edge = edge_;
        model_.packet(p);
        check_model();
        for (int w = 0; w < mlg::kPacketWords; ++w) {
          expected_[ch].push_back((static_cast<uint32_t>(p.bytes[4 * w]) << 24) | (p.bytes[4 * w + 1] << 16) |
                                  (p.bytes[4 * w + 2] << 8) | p.bytes[4 * w + 3]);
        }
      }
      steps_.push_back({kOpPackets, static_cast<uint32_t>(ch),
                        static_cast<uint32_t>(expected_[ch].size() / mlg::kPacketWords), 0});
    }
    edge_ += 400;
    model_.finish_packets(edge_);
    model_.quiesce(edge_);
    check_model();
  }

  // A burst of 64-bit beats, as one step per beat and then the burst
  void axi_write(uint32_t word, const std::vector<uint64_t>& data) {
    const int len = static_cast<int>(data.size()) - 1;
    for (size_t i = 0; i < data.size(); ++i) {
      steps_.push_back({kOpAxiWriteBeat, static_cast<uint32_t>(i), static_cast<uint32_t>(data[i]),
                        static_cast<uint32_t>(data[i] >> 32)});
    }
    edge_ += 4 * data.size() + 20;
    const int resp = model_.axi_write(edge_, 8 * word, len, 3, 1, data, std::vector<uint8_t>(data.size(), 0xFF));
    check_model();
    steps_.push_back({kOpAxiWrite, 8 * word, static_cast<uint32_t>(len), static_cast<uint32_t>(resp)});
  }

  // The expected beats lead the burst; every beat must carry the burst's response
  void axi_read(uint32_t word, int beats) {
    edge_ += 4 * static_cast<uint64_t>(beats) + 20;
    const std::vector<mlg::AxiBeat> expected = model_.axi_read(edge_, 8 * word, beats - 1, 3, 1);
    check_model();
    for (size_t i = 0; i < expected.size(); ++i) {
      if (expected[i].resp != expected[0].resp) fail("read burst mixes responses");
      steps_.push_back({kOpAxiReadBeat, static_cast<uint32_t>(i), static_cast<uint32_t>(expected[i].data),
                        static_cast<uint32_t>(expected[i].data >> 32)});
    }
    steps_.push_back({kOpAxiRead, 8 * word, static_cast<uint32_t>(beats - 1), static_cast<uint32_t>(expected[0].resp)});
  }

  // First words of the eight-word groups (one row of all banks) that hold
  // the channel's first inserts
  std::vector<uint32_t> inserted_groups(int ch, size_t count) const {
    std::vector<uint32_t> groups;
    for (const mlg::TileTrace& t : model_.trace(ch)) {
      for (int word : t.insert_words) {
        const uint32_t group = static_cast<uint32_t>(word) & ~7u;
        if (groups.size() < count && std::find(groups.begin(), groups.end(), group) == groups.end())
          groups.push_back(group);
      }
    }
    if (groups.size() < count) fail("channel " + std::to_string(ch) + " inserted too little");
    return groups;
  }

  void upset(uint32_t bit) {
    edge_ += 4;
    model_.sync(edge_);
    model_.tmr_fix();
    steps_.push_back({kOpUpset, bit, 0, 0});
  }

  void idle(uint32_t cycles) {
    edge_ += cycles;
    steps_.push_back({kOpIdle, 0, cycles, 0});
  }

  void end() { steps_.push_back({kOpEnd, 0, 0, 0}); }

  const mlg::Model& model() const { return model_; }
  size_t tiles(int ch) const { return model_.trace(ch).size(); }
  size_t packet_count() const {
    size_t words = 0;
    for (const auto& e : expected_) words += e.size();
    return words / mlg::kPacketWords;
  }

  // script.hex has four words per step (op, address, data, mask), pixels.hex
  // one word per pixel (SOF in bit 18, EOL in 17, EOF in 16), and
  // packets.hex the expected packets grouped by channel. The packet bases
  // lead the script, so that the testbench can place a packet as soon as it
  // arrives.
  void save(const std::string& dir) const {
    FILE* f = open(dir + "/script.hex");
    uint32_t base = 0;
    for (int ch = 0; ch < channels_; ++ch) {
      const uint32_t count = static_cast<uint32_t>(expected_[ch].size() / mlg::kPacketWords);
      std::fprintf(f, "%08x %08x %08x %08x\n", kOpPacketBase, ch, base, count);
      base += static_cast<uint32_t>(expected_[ch].size());
    }
    for (const Step& s : steps_) std::fprintf(f, "%08x %08x %08x %08x\n", s.op, s.addr, s.data, s.mask);
    std::fclose(f);
    f = open(dir + "/pixels.hex");
    for (uint32_t p : pixels_) std::fprintf(f, "%05x\n", p);
    std::fclose(f);
    f = open(dir + "/packets.hex");
    for (const auto& e : expected_)
      for (uint32_t w : e) std::fprintf(f, "%08x\n", w);
    std::fclose(f);
  }

  [[noreturn]] static void fail(const std::string& text) {
    std::fprintf(stderr, "expect: %s\n", text.c_str());
    std::exit(1);
  }

 private:
  void check_model() const {
    if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  }

  static FILE* open(const std::string& path) {
    FILE* f = std::fopen(path.c_str(), "w");
    if (!f) fail("cannot write " + path);
    return f;
  }

  mlg::Model model_;
  int channels_;
  uint64_t edge_ = 0;
  std::vector<Step> steps_;
  std::vector<uint32_t> pixels_;
  std::vector<std::vector<uint32_t>> expected_;
};

// Smooth background with a few bright and dark discs and some noise
std::vector<uint16_t> scene(std::mt19937_64& rng) {
  std::vector<uint16_t> image(static_cast<size_t>(kWidth) * kHeight);
  const int base = 600 + static_cast<int>(rng() % 2000);
  const int slope_x = static_cast<int>(rng() % 21) - 10;
  const int slope_y = static_cast<int>(rng() % 21) - 10;
  struct Disc {
    int x, y, radius, step;
  };
  std::vector<Disc> discs;
  for (int i = 0; i < 4; ++i) {
    discs.push_back({static_cast<int>(rng() % kWidth), static_cast<int>(rng() % kHeight),
                     3 + static_cast<int>(rng() % 10), static_cast<int>(rng() % 1600) - 800});
  }
  for (int y = 0; y < kHeight; ++y) {
    for (int x = 0; x < kWidth; ++x) {
      int v = base + slope_x * x + slope_y * y + static_cast<int>(rng() % 32);
      for (const Disc& d : discs) {
        if ((x - d.x) * (x - d.x) + (y - d.y) * (y - d.y) < d.radius * d.radius) v += d.step;
      }
      image[static_cast<size_t>(y) * kWidth + x] = static_cast<uint16_t>(std::clamp(v, 0, 0xFF0));
    }
  }
  return image;
}

std::vector<uint16_t> noise(std::mt19937_64& rng) {
  std::vector<uint16_t> image(static_cast<size_t>(kWidth) * kHeight);
  for (auto& p : image) p = static_cast<uint16_t>(rng() & 0xFFF);
  return image;
}

}  // namespace

int main(int argc, char** argv) {
  int channels = 0;
  int bank_depth = 0;
  std::string out;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--channels")) channels = std::atoi(argv[i + 1]);
    else if (!std::strcmp(argv[i], "--bank-depth")) bank_depth = std::atoi(argv[i + 1]);
    else if (!std::strcmp(argv[i], "--out")) out = argv[i + 1];
    else Script::fail(std::string("unknown option ") + argv[i]);
  }
  if (channels < 1 || channels > 4 || (bank_depth != 1024 && bank_depth != 4096) || out.empty())
    Script::fail("usage: expect --channels N --bank-depth D --out DIR");

  mlg::Build build;
  build.channels = channels;
  build.bank_depth = bank_depth;
  Script script(build);
  std::mt19937_64 rng(20261220);

  // Identity and the initial clear
  script.reset();
  script.read(0x000);
  script.read(0x004);
  script.wait_init(static_cast<uint64_t>(bank_depth));
  script.read(0x008);

  // Register round trips and channel set-up
  for (int ch = 0; ch < channels; ++ch) {
    script.write(encoder_reg(ch, 0x60), kWeightSeed + 0x01010101u * static_cast<uint32_t>(ch));
    script.write(encoder_reg(ch, 0x7C), 4);
    script.idle(static_cast<uint32_t>(mlg::kWeightFillCycles) + 4);
    script.write(channel_reg(ch, 0x14), kHashSeed ^ (0x11111111u * static_cast<uint32_t>(ch)));
    script.write(channel_reg(ch, 0x08), kTilesWide | (kTilesHigh << 16));
    script.write(channel_reg(ch, 0x24), 4);
    script.write(channel_reg(ch, 0x28), 2 | (1 << 16));
    script.read(encoder_reg(ch, 0x60));
    script.read(channel_reg(ch, 0x14));
    script.read(channel_reg(ch, 0x08));
  }
  script.write(0x024, 0x1FF);
  script.read(0x024);
  for (int ch = 0; ch < channels; ++ch) {
    script.write(channel_reg(ch, 0x00), 0x3);
    script.read(channel_reg(ch, 0x00));
  }

  // Frames on every channel: two scenes, the first again once learned, then noise
  std::vector<std::vector<std::vector<uint16_t>>> images(4, std::vector<std::vector<uint16_t>>(channels));
  for (int ch = 0; ch < channels; ++ch) {
    images[0][ch] = scene(rng);
    images[1][ch] = scene(rng);
    images[2][ch] = images[0][ch];
    images[3][ch] = noise(rng);
  }
  for (const auto& frame : images) script.frames(frame);
  script.packets(2000);
  for (int ch = 0; ch < channels; ++ch) {
    if (script.tiles(ch) != 4 * kTilesWide * kTilesHigh)
      Script::fail("model saw " + std::to_string(script.tiles(ch)) + " tiles on channel " + std::to_string(ch));
  }

  // Counters after the frames
  for (int ch = 0; ch < channels; ++ch) {
    script.read(channel_reg(ch, 0x90));
    script.read(channel_reg(ch, 0x94));
    script.read(channel_reg(ch, 0x98));
    script.read(channel_reg(ch, 0x04));
  }
  script.read(0x020);
  script.read(0x038);

  // Filter words through the AXI window: what each channel learned, then an
  // upload into the last channel's shadow half and its read-back
  for (int ch = 0; ch < channels; ++ch) {
    for (uint32_t group : script.inserted_groups(ch, 4)) script.axi_read(group, 8);
  }
  const uint32_t upload = static_cast<uint32_t>(script.model().partition_first_word(channels - 1) +
                                                script.model().partition_words(channels - 1) / 2);
  std::vector<uint64_t> data;
  for (int i = 0; i < 8; ++i) data.push_back(rng() | 1);
  script.axi_write(upload, data);
  script.axi_read(upload, 8);
  script.read(0x03C);
  script.read(0x040);

  // One copy of a weight seed is upset, outvoted and counted
  script.upset(kUpsetBit);
  script.idle(4);
  script.read(encoder_reg(kUpsetChannel, 0x60));
  script.read(0x038);
  script.read(0x020);
  script.end();

  script.save(out);
  std::printf("expect: %d channels, %zu packets\n", channels, script.packet_count());
  return 0;
}
