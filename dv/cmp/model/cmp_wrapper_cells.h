// Boundary cells of the compressor's wrapper
#pragma once

#include <vector>

#include "wrapper_model.h"

namespace cmp {

constexpr int kWbrCells = 162;

// From wsi to wso: the functional ports of mlg_cmp_core, inputs first, each
// bus from bit 0 upwards
std::vector<mlg::WbrCell> wbr_cells();

}  // namespace cmp
