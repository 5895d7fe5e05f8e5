// Reference network for the encoder testbench, reached through DPI-C
#include <cstdint>

#include "../../model/tile_features.h"
#include "svdpi.h"

namespace {

constexpr int kPixelBits = 12;

mlg::EncoderWeights weights = mlg::reset_weights(0);

bool vector_bit(const svBitVecVal* vector, int i) { return (vector[i / 32] >> (i % 32)) & 1; }

}  // namespace

extern "C" {

void tbm_set_conv1(int filter, int kernel, int thresh) {
  weights.kernel[filter] = static_cast<uint16_t>(kernel & 0x1FF);
  weights.t1[filter] = thresh;
}

void tbm_fill(unsigned seed) {
  const mlg::EncoderWeights fill = mlg::reset_weights(seed);
  for (int g = 0; g < mlg::kConv2Filters; ++g) weights.rows[g] = fill.rows[g];
}

void tbm_write_row(int row, const svBitVecVal* data) {
  mlg::Conv2Row& target = weights.rows[row];
  for (int i = 0; i < mlg::kWeightRowBits; ++i) mlg::set_row_bit(target, i, vector_bit(data, i));
}

void tbm_read_row(int row, svBitVecVal* data) {
  constexpr int kWords = (mlg::kWeightRowBits + 31) / 32;
  for (int word = 0; word < kWords; ++word) data[word] = 0;
  for (int i = 0; i < mlg::kWeightRowBits; ++i)
    if (mlg::row_bit(weights.rows[row], i)) data[i / 32] |= 1u << (i % 32);
}

void tbm_encode(const svBitVecVal* pixels, const svBitVecVal* sat, svBitVecVal* sig, int* bright,
                int* satcnt) {
  mlg::TilePixels tile{};
  for (int y = 0; y < mlg::kTile; ++y)
    for (int x = 0; x < mlg::kTile; ++x) {
      const int index = mlg::kTile * y + x;
      int value = 0;
      for (int b = 0; b < kPixelBits; ++b)
        if (vector_bit(pixels, kPixelBits * index + b)) value |= 1 << b;
      tile.value[y][x] = static_cast<uint16_t>(value);
      tile.sat[y][x] = vector_bit(sat, index);
    }
  const mlg::TileFeatures features = mlg::encode_tile(tile, weights);
  sig[0] = static_cast<svBitVecVal>(features.sig);
  sig[1] = static_cast<svBitVecVal>(features.sig >> 32);
  *bright = features.bright;
  *satcnt = features.satcnt;
}

}  // extern "C"
