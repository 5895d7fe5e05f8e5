// Tile features and band hashing of the reference model
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>

namespace mlg {

constexpr int kTile = 16;
constexpr int kBanks = 8;
constexpr int kMaxBands = 8;
constexpr int kMaxK = 4;
constexpr int kHashRows = 68;

// Encoder network
constexpr int kBlocks = 8;
constexpr int kConv1Positions = 6;
constexpr int kPoolPositions = 3;
constexpr int kConv1Filters = 16, kConv2Filters = 64, kMapBits = 144;
constexpr int kWeightRowBits = 152;
constexpr int kWeightCheckBits = 9;
constexpr int kFillT2 = 72;

uint64_t prng_seed(uint32_t seed);
uint64_t prng_step(uint64_t state);

// Rows r_1 .. r_count of the generator seeded with seed (index 0 holds r_1)
template <int N>
std::array<uint64_t, N> prng_rows(uint32_t seed) {
  std::array<uint64_t, N> rows{};
  uint64_t state = prng_seed(seed);
  for (int i = 0; i < N; ++i) {
    state = prng_step(state);
    rows[i] = state;
  }
  return rows;
}

struct TilePixels {
  uint16_t value[kTile][kTile];  // [row][column], corrected
  bool sat[kTile][kTile];
};

struct TileFeatures {
  uint64_t sig = 0;
  int bright = 0;
  int satcnt = 0;
};

struct BandHash {
  uint32_t idx[kMaxBands] = {};
  uint32_t pos[kMaxBands][kMaxK] = {};
};

// One conv2 filter: w[0] = weights 63:0, w[1] = 127:64, w[2] bits 15:0 = 143:128
struct Conv2Row {
  uint64_t w[3] = {};
  int t2 = 0;
};

struct EncoderWeights {
  uint16_t kernel[kConv1Filters];  // bit k = weight k, 1 = +1
  int32_t t1[kConv1Filters];       // sign-extended 21-bit threshold
  Conv2Row rows[kConv2Filters];
};

extern const uint16_t kResetKernels[kConv1Filters];

// Row g of the fill from weight_seed (T2 = 72)
Conv2Row fill_row(uint32_t weight_seed, int g);
// Reset kernels, T1 = 0, rows from the fill
EncoderWeights reset_weights(uint32_t weight_seed);

// Data bit i (0 to 151) of a row: weights 143:0, then T2 in 151:144
bool row_bit(const Conv2Row& row, int i);
void set_row_bit(Conv2Row& row, int i, bool value);
// 9-bit SECDED column of data bit i
uint16_t weight_column(int i);
// 9 check bits of a row
uint16_t weight_check(const Conv2Row& row);
// Decode a stored row and its check bits: returns 0 no error, 1 single error
// (row corrected in place), 2 uncorrectable
int weight_decode(Conv2Row& row, uint16_t check);

// Intermediate values of one tile
struct TileDetail {
  int x[8][8];          // block sums
  bool c[16][6][6];     // conv1 bits [filter][r][c]
  uint64_t map[3];      // map bits 143:0, map[2] bits 15:0
  int p[64];            // conv2 responses
};

TileFeatures encode_tile(const TilePixels& tile, const EncoderWeights& weights,
                         TileDetail* detail = nullptr);
BandHash hash_tile(uint64_t sig, int bright, uint32_t hash_seed, int bands, int part_size);

// The tile used for the worked example in the documents
TilePixels worked_tile();
// Every step of one tile, as text
void print_tile_detail(std::FILE* out, const TilePixels& tile, const EncoderWeights& weights);

}  // namespace mlg
