// Hook to the independent packet decoder, when it is part of the build
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "cmp_coding.h"

namespace cmpdv {

enum class DecodeResult { Unavailable, Ok, Rejected };

// Pixels of the tile in raster order, decoded from a whole packet
DecodeResult decode_tile(const std::vector<uint32_t>& words, std::array<uint16_t, cmp::kPixels>& pixels);

}  // namespace cmpdv
