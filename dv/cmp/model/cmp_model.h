// Transaction-level reference model of mlg_cmp_core, fed with the accepted
// beats, register writes and output handshakes seen at the ports
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "cmp_coding.h"

namespace cmp {

constexpr uint32_t kIdValue = 0x4D4C4743;
constexpr int kChannels = 4;
constexpr int kRingWords = 512;
constexpr int kQueueEntries = 8;
constexpr int kDropKinds = 9;
constexpr int kSeqModulo = 16384;

enum Drop : int {
  kDropNoDescriptor = 0,
  kDropDescInTile = 1,
  kDropEarlyLast = 2,
  kDropMissingLast = 3,
  kDropLastOnDescriptor = 4,
  kDropReserved = 5,
  kDropPixelRange = 6,
  kDropChannelOff = 7,
  kDropDisabled = 8,
};

enum ErrCause : int {
  kErrMalformed = 0,
  kErrCorrected = 1,
  kErrUncorrectable = 2,
  kErrParity = 3,
  kErrTmr = 4,
  kErrPoisoned = 5,
  kErrOverrun = 6,
};
enum EvtCause : int { kEvtHoldoff = 0, kEvtPacket = 1 };

// Register offsets
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegChannelMask = 0x008,
  kRegStatus = 0x00C,
  kRegApid0 = 0x010,
  kRegHoldoffLimit = 0x020,
  kRegErrStatus = 0x030,
  kRegErrEnable = 0x034,
  kRegEvtStatus = 0x038,
  kRegEvtEnable = 0x03C,
  kRegTilesAccepted = 0x040,
  kRegPacketsSent = 0x044,
  kRegWordsSent = 0x048,
  kRegRingCorrected = 0x04C,
  kRegRingUncorrectable = 0x050,
  kRegPoisoned = 0x054,
  kRegParityErrors = 0x058,
  kRegTmrFixes = 0x05C,
  kRegOverruns = 0x060,
  kRegHoldoffs = 0x064,
  kRegDrop0 = 0x080,
  kRegSeqCount0 = 0x0C0,
};

// SECDED of a ring word: 32 data bits and 7 check bits
uint8_t ring_check_bits(uint32_t data);
// 0 clean, 1 single error, 2 uncorrectable
int ring_syndrome_class(uint32_t data, uint8_t check);

enum class InputState { Disabled, Waiting, Idle, InTile };

// A tile whose last beat was accepted, waiting for its packet
struct Pending {
  uint64_t serial = 0;  // tiles accepted since reset, from 0
  Tile tile;
  Code code;
  uint16_t crc = 0;
  int ring_start = 0;
  uint64_t last_beat_edge = 0;
  // Faults injected while it waited
  std::map<int, uint64_t> ring_flips;  // code word index to flipped bits (38:32 check, 31:0 data)
  int parity_block = -1;               // block coded from a store that failed parity
  std::array<uint16_t, 16> parity_values{};
  bool entry_parity = false;  // a queue entry field failed parity
};

struct ExpectedPacket {
  uint64_t serial = 0;
  uint64_t last_beat_edge = 0;
  int channel = 0;
  Tile tile;
  std::vector<uint32_t> words;
  bool poisoned = false;
  int corrected = 0;      // words with a single error found at sending or by the walk
  int uncorrectable = 0;  // words sent uncorrectable
  int parity = 0;         // parity errors behind the packet
  int option_counts[kOptions] = {};
  int zero_runs_inner = 0;  // runs ended by a nonzero block
  int zero_runs_end = 0;    // runs ended by the tile end
};

// A register read that the model can predict, in the bits of mask
struct Expect {
  uint32_t value = 0;
  uint32_t mask = 0;
};

class Model {
 public:
  Model();

  void reset();

  // Events at one clk edge, in this order: the accepted beat, then the
  // register write that completes there
  void beat(uint64_t edge, const Beat& beat);
  void write(uint32_t addr, uint32_t data);
  // Output side: the first word of the next packet is presented (the APID
  // and sequence count are fixed here), and the last word is accepted
  ExpectedPacket start_packet();
  void packet_sent(const ExpectedPacket& packet);
  // One clk edge as the core sees the output handshake, for the hold-off
  // count; frozen while W_SAFE forces the handshakes
  void holdoff_edge(bool tvalid, bool tready, bool forced);

  // Faults. Ring addresses are those of tiles that wait, see ring_owner.
  bool ring_owner(int addr, size_t& pending_index, int& word) const;
  void ring_flip(int addr, uint64_t bits);
  // The walk or the sender found and fixed a single error at addr
  void ring_scrubbed(int addr);
  void block_parity_error(size_t pending_index, int block, const std::array<uint16_t, 16>& stored);
  void tmr_fix(int count = 1);

  // Register expectations; counters and causes only hold once the block is
  // quiet and every event has reached its counter
  Expect read(uint32_t addr) const;
  bool irq_error() const;
  bool irq_event() const;

  InputState input_state() const { return state_; }
  bool enabled() const { return enable_; }
  uint16_t apid(int channel) const { return apid_[channel]; }
  uint32_t counter(uint32_t addr) const;
  const std::deque<Pending>& pending() const { return pending_; }
  bool tile_open() const { return state_ == InputState::InTile; }
  int open_beat() const { return next_beat_; }
  uint64_t tiles_accepted() const { return serial_; }
  int ring_write_pointer() const { return ring_wp_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  void count(uint32_t addr, uint32_t n = 1);
  void drop(int kind);
  void check_descriptor(const Beat& beat);

  // registers
  bool enable_ = false;
  uint32_t channel_mask_ = 0xF;
  std::array<uint16_t, kChannels> apid_{};
  uint32_t holdoff_limit_ = 0;
  uint32_t err_status_ = 0, err_enable_ = 0, evt_status_ = 0, evt_enable_ = 0;
  std::map<uint32_t, uint32_t> counters_;
  std::array<uint32_t, kChannels> seq_{};

  // input
  InputState state_ = InputState::Disabled;
  Tile open_;
  int next_beat_ = 0;

  // tiles and packets
  uint64_t serial_ = 0;
  int ring_wp_ = 0;
  std::deque<Pending> pending_;

  // hold-off
  uint32_t holdoff_count_ = 0;
  bool holdoff_reached_ = false;

  std::vector<std::string> errors_;
};

// The start-flag rule of a packet receiver: words are collected from a
// first word to a last word, and an open packet is dropped when another
// first word arrives
class Receiver {
 public:
  // Returns true when words now holds a whole packet
  bool word(uint32_t data, bool first, bool last);
  const std::vector<uint32_t>& packet() const { return done_; }
  bool open() const { return !words_.empty(); }
  void clear_open() { words_.clear(); }
  uint64_t dropped() const { return dropped_; }
  const std::vector<uint32_t>& last_dropped() const { return last_dropped_; }
  const std::vector<uint32_t>& open_words() const { return words_; }

 private:
  std::vector<uint32_t> words_;
  std::vector<uint32_t> done_;
  std::vector<uint32_t> last_dropped_;
  uint64_t dropped_ = 0;
};

}  // namespace cmp
