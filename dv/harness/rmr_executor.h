#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace rmr {

enum class InsnKind {
  Unsupported,
  Lui,
  Auipc,
  Jal,
  Jalr,
  Branch,
  Load,
  Store,
  IntAlu,
  Fence,
  Csr,
  FpLoad,
  FpStore,
  FpFused,
  FpAlu,
};

// Register fields and classes of one instruction, as the harness executes it.
struct Decoded {
  InsnKind kind = InsnKind::Unsupported;
  bool rd_valid = false;
  bool rd_fp = false;
  unsigned rd = 0;
  std::array<bool, 3> src_valid{};
  std::array<bool, 3> src_fp{};
  std::array<unsigned, 3> src{};
  bool branch = false;  // conditional branch or jalr
  bool jump = false;    // jal or jalr
  unsigned mem_size = 0;
  bool mem_signed = false;
  int move_source = -1;  // source index of an eligible move, -1 for any other µop

  bool supported() const { return kind != InsnKind::Unsupported; }
  bool load() const { return kind == InsnKind::Load || kind == InsnKind::FpLoad; }
  bool store() const { return kind == InsnKind::Store || kind == InsnKind::FpStore; }
  bool memory() const { return load() || store(); }
};

struct ExecResult {
  uint64_t value = 0;      // destination value; a load's value comes from the load-store unit
  bool taken = false;      // branch or jump taken
  uint64_t target = 0;
  uint64_t address = 0;    // load or store address
  uint64_t store_data = 0;
};

class Executor {
 public:
  static Decoded decode(uint32_t insn);

  // Sources in rs1, rs2, rs3 order. frm is the dynamic rounding mode.
  static ExecResult execute(const Decoded& decoded, uint32_t insn, uint64_t pc,
                            const std::array<uint64_t, 3>& source, unsigned frm);

  // Extends the raw bytes of a load to its destination value.
  static uint64_t load_value(const Decoded& decoded, uint64_t raw);

  static std::string describe(uint32_t insn);
};

}  // namespace rmr
