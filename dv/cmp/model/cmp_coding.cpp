#include "cmp_coding.h"

#include <algorithm>
#include <stdexcept>

namespace cmp {

int option_k(int option) {
  if (option >= kSplit && option < kNoComp) return option - kSplit + 1;
  return 0;
}

std::string option_name(int option) {
  switch (option) {
    case kSecondExt: return "second extension";
    case kFs: return "fundamental sequence";
    case kNoComp: return "no compression";
    case kZeroRun: return "zero-block run";
    default: return "split k = " + std::to_string(option_k(option));
  }
}

// Prediction and mapping

uint16_t predict(const Tile& tile, int r, int k) {
  if (r == 0 && k == 0) return 0;
  if (r == 0) return tile.at(0, k - 1);
  if (k == 0) return tile.at(r - 1, 0);
  const int a = tile.at(r, k - 1);
  const int b = tile.at(r - 1, k);
  const int d = tile.at(r - 1, k - 1);
  if (d >= std::max(a, b)) return static_cast<uint16_t>(std::min(a, b));
  if (d <= std::min(a, b)) return static_cast<uint16_t>(std::max(a, b));
  return static_cast<uint16_t>(a + b - d);
}

uint16_t map_delta(uint16_t x, uint16_t p) {
  const int delta = static_cast<int>(x) - static_cast<int>(p);
  const int theta = std::min<int>(p, static_cast<int>(kPixMax) - p);
  const int mag = delta < 0 ? -delta : delta;
  if (delta >= 0 && delta <= theta) return static_cast<uint16_t>(2 * delta);
  if (delta < 0 && -theta <= delta) return static_cast<uint16_t>(2 * mag - 1);
  return static_cast<uint16_t>(theta + mag);
}

Deltas tile_deltas(const Tile& tile) {
  Deltas d{};
  for (int r = 0; r < kTileSize; ++r)
    for (int k = 0; k < kTileSize; ++k)
      d[r * kTileSize + k] = (r == 0 && k == 0) ? 0 : map_delta(tile.at(r, k), predict(tile, r, k));
  return d;
}

// Options

std::array<int, kOptions> option_costs(const uint16_t* block) {
  std::array<int, kOptions> costs{};
  bool pairs_ok = true;
  int se = 5;
  for (int i = 0; i < 16; i += 2) {
    const int u = block[i];
    const int v = block[i + 1];
    if (u + v >= kSecondExtPairLimit) pairs_ok = false;
    se += (u + v) * (u + v + 1) / 2 + v + 1;
  }
  costs[kSecondExt] = pairs_ok ? se : -1;
  int fs = 4;
  for (int i = 0; i < 16; ++i) fs += block[i] + 1;
  costs[kFs] = fs;
  for (int k = 1; k <= kKMax; ++k) {
    int bits = 4 + 16 * k;
    for (int i = 0; i < 16; ++i) bits += (block[i] >> k) + 1;
    costs[kSplit + k - 1] = bits;
  }
  costs[kNoComp] = kNoCompBits;
  return costs;
}

int choose_option(const std::array<int, kOptions>& costs) {
  int best = -1;
  for (int o = 0; o < kOptions; ++o) {
    if (costs[o] < 0) continue;
    if (best < 0 || costs[o] < costs[best]) best = o;
  }
  return best;
}

bool all_zero(const uint16_t* block) {
  for (int i = 0; i < 16; ++i)
    if (block[i]) return false;
  return true;
}

// Bit writer

void BitWriter::put(uint64_t value, int bits) {
  for (int i = bits - 1; i >= 0; --i) {
    if (bits_ % 32 == 0) words_.push_back(0);
    if ((value >> i) & 1) words_.back() |= 1u << (31 - bits_ % 32);
    ++bits_;
  }
}

void BitWriter::put_fs(uint32_t m) {
  for (uint32_t i = 0; i < m; ++i) put(0, 1);
  put(1, 1);
}

// Block and tile codes

void code_block(BitWriter& out, const uint16_t* block, int option) {
  if (option == kSecondExt) {
    out.put(1, 5);
    for (int i = 0; i < 16; i += 2) {
      const uint32_t u = block[i];
      const uint32_t v = block[i + 1];
      out.put_fs((u + v) * (u + v + 1) / 2 + v);
    }
  } else if (option == kFs) {
    out.put(1, 4);
    for (int i = 0; i < 16; ++i) out.put_fs(block[i]);
  } else if (option == kNoComp) {
    out.put(15, 4);
    for (int i = 0; i < 16; ++i) out.put(block[i], 12);
  } else {
    const int k = option_k(option);
    if (k < 1 || k > kKMax) throw std::logic_error("bad option");
    out.put(static_cast<uint64_t>(k + 1), 4);
    for (int i = 0; i < 16; ++i) out.put_fs(block[i] >> k);
    for (int i = 0; i < 16; ++i) out.put(block[i] & ((1u << k) - 1), k);
  }
}

namespace {

Code encode(const Tile& tile, int forced_block, const uint16_t* stored) {
  const Deltas d = tile_deltas(tile);
  BitWriter out;
  Code code;
  out.put(tile.at(0, 0), 12);
  int run = 0;
  auto close_run = [&](int block) {
    if (run == 0) return;
    BlockCode piece;
    piece.block = block - run;
    piece.option = kZeroRun;
    piece.run = run;
    piece.first_bit = out.bits();
    out.put(0, 5);
    out.put_fs(static_cast<uint32_t>(run - 1));
    piece.bits = out.bits() - piece.first_bit;
    code.pieces.push_back(piece);
    run = 0;
  };
  for (int b = 0; b < kBlocks; ++b) {
    const uint16_t* values = &d[b * kTileSize];
    // the block store keeps the same values that the costs saw, so a
    // parity error only changes what is coded
    if (all_zero(values)) {
      ++run;
      code.block_option[b] = kZeroRun;
      continue;
    }
    close_run(b);
    BlockCode piece;
    piece.block = b;
    piece.costs = option_costs(values);
    piece.option = choose_option(piece.costs);
    piece.first_bit = out.bits();
    if (b == forced_block) {
      piece.option = kNoComp;
      code_block(out, stored, kNoComp);
    } else {
      code_block(out, values, piece.option);
    }
    piece.bits = out.bits() - piece.first_bit;
    code.block_option[b] = piece.option;
    code.pieces.push_back(piece);
  }
  close_run(kBlocks);
  code.bits = out.bits();
  code.words = out.words();
  return code;
}

}  // namespace

Code encode_tile(const Tile& tile) { return encode(tile, -1, nullptr); }

Code encode_tile_with_parity_error(const Tile& tile, int forced_block, const uint16_t* stored_values) {
  return encode(tile, forced_block, stored_values);
}

// CRC and packets

uint16_t crc16(const uint8_t* bytes, size_t count, uint16_t crc) {
  for (size_t i = 0; i < count; ++i) {
    crc ^= static_cast<uint16_t>(bytes[i] << 8);
    for (int b = 0; b < 8; ++b) crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021) : crc << 1;
  }
  return crc;
}

uint16_t raw_crc(const Tile& tile) {
  std::vector<uint8_t> bytes;
  for (uint16_t p : tile.pix) {
    bytes.push_back(static_cast<uint8_t>(p >> 8));
    bytes.push_back(static_cast<uint8_t>(p));
  }
  return crc16(bytes.data(), bytes.size());
}

std::vector<uint8_t> packet_bytes(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> bytes;
  for (uint32_t w : words)
    for (int j = 0; j < 4; ++j) bytes.push_back(static_cast<uint8_t>(w >> (24 - 8 * j)));
  return bytes;
}

std::vector<uint32_t> build_packet(const PacketFields& f) {
  const int n = static_cast<int>(f.code_words.size());
  std::vector<uint32_t> words;
  words.push_back((uint32_t{0x0800u | (f.apid & 0x7FFu)} << 16) | 0xC000u | (f.seq & 0x3FFFu));
  words.push_back((static_cast<uint32_t>(4 * (5 + n) - 7) << 16) | (f.desc >> 16));
  words.push_back((f.desc << 16) | static_cast<uint32_t>(f.code_bits & 0xFFFF));
  words.push_back(static_cast<uint32_t>(f.raw_crc) << 16);
  for (uint32_t w : f.code_words) words.push_back(w);
  const std::vector<uint8_t> bytes = packet_bytes(words);
  uint32_t control = crc16(bytes.data(), bytes.size());
  if (f.poisoned) control = ~control;
  words.push_back(control);
  return words;
}

std::vector<Beat> tile_beats(const Tile& tile) {
  std::vector<Beat> beats;
  beats.push_back({tile.desc, true, false});
  for (int b = 0; b < 128; ++b) {
    const int r = b / 8;
    const int k = 2 * (b % 8);
    beats.push_back({static_cast<uint32_t>(tile.at(r, k)) | (static_cast<uint32_t>(tile.at(r, k + 1)) << 16), false,
                     b == 127});
  }
  return beats;
}

}  // namespace cmp
