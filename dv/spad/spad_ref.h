#pragma once

#include <cstdint>
#include <unordered_map>
#include <vector>

// reference scratchpad, written from the port contract, with the bytes, the
// injected bit errors of every word and the outcome of each request
namespace spad_ref {

constexpr int kGroups = 8;
constexpr int kLanes = 8;
constexpr int kParamWords = 2048;
constexpr int kCodeBits = 72;

constexpr uint8_t kEvEccDouble = 0x20;
constexpr uint8_t kEvScrubDouble = 0x10;
constexpr uint8_t kUnitDma = 3;
constexpr uint8_t kUnitArray = 5;
constexpr uint8_t kUnitRequant = 7;
constexpr uint8_t kUnitSoftmax = 8;
constexpr uint8_t kUnitLayernorm = 9;
constexpr uint8_t kUnitErrmgr = 10;
constexpr uint8_t kUnitScrubber = 11;

enum Port { kStr, kTld, kRqr, kRqw, kSmx, kLnm, kDmar, kDmaw, kErw, kNumPorts };

inline uint8_t unit_of(int port) {
  switch (port) {
    case kStr:
    case kTld:
      return kUnitArray;
    case kRqr:
    case kRqw:
      return kUnitRequant;
    case kSmx:
      return kUnitSoftmax;
    case kLnm:
      return kUnitLayernorm;
    case kErw:
      return kUnitErrmgr;
    default:
      return kUnitDma;
  }
}

struct Request {
  int port = 0;
  bool write = false;
  bool wide = false;
  uint32_t addr = 0;
  uint8_t data[64] = {};
  uint64_t strobes = 0;
  uint8_t lanes = 0xff;  // read lane enables of str and tld, by slot
};

struct Event {
  uint8_t code = 0;
  uint8_t unit = 0;
  uint32_t addr = 0;
};

struct Outcome {
  bool merged = false;  // some lane was a read-modify-write
  uint8_t data[64] = {};
  uint8_t known[64] = {};  // byte is checked
  int bytes = 0;
  bool poison = false;
  std::vector<Event> events;  // one for each word with a double-bit error, in address order
  int corrections = 0;
  std::vector<uint32_t> corrected_words;
};

inline bool is_param(uint32_t addr) { return (addr >> 20) & 1; }

class Model {
 public:
  explicit Model(int depth) : depth_(depth) { clear(); }

  int depth() const { return depth_; }

  void clear() {
    group_mem_.assign(static_cast<size_t>(kGroups) * depth_ * kLanes * 8, 0);
    param_mem_.assign(static_cast<size_t>(kParamWords) * 8, 0);
    flips_.clear();
  }

  static int slots_of(const Request& request) {
    if (is_param(request.addr) || request.port == kErw) return 1;
    bool wide = request.port == kRqw || request.port == kLnm || (request.port == kTld && request.wide);
    return wide ? 8 : 4;
  }

  // a read lane that is not enabled and a write lane without strobes are
  // not part of the request
  static bool in_request(const Request& request, int slot) {
    if (request.write) return request.port == kErw || ((request.strobes >> (slot * 8)) & 0xff) != 0;
    if (request.port == kStr || request.port == kTld) return (request.lanes >> slot) & 1;
    return true;
  }

  // byte addresses of the words a request covers, in request order, and
  // their slots; lanes past the last row of a group wrap into row 0 of the
  // next group
  std::vector<uint32_t> words_of(const Request& request, std::vector<int>* slots = nullptr) const {
    std::vector<uint32_t> words;
    if (is_param(request.addr) || request.port == kErw) {
      if (!in_request(request, 0)) return words;
      words.push_back(request.addr & ~7u);
      if (slots) slots->push_back(0);
      return words;
    }
    int count = slots_of(request);
    uint32_t group = (request.addr >> 17) & 7;
    uint32_t row = (request.addr >> 6) & 0x7ff;
    uint32_t lane = (request.addr >> 3) & 7;
    for (int slot = 0; slot < count; ++slot) {
      if (!in_request(request, slot)) continue;
      uint32_t position = lane + slot;
      uint32_t word_group = group;
      uint32_t word_row = row + position / kLanes;
      uint32_t word_lane = position % kLanes;
      if (word_row >= static_cast<uint32_t>(depth_)) {
        word_row -= depth_;
        ++word_group;
      }
      words.push_back((word_group << 17) | (word_row << 6) | (word_lane << 3));
      if (slots) slots->push_back(slot);
    }
    return words;
  }

  uint8_t* bytes_of(uint32_t word_addr) {
    if (is_param(word_addr)) {
      uint32_t word = (word_addr >> 3) & 0x7ff;
      return &param_mem_[word * 8];
    }
    uint32_t group = (word_addr >> 17) & 7;
    uint32_t row = (word_addr >> 6) & 0x7ff;
    uint32_t lane = (word_addr >> 3) & 7;
    size_t index = ((static_cast<size_t>(group) * depth_ + row) * kLanes + lane) * 8;
    return &group_mem_[index];
  }

  int flips_of(uint32_t word_addr) const {
    auto found = flips_.find(word_addr);
    return found == flips_.end() ? 0 : static_cast<int>(found->second.size());
  }

  // a second distinct bit makes the word uncorrectable, a third is refused
  bool add_flip(uint32_t word_addr, int bit_index) {
    auto& bits = flips_[word_addr];
    for (int bit : bits) {
      if (bit == bit_index) return false;
    }
    if (bits.size() >= 2) return false;
    bits.push_back(bit_index);
    return true;
  }

  void clear_flips(uint32_t word_addr) { flips_.erase(word_addr); }

  Outcome apply(const Request& request) {
    Outcome outcome;
    std::vector<int> slots;
    std::vector<uint32_t> words = words_of(request, &slots);
    outcome.bytes = slots_of(request) * 8;
    // bytes of lanes outside the request read as zero
    if (!request.write) {
      for (int index = 0; index < outcome.bytes; ++index) outcome.known[index] = 1;
    }
    for (size_t item = 0; item < words.size(); ++item) {
      uint32_t word = words[item];
      int slot = slots[item];
      uint8_t* bytes = bytes_of(word);
      int flips = flips_of(word);
      if (!request.write) {
        if (flips == 2) {
          outcome.poison = true;
          note_event(outcome, request.port, word);
          for (int index = 0; index < 8; ++index) outcome.known[slot * 8 + index] = 0;
        } else {
          if (flips == 1) note_correction(outcome, word);
          for (int index = 0; index < 8; ++index) {
            outcome.data[slot * 8 + index] = bytes[index];
            outcome.known[slot * 8 + index] = 1;
          }
        }
        continue;
      }
      uint8_t strobes = static_cast<uint8_t>(request.strobes >> (slot * 8));
      if (strobes != 0xff) {
        outcome.merged = true;
        if (flips == 1) note_correction(outcome, word);
        if (flips == 2) {
          note_event(outcome, request.port, word);
          for (int index = 0; index < 8; ++index) bytes[index] = 0;
        }
      }
      // the error manager's port carries no data and writes zero
      for (int index = 0; index < 8; ++index) {
        if ((strobes >> index) & 1) bytes[index] = request.port == kErw ? 0 : request.data[slot * 8 + index];
      }
      clear_flips(word);
    }
    return outcome;
  }

 private:
  void note_event(Outcome& outcome, int port, uint32_t word) {
    Event event;
    event.code = kEvEccDouble;
    event.unit = unit_of(port);
    event.addr = word;
    outcome.events.push_back(event);
  }

  void note_correction(Outcome& outcome, uint32_t word) {
    ++outcome.corrections;
    outcome.corrected_words.push_back(word);
  }

  int depth_;
  std::vector<uint8_t> group_mem_;
  std::vector<uint8_t> param_mem_;
  std::unordered_map<uint32_t, std::vector<int>> flips_;
};

}  // namespace spad_ref
