// Transaction-level reference model of mlg_core, fed with port observations
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "tile_features.h"
#include "filter_memory.h"

namespace mlg {

constexpr int kPacketBytes = 104;
constexpr int kPacketWords = kPacketBytes / 4;
constexpr int kTopN = 16;
constexpr int kHistBins = 10;
constexpr int kDeadEntries = 16;
constexpr int kDecisionDelay = 2;
constexpr uint32_t kIdValue = 0x4D4C4741;

// The watchdog fires in the cycle after the count reaches WATCHDOG, so the
// abort is at edge L + WATCHDOG + 1 for a last pixel accepted at edge L. A
// pixel accepted at that edge is handled after the abort.
constexpr uint64_t kWatchdogOffset = 1;

struct Build {
  int channels = 4;
  int bank_depth = 4096;
  int total_words() const { return bank_depth * kBanks; }
  int log2_depth() const { return bank_depth > 1024 ? 12 : 10; }
};

// Three-valued answer for outcomes that depend on timing the model leaves free
enum class Tri { No, Yes, Either };

struct Expect {
  uint32_t value = 0;
  uint32_t mask = 0;  // bits the model can predict
};

struct FrameCfg {
  bool learn = false;
  bool aging = false;
  bool swap = false;
  int lthresh = 9;
  int satlim = 256;
  int novelty = 8;
  int trig_on = 16;
  int trig_off = 8;
  int period = 0;
};

struct TopEntry {
  int score = 0;
  int bright = 0;
  int col = 0;
  int row = 0;
  bool valid = false;
};

struct Record {
  std::array<uint32_t, kHistBins> hist{};
  std::array<TopEntry, kTopN> top{};
  int top_count = 0;
  int tiles = 0;
  bool aborted = false;
  bool trigger = false;
  bool watchdog = false;
  bool overrun = false;
};

struct Summary {
  uint32_t frame_no = 0;
  uint64_t end_edge = 0;  // last pixel, aborting pixel or watchdog
  uint64_t decision_edge = 0;
  int decision = -1;  // 1 send, 0 token drop, -1 not yet taken
  Record rec;
  int degraded = 0;  // -1 when the test made it timing dependent
  bool bp_dropped = false;
  bool packet_seen = false;
};

// One tile as the model scored it, for debugging and directed tests
struct TileTrace {
  uint32_t frame_no = 0;
  int col = 0;
  int row = 0;
  TileFeatures features;
  BandHash hash;
  int score = 0;
  bool invalid = false;
  bool encoder_invalid = false;  // parity error or uncorrectable weight row
  bool inserted = false;
  int active_half = 0;
  bool shadow_on = false;
  std::vector<int> insert_words;  // word addresses written by the insert
};

struct AxiBeat {
  uint64_t data = 0;
  int resp = 0;
};

struct ObservedPacket {
  std::array<uint8_t, kPacketBytes> bytes{};
  uint64_t first_edge = 0;
  uint64_t last_edge = 0;
};

std::array<uint8_t, kPacketBytes> build_packet(const Summary& s, int apid, int channel, uint32_t seq,
                                               uint32_t token_drops, uint32_t bp_drops);

// Slot table, slot s in bits 4s+3:4s
constexpr int kSlots = 16;
constexpr int kOwnerScrub = 4;
constexpr int kOwnerHost = 5;
constexpr uint64_t kResetSlotTable = 0x3210543210543210ull;
// Every channel of the build owns a slot in any six in a row, the scrubber
// at least one and the host one or two, and no owner has two slots closer
// than three round the wheel
bool slot_table_legal(uint64_t table, int channels);
// Largest distance in slots between consecutive slots of one owner (G), 0
// when the owner has none
int slot_table_gap(uint64_t table, int owner);

// What happened to a frame that ingest or the encoder could not queue. Both
// depend on memory timing, so a test that provokes them tells the model, frame
// by frame, what it saw.
struct FlightOracle {
  // frame counts the frame starts of the channel since reset, from 0; edge is
  // the acceptance of pixel (W - 1, 15)
  std::function<bool(uint32_t frame, uint64_t edge)> limit_drop;
  std::function<bool(uint32_t frame, int tile_row, uint64_t edge)> encoder_overrun;
  // Tiles that the test made invalid with a parity error inside the encoder
  std::function<bool(uint32_t frame, int tile_col, int tile_row)> encoder_invalid;
};

// The host port registers the units' busy flags, so STATUS and the lock
// checks of a write see them this many edges late
constexpr uint64_t kHostFlagDelay = 1;

// Bounds of the weight memory logic, in cycles
constexpr uint64_t kWeightCmdCycles = 8;
constexpr uint64_t kWeightFillCycles = 80;
constexpr uint64_t kWeightWalkCycles = 8192;
constexpr int kWeightDataRegs = 5;

// One stored weight row: data bits 151:0 and check bits 160:152
struct WeightWord {
  Conv2Row data;
  uint16_t check = 0;
};

class TokenBucket {
 public:
  void reset(uint32_t depth, uint64_t edge);
  // Produce the level of the cycle that ends at edge target, applying the
  // updates of all earlier edges with the settings in force.
  void run_to(uint64_t target);
  void set(uint64_t edge, bool enabled, uint32_t rate, uint32_t depth);
  void push_decision(uint64_t edge, Summary* summary);
  uint64_t level() const { return level_; }
  uint64_t at() const { return at_; }

 private:
  uint64_t level_ = 0;
  uint64_t at_ = 0;
  bool enabled_ = false;
  uint64_t rate_ = 0;
  uint64_t cap_ = 0;
  std::deque<std::pair<uint64_t, Summary*>> pending_;
};

class Model {
 public:
  explicit Model(Build build);

  const Build& build() const { return build_; }

  // Reset and time
  void reset(uint64_t edge);
  void sync(uint64_t edge);
  void set_init_done(bool done);
  void set_init_either() { init_done_ = Tri::Either; }
  bool init_done_known_false() const { return init_done_ == Tri::No; }
  bool init_done_known() const { return init_done_ == Tri::Yes; }
  void quiesce(uint64_t edge);
  // The harness saw the channel idle (not busy, not clearing)
  void channel_idle(int ch);
  bool quiet() const { return quiet_; }

  // Port observations
  void pixel(uint64_t edge, int ch, uint16_t data, bool sof, bool eol, bool last);
  void apb_write(uint64_t edge, uint32_t addr, uint32_t data, bool seen_slverr);
  Expect apb_expect(uint32_t addr) const;
  void apb_read(uint64_t edge, uint32_t addr, uint32_t seen);
  void packet(const ObservedPacket& p);
  int axi_write(uint64_t edge, uint32_t addr, int len, int size, int burst, const std::vector<uint64_t>& data,
                const std::vector<uint8_t>& strb);
  std::vector<AxiBeat> axi_read(uint64_t edge, uint32_t addr, int len, int size, int burst);
  bool axi_burst_bad(uint32_t addr, int len, int size, int burst) const;

  // SRAM upsets and the scrubber
  void flip(int bank, int row, int bit);
  // The scrubber visited every word once (the test waited for a whole pass);
  // corrected counts go to scrub_corrected_, which tests check with bounds.
  void scrub_pass();
  void set_degraded_uncertain(int ch, bool uncertain);
  // An upset that met an insert RMW of channel ch on word addr. The model
  // applied the insert when it scored the tile, so the test says where the
  // upset fell against the RMW's read and write-back; prior is the word's
  // data before the insert.
  enum class RmwPoint { BeforeRead, BeforeWrite, AfterWrite };
  void insert_upset(int ch, int addr, uint64_t prior, const std::vector<int>& bits, RmwPoint point);
  // A TMR vote corrected one disagreeing copy
  void tmr_fix();

  // Weight memory upsets: bit 0..151 data, 152..160 check bits. Every
  // upset is found by a reader within the walk bound, so counts and the
  // ERROR status are checked once that bound has passed, or earlier once the
  // test has seen the upset found (weight_settle).
  void weight_flip(int ch, int row, int bit);
  void weight_settle(int ch);
  bool weight_settled(int ch) const { return now_ >= chan_[ch].weight_settle_at; }
  uint64_t weight_settle_edge(int ch) const { return chan_[ch].weight_settle_at; }
  // What the weight SRAM of the channel should hold once every found row is
  // written back
  const WeightWord& weight_stored(int ch, int row) const { return chan_[ch].weight_mem[row]; }
  bool weight_row_bad(int ch, int row) const { return (chan_[ch].weight_bad >> row) & 1; }
  // The weights conv2 uses: conv1 registers and the decoded rows
  EncoderWeights encoder_weights(int ch) const;
  // STATUS.WEIGHT_BUSY may be set (a fill or command may still run)
  Tri weight_busy(int ch) const;
  // No weight upset of any channel waits to be found
  bool weights_quiet() const;

  // Frames in flight and encoder overruns; the oracle survives a reset
  void set_flight_oracle(int ch, FlightOracle oracle);
  uint64_t slot_table() const { return slot_table_; }
  // Whether a write of CTRL of channel ch would be refused now
  Tri ctrl_refused(int ch, uint32_t data) const;

  // Drop accounting at the end of a test: every summary without a packet
  // is a token drop or, if a packet could still be in the buffer, a
  // backpressure drop.
  void finish_packets(uint64_t edge);

  // Errors found so far
  const std::vector<std::string>& errors() const { return errors_; }
  void error(const std::string& text);

  // Introspection for tests
  const Memory& memory() const { return mem_; }
  Memory& memory_mut() { return mem_; }
  const std::vector<TileTrace>& trace(int ch) const { return chan_[ch].trace; }
  const std::deque<Summary>& summaries(int ch) const { return chan_[ch].summaries; }
  uint32_t records(int ch) const { return chan_[ch].records; }
  uint32_t packets_seen(int ch) const { return chan_[ch].seq_seen; }
  uint32_t bp_drops(int ch) const { return chan_[ch].bp_drops; }
  uint32_t token_drops(int ch) const { return chan_[ch].token_drops; }
  uint64_t token_level(int ch) const { return chan_[ch].bucket.level(); }
  int partition_first_word(int ch) const;
  int partition_words(int ch) const;
  bool channel_enabled(int ch) const { return chan_[ch].enable; }
  bool in_frame(int ch) const { return chan_[ch].state == Ingest::InFrame; }
  // No hold-off, deferred swap or pending request
  bool aging_idle(int ch) const {
    return chan_[ch].holdoff == 0 && !chan_[ch].swap_deferred && !chan_[ch].swap_pending;
  }
  int frame_y(int ch) const { return chan_[ch].y; }
  uint32_t scrub_corrected() const { return scrub_corrected_; }
  uint32_t scrub_uncorrectable() const { return scrub_uncorrectable_; }
  uint32_t irq_err_status() const { return irq_err_status_; }
  uint32_t irq_evt_status() const { return irq_evt_status_; }
  bool irq_error() const { return (irq_err_status_ & irq_err_enable_) != 0; }
  bool irq_event() const { return (irq_evt_status_ & irq_evt_enable_) != 0; }
  uint64_t pixels_accepted(int ch) const { return chan_[ch].pixels; }
  // Edge by which every tile of every complete tile row has been due
  uint64_t tiles_due_by() const;

 private:
  enum class Ingest { Idle, InFrame, Dropping };

  struct Channel {
    // configuration
    bool enable = false;
    bool learn = false;
    bool aging = false;
    bool swap_pending = false;
    int period = 0;
    int width = 16;
    int height = 16;
    int part_base = 0;
    int part_size = 0;
    uint32_t hash_seed = 0;
    int bands = 8;
    int k = 4;
    int sat_level = 0xFFF;
    int fill = 0;
    int lthresh = 9;
    int satlim = 256;
    int novelty = 8;
    int trig_on = 16;
    int trig_off = 8;
    uint32_t token_rate = 0x100;
    uint32_t token_depth = 1024;
    int apid = 0;
    uint32_t watchdog = 0x100000;
    std::array<uint32_t, kDeadEntries> dead{};

    // encoder block
    std::array<uint16_t, kConv1Filters> kernel{};
    std::array<uint32_t, kConv1Filters> t1{};  // 21-bit field as written
    uint32_t weight_seed = 0;
    int weight_row = 0;
    std::array<uint32_t, kWeightDataRegs> weight_data{};
    bool read_error = false;
    std::array<WeightWord, kConv2Filters> weight_mem{};
    uint64_t weight_bad = 0;
    uint32_t weight_corrected = 0, weight_uncorrectable = 0, parity_errors = 0;
    // a fill or command may run up to this edge, and a READ load WEIGHT_DATA
    uint64_t weight_busy_until = 0;
    uint64_t weight_read_until = 0;
    // rows with upsets not yet decoded, and the edge of their last upset
    uint64_t weight_upset_rows = 0;
    uint64_t weight_upset_edge = 0;
    // counts and ERROR are certain from this edge on; rows upset since
    // the counts were last certain
    uint64_t weight_settle_at = 0;
    uint64_t weight_open_rows = 0;
    // a row was rewritten before its upset was certainly found
    bool weight_count_unknown = false;

    // counters
    uint32_t short_lines = 0, long_lines = 0, missing_sof = 0, sof_in_frame = 0, early_eof = 0, late_eof = 0;
    uint32_t overruns = 0, watchdogs = 0, records = 0, aborted = 0, scored = 0, inserted = 0;
    uint32_t sent = 0, token_drops = 0, bp_drops = 0;
    uint32_t lookup_corr = 0, lookup_unc = 0, insert_corr = 0, insert_unc = 0;
    uint32_t swaps = 0, deferred = 0;

    // persistent state
    int active_half = 0;
    bool degraded = false;
    bool degraded_uncertain = false;
    bool trigger = false;
    bool shadow_on = false;
    Tri busy_after_disable = Tri::No;
    Tri clearing = Tri::No;
    uint64_t clearing_until = 0;  // a clear of P words cannot end sooner

    // ingest
    Ingest state = Ingest::Idle;
    uint32_t frame_starts = 0;
    int x = 0;
    int y = 0;
    int frame_w = 16;
    int frame_h = 16;
    FrameCfg frame_cfg;
    uint64_t last_accept = 0;
    uint64_t pixels = 0;
    uint64_t last_row_due = 0;
    uint16_t prev_out = 0;
    std::vector<uint16_t> row_pixels;  // 16 lines of the current tile row
    std::vector<uint8_t> row_sat;

    // encoder to scorer
    bool boundary_pending = true;
    uint32_t records_emitted = 0;
    Record rec;
    int trig_count = 0;

    // aging
    int holdoff = 0;
    int frames_since_swap = 0;
    bool swap_deferred = false;

    // telemetry
    TokenBucket bucket;
    std::deque<Summary> summaries;
    size_t decided = 0;
    size_t next_summary = 0;
    uint32_t seq_seen = 0;
    uint64_t last_packet_end = 0;
    bool have_packet = false;

    std::vector<TileTrace> trace;
  };

  // ingest, encoder and downstream
  void check_watchdog(int ch, uint64_t edge);
  void settle(int ch);
  void start_frame(int ch);
  void check_pixel(int ch, uint64_t edge, uint16_t data, bool eol, bool last);
  void malformed(int ch, int kind);
  void abort_frame(int ch, uint64_t edge, bool watchdog);
  void end_frame(int ch, uint64_t edge);
  void tile_row_done(int ch);
  void learn_boundary(int ch);
  void process_tile(int ch, int col, int row, const TileFeatures& f, bool encoder_invalid);
  void process_marker(int ch, uint64_t edge, bool aborted, bool watchdog, bool overrun = false);
  int half_row(int ch, int half, uint32_t idx) const;

  // registers
  void write_channel(uint64_t edge, int ch, uint32_t offset, uint32_t data, bool seen_slverr);
  void write_global(uint32_t offset, uint32_t data, bool seen_slverr);
  Expect read_channel(int ch, uint32_t offset) const;
  Expect read_global(uint32_t offset) const;
  Tri channel_busy(int ch) const;
  bool resolve(Tri refused, bool seen_slverr, uint32_t addr, uint32_t data);
  // Aligned and inside the memory; overlap says whether it meets the
  // partition of another channel that is enabled or busy
  bool partition_usable(int ch, Tri* overlap) const;
  void set_err(int cause);
  void update_bucket_settings(uint64_t edge, int ch);
  void count_ecc(Ecc status, uint32_t* corrected, uint32_t* uncorrectable);
  void write_encoder(uint64_t edge, int ch, uint32_t offset, uint32_t data, bool seen_slverr);
  Expect read_encoder(int ch, uint32_t offset) const;
  void weight_command(uint64_t edge, int ch, uint32_t command);
  void weight_rewrite(int ch, uint64_t rows);
  void decode_weight_upsets(int ch);

  Build build_;
  Memory mem_;
  std::vector<Channel> chan_;
  std::vector<std::string> errors_;
  uint64_t now_ = 0;
  bool quiet_ = true;
  Tri init_done_ = Tri::No;

  // global registers; SLOT_TABLE0 reads the next low half, SLOT_TABLE1 the
  // high half of the table in use
  uint32_t slot_next_low_ = 0;
  uint64_t slot_table_ = kResetSlotTable;
  uint32_t scrub_interval_ = 32;
  bool scrub_enable_ = true;
  uint32_t irq_err_status_ = 0, irq_err_enable_ = 0, irq_evt_status_ = 0, irq_evt_enable_ = 0;
  uint32_t scrub_corrected_ = 0, scrub_uncorrectable_ = 0;
  uint32_t host_corr_ = 0, host_unc_ = 0, axi_errors_ = 0;
  uint64_t flips_ = 0;
  uint32_t tmr_fixes_ = 0;

  // test control, kept across resets
  std::vector<FlightOracle> oracle_;
};

}  // namespace mlg
