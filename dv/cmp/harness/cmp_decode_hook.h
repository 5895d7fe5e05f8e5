// Hook to the independent packet decoder
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "cmp_coding.h"

namespace cmpdv {

struct Decoded {
  bool available = false;
  bool ok = false;
  // every block took the option the coding rules choose
  bool canonical = false;
  std::array<uint16_t, cmp::kPixels> pixels{};
  std::string why;
};

// The tile in raster order, decoded from a whole packet
Decoded decode_tile(const std::vector<uint32_t>& words);

}  // namespace cmpdv
