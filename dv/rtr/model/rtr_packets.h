// Packet words for the router's inputs, legal and malformed
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "wrapper_model.h"

namespace rtr {

struct Word {
  uint32_t data = 0;
  bool first = false;
  bool last = false;
};

inline uint32_t length_field(int words) { return static_cast<uint32_t>(4 * words - 7); }

// A well formed packet of length words. Word 0 carries the input and serial
// in its sequence field, so that every waiting packet has its own first word.
std::vector<uint32_t> make_packet(std::mt19937_64& rng, int input, uint32_t serial, uint16_t apid, int length);
// Start flag on word 0 and last flag on the final word
std::vector<Word> framed(const std::vector<uint32_t>& words);

// Boundary cells from wsi to wso: the functional ports of mlg_rtr_core,
// inputs first, each bus from bit 0 upwards
std::vector<mlg::WbrCell> wbr_cells(int inputs, int outputs);

}  // namespace rtr
