// Upsets of triplicated register copies

#include "tcj_upset.h"

#include <cstdio>
#include <set>
#include <stdexcept>

#include "vpi_user.h"

namespace tcjtb {

CopyRegister::CopyRegister(const std::string& instance, int copy) {
  path_ = "TOP.tcj_top." + instance + ".g_copy[" + std::to_string(copy) + "].u_copy.q";
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path_.c_str()), nullptr);
  if (!handle) throw std::runtime_error("copy register " + path_ + " not found");
  handle_ = handle;
  width_ = vpi_get(vpiSize, handle);
}

std::vector<uint32_t> CopyRegister::read() const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(handle_), &value);
  std::vector<uint32_t> words((width_ + 31) / 32);
  for (size_t i = 0; i < words.size(); ++i) words[i] = value.value.vector[i].aval;
  if (width_ % 32) words.back() &= (1u << (width_ % 32)) - 1;
  return words;
}

void CopyRegister::write(const std::vector<uint32_t>& words) const {
  std::vector<s_vpi_vecval> vector(words.size());
  for (size_t i = 0; i < words.size(); ++i) {
    vector[i].aval = static_cast<PLI_INT32>(words[i]);
    vector[i].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(static_cast<vpiHandle>(handle_), &value, nullptr, vpiNoDelay);
}

void CopyRegister::flip(int bit) const {
  if (bit < 0 || bit >= width_) throw std::runtime_error("bit outside " + path_);
  std::vector<uint32_t> words = read();
  words[bit / 32] ^= 1u << (bit % 32);
  write(words);
}

Triplicated::Triplicated(const std::string& name)
    : instance(name), copies{CopyRegister(name, 0), CopyRegister(name, 1), CopyRegister(name, 2)} {
  for (const CopyRegister& copy : copies)
    if (copy.width() != copies[0].width()) throw std::runtime_error("copies of " + name + " differ in width");
}

bool Triplicated::agree() const {
  std::vector<uint32_t> first = copies[0].read();
  return copies[1].read() == first && copies[2].read() == first;
}

namespace {

const std::string kTopScope = "tcj_top";

// Walk instances and generate blocks, and keep every scope whose first copy holds q
void walk(vpiHandle scope, std::set<std::string>& seen, std::vector<FoundRegister>& found) {
  for (PLI_INT32 kind : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(kind, scope);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) {
      const char* full = vpi_get_str(vpiFullName, child);
      std::string name = full ? full : "";
      if (!seen.insert(name).second) continue;
      std::string q = "TOP." + name + ".g_copy[0].u_copy.q";
      vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(q.c_str()), nullptr);
      if (handle && name.compare(0, kTopScope.size() + 1, kTopScope + ".") == 0)
        found.push_back({name.substr(kTopScope.size() + 1), static_cast<int>(vpi_get(vpiSize, handle))});
      walk(child, seen, found);
    }
  }
}

}  // namespace

std::vector<FoundRegister> find_triplicated() {
  std::vector<FoundRegister> found;
  std::string path = "TOP." + kTopScope;
  vpiHandle top = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
  if (!top) throw std::runtime_error("scope " + path + " not found");
  std::set<std::string> seen;
  walk(top, seen, found);
  return found;
}

bool bit_of(const std::vector<uint32_t>& words, int bit) { return (words[bit / 32] >> (bit % 32)) & 1; }

std::string hex_words(const std::vector<uint32_t>& words) {
  std::string text = "0x";
  char part[16];
  for (size_t i = words.size(); i-- > 0;) {
    std::snprintf(part, sizeof part, i + 1 == words.size() ? "%x" : "%08x", words[i]);
    text += part;
  }
  return text;
}

}  // namespace tcjtb
