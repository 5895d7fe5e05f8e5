// Tile content for tests: natural classes and tiles built from chosen
// mapped values
#pragma once

#include <random>
#include <string>
#include <vector>

#include "cmp_coding.h"

namespace cmp {

// The tile whose mapped values are exactly deltas (deltas[0] is ignored),
// with reference sample ref; every δ row is reachable because the mapping
// is one to one onto 0 to 4,095 for every prediction
Tile tile_from_deltas(uint16_t ref, const Deltas& deltas);

// 16 values for which option wins in a block (option in 0 to kNoComp);
// tie picks values whose winning cost is shared with the next option up
std::array<uint16_t, 16> block_for_option(int option, std::mt19937_64& rng, bool tie = false);

Tile flat_tile(uint16_t value);
Tile gradient_tile(int base, int step_x, int step_y);
// Uniform noise of the given width in bits around a mid level
Tile noise_tile(std::mt19937_64& rng, int bits);
Tile spike_tile(std::mt19937_64& rng, uint16_t level, int spikes);
// A step edge between two levels along a row or column boundary
Tile edge_tile(bool vertical, int position, uint16_t low, uint16_t high);
Tile random_tile(std::mt19937_64& rng);
// Zero-block runs: rows in run_rows are flat, the others noisy
Tile run_tile(std::mt19937_64& rng, const std::vector<int>& nonzero_blocks);

struct ContentClass {
  std::string name;
  std::vector<Tile> tiles;
};

// Every class of the coding tests, on a fixed seed, descriptors filled in
std::vector<ContentClass> content_classes(uint64_t seed);

}  // namespace cmp
