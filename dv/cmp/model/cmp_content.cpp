#include "cmp_content.h"

#include <algorithm>
#include <stdexcept>

namespace cmp {

namespace {

uint16_t clamp_pixel(int v) { return static_cast<uint16_t>(std::clamp(v, 0, static_cast<int>(kPixMax))); }

int uniform(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

// Values drawn for one try at making option win
std::array<uint16_t, 16> draw(int option, bool tie, std::mt19937_64& rng) {
  std::array<uint16_t, 16> v{};
  if (option == kSecondExt) {
    for (auto& x : v) x = static_cast<uint16_t>(uniform(rng, 0, 9) < 2 ? 1 : 0);
    v[uniform(rng, 0, 15)] = static_cast<uint16_t>(uniform(rng, 1, 2));
  } else if (option == kFs) {
    for (auto& x : v) x = static_cast<uint16_t>(uniform(rng, 0, 3));
  } else if (option == kNoComp) {
    for (auto& x : v) x = static_cast<uint16_t>(uniform(rng, 2048, 4095));
  } else if (option_k(option) == kKMax && tie) {
    // k = 10 ties with no compression at 196 bits
    for (auto& x : v) x = static_cast<uint16_t>(uniform(rng, 1024, 2047));
  } else if (option_k(option) == kKMax) {
    for (int i = 0; i < 16; ++i) v[i] = static_cast<uint16_t>(i < 8 ? uniform(rng, 1536, 2047) : uniform(rng, 768, 1023));
    std::shuffle(v.begin(), v.end(), rng);
  } else {
    const int k = option_k(option);
    for (auto& x : v) x = static_cast<uint16_t>(uniform(rng, 0, (2 << k) + (1 << k) / 2));
  }
  return v;
}

}  // namespace

Tile tile_from_deltas(uint16_t ref, const Deltas& deltas) {
  Tile t;
  t.at(0, 0) = ref;
  for (int r = 0; r < kTileSize; ++r)
    for (int k = 0; k < kTileSize; ++k) {
      if (r == 0 && k == 0) continue;
      const uint16_t p = predict(t, r, k);
      const uint16_t want = deltas[r * kTileSize + k];
      bool found = false;
      for (int x = 0; x <= static_cast<int>(kPixMax) && !found; ++x)
        if (map_delta(static_cast<uint16_t>(x), p) == want) {
          t.at(r, k) = static_cast<uint16_t>(x);
          found = true;
        }
      if (!found) throw std::logic_error("mapped value out of range");
    }
  return t;
}

std::array<uint16_t, 16> block_for_option(int option, std::mt19937_64& rng, bool tie) {
  for (int attempt = 0; attempt < 400000; ++attempt) {
    std::array<uint16_t, 16> v = draw(option, tie, rng);
    if (all_zero(v.data())) continue;
    const auto costs = option_costs(v.data());
    if (choose_option(costs) != option) continue;
    if (!tie) return v;
    for (int o = option + 1; o < kOptions; ++o)
      if (costs[o] == costs[option]) return v;
  }
  throw std::runtime_error("no block found for " + option_name(option) + (tie ? " with a tie" : ""));
}

Tile flat_tile(uint16_t value) {
  Tile t;
  t.pix.fill(value);
  return t;
}

Tile gradient_tile(int base, int step_x, int step_y) {
  Tile t;
  for (int r = 0; r < kTileSize; ++r)
    for (int k = 0; k < kTileSize; ++k) t.at(r, k) = clamp_pixel(base + k * step_x + r * step_y);
  return t;
}

Tile noise_tile(std::mt19937_64& rng, int bits) {
  Tile t;
  const int half = 1 << (bits - 1);
  for (auto& p : t.pix) p = clamp_pixel(2048 + uniform(rng, -half, half - 1));
  return t;
}

Tile spike_tile(std::mt19937_64& rng, uint16_t level, int spikes) {
  Tile t = flat_tile(level);
  for (int i = 0; i < spikes; ++i) t.pix[uniform(rng, 0, kPixels - 1)] = static_cast<uint16_t>(uniform(rng, 0, 4095));
  return t;
}

Tile edge_tile(bool vertical, int position, uint16_t low, uint16_t high) {
  Tile t;
  for (int r = 0; r < kTileSize; ++r)
    for (int k = 0; k < kTileSize; ++k) t.at(r, k) = ((vertical ? k : r) < position) ? low : high;
  return t;
}

Tile random_tile(std::mt19937_64& rng) {
  Tile t;
  for (auto& p : t.pix) p = static_cast<uint16_t>(uniform(rng, 0, 4095));
  return t;
}

Tile run_tile(std::mt19937_64& rng, const std::vector<int>& nonzero_blocks) {
  Deltas d{};
  for (int b : nonzero_blocks) {
    auto v = block_for_option(uniform(rng, 0, 3), rng);
    for (int i = 0; i < 16; ++i) d[b * kTileSize + i] = v[i];
  }
  // δ(0, 0) is zero whatever was drawn, so block 0 needs another nonzero
  // value when it must not join a run
  if (std::find(nonzero_blocks.begin(), nonzero_blocks.end(), 0) != nonzero_blocks.end() &&
      std::all_of(d.begin() + 1, d.begin() + kTileSize, [](uint16_t v) { return v == 0; }))
    d[1] = 1;
  return tile_from_deltas(static_cast<uint16_t>(uniform(rng, 0, 4095)), d);
}

std::vector<ContentClass> content_classes(uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<ContentClass> classes;
  auto add = [&](const std::string& name) -> std::vector<Tile>& {
    classes.push_back({name, {}});
    return classes.back().tiles;
  };

  auto& flat = add("flat");
  for (uint16_t v : {0, 1, 2047, 4094}) flat.push_back(flat_tile(v));

  // runs of every length, inside the tile and at its end, and the whole tile
  auto& runs = add("zero runs");
  for (int length = 1; length <= 15; ++length) {
    std::vector<int> ending_inside;
    std::vector<int> ending_at_end;
    for (int b = 0; b < 16; ++b) {
      if (b < 16 - length - 1 || b == 15) ending_inside.push_back(b);
      if (b < 16 - length) ending_at_end.push_back(b);
    }
    runs.push_back(run_tile(rng, ending_inside));
    runs.push_back(run_tile(rng, ending_at_end));
  }
  runs.push_back(flat_tile(1234));

  auto& gradients = add("gradients");
  for (int s : {1, 2, 3, 5, 8, 17}) {
    gradients.push_back(gradient_tile(100, s, s));
    gradients.push_back(gradient_tile(3500, -s, 2 * s));
  }

  auto& noise = add("noise");
  for (int bits = 1; bits <= 12; ++bits)
    for (int i = 0; i < 2; ++i) noise.push_back(noise_tile(rng, bits));

  // every option in every block, then every option with a tie
  auto& options = add("options");
  for (bool tie : {false, true})
    for (int o = 0; o < kOptions; ++o) {
      if (tie && o == kNoComp) continue;
      Deltas d{};
      for (int b = 0; b < kBlocks; ++b) {
        auto v = block_for_option(o, rng, tie);
        for (int i = 0; i < 16; ++i) d[b * kTileSize + i] = v[i];
      }
      options.push_back(tile_from_deltas(static_cast<uint16_t>(uniform(rng, 0, 4095)), d));
    }

  auto& spikes = add("sparse spikes");
  for (int n : {1, 2, 5, 12}) spikes.push_back(spike_tile(rng, static_cast<uint16_t>(uniform(rng, 0, 4095)), n));

  auto& second = add("second extension");
  for (int i = 0; i < 4; ++i) {
    Deltas d{};
    for (int b = 0; b < kBlocks; ++b) {
      auto v = block_for_option(kSecondExt, rng);
      for (int j = 0; j < 16; ++j) d[b * kTileSize + j] = v[j];
    }
    second.push_back(tile_from_deltas(static_cast<uint16_t>(uniform(rng, 0, 4095)), d));
  }

  auto& incompressible = add("incompressible");
  for (int i = 0; i < 4; ++i) incompressible.push_back(random_tile(rng));
  {
    Deltas d{};
    for (int i = 1; i < kPixels; ++i) d[i] = static_cast<uint16_t>(uniform(rng, 3000, 4095));
    incompressible.push_back(tile_from_deltas(4095, d));
  }

  auto& full = add("all 4095");
  full.push_back(flat_tile(4095));

  auto& edges = add("edges");
  for (int position = 1; position < kTileSize; ++position) {
    edges.push_back(edge_tile(true, position, 100, 3900));
    edges.push_back(edge_tile(false, position, 4000, 7));
  }

  auto& random = add("random mix");
  for (int i = 0; i < 16; ++i) {
    switch (uniform(rng, 0, 3)) {
      case 0: random.push_back(random_tile(rng)); break;
      case 1: random.push_back(noise_tile(rng, uniform(rng, 1, 12))); break;
      case 2: random.push_back(gradient_tile(uniform(rng, 0, 4095), uniform(rng, -9, 9), uniform(rng, -9, 9))); break;
      default: random.push_back(spike_tile(rng, static_cast<uint16_t>(uniform(rng, 0, 4095)), uniform(rng, 1, 8)));
    }
  }

  // descriptors: channels in turn, tile positions counting up
  int serial = 0;
  for (auto& c : classes)
    for (auto& t : c.tiles) {
      t.desc = make_desc(serial % 4, serial / 64, (serial / 8) % 64, serial % 64, serial % 16);
      ++serial;
    }
  return classes;
}

}  // namespace cmp
