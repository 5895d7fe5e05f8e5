// Ring words of the router, reached through VPI in the SRAM models
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace rtrdv {

// One ring word: data bits 63:0 and check bits 71:64
struct RingWord {
  uint64_t data = 0;
  uint8_t check = 0;
};

class RingAccess {
 public:
  // Every mlg_ram_2p model of depth words and 72 bits
  explicit RingAccess(int depth);
  int rings() const { return static_cast<int>(arrays_.size()); }
  const std::string& name(int ring) const { return names_.at(ring); }
  RingWord read(int ring, int addr) const;
  void write(int ring, int addr, const RingWord& word);
  // Invert stored bit 0 to 71
  void flip(int ring, int addr, int bit);
  // Where a ring word with exactly this content sits, if anywhere
  bool find(const RingWord& word, int& ring, int& addr) const;

 private:
  std::vector<void*> arrays_;
  std::vector<std::string> names_;
  int depth_;
};

}  // namespace rtrdv
