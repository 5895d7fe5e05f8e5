// Script and expected packets of the compressor's netlist test, taken from its reference model

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "cmp_content.h"
#include "cmp_model.h"

namespace {

enum Op : uint32_t {
  kOpWrite = 1,
  kOpRead = 2,
  kOpTile = 3,
  kOpWaitTiles = 4,
  kOpPackets = 5,
  kOpUpset = 6,
  kOpIdle = 7,
  kOpEnd = 8,
  kOpIrq = 9,
};

constexpr int kUpsetBit = 3;

struct Step {
  uint32_t op, a, b, c;
};

class Script {
 public:
  void write(uint32_t addr, uint32_t data) {
    model_.write(addr, data);
    steps_.push_back({kOpWrite, addr, data, 0});
  }

  void read(uint32_t addr) {
    const cmp::Expect e = model_.read(addr);
    steps_.push_back({kOpRead, addr, e.value, e.mask});
  }

  void tile(const cmp::Tile& tile) {
    const uint32_t first = static_cast<uint32_t>(beats_.size());
    for (const cmp::Beat& beat : cmp::tile_beats(tile)) {
      model_.beat(edge_++, beat);
      beats_.push_back({beat.data, beat.user, beat.last});
    }
    steps_.push_back({kOpTile, first, static_cast<uint32_t>(beats_.size()) - first, 0});
    check_model();
  }

  // Every tile accepted so far leaves as a packet, in order. Hold-off is
  // off, so the output's stalls change no register.
  void packets() {
    steps_.push_back({kOpWaitTiles, 0, 0, 0});
    while (!model_.pending().empty()) {
      const cmp::ExpectedPacket p = model_.start_packet();
      model_.packet_sent(p);
      check_model();
      index_.push_back({static_cast<uint32_t>(words_.size()), static_cast<uint32_t>(p.words.size()),
                        cmp::raw_crc(p.tile)});
      words_.insert(words_.end(), p.words.begin(), p.words.end());
    }
    steps_.push_back({kOpPackets, static_cast<uint32_t>(index_.size()), 0, 0});
    idle(50);
  }

  void irq() {
    steps_.push_back({kOpIrq, model_.irq_error() ? 1u : 0u, model_.irq_event() ? 1u : 0u, 0});
  }

  void upset(uint32_t bit) {
    model_.tmr_fix();
    steps_.push_back({kOpUpset, bit, 0, 0});
    idle(4);
  }

  void idle(uint32_t cycles) { steps_.push_back({kOpIdle, cycles, 0, 0}); }

  void end() { steps_.push_back({kOpEnd, 0, 0, 0}); }

  size_t packet_count() const { return index_.size(); }
  size_t word_count() const { return words_.size(); }

  // script.hex has four words per step, beats.hex one beat per line (user
  // in bit 33, last in bit 32), packets.hex every expected word in order,
  // and index.hex three words per packet (first word, length, raw CRC).
  void save(const std::string& dir) const {
    FILE* f = open(dir + "/script.hex");
    for (const Step& s : steps_) std::fprintf(f, "%08x %08x %08x %08x\n", s.op, s.a, s.b, s.c);
    std::fclose(f);
    f = open(dir + "/beats.hex");
    for (const BeatLine& b : beats_)
      std::fprintf(f, "%01x%08x\n", (b.user ? 2u : 0u) | (b.last ? 1u : 0u), b.data);
    std::fclose(f);
    f = open(dir + "/packets.hex");
    for (uint32_t w : words_) std::fprintf(f, "%08x\n", w);
    std::fclose(f);
    f = open(dir + "/index.hex");
    for (const Index& i : index_) std::fprintf(f, "%08x\n%08x\n%08x\n", i.first, i.words, i.crc);
    std::fclose(f);
  }

  [[noreturn]] static void fail(const std::string& text) {
    std::fprintf(stderr, "cmp_expect: %s\n", text.c_str());
    std::exit(1);
  }

 private:
  struct BeatLine {
    uint32_t data;
    bool user, last;
  };
  struct Index {
    uint32_t first, words, crc;
  };

  void check_model() const {
    if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  }

  static FILE* open(const std::string& path) {
    FILE* f = std::fopen(path.c_str(), "w");
    if (!f) fail("cannot write " + path);
    return f;
  }

  cmp::Model model_;
  uint64_t edge_ = 0;
  std::vector<Step> steps_;
  std::vector<BeatLine> beats_;
  std::vector<uint32_t> words_;
  std::vector<Index> index_;
};

// Every option of the option table once, one per block
cmp::Tile option_tile(std::mt19937_64& rng) {
  cmp::Deltas deltas{};
  for (int block = 0; block < cmp::kBlocks; ++block) {
    const auto values = cmp::block_for_option(block % cmp::kOptions, rng);
    for (int i = 0; i < 16; ++i) deltas[block * cmp::kTileSize + i] = values[i];
  }
  return cmp::tile_from_deltas(static_cast<uint16_t>(rng() & 0xFFF), deltas);
}

cmp::Tile with_desc(cmp::Tile tile, int channel, int serial) {
  tile.desc = cmp::make_desc(channel, 0x120 + serial, serial / 8, serial % 8, serial % 16);
  return tile;
}

}  // namespace

int main(int argc, char** argv) {
  std::string out;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--out")) out = argv[i + 1];
    else Script::fail(std::string("unknown option ") + argv[i]);
  }
  if (out.empty()) Script::fail("usage: cmp_expect --out DIR");

  Script script;
  std::mt19937_64 rng(20261221);

  // Identity and reset values
  script.read(cmp::kRegId);
  script.read(cmp::kRegCtrl);
  script.read(cmp::kRegChannelMask);
  script.read(cmp::kRegStatus);
  for (int c = 0; c < cmp::kChannels; ++c) script.read(cmp::kRegApid0 + 4 * c);
  script.irq();

  // Set-up
  for (int c = 0; c < cmp::kChannels; ++c) script.write(cmp::kRegApid0 + 4 * c, 0x155 + 0x211 * c);
  script.write(cmp::kRegErrEnable, 0x7F);
  script.write(cmp::kRegEvtEnable, 0x2);
  script.write(cmp::kRegCtrl, 1);
  script.read(cmp::kRegCtrl);
  for (int c = 0; c < cmp::kChannels; ++c) script.read(cmp::kRegApid0 + 4 * c);
  script.irq();

  // Tiles of different content on every channel
  std::vector<cmp::Tile> tiles;
  tiles.push_back(cmp::flat_tile(0x123));
  tiles.push_back(cmp::gradient_tile(100, 3, 5));
  tiles.push_back(cmp::noise_tile(rng, 4));
  tiles.push_back(cmp::spike_tile(rng, 800, 6));
  tiles.push_back(cmp::edge_tile(true, 7, 200, 3000));
  tiles.push_back(cmp::run_tile(rng, {3, 9}));
  tiles.push_back(option_tile(rng));
  tiles.push_back(cmp::random_tile(rng));
  tiles.push_back(cmp::flat_tile(0));
  tiles.push_back(cmp::edge_tile(false, 11, 4000, 17));
  int serial = 0;
  for (const cmp::Tile& t : tiles) {
    script.tile(with_desc(t, serial % cmp::kChannels, serial));
    ++serial;
  }
  script.packets();

  script.read(cmp::kRegTilesAccepted);
  script.read(cmp::kRegPacketsSent);
  script.read(cmp::kRegWordsSent);
  for (int c = 0; c < cmp::kChannels; ++c) script.read(cmp::kRegSeqCount0 + 4 * c);
  script.read(cmp::kRegErrStatus);
  script.read(cmp::kRegEvtStatus);
  script.read(cmp::kRegStatus);
  script.irq();
  script.write(cmp::kRegEvtStatus, 0x3);
  script.read(cmp::kRegEvtStatus);
  script.irq();

  // A new APID, and a tile on a masked channel dropped between two sent ones
  script.write(cmp::kRegApid0 + 8, 0x6A5);
  script.write(cmp::kRegChannelMask, 0x7);
  script.read(cmp::kRegChannelMask);
  script.tile(with_desc(cmp::noise_tile(rng, 7), 2, serial++));
  script.tile(with_desc(cmp::gradient_tile(3000, -7, 2), 3, serial++));
  script.tile(with_desc(cmp::spike_tile(rng, 2500, 2), 2, serial++));
  script.packets();
  script.read(cmp::kRegDrop0 + 4 * cmp::kDropChannelOff);
  script.read(cmp::kRegTilesAccepted);
  script.read(cmp::kRegPacketsSent);
  script.read(cmp::kRegWordsSent);
  script.read(cmp::kRegSeqCount0 + 8);
  script.read(cmp::kRegErrStatus);
  script.irq();
  script.write(cmp::kRegErrStatus, 0x7F);
  script.read(cmp::kRegErrStatus);
  script.irq();

  // One copy of an APID register is upset, outvoted and counted
  script.upset(kUpsetBit);
  script.read(cmp::kRegApid0 + 4);
  script.read(cmp::kRegTmrFixes);
  script.read(cmp::kRegErrStatus);
  script.irq();
  script.end();

  script.save(out);
  std::printf("cmp_expect: %zu packets, %zu words\n", script.packet_count(), script.word_count());
  return 0;
}
