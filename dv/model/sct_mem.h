#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>

namespace sct {

class Memory {
 public:
  static constexpr uint32_t kPageBytes = 4096;
  using Page = std::array<uint8_t, kPageBytes>;

  uint8_t read8(uint32_t addr) const {
    auto it = pages_.find(addr / kPageBytes);
    return it == pages_.end() ? 0 : (*it->second)[addr % kPageBytes];
  }

  void write8(uint32_t addr, uint8_t value) { page(addr)[addr % kPageBytes] = value; }

  uint32_t read(uint32_t addr, int bytes) const {
    uint32_t value = 0;
    for (int i = 0; i < bytes; i++) value |= static_cast<uint32_t>(read8(addr + i)) << (8 * i);
    return value;
  }

  void write(uint32_t addr, uint32_t value, int bytes) {
    for (int i = 0; i < bytes; i++) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }

  uint32_t read32(uint32_t addr) const { return read(addr, 4); }
  void write32(uint32_t addr, uint32_t value) { write(addr, value, 4); }

  void copy_from(const Memory& other) {
    pages_.clear();
    for (const auto& [index, data] : other.pages_) pages_[index] = std::make_unique<Page>(*data);
  }

  const std::map<uint32_t, std::unique_ptr<Page>>& pages() const { return pages_; }

 private:
  Page& page(uint32_t addr) {
    auto& slot = pages_[addr / kPageBytes];
    if (!slot) {
      slot = std::make_unique<Page>();
      slot->fill(0);
    }
    return *slot;
  }

  std::map<uint32_t, std::unique_ptr<Page>> pages_;
};

}  // namespace sct
