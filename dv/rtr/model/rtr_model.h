// Transaction-level reference model of mlg_rtr_core, fed with the words each
// input accepted, the register writes and the handshakes of each output
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace rtr {

constexpr uint32_t kIdValue = 0x4D4C4752;
constexpr int kMaxInputs = 4;
constexpr int kMaxOutputs = 2;
constexpr int kQueueEntries = 16;
constexpr int kRoutes = 16;
constexpr int kDropKinds = 10;
constexpr int kMinWords = 2;
constexpr int kMaxWordsCap = 256;
constexpr uint32_t kQuantumReset = 256;
constexpr uint16_t kIdleApid = 0x7FF;
constexpr uint64_t kNever = ~uint64_t{0};

enum Drop : int {
  kDropNoStart = 0,
  kDropCut = 1,
  kDropVersion = 2,
  kDropLength = 3,
  kDropEarlyLast = 4,
  kDropMissingLast = 5,
  kDropDisabled = 6,
  kDropIdle = 7,
  kDropUnrouted = 8,
  kDropUnpermitted = 9,
};
const char* drop_name(int kind);

enum ErrCause : int {
  kErrMalformed = 0,
  kErrUnrouted = 1,
  kErrCorrected = 2,
  kErrUncorrectable = 3,
  kErrTmr = 4,
  kErrPoisoned = 5,
};

enum Reg : uint32_t {
  kRegId = 0x000,
  kRegInEnable = 0x004,
  kRegOutEnable = 0x008,
  kRegStatus = 0x00C,
  kRegMaxWords0 = 0x010,
  kRegHoldoff0 = 0x020,
  kRegDefaultRoute = 0x028,
  kRegBuild = 0x02C,
  kRegErrStatus = 0x030,
  kRegErrEnable = 0x034,
  kRegEvtStatus = 0x038,
  kRegEvtEnable = 0x03C,
  kRegQuantum0 = 0x040,
  kRegCorrected = 0x060,
  kRegUncorrectable = 0x064,
  kRegTmrFixes = 0x068,
  kRegRoute0 = 0x100,
  kRegInputCounters0 = 0x200,
  kRegOutputCounters0 = 0x300,
};

inline uint32_t reg_max_words(int input) { return kRegMaxWords0 + 4 * input; }
inline uint32_t reg_holdoff(int output) { return kRegHoldoff0 + 4 * output; }
inline uint32_t reg_quantum(int input, int output) { return kRegQuantum0 + 8 * input + 4 * output; }
inline uint32_t reg_route_match(int entry) { return kRegRoute0 + 8 * entry; }
inline uint32_t reg_route_dest(int entry) { return kRegRoute0 + 8 * entry + 4; }
inline uint32_t reg_packets_in(int input) { return kRegInputCounters0 + 0x40 * input; }
inline uint32_t reg_words_in(int input) { return kRegInputCounters0 + 0x40 * input + 4; }
inline uint32_t reg_drop(int input, int kind) { return kRegInputCounters0 + 0x40 * input + 8 + 4 * kind; }
inline uint32_t reg_packets_out(int output) { return kRegOutputCounters0 + 0x20 * output; }
inline uint32_t reg_words_out(int output) { return kRegOutputCounters0 + 0x20 * output + 4; }
inline uint32_t reg_flushed(int output) { return kRegOutputCounters0 + 0x20 * output + 8; }
inline uint32_t reg_poisoned(int output) { return kRegOutputCounters0 + 0x20 * output + 12; }
inline uint32_t reg_flushes(int output) { return kRegOutputCounters0 + 0x20 * output + 16; }

inline uint32_t route_match(uint16_t apid, uint16_t mask, bool valid) {
  return (apid & 0x7FFu) | (uint32_t{mask & 0x7FFu} << 16) | (valid ? 0x80000000u : 0u);
}
inline uint32_t route_dest(uint32_t inputs, uint32_t outputs) { return (inputs & 0xF) | ((outputs & 3) << 8); }

struct Config {
  int inputs = 4;
  int outputs = 2;
  int ring_addr_w = 9;
  int ring_words() const { return 1 << ring_addr_w; }
  uint32_t input_mask() const { return (1u << inputs) - 1; }
  uint32_t output_mask() const { return (1u << outputs) - 1; }
};

// SECDED of a ring word: 64 data bits and 8 check bits
uint8_t ring_check(uint64_t data);
uint8_t ring_column(int bit);
// 0 clean, 1 single error, 2 uncorrectable
int ring_syndrome_class(uint64_t data, uint8_t check);
// Corrected data of a word with at most one error
uint64_t ring_correct(uint64_t data, uint8_t check);

// What an output must do with a queued packet
enum class Fate { Send, Either, Release };

// A well formed packet queued at an input
struct Packet {
  uint64_t serial = 0;  // per input, packets queued since reset
  int input = 0;
  std::vector<uint32_t> words;
  uint32_t dest = 0;
  uint64_t first_edge = 0;
  uint64_t last_edge = 0;
  // Ring words with injected upsets: stored bits 63:0 and 71:64 flipped
  std::map<int, std::pair<uint64_t, uint8_t>> flips;
  // Per output: the send rule, and whether it was begun, sent whole or cut
  std::array<Fate, kMaxOutputs> fate{};
  std::array<bool, kMaxOutputs> begun{};
  std::array<bool, kMaxOutputs> done{};
  std::array<uint64_t, kMaxOutputs> done_edge{};
  bool counted_poison = false;

  int ring_words() const { return static_cast<int>((words.size() + 1) / 2); }
  // Stored data of ring word w before upsets
  uint64_t pair(int w) const;
  bool poisoned() const;
  // The words as an output sends them: singles corrected, doubles as stored
  std::vector<uint32_t> sent_words() const;
};

// A register read that the model can predict, in the bits of mask
struct Expect {
  uint32_t value = 0;
  uint32_t mask = 0;
};

enum class Refusal { Accepted, Refused, Either };

enum class InputState { Disabled, Waiting, Idle, InPacket, Discarding };

class Model {
 public:
  explicit Model(const Config& config);
  const Config& config() const { return config_; }

  void reset();

  // Events of one clk edge, in this order: the words accepted at the inputs,
  // the register write that completes there, then end_edge, which decides
  // the routes of packets begun at this edge from the table after the write.
  void begin_edge(uint64_t edge);
  void word(int input, uint32_t data, bool first, bool last);
  // Whether the write is refused, decided from the state before it
  Refusal write_refusal(uint32_t addr, uint32_t data) const;
  void write(uint32_t addr, uint32_t data, bool refused);
  void end_edge();

  // Output side. The monitor names the packet it sees, and reports each
  // accepted word and the handshake as the core sees it for the hold-off.
  std::vector<Packet*> candidates(int output);
  void begin_packet(int output, Packet* packet);
  void output_word(int output);
  // Last word accepted: the packet is sent whole, also when the hold-off
  // limit met its last word on the port
  void end_packet(int output, Packet* packet);
  // A cut packet: its presented word was accepted after a flush
  void cut_packet(int output, Packet* packet);
  // Words of the packet on the port accepted so far
  size_t words_taken(int output) const { return taken_[output]; }
  void holdoff_edge(int output, bool tvalid, bool tready, bool forced);
  bool flushing(int output) const { return flushing_[output]; }
  uint64_t flush_edge(int output) const { return flush_edge_[output]; }
  // The presented word of a flushed output was accepted: it opens
  void flush_word_accepted(int output);

  // Faults
  // A packet that an output has begun may take only an upset in a word the
  // output has not read yet, which the test must make sure of
  void ring_flip(Packet* packet, int ring_word, uint64_t data_bits, uint8_t check_bits, bool begun_ok = false);
  void tmr_fix(int count = 1);

  // Queue and admission
  const std::deque<std::unique_ptr<Packet>>& queue(int input) const { return queues_[input]; }
  std::vector<Packet*> waiting(int output) const;
  std::vector<Packet*> waiting(int input, int output) const;
  // rin_tready before a first word, where the model is sure of it
  bool admission_certain_low(int input) const;
  bool admission_certain_high(int input) const;
  bool certainly_empty(int input) const;
  bool certainly_not_empty(int input) const;
  // At the end of traffic, once every queue is empty: unsent packets are
  // released, and any that had to be sent is an error
  void settle();

  // Registers and counters
  Expect read(uint32_t addr) const;
  uint32_t counter(uint32_t addr) const;
  bool irq_error() const { return (err_status_ & err_enable_) != 0; }
  bool irq_event() const { return (evt_status_ & evt_enable_) != 0; }
  InputState input_state(int input) const { return inputs_[input].state; }
  bool input_enabled(int input) const { return (in_enable_ >> input) & 1; }
  bool output_open(int output) const;
  int max_words(int input) const { return max_words_[input]; }
  uint32_t quantum(int input, int output) const { return quantum_[input][output]; }
  uint32_t holdoff(int output) const { return holdoff_[output]; }
  uint32_t holdoff_count(int output) const { return holdoff_count_[output]; }
  // Service bound B_io in cycles
  uint64_t service_bound(int input, int output) const;
  // Destination mask of a packet with this APID at this input, 0 for a drop
  uint32_t route(int input, uint16_t apid, int* drop) const;
  uint64_t packets_queued(int input) const { return inputs_[input].serial; }
  uint64_t edge() const { return edge_; }
  const std::vector<std::string>& errors() const { return errors_; }
  void error(const std::string& text) { errors_.push_back(text); }

 private:
  struct Input {
    InputState state = InputState::Disabled;
    std::vector<uint32_t> words;
    bool route_pending = false;
    uint16_t apid = 0;
    uint32_t dest = 0;
    int route_drop = -1;
    int length = 0;
    uint64_t first_edge = 0;
    uint64_t serial = 0;
    // edge until which the last reservation may still be held
    uint64_t reservation_until = 0;
    // room that ended packets and drops give back, and the edge by which
    // rin_tready shows it
    struct Return {
      uint64_t until = 0;
      int words = 0;
      int entries = 0;
    };
    std::deque<Return> returns;
  };

  void count(uint32_t addr, uint32_t n = 1);
  void drop(int input, int kind);
  void begin(int input, uint32_t data);
  void check_word(int input, uint32_t data, bool last);
  void queue_packet(int input);
  void update_closed(int output);
  void release_done();
  void retire(std::unique_ptr<Packet> packet);

  Config config_;
  uint64_t edge_ = 0;

  // registers
  uint32_t in_enable_ = 0, out_enable_ = 0;
  std::array<int, kMaxInputs> max_words_{};
  std::array<uint32_t, kMaxOutputs> holdoff_{};
  uint32_t default_route_ = 0;
  uint32_t err_status_ = 0, err_enable_ = 0, evt_status_ = 0, evt_enable_ = 0;
  std::array<std::array<uint32_t, kMaxOutputs>, kMaxInputs> quantum_{};
  std::array<uint32_t, kRoutes> route_match_{}, route_dest_{};
  std::map<uint32_t, uint32_t> counters_;

  std::array<Input, kMaxInputs> inputs_;
  std::array<std::deque<std::unique_ptr<Packet>>, kMaxInputs> queues_;

  // outputs
  std::array<bool, kMaxOutputs> flushing_{};
  std::array<uint64_t, kMaxOutputs> flush_edge_{};
  std::array<uint32_t, kMaxOutputs> holdoff_count_{};
  std::array<Packet*, kMaxOutputs> current_{};
  std::array<size_t, kMaxOutputs> taken_{};
  // packets that left their queue while a word of theirs is still held at a
  // port, kept until the next reset
  std::vector<std::unique_ptr<Packet>> held_;
  std::array<bool, kMaxOutputs> was_closed_{};
  std::array<uint64_t, kMaxOutputs> closed_change_{};
  // packets begun since the output closed, and the edge its last one ended
  std::array<int, kMaxOutputs> begun_closed_{};
  std::array<uint64_t, kMaxOutputs> last_end_{};

  std::vector<std::string> errors_;
};

// The start-flag rule of a packet receiver: words are kept from a first word
// to a last word, and an open packet is dropped when another first word
// arrives
class Receiver {
 public:
  // True when the word ends a whole packet
  bool word(uint32_t data, bool first, bool last);
  bool open() const { return !words_.empty(); }
  const std::vector<uint32_t>& packet() const { return done_; }
  uint64_t dropped() const { return dropped_; }

 private:
  std::vector<uint32_t> words_;
  std::vector<uint32_t> done_;
  uint64_t dropped_ = 0;
};

}  // namespace rtr
