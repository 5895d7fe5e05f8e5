#include "rtr_access.h"

#include <algorithm>
#include <functional>
#include <set>
#include <stdexcept>

#include "verilated.h"
#include "verilated_vpi.h"

namespace rtrdv {

namespace {

constexpr const char* kRamModule = "mlg_ram_2p";
constexpr const char* kRamArray = "mem";
constexpr int kRingBits = 72;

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

vpiHandle row(void* array, int index) {
  vpiHandle handle = vpi_handle_by_index(static_cast<vpiHandle>(array), index);
  if (!handle) throw std::runtime_error("ring address out of range: " + std::to_string(index));
  return handle;
}

}  // namespace

RingAccess::RingAccess(int depth) : depth_(depth) {
  std::set<std::string> seen;
  std::vector<std::pair<std::string, vpiHandle>> found;
  walk(nullptr, seen, [&](const std::string& full, const std::string& def) {
    if (def != kRamModule) return;
    const std::string name = full + "." + kRamArray;
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
    if (!handle || vpi_get(vpiSize, handle) != depth) return;
    vpiHandle first = vpi_handle_by_index(handle, 0);
    if (!first || vpi_get(vpiSize, first) != kRingBits) return;
    found.push_back({name, handle});
  });
  std::sort(found.begin(), found.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  for (auto& [name, handle] : found) {
    names_.push_back(name);
    arrays_.push_back(handle);
  }
  if (arrays_.empty())
    throw std::runtime_error(std::string("no ring SRAM model found: ") + kRamModule + "." + kRamArray + " of " +
                             std::to_string(depth) + " words of 72 bits");
}

RingWord RingAccess::read(int ring, int addr) const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(row(arrays_.at(ring), addr), &value);
  RingWord w;
  w.data = static_cast<uint32_t>(value.value.vector[0].aval) |
           (uint64_t{static_cast<uint32_t>(value.value.vector[1].aval)} << 32);
  w.check = static_cast<uint8_t>(value.value.vector[2].aval & 0xFF);
  return w;
}

void RingAccess::write(int ring, int addr, const RingWord& word) {
  s_vpi_vecval vector[3];
  vector[0].aval = static_cast<PLI_INT32>(word.data & 0xFFFFFFFFu);
  vector[1].aval = static_cast<PLI_INT32>(word.data >> 32);
  vector[2].aval = word.check;
  for (auto& v : vector) v.bval = 0;
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector;
  vpi_put_value(row(arrays_.at(ring), addr), &value, nullptr, vpiNoDelay);
}

void RingAccess::flip(int ring, int addr, int bit) {
  RingWord w = read(ring, addr);
  if (bit < 64)
    w.data ^= uint64_t{1} << bit;
  else
    w.check ^= static_cast<uint8_t>(1u << (bit - 64));
  write(ring, addr, w);
}

bool RingAccess::find(const RingWord& word, int& ring, int& addr) const {
  for (int r = 0; r < rings(); ++r)
    for (int a = 0; a < depth_; ++a) {
      const RingWord w = read(r, a);
      if (w.data == word.data && w.check == word.check) {
        ring = r;
        addr = a;
        return true;
      }
    }
  return false;
}

}  // namespace rtrdv
