// Filter SRAM models reached through VPI, so the harness needs no knowledge
// of Verilator's internal names. The arrays are made public by
// dv/verilator_public.vlt.
#include "sram_access.h"

#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_vpi.h"

namespace {

constexpr int kBanks = 8;
constexpr int kDataBits = 64;

class VpiSram : public SramAccess {
 public:
  VpiSram() {
    for (int bank = 0; bank < kBanks; ++bank) {
      data_.push_back(find(bank, "u_data_ram"));
      check_.push_back(find(bank, "u_check_ram"));
    }
  }

  bool bound() const override { return true; }

  void flip(int bank, int row, int bit) override {
    if (bit < kDataBits) {
      uint64_t word = get(data_.at(bank), row);
      put(data_.at(bank), row, word ^ (uint64_t{1} << bit));
    } else {
      uint64_t check = get(check_.at(bank), row);
      put(check_.at(bank), row, check ^ (uint64_t{1} << (bit - kDataBits)));
    }
  }

  Codeword read(int bank, int row) override {
    Codeword word;
    word.data = get(data_.at(bank), row);
    word.check = static_cast<uint8_t>(get(check_.at(bank), row));
    return word;
  }

 private:
  // The top scope's name depends on how the harness named its model, and the
  // core sits one level below the top inside the test wrapper, so the search
  // tries every top module and each of its children.
  static vpiHandle find(int bank, const char* ram) {
    const std::string tail = ".u_memory.g_bank[" + std::to_string(bank) + "].u_bank." + ram + ".mem";
    std::vector<std::string> heads;
    vpiHandle tops = vpi_iterate(vpiModule, nullptr);
    while (vpiHandle top = tops ? vpi_scan(tops) : nullptr) {
      // some simulators name the top scope twice in lookups
      const std::string full = vpi_get_str(vpiFullName, top);
      for (const std::string& head : {full, full + "." + vpi_get_str(vpiName, top)}) heads.push_back(head);
      vpiHandle children = vpi_iterate(vpiModule, top);
      while (vpiHandle child = children ? vpi_scan(children) : nullptr) {
        const std::string name = vpi_get_str(vpiName, child);
        heads.push_back(full + "." + name);
        heads.push_back(full + "." + vpi_get_str(vpiName, top) + "." + name);
      }
    }
    for (const std::string& head : heads) {
      const std::string name = head + tail;
      vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
      if (handle) return handle;
    }
    throw std::runtime_error("SRAM model not found: <top>[.<core>]" + tail);
  }

  static vpiHandle element(vpiHandle array, int row) {
    vpiHandle handle = vpi_handle_by_index(array, row);
    if (!handle) throw std::runtime_error("SRAM row out of range: " + std::to_string(row));
    return handle;
  }

  static uint64_t get(vpiHandle array, int row) {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(element(array, row), &value);
    uint64_t word = value.value.vector[0].aval;
    if (vpi_get(vpiSize, element(array, row)) > 32) {
      word |= uint64_t{static_cast<uint32_t>(value.value.vector[1].aval)} << 32;
    }
    return word & mask(array, row);
  }

  static void put(vpiHandle array, int row, uint64_t word) {
    s_vpi_vecval vector[2];
    vector[0].aval = static_cast<PLI_INT32>(word & 0xFFFFFFFFu);
    vector[0].bval = 0;
    vector[1].aval = static_cast<PLI_INT32>(word >> 32);
    vector[1].bval = 0;
    s_vpi_value value;
    value.format = vpiVectorVal;
    value.value.vector = vector;
    vpi_put_value(element(array, row), &value, nullptr, vpiNoDelay);
  }

  static uint64_t mask(vpiHandle array, int row) {
    int size = vpi_get(vpiSize, element(array, row));
    return size >= 64 ? ~uint64_t{0} : ((uint64_t{1} << size) - 1);
  }

  std::vector<vpiHandle> data_;
  std::vector<vpiHandle> check_;
};

}  // namespace

std::unique_ptr<SramAccess> make_sram_access(Vmlg_top*) { return std::make_unique<VpiSram>(); }

namespace {

// The same search as for the filter banks, below any top module or one of
// its children
vpiHandle find_below_top(const std::string& tail) {
  std::vector<std::string> heads;
  vpiHandle tops = vpi_iterate(vpiModule, nullptr);
  while (vpiHandle top = tops ? vpi_scan(tops) : nullptr) {
    const std::string full = vpi_get_str(vpiFullName, top);
    for (const std::string& head : {full, full + "." + vpi_get_str(vpiName, top)}) heads.push_back(head);
    vpiHandle children = vpi_iterate(vpiModule, top);
    while (vpiHandle child = children ? vpi_scan(children) : nullptr) {
      const std::string name = vpi_get_str(vpiName, child);
      heads.push_back(full + "." + name);
      heads.push_back(full + "." + vpi_get_str(vpiName, top) + "." + name);
    }
  }
  for (const std::string& head : heads) {
    const std::string name = head + tail;
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (handle) return handle;
  }
  return nullptr;
}

class VpiEncoderRam : public EncoderRam {
 public:
  VpiEncoderRam(int channel, const std::string& path) {
    const std::string tail = ".gen_channel[" + std::to_string(channel) + "].u_encoder." + path + ".mem";
    array_ = find_below_top(tail);
    if (!array_) throw std::runtime_error("encoder RAM model not found: <top>[.<core>]" + tail);
    depth_ = vpi_get(vpiSize, array_);
    width_ = vpi_get(vpiSize, row_handle(0));
  }

  int width() const override { return width_; }
  int depth() const override { return depth_; }

  std::vector<uint32_t> read(int row) override {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(row_handle(row), &value);
    std::vector<uint32_t> bits(words());
    for (int i = 0; i < words(); ++i) bits[i] = static_cast<uint32_t>(value.value.vector[i].aval);
    if (width_ % 32) bits.back() &= (1u << (width_ % 32)) - 1;
    return bits;
  }

  void write(int row, const std::vector<uint32_t>& bits) override {
    std::vector<s_vpi_vecval> vector(words());
    for (int i = 0; i < words(); ++i) {
      vector[i].aval = static_cast<PLI_INT32>(i < static_cast<int>(bits.size()) ? bits[i] : 0);
      vector[i].bval = 0;
    }
    s_vpi_value value;
    value.format = vpiVectorVal;
    value.value.vector = vector.data();
    vpi_put_value(row_handle(row), &value, nullptr, vpiNoDelay);
  }

 private:
  int words() const { return (width_ + 31) / 32; }

  vpiHandle row_handle(int row) const {
    vpiHandle handle = vpi_handle_by_index(array_, row);
    if (!handle) throw std::runtime_error("encoder RAM row out of range: " + std::to_string(row));
    return handle;
  }

  vpiHandle array_ = nullptr;
  int depth_ = 0;
  int width_ = 0;
};

}  // namespace

std::unique_ptr<EncoderRam> make_encoder_ram(int channel, const std::string& path) {
  return std::make_unique<VpiEncoderRam>(channel, path);
}
