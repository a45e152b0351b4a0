#include "rmr_dut.h"

#include "Vrmr_tb_top.h"
#include "verilated.h"

namespace rmr {

Dut::Dut(VerilatedContext* context, const Config& config)
    : context_(context), config_(config), top_(std::make_unique<Vrmr_tb_top>(context)) {
  // Reset is low from the first evaluation. Flops that reset does not clear
  // start random, and logic fed by them must not be seen out of reset.
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->eval();
}

Dut::~Dut() { top_->final(); }

void Dut::drive(const DutInputs& in) {
  Vrmr_tb_top& t = *top_;
  t.clk_i = 0;
  t.rst_ni = in.rst_n;

  // DECODE
  t.decode_valid_i = in.decode_valid;
  uint32_t valid = 0;
  uint32_t low_conf = 0;
  for (unsigned i = 0; i < kMaxWidth; ++i) {
    const DecodeSlot& slot = in.decode.slot[i];
    valid |= static_cast<uint32_t>(slot.valid) << i;
    low_conf |= static_cast<uint32_t>(slot.low_conf) << i;
    t.dec_insn_i[i] = slot.insn;
    t.dec_pc_i[i] = slot.pc;
    t.dec_payload_i[i] = slot.payload;
  }
  t.dec_valid_i = valid;
  t.dec_low_conf_i = low_conf;
  t.dec_history_i = in.decode.history;

  // DISPATCH, RESOLVE, COMMIT, FLUSH
  t.dispatch_ready_i = in.dispatch_ready;
  uint8_t resolve_valid = 0;
  uint8_t snap_valid = 0;
  uint8_t mispredict = 0;
  for (unsigned lane = 0; lane < 2; ++lane) {
    const Resolve& resolve = in.resolve[lane];
    resolve_valid |= static_cast<uint8_t>(in.resolve_valid[lane]) << lane;
    snap_valid |= static_cast<uint8_t>(resolve.snap_valid) << lane;
    mispredict |= static_cast<uint8_t>(resolve.mispredict) << lane;
    t.res_row_i[lane] = resolve.row;
    t.res_slot_i[lane] = resolve.slot;
    t.res_snap_id_i[lane] = resolve.snap_id;
  }
  t.resolve_valid_i = resolve_valid;
  t.res_snap_valid_i = snap_valid;
  t.res_mispredict_i = mispredict;

  t.commit_valid_i = in.commit_valid;
  t.com_count_i = in.commit.count;
  for (unsigned i = 0; i < kMaxWidth; ++i) {
    t.com_pc_i[i] = in.commit.pc[i];
    t.com_addr_i[i] = in.commit.addr[i];
  }
  t.com_history_i = in.commit.history;

  t.flush_valid_i = in.flush_valid;
  t.flush_kind_i = static_cast<uint8_t>(in.flush.kind);
  t.flush_row_i = in.flush.row;
  t.flush_slot_i = in.flush.slot;

  t.eval();
}

void Dut::sample(const DutInputs& in, Cycle* cycle) const {
  const Vrmr_tb_top& t = *top_;
  cycle->in_reset = !in.rst_n;
  cycle->decode_ready = t.decode_ready_o;

  cycle->decode = in.decode;
  cycle->decode_fire = in.decode_valid && t.decode_ready_o;

  // DISPATCH
  cycle->dispatch_valid = t.dispatch_valid_o;
  cycle->dispatch_fire = t.dispatch_valid_o && in.dispatch_ready;
  DispatchGroup& group = cycle->dispatch;
  group = DispatchGroup{};
  group.row = t.disp_row_o;
  for (unsigned i = 0; i < kMaxWidth; ++i) {
    DispatchSlot& slot = group.slot[i];
    const uint32_t operand_valid = t.disp_operand_valid_o[i];
    const uint32_t operand_fp = t.disp_operand_fp_o[i];
    slot.valid = (t.disp_valid_o >> i) & 1;
    slot.rd = Operand{(operand_valid & 1) != 0, (operand_fp & 1) != 0, t.disp_rd_o[i]};
    slot.rs1 = Operand{(operand_valid & 2) != 0, (operand_fp & 2) != 0, t.disp_rs1_o[i]};
    slot.rs2 = Operand{(operand_valid & 4) != 0, (operand_fp & 4) != 0, t.disp_rs2_o[i]};
    slot.rs3 = Operand{(operand_valid & 8) != 0, (operand_fp & 8) != 0, t.disp_rs3_o[i]};
    slot.move_elim = (t.disp_move_elim_o >> i) & 1;
    slot.zero_idiom = (t.disp_zero_idiom_o >> i) & 1;
    slot.byp_load = (t.disp_byp_load_o >> i) & 1;
    slot.snap_valid = (t.disp_snap_valid_o >> i) & 1;
    slot.snap_id = t.disp_snap_id_o[i];
    slot.payload = t.disp_payload_o[i];
  }

  // RESOLVE, COMMIT, FLUSH
  for (unsigned lane = 0; lane < 2; ++lane) {
    cycle->resolve[lane] = in.resolve[lane];
    cycle->resolve_fire[lane] = in.resolve_valid[lane] && ((t.resolve_ready_o >> lane) & 1);
  }
  cycle->commit = in.commit;
  cycle->commit_fire = in.commit_valid && t.commit_ready_o;
  cycle->flush = in.flush;
  cycle->flush_fire = in.flush_valid && t.flush_ready_o;

  // EVENTS AND STATUS
  Events& e = cycle->events;
  const uint32_t flags = t.event_flags_o;
  e.renamed = t.event_renamed_o;
  e.move_eligible = t.event_move_eligible_o;
  e.move_eliminated = t.event_move_eliminated_o;
  e.zero_idiom = t.event_zero_idiom_o;
  e.decline_saturated = t.event_decline_saturated_o;
  e.decline_full = t.event_decline_full_o;
  e.decline_ports = t.event_decline_ports_o;
  e.trim = flags & 1;
  e.byp_predicted = (flags >> 1) & 1;
  e.byp_made = (flags >> 2) & 1;
  e.byp_declined = (flags >> 3) & 1;
  e.byp_mismatch = (flags >> 4) & 1;
  e.snap_taken = (flags >> 5) & 1;
  e.snap_unavailable = (flags >> 6) & 1;
  e.walk_cycle = (flags >> 7) & 1;
  e.stall_int_regs = (flags >> 8) & 1;
  e.stall_fp_regs = (flags >> 9) & 1;
  e.stall_row = (flags >> 10) & 1;
  e.stall_dispatch = (flags >> 11) & 1;
  e.stall_recovery = (flags >> 12) & 1;
  e.train_dropped = t.event_train_dropped_o;

  Status& s = cycle->status;
  s.int_free = t.status_int_free_o;
  s.fp_free = t.status_fp_free_o;
  s.rows_used = t.status_rows_used_o;
  s.share_used = t.status_share_used_o;
  s.recovering = t.status_recovering_o;
  s.commit_busy = t.status_commit_busy_o;
}

void Dut::rising_edge() {
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
}

Readies Dut::readies() const {
  Readies levels;
  levels.decode = top_->decode_ready_o;
  levels.dispatch_valid = top_->dispatch_valid_o;
  levels.resolve[0] = top_->resolve_ready_o & 1;
  levels.resolve[1] = (top_->resolve_ready_o >> 1) & 1;
  levels.commit = top_->commit_ready_o;
  levels.flush = top_->flush_ready_o;
  return levels;
}

bool Dut::recovering() const { return top_->status_recovering_o; }

bool Dut::design_error() const { return context_->gotError() || context_->gotFinish(); }

}  // namespace rmr
