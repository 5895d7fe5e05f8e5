// Ground-side decoder of the tile compressor's packets
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

// Decoded block options: 0 is the fundamental sequence and 1 to 10 split
// with that k, so a 4-bit ID is the option plus one
constexpr uint8_t kCmpOptionNoCompression = 14;
constexpr uint8_t kCmpOptionSecondExtension = 16;
constexpr uint8_t kCmpOptionZeroRun = 17;

struct DecodedTile {
  uint32_t descriptor;
  uint16_t apid;
  uint16_t sequence;
  uint16_t code_bits;
  uint16_t raw_crc;
  bool crc_ok;
  bool error_control_ok;
  bool poisoned_form;
  uint16_t pixels[16][16];

  bool header_ok;
  bool code_ok;
  // Every block took the option that the coding rules choose, and every
  // zero-block run is as long as it can be
  bool code_canonical;
  uint8_t block_option[16];
  uint16_t mapped[16][16];
};

uint16_t cmp_crc16(const uint8_t* bytes, size_t count, uint16_t crc = 0xFFFF);

// Pixel for a mapped value and its prediction, both 0 to 4,095
uint16_t cmp_unmap(uint16_t mapped, uint16_t prediction);

// Option the coding rules choose for a block that is not all zero
uint8_t cmp_best_option(const uint16_t mapped[16]);

bool decode_packet(const std::vector<uint32_t>& words, DecodedTile& out, std::string* why = nullptr);
