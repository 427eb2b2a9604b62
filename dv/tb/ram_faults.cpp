#include "ram_faults.h"

#include <cstdio>
#include <cstdlib>
#include <stdexcept>

namespace bss {

namespace {

struct Registry {
  std::vector<std::string> paths;
  std::vector<StuckMode> modes;
  int tag_macro_ids[kTagBanks][kTagMacrosPerBank];

  Registry() {
    for (auto& bank : tag_macro_ids)
      for (int& id : bank) id = -1;
  }
};

Registry& registry() {
  static Registry instance;
  return instance;
}

// Tag-table macro number (bank * 8 + macro) in a path such as
// "TOP.bss_top.u_classify.u_tag_table.g_macro[11].u_ram.g_128x64.u_macro", or -1
int tag_macro_number(const std::string& path) {
  size_t table = path.find("u_tag_table");
  if (table == std::string::npos) return -1;
  const std::string label = "g_macro[";
  size_t start = path.find(label, table);
  if (start == std::string::npos) return -1;
  start += label.size();
  char* end = nullptr;
  long number = std::strtol(path.c_str() + start, &end, 10);
  if (end == path.c_str() + start || *end != ']') return -1;
  if (number < 0 || number >= kTagBanks * kTagMacrosPerBank) return -1;
  return int(number);
}

void check_range(int bank, int macro) {
  if (bank < 0 || bank >= kTagBanks || macro < 0 || macro >= kTagMacrosPerBank)
    throw std::invalid_argument("no tag-table macro " + std::to_string(macro) + " in bank " +
                                std::to_string(bank));
}

}  // namespace

void set_tag_macro_stuck(int bank, int macro, StuckMode mode) {
  check_range(bank, macro);
  int id = registry().tag_macro_ids[bank][macro];
  if (id < 0)
    throw std::runtime_error("tag-table macro " + std::to_string(macro) + " of bank " +
                             std::to_string(bank) + " is not registered by the RAM model");
  registry().modes[size_t(id)] = mode;
}

void release_tag_macros() {
  for (auto& bank : registry().tag_macro_ids)
    for (int id : bank)
      if (id >= 0) registry().modes[size_t(id)] = StuckMode::none;
}

std::vector<int> tag_macro_indices(int bank, int macro) {
  check_range(bank, macro);
  std::vector<int> indices;
  for (int offset = 0; offset < kTagIndicesPerMacro; offset++)
    indices.push_back(macro * kTagIndicesPerMacro + offset);
  return indices;
}

int tag_macro_of_index(int index) {
  if (index < 0 || index >= kTagMacrosPerBank * kTagIndicesPerMacro)
    throw std::invalid_argument("no tag index " + std::to_string(index));
  return index / kTagIndicesPerMacro;
}

const std::vector<std::string>& ram_macro_paths() { return registry().paths; }

}  // namespace bss

// CALLED BY THE MACRO MODEL

extern "C" int bss_ram_register(const char* path) {
  auto& table = bss::registry();
  int id = int(table.paths.size());
  table.paths.emplace_back(path);
  table.modes.push_back(bss::StuckMode::none);

  int number = bss::tag_macro_number(table.paths.back());
  if (number >= 0) {
    int bank = number / bss::kTagMacrosPerBank;
    int macro = number % bss::kTagMacrosPerBank;
    // An exception would have to cross the simulator's generated code.
    if (table.tag_macro_ids[bank][macro] >= 0) {
      std::fprintf(stderr, "tag-table macro registered twice: %s\n", path);
      std::abort();
    }
    table.tag_macro_ids[bank][macro] = id;
  }
  return id;
}

extern "C" int bss_ram_stuck_mode(int id) {
  auto& table = bss::registry();
  if (id < 0 || size_t(id) >= table.modes.size()) return int(bss::StuckMode::none);
  return int(table.modes[size_t(id)]);
}
