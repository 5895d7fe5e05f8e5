#include "cmp_access.h"

#include <functional>
#include <set>
#include <stdexcept>
#include <vector>

#include "verilated.h"
#include "verilated_vpi.h"

namespace cmpdv {

namespace {

// Where the designers keep the arrays: the ring is the only mlg_ram_2p of
// the compressor, and the block store is the array store_q in a module of
// the coder. Entry 16 * half + index holds value bits 11:0 and the parity
// bit in bit 12.
constexpr const char* kRingModule = "mlg_ram_2p";
constexpr const char* kRingArray = "mem";
constexpr const char* kStorePrefix = "mlg_cmp_";
constexpr const char* kStoreArray = "store_q";
constexpr int kStoreParityBit = 12;

// Visit every module instance below the top, with its definition name
void walk(vpiHandle parent, std::set<std::string>& seen,
          const std::function<void(const std::string&, const std::string&)>& visit) {
  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle scopes = vpi_iterate(kind, parent);
    if (!scopes) continue;
    while (vpiHandle scope = vpi_scan(scopes)) {
      const std::string full = vpi_get_str(vpiFullName, scope);
      if (!seen.insert(full).second) continue;
      const char* def = vpi_get_str(vpiDefName, scope);
      visit(full, def ? def : "");
      walk(scope, seen, visit);
    }
  }
}

vpiHandle find_array(const std::function<bool(const std::string&)>& module_ok, const char* array,
                     std::string& found_name) {
  std::set<std::string> seen;
  vpiHandle handle = nullptr;
  walk(nullptr, seen, [&](const std::string& full, const std::string& def) {
    if (handle || !module_ok(def)) return;
    const std::string name = full + "." + array;
    handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (handle) found_name = name;
  });
  return handle;
}

vpiHandle row(void* array, int index) {
  vpiHandle handle = vpi_handle_by_index(static_cast<vpiHandle>(array), index);
  if (!handle) throw std::runtime_error("array index out of range: " + std::to_string(index));
  return handle;
}

uint64_t get(void* array, int index) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpiHandle h = row(array, index);
  vpi_get_value(h, &value);
  uint64_t bits = static_cast<uint32_t>(value.value.vector[0].aval);
  if (vpi_get(vpiSize, h) > 32) bits |= uint64_t{static_cast<uint32_t>(value.value.vector[1].aval)} << 32;
  return bits;
}

void put(void* array, int index, uint64_t bits) {
  s_vpi_vecval vector[2];
  vector[0].aval = static_cast<PLI_INT32>(bits & 0xFFFFFFFFu);
  vector[0].bval = 0;
  vector[1].aval = static_cast<PLI_INT32>(bits >> 32);
  vector[1].bval = 0;
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector;
  vpi_put_value(row(array, index), &value, nullptr, vpiNoDelay);
}

}  // namespace

RingAccess::RingAccess() {
  std::string name;
  array_ = find_array([](const std::string& def) { return def == kRingModule; }, kRingArray, name);
  if (!array_) throw std::runtime_error(std::string("ring SRAM model not found: ") + kRingModule + "." + kRingArray);
  depth_ = vpi_get(vpiSize, static_cast<vpiHandle>(array_));
}

void RingAccess::read(int addr, uint32_t& data, uint8_t& check) const {
  const uint64_t bits = get(array_, addr);
  data = static_cast<uint32_t>(bits);
  check = static_cast<uint8_t>((bits >> 32) & 0x7F);
}

void RingAccess::flip(int addr, int bit) { put(array_, addr, get(array_, addr) ^ (uint64_t{1} << bit)); }

StoreAccess::StoreAccess() {
  array_ = find_array([](const std::string& def) { return def.rfind(kStorePrefix, 0) == 0; }, kStoreArray, name_);
  if (!array_) throw std::runtime_error(std::string("block store not found: ") + kStorePrefix + "*." + kStoreArray);
}

uint32_t StoreAccess::entry(int half, int index) const { return static_cast<uint32_t>(get(array_, 16 * half + index)); }

uint16_t StoreAccess::value(int half, int index) const {
  return static_cast<uint16_t>(entry(half, index) & ((1u << kValueBits) - 1));
}

bool StoreAccess::parity(int half, int index) const { return (entry(half, index) >> kStoreParityBit) & 1; }

void StoreAccess::flip(int half, int index, int bit) {
  put(array_, 16 * half + index, entry(half, index) ^ (1u << bit));
}

}  // namespace cmpdv
