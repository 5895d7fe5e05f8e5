// Top-level tests of a slot table change at the wheel boundary, parity in the encoder and upsets of its TMR registers
#include <algorithm>
#include <climits>
#include <cstdio>
#include <iterator>
#include <set>
#include <tuple>

#include "tests.h"
#include "tmr_access.h"

namespace harness {

namespace {

std::string str(uint64_t v) { return std::to_string(v); }

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

// ---------------------------------------------------------------------------
// Slot table change

constexpr uint32_t kScrubCtrl = 0x018;
constexpr uint32_t kSlotTable0 = 0x010;
constexpr uint32_t kSlotTable1 = 0x014;
constexpr int kWheel = 2 * mlg::kSlots;

uint64_t with_slot(uint64_t table, int slot, int owner) {
  return (table & ~(0xFull << (4 * slot))) | (static_cast<uint64_t>(owner) << (4 * slot));
}

int owner_at(uint64_t table, int slot) { return static_cast<int>((table >> (4 * slot)) & 0xF); }

std::vector<int> host_slots(uint64_t table) {
  std::vector<int> slots;
  for (int s = 0; s < mlg::kSlots; ++s)
    if (owner_at(table, s) == mlg::kOwnerHost) slots.push_back(s);
  return slots;
}

// G of the host over the last wheel of one table followed by the first wheel
// of the next, in slots
int crossing_gap(uint64_t before, uint64_t after) {
  std::vector<int> at = host_slots(before);
  for (int s : host_slots(after)) at.push_back(mlg::kSlots + s);
  int gap = 0;
  for (size_t i = 1; i < at.size(); ++i) gap = std::max(gap, at[i] - at[i - 1]);
  return gap;
}

struct HostWrite {
  uint64_t aw_edge = 0;
  uint64_t w_edge = 0;
  uint64_t b_edge = 0;
  uint64_t ready() const { return std::max(aw_edge, w_edge); }
};

struct TableChange {
  uint64_t edge = 0;  // the SLOT_TABLE1 write ends its access phase here
  uint64_t table = 0;
};

// The arbiter as the specification states it, with the unknowns that the
// ports cannot show: the cycle phi (mod 32) at which a wheel starts, the
// fixed delay from a host slot's read cycle to BVALID, and the delay from
// the later of the AW and W handshakes to the request the arbiter sees.
struct WheelFit {
  int phi = 0;
  int delay = 0;
  int raise = 0;
  // cycles at the end of a wheel in which a change waits one wheel more
  int window = 2;
  // wheel from which each table is used, in order
  std::vector<std::pair<int64_t, uint64_t>> schedule;

  int64_t wheel(uint64_t cycle) const { return (static_cast<int64_t>(cycle) - phi) / kWheel; }

  // The table is sampled window cycles before the end of each wheel, two in
  // the specification, and used from the next one
  int64_t first_wheel(uint64_t change_edge) const {
    const int64_t offset = (static_cast<int64_t>(change_edge) - phi) % kWheel;
    return wheel(change_edge) + (offset >= kWheel - window ? 2 : 1);
  }

  void plan(uint64_t initial, const std::vector<TableChange>& changes) {
    schedule.assign(1, {INT64_MIN, initial});
    for (const TableChange& c : changes) schedule.push_back({first_wheel(c.edge), c.table});
  }

  uint64_t table_at(int64_t w) const {
    auto it = std::upper_bound(schedule.begin(), schedule.end(), std::make_pair(w, ~uint64_t{0}));
    return std::prev(it)->second;
  }

  // Read cycle of the host slot that grants a request raised in cycle r:
  // the first host slot whose decision, one cycle before it, sees the request
  uint64_t grant(uint64_t r) const {
    const uint64_t from = r + 1;
    int64_t w = wheel(from);
    for (int k = 0; k < 4; ++k, ++w) {
      const uint64_t table = table_at(w);
      for (int s = 0; s < mlg::kSlots; ++s) {
        const uint64_t t = static_cast<uint64_t>(w * kWheel + phi + 2 * s);
        if (t >= from && owner_at(table, s) == mlg::kOwnerHost) return t;
      }
    }
    return 0;
  }
};

}  // namespace

// The host's writes show which slot table the arbiters use in each wheel.
// Two tables give the host one slot each (5 and 11), a third both, and the
// host keeps a single-beat write pending nearly all the time, so every wheel
// grants it a write at one of its slots. With the scrubber paused and no
// channel enabled, BVALID follows the host slot's read cycle by a fixed
// delay. A first part writes with random gaps under one table, so that the
// requests meet the host slot at every phase. Then SLOT_TABLE1 changes the
// table at each of the 32 phases of the wheel, in both directions, while the
// writes go on. Every write's response must then come exactly where the
// specification puts it: the new table from the next wheel, or from the one
// after when the write of SLOT_TABLE1 lands in the last two cycles of a
// wheel. The wheel phase and the two fixed delays are not visible at the
// ports, so the test searches them, and at least one choice must explain
// every write, with the request raised no earlier than its handshakes and
// BVALID no earlier than the write can land. A window of another width with
// the phase moved can fit as well, so the test also prints which widths fit.
// Requests that wait across a change must meet the service bound with G
// taken over the last wheel of the old table and the first of the new one.
HARNESS_TEST(slot_table_change, 400000) {
  start(bench);
  auto& rng = bench.rng();
  bench.write_ok(kScrubCtrl, 32);
  bench.set_axi_ready_probability(1.0);

  const uint64_t reset_table = mlg::kResetSlotTable;
  const uint64_t only5 = with_slot(reset_table, 11, 15);
  const uint64_t only11 = with_slot(reset_table, 5, 15);
  for (uint64_t t : {only5, only11})
    bench.require(mlg::slot_table_legal(t, kChannels), "stimulus: table " + hex(t) + " is not legal");

  std::vector<TableChange> changes;
  auto change_table = [&](uint64_t table) {
    bench.write_ok(kSlotTable0, static_cast<uint32_t>(table));
    bench.write_ok(kSlotTable1, static_cast<uint32_t>(table >> 32));
    changes.push_back({bench.apb_done_edge(), table});
  };

  // host writes, each queued a number of cycles after the previous response
  std::vector<HostWrite> writes;
  HostWrite current;
  bool pending = false;
  uint64_t next_at = 0;
  int gap_max = 0;
  bool prev_awvalid = false, prev_wvalid = false;
  size_t done_seen = bench.axi_writes_done().size();
  const int host_first = kTotalWords - 256;
  bench.on_edge = [&] {
    Vmlg_top& t = bench.top();
    const uint64_t edge = bench.cycle();
    if (pending) {
      if (prev_awvalid && !t.axi_awvalid) current.aw_edge = edge;
      if (prev_wvalid && !t.axi_wvalid) current.w_edge = edge;
      if (bench.axi_writes_done().size() != done_seen) {
        done_seen = bench.axi_writes_done().size();
        current.b_edge = bench.axi_writes_done().back().done_edge;
        writes.push_back(current);
        pending = false;
        next_at = edge + static_cast<uint64_t>(gap_max > 0 ? rng() % (gap_max + 1) : 0);
      }
    }
    if (!pending && gap_max >= 0 && edge >= next_at && bench.axi_idle()) {
      // two draws in a fixed order
      const uint32_t id = static_cast<uint32_t>(rng() & 15);
      const uint64_t value = rng();
      bench.axi_queue_write(word_write(id, host_first + static_cast<int>(writes.size() % 256), value));
      current = HostWrite();
      pending = true;
    }
    prev_awvalid = t.axi_awvalid;
    prev_wvalid = t.axi_wvalid;
  };

  // requests at every phase of the host slot under one table
  change_table(only5);
  gap_max = 45;
  bench.run(3 * kWheel);
  const size_t calibration_first = writes.size();
  bench.run(800 * kWheel);
  const size_t calibration_end = writes.size();

  // table changes at every phase of the wheel, with the host kept busy
  gap_max = 2;
  const std::vector<uint64_t> rounds[2] = {{only11, reset_table, only5}, {reset_table, only11, only5}};
  int trials = 0;
  for (const auto& order : rounds) {
    for (int k = 0; k < 3 * kWheel; ++k) {
      const uint64_t table = order[k % 3];
      const int target = (k / 3) % kWheel;
      // an APB write takes a fixed number of cycles, so the SLOT_TABLE0
      // write shows when the SLOT_TABLE1 write will land
      bench.run(static_cast<uint64_t>(2 * kWheel + rng() % kWheel));
      const uint64_t begin = bench.cycle();
      bench.write_ok(kSlotTable0, static_cast<uint32_t>(table));
      const uint64_t one = bench.cycle() - begin;
      const uint64_t lands = bench.cycle() + one;
      bench.run(static_cast<uint64_t>((target - static_cast<int>(lands % kWheel) + 2 * kWheel) % kWheel));
      bench.write_ok(kSlotTable1, static_cast<uint32_t>(table >> 32));
      changes.push_back({bench.apb_done_edge(), table});
      ++trials;
    }
  }
  bench.run(3 * kWheel);
  gap_max = -1;
  bench.wait_until([&] { return !pending; }, 1000, "the last host write");
  bench.on_edge = nullptr;

  // stimulus coverage: request phases under one table, change phases
  std::vector<bool> request_phase(kWheel, false), change_phase(kWheel, false);
  for (size_t i = calibration_first; i < calibration_end; ++i) request_phase[writes[i].ready() % kWheel] = true;
  for (size_t i = 1; i < changes.size(); ++i) change_phase[changes[i].edge % kWheel] = true;
  const int request_phases = static_cast<int>(std::count(request_phase.begin(), request_phase.end(), true));
  const int change_phases = static_cast<int>(std::count(change_phase.begin(), change_phase.end(), true));
  bench.require(request_phases == kWheel,
                "stimulus: host requests met " + str(request_phases) + " phases of the wheel");
  bench.require(change_phases == kWheel, "stimulus: table changes landed at " + str(change_phases) + " phases");
  for (const HostWrite& w : writes)
    bench.require(w.aw_edge > 0 && w.w_edge > 0 && w.b_edge > w.ready(), "harness: a host write's handshakes");

  // the shortest response under one table bounds the two delays together
  uint64_t shortest = ~0ull;
  for (size_t i = calibration_first; i < calibration_end; ++i)
    shortest = std::min(shortest, writes[i].b_edge - writes[i].ready());

  // The write half comes five cycles after the read cycle and a host write
  // is answered two cycles after its grant
  constexpr int kLeastDelay = 7;
  struct Outcome {
    WheelFit fit;
    size_t mismatches = ~size_t{0};
    size_t first_bad = 0;
  };
  const uint64_t initial = reset_table;
  auto search = [&](int window, Outcome* best) {
    std::vector<WheelFit> found;
    for (int phi = 0; phi < kWheel; ++phi)
      for (int raise = 0; raise <= static_cast<int>(shortest); ++raise) {
        WheelFit fit;
        fit.phi = phi;
        fit.raise = raise;
        fit.window = window;
        fit.plan(initial, changes);
        // the delay follows from any one write once phi and the raise are chosen
        const HostWrite& w0 = writes[calibration_first];
        const uint64_t g0 = fit.grant(w0.ready() + raise);
        if (g0 == 0 || w0.b_edge < g0 + kLeastDelay) continue;
        fit.delay = static_cast<int>(w0.b_edge - g0);
        if (fit.delay + raise >= static_cast<int>(shortest)) continue;
        size_t bad = 0, first_bad = 0;
        for (size_t i = 0; i < writes.size(); ++i) {
          const uint64_t g = fit.grant(writes[i].ready() + raise);
          if (g + fit.delay != writes[i].b_edge) {
            if (bad == 0) first_bad = i;
            ++bad;
            if (best == nullptr || bad > best->mismatches) break;
          }
        }
        if (bad == 0) found.push_back(fit);
        if (best && bad < best->mismatches) *best = {fit, bad, first_bad};
      }
    return found;
  };
  Outcome best;
  const std::vector<WheelFit> fits = search(2, &best);

  if (fits.empty()) {
    const WheelFit& f = best.fit;
    const HostWrite& w = writes[best.first_bad];
    const uint64_t g = f.grant(w.ready() + f.raise);
    uint64_t last_change = 0, last_table = initial;
    for (const TableChange& c : changes)
      if (c.edge < w.b_edge) {
        last_change = c.edge;
        last_table = c.table;
      }
    bench.fail("no wheel phase and delays explain the host responses; closest: wheel start " + str(f.phi) +
               " mod 32, BVALID " + str(f.delay) + " cycles after the host slot's read cycle, request raised " +
               str(f.raise) + " after its handshakes, with " + str(best.mismatches) + " of " + str(writes.size()) +
               " writes off, the first handshaken at edge " + str(w.ready()) + " (wheel offset " +
               str((w.ready() + kWheel - f.phi) % kWheel) + ") with BVALID at " + str(w.b_edge) + ", expected " +
               str(g + f.delay) + "; last table change " + hex(last_table) + " landed at edge " + str(last_change) +
               " (wheel offset " + str((last_change + kWheel - f.phi) % kWheel) + ")");
  }

  // the requests that waited across a change, against 2G + 1 with G over
  // the old table's last wheel and the new one's first
  const WheelFit& fit = fits.front();
  int crossing = 0, worst_slack = 1 << 30, late_changes = 0;
  uint64_t worst_wait = 0;
  for (size_t i = 1; i < changes.size(); ++i) {
    const int64_t from = fit.first_wheel(changes[i].edge);
    late_changes += from == fit.wheel(changes[i].edge) + 2;
    const uint64_t boundary = static_cast<uint64_t>(from * kWheel + fit.phi);
    const uint64_t before = changes[i - 1].table;
    const int limit = 2 * crossing_gap(before, changes[i].table) + 1;
    for (const HostWrite& w : writes) {
      const uint64_t r = w.ready() + fit.raise;
      const uint64_t g = w.b_edge - fit.delay;
      if (r >= boundary || g < boundary) continue;
      ++crossing;
      const uint64_t wait = g - r + 1;
      worst_wait = std::max(worst_wait, wait);
      worst_slack = std::min(worst_slack, limit - static_cast<int>(wait));
      if (static_cast<int>(wait) > limit)
        bench.fail("host write raised at " + str(r) + " waited " + str(wait) + " cycles across the change from " +
                   hex(before) + " to " + hex(changes[i].table) + " at edge " + str(changes[i].edge) + ", bound " +
                   str(limit));
    }
  }
  bench.require(crossing >= trials / 2, "stimulus: only " + str(crossing) + " host writes waited across a change");
  bench.require(late_changes > 0 && late_changes < trials,
                "stimulus: " + str(late_changes) + " of " + str(trials) + " changes landed in the last two cycles");
  // The wheel's phase is not visible at the ports, so a window of another
  // width with the phase and delays moved can explain the same responses
  std::string widths;
  for (int window = 0; window <= 8; ++window)
    if (!search(window, nullptr).empty()) widths += " " + str(window);
  std::printf("slot_table_change: %zu host writes, %d table changes (%d in the last two cycles of a wheel), %zu "
              "consistent fits, wheel start %d mod 32, BVALID %d cycles after the read cycle, request %d after the "
              "handshakes; %d writes waited across a change, longest %llu cycles, least slack %d; windows that "
              "fit:%s\n",
              writes.size(), trials, late_changes, fits.size(), fit.phi, fit.delay, fit.raise, crossing,
              static_cast<unsigned long long>(worst_wait), worst_slack, widths.c_str());
  bench.write_ok(kScrubCtrl, (1u << 16) | 32);
  finish(bench);
}

// ---------------------------------------------------------------------------
// Parity in the encoder

namespace {

constexpr uint32_t kErrStatus = 0x020;
constexpr uint32_t kErrEnable = 0x024;
constexpr uint32_t kTmrCause = 1u << 4;
constexpr uint32_t kEncoderCause = 1u << 9;
constexpr uint32_t kEncErrors = 0x88;

// A field of a stored word: data bits lsb..lsb+width-1 and its parity bit
struct Field {
  const char* name;
  int lsb;
  int width;
  int parity;
};

// Line memory entry, at address x / 2
constexpr Field kPairField = {"even-line pair sum", 0, 13, 13};
constexpr Field kOlderField = {"older block row", 14, 14, 28};
constexpr Field kNewerField = {"newer block row", 29, 14, 43};
// Pending store word, at address u
constexpr Field kPendingPoolField = {"pooled bits", 0, 48, 48};
constexpr Field kPendingSumsField = {"running sums", 49, 30, 79};
// Pooled map words 0 to 2 and the sums word 3, at address {half, tile, word}
constexpr Field kPooledField = {"pooled row", 0, 48, 48};
constexpr Field kSumsField = {"sums", 0, 30, 30};
constexpr int kMapTileShift = 2;
constexpr int kMapHalfShift = 8;

int bit_of(const std::vector<uint32_t>& bits, int i) { return (bits[i / 32] >> (i % 32)) & 1; }

void put_bit(std::vector<uint32_t>& bits, int i, int value) {
  bits[i / 32] = (bits[i / 32] & ~(1u << (i % 32))) | (static_cast<uint32_t>(value & 1) << (i % 32));
}

int ones_parity(uint64_t v) { return __builtin_popcountll(v) & 1; }

uint64_t field_data(const std::vector<uint32_t>& bits, const Field& f) {
  uint64_t v = 0;
  for (int i = 0; i < f.width; ++i) v |= static_cast<uint64_t>(bit_of(bits, f.lsb + i)) << i;
  return v;
}

// Even parity over the field, the tile column and bit 0 of the tile row
int tag_parity(uint64_t data, int u, int v) {
  return ones_parity(data) ^ ones_parity(static_cast<uint64_t>(u & 63)) ^ (v & 1);
}

bool field_ok(const std::vector<uint32_t>& bits, const Field& f, int u, int v) {
  return bit_of(bits, f.parity) == tag_parity(field_data(bits, f), u, v);
}

void put_field(std::vector<uint32_t>& bits, const Field& f, uint64_t data, int parity) {
  for (int i = 0; i < f.width; ++i) put_bit(bits, f.lsb + i, static_cast<int>((data >> i) & 1));
  put_bit(bits, f.parity, parity);
}

std::string row_hex(const std::vector<uint32_t>& bits) {
  std::string text;
  for (size_t i = bits.size(); i-- > 0;) {
    char buf[12];
    std::snprintf(buf, sizeof buf, "%08x", bits[i]);
    text += buf;
  }
  return "0x" + text;
}

enum class Damage { Flip, Stale, Misplaced };

enum class Store { Line, Pending, Map };

const char* damage_name(Damage d) {
  switch (d) {
    case Damage::Flip:
      return "flipped bit";
    case Damage::Stale:
      return "stale field";
    case Damage::Misplaced:
      return "misplaced field";
  }
  return "";
}

struct Upset {
  Store store = Store::Line;
  Damage damage = Damage::Flip;
  int u = 0;
  int v = 0;
  int line = 0;     // line memory: an even line of the tile row; pending store: any line
  int column = 0;   // line memory: block column j inside the tile
  int word = 0;     // pooled map word
  int other = 0;    // misplaced: the tile column whose field is copied
  bool older = false;
  bool sums = false;  // pending store: the running sums rather than the pooled bits
  uint64_t when = 0;  // pixels of the frame accepted before the upset, or beyond
  std::string done;
};

constexpr int kTileW = 16;
constexpr int kParityWidth = 8;   // tiles per row
constexpr int kParityHeight = 2;  // tile rows per frame
// The stream is this far into a line when the line memory or the pending
// store is changed: far past the columns of tiles 0 to 3, whose words were
// last accessed at least 30 cycles before, and ahead of the next line
constexpr int kLineMemoryAt = 110;
// A finished row's map is changed this many cycles after its last pixel,
// before conv2 can start tile 3 (tile 1 leaves 256 cycles after the row is
// ready at the earliest)
constexpr int kMapAt = 120;

}  // namespace

// Channel 0 (128 x 32 frames, two tile rows) has fields of its line memory,
// its pending store and its pooled maps damaged while a tile is formed or
// waits for conv2:
// a stored bit flipped, a field written as the previous tile row would have
// left it (the other tile-row bit in its parity), and a field with its
// parity for a tile column one bit away, copied from that column's own entry
// where it exists. Each damaged tile must leave the encoder invalid, counted
// in the invalid bin and not inserted, with ENC_ERRORS.PARITY counting it
// once even when two of its fields are damaged, and the ENCODER cause set.
// The model knows the damaged tiles in advance and scores every other tile
// as usual. One frame is cut short by a short line after its second row was
// damaged, and that discarded row must not count. Channel 1, where built,
// streams the same frames without damage.
HARNESS_TEST(encoder_parity, 1500000) {
  start(bench);
  auto& rng = bench.rng();
  bench.write_ok(kErrEnable, kEncoderCause);
  TmrAccess tmr;
  std::unique_ptr<EncoderRam> line_ram = make_encoder_ram(0, "u_front.u_line_ram");
  std::unique_ptr<EncoderRam> pending_ram = make_encoder_ram(0, "u_front.u_pend_ram");
  std::unique_ptr<EncoderRam> map_ram = make_encoder_ram(0, "u_maps.u_map_ram");
  bench.require(line_ram->depth() == 512 && line_ram->width() == 44,
                "line memory is " + str(line_ram->depth()) + " x " + str(line_ram->width()));
  bench.require(pending_ram->depth() == 64 && pending_ram->width() == 80,
                "pending store is " + str(pending_ram->depth()) + " x " + str(pending_ram->width()));
  bench.require(map_ram->depth() == 512 && map_ram->width() == 49,
                "pooled map memory is " + str(map_ram->depth()) + " x " + str(map_ram->width()));
  const std::vector<int> half_regs = tmr.find(".gen_channel[0].u_encoder.u_half_tmr");
  bench.require(half_regs.size() == 1, "the half select u_half_tmr of channel 0 is not reachable");
  const int half_reg = half_regs[0];

  // damaged tiles by frame, column and row
  std::set<std::tuple<uint32_t, int, int>> damaged;
  mlg::FlightOracle oracle;
  oracle.encoder_invalid = [&](uint32_t frame, int col, int row) {
    return damaged.count(std::make_tuple(frame, col, row)) != 0;
  };
  bench.model().set_flight_oracle(0, oracle);

  ChannelSetup s;
  s.width = kParityWidth;
  s.height = kParityHeight;
  s.token_rate = 0xFFFF;
  s.token_depth = 0xFFFF;
  setup_channel(bench, 0, s);
  if (kChannels > 1) setup_channel(bench, 1, s);
  const int w = kTileW * kParityWidth;
  const int h = kTileW * kParityHeight;
  const uint64_t frame_pixels = static_cast<uint64_t>(w) * h;
  std::vector<Image> scenes;
  for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(rng, w, h));

  auto line_memory_upset = [&](Upset& up, Damage damage, int u, int v, bool block_row) {
    up.store = Store::Line;
    up.damage = damage;
    up.u = u;
    up.v = v;
    // block-row fields are read from block row 2 on, so from line 5
    up.line = block_row ? 4 + 2 * static_cast<int>(rng() % 6) : 2 * static_cast<int>(rng() % 8);
    up.column = static_cast<int>(rng() % 8);
    up.older = block_row && rng() % 2;
    up.other = u ^ (1 + static_cast<int>(rng() % 2));
    if (!block_row) up.older = false;
    up.word = block_row ? 1 : 0;
    up.when = static_cast<uint64_t>(kTileW * v + up.line) * w + kLineMemoryAt;
  };
  // A tile's pooled bits wait from the tile end of lines 5, 9 and 13 until
  // they are read at lines 7, 11 and 15, its running sums from one line to
  // the next up to line 15
  auto pending_upset = [&](Upset& up, Damage damage, int u, int v, bool sums) {
    up.store = Store::Pending;
    up.damage = damage;
    up.u = u;
    up.v = v;
    up.sums = sums;
    if (sums) {
      up.line = static_cast<int>(rng() % 15);
    } else {
      const int stored = 4 * (1 + static_cast<int>(rng() % 3)) + 1;
      up.line = stored + static_cast<int>(rng() % 2);
    }
    up.other = u ^ (1 + static_cast<int>(rng() % 2));
    up.when = static_cast<uint64_t>(kTileW * v + up.line) * w + kLineMemoryAt;
  };
  auto map_upset = [&](Upset& up, Damage damage, int u, int v) {
    up.store = Store::Map;
    up.damage = damage;
    up.u = u;
    up.v = v;
    up.word = static_cast<int>(rng() % 4);
    up.other = u ^ (1 << (rng() % 3));
    up.when = static_cast<uint64_t>(kTileW * (v + 1)) * w + kMapAt;
  };

  auto apply = [&](Upset& up) {
    const int v0 = up.v & 1;
    if (up.store != Store::Map) {
      const bool line = up.store == Store::Line;
      EncoderRam& ram = line ? *line_ram : *pending_ram;
      const std::string memory = line ? "line memory" : "pending store";
      const Field& f = line ? (up.word == 0 ? kPairField : (up.older ? kOlderField : kNewerField))
                            : (up.sums ? kPendingSumsField : kPendingPoolField);
      const int address = line ? 8 * up.u + up.column : up.u;
      const int source_address = line ? 8 * up.other + up.column : up.other;
      std::vector<uint32_t> bits = ram.read(address);
      const std::string before = row_hex(bits);
      if (!field_ok(bits, f, up.u, v0))
        bench.fail(memory + " entry " + str(address) + " = " + before + ": the " + f.name +
                   " field does not carry its parity for tile column " + str(up.u) + " and tile row " + str(up.v));
      int flipped = -1;
      if (up.damage == Damage::Flip) {
        flipped = f.lsb + static_cast<int>(rng() % (f.width + 1));
        if (flipped >= f.lsb + f.width) flipped = f.parity;
        put_bit(bits, flipped, bit_of(bits, flipped) ^ 1);
      } else if (up.damage == Damage::Stale) {
        const uint64_t data = field_data(bits, f) ^ (1 + rng() % ((1ull << f.width) - 1));
        put_field(bits, f, data, tag_parity(data, up.u, v0 ^ 1));
      } else {
        const std::vector<uint32_t> source = ram.read(source_address);
        if (!field_ok(source, f, up.other, v0))
          bench.fail(memory + " entry " + str(source_address) + " = " + row_hex(source) + ": the " + f.name +
                     " field does not carry its parity for tile column " + str(up.other));
        put_field(bits, f, field_data(source, f), bit_of(source, f.parity));
      }
      ram.write(address, bits);
      up.done = std::string(damage_name(up.damage)) + " in the " + memory + "'s " + f.name + " field at entry " +
                str(address) + " (" + before + " to " + row_hex(bits) + ") during line " + str(up.line) +
                (flipped >= 0 ? ", bit " + str(flipped) : std::string()) +
                (up.damage == Damage::Misplaced ? ", copied from tile column " + str(up.other) : std::string());
    } else {
      const Field& f = up.word == 3 ? kSumsField : kPooledField;
      // the half that is not accumulating, or the other one if the select
      // turns only when the next row starts
      auto address_of = [&](int h, int u) { return (h << kMapHalfShift) | (u << kMapTileShift) | up.word; };
      int half = static_cast<int>(tmr.read(half_reg, 0) & 1) ^ 1;
      if (!field_ok(map_ram->read(address_of(half, up.u)), f, up.u, v0)) half ^= 1;
      const int address = address_of(half, up.u);
      std::vector<uint32_t> bits = map_ram->read(address);
      const std::string before = row_hex(bits);
      if (!field_ok(bits, f, up.u, v0))
        bench.fail("pooled map word " + str(address) + " = " + before + " and word " + str(address_of(half ^ 1, up.u)) +
                   " = " + row_hex(map_ram->read(address_of(half ^ 1, up.u))) +
                   ": neither carries its parity for tile column " + str(up.u) + " and tile row " + str(up.v));
      int flipped = -1;
      if (up.damage == Damage::Flip) {
        flipped = f.lsb + static_cast<int>(rng() % (f.width + 1));
        if (flipped >= f.lsb + f.width) flipped = f.parity;
        put_bit(bits, flipped, bit_of(bits, flipped) ^ 1);
      } else if (up.damage == Damage::Stale) {
        // the previous row's word of this tile, when the other half still
        // holds it, or one made up like it
        std::vector<uint32_t> old = map_ram->read(address_of(half ^ 1, up.u));
        if (!field_ok(old, f, up.u, v0 ^ 1) || field_data(old, f) == field_data(bits, f)) {
          const uint64_t data = field_data(bits, f) ^ (1 + rng() % ((1ull << f.width) - 1));
          put_field(old, f, data, tag_parity(data, up.u, v0 ^ 1));
        }
        bits = old;
      } else {
        const std::vector<uint32_t> source = map_ram->read(address_of(half, up.other));
        if (!field_ok(source, f, up.other, v0))
          bench.fail("pooled map word " + str(address_of(half, up.other)) + " = " + row_hex(source) +
                     " does not carry its parity for tile column " + str(up.other));
        bits = source;
      }
      map_ram->write(address, bits);
      up.done = std::string(damage_name(up.damage)) + " in pooled map word " + str(address) + " (" + before + " to " +
                row_hex(bits) + ")" + (flipped >= 0 ? ", bit " + str(flipped) : std::string()) +
                (up.damage == Damage::Misplaced ? ", copied from tile column " + str(up.other) : std::string());
    }
  };

  const Damage kinds[] = {Damage::Flip, Damage::Stale, Damage::Misplaced};
  int upsets = 0, discarded = 0;
  int pending_pool = 0, pending_sums = 0;
  uint32_t frame = 0;
  for (int round = 0; round < 12; ++round, ++frame) {
    std::vector<Upset> plan;
    FrameOptions opt;
    const bool clean = round % 4 == 3;
    const bool cut = round == 6;
    if (!clean) {
      for (int v = 0; v < kParityHeight; ++v) {
        const Damage kind = kinds[(round + v) % 3];
        const int u = round % 4 == 2 ? 3 : static_cast<int>(rng() % 4);
        if (round % 2 == 0 || cut) {
          Upset up;
          line_memory_upset(up, kind, u, v, rng() % 2);
          plan.push_back(up);
        }
        if (round % 2 == 1 || round % 4 == 2) {
          // the tile of a line memory upset gets a map upset too
          Upset up;
          map_upset(up, kinds[(round + v + 1) % 3], round % 4 == 2 ? 3 : 3 + static_cast<int>(rng() % 5), v);
          plan.push_back(up);
        }
        {
          // and a pending store upset, the pooled bits and the running sums in turn
          Upset up;
          pending_upset(up, kinds[(round + v + 2) % 3], round % 4 == 2 ? 3 : static_cast<int>(rng() % 4), v,
                        (round + v) % 2 == 1);
          plan.push_back(up);
        }
      }
    }
    if (cut) {
      // the second row is cut short after its damage
      for (Upset& up : plan)
        if (up.v == 1 && up.store != Store::Map) up.line = std::min(up.line, 10);
      plan.erase(
          std::remove_if(plan.begin(), plan.end(), [](const Upset& up) { return up.v == 1 && up.store == Store::Map; }),
          plan.end());
      for (Upset& up : plan)
        if (up.store != Store::Map) up.when = static_cast<uint64_t>(kTileW * up.v + up.line) * w + kLineMemoryAt;
      opt.defect = Defect::ShortLine;
      opt.defect_x = 40;
      opt.defect_y = kTileW + 12;
    }
    for (const Upset& up : plan) {
      if (cut && up.v == 1) {
        ++discarded;
        continue;
      }
      damaged.insert(std::make_tuple(frame, up.u, up.v));
      if (up.store == Store::Pending) ++(up.sums ? pending_sums : pending_pool);
    }
    std::sort(plan.begin(), plan.end(), [](const Upset& a, const Upset& b) { return a.when < b.when; });

    const Image& img = scenes[round % 3];
    bench.wait_until([&] { return bench.pixels_idle(0); }, 100000, "the previous frame");
    bench.run(300);
    const uint64_t base = bench.accepted(0);
    send(bench, 0, img, opt);
    if (kChannels > 1) send(bench, 1, img);
    for (Upset& up : plan) {
      const uint64_t in_frame = std::min(up.when, frame_pixels);
      bench.wait_until([&] { return bench.accepted(0) >= base + in_frame; }, 100000, "the frame's pixels");
      bench.require(bench.accepted(0) == base + in_frame, "stimulus: the frame's pixels came with bubbles");
      if (up.when > frame_pixels) bench.run(up.when - frame_pixels);
      apply(up);
      ++upsets;
      bench.note("frame " + str(frame) + ", tile (" + str(up.u) + ", " + str(up.v) + "): " + up.done);
    }
  }
  bench.wait_until([&] { return bench.pixels_idle(); }, 100000, "the last frame");
  finish(bench);
  for (int c = 0; c < std::min(kChannels, 2); ++c) readback_touched(bench, c);
  finish(bench);

  int invalid_seen = 0;
  for (const auto& t : bench.model().trace(0)) invalid_seen += t.encoder_invalid;
  const uint32_t counted = bench.apb_read(enc_reg(0, kEncErrors)) & 0xFFFF;
  std::printf("encoder_parity: %d upsets (%d pooled bits and %d running sums in the pending store), %zu damaged "
              "tiles, %d in a discarded row, %d tiles invalid in the model, ENC_ERRORS.PARITY %u\n",
              upsets, pending_pool, pending_sums, damaged.size(), discarded, invalid_seen, counted);
  bench.require(pending_pool > 0 && pending_sums > 0, "stimulus: both pending store fields must be damaged");
  bench.require(static_cast<size_t>(invalid_seen) == damaged.size() && invalid_seen > 10,
                "stimulus: " + str(invalid_seen) + " of " + str(damaged.size()) + " damaged tiles reached the model");
  bench.require((bench.apb_read(kErrStatus) & kEncoderCause) != 0, "ENCODER cause not set");
  if (kChannels > 1)
    bench.require((bench.apb_read(enc_reg(1, kEncErrors)) & 0xFFFF) == 0, "channel 1 counted parity errors");
}

// ---------------------------------------------------------------------------
// Upsets in the encoder's TMR registers

namespace {

// The encoder's own TMR registers, below each channel's mlg_encoder
const char* const kEncoderTmr[] = {"u_trow_tmr", "u_half_tmr", "u_conv2.u_tile_tmr", "u_conv2.u_row_tmr",
                                   "u_weights.u_bad_tmr"};

// The encoder block's TMR registers of a channel sit in the host's register
// file of that channel; the words name the fields that must be among them
const char* const kEncoderBlockWords[] = {"kernel", "thresh", "seed", "row"};

bool in_encoder_block(const std::string& name, int ch) {
  return name.find(".g_channel[" + std::to_string(ch) + "].u_encregs.") != std::string::npos;
}

}  // namespace

// One copy of one of the encoder's TMR registers is flipped at a time while
// every channel streams frames: the tile-row count, the accumulating half,
// conv2's tile counter and row bit, the bad-row mask, and the encoder block's
// conv1 kernels and thresholds, WEIGHT_SEED and WEIGHT_ROW. The vote must hide
// every upset, TMR_FIXES must count each one and the TMR cause must be set,
// and every packet, counter and filter word must match the model.
HARNESS_TEST(encoder_tmr_upset, 1500000) {
  start(bench);
  auto& rng = bench.rng();
  bench.write_ok(kErrEnable, kTmrCause);
  TmrAccess tmr;

  std::vector<int> regs;
  std::string missing;
  for (int c = 0; c < kChannels; ++c)
    for (const char* leaf : kEncoderTmr) {
      const std::vector<int> found = tmr.find(".gen_channel[" + str(c) + "].u_encoder." + leaf);
      if (found.size() == 1)
        regs.push_back(found[0]);
      else
        missing += " channel " + str(c) + " " + leaf;
    }
  bench.require(missing.empty(), "TMR registers not reachable:" + missing);
  std::vector<int> block;
  std::string block_names;
  for (int c = 0; c < kChannels; ++c) {
    std::string names;
    for (int r = 0; r < tmr.registers(); ++r)
      if (in_encoder_block(tmr.name(r), c)) {
        block.push_back(r);
        names += " " + tmr.name(r).substr(tmr.name(r).rfind("u_encregs."));
      }
    for (const char* word : kEncoderBlockWords)
      bench.require(names.find(word) != std::string::npos,
                    "no TMR register of channel " + str(c) + "'s encoder block named for its " + word + ":" + names);
    if (c == 0) block_names = names;
  }
  regs.insert(regs.end(), block.begin(), block.end());

  ChannelSetup s;
  s.width = 8;
  s.height = 3;
  s.token_rate = 0xFFFF;
  s.token_depth = 0xFFFF;
  for (int c = 0; c < kChannels; ++c) setup_channel(bench, c, s);
  std::vector<Image> scenes;
  for (int i = 0; i < 3; ++i) scenes.push_back(scene_image(rng, 128, 48));

  std::vector<int> flips(regs.size(), 0);
  int total = 0;
  for (int round = 0; round < 6; ++round) {
    for (int c = 0; c < kChannels; ++c)
      for (int f = 0; f < 3; ++f) send(bench, c, (f + round + c) % 4 == 3 ? random_image(rng, 128, 48) : scenes[f]);
    size_t next = static_cast<size_t>(rng() % regs.size());
    while (!bench.pixels_idle()) {
      const size_t i = next++ % regs.size();
      tmr.flip(regs[i], static_cast<int>(rng() % 3), static_cast<int>(rng() % tmr.width(regs[i])));
      bench.model().tmr_fix();
      ++flips[i];
      ++total;
      bench.run(4 + rng() % 120);
    }
    finish(bench);
  }
  for (size_t i = 0; i < regs.size(); ++i)
    bench.require(flips[i] > 0, "stimulus: " + tmr.name(regs[i]) + " never upset");
  for (int c = 0; c < kChannels; ++c) readback_touched(bench, c);
  finish(bench);
  bench.require((bench.apb_read(kErrStatus) & kTmrCause) != 0, "TMR cause not set");
  std::printf("encoder_tmr_upset: %d upsets in %zu registers, %zu of them in the encoder blocks, channel 0's:%s\n",
              total, regs.size(), block.size(), block_names.c_str());
}

}  // namespace harness
