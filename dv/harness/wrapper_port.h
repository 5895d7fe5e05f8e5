// Serial driver of the wrapper port, checked bit by bit against the wrapper model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "wrapper_model.h"

namespace harness {

// Levels of the wrapper's control pins for one wrck cycle
struct WrapperControls {
  bool select = false;
  bool capture = false;
  bool shift = false;
  bool update = false;
  int wsi = 0;
  // one clk pulse before the rising edge of wrck, while the clock is stopped
  bool pulse = false;
};

// Where a data scan gives its clk pulse while the core clock is stopped
enum class Pulse { None, BeforeCapture, AfterCapture };

class WrapperPort {
 public:
  explicit WrapperPort(int channels);
  explicit WrapperPort(std::vector<mlg::WbrCell> cells);

  mlg::WrapperModel& model() { return model_; }
  const mlg::WrapperModel& model() const { return model_; }

  // Queued operations, each with an id for its result (the bits seen on
  // wso, first bit first)
  // With capture, the bits seen are the instruction in force
  int ir_scan(uint32_t opcode, bool capture = false, bool update = true);
  int dr_scan(const std::vector<int>& bits_in, bool capture, bool update, Pulse pulse = Pulse::None);
  int wait_cycles(int cycles, bool pulse_first = false);
  bool done(int id) const { return id < completed_; }
  bool idle() const { return steps_.empty() && !have_step_; }
  // A WIR update is on the pins and its rising edge of wrck is still to come
  bool wir_update_next() const {
    return have_step_ && !risen_ && current_.controls.select && current_.controls.update;
  }
  const std::vector<int>& result(int id) const;

  // Pin side, called by the bench: the controls are driven in the middle of
  // the low phase, wso is sampled just before the rising edge, and an update
  // lands at the falling edge.
  WrapperControls drive();
  void before_rise(int wso);
  void after_fall();
  // wrstn asserted: the queue is dropped and the model reset
  void reset();
  // WBR capture values for the model (cell index to 0, 1 or unknown)
  std::function<int(int)> capture_source;
  // Called at the rising edge that updates the WIR
  std::function<void(mlg::WrapperInstruction)> on_instruction;

  uint64_t wrck_cycles() const { return cycles_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Step {
    WrapperControls controls;
    int id = -1;
    bool record = false;
    bool last = false;
  };
  int add(std::vector<Step> steps);

  mlg::WrapperModel model_;
  std::deque<Step> steps_;
  Step current_;
  bool have_step_ = false;
  bool risen_ = false;
  int next_id_ = 0;
  int completed_ = 0;
  std::map<int, std::vector<int>> results_;
  uint64_t cycles_ = 0;
  int expect_wso_ = mlg::kUnknown;
  std::vector<std::string> errors_;
};

}  // namespace harness
