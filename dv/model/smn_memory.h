#ifndef SMN_MEMORY_H
#define SMN_MEMORY_H

#include <array>
#include <cstdint>
#include <cstring>
#include <map>
#include <vector>

namespace smn {

// sparse byte memory of the 40-bit AXI space, unwritten bytes read zero
class Memory {
 public:
  static constexpr uint64_t kPageBytes = 4096;
  static constexpr uint64_t kAddressMask = (1ull << 40) - 1;

  uint8_t read8(uint64_t address) const {
    address &= kAddressMask;
    auto page = pages_.find(address / kPageBytes);
    return page == pages_.end() ? 0 : page->second[address % kPageBytes];
  }

  void write8(uint64_t address, uint8_t value) {
    address &= kAddressMask;
    page(address)[address % kPageBytes] = value;
  }

  void read(uint64_t address, void* data, size_t bytes) const {
    auto* out = static_cast<uint8_t*>(data);
    for (size_t i = 0; i < bytes; ++i) out[i] = read8(address + i);
  }

  void write(uint64_t address, const void* data, size_t bytes) {
    const auto* in = static_cast<const uint8_t*>(data);
    for (size_t i = 0; i < bytes; ++i) write8(address + i, in[i]);
  }

  uint32_t read32(uint64_t address) const {
    uint32_t value = 0;
    for (int i = 3; i >= 0; --i) value = (value << 8) | read8(address + i);
    return value;
  }

  void write32(uint64_t address, uint32_t value) {
    for (int i = 0; i < 4; ++i) write8(address + i, static_cast<uint8_t>(value >> (8 * i)));
  }

  void fill(uint64_t address, uint8_t value, size_t bytes) {
    for (size_t i = 0; i < bytes; ++i) write8(address + i, value);
  }

  std::vector<uint64_t> page_numbers() const {
    std::vector<uint64_t> numbers;
    for (const auto& entry : pages_) numbers.push_back(entry.first);
    return numbers;
  }

  bool has_page(uint64_t number) const { return pages_.count(number) != 0; }

 private:
  std::array<uint8_t, kPageBytes>& page(uint64_t address) {
    auto& entry = pages_[address / kPageBytes];
    return entry;
  }

  std::map<uint64_t, std::array<uint8_t, kPageBytes>> pages_;
};

}  // namespace smn

#endif
