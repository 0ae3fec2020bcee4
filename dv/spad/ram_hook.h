#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "svdpi.h"

// exported by rtl/models
extern "C" {
void smn_sram_flip(int word, int bit_index);
int smn_sram_peek(int word, int part);
void smn_sram_fill(int seed);
void smn_rf_flip(int word, int bit_index);
int smn_rf_peek(int word, int part);
void smn_rf_fill(int seed);
}

namespace ram_hook {

constexpr int kSramBits = 39;
constexpr int kSramWords = 2048;
constexpr int kRfBits = 64;
constexpr int kRfWords = 64;

// scope of one macro in a wrapper instance, for example
// "TOP.tb.u_ram.g_macro.g_row[0].g_col[1].u_macro" for ("TOP.tb.u_ram", 0, 1)
inline std::string scope_of(const std::string& wrapper, int row, int col) {
  return wrapper + ".g_macro.g_row[" + std::to_string(row) + "].g_col[" +
         std::to_string(col) + "].u_macro";
}

inline svScope scope(const std::string& name) {
  svScope handle = svGetScopeFromName(name.c_str());
  return handle;
}

inline bool flip_sram(const std::string& name, int word, int bit_index) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  smn_sram_flip(word, bit_index);
  return true;
}

inline bool fill_sram(const std::string& name, int seed) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  smn_sram_fill(seed);
  return true;
}

inline bool peek_sram(const std::string& name, int word, uint64_t* value) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  uint64_t low = static_cast<uint32_t>(smn_sram_peek(word, 0));
  uint64_t high = static_cast<uint32_t>(smn_sram_peek(word, 1));
  *value = low | (high << 32);
  return true;
}

inline bool flip_rf(const std::string& name, int word, int bit_index) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  smn_rf_flip(word, bit_index);
  return true;
}

inline bool fill_rf(const std::string& name, int seed) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  smn_rf_fill(seed);
  return true;
}

inline bool peek_rf(const std::string& name, int word, uint64_t* value) {
  svScope handle = scope(name);
  if (!handle) return false;
  svSetScope(handle);
  uint64_t low = static_cast<uint32_t>(smn_rf_peek(word, 0));
  uint64_t high = static_cast<uint32_t>(smn_rf_peek(word, 1));
  *value = low | (high << 32);
  return true;
}

// the contents smn_*_fill(seed) writes, word by word
inline std::vector<uint64_t> fill_pattern(int seed, int words, int bits) {
  uint32_t state = seed == 0 ? 0x2545f491u : static_cast<uint32_t>(seed);
  auto next = [&state]() {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  };
  std::vector<uint64_t> pattern(words);
  uint64_t mask = bits == 64 ? ~0ull : ((1ull << bits) - 1);
  for (int word = 0; word < words; ++word) {
    uint64_t low = next();
    uint64_t high = next();
    pattern[word] = (low | (high << 32)) & mask;
  }
  return pattern;
}

}  // namespace ram_hook
