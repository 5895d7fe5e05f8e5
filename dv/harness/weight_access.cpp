#include "weight_access.h"

#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_vpi.h"

namespace {

constexpr int kCodeBits = mlg::kWeightRowBits + mlg::kWeightCheckBits;
constexpr int kWords = (kCodeBits + 31) / 32;

class VpiWeights : public WeightAccess {
 public:
  explicit VpiWeights(int channels) {
    for (int ch = 0; ch < channels; ++ch) rams_.push_back(find(ch));
  }

  void flip(int ch, int row, int bit) override {
    if (bit < 0 || bit >= kCodeBits) throw std::runtime_error("weight bit out of range: " + std::to_string(bit));
    std::vector<uint32_t> bits = get(ch, row);
    bits[bit / 32] ^= 1u << (bit % 32);
    put(ch, row, bits);
  }

  mlg::WeightWord read(int ch, int row) override {
    const std::vector<uint32_t> bits = get(ch, row);
    auto bit = [&bits](int i) { return (bits[i / 32] >> (i % 32)) & 1; };
    mlg::WeightWord w;
    for (int i = 0; i < mlg::kWeightRowBits; ++i) mlg::set_row_bit(w.data, i, bit(i));
    for (int i = 0; i < mlg::kWeightCheckBits; ++i) w.check |= static_cast<uint16_t>(bit(mlg::kWeightRowBits + i) << i);
    return w;
  }

 private:
  // The core sits one level below the top inside the test wrapper, and some
  // simulators name the top scope twice, so every top and child is tried.
  static vpiHandle find(int ch) {
    const std::string tail = ".gen_channel[" + std::to_string(ch) + "].u_encoder.u_weights.u_weight_ram.mem";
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
    throw std::runtime_error("weight SRAM model not found: <top>[.<core>]" + tail);
  }

  vpiHandle element(int ch, int row) const {
    vpiHandle handle = vpi_handle_by_index(rams_.at(ch), row);
    if (!handle) throw std::runtime_error("weight row out of range: " + std::to_string(row));
    if (vpi_get(vpiSize, handle) != kCodeBits)
      throw std::runtime_error("weight SRAM row is " + std::to_string(vpi_get(vpiSize, handle)) + " bits wide");
    return handle;
  }

  std::vector<uint32_t> get(int ch, int row) const {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(element(ch, row), &value);
    std::vector<uint32_t> bits(kWords);
    for (int i = 0; i < kWords; ++i) bits[i] = static_cast<uint32_t>(value.value.vector[i].aval);
    bits[kWords - 1] &= (1u << (kCodeBits % 32)) - 1;
    return bits;
  }

  void put(int ch, int row, const std::vector<uint32_t>& bits) {
    std::vector<s_vpi_vecval> vector(kWords);
    for (int i = 0; i < kWords; ++i) {
      vector[i].aval = static_cast<PLI_INT32>(bits[i]);
      vector[i].bval = 0;
    }
    s_vpi_value value;
    value.format = vpiVectorVal;
    value.value.vector = vector.data();
    vpi_put_value(element(ch, row), &value, nullptr, vpiNoDelay);
  }

  std::vector<vpiHandle> rams_;
};

}  // namespace

std::unique_ptr<WeightAccess> make_weight_access(int channels) { return std::make_unique<VpiWeights>(channels); }
