#include "cmp_decode_hook.h"

// The decoder in dv/cmp/decoder is written from the specification apart
// from the model, so a packet must satisfy both.
#include "decoder.h"

namespace cmpdv {

Decoded decode_tile(const std::vector<uint32_t>& words) {
  Decoded d;
  DecodedTile tile{};
  d.available = true;
  d.ok = decode_packet(words, tile, &d.why) && tile.crc_ok && tile.error_control_ok;
  d.canonical = tile.code_canonical;
  for (int r = 0; r < 16; ++r)
    for (int k = 0; k < 16; ++k) d.pixels[16 * r + k] = tile.pixels[r][k];
  return d;
}

}  // namespace cmpdv
