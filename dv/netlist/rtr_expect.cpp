// Script and expected packets of the router's netlist test, taken from its reference model

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "rtr_model.h"
#include "rtr_packets.h"

namespace {

enum Op : uint32_t {
  kOpWrite = 1,
  kOpRead = 2,
  kOpPacket = 3,
  kOpWaitInputs = 4,
  kOpPackets = 5,
  kOpUpset = 6,
  kOpIdle = 7,
  kOpEnd = 8,
  kOpIrq = 9,
  kOpHold = 10,
};

constexpr int kUpsetBit = 0;
constexpr int kPacketsPerInput = 6;
constexpr int kBurstPackets = rtr::kQueueEntries + 4;
constexpr uint32_t kHeldCycles = 200;
// Edges of model time between register writes and after the traffic, so
// that its windows for closed outputs and releases have passed
constexpr uint64_t kSettleEdges = 200;

// Route table: one multicast APID, a range per output, and the default
// route for the rest
constexpr uint16_t kMulticastApid = 0x0A0;
constexpr uint16_t kOutputBase[rtr::kMaxOutputs] = {0x100, 0x200};
constexpr uint16_t kDefaultBase = 0x300;

struct Step {
  uint32_t op, a, b, c;
};

class Script {
 public:
  explicit Script(const rtr::Config& config) : config_(config), model_(config) {}

  void write(uint32_t addr, uint32_t data) {
    edge();
    if (model_.write_refusal(addr, data) != rtr::Refusal::Accepted) fail("the script writes a refused value");
    model_.write(addr, data, false);
    model_.end_edge();
    steps_.push_back({kOpWrite, addr, data, 0});
    check_model();
  }

  void read(uint32_t addr) {
    const rtr::Expect e = model_.read(addr);
    steps_.push_back({kOpRead, addr, e.value, e.mask});
  }

  void irq() { steps_.push_back({kOpIrq, model_.irq_error() ? 1u : 0u, model_.irq_event() ? 1u : 0u, 0}); }

  // Packets go to the input drivers in the order given, and the model sees
  // their words one per edge per input. With held_cycles the outputs take
  // nothing for that long after the packets are handed over, so that a
  // queue fills and its input is held off.
  void packets(const std::vector<std::vector<std::vector<uint32_t>>>& per_input, uint32_t held_cycles = 0) {
    if (held_cycles != 0) steps_.push_back({kOpHold, 1, 0, 0});
    std::vector<std::vector<rtr::Word>> words(per_input.size());
    for (size_t input = 0; input < per_input.size(); ++input)
      for (const auto& packet : per_input[input]) {
        const uint32_t first = static_cast<uint32_t>(input_words_.size());
        for (const rtr::Word& word : rtr::framed(packet)) {
          words[input].push_back(word);
          input_words_.push_back(word);
        }
        steps_.push_back({kOpPacket, static_cast<uint32_t>(input), first, static_cast<uint32_t>(packet.size())});
      }
    if (held_cycles != 0) {
      idle(held_cycles);
      steps_.push_back({kOpHold, 0, 0, 0});
    }
    steps_.push_back({kOpWaitInputs, 0, 0, 0});

    size_t position = 0;
    bool more = true;
    while (more) {
      more = false;
      edge();
      for (size_t input = 0; input < words.size(); ++input) {
        if (position >= words[input].size()) continue;
        const rtr::Word& word = words[input][position];
        model_.word(static_cast<int>(input), word.data, word.first, word.last);
        more = true;
      }
      model_.end_edge();
      ++position;
    }
    check_model();
    send();
  }

  void upset(uint32_t bit) {
    model_.tmr_fix();
    steps_.push_back({kOpUpset, bit, 0, 0});
    idle(4);
  }

  void idle(uint32_t cycles) { steps_.push_back({kOpIdle, cycles, 0, 0}); }

  void end() {
    steps_.push_back({kOpEnd, 0, 0, 0});
    model_.settle();
    check_model();
  }

  size_t packet_count() const { return index_.size(); }
  size_t word_count() const { return output_words_.size(); }

  // script.hex has four words per step, words.hex one input word per line
  // (first in bit 33, last in bit 32), packets.hex the expected output words
  // and index.hex five words per expected packet (output, input, first word
  // in packets.hex, length, poisoned), in each input's order at each output.
  void save(const std::string& dir) const {
    FILE* file = open(dir + "/script.hex");
    for (const Step& s : steps_) std::fprintf(file, "%08x %08x %08x %08x\n", s.op, s.a, s.b, s.c);
    std::fclose(file);
    file = open(dir + "/words.hex");
    for (const rtr::Word& w : input_words_)
      std::fprintf(file, "%01x%08x\n", (w.first ? 2u : 0u) | (w.last ? 1u : 0u), w.data);
    std::fclose(file);
    file = open(dir + "/packets.hex");
    for (uint32_t w : output_words_) std::fprintf(file, "%08x\n", w);
    std::fclose(file);
    file = open(dir + "/index.hex");
    for (const Index& i : index_)
      std::fprintf(file, "%08x\n%08x\n%08x\n%08x\n%08x\n", i.output, i.input, i.first, i.words, i.poisoned);
    std::fclose(file);
  }

  [[noreturn]] static void fail(const std::string& text) {
    std::fprintf(stderr, "rtr_expect: %s\n", text.c_str());
    std::exit(1);
  }

 private:
  struct Index {
    uint32_t output, input, first, words, poisoned;
  };

  void edge() { model_.begin_edge(++edge_); }

  void idle_edges(uint64_t count) {
    for (uint64_t k = 0; k < count; ++k) {
      edge();
      model_.end_edge();
    }
  }

  // Every output sends what the model offers it, one word per edge. Only
  // the order within an input is fixed, so the testbench matches packets of
  // different inputs at their first word.
  void send() {
    idle_edges(kSettleEdges);
    for (int output = 0; output < config_.outputs; ++output) {
      for (;;) {
        rtr::Packet* next = nullptr;
        for (rtr::Packet* candidate : model_.candidates(output))
          if (candidate->fate[output] == rtr::Fate::Send) {
            next = candidate;
            break;
          }
        if (next == nullptr) break;
        edge();
        model_.begin_packet(output, next);
        const std::vector<uint32_t> words = next->sent_words();
        index_.push_back({static_cast<uint32_t>(output), static_cast<uint32_t>(next->input),
                          static_cast<uint32_t>(output_words_.size()), static_cast<uint32_t>(words.size()),
                          next->poisoned() ? 1u : 0u});
        output_words_.insert(output_words_.end(), words.begin(), words.end());
        for (size_t k = 0; k < words.size(); ++k) {
          model_.output_word(output);
          if (k + 1 < words.size()) {
            model_.end_edge();
            edge();
          }
        }
        model_.end_packet(output, next);
        model_.end_edge();
        check_model();
      }
      if (!model_.waiting(output).empty()) fail("a packet waits that the model does not offer");
    }
    idle_edges(kSettleEdges);
    steps_.push_back({kOpPackets, static_cast<uint32_t>(index_.size()), 0, 0});
    idle(50);
  }

  void check_model() const {
    if (!model_.errors().empty()) fail("model: " + model_.errors().front());
  }

  static FILE* open(const std::string& path) {
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) fail("cannot write " + path);
    return file;
  }

  rtr::Config config_;
  rtr::Model model_;
  uint64_t edge_ = 0;
  std::vector<Step> steps_;
  std::vector<rtr::Word> input_words_;
  std::vector<uint32_t> output_words_;
  std::vector<Index> index_;
};

int number(const char* text) {
  char* end = nullptr;
  const long value = std::strtol(text, &end, 10);
  if (end == text || *end != '\0') Script::fail(std::string("not a number: ") + text);
  return static_cast<int>(value);
}

}  // namespace

int main(int argc, char** argv) {
  rtr::Config config;
  std::string out;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--inputs")) config.inputs = number(argv[i + 1]);
    else if (!std::strcmp(argv[i], "--outputs")) config.outputs = number(argv[i + 1]);
    else if (!std::strcmp(argv[i], "--ring-addr-w")) config.ring_addr_w = number(argv[i + 1]);
    else if (!std::strcmp(argv[i], "--out")) out = argv[i + 1];
    else Script::fail(std::string("unknown option ") + argv[i]);
  }
  if (out.empty()) Script::fail("usage: rtr_expect --inputs N --outputs M --ring-addr-w W --out DIR");
  if (config.inputs < 1 || config.inputs > rtr::kMaxInputs || config.outputs < 1 ||
      config.outputs > rtr::kMaxOutputs)
    Script::fail("build out of range");

  Script script(config);
  std::mt19937_64 rng(20261221);
  const int inputs = config.inputs;
  const int outputs = config.outputs;
  const uint32_t all_inputs = config.input_mask();

  // Identity and reset values
  script.read(rtr::kRegId);
  script.read(rtr::kRegBuild);
  script.read(rtr::kRegInEnable);
  script.read(rtr::kRegOutEnable);
  script.read(rtr::kRegStatus);
  script.read(rtr::kRegDefaultRoute);
  for (int input = 0; input < inputs; ++input) {
    script.read(rtr::reg_max_words(input));
    for (int output = 0; output < outputs; ++output) script.read(rtr::reg_quantum(input, output));
  }
  script.read(rtr::kRegErrStatus);
  script.irq();

  // Route table and set-up
  script.write(rtr::reg_route_match(0), rtr::route_match(kMulticastApid, 0x7FF, true));
  script.write(rtr::reg_route_dest(0), rtr::route_dest(all_inputs, config.output_mask()));
  for (int output = 0; output < outputs; ++output) {
    script.write(rtr::reg_route_match(1 + output), rtr::route_match(kOutputBase[output], 0x700, true));
    script.write(rtr::reg_route_dest(1 + output), rtr::route_dest(all_inputs, 1u << output));
  }
  uint32_t default_route = 0;
  for (int input = 0; input < inputs; ++input) default_route |= (1u << (input % outputs)) << (2 * input);
  script.write(rtr::kRegDefaultRoute, default_route);
  script.write(rtr::kRegErrEnable, 0x3F);
  script.write(rtr::kRegEvtEnable, config.output_mask());
  script.write(rtr::kRegOutEnable, config.output_mask());
  script.write(rtr::kRegInEnable, all_inputs);
  for (int entry = 0; entry < 1 + outputs; ++entry) {
    script.read(rtr::reg_route_match(entry));
    script.read(rtr::reg_route_dest(entry));
  }
  script.read(rtr::kRegDefaultRoute);
  script.read(rtr::kRegInEnable);
  script.read(rtr::kRegOutEnable);
  script.read(rtr::kRegStatus);
  script.irq();

  // A few packets on every input: a multicast, one to each output by the
  // table, one by the default route, and more of the same at other lengths
  const int lengths[] = {2, 3, 4, 7, 12, 16, 21, 33, 5, 40};
  std::vector<std::vector<std::vector<uint32_t>>> traffic(static_cast<size_t>(inputs));
  for (int input = 0; input < inputs; ++input)
    for (int serial = 0; serial < kPacketsPerInput; ++serial) {
      const int kind = (serial + input) % (outputs + 2);
      uint16_t apid;
      if (kind == 0)
        apid = kMulticastApid;
      else if (kind <= outputs)
        apid = static_cast<uint16_t>(kOutputBase[kind - 1] + 0x11 * (input + 1) + serial);
      else
        apid = static_cast<uint16_t>(kDefaultBase + 0x21 * input + serial);
      const int length = lengths[(3 * input + serial) % 10];
      traffic[input].push_back(rtr::make_packet(rng, input, static_cast<uint32_t>(serial), apid, length));
    }
  script.packets(traffic);

  // Short packets on input 0 while the outputs are held, more than its
  // queue has entries
  std::vector<std::vector<std::vector<uint32_t>>> burst(static_cast<size_t>(inputs));
  for (int serial = 0; serial < kBurstPackets; ++serial) {
    const uint16_t apid = static_cast<uint16_t>(kOutputBase[serial % outputs] + serial);
    burst[0].push_back(rtr::make_packet(rng, 0, static_cast<uint32_t>(kPacketsPerInput + serial), apid,
                                        2 + serial % 3));
  }
  script.packets(burst, kHeldCycles);

  // Counters and status after the traffic
  for (int input = 0; input < inputs; ++input)
    for (uint32_t word = 0; word < 2 + rtr::kDropKinds; ++word)
      script.read(rtr::reg_packets_in(input) + 4 * word);
  for (int output = 0; output < outputs; ++output) {
    script.read(rtr::reg_packets_out(output));
    script.read(rtr::reg_words_out(output));
    script.read(rtr::reg_flushed(output));
    script.read(rtr::reg_poisoned(output));
    script.read(rtr::reg_flushes(output));
  }
  script.read(rtr::kRegCorrected);
  script.read(rtr::kRegUncorrectable);
  script.read(rtr::kRegTmrFixes);
  script.read(rtr::kRegErrStatus);
  script.read(rtr::kRegEvtStatus);
  script.read(rtr::kRegStatus);
  script.irq();

  // One copy of IN_ENABLE is upset, outvoted and counted
  script.upset(kUpsetBit);
  script.read(rtr::kRegInEnable);
  script.read(rtr::kRegTmrFixes);
  script.read(rtr::kRegErrStatus);
  script.irq();
  script.write(rtr::kRegErrStatus, 0x3F);
  script.read(rtr::kRegErrStatus);
  script.irq();
  script.end();

  script.save(out);
  std::printf("rtr_expect: %zu packets, %zu words\n", script.packet_count(), script.word_count());
  return 0;
}
