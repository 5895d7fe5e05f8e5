// Top-level tests of the register port: the slot table, an access held through a core reset, refused clears
#include <algorithm>
#include <cstdio>

#include "tests.h"
#include "wrapper_model.h"

namespace harness {

namespace {

constexpr uint32_t kSlotTable0 = 0x010;
constexpr uint32_t kSlotTable1 = 0x014;
constexpr uint32_t kErrStatus = 0x020;
constexpr uint32_t kErrEnable = 0x024;
constexpr uint32_t kConfigCause = 1u << 6;

std::string str(uint64_t v) { return std::to_string(v); }

std::string hex64(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%016llx", static_cast<unsigned long long>(v));
  return buf;
}

uint64_t with_slot(uint64_t table, int slot, int owner) {
  return (table & ~(0xFull << (4 * slot))) | (static_cast<uint64_t>(owner) << (4 * slot));
}

int owner_at(uint64_t table, int slot) { return static_cast<int>((table >> (4 * slot)) & 0xF); }

// A code that owns nothing in this build: 15, 6 to 14, or an absent channel
int free_code(std::mt19937_64& rng) {
  const int pick = static_cast<int>(rng() % (10 + 4 - kChannels));
  if (pick == 0) return 15;
  if (pick < 10) return 5 + pick;
  return kChannels + pick - 10;
}

// A table from (slot, owner) pairs, every other slot unowned
uint64_t table_of(std::initializer_list<std::pair<int, int>> owned) {
  uint64_t table = ~0ull;
  for (const auto& [slot, owner] : owned) table = with_slot(table, slot, owner);
  return table;
}

// A random legal table: each channel walks round the wheel in steps of three
// to six slots, then the scrubber and the host take free slots three apart
// from their own, and the rest get codes that own nothing
uint64_t random_legal(std::mt19937_64& rng) {
  auto spaced = [](uint64_t table, int slot, int owner) {
    for (int d = 1; d <= 2; ++d) {
      if (owner_at(table, (slot + d) % mlg::kSlots) == owner) return false;
      if (owner_at(table, (slot + mlg::kSlots - d) % mlg::kSlots) == owner) return false;
    }
    return true;
  };
  while (true) {
    uint64_t table = ~0ull;
    bool placed = true;
    for (int c = 0; c < kChannels && placed; ++c) {
      placed = false;
      for (int attempt = 0; attempt < 50 && !placed; ++attempt) {
        const int first = static_cast<int>(rng() % mlg::kSlots);
        std::vector<int> slots = {first};
        int at = first;
        while (true) {
          at += 3 + static_cast<int>(rng() % 4);
          const int back = first + mlg::kSlots - at;
          if (back < 3) break;
          if (back <= 6) {
            slots.push_back(at % mlg::kSlots);
            placed = true;
            break;
          }
          slots.push_back(at % mlg::kSlots);
        }
        if (!placed) continue;
        for (int slot : slots) placed = placed && owner_at(table, slot) == 15;
        if (placed)
          for (int slot : slots) table = with_slot(table, slot, c);
      }
    }
    if (!placed) continue;
    const int extra[] = {mlg::kOwnerScrub, mlg::kOwnerHost};
    for (int owner : extra) {
      const int want = 1 + static_cast<int>(rng() % (owner == mlg::kOwnerHost ? 2 : 3));
      for (int k = 0, tries = 0; k < want && tries < 40; ++tries) {
        const int slot = static_cast<int>(rng() % mlg::kSlots);
        if (owner_at(table, slot) == 15 && spaced(table, slot, owner)) {
          table = with_slot(table, slot, owner);
          ++k;
        }
      }
    }
    for (int slot = 0; slot < mlg::kSlots; ++slot)
      if (owner_at(table, slot) == 15) table = with_slot(table, slot, free_code(rng));
    if (mlg::slot_table_legal(table, kChannels)) return table;
  }
}

class SlotTableChecker {
 public:
  explicit SlotTableChecker(Bench& bench) : bench_(bench) {}

  // Writes both halves, checks PSLVERR (in the model), the CONFIG cause and
  // the readback of both registers, and returns whether the table was taken
  bool write(uint64_t table) {
    const bool legal = mlg::slot_table_legal(table, kChannels);
    const bool quiet = bench_.model().quiet();
    if (quiet) bench_.write_ok(kErrStatus, kConfigCause);
    bench_.write_ok(kSlotTable0, static_cast<uint32_t>(table));
    const bool refused = bench_.apb_write(kSlotTable1, static_cast<uint32_t>(table >> 32));
    if (refused == legal)
      bench_.fail(std::string("slot table ") + hex64(table) + (legal ? " refused" : " accepted"));
    bench_.apb_read(kSlotTable0);
    bench_.apb_read(kSlotTable1);
    if (quiet) {
      const uint32_t status = bench_.apb_read(kErrStatus);
      if (((status & kConfigCause) != 0) == legal)
        bench_.fail("CONFIG cause " + str((status >> 6) & 1) + " after slot table " + hex64(table));
      bench_.check_irqs();
    }
    if (bench_.model().slot_table() != (legal ? table : in_use_))
      bench_.fail("model: table in use " + hex64(bench_.model().slot_table()) + " after writing " + hex64(table));
    if (legal) in_use_ = table;
    ++(legal ? accepted_ : refused_);
    return legal;
  }

  // A directed table whose legality the test states, to keep its cases honest
  bool write(uint64_t table, bool meant_legal) {
    if (mlg::slot_table_legal(table, kChannels) != meant_legal)
      bench_.fail("stimulus: table " + hex64(table) + " is not " + (meant_legal ? "legal" : "illegal"));
    return write(table);
  }

  uint64_t in_use() const { return in_use_; }
  int accepted() const { return accepted_; }
  int refused() const { return refused_; }

 private:
  Bench& bench_;
  uint64_t in_use_ = mlg::kResetSlotTable;
  int accepted_ = 0;
  int refused_ = 0;
};

// Host upload of a number of words, one 32-beat burst at a time; returns
// the words per cycle from the first burst's start to the last response
double upload_rate(Bench& bench, int first_word, int words) {
  const uint64_t start = bench.cycle();
  for (int w = 0; w < words; w += 32) {
    AxiWrite burst;
    burst.id = static_cast<uint32_t>(bench.rng()() & 15);
    burst.addr = static_cast<uint32_t>(first_word + w) * 8;
    burst.len = 31;
    for (int i = 0; i < 32; ++i) burst.data.push_back(bench.rng()());
    burst.strb.assign(32, 0xFF);
    bench.axi_queue_write(burst);
  }
  bench.axi_wait_idle(static_cast<uint64_t>(words) * 64 + 20000);
  return static_cast<double>(words) / static_cast<double>(bench.cycle() - start);
}

int owned_slots(uint64_t table, int owner) {
  int n = 0;
  for (int s = 0; s < mlg::kSlots; ++s) n += owner_at(table, s) == owner;
  return n;
}

}  // namespace

// SLOT_TABLE1 commits a legal table and refuses an illegal one with PSLVERR
// and the CONFIG cause; SLOT_TABLE0 reads as written, SLOT_TABLE1 as the high
// half in use. Directed tables cover every kind of illegal table, random ones
// near the edge of legality follow, then the host's share shows which table
// the arbiters use, and traffic runs on tables other than the reset one.
HARNESS_TEST(slot_table, 1500000) {
  start(bench);
  auto& rng = bench.rng();
  bench.write_ok(kErrEnable, kConfigCause);
  SlotTableChecker checker(bench);

  // the example of the specification, which needs channels 2 and 3
  checker.write(0x3210543310543210ull, kChannels < 3);
  bench.require(bench.apb_read(kSlotTable0) == 0x10543210, "SLOT_TABLE0 after the refused example");

  // each owner missing, then each owner given a slot one, two or three from
  // one of its own
  std::vector<int> owners;
  for (int c = 0; c < kChannels; ++c) owners.push_back(c);
  owners.push_back(mlg::kOwnerScrub);
  owners.push_back(mlg::kOwnerHost);
  const uint64_t reset = mlg::kResetSlotTable;
  for (int owner : owners) {
    uint64_t table = reset;
    for (int s = 0; s < mlg::kSlots; ++s)
      if (owner_at(table, s) == owner) table = with_slot(table, s, 15);
    checker.write(table, false);
    for (int s = 0; s < mlg::kSlots; ++s) {
      if (owner_at(reset, s) == owner) continue;
      for (int d : {1, 2, 3, 14, 13})
        if (owner_at(reset, (s + d) % mlg::kSlots) == owner) checker.write(with_slot(reset, s, owner));
    }
  }

  // channel gaps around six, the host's count, and spacing round the wrap
  // at slot 15; the first tables have a channel 0 of five slots and the
  // other channels in three
  const uint64_t rich = 0x3210530210430210ull;
  checker.write(rich, true);
  checker.write(with_slot(rich, 3, 15), true);                   // channel 0 in 0, 6, 9, 12
  checker.write(with_slot(with_slot(rich, 3, 15), 9, 15), true);  // 0, 6, 12
  checker.write(with_slot(with_slot(rich, 3, 15), 6, 15), false);  // 0, 9, 12
  checker.write(with_slot(with_slot(rich, 6, 15), 9, 15), false);  // 0, 3, 12
  checker.write(with_slot(reset, 6, 15), false);                  // 0, 12
  checker.write(with_slot(reset, 11, 15), true);                  // host in one slot
  if (kChannels == 1) {
    // channel 0 in 0, 5 and 10, the scrubber in 7
    checker.write(table_of({{0, 0}, {5, 0}, {10, 0}, {7, 4}, {1, 5}, {13, 5}}), true);
    checker.write(table_of({{0, 0}, {5, 0}, {10, 0}, {7, 4}, {1, 5}, {4, 5}, {13, 5}}), false);  // host in three
    checker.write(table_of({{0, 0}, {5, 0}, {10, 0}, {7, 4}, {1, 5}, {15, 5}}), false);  // host in 15 and 1
    checker.write(table_of({{0, 0}, {5, 0}, {10, 0}, {7, 4}, {2, 5}, {15, 5}}), true);   // host in 15 and 2
    checker.write(table_of({{0, 0}, {5, 0}, {10, 0}, {15, 4}, {1, 4}, {7, 5}}), false);  // scrubber in 15 and 1
    checker.write(table_of({{0, 0}, {7, 0}, {12, 0}, {3, 4}, {9, 5}}), false);            // channel 0 seven apart
    checker.write(table_of({{0, 0}, {6, 0}, {12, 0}, {3, 4}, {9, 5}}), true);
    checker.write(table_of({{1, 0}, {6, 0}, {11, 0}, {15, 0}, {3, 4}, {8, 5}}), false);  // channel 0 in 15 and 1
  }
  if (kChannels == 4) {
    // channel 0 in 1, 6, 11 and 15, two apart round the wheel
    const uint64_t wrap = table_of({{1, 0}, {6, 0}, {11, 0}, {15, 0}, {2, 1}, {8, 1}, {14, 1}, {3, 2}, {9, 2}, {13, 2},
                                    {0, 3}, {4, 3}, {10, 3}, {5, 4}, {12, 5}});
    checker.write(wrap, false);
    checker.write(with_slot(with_slot(wrap, 1, 15), 0, 0), false);  // 0 and 15, one apart
    checker.write(with_slot(with_slot(wrap, 15, 15), 7, 5), true);   // 1, 6 and 11, host in 7 and 12
  }
  // codes that own nothing in this build may repeat anywhere
  uint64_t spare = 0;
  for (int s = 0; s < mlg::kSlots; ++s) spare = with_slot(spare, s, free_code(rng));
  for (int c = 0; c < kChannels; ++c)
    for (int k = 0; k < 3; ++k) spare = with_slot(spare, c + 6 * k, c);
  spare = with_slot(with_slot(spare, 4, mlg::kOwnerScrub), 11, mlg::kOwnerHost);
  checker.write(spare);
  if (kChannels == 1) checker.write(0xFF5330664E022110ull, true);  // channels 1 to 3 next to themselves
  checker.write(reset, true);

  // a refused SLOT_TABLE1 leaves the next low half as written, and a second
  // SLOT_TABLE1 write commits it once the pair is legal
  checker.write(rich, true);
  bench.write_ok(kSlotTable0, 0x10543210);
  bench.write_refused(kSlotTable1, 0x321F5432);  // channel 0 in 0 and 6 only
  bench.require(bench.apb_read(kSlotTable0) == 0x10543210 && bench.apb_read(kSlotTable1) == 0x32105302,
                "readback after a refused pair");
  bench.write_ok(kSlotTable1, 0x32105432);
  bench.require(bench.model().slot_table() == reset, "model: reset table not taken back");
  checker.write(reset, true);

  // random tables on the edge of legality: legal ones with one or two slots
  // changed
  int mutated_legal = 0;
  for (int i = 0; i < 300; ++i) {
    uint64_t table = random_legal(rng);
    const int changes = static_cast<int>(rng() % 3);
    for (int k = 0; k < changes; ++k) {
      const int slot = static_cast<int>(rng() % mlg::kSlots);
      const int owner = rng() % 4 == 0 ? free_code(rng) : owners[rng() % owners.size()];
      table = with_slot(table, slot, owner);
    }
    if (changes > 0 && mlg::slot_table_legal(table, kChannels)) ++mutated_legal;
    checker.write(table);
  }
  // and fully random words, nearly all illegal
  for (int i = 0; i < 40; ++i) checker.write(rng());
  bench.require(checker.accepted() >= 100 && checker.refused() >= 100,
                "stimulus: " + str(checker.accepted()) + " tables accepted, " + str(checker.refused()) + " refused");
  bench.check_registers();

  // The host writes only in the write halves of its own slots, at most one
  // word per bank and host slot in each wheel of 32 cycles. Uploads with
  // one host slot and with two show the table in use, also after a refused
  // write that would have given the host two.
  const int upload_first = kTotalWords - 2048;
  const uint64_t one_host = with_slot(reset, 11, 15);
  const uint64_t no_scrub = with_slot(with_slot(reset, 4, 15), 10, 15);
  checker.write(one_host, true);
  bench.run(64);
  const double rate_one = upload_rate(bench, upload_first, 1024);
  checker.write(no_scrub, false);
  bench.run(64);
  const double rate_refused = upload_rate(bench, upload_first + 1024, 1024);
  checker.write(reset, true);
  bench.run(64);
  const double rate_two = upload_rate(bench, upload_first, 1024);
  // 1024 words in eight banks is 128 host slots per bank; the first and last
  // wheel can add one slot each
  auto cap = [](int host_slots) { return 1024.0 / ((128.0 / host_slots - 2.0) * 32.0); };
  std::printf("slot_table: upload %.3f, %.3f after a refused table and %.3f words per cycle with one, one and two host "
              "slots (caps %.3f and %.3f); %d tables accepted (%d changed and still legal), %d refused\n",
              rate_one, rate_refused, rate_two, cap(1), cap(2), checker.accepted(), mutated_legal, checker.refused());
  bench.require(rate_one <= cap(1), "host upload " + std::to_string(rate_one) + " words per cycle with one host slot");
  bench.require(rate_refused <= cap(1),
                "host upload " + std::to_string(rate_refused) + " words per cycle after a refused table");
  bench.require(rate_two <= cap(2), "host upload " + std::to_string(rate_two) + " words per cycle with two host slots");
  bench.require(rate_two > 1.25 * cap(1),
                "host upload " + std::to_string(rate_two) + " words per cycle with two host slots, hardly above one");
  finish(bench);

  // Traffic on every channel under tables other than the reset one, changed
  // while tiles are in flight: a table that gives channel 0 five slots, and
  // tables whose channels' slots are at most six apart
  bench.require(owned_slots(rich, 0) == 5, "stimulus: the table for channel 0");
  // the reset table turned round the wheel, with channels and the scrubber
  // and host relabelled among themselves, keeps every channel's G at 6
  std::vector<uint64_t> tables = {rich};
  while (tables.size() < 4) {
    int label[16];
    for (int code = 0; code < 16; ++code) label[code] = code;
    std::shuffle(label, label + 4, rng);
    if (rng() % 2) std::swap(label[mlg::kOwnerScrub], label[mlg::kOwnerHost]);
    const int turn = 1 + static_cast<int>(rng() % 15);
    uint64_t t = 0;
    for (int slot = 0; slot < mlg::kSlots; ++slot)
      t = with_slot(t, (slot + turn) % mlg::kSlots, label[owner_at(reset, slot)]);
    bench.require(mlg::slot_table_legal(t, kChannels) && mlg::slot_table_gap(t, 0) == 6, "stimulus: turned table");
    tables.push_back(t);
  }
  checker.write(rich);
  for (int c = 0; c < kChannels; ++c) {
    ChannelSetup s;
    s.width = 4;
    s.height = 2;
    s.token_rate = 0xFFFF;
    s.token_depth = 0xFFFF;
    s.aging = c == 0;
    s.period = c == 0 ? 3 : 0;
    setup_channel(bench, c, s);
  }
  std::vector<Image> scenes;
  for (int i = 0; i < 4; ++i) scenes.push_back(scene_image(rng, 64, 32));
  for (int f = 0; f < 12; ++f)
    for (int c = 0; c < kChannels; ++c) send(bench, c, f % 4 == 3 ? random_image(rng, 64, 32) : scenes[(f + c) % 4]);
  size_t next = 1;
  while (!bench.pixels_idle()) {
    bench.run(700 + rng() % 900);
    checker.write(next % 5 == 4 ? rng() : tables[next % tables.size()]);
    ++next;
  }
  checker.write(rich);
  finish(bench);
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  bench.require(bench.model().records(0) == 12, "stimulus: channel 0 records");
  finish(bench);
}

// ---------------------------------------------------------------------------
// An APB access held through a core reset

// The host keeps PSEL and PENABLE high while rst_n falls and rises. Outside
// W_SAFE the access completes at the fourth edge after rst_n rises, in W_SAFE
// only at the second edge after W_SAFE ends, and either way it is performed
// by the core after its reset: a write of ENABLE is refused because the
// initial clear has not finished, and a written enable register keeps its
// value. The W_SAFE cases start at four phases of clk against wrck.
HARNESS_TEST(apb_reset_hold, 400000) {
  start(bench);
  struct Case {
    bool safe;
    uint32_t addr;
    uint32_t data;
    bool refused;
  };
  std::vector<Case> cases = {{false, ch_reg(0, 0x00), 1, true}, {false, kErrEnable, 0x1FF, false}};
  for (int phase = 0; phase < 4; ++phase) {
    cases.push_back({true, ch_reg(0, 0x00), 1, true});
    cases.push_back({true, phase % 2 ? kErrEnable : 0x018u, phase % 2 ? 0x0C3u : 0x10040u, false});
  }
  int index = 0;
  for (const Case& c : cases) {
    const std::string what = std::string(c.safe ? "in W_SAFE" : "outside W_SAFE") + ", write to " + str(c.addr);
    if (c.safe) bench.wrapper_load(mlg::WrapperInstruction::Safe);
    bench.run(20 + index++ / 2);
    bench.apb_begin_write(c.addr, c.data);
    bench.assert_reset(true);
    bench.run(6);
    bench.release_reset();
    if (c.safe) {
      bench.run(40);
      bench.require(bench.apb_open(), what + ": completed under W_SAFE");
      bench.wrapper_load(mlg::WrapperInstruction::Bypass);
    }
    const uint64_t release = bench.reset_release_edge();
    const bool slverr = bench.apb_end_write();
    if (!c.safe)
      bench.require(bench.apb_done_edge() == release + kFirstAccessEdge,
                    what + ": completed " + str(bench.apb_done_edge() - release) + " edges after rst_n rose");
    bench.require(slverr == c.refused, what + ": PSLVERR " + str(slverr));
    bench.apb_read(c.addr);
    bench.apb_read(kErrStatus);
    bench.check_irqs();
    bench.wait_init_done();
    bench.check_registers();
  }
  finish(bench);
}

// ---------------------------------------------------------------------------
// CTRL.CLEAR refused where the clear could leave its partition

namespace {

constexpr uint32_t kCtrl = 0x00;
constexpr uint32_t kStatus = 0x04;
constexpr uint32_t kPartition = 0x0C;
constexpr uint32_t kClearBit = 1u << 4;
constexpr uint32_t kBusyClearing = (1u << 1) | (1u << 5);
constexpr uint32_t kKeepPartition = ~0u;

uint32_t partition(int base, int size) { return static_cast<uint32_t>(base | (size << 8)); }

std::string partition_text(uint32_t value) {
  return "base " + str(value & 0x1F) + " size " + str((value >> 8) & 7);
}

class ClearChecker {
 public:
  explicit ClearChecker(Bench& bench) : bench_(bench) {}

  // The outcome the case states must be the model's own prediction. A
  // refused write must leave an idle channel idle.
  void attempt(int ch, uint32_t part, uint32_t ctrl, bool meant_refused, const std::string& why) {
    if (part != kKeepPartition) bench_.write_ok(ch_reg(ch, kPartition), part);
    const uint32_t now = bench_.model().apb_expect(ch_reg(ch, kPartition)).value;
    const std::string what = "CTRL " + hex64(ctrl) + " on channel " + str(ch) + " at " + partition_text(now) + " (" +
                             why + ")";
    const mlg::Tri predicted = bench_.model().ctrl_refused(ch, ctrl);
    if (predicted != (meant_refused ? mlg::Tri::Yes : mlg::Tri::No))
      bench_.fail("stimulus: the model does not predict " + what + (meant_refused ? " refused" : " accepted"));
    const uint32_t before = bench_.apb_peek(ch_reg(ch, kStatus));
    bench_.write_ok(kErrStatus, kConfigCause);

    const bool refused = bench_.apb_write(ch_reg(ch, kCtrl), ctrl);
    if (refused != meant_refused) bench_.fail(what + (refused ? " refused" : " accepted"));
    const uint32_t cause = bench_.apb_read(kErrStatus) & kConfigCause;
    if ((cause != 0) != meant_refused) bench_.fail(what + ": CONFIG cause " + str(cause >> 6));
    bench_.apb_read(ch_reg(ch, kCtrl));
    bench_.apb_read(ch_reg(ch, kPartition));
    const uint32_t status = bench_.apb_read(ch_reg(ch, kStatus));
    bench_.apb_read(0x008);
    if (meant_refused && (before & kBusyClearing) == 0 && (status & kBusyClearing) != 0)
      bench_.fail(what + ": STATUS " + hex64(status) + " after the refused write");
    if (!meant_refused && (ctrl & kClearBit) && (status & (1u << 1)) == 0)
      bench_.fail(what + ": not busy after the accepted CLEAR (STATUS " + hex64(status) + ")");
    bench_.check_irqs();
    ++(meant_refused ? refused_ : accepted_);
  }

  void refused(int ch, uint32_t part, const std::string& why) { attempt(ch, part, kClearBit, true, why); }
  void accepted(int ch, uint32_t part, const std::string& why) { attempt(ch, part, kClearBit, false, why); }

  // The channel's clear is still running, so a case that relies on it
  // being busy is meaningful
  void require_clearing(int ch, const std::string& why) {
    const uint32_t status = bench_.apb_peek(ch_reg(ch, kStatus));
    bench_.require((status & (1u << 5)) != 0,
                   "stimulus: channel " + str(ch) + " clear ended before " + why + " (STATUS " + hex64(status) + ")");
  }

  void wait_idle(int ch) {
    bench_.wait_until([&] { return (bench_.apb_peek(ch_reg(ch, kStatus)) & kBusyClearing) == 0; }, 200000,
                      "channel " + str(ch) + " clear to land");
    bench_.model().channel_idle(ch);
  }

  int refused_count() const { return refused_; }
  int accepted_count() const { return accepted_; }

 private:
  Bench& bench_;
  int refused_ = 0;
  int accepted_ = 0;
};

// Host data at both ends of every block outside the filter, where a wrapped
// or misplaced clear would land
void fill_blocks(Bench& bench, int skip_first, int skip_count) {
  for (int block = 0; block < kTotalWords / 1024; ++block) {
    if (block >= skip_first && block < skip_first + skip_count) continue;
    for (int word : {block * 1024, block * 1024 + 1024 - 32}) {
      AxiWrite burst;
      burst.id = static_cast<uint32_t>(bench.rng()() & 15);
      burst.addr = static_cast<uint32_t>(word) * 8;
      burst.len = 31;
      for (int i = 0; i < 32; ++i) burst.data.push_back(bench.rng()() | 1);
      burst.strb.assign(32, 0xFF);
      bench.axi_queue_write(burst);
    }
  }
  bench.axi_wait_idle(200000);
}

int filter_words(Bench& bench, int ch) {
  const mlg::Model& model = bench.model();
  int used = 0;
  for (int word = model.partition_first_word(ch); word < model.partition_first_word(ch) + model.partition_words(ch);
       ++word) {
    uint64_t data = 0;
    uint8_t check = 0;
    model.memory().stored(word, &data, &check);
    used += data != 0;
  }
  return used;
}

}  // namespace

// Channel 0 learns on blocks 8 to 11 (default build) or 4 to 7 (small
// build) with frames in flight, and CTRL.CLEAR is tried on partitions that
// are misaligned, run past the memory, or meet an enabled or clearing
// channel, and on partitions that are fine. Each write is checked for
// PSLVERR, the CONFIG cause and readback, and then channel 0's packets and
// every SRAM word are compared with the model, which has applied only the
// accepted clears. The learned scenes come round again after the attempts,
// so a clear in channel 0's filter would also show in their scores.
HARNESS_TEST(clear_refused, 1500000) {
  start(bench);
  auto& rng = bench.rng();
  bench.require(bench.sram().bound(), "the SRAM models are not reachable, so the filter cannot be compared");
  bench.write_ok(kErrEnable, kConfigCause);
  ClearChecker checker(bench);

  const bool small = kChannels == 1;
  const int filter_base = small ? 4 : 8;
  fill_blocks(bench, filter_base, 4);

  ChannelSetup s;
  s.part_base = filter_base;
  s.part_size = 2;
  s.token_rate = 0xFFFF;
  s.token_depth = 0xFFFF;
  setup_channel(bench, 0, s);
  std::vector<Image> scenes;
  for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(rng, 64, 64));
  for (const Image& scene : scenes) send(bench, 0, scene);
  bench.wait_until([&] { return bench.pixels_idle(0); }, 200000, "first frames");
  bench.run(2000);
  const int learned = filter_words(bench, 0);
  bench.require(learned >= 100, "stimulus: channel 0 filter has only " + str(learned) + " words set");

  // frames in flight through every attempt below
  for (int f = 0; f < 8; ++f) send(bench, 0, f == 3 ? random_image(rng, 64, 64) : scenes[f % 3]);
  bench.run(300);
  checker.attempt(0, kKeepPartition, ctrl_value(s, true) | kClearBit, true, "channel enabled");

  if (!small) {
    checker.refused(1, partition(8, 3), "contains enabled channel 0");
    checker.refused(1, partition(8, 2), "channel 0's own blocks");
    checker.refused(1, partition(0, 4), "contains channel 0");
    checker.refused(1, partition(0, 5), "whole memory");
    checker.refused(1, partition(11, 0), "last block of channel 0");
    checker.refused(1, partition(10, 2), "misaligned across channel 0");
    checker.refused(1, partition(20, 3), "misaligned");
    checker.refused(1, partition(31, 1), "misaligned, past the memory");
    checker.refused(1, partition(28, 3), "misaligned, past the memory");
    checker.attempt(1, partition(0, 3), kClearBit | 1, true, "together with ENABLE");
    checker.accepted(1, partition(0, 3), "next to channel 0");

    // ranges of a clearing channel
    checker.refused(2, partition(0, 2), "inside clearing channel 1");
    checker.refused(2, partition(4, 0), "inside clearing channel 1");
    checker.attempt(1, kKeepPartition, kClearBit, true, "channel busy");
    checker.require_clearing(1, "the attempts on its range");
    checker.accepted(2, partition(12, 2), "next to channel 0, above it");
    checker.refused(3, partition(12, 0), "inside clearing channel 2");
    checker.refused(3, partition(0, 4), "meets channels 0, 1 and 2");
    checker.require_clearing(2, "the attempts on its range");
    checker.wait_idle(1);
    checker.wait_idle(2);

    // an idle, disabled channel does not protect its range
    checker.refused(3, partition(24, 4), "misaligned, past the memory");
    checker.accepted(3, partition(0, 3), "channel 1's range, channel 1 idle");
    checker.wait_idle(3);
    checker.accepted(3, partition(16, 4), "upper half, nobody there");
    bench.require(!bench.pixels_idle(0), "stimulus: channel 0 frames ended before the last attempt");
    checker.wait_idle(3);
  } else {
    // the small build has eight blocks, so aligned partitions can run past them
    bench.wait_until([&] { return bench.pixels_idle(0); }, 400000, "frames before the disable");
    bench.drain();
    disable_channel(bench, 0);
    checker.attempt(0, kKeepPartition, kClearBit | 1, true, "together with ENABLE");
    checker.refused(0, partition(8, 0), "past the memory");
    checker.refused(0, partition(8, 1), "past the memory");
    checker.refused(0, partition(12, 2), "past the memory");
    checker.refused(0, partition(31, 0), "past the memory");
    checker.refused(0, partition(6, 2), "misaligned, past the memory");
    checker.refused(0, partition(1, 3), "misaligned, past the memory");
    checker.refused(0, partition(5, 1), "misaligned inside the filter");
    checker.refused(0, partition(4, 3), "misaligned, past the memory");
    checker.accepted(0, partition(0, 2), "below the filter");
    checker.wait_idle(0);
    bench.write_ok(ch_reg(0, kPartition), partition(filter_base, 2));
    bench.write_ok(ch_reg(0, kCtrl), ctrl_value(s, true));
    for (int f = 0; f < 4; ++f) send(bench, 0, scenes[f % 3]);
  }

  finish(bench);
  readback_touched(bench, 0);
  finish(bench);
  const uint32_t records = bench.model().records(0);
  std::printf("clear_refused: %d writes refused and %d accepted; channel 0 had %d of its %d filter words set before "
              "them, %u records, %u packets\n",
              checker.refused_count(), checker.accepted_count(), learned, bench.model().partition_words(0), records,
              bench.model().packets_seen(0));
  bench.require(records == (small ? 15u : 11u), "stimulus: channel 0 made " + str(records) + " records");
  bench.require(bench.model().packets_seen(0) == records, "stimulus: channel 0 packets dropped");
}


// ---------------------------------------------------------------------------
// Lock state that changes between the setup and access phases of a write

// A WRITE command keeps the channel weight busy for a few cycles from the
// edge that ends the command write. For each delay after that edge we read
// STATUS once and try each locked write once, every time after a fresh
// command, and the write must be refused exactly when STATUS in its setup
// cycle showed WEIGHT_BUSY. At the last busy delay the flag falls at the
// edge that ends the write's setup phase, so that write is refused although
// the channel is idle in its access phase. The lock only rises at the edge
// that ends the write causing it, so from the ports it cannot rise inside a
// later write's access; the host unit test covers that direction.
HARNESS_TEST(lock_timing, 400000) {
  constexpr uint32_t kStatus = 0x04, kCtrl = 0x00;
  constexpr uint32_t kThresh = 0x20, kCommand = 0x7C, kWrite = 1;
  constexpr uint32_t kWeightBusy = 1u << 8;
  constexpr int kDelays = 8;
  start(bench);

  auto command = [&] {
    bench.write_ok(enc_reg(0, kCommand), kWrite);
    return bench.apb_done_edge();
  };
  auto settle = [&] {
    bench.wait_until([&] { return !(bench.apb_peek(ch_reg(0, kStatus)) & kWeightBusy); }, 200,
                     "WEIGHT_BUSY to fall");
    bench.apb_read(ch_reg(0, kStatus));
  };

  std::vector<bool> busy(kDelays), thresh_refused(kDelays), enable_refused(kDelays);
  for (int delay = 0; delay < kDelays; ++delay) {
    const uint64_t done = command();
    bench.run(delay);
    busy[delay] = bench.apb_read(ch_reg(0, kStatus)) & kWeightBusy;
    bench.require(bench.apb_done_edge() == done + 2 + delay, "stimulus: STATUS read not at its delay");
    settle();

    command();
    bench.run(delay);
    thresh_refused[delay] = bench.apb_write(enc_reg(0, kThresh + 4 * (delay % 16)), 0x1000u * delay + 7);
    settle();

    command();
    bench.run(delay);
    enable_refused[delay] = bench.apb_write(ch_reg(0, kCtrl), 1);
    if (!enable_refused[delay]) bench.write_ok(ch_reg(0, kCtrl), 0);
    settle();
  }

  int last_busy = -1;
  std::string profile;
  for (int delay = 0; delay < kDelays; ++delay) {
    profile += busy[delay] ? '1' : '0';
    if (busy[delay]) last_busy = delay;
    bench.require(thresh_refused[delay] == busy[delay],
                  "CONV1_THRESH write at delay " + std::to_string(delay) + " disagrees with STATUS.WEIGHT_BUSY");
    bench.require(enable_refused[delay] == busy[delay],
                  "ENABLE write at delay " + std::to_string(delay) + " disagrees with STATUS.WEIGHT_BUSY");
  }
  bench.require(busy[0], "WEIGHT_BUSY low right after a command");
  bench.require(last_busy >= 0 && last_busy + 1 < kDelays && !busy[last_busy + 1],
                "WEIGHT_BUSY did not fall inside the delays tried");
  for (int delay = 0; delay < last_busy; ++delay)
    bench.require(busy[delay], "WEIGHT_BUSY fell and rose again after one command");
  bench.note("WEIGHT_BUSY by delay after a WRITE command: " + profile);
  bench.check_registers();
}

}  // namespace harness
