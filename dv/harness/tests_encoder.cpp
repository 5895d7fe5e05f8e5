// Encoder weights, weight commands and weight memory upsets at the top level
#include <cstdio>
#include <string>

#include "tests.h"

namespace harness {

namespace {

constexpr uint32_t kKernel = 0x00;
constexpr uint32_t kThresh = 0x20;
constexpr uint32_t kSeed = 0x60;
constexpr uint32_t kRow = 0x64;
constexpr uint32_t kData = 0x68;
constexpr uint32_t kCommand = 0x7C;
constexpr uint32_t kWeightStatus = 0x80;
constexpr uint32_t kWeightEcc = 0x84;
constexpr uint32_t kWrite = 1, kRead = 2, kFill = 4;
constexpr int kWeightBusyBit = 8;

bool weight_busy(Bench& bench, int ch) { return (bench.apb_peek(ch_reg(ch, 0x04)) >> kWeightBusyBit) & 1; }

bool same_row(const mlg::Conv2Row& a, const mlg::Conv2Row& b) {
  return a.w[0] == b.w[0] && a.w[1] == b.w[1] && (a.w[2] & 0xFFFF) == (b.w[2] & 0xFFFF) && a.t2 == b.t2;
}

std::string row_text(const mlg::Conv2Row& r) {
  char buf[96];
  std::snprintf(buf, sizeof buf, "%04llx:%016llx:%016llx T2 %d", static_cast<unsigned long long>(r.w[2] & 0xFFFF),
                static_cast<unsigned long long>(r.w[1]), static_cast<unsigned long long>(r.w[0]), r.t2);
  return buf;
}

void stage_row(Bench& bench, int ch, int row, const mlg::Conv2Row& r) {
  bench.write_ok(enc_reg(ch, kRow), static_cast<uint32_t>(row));
  const uint32_t words[5] = {static_cast<uint32_t>(r.w[0]), static_cast<uint32_t>(r.w[0] >> 32),
                             static_cast<uint32_t>(r.w[1]), static_cast<uint32_t>(r.w[1] >> 32),
                             static_cast<uint32_t>(r.w[2] & 0xFFFF) | (static_cast<uint32_t>(r.t2 & 0xFF) << 16)};
  for (int i = 0; i < 5; ++i) bench.write_ok(enc_reg(ch, kData + 4 * i), words[i]);
}

void write_row(Bench& bench, int ch, int row, const mlg::Conv2Row& r) {
  stage_row(bench, ch, row, r);
  weight_command(bench, ch, kWrite);
}

// READ a row; the model checks WEIGHT_DATA and WEIGHT_STATUS as they are read
mlg::Conv2Row read_row(Bench& bench, int ch, int row, bool* read_error = nullptr) {
  bench.write_ok(enc_reg(ch, kRow), static_cast<uint32_t>(row));
  weight_command(bench, ch, kRead);
  uint32_t words[5];
  for (int i = 0; i < 5; ++i) words[i] = bench.apb_read(enc_reg(ch, kData + 4 * i));
  const uint32_t status = bench.apb_read(enc_reg(ch, kWeightStatus));
  if (read_error) *read_error = (status >> 1) & 1;
  mlg::Conv2Row r;
  r.w[0] = words[0] | (static_cast<uint64_t>(words[1]) << 32);
  r.w[1] = words[2] | (static_cast<uint64_t>(words[3]) << 32);
  r.w[2] = words[4] & 0xFFFF;
  r.t2 = static_cast<int>((words[4] >> 16) & 0xFF);
  return r;
}

void expect_row(Bench& bench, int ch, int row, const mlg::Conv2Row& want, const std::string& what) {
  const mlg::Conv2Row seen = read_row(bench, ch, row);
  bench.require(same_row(seen, want), what + ": READ of row " + std::to_string(row) + " gave " + row_text(seen) +
                                          ", expected " + row_text(want));
}

void set_conv1(Bench& bench, int ch, const uint16_t* kernels, const int32_t* thresholds) {
  for (int i = 0; i < 8; ++i) {
    const uint32_t pair = (kernels[2 * i] & 0x1FFu) | (static_cast<uint32_t>(kernels[2 * i + 1] & 0x1FF) << 16);
    bench.write_ok(enc_reg(ch, kKernel + 4 * i), pair);
  }
  for (int f = 0; f < 16; ++f) bench.write_ok(enc_reg(ch, kThresh + 4 * f), static_cast<uint32_t>(thresholds[f]));
}

void fill(Bench& bench, int ch, uint32_t seed) {
  bench.write_ok(enc_reg(ch, kSeed), seed);
  weight_command(bench, ch, kFill);
}

mlg::Conv2Row random_row(std::mt19937_64& rng) {
  mlg::Conv2Row r;
  r.w[0] = rng();
  r.w[1] = rng();
  r.w[2] = rng() & 0xFFFF;
  r.t2 = 60 + static_cast<int>(rng() % 25);
  return r;
}

// Tiles of one image, each from its own function of the pixel inside the tile
Image tiled_image(int tiles_wide, int tiles_high, const std::function<uint16_t(int tile, int x, int y)>& pixel) {
  Image img;
  img.w = 16 * tiles_wide;
  img.h = 16 * tiles_high;
  img.pix.resize(static_cast<size_t>(img.w) * img.h);
  for (int y = 0; y < img.h; ++y)
    for (int x = 0; x < img.w; ++x)
      img.pix[static_cast<size_t>(y) * img.w + x] = pixel((y / 16) * tiles_wide + x / 16, x % 16, y % 16);
  return img;
}

// The walk finds every weight upset within its bound
void wait_weights_settled(Bench& bench, int ch) {
  const uint64_t at = bench.model().weight_settle_edge(ch);
  if (bench.cycle() < at) bench.run(at - bench.cycle() + 1);
}

}  // namespace

// ---------------------------------------------------------------------------
// Reset weights, the fill, uploaded rows and hand-made kernels

HARNESS_TEST(encoder_weights, 3000000) {
  start(bench);
  auto& rng = bench.rng();
  const int last = kChannels - 1;

  // reset weights: kernels and thresholds read back, every stored row is the fill
  bench.check_registers();
  bench.check_weight_sram();
  for (int ch : {0, last}) {
    const mlg::EncoderWeights reset = mlg::reset_weights(0x3B1D0000u + static_cast<uint32_t>(ch));
    for (int i = 0; i < 8; ++i) {
      const uint32_t pair = bench.apb_read(enc_reg(ch, kKernel + 4 * i));
      bench.require(pair == (reset.kernel[2 * i] | (static_cast<uint32_t>(reset.kernel[2 * i + 1]) << 16)),
                    "reset kernel pair " + std::to_string(i));
    }
    for (int row : {0, 1, 31, 63}) expect_row(bench, ch, row, reset.rows[row], "reset fill");
  }
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const Image scene = scene_image(rng, 64, 64);
  send(bench, 0, scene);
  finish(bench);

  // FILL from several seeds
  const uint32_t seeds[] = {0, 0xFFFFFFFFu, static_cast<uint32_t>(rng()), 0x3B1D0000u};
  for (uint32_t seed : seeds) {
    disable_channel(bench, 0);
    fill(bench, 0, seed);
    for (int row : {0, 17, 63})
      expect_row(bench, 0, row, mlg::fill_row(seed, row), "fill of seed " + std::to_string(seed));
    bench.check_weight_sram();
    bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
    send(bench, 0, scene);
    send(bench, 0, scene_image(rng, 64, 64));
    finish(bench);
  }

  // uploaded rows, read back, used for tiles
  disable_channel(bench, 0);
  std::vector<mlg::Conv2Row> rows;
  for (int g = 0; g < mlg::kConv2Filters; ++g) {
    rows.push_back(random_row(rng));
    write_row(bench, 0, g, rows.back());
  }
  for (int g : {0, 5, 62, 63}) expect_row(bench, 0, g, rows[g], "uploaded row");
  bench.check_weight_sram();
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, scene);
  send(bench, 0, random_image(rng, 64, 64));
  finish(bench);
  readback_touched(bench, 0);

  // A vertical edge and a kernel that sees only it. Filter 3 (+1 on the right
  // column) has a = 36 x2 - 18 x0 - 18 x1 over a window's three block sums,
  // so dark to bright at block column 5 gives 144v at c = 3, 72v at c = 4.
  // Every other filter has a threshold above any response. Rows 0 to 31
  // match the map with only Q_3[i][1] set, rows 32 to 63 the map with Q_3[i][1]
  // and Q_3[i][2] set, both with T2 = 144.
  disable_channel(bench, 0);
  clear_partition(bench, 0);
  const int v = 1000;
  uint16_t kernels[16];
  int32_t thresholds[16];
  for (int f = 0; f < 16; ++f) {
    kernels[f] = 0x124;
    thresholds[f] = 0xFFFFF;
  }
  thresholds[3] = 72 * v + 1;
  set_conv1(bench, 0, kernels, thresholds);
  mlg::Conv2Row middle, both;
  for (int i = 0; i < 3; ++i) {
    const int centre = 48 * i + 16 + 3;
    middle.w[centre / 64] |= 1ull << (centre % 64);
    both.w[centre / 64] |= 1ull << (centre % 64);
    const int right = 48 * i + 32 + 3;
    both.w[right / 64] |= 1ull << (right % 64);
  }
  middle.t2 = both.t2 = 144;
  for (int g = 0; g < 64; ++g) write_row(bench, 0, g, g < 32 ? middle : both);

  // tile kinds: 0 edge at x = 10, 1 edge at x = 8, 2 bright to dark at x = 10,
  // 3 flat, 4 horizontal edge, 5 edge at x = 10 on a raised floor
  const int kinds[8] = {0, 1, 2, 3, 4, 5, 1, 0};
  const Image edges = tiled_image(4, 2, [&](int tile, int x, int y) -> uint16_t {
    switch (kinds[tile]) {
      case 0: return x >= 10 ? v : 0;
      case 1: return x >= 8 ? v : 0;
      case 2: return x >= 10 ? 0 : v;
      case 3: return 1500;
      case 4: return y >= 8 ? v : 0;
      default: return static_cast<uint16_t>(x >= 10 ? 2 * v : v);
    }
  });
  s.width = 4;
  s.height = 2;
  s.learn = true;
  setup_channel(bench, 0, s);
  send(bench, 0, edges);
  finish(bench);
  // at T1 = 72v the window at c = 4 fires too
  disable_channel(bench, 0);
  thresholds[3] = 72 * v;
  set_conv1(bench, 0, kernels, thresholds);
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, edges);
  finish(bench);
  readback_touched(bench, 0);
  finish(bench);

  // the model's signatures are the ones worked out by hand
  const uint64_t low = 0x00000000FFFFFFFFull, high = 0xFFFFFFFF00000000ull;
  const uint64_t above[6] = {low, low, 0, 0, 0, low};
  const uint64_t equal[6] = {high, low, 0, 0, 0, high};
  const auto& trace = bench.model().trace(0);
  bench.require(trace.size() >= 16, "stimulus: edge frames missing");
  for (int t = 0; t < 8; ++t) {
    const uint64_t a = trace[trace.size() - 16 + t].features.sig;
    const uint64_t b = trace[trace.size() - 8 + t].features.sig;
    bench.require(a == above[kinds[t]] && b == equal[kinds[t]],
                  "edge tile " + std::to_string(t) + " signatures " + std::to_string(a) + ", " + std::to_string(b));
  }
}

// A tile plus a constant keeps its signature, whatever the weights
HARNESS_TEST(encoder_offset, 2000000) {
  start(bench);
  auto& rng = bench.rng();
  uint16_t kernels[16];
  int32_t thresholds[16];
  for (int round = 0; round < 3; ++round) {
    for (int f = 0; f < 16; ++f) {
      kernels[f] = static_cast<uint16_t>(rng() & 0x1FF);
      thresholds[f] = round == 0 ? 0 : static_cast<int32_t>(rng() % 60001) - 30000;
    }
    if (round > 0) {
      set_conv1(bench, 0, kernels, thresholds);
      fill(bench, 0, static_cast<uint32_t>(rng()));
    }

    // patterns up to 1,000 on a floor that puts the tile sum at the start of
    // a brightness step, so that the offset keeps the brightness code
    const int offset = 40;
    std::vector<std::vector<int>> pattern(16, std::vector<int>(256));
    std::vector<int> floor(16);
    for (int t = 0; t < 16; ++t) {
      int sum = 0;
      for (int& p : pattern[t]) {
        p = static_cast<int>(rng() % 1000);
        if (t % 2) p = (p / 250) * 250;
        sum += p;
      }
      const int step = 4 + static_cast<int>(rng() % 7);
      floor[t] = (65536 * step - sum + 255) / 256;
    }
    auto image = [&](int add) {
      return tiled_image(4, 4, [&](int tile, int x, int y) {
        return static_cast<uint16_t>(pattern[tile][16 * y + x] + floor[tile] + add);
      });
    };
    ChannelSetup s;
    s.learn = true;
    if (round > 0) clear_partition(bench, 0);
    setup_channel(bench, 0, s);
    send(bench, 0, image(0));
    bench.drain();
    s.learn = false;
    bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
    send(bench, 0, image(offset));
    finish(bench);

    // every tile of the raised frame is known: same signature and brightness
    const auto& trace = bench.model().trace(0);
    const size_t n = trace.size();
    for (int t = 0; t < 16; ++t) {
      const mlg::TileTrace& a = trace[n - 32 + t];
      const mlg::TileTrace& b = trace[n - 16 + t];
      bench.require(a.features.sig == b.features.sig && a.features.bright == b.features.bright,
                    "model: tile " + std::to_string(t) + " changed with the offset");
    }
    const mlg::Summary& raised = bench.model().summaries(0).back();
    bench.require(raised.rec.hist[0] == 16, "raised frame: " + std::to_string(raised.rec.hist[0]) + " tiles known");
    disable_channel(bench, 0);
  }
}

// ---------------------------------------------------------------------------
// Commands, their refusals and WEIGHT_BUSY

HARNESS_TEST(weight_commands, 2000000) {
  // a WEIGHT_ROW write in the first cycle out of reset is refused while the fill runs
  bench.set_apb_strict(true);
  bench.assert_reset();
  bench.run(6);
  bench.release_reset();
  bench.write_refused(enc_reg(0, kRow), 5);
  const uint64_t out_of_reset = bench.reset_release_edge() + 2;
  bench.require(weight_busy(bench, 0), "WEIGHT_BUSY low while the reset fill runs");
  while (weight_busy(bench, 0)) {
    bench.require(bench.cycle() <= out_of_reset + mlg::kWeightFillCycles + 2,
                  "reset fill still busy " + std::to_string(bench.cycle() - out_of_reset) + " cycles out of reset");
  }
  bench.note("reset fill done by edge " + std::to_string(bench.cycle() - out_of_reset) + " out of reset");
  bench.write_ok(enc_reg(0, kRow), 5);
  weight_command(bench, 0, kRead);
  for (int i = 0; i < 5; ++i) bench.apb_read(enc_reg(0, kData + 4 * i));
  expect_row(bench, 0, 5, mlg::fill_row(0x3B1D0000u, 5), "row 5 after reset");
  bench.set_apb_strict(false);
  bench.wait_init_done();

  // WRITE and READ, and the time each keeps WEIGHT_BUSY
  auto& rng = bench.rng();
  auto timed = [&](uint32_t command, uint64_t bound) {
    bench.write_ok(enc_reg(0, kCommand), command);
    const uint64_t start_edge = bench.apb_done_edge();
    while (weight_busy(bench, 0))
      bench.require(bench.cycle() <= start_edge + bound + 2,
                    "command " + std::to_string(command) + " still busy after " +
                        std::to_string(bench.cycle() - start_edge) + " cycles");
    bench.apb_read(ch_reg(0, 0x04));
  };
  const mlg::Conv2Row seven = random_row(rng);
  stage_row(bench, 0, 7, seven);
  timed(kWrite, mlg::kWeightCmdCycles);
  timed(kRead, mlg::kWeightCmdCycles);
  for (int i = 0; i < 5; ++i) bench.apb_read(enc_reg(0, kData + 4 * i));
  expect_row(bench, 0, 7, seven, "written row");
  expect_row(bench, 0, 8, mlg::fill_row(0x3B1D0000u, 8), "neighbour row");
  bench.write_ok(enc_reg(0, kSeed), 0x600DF00D);
  timed(kFill, mlg::kWeightFillCycles);
  expect_row(bench, 0, 7, mlg::fill_row(0x600DF00D, 7), "filled row");
  bench.check_weight_sram();

  // more than one command bit is refused and starts nothing; none does nothing
  for (uint32_t bad : {3u, 5u, 6u, 7u}) {
    bench.write_refused(enc_reg(0, kCommand), bad);
    bench.require(!weight_busy(bench, 0), "a refused command made the channel weight busy");
  }
  bench.write_ok(enc_reg(0, kCommand), 0);
  bench.require(!weight_busy(bench, 0), "a command write of zero made the channel weight busy");
  bench.check_registers();

  // while weight busy: the block and ENABLE are refused, other locked fields not
  bench.write_ok(enc_reg(0, kCommand), kFill);
  bench.write_refused(enc_reg(0, kSeed), 0x1234);
  bench.write_refused(enc_reg(0, kCommand), kRead);
  bench.write_refused(ch_reg(0, 0x00), 1);
  bench.write_ok(ch_reg(0, 0x08), 0x00040004);
  bench.wait_until([&] { return !weight_busy(bench, 0); }, 1000, "the fill to end");

  // while enabled every write of the block is refused
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const uint32_t refused[][2] = {{kKernel, 0x01FF01FF}, {kKernel + 28, 0}, {kThresh, 5}, {kThresh + 60, 0x1FFFFF},
                                 {kSeed, 1},          {kRow, 3},          {kData, 7}, {kData + 16, 0xFFFFFF},
                                 {kCommand, kWrite},  {kCommand, kRead},  {kCommand, kFill}, {kCommand, 0}};
  for (const auto& r : refused) bench.write_refused(enc_reg(0, r[0]), r[1]);
  if (kChannels > 1) bench.write_ok(enc_reg(1, kRow), 3);
  send(bench, 0, scene_image(rng, 64, 64));
  finish(bench);

  // while busy with a clear
  disable_channel(bench, 0);
  bench.write_ok(ch_reg(0, 0x00), 0x10);
  bench.write_refused(enc_reg(0, kRow), 9);
  bench.write_refused(enc_reg(0, kCommand), kFill);
  bench.wait_until([&] { return ((bench.apb_peek(ch_reg(0, 0x04)) >> 5) & 1) == 0; }, 200000, "clear to finish");
  bench.model().channel_idle(0);
  bench.write_ok(enc_reg(0, kRow), 9);
  bench.check_registers();

  // a WRITE of a row whose corrected copy is queued for write-back keeps the new row
  const int row = 21;
  const mlg::Conv2Row fresh = random_row(rng);
  stage_row(bench, 0, row, fresh);
  const int bit = static_cast<int>(rng() % 161);
  bench.weight_sram().flip(0, row, bit);
  bench.model().weight_flip(0, row, bit);
  bench.wait_until([&] { return (bench.apb_peek(enc_reg(0, kWeightEcc)) & 0xFFFF) == 1; },
                   mlg::kWeightWalkCycles + 100, "the walk to find the upset of row 21");
  bench.model().weight_settle(0);
  weight_command(bench, 0, kWrite);
  bench.run(200);
  bench.check_weight_sram();
  expect_row(bench, 0, row, fresh, "row written over a queued write-back");
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, scene_image(rng, 64, 64));
  finish(bench);
}

// ---------------------------------------------------------------------------
// Upsets in the weight SRAM

HARNESS_TEST(weight_upsets, 3000000) {
  start(bench);
  auto& rng = bench.rng();
  bench.write_ok(0x024, 0x3FF);
  ChannelSetup s;
  setup_channel(bench, 0, s);
  const Image scene = scene_image(rng, 64, 64);
  send(bench, 0, scene);
  finish(bench);

  // single-bit upsets in data, T2 and check bits, one row at a time and
  // three rows at once: each counted once and written back
  const int singles[][2] = {{3, 0}, {17, 143}, {40, 150}, {63, 156}};
  for (const auto& u : singles) {
    bench.weight_sram().flip(0, u[0], u[1]);
    bench.model().weight_flip(0, u[0], u[1]);
    wait_weights_settled(bench, 0);
    bench.check_registers();
    bench.check_weight_sram();
  }
  for (int i = 0; i < 3; ++i) {
    const int row = 10 + 11 * i;
    const int bit = static_cast<int>(rng() % 161);
    bench.weight_sram().flip(0, row, bit);
    bench.model().weight_flip(0, row, bit);
  }
  wait_weights_settled(bench, 0);
  bench.check_registers();
  bench.check_weight_sram();
  bench.require((bench.apb_read(enc_reg(0, kWeightEcc)) & 0xFFFF) == 7, "seven corrected rows counted");

  // the tiles use the corrected rows
  bench.weight_sram().flip(0, 30, 77);
  bench.model().weight_flip(0, 30, 77);
  send(bench, 0, scene);
  wait_weights_settled(bench, 0);
  finish(bench);
  bench.require(bench.model().summaries(0).back().rec.hist[9] == 0, "single upset made a tile invalid");

  // a double upset: row marked once, every tile invalid and not inserted
  disable_channel(bench, 0);
  clear_partition(bench, 0);
  bench.weight_sram().flip(0, 50, 5);
  bench.weight_sram().flip(0, 50, 120);
  bench.model().weight_flip(0, 50, 5);
  bench.model().weight_flip(0, 50, 120);
  wait_weights_settled(bench, 0);
  bench.check_registers();
  bench.require(bench.apb_read(enc_reg(0, kWeightStatus)) & 1, "WEIGHT_STATUS.ERROR not set");
  bench.require((bench.apb_read(0x020) >> 9) & 1, "ENCODER cause not set");
  bench.check_irqs();
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, scene);
  send(bench, 0, scene);
  finish(bench);
  {
    const auto& sums = bench.model().summaries(0);
    const mlg::Summary& a = sums[sums.size() - 2];
    const mlg::Summary& b = sums.back();
    bench.require(a.rec.hist[9] == 16 && b.rec.hist[9] == 16, "tiles with a marked row are not all invalid");
    for (int i = 0; i < 9; ++i) bench.require(a.rec.hist[i] == 0, "a valid tile beside a marked row");
  }
  bench.require((bench.apb_read(enc_reg(0, kWeightEcc)) >> 16) == 1, "marked row counted more than once");
  bench.check_sram();

  // READ of the marked row gives its stored bits and READ_ERROR
  disable_channel(bench, 0);
  bool read_error = false;
  mlg::Conv2Row raw = read_row(bench, 0, 50, &read_error);
  bench.require(read_error, "READ of an uncorrectable row without READ_ERROR");
  const mlg::WeightWord stored = bench.weight_sram().read(0, 50);
  bench.require(same_row(raw, stored.data), "READ_ERROR data is not the stored row");

  // WRITE of the row removes the mark, tiles are valid again
  write_row(bench, 0, 50, mlg::fill_row(0x3B1D0000u, 50));
  bench.require((bench.apb_read(enc_reg(0, kWeightStatus)) & 1) == 0, "ERROR after the row was rewritten");
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, scene);
  finish(bench);
  bench.require(bench.model().summaries(0).back().rec.hist[9] == 0, "tiles invalid after the row was rewritten");

  // a double upset removed by FILL, a second marked row counts again
  disable_channel(bench, 0);
  bench.weight_sram().flip(0, 0, 151);
  bench.weight_sram().flip(0, 0, 160);
  bench.model().weight_flip(0, 0, 151);
  bench.model().weight_flip(0, 0, 160);
  wait_weights_settled(bench, 0);
  bench.check_registers();
  fill(bench, 0, 0x3B1D0000u);
  bench.check_registers();
  bench.check_weight_sram();
  bench.require(bench.apb_read(enc_reg(0, kWeightEcc)) >> 16 == 2, "second marked row not counted");
  bench.write_ok(0x020, 0x3FF);
  bench.write_ok(ch_reg(0, 0), ctrl_value(s, true));
  send(bench, 0, scene);
  finish(bench);
  bench.require(bench.model().summaries(0).back().rec.hist[9] == 0, "tiles invalid after FILL");

  // another channel is not touched by channel 0's upsets
  if (kChannels > 1) {
    setup_channel(bench, 2, s);
    bench.weight_sram().flip(0, 9, 1);
    bench.weight_sram().flip(0, 9, 2);
    bench.model().weight_flip(0, 9, 1);
    bench.model().weight_flip(0, 9, 2);
    wait_weights_settled(bench, 0);
    send(bench, 2, scene);
    send(bench, 0, scene);
    finish(bench);
    bench.require(bench.model().summaries(2).back().rec.hist[9] == 0, "channel 2 tiles invalid");
    bench.require(bench.model().summaries(0).back().rec.hist[9] == 16, "channel 0 tiles valid with a marked row");
  }
}

}  // namespace harness
