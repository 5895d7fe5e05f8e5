// Hand-worked checks of the reference model; --dump feeds crosscheck.py
#include <bitset>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <string>

#include "mlg_model.h"

using namespace mlg;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    std::printf("  check failed: %s\n", what.c_str());
    ++failures;
  }
}

void check_no_errors(const Model& m, const std::string& what) {
  for (const auto& e : m.errors()) {
    std::printf("  model error in %s: %s\n", what.c_str(), e.c_str());
    ++failures;
  }
}

using PixelFn = std::function<uint16_t(int x, int y)>;

// Feeds one clean frame, one pixel per edge
void feed_frame(Model& m, int ch, uint64_t& edge, int w, int h, const PixelFn& pix) {
  for (int y = 0; y < h; ++y)
    for (int x = 0; x < w; ++x) {
      const bool sof = x == 0 && y == 0;
      const bool eol = x == w - 1;
      const bool last = eol && y == h - 1;
      m.pixel(edge++, ch, pix(x, y), sof, eol, last);
    }
}

uint64_t enable_channel(Model& m, int ch, uint64_t edge, uint32_t ctrl_extra = 0) {
  m.set_init_done(true);
  m.apb_write(edge, 0x100 + 0x100 * ch, 1 | ctrl_extra, false);
  return edge + 2;
}

int row_ones(const Conv2Row& row) {
  return static_cast<int>(std::bitset<64>(row.w[0]).count() + std::bitset<64>(row.w[1]).count() +
                          std::bitset<64>(row.w[2] & 0xFFFF).count());
}

void set_map_bit(Conv2Row& row, int m) { row.w[m / 64] |= uint64_t{1} << (m % 64); }

TilePixels edge_tile(uint16_t dark, uint16_t bright) {
  TilePixels t{};
  for (int r = 0; r < 16; ++r)
    for (int c = 0; c < 16; ++c) t.value[r][c] = c >= 8 ? bright : dark;
  return t;
}

void test_features() {
  // flat tile: every conv1 response is zero, so T1 = 0 sets every map bit
  TilePixels flat{};
  for (int r = 0; r < 16; ++r)
    for (int c = 0; c < 16; ++c) {
      flat.value[r][c] = 0x7A0;
      flat.sat[r][c] = (r == 3);
    }
  EncoderWeights w = reset_weights(0x1234);
  uint64_t ones = 0, zeros = 0;
  for (int g = 0; g < kConv2Filters; ++g) {
    if (row_ones(w.rows[g]) >= 72) ones |= uint64_t{1} << g;
    if (144 - row_ones(w.rows[g]) >= 72) zeros |= uint64_t{1} << g;
  }
  TileFeatures f = encode_tile(flat, w);
  check(f.sig == ones, "flat tile: bit g set when row g holds 72 ones or more");
  check(f.bright == 7, "flat tile 0x7A0 has brightness 7");
  check(f.satcnt == 16, "one saturated line counts 16");
  for (int i = 0; i < kConv1Filters; ++i) w.t1[i] = 1;
  check(encode_tile(flat, w).sig == zeros, "flat tile, T1 = 1: bit g set when row g holds 72 zeros or more");

  // Vertical edge between block columns 3 and 4 (block sums 0 and 4v).
  // Filter 3 (+1 on the right column, Sw = -3) gives a = 36 x2 - 18 x0 - 18 x1
  // over the window's columns: 144v at c = 2, 72v at c = 3, zero elsewhere.
  const int v = 1000;
  const TilePixels edge = edge_tile(0, v);
  EncoderWeights e{};
  for (int i = 0; i < kConv1Filters; ++i) {
    e.kernel[i] = 0x124;
    e.t1[i] = 0xFFFFF;  // above any response
  }
  e.t1[3] = 1;
  for (int g = 0; g < kConv2Filters; ++g) {
    e.rows[g] = Conv2Row{};
    e.rows[g].t2 = 144;
    if (g % 2 == 0)
      for (int m : {19, 67, 115}) set_map_bit(e.rows[g], m);
  }
  TileDetail d{};
  f = encode_tile(edge, e, &d);
  bool c_ok = true;
  for (int r = 0; r < 6; ++r)
    for (int c = 0; c < 6; ++c) c_ok = c_ok && d.c[3][r][c] == (c == 2 || c == 3);
  check(c_ok, "edge tile: filter 3 fires at window columns 2 and 3 only");
  check(d.x[0][3] == 0 && d.x[7][4] == 4 * v, "edge tile block sums");
  check(d.map[0] == (1ull << 19) && d.map[1] == ((1ull << 3) | (1ull << 51)) && d.map[2] == 0,
        "edge tile map holds bits 19, 67 and 115");
  check(f.sig == 0x5555555555555555ull, "edge tile: the even rows match the map exactly");
  check(d.p[0] == 144 && d.p[1] == 141, "conv2 responses 144 and 141");
  check(encode_tile(flat, e).sig == 0xAAAAAAAAAAAAAAAAull, "flat tile: only the all-zero rows match");
  check(encode_tile(edge_tile(700, 700 + v), e).sig == f.sig, "a constant offset changes nothing");

  // a >= T1 exactly at the threshold
  e.t1[3] = 72 * v;
  encode_tile(edge, e, &d);
  check(d.c[3][0][3] && d.c[3][5][2], "threshold equal to the response fires");
  e.t1[3] = 72 * v + 1;
  encode_tile(edge, e, &d);
  check(!d.c[3][0][3] && d.c[3][0][2], "threshold one above the response does not");
  e.t1[3] = -(1 << 20);
  encode_tile(flat, e, &d);
  check(d.c[3][1][1], "most negative threshold always fires");

  // Equal weights give a = 0 everywhere, so the bit is 1 exactly when T1 <= 0
  e.kernel[3] = 0x1FF;
  e.t1[3] = 0;
  encode_tile(edge, e, &d);
  check(d.c[3][4][4] && d.c[3][0][0], "all +1 kernel with T1 = 0 fires everywhere");
  e.t1[3] = 1;
  encode_tile(edge, e, &d);
  check(!d.c[3][4][2] && !d.c[3][0][3], "all +1 kernel with T1 = 1 never fires");

  // T2 of 0 always gives 1, above 144 always 0
  e.rows[1].t2 = 0;
  e.rows[0].t2 = 145;
  f = encode_tile(edge, e);
  check((f.sig & 3) == 2, "T2 = 0 always fires, T2 = 145 never");

  // Zero signature and brightness: every band key is zero, so H = 0
  BandHash h = hash_tile(0, 0, 99, 8, 5);
  bool zero = true;
  for (int b = 0; b < 8; ++b) zero = zero && h.idx[b] == 0 && h.pos[b][0] == 0 && h.pos[b][3] == 0;
  check(zero, "zero key hashes to word 0, position 0");

  // Only brightness bit 0 set: H = r_65 for every band
  const auto hash_rows = prng_rows<68>(99);
  h = hash_tile(0, 1, 99, 3, 0);
  check(h.idx[2] == (hash_rows[64] & 0x3F), "brightness bit 0 selects row 65, masked to 64 rows");
  check(h.pos[1][2] == ((hash_rows[64] >> 28) & 63), "position 2 from bits 33:28");
  check(h.idx[3] == 0, "bands past n are zero");

  check(prng_seed(0x12345678) == 0xEDCBA98712345678ull, "seed padding");
}

void test_weight_code() {
  // fill: row g from r(3g + 1) to r(3g + 3)
  const auto r = prng_rows<192>(0xC0FFEE);
  bool fill_ok = true;
  for (int g = 0; g < kConv2Filters; ++g) {
    const Conv2Row row = fill_row(0xC0FFEE, g);
    fill_ok = fill_ok && row.w[0] == r[3 * g] && row.w[1] == r[3 * g + 1] && row.w[2] == (r[3 * g + 2] & 0xFFFF) &&
              row.t2 == 72;
  }
  check(fill_ok, "fill rows from the generator, T2 = 72");
  const EncoderWeights reset = reset_weights(5);
  check(reset.kernel[0] == 0x007 && reset.kernel[9] == 0x1EF && reset.kernel[15] == 0x0BA && reset.t1[7] == 0,
        "reset kernels and thresholds");

  // columns: the 84 weight-3 values, then weight-5 values from 0x01F; the
  // 68th weight-5 value is 0x100 plus the 12th weight-4 byte (0x36)
  check(weight_column(0) == 0x007 && weight_column(1) == 0x00B && weight_column(83) == 0x1C0, "weight-3 columns");
  check(weight_column(84) == 0x01F && weight_column(85) == 0x02F && weight_column(151) == 0x136, "weight-5 columns");
  check(weight_check(Conv2Row{}) == 0, "zero row has zero check bits");
  Conv2Row row{};
  row.w[0] = 3;
  row.t2 = 0x80;
  check(weight_check(row) == (0x007 ^ 0x00B ^ 0x136), "check bits are the XOR of the columns");

  // decode: single data and check bit errors corrected, two bits not
  const Conv2Row good = fill_row(77, 9);
  const uint16_t code = weight_check(good);
  for (int bit : {0, 100, 143, 150}) {
    Conv2Row bad = good;
    set_row_bit(bad, bit, !row_bit(bad, bit));
    const int status = weight_decode(bad, code);
    check(status == 1 && bad.w[0] == good.w[0] && bad.w[1] == good.w[1] && bad.w[2] == good.w[2] &&
              bad.t2 == good.t2,
          "single data error corrected in bit " + std::to_string(bit));
  }
  Conv2Row copy = good;
  check(weight_decode(copy, code ^ 0x100) == 1 && copy.w[1] == good.w[1], "check bit error");
  copy = good;
  set_row_bit(copy, 3, !row_bit(copy, 3));
  check(weight_decode(copy, code ^ 0x001) == 2, "two errors are uncorrectable");
}

// Registers of the encoder block, weight commands and upsets
void test_encoder_block() {
  Model m(Build{4, 4096});
  m.set_init_done(true);
  check(m.apb_expect(0x800).value == 0x01C00007 && m.apb_expect(0x810).value == 0x01EF0010, "reset kernels");
  check(m.apb_expect(0x860).value == 0x3B1D0000 && m.apb_expect(0xA60).value == 0x3B1D0002, "reset weight seeds");
  check(m.apb_expect(0x110).value == 0 && m.apb_expect(0x110).mask == 0xFFFFFFFF, "offset 0x10 reads zero");
  check(m.apb_expect(0xC00).value == 0 && m.apb_expect(0x7FC).value == 0, "between and past the blocks read zero");
  check(m.weight_busy(0) == Tri::Either && m.ctrl_refused(0, 1) == Tri::Either, "the fill runs after reset");
  m.sync(200);
  check(m.weight_busy(0) == Tri::No && m.ctrl_refused(0, 1) == Tri::No, "fill done within its bound");
  check((m.apb_expect(0x104).mask & 0x100) != 0 && (m.apb_expect(0x104).value & 0x100) == 0, "WEIGHT_BUSY low");

  // write a row, stage other data, read the row back
  uint64_t edge = 210;
  const uint32_t data[5] = {0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x00AB5555};
  m.apb_write(edge++, 0x864, 9, false);
  for (int i = 0; i < 5; ++i) m.apb_write(edge++, 0x868 + 4 * i, data[i], false);
  m.apb_write(edge, 0x87C, 1, false);
  check(m.weight_busy(0) == Tri::Either, "WRITE makes the channel weight busy");
  edge += 20;
  m.sync(edge);
  const WeightWord& stored = m.weight_stored(0, 9);
  check(stored.data.w[0] == 0x2222222211111111ull && stored.data.w[2] == 0x5555 && stored.data.t2 == 0xAB &&
            stored.check == weight_check(stored.data),
        "WRITE stores the staged row with its check bits");
  for (int i = 0; i < 5; ++i) m.apb_write(edge++, 0x868 + 4 * i, 0, false);
  m.apb_write(edge, 0x87C, 2, false);
  edge += 20;
  m.sync(edge);
  check(m.apb_expect(0x868).value == data[0] && m.apb_expect(0x878).value == data[4] &&
            m.apb_expect(0x880).value == 0,
        "READ loads the row into WEIGHT_DATA");
  check(m.encoder_weights(0).rows[9].t2 == 0xAB, "conv2 uses the written row");

  // two command bits, and any write while enabled, are refused
  Model wrong(Build{1, 1024});
  wrong.sync(200);
  wrong.apb_write(201, 0x87C, 3, false);
  check(!wrong.errors().empty(), "two command bits must be refused");
  m.apb_write(edge++, 0x87C, 6, true);
  m.apb_write(edge++, 0x87C, 0, false);
  check(m.weight_busy(0) == Tri::No, "a write of no command bit starts nothing");
  m.apb_write(edge++, 0x100, 1, false);
  m.apb_write(edge++, 0x804, 0x00010001, true);
  m.apb_write(edge++, 0x87C, 0, true);
  m.apb_write(edge++, 0x900, 0, false);  // other channels unaffected
  m.apb_write(edge++, 0x100, 0, false);
  m.channel_idle(0);
  check(((m.irq_err_status() >> 6) & 1) != 0, "refusals set CONFIG");

  // FILL from a new seed, ENABLE refused while it runs
  m.apb_write(edge++, 0x860, 0xBEEF, false);
  m.apb_write(edge, 0x87C, 4, false);
  check(m.ctrl_refused(0, 1) == Tri::Either, "ENABLE may be refused while the fill runs");
  edge += 90;
  m.sync(edge);
  check(m.ctrl_refused(0, 1) == Tri::No && m.weight_stored(0, 9).data.w[0] == fill_row(0xBEEF, 9).w[0],
        "FILL rewrites every row");

  // a single upset is counted once the walk has had time to find it
  m.weight_flip(0, 12, 155);
  m.sync(++edge);
  check(m.apb_expect(0x884).mask == 0, "count open while the walk may not have reached the row");
  edge += kWeightWalkCycles + 1;
  m.sync(edge);
  check(m.apb_expect(0x884).value == 1 && m.apb_expect(0x884).mask == 0xFFFFFFFF, "one correction counted");
  check(m.weight_stored(0, 12).check == weight_check(m.weight_stored(0, 12).data), "row written back");
  check((m.irq_err_status() >> 2) & 1, "CORRECTED cause");

  // a double upset marks the row and spoils every tile until it is rewritten
  m.weight_flip(0, 40, 1);
  m.weight_flip(0, 40, 2);
  m.weight_settle(0);
  check(m.apb_expect(0x884).value == (1 | (1 << 16)) && (m.apb_expect(0x880).value & 1), "row marked");
  check(((m.irq_err_status() >> 9) & 1) != 0, "ENCODER cause");
  m.apb_write(edge++, 0x108, 0x00010002, false);
  edge = enable_channel(m, 0, edge, 2);
  feed_frame(m, 0, edge, 32, 16, [](int x, int y) { return static_cast<uint16_t>(x * 37 + y * 11); });
  bool all_invalid = m.trace(0).size() == 2;
  for (const auto& t : m.trace(0)) all_invalid = all_invalid && t.invalid && !t.inserted;
  check(all_invalid, "tiles invalid while a row is marked, not inserted");
  check(m.summaries(0).back().rec.hist[9] == 2, "invalid bin");
  m.apb_write(edge++, 0x100, 0, false);
  m.channel_idle(0);
  m.apb_write(edge++, 0x864, 40, false);
  m.apb_write(edge, 0x87C, 2, false);
  check(m.apb_expect(0x880).value == 3, "READ of a marked row reports READ_ERROR");
  edge += 20;
  m.apb_write(edge, 0x87C, 1, false);
  edge += 20;
  m.sync(edge);
  check(m.apb_expect(0x880).value == 2, "WRITE of the row removes the mark");

  // a parity error the test reports makes that tile invalid and counts once
  FlightOracle oracle;
  oracle.encoder_invalid = [](uint32_t frame, int col, int row) { return frame == 1 && col == 1 && row == 0; };
  m.set_flight_oracle(0, oracle);
  edge = enable_channel(m, 0, edge, 2);
  feed_frame(m, 0, edge, 32, 16, [](int x, int y) { return static_cast<uint16_t>(x * 37 + y * 11); });
  const auto& trace = m.trace(0);
  check(!trace[2].invalid && trace[3].invalid && trace[3].encoder_invalid, "parity tile invalid");
  m.quiesce(edge);
  check(m.apb_expect(0x888).value == 1 && m.apb_expect(0x888).mask == 0xFFFF'FFFF, "ENC_ERRORS.PARITY");
  check_no_errors(m, "encoder block");
}

void test_packet() {
  Summary s;
  s.frame_no = 0x01020304;
  s.rec.tiles = 0x123;
  for (int i = 0; i < kHistBins; ++i) s.rec.hist[i] = 0x100 * i + i;
  s.rec.top[0] = {8, 0xA, 63, 17, true};
  s.rec.top[1] = {3, 1, 2, 0, true};
  s.rec.aborted = true;
  s.rec.watchdog = true;
  s.degraded = 1;
  auto p = build_packet(s, 0x5A5, 3, 0x3FFF + 2, 0x12345, 7);
  const uint8_t head[40] = {0x05, 0xA5, 0xC0, 0x01, 0x00, 0x61, 0x01, 0x02, 0x03, 0x04, 0x0D, 0x03, 0x01, 0x23,
                            0x00, 0x00, 0x01, 0x01, 0x02, 0x02, 0x03, 0x03, 0x04, 0x04, 0x05, 0x05, 0x06, 0x06,
                            0x07, 0x07, 0x08, 0x08, 0x09, 0x09, 0xFF, 0xFF, 0x00, 0x07, 0x00, 0x00};
  check(std::memcmp(p.data(), head, 40) == 0, "packet header, flags, histogram and drop counts");
  const uint8_t top[8] = {0x8A, 0x80, 63, 17, 0x31, 0x80, 2, 0};
  check(std::memcmp(p.data() + 40, top, 8) == 0, "top entries 0 and 1");
  bool rest_zero = true;
  for (int i = 48; i < kPacketBytes; ++i) rest_zero = rest_zero && p[i] == 0;
  check(rest_zero, "empty top entries are zero");
}

void test_bucket() {
  TokenBucket b;
  Summary s[4];
  b.reset(104, 0);
  b.set(0, true, 1 << 16, 104);  // one byte per cycle from edge 1 on
  b.push_decision(10, &s[0]);
  b.push_decision(60, &s[1]);
  b.push_decision(114, &s[2]);
  b.push_decision(115, &s[3]);
  b.run_to(400);
  check(s[0].decision == 1, "full bucket sends");
  check(s[1].decision == 0, "50 bytes after a send is a drop");
  check(s[2].decision == 1, "104 bytes exactly is a send");
  check(s[3].decision == 0, "one byte after the send is a drop");
  check(b.level() == (104ull << 16), "bucket saturates at its depth");

  // fractional rate, change of depth
  TokenBucket f;
  Summary t[2];
  f.reset(1024, 0);
  f.set(0, true, 0x100, 1024);  // 1/256 byte per cycle
  f.push_decision(5, &t[0]);
  f.run_to(100);
  check(f.level() == ((1024ull - 104) << 16) + 95 * 0x100, "fractional refill");
  f.set(100, true, 0x100, 200);  // the next update is capped
  f.run_to(102);
  check(f.level() == (200ull << 16), "lower depth caps the level");
  f.push_decision(300, &t[1]);
  f.run_to(301);
  check(t[1].decision == 1 && f.level() == ((200ull - 104) << 16) + 0x100, "charge at the decision");
}

void test_memory() {
  Memory m(64);
  m.write(3, 0xF0F0);
  m.flip(3, 4);
  WordRead r = m.read(3);
  check(r.status == Ecc::Corrected && r.data == 0xF0F0, "single flip corrected");
  m.flip(3, 70);
  r = m.read(3);
  check(r.status == Ecc::Uncorrectable && r.data == 0xF0E0, "double flip gives raw data");
  check(m.rmw_set(3, 1) == Ecc::Uncorrectable && m.error_bits(3) == 2, "no write back after uncorrectable");
  m.write(3, 5);
  check(m.read(3).status == Ecc::Clean, "write replaces the codeword");
  m.flip(9, 65);
  check(m.rmw_set(9, 2) == Ecc::Corrected && m.read(9).status == Ecc::Clean && m.data(9) == 2,
        "insert repairs a check bit");
}

void test_hsiao() {
  check(hsiao_check(0) == 0, "zero word has zero check bits");
  check(hsiao_column(0) == 0x07 && hsiao_column(1) == 0x0B && hsiao_column(2) == 0x0D && hsiao_column(4) == 0x13,
        "first weight-3 columns");
  check(hsiao_column(55) == 0xE0, "last weight-3 column");
  check(hsiao_column(56) == 0x1F && hsiao_column(61) == 0x3E && hsiao_column(63) == 0x57, "weight-5 columns");
  check(hsiao_column(64) == 0x01 && hsiao_column(71) == 0x80, "check bit columns");
  bool distinct = true;
  for (int i = 0; i < 72; ++i)
    for (int j = i + 1; j < 72; ++j) distinct = distinct && hsiao_column(i) != hsiao_column(j);
  check(distinct, "all columns distinct, so every single error is located");
  check(hsiao_check(0x3) == (0x07 ^ 0x0B), "check byte is the XOR of the columns");
}

void test_ingest() {
  Model m(Build{1, 1024});
  uint64_t edge = enable_channel(m, 0, 10);
  // width 2 tiles, height 2 tiles
  m.apb_write(edge, 0x100, 0, false);
  m.quiesce(edge + 1);
  m.apb_write(edge + 2, 0x108, 2 | (2 << 16), false);
  edge = enable_channel(m, 0, edge + 4);
  auto pix = [](int x, int y) { return static_cast<uint16_t>((x * 7 + y * 13) & 0xFFF); };

  // missing start, counted once
  m.pixel(edge++, 0, 1, false, false, false);
  m.pixel(edge++, 0, 1, false, false, false);
  feed_frame(m, 0, edge, 32, 32, pix);
  check(m.records(0) == 1 && m.trace(0).size() == 4, "clean 32x32 frame gives a record of four tiles");

  // short line at column 5: no record
  for (int x = 0; x < 5; ++x) m.pixel(edge++, 0, 0, x == 0, false, false);
  m.pixel(edge++, 0, 0, false, true, false);
  check(m.records(0) == 1, "frame aborted in its first tile row has no record");

  // start of frame inside a frame after the first tile row: record, and a new frame
  for (int y = 0; y < 17; ++y)
    for (int x = 0; x < 32; ++x) m.pixel(edge++, 0, pix(x, y), x == 0 && y == 0, x == 31, false);
  feed_frame(m, 0, edge, 32, 32, pix);
  check(m.records(0) == 3, "aborted frame with one tile row has a record");
  check(m.summaries(0)[1].rec.aborted && m.summaries(0)[1].rec.tiles == 2, "aborted record keeps its two tiles");
  check(!m.summaries(0)[2].rec.aborted && m.summaries(0)[2].rec.tiles == 4, "restarted frame completes");

  // long line, early and late end of frame
  for (int x = 0; x < 33; ++x) m.pixel(edge++, 0, 0, x == 0, false, false);
  for (int y = 0; y < 32; ++y)
    for (int x = 0; x < 32; ++x) m.pixel(edge++, 0, 0, x == 0 && y == 0, x == 31, y == 20 && x == 31);
  for (int y = 0; y < 32; ++y)
    for (int x = 0; x < 32; ++x) m.pixel(edge++, 0, 0, x == 0 && y == 0, x == 31, false);
  m.quiesce(edge + 100);
  check(m.apb_expect(0x180).value == (1u | (1u << 16)), "one short and one long line");
  check(m.apb_expect(0x184).value == (1u | (1u << 16)), "one missing start and one start inside a frame");
  check(m.apb_expect(0x188).value == (1u | (1u << 16)), "one early and one late end");
  check(m.records(0) == 5, "early end at row 20 and late end both have records");
  check(m.apb_expect(0x190).value == (5u | (3u << 16)), "records and aborted count");
  check((m.irq_err_status() & 1) != 0, "malformed cause set");
  check_no_errors(m, "ingest");
}

// The watchdog fires in the cycle after its count reaches WATCHDOG, and a
// pixel of that cycle is handled after the abort
void test_watchdog() {
  auto pix = [](int x, int y) { return static_cast<uint16_t>((x * 5 + y * 11) & 0xFFF); };
  // lines 0 to count - 1 of a 32x32 frame, the last pixel at edge - 1
  auto lines = [&](Model& m, uint64_t& edge, int count) {
    for (int y = 0; y < count; ++y)
      for (int x = 0; x < 32; ++x) m.pixel(edge++, 0, pix(x, y), x == 0 && y == 0, x == 31, false);
  };
  // the rest of a frame whose SOF pixel was accepted
  auto rest = [&](Model& m, uint64_t& edge) {
    for (int y = 0; y < 32; ++y)
      for (int x = y == 0 ? 1 : 0; x < 32; ++x) m.pixel(edge++, 0, pix(x, y), false, x == 31, x == 31 && y == 31);
  };
  for (uint32_t limit : {1u, 2u, 10u, 33u}) {
    const std::string name = "WATCHDOG " + std::to_string(limit);
    Model m(Build{1, 1024});
    uint64_t edge = enable_channel(m, 0, 10);
    m.apb_write(edge, 0x100, 0, false);
    m.quiesce(edge + 1);
    m.apb_write(edge + 2, 0x108, 2 | (2 << 16), false);
    m.apb_write(edge + 3, 0x138, limit, false);
    edge = enable_channel(m, 0, edge + 4);

    // SOF in the firing cycle: a new frame without SOF_IN_FRAME
    lines(m, edge, 20);
    const uint64_t fire = edge - 1 + limit + 1;
    m.pixel(fire, 0, pix(0, 0), true, false, false);
    check(m.summaries(0).size() == 1 && m.summaries(0)[0].rec.watchdog && m.summaries(0)[0].end_edge == fire,
          name + ": abort in the cycle after the count reaches the limit");
    edge = fire + 1;
    rest(m, edge);
    m.quiesce(edge + 100);
    check(m.apb_expect(0x184).value == 0, name + ": no SOF_IN_FRAME for a SOF in the firing cycle");
    check(m.apb_expect(0x18C).value == (1u << 16), name + ": one watchdog fire");
    check(m.records(0) == 2 && !m.summaries(0)[1].rec.aborted && m.summaries(0)[1].rec.tiles == 4,
          name + ": the frame of the firing cycle completes");
    edge += 100;

    // EOL in the firing cycle: discarded, no SHORT_LINE
    lines(m, edge, 20);
    for (int x = 0; x < 10; ++x) m.pixel(edge++, 0, pix(x, 20), false, false, false);
    const uint64_t eol = edge - 1 + limit + 1;
    m.pixel(eol, 0, 0, false, true, false);
    m.quiesce(eol + 100);
    check(m.apb_expect(0x180).value == 0, name + ": no SHORT_LINE for an EOL pixel in the firing cycle");
    check(m.apb_expect(0x18C).value == (2u << 16), name + ": a second watchdog fire");
    check(m.summaries(0).size() == 3 && m.summaries(0)[2].rec.watchdog && m.summaries(0)[2].end_edge == eol,
          name + ": the second abort is in its firing cycle");
    edge = eol + 100;

    // SOF one cycle before the firing cycle: still inside the frame
    if (limit > 1) {
      lines(m, edge, 20);
      const uint64_t before = edge - 1 + limit;
      m.pixel(before, 0, pix(0, 0), true, false, false);
      edge = before + 1;
      rest(m, edge);
      m.quiesce(edge + 100);
      check(m.apb_expect(0x184).value == (1u << 16), name + ": SOF_IN_FRAME one cycle before the firing cycle");
      check(m.apb_expect(0x18C).value == (2u << 16), name + ": no fire before the firing cycle");
    }
    check_no_errors(m, name);
  }
}

void test_learning() {
  Model m(Build{1, 1024});
  uint64_t edge = enable_channel(m, 0, 10, 2);  // learn
  std::mt19937 rng(5);
  // noise at a different brightness code in each tile, because noise of one
  // level gives signatures that share most band keys
  std::vector<uint16_t> image(64 * 64);
  for (int i = 0; i < 64 * 64; ++i) {
    const int tile = (i / 16) % 4 + 4 * (i / 1024);
    image[i] = static_cast<uint16_t>(tile * 256 + (rng() & 0xFF));
  }
  auto pix = [&image](int x, int y) { return image[y * 64 + x]; };
  m.apb_write(edge, 0x100, 0, false);
  m.quiesce(edge + 1);
  m.apb_write(edge + 2, 0x108, 4 | (4 << 16), false);
  edge = enable_channel(m, 0, edge + 4, 2);
  feed_frame(m, 0, edge, 64, 64, pix);
  int novel = 0;
  for (const auto& t : m.trace(0)) novel += t.score == 8 ? 1 : 0;
  check(novel >= 12, "random tiles into an empty filter are mostly novel");

  // watch the same frame again: every tile is present
  m.apb_write(edge + 50, 0x100, 1, false);
  edge += 60;
  feed_frame(m, 0, edge, 64, 64, pix);
  bool all_seen = true;
  for (size_t i = 16; i < 32; ++i) all_seen = all_seen && m.trace(0)[i].score == 0 && !m.trace(0)[i].inserted;
  check(all_seen, "a learned frame scores zero in watch mode");
  const Summary& s = m.summaries(0)[1];
  check(s.rec.hist[0] == 16 && s.rec.tiles == 16, "histogram of the repeated frame");
  check(s.rec.top[0].valid && s.rec.top[0].score == 0 && s.rec.top[0].col == 0 && s.rec.top[15].row == 3,
        "ties keep raster order");
  check(!s.rec.trigger, "no trigger on a known frame");
  check(m.summaries(0)[0].rec.trigger == (novel >= 16), "trigger follows the count of novel tiles");

  // the packets: seq 0 and 1, no drops
  m.sync(edge + 1000);
  ObservedPacket p;
  p.bytes = build_packet(m.summaries(0)[0], 0x100, 0, 0, 0, 0);
  p.last_edge = edge + 1000;
  m.packet(p);
  p.bytes = build_packet(m.summaries(0)[1], 0x100, 0, 1, 0, 0);
  m.packet(p);
  m.finish_packets(edge + 1001);
  m.quiesce(edge + 1002);
  check(m.apb_expect(0x198).value == 2, "two packets sent, no token drops");
  check_no_errors(m, "learning");
}

void test_aging() {
  // partition of 2048 words and 32x32 frames: HOLD = 2
  Model m(Build{1, 1024});
  m.set_init_done(true);
  uint64_t edge = 10;
  m.apb_write(edge++, 0x108, 2 | (2 << 16), false);
  m.apb_write(edge++, 0x10C, 0x100, false);
  const uint32_t aging = 1 | 2 | 4;
  m.apb_write(edge++, 0x100, aging, false);
  auto pix = [](int x, int y) { return static_cast<uint16_t>((x * 37 + y * 11) & 0xFFF); };
  auto frame = [&](bool swap, uint32_t ctrl) {
    m.apb_write(edge++, 0x100, ctrl | (swap ? 8u : 0u), false);
    feed_frame(m, 0, edge, 32, 32, pix);
    edge += 10;
  };
  auto half = [&]() { return m.trace(0).back().active_half; };
  auto shadow = [&]() { return m.trace(0).back().shadow_on; };
  frame(false, aging);
  check(half() == 0 && shadow(), "no swap yet, shadow inserts on");
  frame(true, aging);
  check(half() == 1 && !shadow(), "swap taken, first hold-off frame");
  frame(true, aging);
  check(half() == 1 && !shadow(), "swap during hold-off deferred");
  frame(false, aging);
  check(half() == 0 && !shadow(), "deferred swap taken after the hold-off");
  frame(true, aging);
  check(half() == 0, "second request deferred");
  frame(false, aging);
  check(half() == 1 && !shadow(), "taken after the second hold-off");
  frame(false, aging);
  check(half() == 1 && !shadow(), "still in hold-off");
  frame(true, 1 | 2);
  check(half() == 1, "request sampled with aging off is discarded");
  frame(false, aging);
  frame(false, aging);
  check(half() == 1 && shadow(), "no swap left pending, shadow back on");
  m.quiesce(edge + 10);
  check(m.apb_expect(0x1AC).value == (3u | (2u << 16)), "three swaps, two deferred swaps counted once each");
  check_no_errors(m, "aging");
}

void test_aging_abort() {
  // partition of 1024 words and 32x32 frames: HOLD = 1
  Model m(Build{1, 1024});
  m.set_init_done(true);
  uint64_t edge = 10;
  m.apb_write(edge++, 0x108, 2 | (2 << 16), false);
  m.apb_write(edge++, 0x10C, 0x000, false);
  const uint32_t aging = 1 | 2 | 4;
  uint32_t ctrl = aging;
  m.apb_write(edge++, 0x100, ctrl, false);
  auto pix = [](int x, int y) { return static_cast<uint16_t>((x * 13 + y * 29) & 0xFFF); };
  auto frame = [&](bool swap, int abort_line) {
    m.apb_write(edge++, 0x100, ctrl | (swap ? 8u : 0u), false);
    if (abort_line < 0) {
      feed_frame(m, 0, edge, 32, 32, pix);
    } else {
      for (int y = 0; y < abort_line; ++y)
        for (int x = 0; x < 32; ++x) m.pixel(edge++, 0, pix(x, y), x == 0 && y == 0, x == 31, false);
      m.pixel(edge++, 0, 0, false, true, false);
    }
    edge += 10;
  };
  auto half = [&]() { return m.trace(0).back().active_half; };
  auto shadow = [&]() { return m.trace(0).back().shadow_on; };

  // frame k aborted at line 20, k + 1 complete, k + 2 aborted
  frame(false, -1);
  frame(true, 20);
  check(half() == 1 && !shadow(), "swap taken at an aborted frame");
  frame(false, -1);
  check(!shadow(), "aborted frame k does not end the hold-off");
  frame(false, 20);
  check(shadow(), "shadow inserts resume after the complete frame");

  // aborts in a row keep the hold-off, and a request waits for it
  frame(true, 20);
  check(half() == 0 && !shadow(), "second swap at an aborted frame");
  frame(true, 17);
  check(half() == 0 && !shadow(), "request deferred at an aborted frame");
  frame(false, 31);
  check(half() == 0 && !shadow(), "still in hold-off after two aborts");
  frame(false, -1);
  check(half() == 0 && !shadow(), "hold-off ends with this complete frame");
  frame(false, -1);
  check(half() == 1 && !shadow(), "deferred swap taken after the complete frame");
  m.quiesce(edge + 10);
  check(m.apb_expect(0x1AC).value == (3u | (1u << 16)), "three swaps, one deferred");
  edge += 20;

  // PERIOD still counts aborted frames with a record
  m.apb_write(edge++, 0x100, 0, false);
  edge += 10;
  ctrl = aging | (2u << 8);
  m.apb_write(edge++, 0x100, ctrl, false);
  edge += 4;
  frame(false, 20);
  frame(false, 20);
  check(half() == 0 && !shadow(), "an aborted frame completes the period");
  frame(false, 20);
  frame(false, 20);
  check(half() == 0 && !shadow(), "period due in a hold-off of aborted frames");
  frame(false, -1);
  check(half() == 0 && !shadow(), "deferred swap waits for the complete frame");
  frame(false, -1);
  check(half() == 1 && !shadow(), "deferred swap taken");
  m.quiesce(edge + 10);
  check(m.apb_expect(0x1AC).value == (5u | (2u << 16)), "five swaps, two deferred");
  check_no_errors(m, "aging with aborts");
}

void test_registers() {
  Model m(Build{4, 4096});
  check(m.apb_expect(0x004).value == (4u | (12u << 8) | (1024u << 16)), "BUILD of the default build");
  check(m.apb_expect(0x10C).value == 0x300 && m.apb_expect(0x40C).value == 0x318, "reset partitions");
  check(m.apb_expect(0x534).mask == 0xFFFFFFFF && m.apb_expect(0x534).value == 0, "absent channel reads zero");
  check(m.apb_expect(0x234).value == 0x101 && m.apb_expect(0x314).value == 0x4A5B0002, "APID and seed resets");
  m.set_init_done(false);
  m.apb_write(5, 0x100, 1, true);  // before the initial clear
  m.set_init_done(true);
  m.apb_write(7, 0x100, 1, false);
  m.apb_write(9, 0x108, 0x00200020, true);  // locked
  m.apb_write(11, 0x220, 10, true);         // threshold out of range
  m.apb_write(13, 0x230, 103, true);        // depth too small
  m.apb_write(15, 0x018, 7, true);          // interval too small
  m.apb_write(17, 0x20C, 0x300, false);     // channel 1 onto channel 0's range
  m.apb_write(19, 0x200, 1, true);          // overlap with enabled channel 0
  m.apb_write(21, 0x30C, 0x0501, false);    // size 5 at base 1: misaligned
  m.apb_write(23, 0x300, 1, true);
  m.apb_write(25, 0x30C, 0x0600, true);     // size code 6
  m.apb_write(27, 0x100, 0x100, true);      // period 1
  check((m.irq_err_status() >> 6) & 1, "config cause");
  check_no_errors(m, "registers");
}

void test_slot_table() {
  check(slot_table_legal(kResetSlotTable, 4) && slot_table_legal(kResetSlotTable, 1), "reset table is legal");
  check(slot_table_gap(kResetSlotTable, 0) == 6 && slot_table_gap(kResetSlotTable, kOwnerHost) == 10,
        "reset table has G = 6 for channels, 10 for the host");
  // channel 0 in five slots, channels 1 to 3 in three, scrubber and host in one
  const uint64_t rich = 0x3210530210430210ull;
  check(slot_table_legal(rich, 4) && slot_table_legal(rich, 1) && slot_table_gap(rich, 0) == 4, "five slots for channel 0");
  check(!slot_table_legal(0x5413213213213210ull, 4), "channel 0 in one slot, G = 16");
  check(!slot_table_legal(0x3210543310543210ull, 4), "channel 3 in slots 8 and 9, channel 2 twelve apart");
  check(!slot_table_legal(0x3210543210541230ull, 4), "channel 3 in slots 15 and 1, two apart round the wheel");
  check(slot_table_legal(kResetSlotTable | (0xFull << 20), 4), "host keeps slot 11");
  check(!slot_table_legal(kResetSlotTable | (0xFull << 20) | (0xFull << 44), 4), "no host slot");
  check(!slot_table_legal(0x3210FFFF10FFFF10ull, 4), "no scrubber or host");
  check(!slot_table_legal(0x3215543210543210ull, 4), "host in three slots, two of them adjacent");
  // one channel: channel 0 in 0, 5 and 10, scrubber in 7
  check(slot_table_legal(0xFFFFF0FF4F0FFF50ull, 1), "host in slot 1");
  check(!slot_table_legal(0xFFFFF0FF4F0F5F50ull, 1), "host in slots 1 and 3");
  check(!slot_table_legal(0xFF5FF0FF4F05FF50ull, 1), "host in slots 1, 4 and 13");
  check(slot_table_legal(0xFF5FF0FF4F0FFF50ull, 1), "host in slots 1 and 13");
  check(slot_table_legal(0xFF5330664E022110ull, 1), "small build ignores channels 1 to 3 and codes 6 to 14");
  check(!slot_table_legal(0xFF5330664E022110ull, 4), "the same table is illegal with four channels");

  Model m(Build{4, 4096});
  m.set_init_done(true);
  check(m.apb_expect(0x010).value == 0x10543210 && m.apb_expect(0x014).value == 0x32105432, "slot table resets");
  // the specification's example: refused, both halves unchanged
  m.apb_write(10, 0x010, 0x10543210, false);
  m.apb_write(12, 0x014, 0x32105433, true);
  check(m.apb_expect(0x010).value == 0x10543210 && m.apb_expect(0x014).value == 0x32105432, "refused table");
  check((m.irq_err_status() >> 6) & 1, "refused table sets the config cause");
  // the low half reads as written even when the pair is refused
  m.apb_write(14, 0x010, 0x13213210, false);
  m.apb_write(16, 0x014, 0x32105433, true);
  check(m.apb_expect(0x010).value == 0x13213210 && m.apb_expect(0x014).value == 0x32105432, "next low half");
  check(m.slot_table() == kResetSlotTable, "table in use unchanged");
  m.apb_write(18, 0x010, 0x10430210, false);
  m.apb_write(20, 0x014, 0x32105302, false);
  check(m.slot_table() == rich && m.apb_expect(0x014).value == 0x32105302, "legal table in use");
  check_no_errors(m, "slot table");

  // a design that takes an illegal table is an error
  m.apb_write(22, 0x014, 0xFFFFFFFF, false);
  check(!m.errors().empty(), "illegal table accepted is reported");
}

void test_frames_in_flight() {
  // 32x16 frames, one tile row each: frame 1 dropped at the limit, frame 2
  // overruns the encoder on its only row, frames 0 and 3 get their tiles
  Model m(Build{1, 1024});
  m.set_init_done(true);
  std::vector<uint64_t> asked;
  FlightOracle oracle;
  oracle.limit_drop = [&asked](uint32_t frame, uint64_t edge) {
    asked.push_back(edge);
    return frame == 1;
  };
  oracle.encoder_overrun = [](uint32_t frame, int row, uint64_t) { return frame == 2 && row == 0; };
  m.set_flight_oracle(0, oracle);
  uint64_t edge = 10;
  m.apb_write(edge++, 0x108, 2 | (1 << 16), false);
  edge = enable_channel(m, 0, edge, 2);
  for (int f = 0; f < 4; ++f) {
    feed_frame(m, 0, edge, 32, 16, [f](int x, int y) { return static_cast<uint16_t>((x * 31 + y * 7 + f * 401) & 0xFFF); });
    edge += 20;
  }
  m.quiesce(edge);
  check(asked.size() == 4, "limit asked once per frame");
  check(m.records(0) == 3, "three records, one frame dropped");
  check(m.apb_expect(0x18C).value == 2, "limit drop and encoder overrun both count as OVERRUN");
  check(m.apb_expect(0x190).value == (3u | (1u << 16)), "the overrun frame is an aborted record");
  check(m.apb_expect(0x194).value == (4u | (4u << 16)), "four tiles scored and inserted");
  check(m.apb_expect(0x188).value == 0 && m.apb_expect(0x180).value == 0, "no frame error counted");
  check((m.irq_err_status() >> 1) & 1, "overrun cause");
  const auto& s = m.summaries(0);
  check(s[0].rec.tiles == 2 && !s[0].rec.aborted, "frame 0 complete");
  check(s[1].rec.tiles == 0 && s[1].rec.aborted && s[1].rec.overrun && s[1].frame_no == 1,
        "frame 2 is record 1, aborted with no tiles");
  check(s[2].rec.tiles == 2 && !s[2].rec.aborted && s[2].frame_no == 2, "frame 3 is record 2");
  check(build_packet(s[1], 0x100, 0, 1, 0, 0)[10] == 0x11, "aborted and overrun flags");
  bool skipped = true;
  for (const auto& t : m.trace(0)) skipped = skipped && t.frame_no != 3;
  check(skipped && m.trace(0).size() == 4, "no tiles from the dropped or overrun frames");
  check_no_errors(m, "frames in flight");
}

void test_clear_refusals() {
  // Channel 0 enabled on blocks 8 to 11, host words spread over the memory
  Model m(Build{4, 4096});
  m.set_init_done(true);
  uint64_t edge = 10;
  m.apb_write(edge++, 0x10C, 0x208, false);
  m.apb_write(edge++, 0x100, 3, false);
  const int words[] = {0, 5000, 8192 + 9, 12287, 13000, 20480 + 3, 31744 + 7, 32767};
  for (int w : words) m.axi_write(edge++, static_cast<uint32_t>(w) * 8, 0, 3, 1, {0xC0DE0000ull + w}, {0xFF});
  auto kept = [&m](int word) {
    uint64_t data = 0;
    uint8_t check_bits = 0;
    m.memory().stored(word, &data, &check_bits);
    return data == 0xC0DE0000ull + word;
  };
  auto all_kept = [&]() {
    bool ok = true;
    for (int w : words) ok = ok && kept(w);
    return ok;
  };
  auto config_cause = [&m]() { return ((m.irq_err_status() >> 6) & 1) != 0; };
  auto clear_config = [&]() { m.apb_write(edge++, 0x020, 1u << 6, false); };
  auto status = [&m](int ch) { return m.apb_expect(0x104 + 0x100 * ch).value; };

  // Channel 1 CLEAR refused for each partition, and nothing started. Blocks
  // 8 to 15 and 0 to 15 overlap channel 0, base 20 with size 3 is
  // misaligned, base 31 with size 1 is misaligned and runs past the memory.
  // An aligned partition always ends inside 32 blocks, so past the memory
  // alone needs the small build below.
  const uint32_t refused_partitions[] = {0x308, 0x400, 0x500, 0x20A, 0x314, 0x11F, 0x208};
  for (uint32_t part : refused_partitions) {
    clear_config();
    m.apb_write(edge++, 0x20C, part, false);
    check(m.ctrl_refused(1, 0x10) == Tri::Yes && m.ctrl_refused(1, 0x02) == Tri::No, "CLEAR alone is refused");
    m.apb_write(edge++, 0x200, 0x10, true);
    check(config_cause(), "CLEAR of channel 1 on partition " + std::to_string(part) + " sets the config cause");
    check((status(1) & 0x22) == 0 && m.apb_expect(0x200).value == 0, "refused CLEAR starts nothing");
    check(all_kept(), "refused CLEAR leaves the memory");
  }
  check_no_errors(m, "clear refusals");

  // together with ENABLE, on a partition that would take either alone
  m.apb_write(edge++, 0x20C, 0x300, false);
  clear_config();
  m.apb_write(edge++, 0x200, 0x11, true);
  check(config_cause() && all_kept() && !m.channel_enabled(1), "CLEAR with ENABLE refused");

  // a design that accepts the refused CLEAR is an error, and the clear is
  // not applied
  {
    Model wrong(Build{4, 4096});
    wrong.set_init_done(true);
    wrong.apb_write(10, 0x10C, 0x208, false);
    wrong.apb_write(12, 0x100, 1, false);
    wrong.apb_write(14, 0x20C, 0x400, false);
    wrong.apb_write(16, 0x200, 0x10, false);
    check(!wrong.errors().empty(), "CLEAR over an enabled channel accepted is reported");
  }

  // accepted next to channel 0: blocks 0 to 7 cleared, channel 0 kept
  clear_config();
  check(m.ctrl_refused(1, 0x10) == Tri::No, "CLEAR of blocks 0 to 7 predicted");
  m.apb_write(edge++, 0x200, 0x10, false);
  check(!config_cause(), "CLEAR of blocks 0 to 7 accepted");
  check(!kept(0) && !kept(5000) && kept(8192 + 9) && kept(12287) && kept(13000) && kept(32767),
        "blocks 0 to 7 cleared, the rest kept");
  check((status(1) & 0x22) == 0x22, "channel 1 busy and clearing");

  // while channel 1 clears: channel 2 refused on its range, accepted above
  // channel 0, and a second CLEAR of channel 1 refused as busy
  m.apb_write(edge++, 0x30C, 0x200, false);
  m.apb_write(edge++, 0x300, 0x10, true);
  m.apb_write(edge++, 0x200, 0x10, true);
  check(kept(12287) && kept(13000), "refused CLEARs during a clear keep the memory");
  m.apb_write(edge++, 0x30C, 0x20C, false);
  m.apb_write(edge++, 0x300, 0x10, false);
  check(kept(12287) && !kept(13000) && kept(20480 + 3), "blocks 12 to 15 cleared");

  // once channel 1 is idle, channel 3 can clear its range, but not blocks 0
  // to 15, which still meet enabled channel 0
  edge += 8192;
  m.sync(edge);
  m.channel_idle(1);
  m.channel_idle(2);
  m.axi_write(edge++, 100 * 8, 0, 3, 1, {0xC0DE0000ull + 100}, {0xFF});
  m.apb_write(edge++, 0x40C, 0x400, false);
  m.apb_write(edge++, 0x400, 0x10, true);
  check(kept(100), "refused CLEAR of blocks 0 to 15");
  m.apb_write(edge++, 0x40C, 0x300, false);
  m.apb_write(edge++, 0x400, 0x10, false);
  m.apb_write(edge++, 0x40C, 0x318, true);  // locked while it clears
  check(!kept(100) && kept(20480 + 3) && kept(31744 + 7) && kept(8192 + 9), "blocks 0 to 7 cleared by channel 3");
  check_no_errors(m, "clear refusals");

  // channel 1 just disabled may still be busy, so an overlapping CLEAR may
  // go either way, and the model follows the design
  for (bool seen : {false, true}) {
    Model either(Build{4, 4096});
    either.set_init_done(true);
    either.apb_write(10, 0x100, 1, false);
    either.apb_write(12, 0x100, 0, false);
    either.apb_write(14, 0x20C, 0x300, false);
    check(either.ctrl_refused(1, 0x10) == Tri::Either, "CLEAR next to a channel that may be busy");
    either.apb_write(16, 0x200, 0x10, seen);
    check_no_errors(either, std::string("CLEAR next to a disabled channel, ") + (seen ? "refused" : "accepted"));
  }

  // small build: eight blocks, so an aligned partition can run past them
  Model small(Build{1, 1024});
  small.set_init_done(true);
  edge = 10;
  for (int w : {0, 4096, 8191}) small.axi_write(edge++, static_cast<uint32_t>(w) * 8, 0, 3, 1, {0xC0DE0000ull + w}, {0xFF});
  auto small_kept = [&small](int word) {
    uint64_t data = 0;
    uint8_t check_bits = 0;
    small.memory().stored(word, &data, &check_bits);
    return data == 0xC0DE0000ull + word;
  };
  const uint32_t small_refused[] = {0x008, 0x01F, 0x20C, 0x108, 0x206, 0x301};
  for (uint32_t part : small_refused) {
    small.apb_write(edge++, 0x10C, part, false);
    small.apb_write(edge++, 0x100, 0x10, true);
  }
  small.apb_write(edge++, 0x10C, 0x400, true);  // size code 4 is out of range here
  check(small_kept(0) && small_kept(4096) && small_kept(8191), "small build: refused CLEARs keep the memory");
  small.apb_write(edge++, 0x10C, 0x204, false);
  small.apb_write(edge++, 0x100, 0x10, false);
  check(small_kept(0) && !small_kept(4096) && !small_kept(8191), "small build: blocks 4 to 7 cleared");
  check_no_errors(small, "small build clear refusals");
}

void dump_vectors() {
  std::mt19937 rng(11);
  for (int n = 0; n < 300; ++n) {
    TilePixels t{};
    const int style = n % 4;
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) {
        uint16_t v = rng() & 0xFFF;
        if (style == 1) v = static_cast<uint16_t>((c * 200 + r * 3) & 0xFFF);
        if (style == 2) v = static_cast<uint16_t>(0xFFF - (rng() & 0x3F));
        if (style == 3) v = static_cast<uint16_t>(((c / 4 + r / 5) % 2) * 2000 + (rng() & 0xFF));
        t.value[r][c] = v;
        t.sat[r][c] = (rng() & 7) == 0;
      }
    const uint32_t wseed = rng();
    const uint32_t hseed = rng();
    const int bands = 1 + n % 8;
    const int psize = n % 6;
    EncoderWeights w = reset_weights(wseed);
    if (n % 3 != 0) {
      for (int f = 0; f < kConv1Filters; ++f) {
        w.kernel[f] = static_cast<uint16_t>(rng() & 0x1FF);
        w.t1[f] = static_cast<int32_t>(rng() % 400001) - 200000;
      }
      for (int g = 0; g < kConv2Filters; ++g) w.rows[g].t2 = 60 + static_cast<int>(rng() % 25);
    }
    const TileFeatures f = encode_tile(t, w);
    const BandHash h = hash_tile(f.sig, f.bright, hseed, bands, psize);
    std::printf("tile %u %u %d %d", wseed, hseed, bands, psize);
    for (int i = 0; i < kConv1Filters; ++i) std::printf(" %d", w.kernel[i]);
    for (int i = 0; i < kConv1Filters; ++i) std::printf(" %d", w.t1[i]);
    for (int g = 0; g < kConv2Filters; ++g) std::printf(" %d", w.rows[g].t2);
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) std::printf(" %d", t.value[r][c]);
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) std::printf(" %d", t.sat[r][c] ? 1 : 0);
    std::printf(" 0x%llx %d %d", static_cast<unsigned long long>(f.sig), f.bright, f.satcnt);
    for (int b = 0; b < bands; ++b)
      std::printf(" %u %u %u %u %u", h.idx[b], h.pos[b][0], h.pos[b][1], h.pos[b][2], h.pos[b][3]);
    std::printf("\n");
  }

  // fill rows and their check bits
  for (int n = 0; n < 40; ++n) {
    const uint32_t seed = rng();
    const int g = static_cast<int>(rng() % kConv2Filters);
    const Conv2Row row = fill_row(seed, g);
    std::printf("wrow %u %d 0x%llx 0x%llx 0x%llx %d %d\n", seed, g, static_cast<unsigned long long>(row.w[0]),
                static_cast<unsigned long long>(row.w[1]), static_cast<unsigned long long>(row.w[2]), row.t2,
                weight_check(row));
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1 && std::string(argv[1]) == "--dump") {
    dump_vectors();
    return 0;
  }
  test_features();
  test_weight_code();
  test_encoder_block();
  test_packet();
  test_bucket();
  test_memory();
  test_hsiao();
  test_ingest();
  test_watchdog();
  test_learning();
  test_aging();
  test_aging_abort();
  test_registers();
  test_slot_table();
  test_frames_in_flight();
  test_clear_refusals();
  if (failures) {
    std::printf("FAIL model_selftest: %d checks failed\n", failures);
    return 1;
  }
  std::printf("PASS model_selftest\n");
  return 0;
}
