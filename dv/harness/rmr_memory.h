#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace rmr {

// Sparse byte memory. A byte that was never written reads as zero, which is
// what a load of an unmapped address returns.
class Memory {
 public:
  void clear() { pages_.clear(); }
  void write_bytes(uint64_t address, const std::vector<uint8_t>& bytes);
  uint8_t read_byte(uint64_t address) const;
  void write_byte(uint64_t address, uint8_t value);
  uint64_t read(uint64_t address, unsigned size) const;
  void write(uint64_t address, unsigned size, uint64_t value);

 private:
  static constexpr unsigned kPageBits = 12;
  using Page = std::array<uint8_t, 1u << kPageBits>;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

}  // namespace rmr
