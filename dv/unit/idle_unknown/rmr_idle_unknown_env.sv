// Legal traffic on one build of the block with unknown values on every idle data input.
module rmr_idle_unknown_env
  import rmr_pkg::*;
#(
    parameter int unsigned Build  = RmrBuildDefault,
    parameter int unsigned Groups = 1500
) (
    output logic done_o,
    output int   errors_o
);

  localparam rmr_cfg_t Cfg = rmr_build_cfg(rmr_build_e'(Build));
  localparam int W = int'(Cfg.Width);
  localparam int R = int'(Cfg.RobRows);
  localparam int IntArch = int'(Cfg.IntArchRegs);
  localparam int FpArch = int'(Cfg.FpArchRegs);
  localparam int IntPhys = int'(Cfg.IntPhysRegs);
  localparam int FpPhys = int'(Cfg.FpPhysRegs);
  localparam int CycleLimit = 40 * Groups + 2000;

  // Payload bits that the environment carries through the block
  localparam int PayloadBranch = 0;
  localparam int PayloadLoad = 1;
  localparam int PayloadAddr = 2;  // two bits, the doubleword a load or store reads
  localparam int PayloadPc = 4;  // twelve bits, the PC given at decode

  // RISC-V OPCODES
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpBranch = 7'b1100011;

  // DEVICE PORTS
  logic        clk;
  logic        rst_n;
  logic        decode_valid;
  logic        decode_ready;
  logic [31:0] dec_valid;
  logic [31:0] dec_insn                [8];
  logic [31:0] dec_pc                  [8];
  logic [31:0] dec_low_conf;
  logic [31:0] dec_payload             [8];
  logic [31:0] dec_history;
  logic        dispatch_valid;
  logic        dispatch_ready;
  logic [31:0] disp_row;
  logic [31:0] disp_valid;
  logic [31:0] disp_operand_valid      [8];
  logic [31:0] disp_operand_fp         [8];
  logic [31:0] disp_rd                 [8];
  logic [31:0] disp_rs1                [8];
  logic [31:0] disp_rs2                [8];
  logic [31:0] disp_rs3                [8];
  logic [31:0] disp_move_elim;
  logic [31:0] disp_zero_idiom;
  logic [31:0] disp_byp_load;
  logic [31:0] disp_snap_valid;
  logic [31:0] disp_snap_id            [8];
  logic [31:0] disp_payload            [8];
  logic [ 1:0] resolve_valid;
  logic [ 1:0] resolve_ready;
  logic [31:0] res_row                 [2];
  logic [31:0] res_slot                [2];
  logic [ 1:0] res_snap_valid;
  logic [31:0] res_snap_id             [2];
  logic [ 1:0] res_mispredict;
  logic        commit_valid;
  logic        commit_ready;
  logic [31:0] com_count;
  logic [31:0] com_pc                  [8];
  logic [31:0] com_addr                [8];
  logic [31:0] com_history;
  logic        flush_valid;
  logic        flush_ready;
  logic        flush_kind;
  logic [31:0] flush_row;
  logic [31:0] flush_slot;
  logic [31:0] event_renamed;
  logic [31:0] event_move_eligible;
  logic [31:0] event_move_eliminated;
  logic [31:0] event_zero_idiom;
  logic [31:0] event_decline_saturated;
  logic [31:0] event_decline_full;
  logic [31:0] event_decline_ports;
  logic [31:0] event_flags;
  logic [31:0] event_train_dropped;
  logic [31:0] status_int_free;
  logic [31:0] status_fp_free;
  logic [31:0] status_rows_used;
  logic [31:0] status_share_used;
  logic        status_recovering;
  logic        status_commit_busy;

  rmr_tb_top #(
      .Build(Build)
  ) u_top (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .decode_valid_i           (decode_valid),
      .decode_ready_o           (decode_ready),
      .dec_valid_i              (dec_valid),
      .dec_insn_i               (dec_insn),
      .dec_pc_i                 (dec_pc),
      .dec_low_conf_i           (dec_low_conf),
      .dec_payload_i            (dec_payload),
      .dec_history_i            (dec_history),
      .dispatch_valid_o         (dispatch_valid),
      .dispatch_ready_i         (dispatch_ready),
      .disp_row_o               (disp_row),
      .disp_valid_o             (disp_valid),
      .disp_operand_valid_o     (disp_operand_valid),
      .disp_operand_fp_o        (disp_operand_fp),
      .disp_rd_o                (disp_rd),
      .disp_rs1_o               (disp_rs1),
      .disp_rs2_o               (disp_rs2),
      .disp_rs3_o               (disp_rs3),
      .disp_move_elim_o         (disp_move_elim),
      .disp_zero_idiom_o        (disp_zero_idiom),
      .disp_byp_load_o          (disp_byp_load),
      .disp_snap_valid_o        (disp_snap_valid),
      .disp_snap_id_o           (disp_snap_id),
      .disp_payload_o           (disp_payload),
      .resolve_valid_i          (resolve_valid),
      .resolve_ready_o          (resolve_ready),
      .res_row_i                (res_row),
      .res_slot_i               (res_slot),
      .res_snap_valid_i         (res_snap_valid),
      .res_snap_id_i            (res_snap_id),
      .res_mispredict_i         (res_mispredict),
      .commit_valid_i           (commit_valid),
      .commit_ready_o           (commit_ready),
      .com_count_i              (com_count),
      .com_pc_i                 (com_pc),
      .com_addr_i               (com_addr),
      .com_history_i            (com_history),
      .flush_valid_i            (flush_valid),
      .flush_ready_o            (flush_ready),
      .flush_kind_i             (flush_kind),
      .flush_row_i              (flush_row),
      .flush_slot_i             (flush_slot),
      .event_renamed_o          (event_renamed),
      .event_move_eligible_o    (event_move_eligible),
      .event_move_eliminated_o  (event_move_eliminated),
      .event_zero_idiom_o       (event_zero_idiom),
      .event_decline_saturated_o(event_decline_saturated),
      .event_decline_full_o     (event_decline_full),
      .event_decline_ports_o    (event_decline_ports),
      .event_flags_o            (event_flags),
      .event_train_dropped_o    (event_train_dropped),
      .status_int_free_o        (status_int_free),
      .status_fp_free_o         (status_fp_free),
      .status_rows_used_o       (status_rows_used),
      .status_share_used_o      (status_share_used),
      .status_recovering_o      (status_recovering),
      .status_commit_busy_o     (status_commit_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // INSTRUCTIONS
  function automatic logic [31:0] r_type(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] i_type(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                         logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] s_type(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] branch(logic [4:0] rs1, logic [4:0] rs2);
    return {1'b0, 6'd0, rs2, rs1, 3'b000, 4'd4, 1'b0, OpBranch};
  endfunction

  // Registers come from a small set so that moves chain and loads meet their stores.
  function automatic logic [4:0] pick_int();
    return $urandom_range(0, 9) == 0 ? 5'd0 : 5'($urandom_range(1, 8));
  endfunction

  function automatic logic [4:0] pick_fp();
    return 5'($urandom_range(0, 5));
  endfunction

  function automatic logic [31:0] random_insn(output logic is_branch, output logic is_load,
                                              output logic [1:0] addr);
    int kind;
    is_branch = 1'b0;
    is_load   = 1'b0;
    addr      = 2'($urandom_range(0, 3));
    kind      = $urandom_range(0, 99);
    if (kind < 20) return i_type(12'd0, pick_int(), 3'b000, pick_int(), OpImm);
    if (kind < 35) return r_type(7'd0, pick_int(), pick_int(), 3'b000, pick_int(), OpReg);
    if (kind < 40) begin
      logic [4:0] source;
      source = pick_int();
      return r_type(7'd0, source, source, 3'b100, pick_int(), OpReg);
    end
    if (kind < 50) begin
      is_load = 1'b1;
      return i_type({7'd0, addr, 3'd0}, 5'd2, 3'b011, pick_int(), OpLoad);
    end
    if (kind < 60) return s_type({7'd0, addr, 3'd0}, pick_int(), 5'd2, 3'b011, OpStore);
    if (kind < 72) begin
      is_branch = 1'b1;
      return branch(pick_int(), pick_int());
    end
    if (kind < 80) begin
      logic [4:0] source;
      source = pick_fp();
      return r_type(7'b0010001, source, source, 3'b000, pick_fp(), OpFp);
    end
    if (kind < 88) return r_type(7'b0000001, pick_fp(), pick_fp(), 3'b000, pick_fp(), OpFp);
    if (kind < 94) begin
      is_load = 1'b1;
      return i_type({7'd0, addr, 3'd0}, 5'd2, 3'b011, pick_fp(), OpLoadFp);
    end
    return s_type({7'd0, addr, 3'd0}, pick_fp(), 5'd2, 3'b011, OpStoreFp);
  endfunction

  // Rewrites of every architectural register by a µop that is no move, so that a drain leaves
  // nothing shared.
  function automatic logic [31:0] final_insn(int index);
    logic [4:0] fp_reg;
    fp_reg = 5'(index - (IntArch - 1));
    if (index < IntArch - 1) return i_type(12'd1, 5'd0, 3'b000, 5'(index + 1), OpImm);
    return r_type(7'b0000001, fp_reg, fp_reg, 3'b000, fp_reg, OpFp);
  endfunction

  // TRAFFIC STATE
  typedef struct {
    int row;
    int slots;
    int committed;
    bit branch[8];
    bit load[8];
    bit resolved[8];
    int resolved_cycle[8];
    bit snap_valid[8];
    int snap_id[8];
    bit byp_load[8];
    int addr[8];
    int pc[8];
  } row_t;

  row_t  rows_q   [$];
  int    cycle;
  int    errors;
  int    groups_sent;
  int    final_sent;
  bit    ending;
  bit    decode_taken;
  int    commit_row;
  int    last_recovery;
  int    mispredicts;
  int    mismatches;
  int    dispatched;

  function automatic row_t empty_row(int row);
    row_t entry;
    entry.row       = row;
    entry.slots     = 0;
    entry.committed = 0;
    for (int s = 0; s < 8; s++) begin
      entry.branch[s]         = 1'b0;
      entry.load[s]           = 1'b0;
      entry.resolved[s]       = 1'b0;
      entry.resolved_cycle[s] = 0;
      entry.snap_valid[s]     = 1'b0;
      entry.snap_id[s]        = 0;
      entry.byp_load[s]       = 1'b0;
      entry.addr[s]           = 0;
      entry.pc[s]             = 0;
    end
    return entry;
  endfunction

  // Age of a row from the commit row, as the block measures it
  function automatic int age(int row);
    return (row - commit_row + R) % R;
  endfunction

  // Drops every position at or after (row, kept), and the rows younger than that row.
  function automatic void squash(int row, int kept);
    row_t kept_rows[$];
    foreach (rows_q[i]) begin
      if (age(rows_q[i].row) < age(row)) begin
        kept_rows.push_back(rows_q[i]);
      end else if (rows_q[i].row == row && kept > 0) begin
        row_t cut;
        cut       = rows_q[i];
        cut.slots = kept;
        // A row whose kept µops have all committed is free, and commit goes on at the next row.
        if (cut.committed < kept) kept_rows.push_back(cut);
        else commit_row = (row + 1) % R;
      end
    end
    rows_q = kept_rows;
  endfunction

  function automatic void error(string text);
    $error("build %0d cycle %0d: %s", Build, cycle, text);
    errors++;
  endfunction

  // IDLE INPUTS
  task automatic idle_decode();
    decode_valid = 1'b0;
    dec_valid    = 'x;
    dec_low_conf = 'x;
    dec_history  = 'x;
    for (int i = 0; i < 8; i++) begin
      dec_insn[i]    = 'x;
      dec_pc[i]      = 'x;
      dec_payload[i] = 'x;
    end
  endtask

  task automatic idle_resolve(logic lane);
    resolve_valid[lane]  = 1'b0;
    res_row[lane]        = 'x;
    res_slot[lane]       = 'x;
    res_snap_valid[lane] = 1'bx;
    res_snap_id[lane]    = 'x;
    res_mispredict[lane] = 1'bx;
  endtask

  task automatic idle_commit();
    commit_valid = 1'b0;
    com_count    = 'x;
    com_history  = 'x;
    for (int i = 0; i < 8; i++) begin
      com_pc[i]   = 'x;
      com_addr[i] = 'x;
    end
  endtask

  task automatic idle_flush();
    flush_valid = 1'b0;
    flush_kind  = 1'bx;
    flush_row   = 'x;
    flush_slot  = 'x;
  endtask

  // DECODE
  // The groups repeat a short loop, so that the predictor learns the distances of its loads.
  localparam int LoopGroups = 12;

  logic [31:0] loop_insn  [LoopGroups] [8];
  int          loop_count [LoopGroups];
  logic        loop_branch[LoopGroups] [8];
  logic        loop_load  [LoopGroups] [8];
  logic [ 1:0] loop_addr  [LoopGroups] [8];

  task automatic make_loop();
    for (int g = 0; g < LoopGroups; g++) begin
      loop_count[g] = $urandom_range(1, W);
      for (int i = 0; i < W; i++) begin
        loop_insn[g][i] = random_insn(loop_branch[g][i], loop_load[g][i], loop_addr[g][i]);
      end
    end
  endtask

  task automatic new_group();
    int count;
    int g;
    g            = groups_sent % LoopGroups;
    count        = ending ? W : loop_count[g];
    dec_valid    = '0;
    dec_low_conf = 'x;
    dec_history  = 32'($urandom);
    for (int i = 0; i < 8; i++) begin
      dec_insn[i]    = 'x;
      dec_pc[i]      = 'x;
      dec_payload[i] = 'x;
    end
    for (int i = 0; i < count; i++) begin
      logic       is_branch;
      logic       is_load;
      logic [1:0] addr;
      dec_valid[i] = 1'b1;
      if (ending) begin
        is_branch   = 1'b0;
        is_load     = 1'b0;
        addr        = 2'd0;
        dec_insn[i] = final_insn(final_sent);
        final_sent++;
      end else begin
        is_branch   = loop_branch[g][i];
        is_load     = loop_load[g][i];
        addr        = loop_addr[g][i];
        dec_insn[i] = loop_insn[g][i];
      end
      dec_pc[i]                      = 32'(g * W + i);
      dec_low_conf[i]                = is_branch ? 1'($urandom_range(0, 1)) : 1'bx;
      dec_payload[i]                 = '0;
      dec_payload[i][PayloadBranch]  = is_branch;
      dec_payload[i][PayloadLoad]    = is_load;
      dec_payload[i][PayloadAddr+:2] = addr;
      dec_payload[i][PayloadPc+:12]  = 12'(g * W + i);
      if (ending && final_sent == IntArch - 1 + FpArch) break;
    end
    decode_valid = 1'b1;
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge. The ready and valid outputs come from flops, so the
  // transfers of the next rising edge are known once the inputs are driven.
  task automatic step();
    int resolve_lane;
    bit recovery_sent;
    int recovery_row;
    int recovery_kept;
    int commit_count;

    @(negedge clk);
    cycle++;

    // Decode holds its group until it is taken.
    if (decode_valid !== 1'b1 || decode_taken) begin
      if (!ending && groups_sent < Groups && $urandom_range(0, 9) < 8) begin
        new_group();
        groups_sent++;
      end else if (ending && final_sent < IntArch - 1 + FpArch) begin
        new_group();
      end else begin
        idle_decode();
      end
    end

    dispatch_ready = $urandom_range(0, 9) < 8;

    // Resolves, at most one mispredict, never of a squashed branch
    idle_resolve(1'b0);
    idle_resolve(1'b1);
    idle_flush();
    recovery_sent = 1'b0;
    resolve_lane  = 0;
    foreach (rows_q[i]) begin
      for (int s = 0; s < rows_q[i].slots && resolve_lane < 2; s++) begin
        if (rows_q[i].branch[s] && !rows_q[i].resolved[s] && $urandom_range(0, 3) == 0) begin
          bit wrong;
          wrong = !ending && !recovery_sent && !status_recovering && cycle - last_recovery > 4
                  && $urandom_range(0, 19) == 0;
          resolve_valid[resolve_lane] = 1'b1;
          res_row[resolve_lane] = rows_q[i].row;
          res_slot[resolve_lane] = s;
          res_snap_valid[resolve_lane] = rows_q[i].snap_valid[s];
          res_snap_id[resolve_lane] = rows_q[i].snap_valid[s] ? rows_q[i].snap_id[s] : 'x;
          res_mispredict[resolve_lane] = wrong;
          rows_q[i].resolved[s] = 1'b1;
          rows_q[i].resolved_cycle[s] = cycle;
          if (wrong) begin
            recovery_sent = 1'b1;
            recovery_row  = rows_q[i].row;
            recovery_kept = s + 1;
          end
          resolve_lane++;
        end
      end
    end

    // A bypass mismatch on a bypassed load that is not committed
    if (!ending && !recovery_sent && !status_recovering && cycle - last_recovery > 4
        && $urandom_range(
            0, 29
        ) == 0) begin
      foreach (rows_q[i]) begin
        for (int s = rows_q[i].committed; s < rows_q[i].slots; s++) begin
          if (!recovery_sent && rows_q[i].byp_load[s]) begin
            flush_valid   = 1'b1;
            flush_kind    = 1'b1;
            flush_row     = rows_q[i].row;
            flush_slot    = s;
            recovery_sent = 1'b1;
            recovery_row  = rows_q[i].row;
            recovery_kept = s;
          end
        end
      end
    end

    // Commit of the oldest row, only past branches resolved in an earlier cycle, and none
    // beside a flush, which must name a µop not committed in its cycle.
    idle_commit();
    commit_count = 0;
    if (rows_q.size() > 0 && !flush_valid && $urandom_range(0, 9) < 8) begin
      int limit;
      limit = $urandom_range(1, W);
      for (int s = rows_q[0].committed; s < rows_q[0].slots && commit_count < limit; s++) begin
        if (rows_q[0].branch[s] && !(rows_q[0].resolved[s] && rows_q[0].resolved_cycle[s] < cycle))
          break;
        commit_count++;
      end
      if (commit_count > 0) begin
        commit_valid = 1'b1;
        com_count    = commit_count;
        com_history  = 32'($urandom);
        for (int k = 0; k < commit_count; k++) begin
          com_pc[k]   = 32'(rows_q[0].pc[rows_q[0].committed+k]);
          com_addr[k] = 32'(rows_q[0].addr[rows_q[0].committed+k]);
        end
      end
    end

    #1;

    // TRANSFERS OF THE NEXT RISING EDGE
    decode_taken = decode_valid === 1'b1 && decode_ready === 1'b1;

    if (dispatch_valid === 1'b1 && dispatch_ready) begin
      row_t entry;
      entry = empty_row(int'(disp_row));
      for (int s = 0; s < W; s++) begin
        if (disp_valid[s] === 1'b1) begin
          entry.slots         = s + 1;
          entry.branch[s]     = disp_payload[s][PayloadBranch];
          entry.load[s]       = disp_payload[s][PayloadLoad];
          entry.snap_valid[s] = disp_snap_valid[s];
          entry.snap_id[s]    = int'(disp_snap_id[s]);
          entry.byp_load[s]   = disp_byp_load[s];
          entry.addr[s]       = int'(disp_payload[s][PayloadAddr+:2]);
          entry.pc[s]         = int'(disp_payload[s][PayloadPc+:12]);
        end
      end
      rows_q.push_back(entry);
      dispatched++;
    end

    if (commit_valid) begin
      rows_q[0].committed += commit_count;
      if (rows_q[0].committed == rows_q[0].slots) begin
        commit_row = (rows_q[0].row + 1) % R;
        void'(rows_q.pop_front());
      end
    end

    // Nothing else meets the recovery, so it is accepted.
    if (recovery_sent) begin
      squash(recovery_row, recovery_kept);
      last_recovery = cycle;
      if (flush_valid) mismatches++;
      else mispredicts++;
    end
  endtask

  // CHECKS EVERY CYCLE
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(
              {decode_ready, dispatch_valid, resolve_ready, commit_ready, flush_ready}
          )) begin
        error("a handshake output is unknown");
      end
      if ($isunknown(
              {
                event_renamed,
                event_move_eligible,
                event_move_eliminated,
                event_zero_idiom,
                event_decline_saturated,
                event_decline_full,
                event_decline_ports,
                event_flags,
                event_train_dropped
              }
          )) begin
        error("an event output is unknown");
      end
      if ($isunknown(
              {
                status_int_free,
                status_fp_free,
                status_rows_used,
                status_share_used,
                status_recovering,
                status_commit_busy
              }
          )) begin
        error("a status output is unknown");
      end
      if (dispatch_valid === 1'b1) begin
        if ($isunknown(
                {
                  disp_row,
                  disp_valid,
                  disp_move_elim,
                  disp_zero_idiom,
                  disp_byp_load,
                  disp_snap_valid
                }
            )) begin
          error("a dispatch control field is unknown");
        end
        for (int s = 0; s < W; s++) begin
          if (disp_valid[s] === 1'b1 && $isunknown(
                  {disp_operand_valid[s], disp_operand_fp[s], disp_rd[s],
                                                     disp_rs1[s], disp_rs2[s], disp_rs3[s]}
              )) begin
            error($sformatf("an operand of dispatch slot %0d is unknown", s));
          end
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    done_o   = 1'b0;
    errors   = 0;
    errors_o = 0;
    cycle    = 0;
    ending   = 1'b0;
    decode_taken = 1'b0;
    rst_n    = 1'b0;
    last_recovery = 0;
    commit_row    = 0;
    idle_decode();
    idle_resolve(1'b0);
    idle_resolve(1'b1);
    idle_commit();
    idle_flush();
    dispatch_ready = 1'b0;
    make_loop();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (groups_sent < Groups && cycle < CycleLimit) step();
    ending = 1'b1;
    while ((final_sent < IntArch - 1 + FpArch || (decode_valid === 1'b1 && !decode_taken) || rows_q.size() > 0
            || status_rows_used !== 0 || status_commit_busy !== 1'b0) && cycle < CycleLimit) begin
      step();
    end
    repeat (8) step();

    // DRAIN
    if (cycle >= CycleLimit) error($sformatf("no drain within %0d cycles", CycleLimit));
    // Every architectural register but x0 now names a register of its own.
    if (status_int_free != 32'(IntPhys - IntArch) || status_fp_free != 32'(FpPhys - FpArch)) begin
      error($sformatf(
            "after the drain %0d integer and %0d FP registers are free, against %0d and %0d",
            status_int_free,
            status_fp_free,
            IntPhys - IntArch,
            FpPhys - FpArch
            ));
    end
    if (status_share_used != 0)
      error($sformatf("%0d buffer entries in use after the drain", status_share_used));
    if (dispatched < Groups / 2) error($sformatf("only %0d groups dispatched", dispatched));
    $display("build %0d: %0d groups dispatched, %0d mispredicts, %0d mismatches, %0d cycles",
             Build, dispatched, mispredicts, mismatches, cycle);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
