#include <cstring>
#include <set>
#include <string>
#include <vector>

#include "svdpi.h"
#include "vpi_user.h"

namespace {

std::vector<std::string> found;
std::set<std::string> seen;

void walk(vpiHandle scope, const char* name) {
  if (scope) {
    vpiHandle regs = vpi_iterate(vpiReg, scope);
    if (regs) {
      while (vpiHandle r = vpi_scan(regs)) {
        const char* reg_name = vpi_get_str(vpiName, r);
        if (reg_name && std::strcmp(reg_name, name) == 0) {
          std::string full = vpi_get_str(vpiFullName, r);
          if (seen.insert(full).second) found.push_back(full);
        }
      }
    }
  }
  for (int kind : {vpiModule, vpiInternalScope}) {
    vpiHandle mods = vpi_iterate(kind, scope);
    if (mods) {
      while (vpiHandle m = vpi_scan(mods)) walk(m, name);
    }
  }
}

}  // namespace

extern "C" int tb_flip_bit(const char* path, int word, int bit_index) {
  vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!mem) return -1;
  vpiHandle entry = vpi_handle_by_index(mem, word);
  if (!entry) return -2;
  int size = vpi_get(vpiSize, entry);
  if (bit_index < 0 || bit_index >= size) return -3;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(entry, &value);
  value.value.vector[bit_index / 32].aval ^= (1u << (bit_index % 32));
  vpi_put_value(entry, &value, nullptr, vpiNoDelay);
  return 0;
}

extern "C" int tb_get_bit(const char* path, int word, int bit_index) {
  vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!mem) return -1;
  vpiHandle entry = vpi_handle_by_index(mem, word);
  if (!entry) return -2;
  int size = vpi_get(vpiSize, entry);
  if (bit_index < 0 || bit_index >= size) return -3;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(entry, &value);
  return (value.value.vector[bit_index / 32].aval >> (bit_index % 32)) & 1;
}

extern "C" int tb_flip_vector_bit(const char* path, int bit_index) {
  vpiHandle reg = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!reg) return -1;
  int size = vpi_get(vpiSize, reg);
  if (bit_index < 0 || bit_index >= size) return -3;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(reg, &value);
  value.value.vector[bit_index / 32].aval ^= (1u << (bit_index % 32));
  vpi_put_value(reg, &value, nullptr, vpiNoDelay);
  return 0;
}

extern "C" int tb_vector_bits(const char* path) {
  vpiHandle reg = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!reg) return -1;
  return vpi_get(vpiSize, reg);
}

extern "C" int tb_word_bits(const char* path, int word) {
  vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!mem) return -1;
  vpiHandle entry = vpi_handle_by_index(mem, word);
  if (!entry) return -2;
  return vpi_get(vpiSize, entry);
}

extern "C" int tb_find_memories(const char* name) {
  found.clear();
  seen.clear();
  walk(nullptr, name);
  return static_cast<int>(found.size());
}

extern "C" const char* tb_memory_path(int index) {
  if (index < 0 || index >= static_cast<int>(found.size())) return "";
  return found[index].c_str();
}
