#include "cmp_decode_hook.h"

// The decoder is written separately from the specification and declares
// bool decode_packet(const std::vector<uint32_t>& words, Tile& out) in
// dv/cmp/decoder/decoder.h. Until it is there, packets are checked against
// the model alone.
#if __has_include("decoder.h")
#include "decoder.h"
#define CMP_HAVE_DECODER 1
#endif

namespace cmpdv {

DecodeResult decode_tile(const std::vector<uint32_t>& words, std::array<uint16_t, cmp::kPixels>& pixels) {
#ifdef CMP_HAVE_DECODER
  Tile tile;
  if (!decode_packet(words, tile)) return DecodeResult::Rejected;
  for (int i = 0; i < cmp::kPixels; ++i) pixels[i] = static_cast<uint16_t>(tile.pix[i]);
  return DecodeResult::Ok;
#else
  (void)words;
  (void)pixels;
  return DecodeResult::Unavailable;
#endif
}

}  // namespace cmpdv
