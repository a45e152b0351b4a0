#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace rmr {

class Memory;

// A statically linked ELF64 little-endian RISC-V program: its loadable
// segments, entry point and symbol table.
class ElfImage {
 public:
  struct Segment {
    uint64_t address = 0;
    std::vector<uint8_t> bytes;  // file contents padded with zeros to the memory size
  };

  bool read(const std::string& path, std::string* error);
  void load_into(Memory& memory) const;
  bool symbol(const std::string& name, uint64_t* value) const;
  uint64_t entry() const { return entry_; }

 private:
  uint64_t entry_ = 0;
  std::vector<Segment> segments_;
  std::map<std::string, uint64_t> symbols_;
};

}  // namespace rmr
