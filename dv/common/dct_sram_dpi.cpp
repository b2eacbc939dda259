// Registry of behavioral SRAM instances and their DPI backdoor
#include "dct_sram_dpi.h"

#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>

#include "svdpi.h"

// Exported from every behavioral dct_sram_sp instance
extern "C" void dct_sram_flip(int row, int bit_index);
extern "C" int dct_sram_peek(int row, int bit_index);
extern "C" void dct_sram_poke(int row, int bit_index, int value);

namespace {

struct SramEntry {
  svScope scope;
  std::string name;
  int depth;
  int width;
};

// Every SRAM is filed under its owner, the design it belongs to in a model with
// more than one, and the calls reach the SRAMs of the selected owner
std::map<std::pair<int, int>, SramEntry>& registry() {
  static std::map<std::pair<int, int>, SramEntry> entries;
  return entries;
}

std::function<int(const std::string&)>& owner_rule() {
  static std::function<int(const std::string&)> rule;
  return rule;
}

int selected_owner = 0;

const SramEntry* find_bit(int sram_id, int row, int bit) {
  auto it = registry().find({selected_owner, sram_id});
  if (it == registry().end()) return nullptr;
  const SramEntry& entry = it->second;
  if (row < 0 || row >= entry.depth || bit < 0 || bit >= entry.width) return nullptr;
  return &entry;
}

}  // namespace

// A model built again with the same hierarchy replaces the old entry. Two
// instances with one id would make injection ambiguous, so that stops the run.
extern "C" void dct_sram_register(int sram_id, int depth, int width) {
  svScope scope = svGetScope();
  const char* scope_name = svGetNameFromScope(scope);
  std::string name = scope_name ? scope_name : "";
  int owner = owner_rule() ? owner_rule()(name) : 0;
  auto it = registry().find({owner, sram_id});
  if (it != registry().end() && it->second.name != name) {
    std::fprintf(stderr, "dct_sram_register: SRAM_ID %d used by %s and %s\n", sram_id,
                 it->second.name.c_str(), name.c_str());
    std::abort();
  }
  registry()[{owner, sram_id}] = SramEntry{scope, name, depth, width};
}

void dct_sram_set_owner_rule(std::function<int(const std::string&)> rule) { owner_rule() = std::move(rule); }

void dct_sram_select_owner(int owner) { selected_owner = owner; }

bool dct_sram_known(int sram_id) { return registry().count({selected_owner, sram_id}) != 0; }

int dct_sram_depth(int sram_id) {
  auto it = registry().find({selected_owner, sram_id});
  return it == registry().end() ? -1 : it->second.depth;
}

int dct_sram_width(int sram_id) {
  auto it = registry().find({selected_owner, sram_id});
  return it == registry().end() ? -1 : it->second.width;
}

std::vector<int> dct_sram_ids() {
  std::vector<int> ids;
  for (const auto& item : registry()) {
    if (item.first.first == selected_owner) ids.push_back(item.first.second);
  }
  return ids;
}

bool dct_sram_flip_bit(int sram_id, int row, int bit) {
  const SramEntry* entry = find_bit(sram_id, row, bit);
  if (!entry) return false;
  svScope previous = svSetScope(entry->scope);
  dct_sram_flip(row, bit);
  svSetScope(previous);
  return true;
}

int dct_sram_peek_bit(int sram_id, int row, int bit) {
  const SramEntry* entry = find_bit(sram_id, row, bit);
  if (!entry) return -1;
  svScope previous = svSetScope(entry->scope);
  int value = dct_sram_peek(row, bit);
  svSetScope(previous);
  return value;
}

bool dct_sram_poke_bit(int sram_id, int row, int bit, int value) {
  const SramEntry* entry = find_bit(sram_id, row, bit);
  if (!entry) return false;
  svScope previous = svSetScope(entry->scope);
  dct_sram_poke(row, bit, value ? 1 : 0);
  svSetScope(previous);
  return true;
}

bool dct_sram_read_row(int sram_id, int row, std::vector<uint32_t>& words) {
  const SramEntry* entry = find_bit(sram_id, row, 0);
  if (!entry) return false;
  words.assign((entry->width + 31) / 32, 0);
  svScope previous = svSetScope(entry->scope);
  for (int bit = 0; bit < entry->width; bit++) {
    if (dct_sram_peek(row, bit)) words[bit / 32] |= 1u << (bit % 32);
  }
  svSetScope(previous);
  return true;
}

bool dct_sram_write_row(int sram_id, int row, const std::vector<uint32_t>& words) {
  const SramEntry* entry = find_bit(sram_id, row, 0);
  if (!entry || words.size() < static_cast<size_t>((entry->width + 31) / 32)) return false;
  svScope previous = svSetScope(entry->scope);
  for (int bit = 0; bit < entry->width; bit++) {
    dct_sram_poke(row, bit, (words[bit / 32] >> (bit % 32)) & 1u);
  }
  svSetScope(previous);
  return true;
}
