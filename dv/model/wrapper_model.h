// Reference model of the P1500 test wrapper around mlg_core
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace mlg {

enum class WrapperInstruction { Bypass, Extest, Preload, Clamp, Safe, IntestRing };

constexpr int kWirBits = 3;
// The WIR shifts its opcode in bit 0 first, so bit 0 sits next to wso
constexpr bool kWirBit0AtWsi = false;

uint32_t wrapper_opcode(WrapperInstruction instruction);
WrapperInstruction wrapper_decode(uint32_t opcode);
const char* wrapper_name(WrapperInstruction instruction);
// WBR between wsi and wso, as opposed to WBY
bool wrapper_selects_wbr(WrapperInstruction instruction);
// Functional mode at the ports: the core sees its pins and drives them
bool wrapper_functional(WrapperInstruction instruction);

// One boundary cell. Cells are numbered from wsi (0) to wso.
struct WbrCell {
  std::string port;
  int bit = 0;
  bool input = false;
};

// Cells in order: the ports of the interface specification's port table,
// inputs first, then outputs, each bus from bit 0 upwards
std::vector<WbrCell> wbr_cells(int channels);

// Bit values of the serial model: 0, 1, or unknown
constexpr int kUnknown = -1;

class WrapperModel {
 public:
  explicit WrapperModel(int channels);
  // Another core in the same wrapper units, with its own boundary cells
  explicit WrapperModel(std::vector<WbrCell> cells);

  const std::vector<WbrCell>& cells() const { return cells_; }
  int wbr_length() const { return static_cast<int>(cells_.size()); }
  int cell_index(const std::string& port, int bit) const;

  // wrstn: WIR to WS_BYPASS, WBR cleared
  void reset();

  // Last shift stage of the selected register, which wso takes at a falling
  // edge of wrck
  int wso(bool select_wir) const;

  // One rising edge of wrck with the control pins sampled there. Shift
  // wins over capture, and an update takes the shift stages from before the
  // edge. capture_value(i) gives the value that WBR cell i captures in
  // WS_EXTEST and WS_INTEST_RING, or kUnknown.
  void cycle(bool select_wir, bool capture, bool shift, bool update, int wsi,
             const std::function<int(int)>& capture_value);

  WrapperInstruction instruction() const { return wrapper_decode(wir_update_); }
  uint32_t wir_update() const { return wir_update_; }
  const std::vector<int>& wbr_update() const { return wbr_update_; }
  const std::vector<int>& wbr_shift() const { return wbr_shift_; }
  // Register between wsi and wso for a data scan
  int data_register_length() const { return wrapper_selects_wbr(instruction()) ? wbr_length() : 1; }

 private:
  std::vector<WbrCell> cells_;
  // WIR shift stage, bit 0 nearest wsi
  std::vector<int> wir_shift_;
  uint32_t wir_update_ = 0;
  int wby_ = kUnknown;
  std::vector<int> wbr_shift_;
  std::vector<int> wbr_update_;
};

// WIR cells, cell 0 nearest wsi, holding an opcode
std::vector<int> wir_cells(uint32_t opcode);

// Bits to shift in, first bit first, so that cell i of a register of
// vector.size() cells ends up holding vector[i]
std::vector<int> shift_order(const std::vector<int>& vector);
// Contents of the cells, cell 0 first, from the bits seen on wso while a
// register of length bits was shifted out
std::vector<int> cells_from_wso(const std::vector<int>& seen, int length);

}  // namespace mlg
