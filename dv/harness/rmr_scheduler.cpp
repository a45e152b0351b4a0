#include "rmr_scheduler.h"

#include <array>
#include <sstream>
#include <vector>

#include "rmr_lsu.h"
#include "rmr_random.h"
#include "rmr_register_file.h"
#include "rmr_report.h"

namespace rmr {

namespace {

const Operand& source_operand(const Uop& uop, unsigned index) {
  return index == 0 ? uop.rename.rs1 : index == 1 ? uop.rename.rs2 : uop.rename.rs3;
}

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace

void Scheduler::reset() {
  waiting_.clear();
  executing_.clear();
  unvalidated_.clear();
  deferred_.clear();
}

void Scheduler::dispatched(Uop& uop) {
  // An eliminated move completes at dispatch. Its destination register is
  // its source's, which its producer writes, so it is neither marked busy
  // nor written here.
  if (uop.rename.move_elim) {
    uop.state = Uop::State::Done;
    uop.done_cycle = uop.dispatch_cycle + 1;
    return;
  }
  // A bypassed load's destination is its producer's value register, which
  // the producer writes, so it is neither marked busy nor written here.
  uop.state = Uop::State::Waiting;
  waiting_.insert(uop.seq);
  if (uop.rename.rd.valid && !uop.rename.byp_load) registers_.set_ready(uop.rename.rd.fp, uop.rename.rd.preg, false);
  if (uop.decoded.memory()) lsu_.dispatched(uop.seq);
  if (uop.rename.byp_load) unvalidated_.insert(uop.seq);
}

void Scheduler::squash(uint64_t first_squashed) {
  waiting_.erase(waiting_.lower_bound(first_squashed), waiting_.end());
  executing_.erase(executing_.lower_bound(first_squashed), executing_.end());
  unvalidated_.erase(unvalidated_.lower_bound(first_squashed), unvalidated_.end());
  deferred_.erase(deferred_.lower_bound(first_squashed), deferred_.end());
}

bool Scheduler::behind_unvalidated(uint64_t seq) const {
  return !unvalidated_.empty() && *unvalidated_.begin() < seq;
}

void Scheduler::check_deferred(uint64_t cycle) {
  while (!deferred_.empty() && !behind_unvalidated(deferred_.begin()->first)) {
    check_against_path(deferred_.begin()->second.uop, cycle, deferred_.begin()->second.store_data);
    deferred_.erase(deferred_.begin());
  }
}

bool Scheduler::sources_ready(const Uop& uop) const {
  for (unsigned s = 0; s < 3; ++s) {
    if (!uop.decoded.src_valid[s]) continue;
    const Operand& operand = source_operand(uop, s);
    if (!registers_.ready(operand.fp, operand.preg)) return false;
  }
  // A bypassed load also waits for the value it is checked against
  return !uop.rename.byp_load || registers_.ready(uop.rename.rd.fp, uop.rename.rd.preg);
}

void Scheduler::check_against_path(const Uop& uop, uint64_t cycle, uint64_t store_data) {
  const PathEntry& entry = path_[uop.path_index];
  const std::string where = "path index " + std::to_string(uop.path_index) + " pc " + hex(uop.pc) + " " +
                            Executor::describe(uop.insn);
  if (uop.decoded.memory()) {
    if (!entry.memory || entry.address != uop.address) {
      report_.fail(cycle, where + ": address " + hex(uop.address) + ", reference " + hex(entry.address));
    } else if (uop.decoded.store() && entry.store_value != store_data) {
      report_.fail(cycle, where + ": store data " + hex(store_data) + ", reference " + hex(entry.store_value));
    }
  }
  if ((uop.decoded.branch || uop.decoded.jump) && static_cast<size_t>(uop.path_index) + 1 < path_.size()) {
    const uint64_t next_pc = path_[uop.path_index + 1].pc;
    const uint64_t executed_next = uop.taken ? uop.target : uop.pc + 4;
    if (executed_next != next_pc) {
      report_.fail(cycle, where + ": branch goes to " + hex(executed_next) + ", reference " + hex(next_pc));
    }
  }
}

void Scheduler::issue(Uop& uop, uint64_t cycle) {
  std::array<uint64_t, 3> source{};
  for (unsigned s = 0; s < 3; ++s) {
    if (!uop.decoded.src_valid[s]) continue;
    const Operand& operand = source_operand(uop, s);
    source[s] = registers_.read(operand.fp, operand.preg);
  }
  const bool correct_path = uop.path_index >= 0;
  const unsigned frm = correct_path ? path_[uop.path_index].frm : 0;
  const ExecResult result = Executor::execute(uop.decoded, uop.insn, uop.pc, source, frm);
  uop.result = result.value;
  uop.taken = result.taken;
  uop.target = result.target;
  uop.address = result.address;

  // MEMORY
  if (uop.decoded.load()) {
    uop.result = Executor::load_value(uop.decoded, lsu_.load(result.address, uop.decoded.mem_size));
    if (uop.rename.byp_load && uop.result != registers_.read(uop.rename.rd.fp, uop.rename.rd.preg)) {
      uop.loaded_differs = true;
      uop.mismatch = true;
    } else if (uop.rename.byp_load) {
      unvalidated_.erase(uop.seq);
    }
  } else if (uop.decoded.store()) {
    lsu_.store(uop.seq, result.address, uop.decoded.mem_size, result.store_data);
  }
  if (uop.decoded.memory()) lsu_.executed(uop.seq);

  // CSR values come from the reference. A wrong-path CSR µop is squashed
  // before it commits, so any value does.
  if (uop.decoded.kind == InsnKind::Csr) uop.result = correct_path ? path_[uop.path_index].write_value : 0;

  if (correct_path && behind_unvalidated(uop.seq)) {
    deferred_.emplace(uop.seq, Deferred{uop, result.store_data});
  } else if (correct_path) {
    check_against_path(uop, cycle, result.store_data);
  }

  uop.state = Uop::State::Executing;
  uop.complete_tick = cycle + uop.latency - 1;
  waiting_.erase(uop.seq);
  executing_.insert(uop.seq);
}

void Scheduler::tick(uint64_t cycle) {
  check_deferred(cycle);

  // ISSUE
  std::vector<uint64_t> candidates(waiting_.begin(), waiting_.end());
  for (uint64_t seq : candidates) {
    Uop& uop = uops_.at(seq);
    if (uop.dispatch_cycle >= cycle || !sources_ready(uop)) continue;
    if (uop.decoded.memory() && !lsu_.next_in_order(seq)) continue;
    if (!random_.chance(options_.issue_rate)) continue;
    uop.latency = options_.latency <= 1 ? 1 : static_cast<unsigned>(random_.range(1, options_.latency));
    issue(uop, cycle);
  }

  // COMPLETE
  std::vector<uint64_t> finished;
  for (uint64_t seq : executing_) {
    if (uops_.at(seq).complete_tick <= cycle) finished.push_back(seq);
  }
  for (uint64_t seq : finished) {
    Uop& uop = uops_.at(seq);
    executing_.erase(seq);
    if (uop.rename.rd.valid && !uop.rename.byp_load) {
      registers_.write(uop.rename.rd.fp, uop.rename.rd.preg, uop.result);
      registers_.set_ready(uop.rename.rd.fp, uop.rename.rd.preg, true);
    }
    uop.state = Uop::State::Done;
    uop.done_cycle = cycle + 1;
  }
}

}  // namespace rmr
