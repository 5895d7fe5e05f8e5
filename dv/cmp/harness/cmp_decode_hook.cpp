#include "cmp_decode_hook.h"

// The decoder is written separately from the specification, in
// dv/cmp/decoder. Without it, packets are checked against the model alone.
#if __has_include("decoder.h")
#include "decoder.h"
#define CMP_HAVE_DECODER 1
#endif

namespace cmpdv {

Decoded decode_tile(const std::vector<uint32_t>& words) {
  Decoded d;
#ifdef CMP_HAVE_DECODER
  DecodedTile tile{};
  d.available = true;
  d.ok = decode_packet(words, tile, &d.why) && tile.crc_ok && tile.error_control_ok;
  d.canonical = tile.code_canonical;
  for (int r = 0; r < 16; ++r)
    for (int k = 0; k < 16; ++k) d.pixels[16 * r + k] = tile.pixels[r][k];
#else
  (void)words;
#endif
  return d;
}

}  // namespace cmpdv
