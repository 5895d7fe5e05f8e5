// Self-test of the compressor model: hand-worked values from the
// specification, internal consistency, and the ingest rules.
// With --worked-example it prints the worked example of the design document.
#include <bitset>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "cmp_content.h"
#include "cmp_model.h"
#include "cmp_wrapper_cells.h"

using namespace cmp;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    ++failures;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

template <typename T>
void check_eq(T seen, T expect, const std::string& what) {
  if (seen != expect) {
    ++failures;
    std::printf("FAIL: %s: %lld, expected %lld\n", what.c_str(), static_cast<long long>(seen),
                static_cast<long long>(expect));
  }
}

// CRC, prediction and mapping

void test_crc() {
  const char* text = "123456789";
  check_eq<int>(crc16(reinterpret_cast<const uint8_t*>(text), 9), 0x29B1, "CRC-16 check value");
}

void test_mapping() {
  check_eq<int>(map_delta(3998, 4000), 3, "δ of 3998 at p 4000");
  check_eq<int>(map_delta(4001, 4000), 2, "δ of 4001 at p 4000");
  check_eq<int>(map_delta(3800, 4000), 295, "δ of 3800 at p 4000");
  check_eq<int>(map_delta(0, 0), 0, "δ of 0 at p 0");
  check_eq<int>(map_delta(4095, 0), 4095, "δ of 4095 at p 0");
  check_eq<int>(map_delta(0, 4095), 4095, "δ of 0 at p 4095");
  check_eq<int>(map_delta(2047, 2048), 1, "δ of 2047 at p 2048");
  check_eq<int>(map_delta(10, 20), 19, "δ of -10 at p 20");
  check_eq<int>(map_delta(50, 20), 50, "δ of +30 at p 20, beyond θ");
  // one to one onto 0 to 4,095 for every prediction
  bool onto = true;
  for (int p = 0; p < 4096 && onto; ++p) {
    std::bitset<4096> seen;
    for (int x = 0; x < 4096; ++x) seen.set(map_delta(static_cast<uint16_t>(x), static_cast<uint16_t>(p)));
    onto = seen.all();
  }
  check(onto, "mapping one to one for every prediction");
}

void test_prediction() {
  Tile t;
  t.at(0, 0) = 10;
  t.at(0, 1) = 20;
  t.at(1, 0) = 30;
  check_eq<int>(predict(t, 0, 1), 10, "row 0 takes the left pixel");
  check_eq<int>(predict(t, 1, 0), 10, "column 0 takes the pixel above");
  // a = x(1,0) = 30, b = x(0,1) = 20, d = x(0,0)
  t.at(0, 0) = 40;
  check_eq<int>(predict(t, 1, 1), 20, "MED with d above both");
  t.at(0, 0) = 5;
  check_eq<int>(predict(t, 1, 1), 30, "MED with d below both");
  t.at(0, 0) = 25;
  check_eq<int>(predict(t, 1, 1), 25, "MED planar a + b - d");
}

// Options

void test_costs_match_codes() {
  std::mt19937_64 rng(7);
  bool ok = true;
  for (int i = 0; i < 3000 && ok; ++i) {
    std::array<uint16_t, 16> v{};
    const int width = 1 + static_cast<int>(rng() % 12);
    for (auto& x : v) x = static_cast<uint16_t>(rng() % (1u << width));
    const auto costs = option_costs(v.data());
    for (int o = 0; o < kOptions; ++o) {
      if (costs[o] < 0) continue;
      BitWriter w;
      code_block(w, v.data(), o);
      if (w.bits() != costs[o]) {
        ok = false;
        std::printf("FAIL: %s costs %d, codes %d bits\n", option_name(o).c_str(), costs[o], w.bits());
      }
    }
  }
  check(ok, "every option's cost equals the length of its code");
}

void test_option_choice() {
  std::array<uint16_t, 16> ones;
  ones.fill(1);
  auto c = option_costs(ones.data());
  check_eq(c[kFs], 36, "FS of sixteen ones");
  check_eq(c[kSplit], 36, "k = 1 of sixteen ones");
  check_eq(c[kSecondExt], 45, "second extension of sixteen ones");
  check_eq(choose_option(c), static_cast<int>(kFs), "tie of FS and k = 1 goes to FS");

  std::array<uint16_t, 16> sparse{};
  sparse[1] = 1;
  c = option_costs(sparse.data());
  check_eq(c[kSecondExt], 15, "second extension of one 1 at an odd position");
  check_eq(choose_option(c), static_cast<int>(kSecondExt), "second extension wins");

  std::array<uint16_t, 16> pair{};
  pair[0] = 31;
  pair[1] = 1;
  check(option_costs(pair.data())[kSecondExt] < 0, "a pair sum of 32 takes second extension out");
  pair[1] = 0;
  check(option_costs(pair.data())[kSecondExt] == 5 + 496 + 1 + 7, "a pair sum of 31 keeps it");

  std::array<uint16_t, 16> wide;
  wide.fill(2000);
  c = option_costs(wide.data());
  check_eq(c[kSplit + 9], 196, "k = 10 of sixteen 2000s");
  check_eq(choose_option(c), static_cast<int>(kSplit + 9), "k = 10 wins its tie with no compression");
  wide.fill(4095);
  check_eq(choose_option(option_costs(wide.data())), static_cast<int>(kNoComp), "4095s take no compression");

  // the second extension cutoff: once a pair sum reaches 32 it costs more
  // than no compression
  bool cutoff = true;
  for (int s = 32; s < 64; ++s) cutoff = cutoff && 5 + s * (s + 1) / 2 + 1 + 7 > kNoCompBits;
  check(cutoff, "second extension with a pair sum of 32 or more always loses to no compression");

  std::mt19937_64 rng(3);
  for (int o = 0; o < kOptions; ++o) {
    auto v = block_for_option(o, rng);
    check_eq(choose_option(option_costs(v.data())), o, "drawn block for " + option_name(o));
  }
  // k = 11 would never win: it costs 16 more than k = 10 for any δ below 2048
  // and at least as much as no compression above
}

// Tile codes

void test_flat_tile() {
  Tile t = flat_tile(0x123);
  Code code = encode_tile(t);
  check_eq(code.bits, 33, "flat tile code length");
  check(code.words.size() == 2 && code.words[0] == 0x12300000u && code.words[1] == 0x80000000u,
        "flat tile code words");
  check(code.pieces.size() == 1 && code.pieces[0].option == kZeroRun && code.pieces[0].run == 16,
        "flat tile is one run of 16 blocks");
}

void test_largest_tile() {
  Deltas d{};
  std::mt19937_64 rng(11);
  for (int i = 1; i < kPixels; ++i) d[i] = static_cast<uint16_t>(2048 + rng() % 2048);
  Tile t = tile_from_deltas(4095, d);
  check(tile_deltas(t) == d, "tile_from_deltas gives back its mapped values");
  Code code = encode_tile(t);
  check_eq(code.bits, 3148, "largest code length");
  check_eq<int>(static_cast<int>(code.words.size()), 99, "largest code words");
  PacketFields f;
  f.code_words = code.words;
  f.code_bits = code.bits;
  auto words = build_packet(f);
  check_eq<int>(static_cast<int>(words.size()), 104, "largest packet");
  check_eq<int>(static_cast<int>(words[1] >> 16), 4 * 104 - 7, "largest packet's length field");
}

void test_run_placement() {
  // rows 0 to 4 flat, row 5 steps up, rows 6 to 15 carry it on
  Tile t = flat_tile(500);
  for (int r = 5; r < 16; ++r)
    for (int k = 0; k < 16; ++k) t.at(r, k) = static_cast<uint16_t>(r == 5 ? 500 + k : 500 + k);
  Code code = encode_tile(t);
  check(code.pieces.size() >= 2 && code.pieces[0].option == kZeroRun && code.pieces[0].run == 5 &&
            code.pieces[1].block == 5,
        "a run of blocks 0 to 4 is coded before block 5");
  check_eq(code.pieces[0].first_bit, 12, "the run code follows the reference sample");
  check_eq(code.pieces[0].bits, 10, "run of 5 costs 5 + 5 bits");
  // rows 6 to 15 repeat row 5, so their δ are zero and the tile ends in a run
  check(code.pieces.back().option == kZeroRun && code.pieces.back().run == 10, "a run of 10 closes the tile");
}

void test_packet_header() {
  Tile t = flat_tile(0x123);
  t.desc = make_desc(2, 0xABC, 5, 9, 7);
  Model m;
  m.write(kRegCtrl, 1);
  for (const Beat& b : tile_beats(t)) m.beat(0, b);
  ExpectedPacket p = m.start_packet();
  check_eq<int>(static_cast<int>(p.words.size()), 7, "flat packet words");
  check_eq<uint32_t>(p.words[0], 0x0FE2C000u, "first header word (APID 0x7E2, sequence 0)");
  check_eq<uint32_t>(p.words[1], (21u << 16) | (t.desc >> 16), "second header word");
  check_eq<uint32_t>(p.words[2], (t.desc << 16) | 33u, "third header word");
  check_eq<uint32_t>(p.words[3], static_cast<uint32_t>(raw_crc(t)) << 16, "fourth header word");
  check_eq<uint32_t>(p.words[4], 0x12300000u, "code word 1");
  const auto bytes = packet_bytes(std::vector<uint32_t>(p.words.begin(), p.words.end() - 1));
  check_eq<uint32_t>(p.words[6], crc16(bytes.data(), bytes.size()), "error control word");
  // raw CRC over 256 big-endian pixels
  uint16_t crc = 0xFFFF;
  for (int i = 0; i < 256; ++i) {
    const uint8_t two[2] = {0x01, 0x23};
    crc = crc16(two, 2, crc);
  }
  check_eq<int>(raw_crc(t), crc, "raw-pixel CRC");
}

// Ingest rules

Tile some_tile(int channel, uint16_t seed) {
  std::mt19937_64 rng(seed);
  Tile t = noise_tile(rng, 6);
  t.desc = make_desc(channel, seed, 1, 2, 3);
  return t;
}

void feed(Model& m, const std::vector<Beat>& beats) {
  for (const Beat& b : beats) m.beat(0, b);
}

void test_ingest() {
  Model m;
  Tile t = some_tile(0, 1);
  auto beats = tile_beats(t);

  feed(m, beats);
  check(m.pending().empty() && m.counter(kRegTilesAccepted) == 0, "disabled input discards a tile");

  m.write(kRegCtrl, 1);
  feed(m, std::vector<Beat>(beats.begin() + 1, beats.end()));
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropNoDescriptor), 0, "waiting input discards pixels");
  feed(m, beats);
  check_eq<int>(static_cast<int>(m.pending().size()), 1, "one tile after enabling");
  feed(m, {beats[1], beats[2], beats[0]});
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropNoDescriptor), 1, "pixel beat when idle");
  check(m.input_state() == InputState::InTile, "descriptor after discarded pixels starts a tile");
  feed(m, {beats[1], beats[0]});
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropDescInTile), 1, "descriptor inside a tile");
  Beat bad = beats[0];
  bad.data |= 1u << 31;
  feed(m, {beats[1], bad});
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropDescInTile), 2, "reserved descriptor inside a tile");
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropReserved), 1, "and its own count");
  check(m.input_state() == InputState::Waiting, "waiting after a malformed descriptor");
  Beat desc_last = beats[0];
  desc_last.last = true;
  desc_last.data |= 1u << 30;
  feed(m, {desc_last});
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropLastOnDescriptor), 1, "tlast on a descriptor comes first");
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropReserved), 1, "and hides the reserved bit");

  m.write(kRegChannelMask, 0xE);
  feed(m, {beats[0]});
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropChannelOff), 1, "descriptor of a masked channel");
  m.write(kRegChannelMask, 0xF);

  std::vector<Beat> early(beats.begin(), beats.begin() + 41);
  early.back().last = true;
  feed(m, early);
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropEarlyLast), 1, "early tlast");
  std::vector<Beat> missing = beats;
  missing.back().last = false;
  feed(m, missing);
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropMissingLast), 1, "missing tlast");
  std::vector<Beat> range = beats;
  range[77].data |= 0x10000000;
  range[77].last = true;
  feed(m, range);
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropPixelRange), 1, "pixel range comes before early tlast");
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropEarlyLast), 1, "and hides it");
  check_eq<int>(static_cast<int>(m.pending().size()), 1, "no tile from malformed beats");
  check(m.read(kRegErrStatus).value == 1u, "MALFORMED cause set");

  // disable inside a tile, and at the edge of the last beat
  m.write(kRegErrStatus, 0x7F);
  feed(m, std::vector<Beat>(beats.begin(), beats.begin() + 60));
  m.write(kRegCtrl, 0);
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropDisabled), 1, "tile cut by disable");
  check_eq<uint32_t>(m.read(kRegErrStatus).value, 0u, "no MALFORMED for a disable drop");
  m.write(kRegCtrl, 1);
  feed(m, std::vector<Beat>(beats.begin() + 60, beats.end()));
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropNoDescriptor), 1, "beats after re-enabling are not counted");
  feed(m, beats);
  m.write(kRegCtrl, 0);
  check_eq<int>(static_cast<int>(m.pending().size()), 2, "a tile whose last beat came at the disabling edge is sent");
  check_eq<uint32_t>(m.counter(kRegDrop0 + 4 * kDropDisabled), 1, "and is not dropped");
  check_eq<uint32_t>(m.counter(kRegTilesAccepted), 2, "tiles accepted");
}

void test_sequence_and_apid() {
  Model m;
  m.write(kRegCtrl, 1);
  Tile a = some_tile(1, 5);
  Tile b = some_tile(3, 6);
  for (int i = 0; i < 3; ++i) {
    feed(m, tile_beats(a));
    feed(m, tile_beats(b));
  }
  m.write(kRegApid0 + 4, 0x123);
  ExpectedPacket p = m.start_packet();
  check_eq<uint32_t>(p.words[0], (0x0923u << 16) | 0xC000u, "APID as written before the first word");
  m.write(kRegApid0 + 4, 0x7FF);
  p = m.start_packet();
  check_eq<uint32_t>(p.words[0] >> 16, 0x0FE3u, "channel 3 keeps its reset APID");
  p = m.start_packet();
  check_eq<uint32_t>(p.words[0], (0x0FFFu << 16) | 0xC001u, "APID change between packets, sequence 1");
  check_eq<uint32_t>(m.read(kRegSeqCount0 + 4).value, 2u, "SEQ_COUNT1");
  // the count wraps after 16,384 packets of one channel
  for (int i = 0; i < 3; ++i) m.start_packet();
  for (int i = 0; i < 16382; ++i) {
    feed(m, tile_beats(a));
    m.start_packet();
  }
  check_eq<uint32_t>(m.read(kRegSeqCount0 + 4).value, 1u, "sequence count wraps");
}

void test_ring_faults() {
  Model m;
  m.write(kRegCtrl, 1);
  Tile a = some_tile(0, 9);
  Tile b = some_tile(0, 10);
  feed(m, tile_beats(a));
  // a dropped tile takes no ring words
  const std::vector<Beat> beats_b = tile_beats(b);
  feed(m, std::vector<Beat>(beats_b.begin(), beats_b.begin() + 30));
  m.write(kRegCtrl, 0);
  m.write(kRegCtrl, 1);
  feed(m, tile_beats(b));
  const int na = static_cast<int>(m.pending()[0].code.words.size());
  check_eq(m.pending()[1].ring_start, na, "second tile follows the first in the ring");
  size_t index = 0;
  int word = 0;
  check(m.ring_owner(na + 2, index, word) && index == 1 && word == 2, "ring owner of a word");
  m.ring_flip(0, 1u << 5);
  m.ring_flip(na + 1, (uint64_t{1} << 35) | 1u);
  ExpectedPacket pa = m.start_packet();
  ExpectedPacket pb = m.start_packet();
  Model clean;
  clean.write(kRegCtrl, 1);
  feed(clean, tile_beats(a));
  feed(clean, tile_beats(b));
  ExpectedPacket ca = clean.start_packet();
  ExpectedPacket cb = clean.start_packet();
  check(pa.words == ca.words && pa.corrected == 1 && !pa.poisoned, "single error corrected");
  check(pb.poisoned && pb.uncorrectable == 1, "double error poisons");
  check_eq<uint32_t>(pb.words[5], cb.words[5] ^ 1u, "uncorrectable word sent as stored");
  std::vector<uint32_t> sent(pb.words.begin(), pb.words.end() - 1);
  const auto bytes = packet_bytes(sent);
  check_eq<uint32_t>(pb.words.back(), ~static_cast<uint32_t>(crc16(bytes.data(), bytes.size())),
                     "poisoned error control word inverted");
  m.packet_sent(pa);
  m.packet_sent(pb);
  check_eq<uint32_t>(m.counter(kRegRingCorrected), 1, "RING_CORRECTED");
  check_eq<uint32_t>(m.counter(kRegRingUncorrectable), 1, "RING_UNCORRECTABLE");
  check_eq<uint32_t>(m.counter(kRegPoisoned), 1, "POISONED");
  check_eq<uint32_t>(m.read(kRegErrStatus).value, (1u << kErrCorrected) | (1u << kErrUncorrectable) | (1u << kErrPoisoned),
                     "error causes");
  // SECDED columns: every single error is found, every double one is not
  // mistaken for a single one
  bool secded = true;
  for (uint32_t data : {0u, 0xFFFFFFFFu, 0x12345678u}) {
    const uint8_t check_bits = ring_check_bits(data);
    for (int i = 0; i < 39; ++i) {
      const uint64_t e = uint64_t{1} << i;
      secded = secded && ring_syndrome_class(data ^ static_cast<uint32_t>(e), check_bits ^ static_cast<uint8_t>(e >> 32)) == 1;
      for (int j = i + 1; j < 39; ++j) {
        const uint64_t f = e | (uint64_t{1} << j);
        secded = secded && ring_syndrome_class(data ^ static_cast<uint32_t>(f), check_bits ^ static_cast<uint8_t>(f >> 32)) == 2;
      }
    }
  }
  check(secded, "ring SECDED corrects single and detects double errors");
  check_eq<int>(ring_check_bits(1), 0x07, "data bit 0 takes column 0x07");
  check_eq<int>(ring_check_bits(1u << 31), 0x62, "data bit 31 takes the 32nd weight-3 value");
}

void test_parity_and_holdoff() {
  Model m;
  m.write(kRegCtrl, 1);
  std::mt19937_64 rng(4);
  Tile t = gradient_tile(100, 3, 1);
  t.desc = make_desc(0, 1, 1, 1, 1);
  feed(m, tile_beats(t));
  std::array<uint16_t, 16> stored{};
  const Deltas d = tile_deltas(t);
  for (int i = 0; i < 16; ++i) stored[i] = d[3 * 16 + i];
  stored[4] ^= 1u << 11;
  m.block_parity_error(0, 3, stored);
  ExpectedPacket p = m.start_packet();
  check(p.poisoned && p.parity == 1, "parity error poisons");
  Code code = encode_tile_with_parity_error(t, 3, stored.data());
  check_eq(code.block_option[3], static_cast<int>(kNoComp), "block with a parity error is not compressed");
  check(code.bits <= 3148, "and keeps the code within its limit");
  m.packet_sent(p);
  check_eq<uint32_t>(m.counter(kRegParityErrors), 1, "PARITY_ERRORS");

  m.write(kRegHoldoffLimit, 5);
  for (int i = 0; i < 4; ++i) m.holdoff_edge(true, false, false);
  m.holdoff_edge(true, false, true);
  check_eq<uint32_t>(m.counter(kRegHoldoffs), 0, "hold-off below its limit, frozen under W_SAFE");
  for (int i = 0; i < 20; ++i) m.holdoff_edge(true, false, false);
  check_eq<uint32_t>(m.counter(kRegHoldoffs), 1, "one hold-off raises one event");
  m.holdoff_edge(true, true, false);
  for (int i = 0; i < 5; ++i) m.holdoff_edge(true, false, false);
  check_eq<uint32_t>(m.counter(kRegHoldoffs), 2, "the count restarts after a word");
}

// Content classes: every option, ties and runs at both ends

void test_content() {
  int options[kOptions] = {};
  int ties = 0, runs_inner = 0, runs_end = 0;
  bool run_lengths_inner[17] = {}, run_lengths_end[17] = {};
  for (const auto& c : content_classes(1))
    for (const Tile& t : c.tiles) {
      check(tile_deltas(tile_from_deltas(t.at(0, 0), tile_deltas(t))) == tile_deltas(t), "round trip of " + c.name);
      const Code code = encode_tile(t);
      check(code.bits >= 33 && code.bits <= 3148, "code length in range");
      for (const BlockCode& p : code.pieces) {
        if (p.option == kZeroRun) {
          if (p.block + p.run == kBlocks) {
            ++runs_end;
            run_lengths_end[p.run] = true;
          } else {
            ++runs_inner;
            run_lengths_inner[p.run] = true;
          }
          continue;
        }
        ++options[p.option];
        for (int o = p.option + 1; o < kOptions; ++o)
          if (p.costs[o] == p.costs[p.option]) {
            ++ties;
            break;
          }
      }
    }
  for (int o = 0; o < kOptions; ++o) check(options[o] > 0, "content reaches " + option_name(o));
  check(ties > 0 && runs_inner > 0 && runs_end > 0, "content reaches ties and runs");
  for (int n = 1; n <= 15; ++n) check(run_lengths_inner[n] && run_lengths_end[n], "runs of length " + std::to_string(n));
  check(run_lengths_end[16], "a run of the whole tile");
}

// Boundary cells against the specification's table of first cells

void test_wrapper_cells() {
  mlg::WrapperModel model(wbr_cells());
  check_eq(model.wbr_length(), kWbrCells, "boundary cells");
  const std::pair<const char*, int> first[] = {
      {"til_tdata", 0},    {"til_tuser", 32},    {"til_tlast", 33},   {"til_tvalid", 34},  {"pkt_tready", 35},
      {"apb_paddr", 36},   {"apb_psel", 48},     {"apb_penable", 49}, {"apb_pwrite", 50},  {"apb_pwdata", 51},
      {"apb_pstrb", 83},   {"apb_pprot", 87},    {"til_tready", 90},  {"pkt_tdata", 91},   {"pkt_tuser", 123},
      {"pkt_tlast", 124},  {"pkt_tvalid", 125},  {"apb_prdata", 126}, {"apb_pready", 158}, {"apb_pslverr", 159},
      {"irq_error", 160},  {"irq_event", 161},
  };
  for (const auto& [port, cell] : first) check_eq(model.cell_index(port, 0), cell, std::string("first cell of ") + port);
}

// Worked example for the design description

void worked_example() {
  // mostly flat, a gentle gradient in the lower rows and one spike
  Tile t = flat_tile(812);
  for (int r = 10; r < 16; ++r)
    for (int k = 0; k < 16; ++k) t.at(r, k) = static_cast<uint16_t>(812 + 2 * (r - 9) + k / 4);
  t.at(6, 9) = 830;
  t.desc = make_desc(1, 0x2A7, 12, 33, 9);
  const Deltas d = tile_deltas(t);
  const Code code = encode_tile(t);

  auto row = [](const char* label, auto value) {
    std::printf("   * - %s\n", label);
    for (int k = 0; k < 16; ++k) std::printf("     - %d\n", static_cast<int>(value(k)));
  };
  std::printf("Worked example\n--------------\n\n");
  std::printf(
      "The tile below is flat at 812 in rows 0 to 9, except for one spike of 1,400 at row 6, column 9. "
      "Rows 10 to 15 rise by 2 per row, and by 1 every four columns. "
      "Every figure in this section was produced by the reference model of the verification environment.\n\n");
  std::printf("Rows 0 to 5 and 8 and 9 are flat, so all their δ are 0. Row 6 and 7 carry the spike:\n\n");
  for (int r : {6, 7, 10}) {
    std::printf(".. list-table:: Row %d\n   :header-rows: 1\n   :stub-columns: 1\n\n", r);
    std::printf("   * - k\n");
    for (int k = 0; k < 16; ++k) std::printf("     - %d\n", k);
    row("x", [&](int k) { return t.at(r, k); });
    row("p", [&](int k) { return predict(t, r, k); });
    row("δ", [&](int k) { return d[r * 16 + k]; });
    std::printf("\n");
  }
  std::printf(".. list-table:: Block costs in bits and the option taken\n   :header-rows: 1\n\n");
  std::printf("   * - Block\n     - SE\n     - FS\n     - k = 1\n     - k = 2\n     - k = 3\n     - NC\n"
              "     - Option\n     - Bits\n");
  for (const BlockCode& p : code.pieces) {
    if (p.option == kZeroRun) {
      std::printf("   * - %d to %d\n     - \n     - \n     - \n     - \n     - \n     - \n     - run of %d\n"
                  "     - %d\n",
                  p.block, p.block + p.run - 1, p.run, p.bits);
      continue;
    }
    std::printf("   * - %d\n", p.block);
    for (int o : {static_cast<int>(kSecondExt), static_cast<int>(kFs), static_cast<int>(kSplit), kSplit + 1, kSplit + 2,
                  static_cast<int>(kNoComp)}) {
      if (p.costs[o] < 0)
        std::printf("     - (out)\n");
      else
        std::printf("     - %d\n", p.costs[o]);
    }
    std::printf("     - %s\n     - %d\n", option_name(p.option).c_str(), p.bits);
  }
  std::printf("\nThe code is %d bits long, so it fills %zu code words:\n\n", code.bits, code.words.size());
  std::printf("::\n\n");
  for (size_t i = 0; i < code.words.size(); ++i) {
    std::printf("   word %zu  ", i + 1);
    for (int b = 31; b >= 0; --b) {
      std::printf("%d", (code.words[i] >> b) & 1);
      if (b % 8 == 0 && b) std::printf(" ");
    }
    std::printf("  0x%08X\n", code.words[i]);
  }
  Model m;
  m.write(kRegCtrl, 1);
  for (const Beat& b : tile_beats(t)) m.beat(0, b);
  const ExpectedPacket p = m.start_packet();
  std::printf("\nThe packet of channel 1 with its reset APID (0x7E1) and sequence count 0 is:\n\n::\n\n");
  for (uint32_t w : p.words) std::printf("   0x%08X\n", w);
  std::printf("\n");
  for (const BlockCode& piece : code.pieces)
    std::printf("piece block %d option %s first bit %d bits %d\n", piece.block, option_name(piece.option).c_str(),
                piece.first_bit, piece.bits);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1 && std::strcmp(argv[1], "--worked-example") == 0) {
    worked_example();
    return 0;
  }
  test_crc();
  test_mapping();
  test_prediction();
  test_costs_match_codes();
  test_option_choice();
  test_flat_tile();
  test_largest_tile();
  test_run_placement();
  test_packet_header();
  test_ingest();
  test_sequence_and_apid();
  test_ring_faults();
  test_parity_and_holdoff();
  test_content();
  test_wrapper_cells();
  if (failures) {
    std::printf("FAIL cmp_model_selftest: %d checks failed\n", failures);
    return 1;
  }
  std::printf("PASS cmp_model_selftest\n");
  return 0;
}
