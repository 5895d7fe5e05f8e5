// Bit-level access to the filter SRAM models inside the Verilated core
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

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

// One mlg_ram_1p model inside a channel's encoder, at any width: bit i of a
// row is bit i % 32 of word i / 32
class EncoderRam {
 public:
  virtual ~EncoderRam() = default;
  virtual int width() const = 0;
  virtual int depth() const = 0;
  virtual std::vector<uint32_t> read(int row) = 0;
  virtual void write(int row, const std::vector<uint32_t>& bits) = 0;
};

// The RAM at path below the channel's mlg_encoder, such as u_front.u_line_ram;
// throws when it is not there
std::unique_ptr<EncoderRam> make_encoder_ram(int channel, const std::string& path);
