#include "tmr_access.h"

#include <map>
#include <set>

#include "verilated.h"
#include "verilated_vpi.h"

namespace {

vpiHandle lookup(const std::string& name, const std::string& top) {
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  if (handle || top.empty()) return handle;
  // some simulators name the top scope twice in lookups
  const std::string twice = top + "." + name;
  return vpi_handle_by_name(const_cast<PLI_BYTE8*>(twice.c_str()), nullptr);
}

// Generate blocks are internal scopes, not modules, so walk both
void walk(vpiHandle parent, const std::string& top, std::map<std::string, std::vector<vpiHandle>>& found,
          std::set<std::string>& seen) {
  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle scopes = vpi_iterate(kind, parent);
    if (!scopes) continue;
    while (vpiHandle scope = vpi_scan(scopes)) {
      const std::string full = vpi_get_str(vpiFullName, scope);
      if (!seen.insert(full).second) continue;
      const char* def = vpi_get_str(vpiDefName, scope);
      if (def && std::string(def) == "mlg_tmr_copy") {
        const std::string owner = full.substr(0, full.rfind('.'));
        vpiHandle handle = lookup(full + ".copy_q_r", top);
        if (handle) found[owner].push_back(handle);
      }
      walk(scope, top.empty() && parent == nullptr ? std::string(vpi_get_str(vpiName, scope)) : top, found, seen);
    }
  }
}

}  // namespace

TmrAccess::TmrAccess() {
  std::map<std::string, std::vector<vpiHandle>> found;
  std::set<std::string> seen;
  walk(nullptr, "", found, seen);
  for (auto& [owner, handles] : found) {
    if (handles.size() != 3) continue;
    Copies r;
    r.name = owner;
    r.width = vpi_get(vpiSize, handles[0]);
    for (vpiHandle h : handles) r.copy.push_back(h);
    registers_.push_back(r);
  }
}

void TmrAccess::flip(int reg, int copy, int bit) {
  Copies& r = registers_.at(reg);
  vpiHandle handle = static_cast<vpiHandle>(r.copy.at(copy));
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  const int words = (r.width + 31) / 32;
  std::vector<s_vpi_vecval> vector(value.value.vector, value.value.vector + words);
  vector.at(bit / 32).aval ^= 1u << (bit % 32);
  value.value.vector = vector.data();
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
}

std::vector<int> TmrAccess::find(const std::string& suffix) const {
  std::vector<int> found;
  for (int reg = 0; reg < registers(); ++reg) {
    const std::string& n = registers_[reg].name;
    if (n.size() >= suffix.size() && n.compare(n.size() - suffix.size(), suffix.size(), suffix) == 0)
      found.push_back(reg);
  }
  return found;
}

uint64_t TmrAccess::read(int reg, int copy) const {
  const Copies& r = registers_.at(reg);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(r.copy.at(copy)), &value);
  uint64_t bits = static_cast<uint32_t>(value.value.vector[0].aval);
  if (r.width > 32) bits |= static_cast<uint64_t>(static_cast<uint32_t>(value.value.vector[1].aval)) << 32;
  if (r.width < 64) bits &= (uint64_t{1} << r.width) - 1;
  return bits;
}
