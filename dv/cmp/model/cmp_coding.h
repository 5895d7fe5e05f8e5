// Tile coding and packet layout of the lossless tile compressor
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace cmp {

constexpr int kTileSize = 16;
constexpr int kPixels = kTileSize * kTileSize;
constexpr int kBlocks = 16;
constexpr int kKMax = 10;
constexpr int kSecondExtPairLimit = 32;
constexpr int kNoCompBits = 196;
constexpr int kMaxWords = 99;
constexpr int kCutBits = 3168;
constexpr int kHeaderWords = 4;
constexpr int kMaxPacketWords = 104;
constexpr uint32_t kPixMax = 4095;

struct Tile {
  uint32_t desc = 0;
  std::array<uint16_t, kPixels> pix{};
  uint16_t at(int r, int k) const { return pix[r * kTileSize + k]; }
  uint16_t& at(int r, int k) { return pix[r * kTileSize + k]; }
};

using Deltas = std::array<uint16_t, kPixels>;

// Option numbers in the order of the option table, which is also the order
// in which ties are broken
enum Option : int {
  kSecondExt = 0,
  kFs = 1,
  // kSplit + k - 1 for k = 1 to 10
  kSplit = 2,
  kNoComp = kSplit + kKMax,
  kOptions = kNoComp + 1,
  kZeroRun = 100,
};

int option_k(int option);
std::string option_name(int option);

uint16_t predict(const Tile& tile, int r, int k);
uint16_t map_delta(uint16_t x, uint16_t p);
Deltas tile_deltas(const Tile& tile);

// Bits of every option for a block of 16 values; -1 where an option is not
// a candidate
std::array<int, kOptions> option_costs(const uint16_t* block);
// Fewest bits, ties to the lowest ID
int choose_option(const std::array<int, kOptions>& costs);
bool all_zero(const uint16_t* block);

class BitWriter {
 public:
  void put(uint64_t value, int bits);
  void put_fs(uint32_t m);
  int bits() const { return bits_; }
  // Padded with zeros to whole words, the first bit in bit 31 of word 0
  const std::vector<uint32_t>& words() const { return words_; }

 private:
  std::vector<uint32_t> words_;
  int bits_ = 0;
};

struct BlockCode {
  int block = 0;
  int option = 0;     // an Option, or kZeroRun for a run code
  int run = 0;        // blocks in a run
  int first_bit = 0;  // position of the ID in the tile code
  int bits = 0;
  std::array<int, kOptions> costs{};
};

struct Code {
  std::vector<uint32_t> words;
  int bits = 0;
  std::vector<BlockCode> pieces;  // run codes and block codes in code order
  // Per block: the option it took (kZeroRun for blocks inside a run)
  std::array<int, kBlocks> block_option{};
};

// The code of one block with a given option, appended to a writer
void code_block(BitWriter& out, const uint16_t* block, int option);
Code encode_tile(const Tile& tile);
// The same, with block forced_block coded with no compression from the
// given values (a block that failed parity in the block store)
Code encode_tile_with_parity_error(const Tile& tile, int forced_block, const uint16_t* stored_values);

uint16_t crc16(const uint8_t* bytes, size_t count, uint16_t crc = 0xFFFF);
uint16_t raw_crc(const Tile& tile);

struct PacketFields {
  uint32_t desc = 0;
  uint16_t apid = 0;
  uint16_t seq = 0;
  uint16_t raw_crc = 0;
  int code_bits = 0;
  std::vector<uint32_t> code_words;
  bool poisoned = false;
};

std::vector<uint32_t> build_packet(const PacketFields& fields);
// Bytes of a packet, big-endian, byte 0 of a word in bits 31:24
std::vector<uint8_t> packet_bytes(const std::vector<uint32_t>& words);

// Descriptor fields
inline int desc_channel(uint32_t desc) { return static_cast<int>((desc >> 28) & 3); }
inline bool desc_reserved(uint32_t desc) { return (desc >> 30) != 0; }
inline uint32_t make_desc(int channel, int frame, int row, int column, int score) {
  return ((channel & 3u) << 28) | ((frame & 0xFFFu) << 16) | ((row & 0x3Fu) << 10) | ((column & 0x3Fu) << 4) |
         (score & 0xFu);
}

// Beats of a well-formed tile: the descriptor, then 128 pixel beats
struct Beat {
  uint32_t data = 0;
  bool user = false;
  bool last = false;
};
std::vector<Beat> tile_beats(const Tile& tile);

}  // namespace cmp
