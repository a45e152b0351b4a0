#include "rmr_lsu.h"

namespace rmr {

uint64_t LoadStoreUnit::load(uint64_t address, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; ++i) {
    const uint64_t byte_address = address + i;
    uint8_t byte = memory_.read_byte(byte_address);
    for (const StoreEntry& entry : buffer_) {
      const uint64_t offset = byte_address - entry.address;
      if (offset < entry.size) byte = static_cast<uint8_t>(entry.data >> (8 * offset));
    }
    value |= static_cast<uint64_t>(byte) << (8 * i);
  }
  return value;
}

void LoadStoreUnit::store(uint64_t seq, uint64_t address, unsigned size, uint64_t data) {
  buffer_.push_back({seq, address, size, data});
}

void LoadStoreUnit::executed(uint64_t seq) {
  if (!order_.empty() && order_.front() == seq) order_.pop_front();
}

bool LoadStoreUnit::commit_store(uint64_t seq) {
  if (buffer_.empty() || buffer_.front().seq != seq) return false;
  const StoreEntry& entry = buffer_.front();
  memory_.write(entry.address, entry.size, entry.data);
  buffer_.pop_front();
  return true;
}

void LoadStoreUnit::squash(uint64_t first_squashed) {
  while (!order_.empty() && order_.back() >= first_squashed) order_.pop_back();
  while (!buffer_.empty() && buffer_.back().seq >= first_squashed) buffer_.pop_back();
}

}  // namespace rmr
