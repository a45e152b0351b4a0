#pragma once

#include <cstdint>
#include <deque>

#include "rmr_memory.h"

namespace rmr {

// Loads and stores execute in program order. Executed stores wait in a store
// buffer that loads read through, and reach memory when they commit.
class LoadStoreUnit {
 public:
  explicit LoadStoreUnit(Memory& memory) : memory_(memory) {}

  void reset() {
    order_.clear();
    buffer_.clear();
  }

  void dispatched(uint64_t seq) { order_.push_back(seq); }
  bool next_in_order(uint64_t seq) const { return !order_.empty() && order_.front() == seq; }
  uint64_t load(uint64_t address, unsigned size) const;
  void store(uint64_t seq, uint64_t address, unsigned size, uint64_t data);
  void executed(uint64_t seq);
  bool commit_store(uint64_t seq);
  void squash(uint64_t first_squashed);
  bool empty() const { return order_.empty() && buffer_.empty(); }

 private:
  struct StoreEntry {
    uint64_t seq;
    uint64_t address;
    unsigned size;
    uint64_t data;
  };

  Memory& memory_;
  std::deque<uint64_t> order_;
  std::deque<StoreEntry> buffer_;
};

}  // namespace rmr
