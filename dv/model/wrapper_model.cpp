#include "wrapper_model.h"

#include <stdexcept>
#include <utility>

namespace mlg {

uint32_t wrapper_opcode(WrapperInstruction instruction) {
  switch (instruction) {
    case WrapperInstruction::Bypass: return 0;
    case WrapperInstruction::Extest: return 1;
    case WrapperInstruction::Preload: return 2;
    case WrapperInstruction::Clamp: return 3;
    case WrapperInstruction::Safe: return 4;
    case WrapperInstruction::IntestRing: return 5;
  }
  return 0;
}

WrapperInstruction wrapper_decode(uint32_t opcode) {
  switch (opcode & 7) {
    case 1: return WrapperInstruction::Extest;
    case 2: return WrapperInstruction::Preload;
    case 3: return WrapperInstruction::Clamp;
    case 4: return WrapperInstruction::Safe;
    case 5: return WrapperInstruction::IntestRing;
    default: return WrapperInstruction::Bypass;
  }
}

const char* wrapper_name(WrapperInstruction instruction) {
  switch (instruction) {
    case WrapperInstruction::Bypass: return "WS_BYPASS";
    case WrapperInstruction::Extest: return "WS_EXTEST";
    case WrapperInstruction::Preload: return "WS_PRELOAD";
    case WrapperInstruction::Clamp: return "W_CLAMP";
    case WrapperInstruction::Safe: return "W_SAFE";
    case WrapperInstruction::IntestRing: return "WS_INTEST_RING";
  }
  return "?";
}

bool wrapper_selects_wbr(WrapperInstruction instruction) {
  return instruction == WrapperInstruction::Extest || instruction == WrapperInstruction::Preload ||
         instruction == WrapperInstruction::IntestRing;
}

bool wrapper_functional(WrapperInstruction instruction) {
  return instruction == WrapperInstruction::Bypass || instruction == WrapperInstruction::Preload;
}

std::vector<WbrCell> wbr_cells(int channels) {
  struct Port {
    const char* name;
    int width;
    bool input;
  };
  const int n = channels;
  const Port ports[] = {
      {"pix_tdata", 16 * n, true},  {"pix_tuser", 2 * n, true},   {"pix_tlast", n, true},
      {"pix_tvalid", n, true},      {"pix_tready", n, false},     {"tlm_tdata", 32, false},
      {"tlm_tlast", 1, false},      {"tlm_tuser", 1, false},      {"tlm_tvalid", 1, false},
      {"tlm_tready", 1, true},
      {"apb_paddr", 12, true},      {"apb_psel", 1, true},        {"apb_penable", 1, true},
      {"apb_pwrite", 1, true},      {"apb_pwdata", 32, true},     {"apb_pstrb", 4, true},
      {"apb_pprot", 3, true},       {"apb_prdata", 32, false},    {"apb_pready", 1, false},
      {"apb_pslverr", 1, false},    {"axi_awid", 4, true},        {"axi_awaddr", 18, true},
      {"axi_awlen", 8, true},       {"axi_awsize", 3, true},      {"axi_awburst", 2, true},
      {"axi_awvalid", 1, true},     {"axi_awready", 1, false},    {"axi_wdata", 64, true},
      {"axi_wstrb", 8, true},       {"axi_wlast", 1, true},       {"axi_wvalid", 1, true},
      {"axi_wready", 1, false},     {"axi_bid", 4, false},        {"axi_bresp", 2, false},
      {"axi_bvalid", 1, false},     {"axi_bready", 1, true},      {"axi_arid", 4, true},
      {"axi_araddr", 18, true},     {"axi_arlen", 8, true},       {"axi_arsize", 3, true},
      {"axi_arburst", 2, true},     {"axi_arvalid", 1, true},     {"axi_arready", 1, false},
      {"axi_rid", 4, false},        {"axi_rdata", 64, false},     {"axi_rresp", 2, false},
      {"axi_rlast", 1, false},      {"axi_rvalid", 1, false},     {"axi_rready", 1, true},
      {"irq_error", 1, false},      {"irq_event", 1, false},
  };
  std::vector<WbrCell> cells;
  for (bool inputs : {true, false})
    for (const Port& p : ports)
      if (p.input == inputs)
        for (int b = 0; b < p.width; ++b) cells.push_back({p.name, b, p.input});
  return cells;
}

WrapperModel::WrapperModel(int channels) : WrapperModel(wbr_cells(channels)) {}

WrapperModel::WrapperModel(std::vector<WbrCell> cells) : cells_(std::move(cells)) {
  wir_shift_.assign(kWirBits, kUnknown);
  wbr_shift_.assign(cells_.size(), kUnknown);
  wbr_update_.assign(cells_.size(), kUnknown);
}

int WrapperModel::cell_index(const std::string& port, int bit) const {
  for (size_t i = 0; i < cells_.size(); ++i)
    if (cells_[i].port == port && cells_[i].bit == bit) return static_cast<int>(i);
  throw std::runtime_error("no boundary cell " + port + "[" + std::to_string(bit) + "]");
}

void WrapperModel::reset() {
  wir_shift_.assign(kWirBits, 0);
  wir_update_ = wrapper_opcode(WrapperInstruction::Bypass);
  wby_ = 0;
  wbr_shift_.assign(cells_.size(), 0);
  wbr_update_.assign(cells_.size(), 0);
}

int WrapperModel::wso(bool select_wir) const {
  if (select_wir) return wir_shift_.back();
  if (wrapper_selects_wbr(instruction())) return wbr_shift_.back();
  return wby_;
}

namespace {

// Shift one bit in at position 0; the bit at the far end leaves
void shift_in(std::vector<int>& reg, int bit) {
  for (size_t i = reg.size() - 1; i > 0; --i) reg[i] = reg[i - 1];
  reg[0] = bit;
}

}  // namespace

void WrapperModel::cycle(bool select_wir, bool capture, bool shift, bool update, int wsi,
                         const std::function<int(int)>& capture_value) {
  if (select_wir) {
    const std::vector<int> before = wir_shift_;
    if (shift)
      shift_in(wir_shift_, wsi);
    else if (capture)
      wir_shift_ = wir_cells(wir_update_);
    if (update) {
      uint32_t opcode = 0;
      for (int i = 0; i < kWirBits; ++i) {
        if (before[i] == kUnknown) throw std::runtime_error("WIR updated from an unknown shift stage");
        const int bit = kWirBit0AtWsi ? i : kWirBits - 1 - i;
        opcode |= static_cast<uint32_t>(before[i]) << bit;
      }
      wir_update_ = opcode;
    }
    return;
  }

  const WrapperInstruction now = instruction();
  if (wrapper_selects_wbr(now)) {
    const std::vector<int> before = wbr_shift_;
    if (shift) {
      shift_in(wbr_shift_, wsi);
    } else if (capture && now != WrapperInstruction::Preload) {
      for (size_t i = 0; i < cells_.size(); ++i) wbr_shift_[i] = capture_value(static_cast<int>(i));
    }
    if (update) wbr_update_ = before;
  } else {
    if (shift)
      wby_ = wsi;
    else if (capture)
      wby_ = 0;
  }
}

std::vector<int> wir_cells(uint32_t opcode) {
  std::vector<int> cells(kWirBits);
  for (int i = 0; i < kWirBits; ++i) cells[i] = (opcode >> (kWirBit0AtWsi ? i : kWirBits - 1 - i)) & 1;
  return cells;
}

std::vector<int> shift_order(const std::vector<int>& vector) {
  return std::vector<int>(vector.rbegin(), vector.rend());
}

std::vector<int> cells_from_wso(const std::vector<int>& seen, int length) {
  // the cell nearest wso leaves first
  std::vector<int> cells(length, kUnknown);
  for (int i = 0; i < length && i < static_cast<int>(seen.size()); ++i) cells[length - 1 - i] = seen[i];
  return cells;
}

}  // namespace mlg
