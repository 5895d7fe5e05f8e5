// Upset injection into the compressor's ring SRAM model and block store,
// found through VPI. The names of the arrays are set in cmp_access.cpp.
#pragma once

#include <cstdint>
#include <string>

namespace cmpdv {

// The ring's mlg_ram_2p model: data bits 31:0, check bits 38:32
class RingAccess {
 public:
  RingAccess();
  int depth() const { return depth_; }
  void read(int addr, uint32_t& data, uint8_t& check) const;
  // Invert stored bit 0 to 38
  void flip(int addr, int bit);

 private:
  void* array_ = nullptr;
  int depth_ = 0;
};

// The coder's block store: two halves of 16 values, each value with its
// even parity bit
class StoreAccess {
 public:
  StoreAccess();
  static constexpr int kEntries = 32;
  static constexpr int kValueBits = 12;
  // Value i of half h, bits 11:0, and its parity bit
  uint16_t value(int half, int index) const;
  bool parity(int half, int index) const;
  void flip(int half, int index, int bit);
  const std::string& name() const { return name_; }

 private:
  uint32_t entry(int half, int index) const;
  void* array_ = nullptr;
  std::string name_;
};

}  // namespace cmpdv
