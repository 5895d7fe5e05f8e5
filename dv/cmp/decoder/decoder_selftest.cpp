// Hand-built packets for the packet decoder
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <initializer_list>
#include <string>
#include <utility>
#include <vector>

#include "decoder.h"

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    std::printf("  check failed: %s\n", what.c_str());
    ++failures;
  }
}

struct Tile {
  uint16_t pixels[16][16];
};

Tile rows_of(const uint16_t row[16]) {
  Tile tile;
  for (auto& line : tile.pixels) std::memcpy(line, row, sizeof line);
  return tile;
}

// Bits of a tile's code, placed by the rules of the Coding section
struct Code {
  std::vector<bool> stream;

  Code& bits(uint32_t value, int width) {
    for (int i = width - 1; i >= 0; --i) stream.push_back((value >> i) & 1);
    return *this;
  }

  Code& text(const char* ones_and_zeros) {
    for (const char* c = ones_and_zeros; *c; ++c) {
      if (*c != ' ') stream.push_back(*c == '1');
    }
    return *this;
  }

  Code& fs(uint32_t m) { return bits(0, 0).zeros(m).bits(1, 1); }

  Code& zeros(uint32_t count) {
    stream.insert(stream.end(), count, false);
    return *this;
  }

  Code& run(int blocks) { return bits(0, 5).fs(blocks - 1); }

  Code& block(uint8_t option, const uint16_t mapped[16]) {
    if (option == kCmpOptionSecondExtension) {
      bits(1, 5);
      for (int i = 0; i < 16; i += 2) {
        uint32_t sum = mapped[i] + mapped[i + 1];
        fs(sum * (sum + 1) / 2 + mapped[i + 1]);
      }
    } else if (option == kCmpOptionNoCompression) {
      bits(0xF, 4);
      for (int i = 0; i < 16; ++i) bits(mapped[i], 12);
    } else {
      bits(option + 1, 4);
      for (int i = 0; i < 16; ++i) fs(mapped[i] >> option);
      for (int i = 0; i < 16; ++i) bits(mapped[i], option);
    }
    return *this;
  }
};

struct Header {
  uint16_t apid = 0x7E1;
  uint16_t sequence = 0x2345;
  uint32_t descriptor = 0x1ABC1234;
};

std::vector<uint8_t> bytes_of(const std::vector<uint32_t>& words, size_t count) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i < count; ++i) {
    for (int shift = 24; shift >= 0; shift -= 8) bytes.push_back(words[i] >> shift);
  }
  return bytes;
}

void seal(std::vector<uint32_t>& words) {
  auto bytes = bytes_of(words, words.size() - 1);
  words.back() = cmp_crc16(bytes.data(), bytes.size());
}

uint16_t tile_crc(const Tile& tile) {
  std::vector<uint8_t> bytes;
  for (const auto& line : tile.pixels) {
    for (uint16_t pixel : line) {
      bytes.push_back(pixel >> 8);
      bytes.push_back(pixel & 0xFF);
    }
  }
  return cmp_crc16(bytes.data(), bytes.size());
}

std::vector<uint32_t> build(const Code& code, const Tile& tile, const Header& header = Header()) {
  size_t length = code.stream.size();
  size_t code_words = (length + 31) / 32;
  size_t count = 5 + code_words;

  std::vector<uint32_t> words(count, 0);
  words[0] = (1u << 27) | (uint32_t(header.apid) << 16) | (3u << 14) | header.sequence;
  words[1] = (uint32_t(4 * count - 7) << 16) | (header.descriptor >> 16);
  words[2] = (header.descriptor << 16) | uint32_t(length);
  words[3] = uint32_t(tile_crc(tile)) << 16;
  for (size_t i = 0; i < length; ++i) {
    if (code.stream[i]) words[4 + i / 32] |= 1u << (31 - i % 32);
  }
  seal(words);
  return words;
}

bool same_pixels(const DecodedTile& decoded, const Tile& tile) {
  return std::memcmp(decoded.pixels, tile.pixels, sizeof tile.pixels) == 0;
}

void expect_good(const std::string& name, const std::vector<uint32_t>& words, const Tile& tile,
                 const std::vector<uint8_t>& options, size_t length) {
  DecodedTile decoded;
  std::string why = "stale";
  bool ok = decode_packet(words, decoded, &why);
  check(ok && why.empty(), name + " decodes (" + why + ")");
  check(options.size() == 16, name + " lists 16 blocks");
  check(decoded.crc_ok && decoded.error_control_ok && !decoded.poisoned_form && decoded.code_canonical,
        name + " flags");
  check(same_pixels(decoded, tile), name + " pixels");
  check(decoded.code_bits == length, name + " code length " + std::to_string(decoded.code_bits));
  check(words.size() == 5 + (length + 31) / 32, name + " word count");
  for (int block = 0; block < 16; ++block) {
    check(block < int(options.size()) && decoded.block_option[block] == options[block],
          name + " option of block " + std::to_string(block));
  }
}

void expect_bad(const std::string& name, const std::vector<uint32_t>& words, const std::string& reason) {
  DecodedTile decoded;
  std::string why;
  bool ok = decode_packet(words, decoded, &why);
  check(!ok, name + " is refused");
  check(why.find(reason) != std::string::npos, name + " reason \"" + why + "\" should name \"" + reason + "\"");
}

std::vector<uint8_t> options_of(std::initializer_list<std::pair<uint8_t, int>> spans) {
  std::vector<uint8_t> options;
  for (const auto& span : spans) options.insert(options.end(), span.second, span.first);
  return options;
}

const uint8_t kRun = kCmpOptionZeroRun;
const uint8_t kSecond = kCmpOptionSecondExtension;
const uint8_t kRaw = kCmpOptionNoCompression;

// Known tiles. Rows equal to the row above predict exactly, so they join a
// zero-block run.
struct Case {
  Tile tile;
  Code code;
  std::vector<uint8_t> options;
};

Case flat_tile() {
  uint16_t row[16];
  std::fill(row, row + 16, 0x5A5);
  Case c{rows_of(row), Code(), options_of({{kRun, 16}})};
  c.code.text("0101 1010 0101").text("00000").text("0000000000000001");
  return c;
}

Case ramp_tile() {
  uint16_t row[16];
  uint16_t mapped[16] = {0};
  for (int k = 0; k < 16; ++k) row[k] = 100 + k;
  for (int k = 1; k < 16; ++k) mapped[k] = 2;
  Case c{rows_of(row), Code(), options_of({{0, 1}, {kRun, 15}})};
  c.code.bits(100, 12).block(0, mapped).run(15);
  return c;
}

// One pixel one below its left neighbour gives the pair (0, 1), so gamma 2
Case second_extension_tile() {
  uint16_t row[16];
  std::fill(row, row + 16, 500);
  row[15] = 499;
  Case c{rows_of(row), Code(), options_of({{kSecond, 1}, {kRun, 15}})};
  c.code.bits(500, 12).text("00001").text("1111111 001").run(15);
  return c;
}

// Row r is 100 + r, so column 0 has residual 1 and the rest is predicted
// by the left neighbour as the larger of a and b
Case vertical_tile() {
  Case c{Tile(), Code(), options_of({{kRun, 1}, {kSecond, 15}})};
  for (int r = 0; r < 16; ++r) {
    for (int k = 0; k < 16; ++k) c.tile.pixels[r][k] = 100 + r;
  }
  c.code.bits(100, 12).run(1);
  for (int r = 1; r < 16; ++r) c.code.text("00001").text("0001 1111111");
  return c;
}

// Rows 0 to 5 ramp up by one, rows 6 to 15 sit one higher. Block 6 is all 2,
// where the fundamental sequence and split k = 1 tie at 52 bits.
Case middle_run_tile() {
  Case c{Tile(), Code(), options_of({{0, 1}, {kRun, 5}, {0, 1}, {kRun, 9}})};
  for (int r = 0; r < 16; ++r) {
    for (int k = 0; k < 16; ++k) c.tile.pixels[r][k] = 100 + k + (r >= 6);
  }
  uint16_t first[16] = {0};
  uint16_t sixth[16];
  for (int k = 1; k < 16; ++k) first[k] = 2;
  std::fill(sixth, sixth + 16, 2);
  c.code.bits(100, 12).block(0, first).run(5).block(0, sixth).run(9);
  return c;
}

// Row 0 falls by 10 per column. Row 1 is row 0 plus 5, which the
// a + b - d case predicts exactly, and row 2 drops back to row 0, which the
// min(a, b) case predicts 5 too high.
Case median_tile() {
  Case c{Tile(), Code(), options_of({{3, 1}, {0, 1}, {2, 1}, {kRun, 13}})};
  for (int r = 0; r < 16; ++r) {
    for (int k = 0; k < 16; ++k) c.tile.pixels[r][k] = 2000 - 10 * k + (r == 1 ? 5 : 0);
  }
  uint16_t row0[16] = {0};
  uint16_t row1[16] = {10};
  uint16_t row2[16];
  for (int k = 1; k < 16; ++k) row0[k] = 19;
  std::fill(row2, row2 + 16, 9);
  c.code.bits(2000, 12).block(3, row0).block(0, row1).block(2, row2).run(13);
  return c;
}

// Row 0 alternates between low and high = low + step, with both inside the
// mapping's two-sided range: residuals 2 * step up and 2 * step - 1 down
Case alternating_tile(uint16_t low, uint16_t step, uint8_t option) {
  uint16_t row[16];
  uint16_t mapped[16] = {0};
  for (int k = 0; k < 16; ++k) row[k] = k % 2 ? low + step : low;
  for (int k = 1; k < 16; ++k) mapped[k] = k % 2 ? 2 * step : 2 * step - 1;
  Case c{rows_of(row), Code(), options_of({{option, 1}, {kRun, 15}})};
  c.code.bits(low, 12).block(option, mapped).run(15);
  return c;
}

// 1,000 and 3,000 lie past the short side of each other's range: up from
// 1,000 (theta 1,000) maps to 1,000 + 2,000, down from 3,000 (theta 1,095)
// maps to 1,095 + 2,000
Case raw_tile() {
  uint16_t row[16];
  uint16_t mapped[16] = {0};
  for (int k = 0; k < 16; ++k) row[k] = k % 2 ? 3000 : 1000;
  for (int k = 1; k < 16; ++k) mapped[k] = k % 2 ? 3000 : 3095;
  Case c{rows_of(row), Code(), options_of({{kRaw, 1}, {kRun, 15}})};
  c.code.bits(1000, 12).block(kRaw, mapped).run(15);
  return c;
}

// A checkerboard of 1,000 and 3,000 maps every pixel past the short side,
// so every block takes no compression and the packet has its 104 words
Case largest_tile() {
  Case c{Tile(), Code(), options_of({{kRaw, 16}})};
  c.code.bits(1000, 12);
  for (int r = 0; r < 16; ++r) {
    uint16_t mapped[16];
    for (int k = 0; k < 16; ++k) {
      bool high = (r + k) % 2;
      c.tile.pixels[r][k] = high ? 3000 : 1000;
      mapped[k] = r == 0 && k == 0 ? 0 : high ? 3000 : 3095;
    }
    c.code.block(kRaw, mapped);
  }
  return c;
}

void good_packets() {
  auto run_case = [](const std::string& name, const Case& c) {
    expect_good(name, build(c.code, c.tile), c.tile, c.options, c.code.stream.size());
  };

  Case flat = flat_tile();
  run_case("flat", flat);
  check(flat.code.stream.size() == 33 && build(flat.code, flat.tile).size() == 7, "flat tile is 33 bits in 7 words");

  run_case("ramp", ramp_tile());
  check(ramp_tile().code.stream.size() == 82, "ramp tile is 82 bits");
  run_case("second extension", second_extension_tile());
  check(second_extension_tile().code.stream.size() == 47, "second extension tile is 47 bits");
  run_case("vertical", vertical_tile());
  run_case("middle run", middle_run_tile());
  run_case("median", median_tile());
  run_case("no compression", raw_tile());
  check(raw_tile().code.stream.size() == 12 + 196 + 20, "no compression tile is 228 bits");
  Case largest = largest_tile();
  run_case("largest", largest);
  check(largest.code.stream.size() == 3148 && build(largest.code, largest.tile).size() == 104,
        "largest tile is 3,148 bits in 104 words");

  const uint16_t steps[11] = {1, 2, 4, 8, 16, 32, 64, 128, 256, 512, 1000};
  for (uint8_t option = 0; option <= 10; ++option) {
    run_case("alternating, option " + std::to_string(option), alternating_tile(1500, steps[option], option));
  }

  // Header fields pass through
  Case ramp = ramp_tile();
  Header header;
  header.apid = 0x123;
  header.sequence = 0x3FFF;
  header.descriptor = 0x3FFFFFFF;
  DecodedTile decoded;
  check(decode_packet(build(ramp.code, ramp.tile, header), decoded), "header fields decode");
  check(decoded.apid == 0x123 && decoded.sequence == 0x3FFF && decoded.descriptor == 0x3FFFFFFF, "header fields");
  check(decoded.raw_crc == tile_crc(ramp.tile), "raw CRC field");

  // A poisoned packet still decodes, but is refused
  auto words = build(ramp.code, ramp.tile);
  words.back() = ~words.back();
  std::string why;
  check(!decode_packet(words, decoded, &why), "poisoned packet is refused");
  check(decoded.poisoned_form && !decoded.error_control_ok, "poisoned packet is seen as poisoned");
  check(decoded.crc_ok && same_pixels(decoded, ramp.tile), "poisoned packet still decodes");
  check(why.find("poisoned") != std::string::npos, "poisoned reason: " + why);
}

void mapping() {
  check(cmp_unmap(3, 4000) == 3998, "unmap 3 at 4000");
  check(cmp_unmap(2, 4000) == 4001, "unmap 2 at 4000");
  check(cmp_unmap(295, 4000) == 3800, "unmap 295 at 4000");
  check(cmp_unmap(190, 4000) == 4095 && cmp_unmap(191, 4000) == 3904, "unmap at the edge of theta");
  check(cmp_unmap(4095, 0) == 4095 && cmp_unmap(4095, 4095) == 0, "unmap at the range ends");
  check(cmp_unmap(25, 10) == 25 && cmp_unmap(0, 2047) == 2047, "unmap low predictions");

  const char* check_string = "123456789";
  check(cmp_crc16(reinterpret_cast<const uint8_t*>(check_string), 9) == 0x29B1, "CRC-16 check value");
}

void bad_packets() {
  Case ramp = ramp_tile();
  const auto good = build(ramp.code, ramp.tile);
  auto edit = [&](std::function<void(std::vector<uint32_t>&)> change, bool reseal = true) {
    auto words = good;
    change(words);
    if (reseal) seal(words);
    return words;
  };

  // Error control word
  expect_bad("code bit flipped", edit([](auto& w) { w[4] ^= 1u << 7; }, false), "error control");
  expect_bad("error control bit flipped", edit([](auto& w) { w.back() ^= 1; }, false), "error control");
  expect_bad("error control top bits", edit([](auto& w) { w.back() |= 1u << 16; }, false), "error control");

  // Headers
  expect_bad("version", edit([](auto& w) { w[0] |= 1u << 29; }), "version");
  expect_bad("type", edit([](auto& w) { w[0] |= 1u << 28; }), "type");
  expect_bad("secondary header flag", edit([](auto& w) { w[0] &= ~(1u << 27); }), "secondary header");
  expect_bad("sequence flags", edit([](auto& w) { w[0] &= ~(1u << 14); }), "sequence flags");
  expect_bad("data length", edit([](auto& w) { w[1] += 4u << 16; }), "data length");
  expect_bad("reserved descriptor bit", edit([](auto& w) { w[1] |= 1u << 15; }), "reserved");
  expect_bad("spare bytes", edit([](auto& w) { w[3] |= 1; }), "bytes 14 to 15");
  expect_bad("raw CRC", edit([](auto& w) { w[3] ^= 1u << 16; }), "raw-pixel CRC");

  // Lengths
  expect_bad("length one long", edit([](auto& w) { w[2] += 1; }), "length field");
  expect_bad("length one short", edit([](auto& w) { w[2] -= 1; }), "length field");
  expect_bad("length past the words", edit([](auto& w) { w[2] += 32; }), "does not fit");
  expect_bad("length below 33", edit([](auto& w) { w[2] = (w[2] & 0xFFFF0000) | 32; }), "outside 33");
  expect_bad("extra code word", edit([](auto& w) {
               w.insert(w.end() - 1, 0);
               w[1] += 4u << 16;
             }),
             "does not fit");
  expect_bad("too few words", std::vector<uint32_t>(6, 0), "words");
  expect_bad("too many words", std::vector<uint32_t>(105, 0), "words");

  // Code errors
  Case flat = flat_tile();
  auto code_of = [](const char* bits) {
    Code code;
    code.text(bits);
    return code;
  };
  auto padded = edit([](auto& w) { w[6] |= 1; });
  expect_bad("padding bit set", padded, "padding");
  auto flat_padded = build(flat.code, flat.tile);
  flat_padded[5] |= 1;
  seal(flat_padded);
  expect_bad("flat padding bit set", flat_padded, "padding");

  for (const char* id : {"1100", "1101", "1110"}) {
    Code code;
    code.bits(7, 12).text(id).zeros(17);
    expect_bad(std::string("unused ID ") + id, build(code, flat.tile), "unused option ID");
  }

  std::vector<uint16_t> ramp_mapped(16, 2);
  ramp_mapped[0] = 0;
  Code past_end;
  past_end.bits(100, 12).block(0, ramp_mapped.data()).run(16);
  expect_bad("run past block 15", build(past_end, ramp.tile), "past block 15");
  expect_bad("run longer than 16", build(code_of("0101 1010 0101 00000 00000000000000001"), flat.tile),
             "zero-block run");

  Code reference_not_zero;
  uint16_t nonzero_first[16] = {1};
  reference_not_zero.bits(100, 12).block(0, nonzero_first).run(15);
  expect_bad("reference value not zero", build(reference_not_zero, ramp.tile), "reference sample");

  expect_bad("split value above 4095", build(code_of("0000 0000 0111 1011 00001 000000000000"), flat.tile),
             "above 4095");

  Code truncated;
  truncated.stream.assign(ramp.code.stream.begin(), ramp.code.stream.begin() + 40);
  expect_bad("truncated code", build(truncated, ramp.tile), "block 0");

  Code flipped = ramp.code;
  flipped.stream[20] = !flipped.stream[20];
  expect_bad("code bit flipped and resealed", build(flipped, ramp.tile), "");

  // A code cut at 99 words says 3,168 bits and comes poisoned
  Case largest = largest_tile();
  auto overrun = build(largest.code, largest.tile);
  overrun[2] = (overrun[2] & 0xFFFF0000) | 3168;
  seal(overrun);
  overrun.back() = ~overrun.back();
  DecodedTile decoded;
  check(!decode_packet(overrun, decoded) && decoded.poisoned_form, "overrun packet is seen as poisoned");

  // Lossless but not the coding rules' choice
  auto not_canonical = [&](const std::string& name, const Code& code, const Tile& tile, const std::string& reason) {
    DecodedTile decoded;
    std::string why;
    check(!decode_packet(build(code, tile), decoded, &why), name + " is refused");
    check(decoded.code_ok && !decoded.code_canonical && decoded.crc_ok && same_pixels(decoded, tile),
          name + " decodes losslessly");
    check(why.find(reason) != std::string::npos, name + " reason: " + why);
  };
  Code two_runs;
  two_runs.bits(0x5A5, 12).run(8).run(8);
  not_canonical("two runs", two_runs, flat.tile, "two zero-block runs");
  Code zero_block;
  uint16_t zeros[16] = {0};
  zero_block.bits(0x5A5, 12).block(0, zeros).run(15);
  not_canonical("all-zero block", zero_block, flat.tile, "all-zero");
  Code split_ramp;
  split_ramp.bits(100, 12).block(1, ramp_mapped.data()).run(15);
  not_canonical("split in place of the fundamental sequence", split_ramp, ramp.tile, "option 1 instead of 0");
  Code raw_ramp;
  raw_ramp.bits(100, 12).block(kRaw, ramp_mapped.data()).run(15);
  not_canonical("no compression on a ramp", raw_ramp, ramp.tile, "not canonical");
  Code second_ramp;
  second_ramp.bits(100, 12).block(kSecond, ramp_mapped.data()).run(15);
  not_canonical("second extension on a ramp", second_ramp, ramp.tile, "not canonical");
  Case middle = middle_run_tile();
  Code split_tie;
  uint16_t twos[16];
  std::fill(twos, twos + 16, 2);
  split_tie.bits(100, 12).block(0, ramp_mapped.data()).run(5).block(1, twos).run(9);
  not_canonical("split on a tie", split_tie, middle.tile, "option 1 instead of 0");
}

}  // namespace

int main() {
  mapping();
  good_packets();
  bad_packets();
  if (failures) {
    std::printf("FAIL decoder_selftest: %d checks failed\n", failures);
    return 1;
  }
  std::printf("PASS decoder_selftest\n");
  return 0;
}
