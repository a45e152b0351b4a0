#include "rmr_elf.h"

#include <fstream>
#include <iterator>

#include "rmr_memory.h"

namespace rmr {

namespace {

uint64_t field(const std::vector<uint8_t>& data, uint64_t offset, unsigned size) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; ++i) value |= static_cast<uint64_t>(data[offset + i]) << (8 * i);
  return value;
}

bool inside(const std::vector<uint8_t>& data, uint64_t offset, uint64_t size) {
  return offset <= data.size() && size <= data.size() - offset;
}

}  // namespace

bool ElfImage::read(const std::string& path, std::string* error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    *error = "cannot open ELF file " + path;
    return false;
  }
  const std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());

  // HEADER
  if (data.size() < 64 || data[0] != 0x7f || data[1] != 'E' || data[2] != 'L' || data[3] != 'F') {
    *error = path + " is not an ELF file";
    return false;
  }
  if (data[4] != 2 || data[5] != 1 || field(data, 18, 2) != 243) {
    *error = path + " is not a little-endian ELF64 RISC-V file";
    return false;
  }
  entry_ = field(data, 24, 8);
  const uint64_t program_offset = field(data, 32, 8);
  const uint64_t section_offset = field(data, 40, 8);
  const uint64_t program_size = field(data, 54, 2);
  const uint64_t program_count = field(data, 56, 2);
  const uint64_t section_size = field(data, 58, 2);
  const uint64_t section_count = field(data, 60, 2);

  // LOADABLE SEGMENTS
  segments_.clear();
  for (uint64_t i = 0; i < program_count; ++i) {
    const uint64_t header = program_offset + i * program_size;
    if (!inside(data, header, 56)) {
      *error = path + ": program header outside the file";
      return false;
    }
    if (field(data, header, 4) != 1) continue;
    const uint64_t offset = field(data, header + 8, 8);
    const uint64_t file_size = field(data, header + 32, 8);
    const uint64_t memory_size = field(data, header + 40, 8);
    if (!inside(data, offset, file_size) || memory_size < file_size || memory_size > (uint64_t{1} << 30)) {
      *error = path + ": malformed loadable segment";
      return false;
    }
    Segment segment;
    segment.address = field(data, header + 24, 8);
    segment.bytes.assign(data.begin() + offset, data.begin() + offset + file_size);
    segment.bytes.resize(memory_size, 0);
    segments_.push_back(std::move(segment));
  }
  if (segments_.empty()) {
    *error = path + " has no loadable segment";
    return false;
  }

  // SYMBOLS
  symbols_.clear();
  for (uint64_t i = 0; i < section_count; ++i) {
    const uint64_t header = section_offset + i * section_size;
    if (!inside(data, header, 64) || field(data, header + 4, 4) != 2) continue;
    const uint64_t table = field(data, header + 24, 8);
    const uint64_t table_size = field(data, header + 32, 8);
    const uint64_t entry_size = field(data, header + 56, 8);
    const uint64_t link = field(data, header + 40, 4);
    const uint64_t string_header = section_offset + link * section_size;
    if (entry_size < 24 || !inside(data, table, table_size) || !inside(data, string_header, 64)) continue;
    const uint64_t strings = field(data, string_header + 24, 8);
    const uint64_t strings_size = field(data, string_header + 32, 8);
    if (!inside(data, strings, strings_size)) continue;
    for (uint64_t symbol = table; symbol + entry_size <= table + table_size; symbol += entry_size) {
      uint64_t name = strings + field(data, symbol, 4);
      std::string text;
      while (name < strings + strings_size && data[name] != 0) text.push_back(static_cast<char>(data[name++]));
      if (!text.empty()) symbols_[text] = field(data, symbol + 8, 8);
    }
  }
  return true;
}

void ElfImage::load_into(Memory& memory) const {
  for (const Segment& segment : segments_) memory.write_bytes(segment.address, segment.bytes);
}

bool ElfImage::symbol(const std::string& name, uint64_t* value) const {
  const auto found = symbols_.find(name);
  if (found == symbols_.end()) return false;
  *value = found->second;
  return true;
}

}  // namespace rmr
