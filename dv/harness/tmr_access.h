// Single-copy upsets in the TMR registers, found through VPI at run time
#pragma once

#include <cstdint>
#include <string>
#include <vector>

class TmrAccess {
 public:
  TmrAccess();
  // Registers with all three copies reachable
  int registers() const { return static_cast<int>(registers_.size()); }
  const std::string& name(int reg) const { return registers_.at(reg).name; }
  int width(int reg) const { return registers_.at(reg).width; }
  void flip(int reg, int copy, int bit);
  // Registers whose name ends in suffix, such as .u_encoder.u_half_tmr
  std::vector<int> find(const std::string& suffix) const;
  // One copy's value, bits 63:0
  uint64_t read(int reg, int copy) const;

 private:
  struct Copies {
    std::string name;
    int width = 0;
    std::vector<void*> copy;
  };
  std::vector<Copies> registers_;
};
