#include "tile_features.h"

namespace mlg {

const uint16_t kResetKernels[kConv1Filters] = {0x007, 0x1C0, 0x049, 0x124, 0x038, 0x092,
                                               0x111, 0x054, 0x010, 0x1EF, 0x01B, 0x1B0,
                                               0x036, 0x0D8, 0x155, 0x0BA};

uint64_t prng_seed(uint32_t seed) {
  return (static_cast<uint64_t>(~seed) << 32) | seed;
}

uint64_t prng_step(uint64_t x) {
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  return x;
}

// Fill and weight memory code

Conv2Row fill_row(uint32_t weight_seed, int g) {
  uint64_t state = prng_seed(weight_seed);
  for (int i = 0; i < 3 * g; ++i) state = prng_step(state);
  Conv2Row row;
  for (int word = 0; word < 3; ++word) {
    state = prng_step(state);
    row.w[word] = state;
  }
  row.w[2] &= 0xFFFF;
  row.t2 = kFillT2;
  return row;
}

EncoderWeights reset_weights(uint32_t weight_seed) {
  EncoderWeights weights{};
  for (int f = 0; f < kConv1Filters; ++f) {
    weights.kernel[f] = kResetKernels[f];
    weights.t1[f] = 0;
  }
  for (int g = 0; g < kConv2Filters; ++g) weights.rows[g] = fill_row(weight_seed, g);
  return weights;
}

bool row_bit(const Conv2Row& row, int i) {
  if (i >= kMapBits) return (row.t2 >> (i - kMapBits)) & 1;
  return (row.w[i / 64] >> (i % 64)) & 1;
}

void set_row_bit(Conv2Row& row, int i, bool value) {
  if (i >= kMapBits) {
    const int mask = 1 << (i - kMapBits);
    row.t2 = value ? (row.t2 | mask) : (row.t2 & ~mask);
    return;
  }
  const uint64_t mask = 1ull << (i % 64);
  row.w[i / 64] = value ? (row.w[i / 64] | mask) : (row.w[i / 64] & ~mask);
}

namespace {

struct WeightColumns {
  uint16_t column[kWeightRowBits];
  WeightColumns() {
    int i = 0;
    for (int weight : {3, 5})
      for (int value = 1; value < (1 << kWeightCheckBits) && i < kWeightRowBits; ++value)
        if (__builtin_popcount(value) == weight) column[i++] = static_cast<uint16_t>(value);
  }
};

const WeightColumns& columns() {
  static const WeightColumns table;
  return table;
}

int popcount64(uint64_t x) { return __builtin_popcountll(x); }

}  // namespace

uint16_t weight_column(int i) { return columns().column[i]; }

uint16_t weight_check(const Conv2Row& row) {
  uint16_t check = 0;
  for (int i = 0; i < kWeightRowBits; ++i)
    if (row_bit(row, i)) check ^= weight_column(i);
  return check;
}

int weight_decode(Conv2Row& row, uint16_t check) {
  const uint16_t syndrome = (check ^ weight_check(row)) & 0x1FF;
  if (syndrome == 0) return 0;
  for (int j = 0; j < kWeightCheckBits; ++j)
    if (syndrome == (1u << j)) return 1;
  for (int i = 0; i < kWeightRowBits; ++i)
    if (syndrome == weight_column(i)) {
      set_row_bit(row, i, !row_bit(row, i));
      return 1;
    }
  return 2;
}

// Network

TileFeatures encode_tile(const TilePixels& tile, const EncoderWeights& weights, TileDetail* detail) {
  TileDetail local;
  TileDetail& d = detail ? *detail : local;
  TileFeatures out;

  // brightness and saturated count
  int64_t tile_sum = 0;
  for (int y = 0; y < kTile; ++y)
    for (int x = 0; x < kTile; ++x) {
      tile_sum += tile.value[y][x];
      out.satcnt += tile.sat[y][x] ? 1 : 0;
    }
  out.bright = static_cast<int>((tile_sum >> 16) & 0xF);

  // block sums
  for (int i = 0; i < kBlocks; ++i)
    for (int j = 0; j < kBlocks; ++j)
      d.x[i][j] = tile.value[2 * i][2 * j] + tile.value[2 * i][2 * j + 1] +
                  tile.value[2 * i + 1][2 * j] + tile.value[2 * i + 1][2 * j + 1];

  // conv1
  for (int f = 0; f < kConv1Filters; ++f) {
    const int kernel = weights.kernel[f] & 0x1FF;
    const int64_t weight_sum = 2 * __builtin_popcount(kernel) - 9;
    for (int r = 0; r < kConv1Positions; ++r)
      for (int c = 0; c < kConv1Positions; ++c) {
        int64_t signed_sum = 0;
        int64_t plain_sum = 0;
        for (int k = 0; k < 9; ++k) {
          const int64_t value = d.x[r + k / 3][c + k % 3];
          signed_sum += ((kernel >> k) & 1) ? value : -value;
          plain_sum += value;
        }
        const int64_t response = 9 * signed_sum - weight_sum * plain_sum;
        d.c[f][r][c] = response >= weights.t1[f];
      }
  }

  // OR pool into the map
  d.map[0] = d.map[1] = d.map[2] = 0;
  for (int f = 0; f < kConv1Filters; ++f)
    for (int i = 0; i < kPoolPositions; ++i)
      for (int j = 0; j < kPoolPositions; ++j) {
        const bool q = d.c[f][2 * i][2 * j] || d.c[f][2 * i][2 * j + 1] ||
                       d.c[f][2 * i + 1][2 * j] || d.c[f][2 * i + 1][2 * j + 1];
        const int m = 48 * i + 16 * j + f;
        if (q) d.map[m / 64] |= 1ull << (m % 64);
      }

  // conv2
  for (int g = 0; g < kConv2Filters; ++g) {
    const Conv2Row& row = weights.rows[g];
    const int differ = popcount64(row.w[0] ^ d.map[0]) + popcount64(row.w[1] ^ d.map[1]) +
                       popcount64((row.w[2] ^ d.map[2]) & 0xFFFF);
    d.p[g] = kMapBits - differ;
    if (d.p[g] >= row.t2) out.sig |= 1ull << g;
  }
  return out;
}

BandHash hash_tile(uint64_t sig, int bright, uint32_t hash_seed, int bands, int part_size) {
  BandHash out;
  const auto rows = prng_rows<kHashRows>(hash_seed);
  const uint32_t mask = (64u << part_size) - 1;
  for (int b = 0; b < bands; ++b) {
    uint64_t key_low = 0;
    for (int m = 0; b + m * bands < 8; ++m) {
      const uint64_t byte = (sig >> (8 * (b + m * bands))) & 0xFF;
      key_low |= byte << (8 * m);
    }
    uint64_t h = 0;
    for (int i = 0; i < 64; ++i)
      if ((key_low >> i) & 1) h ^= rows[i];
    for (int i = 0; i < 4; ++i)
      if ((bright >> i) & 1) h ^= rows[64 + i];
    out.idx[b] = static_cast<uint32_t>(h & 0x7FF) & mask;
    for (int m = 0; m < kMaxK; ++m) out.pos[b][m] = static_cast<uint32_t>((h >> (16 + 6 * m)) & 63);
  }
  return out;
}

// Worked example

TilePixels worked_tile() {
  // A dark background with a bright wedge above the diagonal and a slight ramp
  TilePixels tile{};
  for (int y = 0; y < kTile; ++y)
    for (int x = 0; x < kTile; ++x) {
      const int value = (x > y ? 3000 : 600) + 4 * (x + y);
      tile.value[y][x] = static_cast<uint16_t>(value);
      tile.sat[y][x] = value >= 3072;
    }
  return tile;
}

void print_tile_detail(std::FILE* out, const TilePixels& tile, const EncoderWeights& weights) {
  TileDetail d;
  const TileFeatures f = encode_tile(tile, weights, &d);

  std::fprintf(out, "pixels p[y][x] (saturated marked *)\n");
  for (int y = 0; y < kTile; ++y) {
    for (int x = 0; x < kTile; ++x)
      std::fprintf(out, " %4d%c", tile.value[y][x], tile.sat[y][x] ? '*' : ' ');
    std::fprintf(out, "\n");
  }

  std::fprintf(out, "block sums X[i][j]\n");
  for (int i = 0; i < kBlocks; ++i) {
    for (int j = 0; j < kBlocks; ++j) std::fprintf(out, " %5d", d.x[i][j]);
    std::fprintf(out, "\n");
  }

  std::fprintf(out, "conv1 bits C_f[r][c] and pooled Q_f[i][j]\n");
  for (int filter = 0; filter < kConv1Filters; ++filter) {
    std::fprintf(out, "filter %2d kernel 0x%03X T1 %d\n", filter, weights.kernel[filter],
                 weights.t1[filter]);
    for (int r = 0; r < kConv1Positions; ++r) {
      std::fprintf(out, "  ");
      for (int c = 0; c < kConv1Positions; ++c) std::fprintf(out, "%d", d.c[filter][r][c] ? 1 : 0);
      if (r < kPoolPositions) {
        std::fprintf(out, "   ");
        for (int j = 0; j < kPoolPositions; ++j) {
          const int m = 48 * r + 16 * j + filter;
          std::fprintf(out, "%d", static_cast<int>((d.map[m / 64] >> (m % 64)) & 1));
        }
      }
      std::fprintf(out, "\n");
    }
  }

  std::fprintf(out, "map M[143:0] = 0x%04llX_%016llX_%016llX\n",
               static_cast<unsigned long long>(d.map[2] & 0xFFFF),
               static_cast<unsigned long long>(d.map[1]), static_cast<unsigned long long>(d.map[0]));

  std::fprintf(out, "conv2 responses p_g (T2_g)\n");
  for (int g = 0; g < kConv2Filters; ++g) {
    std::fprintf(out, " %2d:%3d(%3d)", g, d.p[g], weights.rows[g].t2);
    if (g % 8 == 7) std::fprintf(out, "\n");
  }

  std::fprintf(out, "signature 0x%016llX brightness %d saturated %d\n",
               static_cast<unsigned long long>(f.sig), f.bright, f.satcnt);
}

}  // namespace mlg
