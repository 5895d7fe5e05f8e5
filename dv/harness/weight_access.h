// Bit-level access to the conv2 weight SRAM model of each channel
#pragma once

#include <memory>

#include "mlg_model.h"

class WeightAccess {
 public:
  virtual ~WeightAccess() = default;
  // Invert stored bit 0..160 of a row (0..151 data, 152..160 check bits)
  virtual void flip(int ch, int row, int bit) = 0;
  virtual mlg::WeightWord read(int ch, int row) = 0;
};

// Found through VPI when first used; throws when the memory is not there
std::unique_ptr<WeightAccess> make_weight_access(int channels);
