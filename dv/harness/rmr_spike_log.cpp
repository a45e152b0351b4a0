#include "rmr_spike_log.h"

#include <fstream>
#include <sstream>
#include <vector>

namespace rmr {

namespace {

bool parse_hex(const std::string& text, uint64_t* value) {
  if (text.size() < 3 || text[0] != '0' || text[1] != 'x') return false;
  uint64_t result = 0;
  for (size_t i = 2; i < text.size(); ++i) {
    const char c = text[i];
    unsigned digit;
    if (c >= '0' && c <= '9') {
      digit = c - '0';
    } else if (c >= 'a' && c <= 'f') {
      digit = c - 'a' + 10;
    } else if (c >= 'A' && c <= 'F') {
      digit = c - 'A' + 10;
    } else {
      return false;
    }
    if (i > 17) return false;
    result = (result << 4) | digit;
  }
  *value = result;
  return true;
}

bool parse_register(const std::string& text, char prefix, unsigned* number) {
  if (text.size() < 2 || text.size() > 3 || text[0] != prefix) return false;
  unsigned value = 0;
  for (size_t i = 1; i < text.size(); ++i) {
    if (text[i] < '0' || text[i] > '9') return false;
    value = value * 10 + (text[i] - '0');
  }
  if (value > 31) return false;
  *number = value;
  return true;
}

// One line: core N: PRIV PC (INSN) followed by register, CSR and memory items.
bool parse_line(const std::string& line, PathEntry* entry, unsigned* frm) {
  std::istringstream stream(line);
  std::vector<std::string> token;
  for (std::string word; stream >> word;) token.push_back(word);
  if (token.size() < 4 || token[0] != "core" || token[1].empty() || token[1].back() != ':') return false;
  size_t at = 2;
  if (token[at].size() == 1 && token[at][0] >= '0' && token[at][0] <= '3') ++at;
  if (at + 1 >= token.size() || !parse_hex(token[at], &entry->pc)) return false;
  const std::string& word = token[at + 1];
  uint64_t insn;
  if (word.size() < 4 || word.front() != '(' || word.back() != ')' ||
      !parse_hex(word.substr(1, word.size() - 2), &insn) || insn > 0xffffffffull) {
    return false;
  }
  entry->insn = static_cast<uint32_t>(insn);

  for (at += 2; at < token.size();) {
    const std::string& name = token[at];
    unsigned number;
    uint64_t value;
    if (name == "mem") {
      if (at + 1 >= token.size() || !parse_hex(token[at + 1], &entry->address)) return false;
      entry->memory = true;
      at += 2;
      if (at < token.size() && parse_hex(token[at], &value)) {
        entry->store = true;
        entry->store_value = value;
        ++at;
      }
      continue;
    }
    if (at + 1 >= token.size() || !parse_hex(token[at + 1], &value)) return false;
    if (parse_register(name, 'x', &number) || parse_register(name, 'f', &number)) {
      if (entry->writes) return false;
      entry->writes = true;
      entry->write_fp = name[0] == 'f';
      entry->write_reg = number;
      entry->write_value = value;
    } else if (name.size() > 1 && name[0] == 'c' && name[1] >= '0' && name[1] <= '9') {
      if (name == "c2_frm") *frm = value & 7;
      if (name == "c3_fcsr") *frm = (value >> 5) & 7;
    } else {
      return false;
    }
    at += 2;
  }
  return true;
}

}  // namespace

bool SpikeLog::read(const std::string& file, uint64_t entry, uint64_t tohost, Path* path, std::string* error) {
  std::ifstream stream(file);
  if (!stream) {
    *error = "cannot open log " + file;
    return false;
  }
  path->clear();
  bool started = false;
  unsigned frm = 0;
  unsigned line_number = 0;
  for (std::string line; std::getline(stream, line);) {
    ++line_number;
    if (line.find_first_not_of(" \t\r") == std::string::npos) continue;
    PathEntry item;
    unsigned next_frm = frm;
    if (!parse_line(line, &item, &next_frm)) {
      *error = "unparsed log line " + std::to_string(line_number) + ": " + line;
      return false;
    }
    if (!started && item.pc != entry) continue;
    started = true;
    item.frm = frm;
    frm = next_frm;
    path->push_back(item);
    if (item.memory && item.store && item.address == tohost) return true;
  }
  *error = started ? "log " + file + " ends before the store to tohost"
                   : "log " + file + " never reaches the entry point";
  return false;
}

}  // namespace rmr
