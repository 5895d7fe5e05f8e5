// Bit-level access to the filter SRAM models inside the Verilated core
#pragma once

#include <cstdint>
#include <memory>

class Vmlg_top;

struct Codeword {
  uint64_t data = 0;  // stored bits 63:0
  uint8_t check = 0;  // stored bits 71:64
};

class SramAccess {
 public:
  virtual ~SramAccess() = default;
  virtual bool bound() const = 0;
  // Invert stored bit 0..71 of a row of a bank (0..63 data, 64..71 check)
  virtual void flip(int bank, int row, int bit) = 0;
  virtual Codeword read(int bank, int row) = 0;
};

// Defined in sram_access.cpp, which knows the hierarchy of the RAM models
std::unique_ptr<SramAccess> make_sram_access(Vmlg_top* top);
