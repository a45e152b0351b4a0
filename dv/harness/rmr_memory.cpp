#include "rmr_memory.h"

namespace rmr {

uint8_t Memory::read_byte(uint64_t address) const {
  const auto page = pages_.find(address >> kPageBits);
  if (page == pages_.end()) return 0;
  return (*page->second)[address & ((1u << kPageBits) - 1)];
}

void Memory::write_byte(uint64_t address, uint8_t value) {
  auto& page = pages_[address >> kPageBits];
  if (!page) {
    page = std::make_unique<Page>();
    page->fill(0);
  }
  (*page)[address & ((1u << kPageBits) - 1)] = value;
}

void Memory::write_bytes(uint64_t address, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) write_byte(address + i, bytes[i]);
}

uint64_t Memory::read(uint64_t address, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; ++i) value |= static_cast<uint64_t>(read_byte(address + i)) << (8 * i);
  return value;
}

void Memory::write(uint64_t address, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; ++i) write_byte(address + i, static_cast<uint8_t>(value >> (8 * i)));
}

}  // namespace rmr
