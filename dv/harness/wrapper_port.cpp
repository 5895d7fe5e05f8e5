#include "wrapper_port.h"

#include <stdexcept>
#include <utility>

namespace harness {

WrapperPort::WrapperPort(int channels) : model_(channels) {}

WrapperPort::WrapperPort(std::vector<mlg::WbrCell> cells) : model_(std::move(cells)) {}

int WrapperPort::add(std::vector<Step> steps) {
  const int id = next_id_++;
  results_[id];
  if (steps.empty()) steps.push_back(Step());
  for (auto& s : steps) s.id = id;
  steps.back().last = true;
  for (auto& s : steps) steps_.push_back(s);
  return id;
}

int WrapperPort::ir_scan(uint32_t opcode, bool capture, bool update) {
  // wso shows the WIR from the falling edge after selectwir rises
  std::vector<Step> steps(1);
  steps[0].controls.select = true;
  steps[0].controls.capture = capture;
  for (int bit : mlg::shift_order(mlg::wir_cells(opcode))) {
    Step s;
    s.controls.select = true;
    s.controls.shift = true;
    s.controls.wsi = bit;
    s.record = true;
    steps.push_back(s);
  }
  if (update) {
    Step s;
    s.controls.select = true;
    s.controls.update = true;
    steps.push_back(s);
  }
  steps.push_back(Step());
  return add(steps);
}

int WrapperPort::dr_scan(const std::vector<int>& bits_in, bool capture, bool update, Pulse pulse) {
  std::vector<Step> steps(1);
  steps[0].controls.capture = capture;
  steps[0].controls.pulse = pulse == Pulse::BeforeCapture;
  for (size_t i = 0; i < bits_in.size(); ++i) {
    Step s;
    s.controls.shift = true;
    s.controls.wsi = bits_in[i];
    s.controls.pulse = pulse == Pulse::AfterCapture && i == 0;
    s.record = true;
    steps.push_back(s);
  }
  if (update) {
    Step s;
    s.controls.update = true;
    steps.push_back(s);
  }
  steps.push_back(Step());
  return add(steps);
}

int WrapperPort::wait_cycles(int cycles, bool pulse_first) {
  std::vector<Step> steps(cycles > 0 ? cycles : 1);
  steps.front().controls.pulse = pulse_first;
  return add(steps);
}

const std::vector<int>& WrapperPort::result(int id) const {
  auto it = results_.find(id);
  if (it == results_.end()) throw std::runtime_error("no wrapper scan " + std::to_string(id));
  return it->second;
}

WrapperControls WrapperPort::drive() {
  if (steps_.empty()) {
    have_step_ = false;
    current_ = Step();
    return current_.controls;
  }
  current_ = steps_.front();
  steps_.pop_front();
  have_step_ = true;
  risen_ = false;
  return current_.controls;
}

void WrapperPort::before_rise(int wso) {
  ++cycles_;
  risen_ = true;
  const WrapperControls& c = current_.controls;
  if (current_.record) {
    const int expect = expect_wso_;
    if (expect != mlg::kUnknown && expect != wso && errors_.empty()) {
      errors_.push_back("wso " + std::to_string(wso) + " in bit " + std::to_string(results_[current_.id].size()) +
                        " of a " + (c.select ? "WIR" : "data register") + " scan under " +
                        mlg::wrapper_name(model_.instruction()) + ", model " + std::to_string(expect));
    }
    results_[current_.id].push_back(wso);
  }
  try {
    model_.cycle(c.select, c.capture, c.shift, c.update, c.wsi,
                 capture_source ? capture_source : [](int) { return mlg::kUnknown; });
  } catch (const std::exception& e) {
    errors_.push_back(e.what());
  }
  if (c.select && c.update && on_instruction) on_instruction(model_.instruction());
}

void WrapperPort::after_fall() {
  expect_wso_ = model_.wso(current_.controls.select);
  if (!have_step_) return;
  if (current_.last) completed_ = current_.id + 1;
  have_step_ = false;
}

void WrapperPort::reset() {
  steps_.clear();
  have_step_ = false;
  current_ = Step();
  completed_ = next_id_;
  model_.reset();
  expect_wso_ = 0;
}

}  // namespace harness
