// Hand-worked checks of the reference model; --dump feeds crosscheck.py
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

void test_features() {
  TilePixels flat{};
  for (int r = 0; r < 16; ++r)
    for (int c = 0; c < 16; ++c) {
      flat.value[r][c] = 0x7A0;
      flat.sat[r][c] = (r == 3);
    }
  TileFeatures f = encode_tile(flat, 0x1234);
  check(f.sig == 0, "flat tile has an all-zero signature");
  check(f.bright == 7, "flat tile 0x7A0 has brightness 7");
  check(f.satcnt == 16, "one saturated line counts 16");

  // A single bright column: P[i] = 16v (15 M[i][c0] - sum of the others)
  TilePixels col{};
  for (int r = 0; r < 16; ++r) col.value[r][5] = 100;
  f = encode_tile(col, 77);
  const auto rows = prng_rows<16>(77);
  uint64_t expect = 0;
  for (int i = 0; i < 64; ++i) {
    int others = 0;
    for (int c = 0; c < 16; ++c)
      if (c != 5) others += ((rows[c] >> i) & 1) ? -1 : 1;
    const int own = ((rows[5] >> i) & 1) ? -1 : 1;
    if (15 * own - others > 0) expect |= 1ull << i;
  }
  check(f.sig == expect, "single column tile signature");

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

void test_learning() {
  Model m(Build{1, 1024});
  uint64_t edge = enable_channel(m, 0, 10, 2);  // learn
  std::mt19937 rng(5);
  std::vector<uint16_t> image(64 * 64);
  for (auto& v : image) v = rng() & 0xFFF;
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
    const int style = n % 3;
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) {
        uint16_t v = rng() & 0xFFF;
        if (style == 1) v = static_cast<uint16_t>((c * 200 + r * 3) & 0xFFF);
        if (style == 2) v = static_cast<uint16_t>(0xFFF - (rng() & 0x3F));
        t.value[r][c] = v;
        t.sat[r][c] = (rng() & 7) == 0;
      }
    const uint32_t proj = rng();
    const uint32_t hseed = rng();
    const int bands = 1 + n % 8;
    const int psize = n % 6;
    const TileFeatures f = encode_tile(t, proj);
    const BandHash h = hash_tile(f.sig, f.bright, hseed, bands, psize);
    std::printf("tile %u %u %d %d", proj, hseed, bands, psize);
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) std::printf(" %d", t.value[r][c]);
    for (int r = 0; r < 16; ++r)
      for (int c = 0; c < 16; ++c) std::printf(" %d", t.sat[r][c] ? 1 : 0);
    std::printf(" 0x%llx %d %d", static_cast<unsigned long long>(f.sig), f.bright, f.satcnt);
    for (int b = 0; b < bands; ++b)
      std::printf(" %u %u %u %u %u", h.idx[b], h.pos[b][0], h.pos[b][1], h.pos[b][2], h.pos[b][3]);
    std::printf("\n");
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1 && std::string(argv[1]) == "--dump") {
    dump_vectors();
    return 0;
  }
  test_features();
  test_packet();
  test_bucket();
  test_memory();
  test_hsiao();
  test_ingest();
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
