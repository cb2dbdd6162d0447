#include <cstdint>
#include <cstring>
#include <map>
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

// snapshots of whole arrays, to find the words the design has just written
namespace {

struct snapshot {
  std::vector<vpiHandle> entries;
  std::vector<std::vector<uint32_t>> words;
};

std::map<std::string, snapshot> snapshots;

std::vector<uint32_t> read_entry(vpiHandle entry, int size) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(entry, &value);
  std::vector<uint32_t> out((size + 31) / 32);
  for (size_t k = 0; k < out.size(); k++) out[k] = value.value.vector[k].aval;
  return out;
}

}  // namespace

extern "C" int tb_snap_memory(const char* path, int depth) {
  vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
  if (!mem) return -1;
  snapshot& snap = snapshots[path];
  snap.entries.clear();
  snap.words.clear();
  for (int w = 0; w < depth; w++) {
    vpiHandle entry = vpi_handle_by_index(mem, w);
    if (!entry) return -2;
    snap.entries.push_back(entry);
    snap.words.push_back(read_entry(entry, vpi_get(vpiSize, entry)));
  }
  return 0;
}

// one word written since the last call, picked at random among those that changed, or -1
extern "C" int tb_changed_word(const char* path, int pick) {
  auto it = snapshots.find(path);
  if (it == snapshots.end()) return -2;
  snapshot& snap = it->second;
  std::vector<int> changed;
  for (size_t w = 0; w < snap.entries.size(); w++) {
    std::vector<uint32_t> now = read_entry(snap.entries[w], vpi_get(vpiSize, snap.entries[w]));
    if (now != snap.words[w]) {
      changed.push_back(static_cast<int>(w));
      snap.words[w] = now;
    }
  }
  if (changed.empty()) return -1;
  return changed[static_cast<unsigned>(pick) % changed.size()];
}

// 1 when one word differs from its snapshot, which is left as it was
extern "C" int tb_word_changed(const char* path, int word) {
  auto it = snapshots.find(path);
  if (it == snapshots.end()) return -2;
  snapshot& snap = it->second;
  if (word < 0 || word >= static_cast<int>(snap.entries.size())) return -3;
  vpiHandle entry = snap.entries[word];
  return read_entry(entry, vpi_get(vpiSize, entry)) != snap.words[word] ? 1 : 0;
}
