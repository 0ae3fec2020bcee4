#ifndef SMN_SRAM_H
#define SMN_SRAM_H

#include <svdpi.h>
#include <verilated.h>

#include <unistd.h>

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vsmn_npu_top__Dpi.h"

namespace smn {

// The behavioural RAM models export flip, peek and fill. Every instance is
// found by the exports of its scope, so the harness needs no knowledge of
// the hierarchy above them.
class SramAccess {
 public:
  struct Instance {
    std::string name;
    bool macro;  // false for the register-file model
    unsigned words;
  };

  // The scope dump is a Verilator extension and the simulator leaves it
  // empty, while svGetScopeFromName() with a full name is in the DPI
  // standard and works in both. So a list of the scopes taken from the dump
  // is kept beside the harness and read when the dump has nothing. Returns
  // an empty string, or what went wrong with the list.
  std::string discover(VerilatedContext* context, const std::string& list_path = "") {
    instances_.clear();
    std::string text = capture([context]() { context->scopesDump(); });
    std::string scope;
    size_t position = 0;
    while (position < text.size()) {
      size_t end = text.find('\n', position);
      if (end == std::string::npos) end = text.size();
      std::string line = text.substr(position, end - position);
      position = end + 1;
      size_t colon = line.find(": ");
      if (colon == std::string::npos) continue;
      std::string value = line.substr(colon + 2);
      if (line.find("SCOPE ") != std::string::npos) {
        scope = value;
      } else if (line.find("DPI-EXPORT") != std::string::npos) {
        if (value == "smn_sram_peek") instances_.push_back({scope, true, 2048});
        if (value == "smn_rf_peek") instances_.push_back({scope, false, 64});
      }
    }
    if (list_path.empty()) return "";

    std::vector<Instance> listed;
    FILE* file = std::fopen(list_path.c_str(), "r");
    if (!file) return "cannot read the RAM scope list " + list_path;
    char kind[32];
    char name[1024];
    while (std::fscanf(file, "%31s %1023s", kind, name) == 2) {
      std::string word(kind);
      listed.push_back({name, word == "macro", word == "macro" ? 2048u : 64u});
    }
    std::fclose(file);

    if (!instances_.empty()) {
      bool same = listed.size() == instances_.size();
      for (size_t i = 0; same && i < listed.size(); ++i) {
        same = listed[i].name == instances_[i].name && listed[i].macro == instances_[i].macro;
      }
      return same ? "" : "the RAM scope list " + list_path + " differs from the scope dump; rewrite it with +sram_scopes_write";
    }
    for (const Instance& instance : listed) {
      if (!svGetScopeFromName(instance.name.c_str())) return "no scope named " + instance.name;
    }
    instances_ = listed;
    return "";
  }

  bool write_list(const std::string& path) const {
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) return false;
    for (const Instance& instance : instances_) {
      std::fprintf(file, "%s %s\n", instance.macro ? "macro" : "regfile", instance.name.c_str());
    }
    return std::fclose(file) == 0;
  }

  const std::vector<Instance>& instances() const { return instances_; }

  void flip(size_t instance, unsigned word, unsigned bit) {
    select(instance);
    if (instances_[instance].macro) {
      smn_sram_flip(static_cast<int>(word), static_cast<int>(bit));
    } else {
      smn_rf_flip(static_cast<int>(word), static_cast<int>(bit));
    }
  }

  uint64_t peek(size_t instance, unsigned word) {
    select(instance);
    uint64_t low;
    uint64_t high;
    if (instances_[instance].macro) {
      low = static_cast<uint32_t>(smn_sram_peek(static_cast<int>(word), 0));
      high = static_cast<uint32_t>(smn_sram_peek(static_cast<int>(word), 1));
    } else {
      low = static_cast<uint32_t>(smn_rf_peek(static_cast<int>(word), 0));
      high = static_cast<uint32_t>(smn_rf_peek(static_cast<int>(word), 1));
    }
    return low | (high << 32);
  }

  void fill_all(uint32_t seed) {
    for (size_t i = 0; i < instances_.size(); ++i) {
      select(i);
      int value = static_cast<int>(seed * 2654435761u + static_cast<uint32_t>(i));
      if (instances_[i].macro) {
        smn_sram_fill(value);
      } else {
        smn_rf_fill(value);
      }
    }
  }

  // contents of every macro word, to find the words a step wrote
  std::vector<std::vector<uint64_t>> snapshot() {
    std::vector<std::vector<uint64_t>> image(instances_.size());
    for (size_t i = 0; i < instances_.size(); ++i) {
      if (!instances_[i].macro) continue;
      image[i].resize(instances_[i].words);
      for (unsigned w = 0; w < instances_[i].words; ++w) image[i][w] = peek(i, w);
    }
    return image;
  }

 private:
  void select(size_t instance) { svSetScope(svGetScopeFromName(instances_[instance].name.c_str())); }

  template <class Print>
  static std::string capture(Print print) {
    std::fflush(stdout);
    FILE* file = std::tmpfile();
    if (!file) return "";
    int saved = dup(STDOUT_FILENO);
    dup2(fileno(file), STDOUT_FILENO);
    print();
    std::fflush(stdout);
    dup2(saved, STDOUT_FILENO);
    close(saved);
    std::string text;
    std::rewind(file);
    char buffer[512];
    while (std::fgets(buffer, sizeof buffer, file)) text += buffer;
    std::fclose(file);
    return text;
  }

  std::vector<Instance> instances_;
};

}  // namespace smn

#endif
