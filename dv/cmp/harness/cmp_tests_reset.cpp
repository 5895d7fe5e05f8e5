// Register reset values, the first APB access, and resets under traffic
#include <cstdio>

#include "cmp_tests.h"

namespace cmpdv {

using cmp::Tile;

CMP_TEST(reset_values, 20000) {
  bench.reset();
  bench.check_registers();
  bench.require((bench.peek(cmp::kRegStatus) & 2) != 0, "STATUS.IDLE after reset");
  // RW fields take exactly their bits, W1C and RC ignore other writes
  bench.write(cmp::kRegChannelMask, 0xFFFFFFF5);
  for (int c = 0; c < cmp::kChannels; ++c) bench.write(cmp::kRegApid0 + 4 * c, 0xFFFFF000u | (0x111u * (c + 1)));
  bench.write(cmp::kRegHoldoffLimit, 0xFFFFFFFF);
  bench.write(cmp::kRegErrEnable, 0xFFFFFFFF);
  bench.write(cmp::kRegEvtEnable, 0xFFFFFFFF);
  bench.write(cmp::kRegErrStatus, 0xFFFFFFFF);
  bench.write(cmp::kRegTilesAccepted, 0x1234);
  bench.write(cmp::kRegSeqCount0, 0x55);
  bench.write(cmp::kRegId, 0);
  bench.write(0x0FC, 0xFFFFFFFF);
  // unaligned addresses ignore writes
  bench.write(cmp::kRegCtrl + 1, 1);
  bench.write(cmp::kRegChannelMask + 2, 0);
  bench.write(cmp::kRegHoldoffLimit + 3, 0);
  bench.check_registers();
  // a second reset brings every value back
  bench.reset();
  bench.check_registers();
}

// An access that starts in the core's first cycle out of reset, and ones
// that start earlier, complete at edge 4 after rst_n rises
CMP_TEST(apb_first_cycle, 40000) {
  bench.set_apb_strict(true);
  for (int start = 0; start <= 4; ++start) {
    bench.assert_reset();
    bench.run(5);
    bench.release_reset();
    bench.run(static_cast<uint64_t>(start));
    const uint32_t id = bench.peek(cmp::kRegId);
    const uint64_t edge = bench.apb_done_edge() - bench.reset_release_edge();
    const uint64_t expect = std::max<uint64_t>(kFirstAccessEdge, static_cast<uint64_t>(start) + 2);
    if (id != cmp::kIdValue || edge != expect)
      bench.fail("read of ID starting " + std::to_string(start) + " cycles after rst_n rose gave " +
                 std::to_string(id) + " at edge " + std::to_string(edge) + ", expected edge " + std::to_string(expect));
  }
  // a write in the first cycle takes effect
  bench.assert_reset();
  bench.run(5);
  bench.release_reset();
  bench.run(2);
  bench.write(cmp::kRegCtrl, 1);
  bench.require(bench.apb_done_edge() - bench.reset_release_edge() == kFirstAccessEdge, "first-cycle write edge");
  bench.set_apb_strict(false);
  bench.send(with_desc(cmp::flat_tile(3), 0, 0));
  bench.finish();
}

// Resets at random points of mixed traffic, each followed by tiles that
// must come out whole
CMP_TEST(reset_midtraffic, 1500000) {
  int serial = 0;
  for (int round = 0; round < 12; ++round) {
    start(bench);
    bench.set_sink(random_sink(bench, 0.6));
    for (int i = 0; i < 12; ++i, ++serial)
      bench.send(with_desc(cmp::noise_tile(bench.rng(), 1 + static_cast<int>(bench.rng()() % 12)), serial % 4, serial), 0.1);
    bench.run(100 + bench.rng()() % 1500);
    bench.assert_reset();
    bench.run(1 + bench.rng()() % 20);
    bench.release_reset();
    bench.run(kResetGrace);
    bench.write(cmp::kRegCtrl, 1);
    bench.set_sink(nullptr);
    std::vector<Tile> tiles;
    for (int i = 0; i < 3; ++i, ++serial) tiles.push_back(with_desc(cmp::noise_tile(bench.rng(), 5), serial % 4, serial));
    send_all(bench, tiles);
    bench.check_registers();
  }
}

// A reset with a packet on the wire at its first, second, middle, last but
// one and last word: the next packet is whole and the receiver drops only
// the cut one (C1)
CMP_TEST(reset_packet_positions, 600000) {
  int serial = 0;
  for (int position : {0, 1, 50, 97, 98, 102, 103}) {
    start(bench);
    const Tile big = with_desc(cmp::random_tile(bench.rng()), 0, serial++);
    const int words = static_cast<int>(cmp::encode_tile(big).words.size()) + 5;
    if (position >= words) continue;
    bench.set_sink([](uint64_t) { return false; });
    bench.send(big);
    bench.wait_until([&] { return bench.output_presented(); }, 3000, "the packet");
    // let position words through, then hold the next one
    Bench* b = &bench;
    bench.set_sink([b, position](uint64_t) { return b->open_words() < position; });
    bench.wait_until([&] { return bench.open_words() == position; }, 3000, "the cut position");
    bench.run(3);
    const uint64_t cut_before = bench.packets_cut();
    const bool open = bench.packet_open();
    bench.assert_reset();
    bench.run(4);
    bench.release_reset();
    bench.run(kResetGrace);
    bench.set_sink(nullptr);
    bench.write(cmp::kRegCtrl, 1);
    const size_t first = bench.received().size();
    const Tile next = with_desc(cmp::noise_tile(bench.rng(), 6), 1, serial++);
    send_all(bench, {next});
    bench.require(bench.received().size() == first + 1, "the packet after the reset");
    bench.require(bench.packets_cut() == cut_before + (open ? 1 : 0),
                  "the receiver dropped " + std::to_string(bench.packets_cut() - cut_before) +
                      " packets after a cut at word " + std::to_string(position));
    bench.check_registers();
  }
}

}  // namespace cmpdv
