#include "rmr_random_program.h"

#include <array>

#include "rmr_insn_generator.h"
#include "rmr_executor.h"
#include "rmr_memory.h"
#include "rmr_random.h"

namespace rmr {

Path RandomProgram::generate(Random& random, unsigned length, unsigned int_regs, unsigned fp_regs, double fp,
                             double fsw) {
  InsnGenerator generator(int_regs, fp_regs);
  InsnGenerator::Mix mix;
  mix.stores = true;
  mix.jumps = true;
  mix.fp = fp;
  mix.fsw = fsw;

  std::array<uint64_t, 32> x{};
  std::array<uint64_t, 32> f{};
  Memory memory;
  uint64_t pc = 0x80000000ull;
  Path path;
  path.reserve(length);

  // The path ends on an instruction that falls through, because the drain
  // that the harness appends starts at the next word.
  for (unsigned i = 0; i < length || (!path.empty() && pc != path.back().pc + 4); ++i) {
    PathEntry entry;
    entry.pc = pc;
    entry.insn = generator.next(random, mix);
    const Decoded decoded = Executor::decode(entry.insn);

    std::array<uint64_t, 3> source{};
    for (unsigned s = 0; s < 3; ++s) {
      if (!decoded.src_valid[s]) continue;
      source[s] = decoded.src_fp[s] ? f[decoded.src[s]] : x[decoded.src[s]];
    }
    ExecResult result = Executor::execute(decoded, entry.insn, pc, source, 0);

    if (decoded.load()) {
      result.value = Executor::load_value(decoded, memory.read(result.address, decoded.mem_size));
      entry.memory = true;
      entry.address = result.address;
    } else if (decoded.store()) {
      memory.write(result.address, decoded.mem_size, result.store_data);
      entry.memory = true;
      entry.store = true;
      entry.address = result.address;
      entry.store_value = result.store_data;
    }

    if (decoded.rd_valid) {
      entry.writes = true;
      entry.write_fp = decoded.rd_fp;
      entry.write_reg = decoded.rd;
      entry.write_value = result.value;
      if (decoded.rd_fp) {
        f[decoded.rd] = result.value;
      } else {
        x[decoded.rd] = result.value;
      }
    }

    pc = result.taken ? result.target : pc + 4;
    path.push_back(entry);
  }
  return path;
}

}  // namespace rmr
