// Ground-side decoder of the tile compressor's packets
#include "decoder.h"

#include <algorithm>
#include <cstring>

namespace {

constexpr int kSide = 16;
constexpr int kMaxValue = 4095;
constexpr int kPixelBits = 12;
constexpr int kHeaderWords = 4;
constexpr size_t kMinWords = 7;
constexpr size_t kMaxWords = 104;
constexpr uint32_t kMinCodeBits = 33;
constexpr uint32_t kMaxCodeBits = 3148;
constexpr uint32_t kNoCompressionBits = 196;
constexpr uint32_t kSecondExtensionLimit = 32;
constexpr int kMaxSplit = 10;

class BitReader {
 public:
  BitReader(const std::vector<uint32_t>& words, size_t first, size_t count)
      : words_(words), first_(first), size_(count * 32) {}

  size_t position() const { return position_; }
  size_t size() const { return size_; }

  bool bit_at(size_t index) const {
    uint32_t word = words_[first_ + index / 32];
    return (word >> (31 - index % 32)) & 1;
  }

  bool read(int width, uint32_t& value) {
    if (position_ + width > size_) return false;
    value = 0;
    for (int i = 0; i < width; ++i) value = (value << 1) | bit_at(position_++);
    return true;
  }

  // Fundamental sequence: false past the end or with more than limit zeros
  bool read_fs(uint32_t limit, uint32_t& value) {
    value = 0;
    while (position_ < size_) {
      if (bit_at(position_++)) return true;
      if (++value > limit) return false;
    }
    return false;
  }

 private:
  const std::vector<uint32_t>& words_;
  size_t first_;
  size_t size_;
  size_t position_ = 0;
};

// First failure wins the reason
struct Verdict {
  std::string* why;
  bool ok = true;

  void fail(const std::string& reason) {
    if (ok && why) *why = reason;
    ok = false;
  }
};

uint32_t pair_index(uint32_t u, uint32_t v) { return (u + v) * (u + v + 1) / 2 + v; }

uint16_t predict(const uint16_t x[16][16], int r, int k) {
  if (r == 0) return x[0][k - 1];
  if (k == 0) return x[r - 1][0];

  int a = x[r][k - 1];
  int b = x[r - 1][k];
  int d = x[r - 1][k - 1];
  if (d >= std::max(a, b)) return std::min(a, b);
  if (d <= std::min(a, b)) return std::max(a, b);
  return a + b - d;
}

std::string block_name(int block) { return "block " + std::to_string(block); }

// Parses the blocks of one tile; false on a code that breaks a rule
bool read_blocks(BitReader& bits, DecodedTile& out, std::string& error, std::string& style) {
  int block = 0;
  bool after_run = false;

  while (block < kSide) {
    uint32_t id;
    if (!bits.read(4, id)) {
      error = "code ends inside the ID of " + block_name(block);
      return false;
    }

    uint16_t* values = out.mapped[block];
    uint8_t option;

    if (id == 0) {
      uint32_t extension;
      if (!bits.read(1, extension)) {
        error = "code ends inside the ID of " + block_name(block);
        return false;
      }

      // Zero-block run
      if (extension == 0) {
        uint32_t count;
        if (!bits.read_fs(kSide - 1, count)) {
          error = "bad zero-block run at " + block_name(block);
          return false;
        }
        int run = static_cast<int>(count) + 1;
        if (block + run > kSide) {
          error = "zero-block run at " + block_name(block) + " goes past block 15";
          return false;
        }
        if (after_run && style.empty()) style = "two zero-block runs in a row at " + block_name(block);
        for (int i = 0; i < run; ++i) out.block_option[block + i] = kCmpOptionZeroRun;
        block += run;
        after_run = true;
        continue;
      }

      // Second extension
      option = kCmpOptionSecondExtension;
      for (int pair = 0; pair < kSide / 2; ++pair) {
        uint32_t gamma;
        if (!bits.read_fs(kMaxCodeBits, gamma)) {
          error = "bad second extension pair in " + block_name(block);
          return false;
        }
        uint32_t sum = 0;
        while (pair_index(sum + 1, 0) <= gamma) ++sum;
        uint32_t v = gamma - pair_index(sum, 0);
        uint32_t u = sum - v;
        if (u > kMaxValue || v > kMaxValue) {
          error = "second extension value above 4095 in " + block_name(block);
          return false;
        }
        values[2 * pair] = u;
        values[2 * pair + 1] = v;
      }
    } else if (id <= kMaxSplit + 1) {
      // Fundamental sequence and split
      option = id - 1;
      int k = option;
      uint32_t high[kSide];
      for (int i = 0; i < kSide; ++i) {
        if (!bits.read_fs(kMaxValue >> k, high[i])) {
          error = "bad fundamental sequence or value above 4095 in " + block_name(block);
          return false;
        }
      }
      for (int i = 0; i < kSide; ++i) {
        uint32_t low;
        if (!bits.read(k, low)) {
          error = "code ends inside the split bits of " + block_name(block);
          return false;
        }
        values[i] = (high[i] << k) | low;
      }
    } else if (id == kCmpOptionNoCompression + 1) {
      option = kCmpOptionNoCompression;
      for (int i = 0; i < kSide; ++i) {
        uint32_t value;
        if (!bits.read(kPixelBits, value)) {
          error = "code ends inside " + block_name(block);
          return false;
        }
        values[i] = value;
      }
    } else {
      error = "unused option ID " + std::to_string(id) + " at " + block_name(block);
      return false;
    }

    out.block_option[block] = option;
    after_run = false;

    // Canonical form
    if (style.empty()) {
      if (std::all_of(values, values + kSide, [](uint16_t v) { return v == 0; })) {
        style = "all-zero " + block_name(block) + " coded on its own";
      } else if (cmp_best_option(values) != option) {
        style = block_name(block) + " takes option " + std::to_string(option) + " instead of " +
                std::to_string(cmp_best_option(values));
      }
    }
    ++block;
  }
  return true;
}

}  // namespace

uint16_t cmp_crc16(const uint8_t* bytes, size_t count, uint16_t crc) {
  for (size_t i = 0; i < count; ++i) {
    crc ^= static_cast<uint16_t>(bytes[i]) << 8;
    for (int bit = 0; bit < 8; ++bit) crc = (crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1;
  }
  return crc;
}

uint16_t cmp_unmap(uint16_t mapped, uint16_t prediction) {
  int theta = std::min<int>(prediction, kMaxValue - prediction);
  int delta = mapped;
  if (delta <= 2 * theta) return delta % 2 == 0 ? prediction + delta / 2 : prediction - (delta + 1) / 2;

  // Past the short side only one direction is left
  if (theta == prediction) return prediction + (delta - theta);
  return prediction - (delta - theta);
}

uint8_t cmp_best_option(const uint16_t mapped[16]) {
  uint8_t best = kCmpOptionNoCompression;
  uint32_t best_bits = UINT32_MAX;
  auto offer = [&](uint8_t option, uint32_t bits) {
    if (bits < best_bits) {
      best = option;
      best_bits = bits;
    }
  };

  // Table order, so that the earlier option wins a tie
  bool pairs_small = true;
  uint32_t second_extension = 5;
  for (int pair = 0; pair < kSide / 2; ++pair) {
    uint32_t u = mapped[2 * pair];
    uint32_t v = mapped[2 * pair + 1];
    if (u + v >= kSecondExtensionLimit) pairs_small = false;
    second_extension += pair_index(u, v) + 1;
  }
  if (pairs_small) offer(kCmpOptionSecondExtension, second_extension);

  for (int k = 0; k <= kMaxSplit; ++k) {
    uint32_t bits = 4 + kSide * k;
    for (int i = 0; i < kSide; ++i) bits += (mapped[i] >> k) + 1;
    offer(k, bits);
  }

  offer(kCmpOptionNoCompression, kNoCompressionBits);
  return best;
}

bool decode_packet(const std::vector<uint32_t>& words, DecodedTile& out, std::string* why) {
  std::memset(&out, 0, sizeof out);
  if (why) why->clear();
  Verdict verdict{why};

  // Length limits
  size_t count = words.size();
  if (count < kMinWords || count > kMaxWords) {
    verdict.fail("packet has " + std::to_string(count) + " words, outside 7 to 104");
    return false;
  }
  size_t code_words = count - kHeaderWords - 1;

  // Primary header
  uint32_t first = words[0];
  out.apid = (first >> 16) & 0x7FF;
  out.sequence = first & 0x3FFF;
  if ((first >> 29) != 0) verdict.fail("version is not 0");
  if ((first >> 28) & 1) verdict.fail("type is not 0");
  if (!((first >> 27) & 1)) verdict.fail("secondary header flag is not 1");
  if (((first >> 14) & 3) != 3) verdict.fail("sequence flags are not 0b11");
  uint32_t data_length = words[1] >> 16;
  if (data_length != 4 * count - 7) {
    verdict.fail("packet data length " + std::to_string(data_length) + " does not match " + std::to_string(count) +
                 " words");
  }

  // Secondary header
  out.descriptor = (words[1] << 16) | (words[2] >> 16);
  out.code_bits = words[2] & 0xFFFF;
  out.raw_crc = words[3] >> 16;
  if (out.descriptor >> 30) verdict.fail("descriptor has a reserved bit set");
  if (words[3] & 0xFFFF) verdict.fail("bytes 14 to 15 are not zero");
  if (out.code_bits < kMinCodeBits || out.code_bits > kMaxCodeBits) {
    verdict.fail("code length " + std::to_string(out.code_bits) + " outside 33 to 3148");
  } else if ((out.code_bits + 31u) / 32 != code_words) {
    verdict.fail("code length " + std::to_string(out.code_bits) + " does not fit " + std::to_string(code_words) +
                 " code words");
  }
  out.header_ok = verdict.ok;

  // Error control word over the bytes as sent
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < count; ++i) {
    for (int shift = 24; shift >= 0; shift -= 8) bytes.push_back(words[i] >> shift);
  }
  uint32_t control = words.back();
  uint32_t crc = cmp_crc16(bytes.data(), bytes.size());
  out.error_control_ok = control == crc;
  out.poisoned_form = ~control == crc;
  if (out.poisoned_form) {
    verdict.fail("poisoned packet (error control word inverted)");
  } else if (!out.error_control_ok) {
    verdict.fail("error control word does not match the packet");
  }

  // Code
  BitReader bits(words, kHeaderWords, code_words);
  std::string error;
  std::string style;
  uint32_t reference = 0;
  if (!bits.read(kPixelBits, reference)) error = "code ends inside the reference sample";
  if (error.empty() && read_blocks(bits, out, error, style)) {
    if (out.mapped[0][0] != 0) {
      error = "mapped value of the reference sample is not 0";
    } else if (bits.position() != out.code_bits) {
      error = "code takes " + std::to_string(bits.position()) + " bits, length field says " +
              std::to_string(out.code_bits);
    } else {
      for (size_t i = bits.position(); i < bits.size(); ++i) {
        if (bits.bit_at(i)) {
          error = "padding bit " + std::to_string(i) + " is set";
          break;
        }
      }
    }
  }
  out.code_ok = error.empty();
  out.code_canonical = out.code_ok && style.empty();
  if (!out.code_ok) {
    verdict.fail(error);
    return false;
  }
  if (!style.empty()) verdict.fail("code is not canonical: " + style);

  // Inverse prediction in raster order
  out.pixels[0][0] = reference;
  for (int r = 0; r < kSide; ++r) {
    for (int k = 0; k < kSide; ++k) {
      if (r == 0 && k == 0) continue;
      out.pixels[r][k] = cmp_unmap(out.mapped[r][k], predict(out.pixels, r, k));
    }
  }

  // Raw-pixel CRC
  uint8_t pixel_bytes[2 * kSide * kSide];
  for (int i = 0; i < kSide * kSide; ++i) {
    pixel_bytes[2 * i] = out.pixels[i / kSide][i % kSide] >> 8;
    pixel_bytes[2 * i + 1] = out.pixels[i / kSide][i % kSide] & 0xFF;
  }
  out.crc_ok = cmp_crc16(pixel_bytes, sizeof pixel_bytes) == out.raw_crc;
  if (!out.crc_ok) verdict.fail("raw-pixel CRC does not match the decoded tile");
  return verdict.ok;
}
