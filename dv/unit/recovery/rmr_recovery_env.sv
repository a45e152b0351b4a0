module rmr_recovery_env
  import rmr_pkg::*;
#(
    parameter int unsigned Build        = RmrBuildDefault,
    parameter bit          Directed     = 1'b1,
    parameter int unsigned RandomCycles = 20000
) (
    output logic done_o,
    output int   errors_o
);

  localparam rmr_cfg_t Cfg = rmr_build_cfg(rmr_build_e'(Build));
  localparam int W = int'(Cfg.Width);
  localparam int R = int'(Cfg.RobRows);
  localparam int S = int'(Cfg.Snapshots);
  localparam int PregBits = int'(rmr_preg_bits(Cfg));
  localparam int ArchBits = int'(rmr_arch_bits(Cfg));
  localparam int RowBits = int'(rmr_row_bits(Cfg));
  localparam int SlotBits = int'(rmr_slot_bits(Cfg));
  localparam int CountBits = int'(rmr_count_bits(Cfg));
  localparam int K = int'(rmr_share_ports(Cfg));
  localparam int SnapBits = int'(rmr_snap_bits(Cfg));
  localparam int RowCountBits = int'(rmr_row_count_bits(Cfg));
  localparam int IntArch = int'(Cfg.IntArchRegs);
  localparam int FpArch = int'(Cfg.FpArchRegs);
  localparam int IntPhys = int'(Cfg.IntPhysRegs);
  localparam int FpPhys = int'(Cfg.FpPhysRegs);
  localparam int Arch = (IntArch > FpArch) ? IntArch : FpArch;
  localparam int Watchdog = 4 * R + 40;
  localparam bit Sharing = rmr_sharing(Cfg);
  localparam int Pregs = 1 << PregBits;

  // PORT TYPES
  typedef struct packed {
    logic [RowBits-1:0]  row;
    logic [SlotBits-1:0] slot;
    logic                snap_valid;
    logic [SnapBits-1:0] snap_id;
    logic                mispredict;
  } resolve_req_t;

  typedef struct packed {
    rmr_flush_e          kind;
    logic [RowBits-1:0]  row;
    logic [SlotBits-1:0] slot;
  } flush_req_t;

  typedef struct packed {
    logic                rd_valid;
    logic                rd_fp;
    logic [ArchBits-1:0] rd;
    logic                alloc;
    logic                share;
    logic [PregBits-1:0] new_preg;
    logic [PregBits-1:0] old_preg;
  } log_entry_t;

  // DUT
  logic                                           clk;
  /* verilator lint_off SYNCASYNCNET */
  // The unit's assertions read the reset in their disable clause.
  logic                                           rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic         [             1:0]                resolve_valid;
  logic         [             1:0]                resolve_ready;
  resolve_req_t [             1:0]                resolve_req;
  logic                                           flush_valid;
  logic                                           flush_ready;
  flush_req_t                                     flush_req;
  logic                                           mismatch;
  logic         [     RowBits-1:0]                tail_row;
  logic         [RowCountBits-1:0]                rows_used;
  logic         [     RowBits-1:0]                commit_row;
  logic         [   CountBits-1:0]                commit_slot;
  logic                                           commit_accept;
  logic         [   CountBits-1:0]                commit_count;
  logic                                           commit_busy;
  logic         [           S-1:0]                snap_free;
  logic                                           snap_capture;
  logic         [    SnapBits-1:0]                snap_id;
  logic         [     RowBits-1:0]                snap_row;
  logic         [    SlotBits-1:0]                snap_slot;
  logic         [     RowBits-1:0]                walk_row;
  log_entry_t   [           W-1:0]                walk_entry;
  logic         [           R-1:0][CountBits-1:0] row_len;
  logic         [           R-1:0]                row_share;
  logic                                           kill;
  logic                                           busy;
  logic                                           busy_next;
  logic                                           restore;
  logic         [    SnapBits-1:0]                restore_id;
  logic         [           W-1:0]                undo_valid;
  logic         [           W-1:0]                undo_fp;
  logic         [           W-1:0][ ArchBits-1:0] undo_arch;
  logic         [           W-1:0][ PregBits-1:0] undo_preg;
  logic         [   CountBits-1:0]                int_return;
  logic         [   CountBits-1:0]                fp_return;
  logic                                           copy;
  logic                                           cut;
  logic         [     RowBits-1:0]                cut_row;
  logic         [   CountBits-1:0]                cut_len;
  logic                                           walk_cycle;
  logic         [           K-1:0]                unshare_valid;
  logic         [     RowBits-1:0]                walk_row_next;
  log_entry_t   [           W-1:0]                walk_entry_next;
  logic         [           K-1:0]                unshare_fp;
  logic         [           K-1:0][ PregBits-1:0] unshare_preg;
  logic         [           K-1:0][CountBits-1:0] unshare_count;

  log_entry_t   [           R-1:0][        W-1:0] log_mem;

  assign walk_entry = (int'(walk_row) < R) ? log_mem[walk_row] : '0;
  assign walk_entry_next = (int'(walk_row_next) < R) ? log_mem[walk_row_next] : '0;

  rmr_recovery #(
      .Cfg          (Cfg),
      .resolve_req_t(resolve_req_t),
      .flush_req_t  (flush_req_t),
      .log_entry_t  (log_entry_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .resolve_valid_i  (resolve_valid),
      .resolve_ready_o  (resolve_ready),
      .resolve_req_i    (resolve_req),
      .flush_valid_i    (flush_valid),
      .flush_ready_o    (flush_ready),
      .flush_req_i      (flush_req),
      .mismatch_o       (mismatch),
      .tail_row_i       (tail_row),
      .rows_used_i      (rows_used),
      .commit_row_i     (commit_row),
      .commit_slot_i    (commit_slot),
      .commit_i         (commit_accept),
      .commit_count_i   (commit_count),
      .commit_busy_i    (commit_busy),
      .snap_free_o      (snap_free),
      .snap_capture_i   (snap_capture),
      .snap_id_i        (snap_id),
      .snap_row_i       (snap_row),
      .snap_slot_i      (snap_slot),
      .walk_row_o       (walk_row),
      .walk_entry_i     (walk_entry),
      .walk_entry_next_i(walk_entry_next),
      .row_len_i        (row_len),
      .row_share_i      (row_share),
      .kill_o           (kill),
      .busy_o           (busy),
      .busy_next_o      (busy_next),
      .restore_o        (restore),
      .restore_id_o     (restore_id),
      .undo_valid_o     (undo_valid),
      .undo_fp_o        (undo_fp),
      .undo_arch_o      (undo_arch),
      .undo_preg_o      (undo_preg),
      .int_return_o     (int_return),
      .fp_return_o      (fp_return),
      .walk_row_next_o  (walk_row_next),
      .unshare_valid_o  (unshare_valid),
      .unshare_fp_o     (unshare_fp),
      .unshare_preg_o   (unshare_preg),
      .unshare_count_o  (unshare_count),
      .copy_o           (copy),
      .cut_o            (cut),
      .cut_row_o        (cut_row),
      .cut_len_o        (cut_len),
      .walk_cycle_o     (walk_cycle)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECKS AND RANDOM NUMBERS
  int unsigned     cyc;
  bit              trace;
  int              errors;
  longint unsigned rng;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("build %0d, cycle %0d: %s", Build, cyc, what);
    end
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return (n == 0) ? 0 : int'((rng >> 11) % longint'(n));
  endfunction

  // Probability in parts per 100,000.
  function automatic bit chance(int unsigned ppm100k);
    return rnd(100000) < ppm100k;
  endfunction

  // LOG MODEL
  int log_tail;
  int log_commit_row;
  int log_commit_slot;
  int log_used;

  function automatic int age_of(int row, int base);
    return (row - base + R) % R;
  endfunction

  function automatic int row_dec(int row);
    return (row + R - 1) % R;
  endfunction

  // PROGRAM, MAPS AND COMMIT PIPELINE
  typedef struct {
    longint      seq;
    int          row;
    int          slot;
    bit          rd_valid;
    bit          fp;
    int          rd;
    bit          alloc;
    bit          share;     // an eliminated move onto a register other than p0
    int          new_preg;
    int          old_preg;
    bit          branch;
    int          snap;
    bit          resolved;
    bit          killed;    // renamed in the cycle of an acceptance, so never dispatched
    bit          undone;
    bit          unshared;
    int unsigned renamed;
  } uop_t;

  uop_t   prog       [$];  // uncommitted µops in program order
  uop_t   c1_uops    [$];
  uop_t   c2_uops    [$];
  bit     c1_busy;
  bit     c2_busy;
  longint next_seq;

  // The ROB's own record of the oldest recovery point it has requested.
  bit     rob_active;
  longint rob_seq;
  int     rob_row;
  int     rob_keep;
  bit     rob_exc;

  typedef int map_t[2][Arch];
  typedef int heads_t[2];

  map_t   map_dut;
  heads_t head_dut;
  map_t   map_spec;
  heads_t head_spec;
  map_t   arch_map;
  heads_t arch_head;
  map_t   snap_map  [S];
  heads_t snap_head [S];

  // Referenced counts of the sharing buffer, as the unit's restores and
  // unshares leave them and as the µops not squashed make them.
  typedef int refs_t[2][Pregs];

  refs_t refs_dut;
  refs_t refs_spec;
  refs_t snap_refs [S];

  function automatic bit squashed(uop_t u);
    return rob_active && u.seq >= rob_seq;
  endfunction

  function automatic int find_uop(int row, int slot);
    foreach (prog[k]) begin
      if (prog[k].row == row && prog[k].slot == slot) return k;
    end
    return -1;
  endfunction

  function automatic int preg_of(bit fp, int head);
    return fp ? FpArch + head % (FpPhys - FpArch) : 1 + head % (IntPhys - 1);
  endfunction

  // REFERENCE MODEL
  typedef enum int {
    MIdle,
    MRestore,
    MWalk,
    MException,
    MShareWalk
  } mstate_e;

  typedef bit snap_flags_t[S];
  typedef int snap_ints_t[S];

  mstate_e m_state;
  int m_row;
  int m_keep;
  int m_base;
  bit m_ready;
  snap_flags_t m_valid;
  snap_flags_t m_resolved;
  snap_ints_t m_srow;
  snap_ints_t m_sslot;
  int m_share_row[$];  // rows left to the share walk, youngest first
  int m_share_low[$];
  int m_share_len[$];
  bit dec_ready;  // decode ready as the rename pipe forms it

  mstate_e n_state;
  int n_row;
  int n_keep;
  int n_base;
  snap_flags_t n_valid;
  snap_flags_t n_resolved;
  snap_ints_t n_srow;
  snap_ints_t n_sslot;
  int n_share_row[$];
  int n_share_low[$];
  int n_share_len[$];

  // STIMULUS OF THE CYCLE
  typedef struct {
    bit rd_valid;
    bit fp;
    int rd;
    bit zero;
    bit move;
    int src;
    bit branch;
    bit low_conf;
  } slot_plan_t;

  bit pl_reset;
  bit pl_garbage;
  bit pl_alloc;
  int pl_len;
  slot_plan_t pl_slot[W];
  int pl_commit;
  bit pl_res[2];
  int pl_res_row[2];
  int pl_res_slot[2];
  bit pl_res_mis[2];
  bit pl_res_snap_valid[2];
  int pl_res_snap[2];
  longint pl_res_seq[2];
  bit pl_flush;
  bit pl_flush_exc;
  int pl_flush_row;
  int pl_flush_slot;
  longint pl_flush_seq;

  bit cap_valid;
  int cap_id;
  int cap_slot;

  // Outputs sampled before the edge.
  bit s_kill;
  bit s_busy_next;
  bit s_restore;
  int s_restore_id;
  bit s_copy;
  bit s_cut;
  int s_cut_row;
  int s_cut_len;
  bit s_walk;
  int s_walk_row;
  bit [W-1:0] s_undo_valid;
  bit [W-1:0] s_undo_fp;
  int s_undo_arch[W];
  int s_undo_preg[W];
  int s_int_return;
  int s_fp_return;
  bit x_unshare[W];  // the squashed shares that the ports were checked to carry
  int row_shared[$];  // registers that the row being renamed shares, class above number
  bit [W-1:0] s_unshare_valid;
  bit [W-1:0] s_unshare_fp;
  int s_unshare_preg[W];
  mstate_e s_state;

  // Observations for the directed cases.
  int last_kill;
  int last_mismatch;
  int last_restore;
  int last_restore_id;
  int last_copy;
  int last_cut;
  int walked[$];
  int unshared[$];  // row and slot of each unshare, row * W + slot
  int share_walked[$];

  // Random run statistics.
  int st_accepts;
  int st_retargets;
  int st_exceptions;
  int st_mismatches;
  int st_mismatch_lost;  // mismatch flushes taken but not accepted
  int st_restores;
  int st_walks;
  int st_full_log;
  int st_snaps_full;
  int st_ignored;
  int st_resets;
  int st_commit_in_walk;
  int st_share_walks;
  int st_share_rows;
  int st_share_skipped;
  int st_share_takeovers;
  int st_share_partial;
  int st_unshares;

  function automatic void clear_plan();
    pl_reset   = 1'b0;
    pl_garbage = 1'b0;
    pl_alloc   = 1'b0;
    pl_len     = 0;
    pl_commit  = 0;
    pl_flush   = 1'b0;
    for (int l = 0; l < 2; l++) begin
      pl_res[l]     = 1'b0;
      pl_res_mis[l] = 1'b0;
      pl_res_seq[l] = -1;
    end
    foreach (pl_slot[i]) pl_slot[i] = '{default: 0};
  endfunction

  function automatic void reset_models();
    m_state   = MIdle;
    m_row     = 0;
    m_keep    = 0;
    m_base    = 0;
    m_ready   = 1'b0;
    dec_ready = 1'b0;
    for (int i = 0; i < S; i++) begin
      m_valid[i]    = 1'b0;
      m_resolved[i] = 1'b0;
      m_srow[i]     = 0;
      m_sslot[i]    = 0;
    end
    m_share_row.delete();
    m_share_low.delete();
    m_share_len.delete();
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < Pregs; p++) begin
        refs_dut[c][p]  = 0;
        refs_spec[c][p] = 0;
      end
    end

    // Row lengths, share flags and entries keep their stale contents on
    // purpose.
    log_tail        = 0;
    log_commit_row  = 0;
    log_commit_slot = 0;
    log_used        = 0;

    prog.delete();
    c1_uops.delete();
    c2_uops.delete();
    c1_busy    = 1'b0;
    c2_busy    = 1'b0;
    rob_active = 1'b0;

    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < Arch; a++) begin
        map_dut[c][a]  = (c == 1) ? a : 0;
        map_spec[c][a] = map_dut[c][a];
        arch_map[c][a] = map_dut[c][a];
      end
      head_dut[c]  = 0;
      head_spec[c] = 0;
      arch_head[c] = 0;
    end
  endfunction

  // DRIVE
  function automatic void drive();
    rst_n         = ~pl_reset;
    resolve_valid = '0;
    resolve_req   = '0;
    flush_valid   = 1'b0;
    flush_req     = '0;
    snap_capture  = 1'b0;
    snap_id       = '0;
    snap_row      = '0;
    snap_slot     = '0;
    cap_valid     = 1'b0;
    cap_id        = -1;
    cap_slot      = -1;

    // Requests while ready is low must be ignored.
    if (pl_reset || pl_garbage) begin
      resolve_valid = 2'(rnd(4));
      for (int l = 0; l < 2; l++) begin
        resolve_req[l] = '{
            row: RowBits'(rnd(R)),
            slot: SlotBits'(rnd(W)),
            snap_valid: 1'(rnd(2)),
            snap_id: SnapBits'(rnd(S)),
            mispredict: 1'(rnd(2))
        };
      end
      flush_valid = 1'(rnd(2));
      flush_req   = '{kind: rmr_flush_e'(rnd(2)), row: RowBits'(rnd(R)), slot: SlotBits'(rnd(W))};
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (pl_res[l]) begin
          resolve_valid[l] = 1'b1;
          resolve_req[l] = '{
              row: RowBits'(pl_res_row[l]),
              slot: SlotBits'(pl_res_slot[l]),
              snap_valid: pl_res_snap_valid[l],
              snap_id: SnapBits'(pl_res_snap_valid[l] ? pl_res_snap[l] : 0),
              mispredict: pl_res_mis[l]
          };
        end
      end
      if (pl_flush) begin
        flush_valid = 1'b1;
        flush_req = '{
            kind: pl_flush_exc ? RmrFlushException : RmrFlushMismatch,
            row: RowBits'(pl_flush_row),
            slot: SlotBits'(pl_flush_slot)
        };
      end

      // The rename pipe takes the lowest free id for the oldest low-confidence branch.
      if (pl_alloc) begin
        for (int i = 0; i < pl_len; i++) begin
          if (cap_slot < 0 && pl_slot[i].branch && pl_slot[i].low_conf) cap_slot = i;
        end
        for (int i = S - 1; i >= 0; i--) begin
          if (!m_valid[i]) cap_id = i;
        end
        if (cap_slot >= 0 && cap_id >= 0) begin
          cap_valid    = 1'b1;
          snap_capture = 1'b1;
          snap_id      = SnapBits'(cap_id);
          snap_row     = RowBits'(log_tail);
          snap_slot    = SlotBits'(cap_slot);
        end
      end
    end

    tail_row    = RowBits'(log_tail);
    rows_used   = RowCountBits'(log_used);
    commit_row  = RowBits'(log_commit_row);
    commit_slot = CountBits'(log_commit_slot);
    commit_accept = !pl_reset && !pl_garbage && pl_commit > 0;
    commit_count = CountBits'(pl_commit);
    commit_busy = c1_busy | c2_busy;
  endfunction

  // MODEL STEP AND COMPARE
  function automatic bit key_before(int row_a, int keep_a, int row_b, int keep_b, int base);
    int age_a;
    int age_b;
    age_a = age_of(row_a, base);
    age_b = age_of(row_b, base);
    return (age_a < age_b) || (age_a == age_b && keep_a < keep_b);
  endfunction

  // Does any row from top down to the point's row still hold squashed µops?
  // A cut of row top to top_len may be applied in the same cycle.
  function automatic bit rows_left(int top, int top_len, bit top_cut);
    int x;
    int len;
    x = top;
    for (int n = 0; n <= R; n++) begin
      len = (top_cut && x == top) ? top_len : int'(row_len[x]);
      if (x == m_row) return len > m_keep;
      if (len > 0) return 1'b1;
      x = row_dec(x);
    end
    check(1'b0, "the point's row lies above the tail");
    return 1'b0;
  endfunction

  function automatic void model_step();
    int base;
    bit take         [3];
    int take_row     [3];
    int take_keep    [3];
    bit take_exc     [3];
    int pick;
    bit accept;
    bit e_restore;
    int e_restore_id;
    bit e_copy;
    bit e_cut;
    int e_cut_row;
    int e_cut_len;
    bit e_walk;
    int e_walk_row;
    bit e_mismatch;
    bit e_undo       [W];
    bit e_unshare    [W];
    int e_int_return;
    int e_fp_return;

    base         = (m_state != MIdle) ? m_base : log_commit_row;
    e_restore    = 1'b0;
    e_restore_id = 0;
    e_copy       = 1'b0;
    e_cut        = 1'b0;
    e_cut_row    = 0;
    e_cut_len    = 0;
    e_walk       = 1'b0;
    e_walk_row   = 0;
    e_int_return = 0;
    e_fp_return  = 0;
    foreach (e_undo[i]) e_undo[i] = 1'b0;
    foreach (e_unshare[i]) e_unshare[i] = 1'b0;
    n_state      = m_state;
    n_row        = m_row;
    n_keep       = m_keep;
    n_base       = m_base;
    n_valid      = m_valid;
    n_resolved   = m_resolved;
    n_srow       = m_srow;
    n_sslot      = m_sslot;
    n_share_row  = m_share_row;
    n_share_low  = m_share_low;
    n_share_len  = m_share_len;

    // Intake in tie order: flush, lane 0, lane 1.
    take[0]      = flush_valid && m_ready;
    take_row[0]  = int'(flush_req.row);
    take_keep[0] = int'(flush_req.slot);
    take_exc[0]  = flush_req.kind == RmrFlushException;
    for (int l = 0; l < 2; l++) begin
      take[l+1]      = resolve_valid[l] && m_ready && resolve_req[l].mispredict;
      take_row[l+1]  = int'(resolve_req[l].row);
      take_keep[l+1] = int'(resolve_req[l].slot) + 1;
      take_exc[l+1]  = 1'b0;
    end
    pick = -1;
    for (int k = 0; k < 3; k++) begin
      if (take[k] && (pick < 0 || key_before(
              take_row[k], take_keep[k], take_row[pick], take_keep[pick], base
          ))) begin
        pick = k;
      end
    end
    accept = pick >= 0 &&
        (m_state == MIdle || key_before(take_row[pick], take_keep[pick], m_row, m_keep, base));
    if (pick >= 0 && !accept) st_ignored++;

    // A mismatch flush that wins the cycle and is accepted is signalled to the rename pipe.
    e_mismatch = Cfg.MemByp && accept && pick == 0 && !take_exc[0];
    if (e_mismatch) st_mismatches++;
    if (take[0] && !take_exc[0] && !(accept && pick == 0)) st_mismatch_lost++;

    // Resolves of live branches mark their snapshots.
    for (int l = 0; l < 2; l++) begin
      int id;
      id = int'(resolve_req[l].snap_id);
      if (resolve_valid[l] && m_ready && resolve_req[l].snap_valid && id < S && m_valid[id]
          && m_srow[id] == int'(resolve_req[l].row) && m_sslot[id] == int'(resolve_req[l].slot)
          && (m_state == MIdle || key_before(
              int'(resolve_req[l].row), int'(resolve_req[l].slot), m_row, m_keep, base
          ))) begin
        n_resolved[id] = 1'b1;
      end
    end

    unique case (m_state)
      MRestore: begin
        int best;
        int top;
        best = -1;
        for (int i = 0; i < S; i++) begin
          if (m_valid[i]) begin
            if (!key_before(m_srow[i], m_sslot[i], m_row, m_keep, base)) n_valid[i] = 1'b0;
            if (!key_before(
                    m_srow[i], m_sslot[i] + 1, m_row, m_keep, base
                ) && (best < 0 || key_before(
                    m_srow[i], m_sslot[i], m_srow[best], m_sslot[best], base
                ))) begin
              best = i;
            end
          end
        end
        if (best >= 0) begin
          e_restore    = 1'b1;
          e_restore_id = best;
          e_cut        = 1'b1;
          e_cut_row    = m_srow[best];
          e_cut_len    = m_sslot[best] + 1;
          top          = m_srow[best];
        end else begin
          top = row_dec(log_tail);
        end
        n_state = rows_left(top, e_cut_len, e_cut) ? MWalk : MIdle;
      end
      MWalk: begin
        int w;
        int low;
        w          = row_dec(log_tail);
        low        = (w == m_row) ? m_keep : 0;
        e_walk     = 1'b1;
        e_walk_row = w;
        e_cut      = 1'b1;
        e_cut_row  = w;
        e_cut_len  = low;
        for (int i = low; i < int'(row_len[w]); i++) begin
          if (log_mem[w][i].rd_valid) begin
            e_undo[i]    = 1'b1;
            e_unshare[i] = Sharing && log_mem[w][i].share;
            if (log_mem[w][i].alloc) begin
              if (log_mem[w][i].rd_fp) e_fp_return++;
              else e_int_return++;
            end
          end
        end
        n_state = (w != m_row && rows_left(row_dec(w), 0, 1'b0)) ? MWalk : MIdle;
      end
      MException: begin
        if (!commit_busy) begin
          e_copy    = 1'b1;
          e_cut     = 1'b1;
          e_cut_row = m_row;
          e_cut_len = m_keep;
          foreach (n_valid[i]) n_valid[i] = 1'b0;
          n_state = MIdle;

          // Rows in flight with a share, youngest first. Only the slots of
          // the commit row from the commit slot on are not committed.
          if (Sharing) begin
            for (int n = log_used - 1; n >= 0; n--) begin
              int x;
              x = (log_commit_row + n) % R;
              if (row_share[x]) begin
                n_share_row.push_back(x);
                n_share_low.push_back((n == 0) ? log_commit_slot : 0);
                n_share_len.push_back(int'(row_len[x]));
              end else begin
                st_share_skipped++;
              end
            end
            if (n_share_row.size() > 0) begin
              n_state = MShareWalk;
              st_share_walks++;
              if (log_commit_slot > 0 && row_share[log_commit_row]) st_share_partial++;
            end
          end
        end
      end
      MShareWalk: begin
        int x;
        int low;
        int len;
        x   = n_share_row.pop_front();
        low = n_share_low.pop_front();
        len = n_share_len.pop_front();
        for (int i = low; i < len; i++) begin
          e_unshare[i] = log_mem[x][i].rd_valid && log_mem[x][i].share;
        end
        e_walk_row = x;
        if (n_share_row.size() == 0) n_state = MIdle;
        st_share_rows++;
      end
      default: ;
    endcase

    if (accept) begin
      if (m_state != MIdle) st_retargets++;
      if (take_exc[pick]) st_exceptions++;
      if (take_exc[pick] && m_state == MWalk) st_share_takeovers++;
      st_accepts++;
      n_state = take_exc[pick] ? MException : MRestore;
      n_row   = take_row[pick];
      n_keep  = take_keep[pick];
      n_base  = base;
    end

    // Resolved snapshots go once no recovery follows.
    if (n_state == MIdle) begin
      for (int i = 0; i < S; i++) if (n_resolved[i]) n_valid[i] = 1'b0;
    end
    for (int i = 0; i < S; i++) if (!n_valid[i]) n_resolved[i] = 1'b0;
    if (cap_valid) begin
      n_valid[cap_id]    = 1'b1;
      n_resolved[cap_id] = 1'b0;
      n_srow[cap_id]     = log_tail;
      n_sslot[cap_id]    = cap_slot;
    end

    // Compare.
    check(resolve_ready == {2{m_ready}} && flush_ready == m_ready, "ready outputs");
    check(kill == accept, $sformatf("kill_o %0d, expected %0d", kill, accept));
    check(mismatch == e_mismatch, $sformatf("mismatch_o %0d, expected %0d", mismatch, e_mismatch));
    check(busy == (m_state != MIdle), $sformatf("busy_o %0d in state %s", busy, m_state.name()));
    check(busy_next == (n_state != MIdle), $sformatf(
          "busy_next_o %0d, next state %s", busy_next, n_state.name()));
    check(restore == e_restore, $sformatf("restore_o %0d, expected %0d", restore, e_restore));
    if (e_restore) begin
      check(int'(restore_id) == e_restore_id, $sformatf(
            "restore_id_o %0d, expected %0d", restore_id, e_restore_id));
    end
    check(copy == e_copy, $sformatf("copy_o %0d, expected %0d", copy, e_copy));
    check(walk_cycle == e_walk, $sformatf("walk_cycle_o %0d, expected %0d", walk_cycle, e_walk));
    if (e_walk) begin
      check(int'(walk_row) == e_walk_row, $sformatf(
            "walk_row_o %0d, expected %0d", walk_row, e_walk_row));
    end
    check(cut == e_cut, $sformatf("cut_o %0d, expected %0d", cut, e_cut));
    if (e_cut) begin
      check(int'(cut_row) == e_cut_row && int'(cut_len) == e_cut_len, $sformatf(
            "cut (%0d, %0d), expected (%0d, %0d)", cut_row, cut_len, e_cut_row, e_cut_len));
    end
    for (int i = 0; i < W; i++) begin
      check(undo_valid[i] == e_undo[i], $sformatf(
            "undo_valid_o[%0d] %0d, expected %0d", i, undo_valid[i], e_undo[i]));
      if (e_undo[i] && e_walk && int'(walk_row) == e_walk_row) begin
        check(
            undo_fp[i] == log_mem[e_walk_row][i].rd_fp
              && undo_arch[i] == log_mem[e_walk_row][i].rd
              && undo_preg[i] == log_mem[e_walk_row][i].old_preg,
            $sformatf("undo of slot %0d carries the wrong register", i));
      end
    end
    if (m_state == MShareWalk) begin
      check(int'(walk_row) == e_walk_row, $sformatf(
            "share walk of row %0d, expected %0d", walk_row, e_walk_row));
    end
    // The squashed shares of the row go out once per register, each with its count, on
    // distinct ports.
    begin
      int expect_tag  [$];
      int expect_count[$];
      int taken;
      for (int i = 0; i < W; i++) begin
        x_unshare[i] = e_unshare[i];
        if (e_unshare[i]) begin
          int tag;
          int found;
          tag   = (int'(log_mem[e_walk_row][i].rd_fp) << PregBits) | int'(log_mem[e_walk_row][i].new_preg);
          found = -1;
          foreach (expect_tag[k]) if (expect_tag[k] == tag) found = k;
          if (found < 0) begin
            expect_tag.push_back(tag);
            expect_count.push_back(1);
          end else begin
            expect_count[found]++;
          end
        end
      end
      check(expect_tag.size() <= K, $sformatf(
            "row %0d squashes shares of %0d registers, more than the %0d ports",
            e_walk_row,
            expect_tag.size(),
            K
            ));
      taken = 0;
      for (int p = 0; p < K; p++) begin
        if (unshare_valid[p]) begin
          int tag;
          int found;
          tag   = (int'(unshare_fp[p]) << PregBits) | int'(unshare_preg[p]);
          found = -1;
          foreach (expect_tag[k]) if (expect_tag[k] == tag) found = k;
          check(found >= 0 && expect_count[found] == int'(unshare_count[p]), $sformatf(
                "unshare port %0d names %s p%0d with count %0d in row %0d, which the row does not squash so",
                p,
                unshare_fp[p] ? "FP" : "integer",
                unshare_preg[p],
                unshare_count[p],
                walk_row
                ));
          if (found >= 0) expect_count[found] = -1;
          taken++;
        end
      end
      check(taken == expect_tag.size(), $sformatf(
            "%0d unshare ports in row %0d, expected %0d", taken, walk_row, expect_tag.size()));
      for (int i = 0; i < W; i++) begin
        s_unshare_valid[i] = x_unshare[i];
        s_unshare_fp[i]    = log_mem[e_walk_row][i].rd_fp;
        s_unshare_preg[i]  = int'(log_mem[e_walk_row][i].new_preg);
      end
    end
    check(int'(int_return) == e_int_return && int'(fp_return) == e_fp_return, $sformatf(
          "returns %0d int %0d fp, expected %0d and %0d",
          int_return,
          fp_return,
          e_int_return,
          e_fp_return
          ));
    for (int i = 0; i < S; i++) begin
      check(is_free(i) == !m_valid[i], $sformatf("snap_free_o[%0d] %0d", i, is_free(i)));
    end
  endfunction

  function automatic void sample ();
    s_kill       = kill;
    s_busy_next  = busy_next;
    s_restore    = restore;
    s_restore_id = int'(restore_id);
    s_copy       = copy;
    s_cut        = cut;
    s_cut_row    = int'(cut_row);
    s_cut_len    = int'(cut_len);
    s_walk       = walk_cycle;
    s_walk_row   = int'(walk_row);
    s_undo_valid = undo_valid;
    s_undo_fp    = undo_fp;
    for (int i = 0; i < W; i++) begin
      s_undo_arch[i] = int'(undo_arch[i]);
      s_undo_preg[i] = int'(undo_preg[i]);
    end
    s_int_return = int'(int_return);
    s_fp_return = int'(fp_return);
    s_state = m_state;

    if (!rst_n) begin
      check(resolve_ready == '0 && !flush_ready, "ready low in reset");
      check(!kill && !mismatch && !busy && !busy_next && !restore && !copy && !cut && !walk_cycle,
            "recovery outputs quiet in reset");
      check(undo_valid == '0 && int_return == '0 && fp_return == '0, "no undo in reset");
      check(unshare_valid == '0, "no unshare in reset");
      check(snap_free == '1, "every snapshot free in reset");
      return;
    end

    model_step();
    if (trace) begin
      $display("%0d build %0d %s tail %0d commit %0d.%0d rows %0d point %0d.%0d", cyc, Build,
               m_state.name(), log_tail, log_commit_row, log_commit_slot, log_used, m_row, m_keep);
      $display(
          "  resolve %b mispredict %b flush %b kill %b restore %b.%0d walk %b.%0d cut %b %0d.%0d",
          resolve_valid, {resolve_req[1].mispredict, resolve_req[0].mispredict}, flush_valid, kill,
          restore, restore_id, walk_cycle, walk_row, cut, cut_row, cut_len);
    end

    if (kill) last_kill = int'(cyc);
    if (mismatch) last_mismatch = int'(cyc);
    if (restore) begin
      last_restore    = int'(cyc);
      last_restore_id = int'(restore_id);
      st_restores++;
    end
    if (copy) last_copy = int'(cyc);
    if (cut) last_cut = int'(cyc);
    if (s_state == MShareWalk) share_walked.push_back(int'(walk_row));
    for (int i = 0; i < W; i++) begin
      if (x_unshare[i]) begin
        unshared.push_back(int'(walk_row) * W + i);
        st_unshares++;
      end
    end
    if (walk_cycle) begin
      walked.push_back(int'(walk_row));
      st_walks++;
      if (pl_commit > 0) st_commit_in_walk++;
    end
    if (log_used == R) st_full_log++;
    if (pl_alloc && !cap_valid && cap_slot >= 0) st_snaps_full++;
  endfunction

  // APPLY AT THE EDGE
  // The commit of the cycle is applied first. It may free the row being
  // cut, when that row's last µop is the branch of an exact restore.
  int start_commit_row;
  int start_used;

  function automatic void apply_cut(int row, int len);
    check(age_of(row, start_commit_row) < start_used, $sformatf("cut of row %0d, not in flight", row
          ));
    check(len <= int'(row_len[row]), $sformatf("cut of row %0d lengthens it to %0d", row, len));
    row_len[row] = CountBits'(len);
    log_tail     = (len > 0) ? (row + 1) % R : row;
    if (row == start_commit_row && log_commit_row != start_commit_row) begin
      check(len == int'(row_len[row]) && log_tail == log_commit_row,
            "cut of a row that commit freed");
      log_used = 0;
    end else begin
      log_used = age_of(row, log_commit_row) + ((len > 0) ? 1 : 0);
      if (row == log_commit_row && log_commit_slot >= len) begin
        if (len > 0) begin
          log_commit_row  = (row + 1) % R;
          log_commit_slot = 0;
          log_used--;
        end else begin
          check(log_commit_slot == 0, "a row cut to nothing had committed slots");
        end
      end
    end
  endfunction

  function automatic void apply_commit(int count);
    check(log_used > 0 && log_commit_slot + count <= int'(row_len[log_commit_row]),
          "commit past the row's length");
    for (int k = 0; k < count; k++) begin
      uop_t u;
      check(prog.size() > 0, "commit with nothing in flight");
      if (prog.size() == 0) return;
      u = prog.pop_front();
      check(u.row == log_commit_row && u.slot == log_commit_slot + k && !squashed(u),
            "commit of a µop out of order or squashed");
      c1_uops.push_back(u);
    end
    c1_busy = 1'b1;
    log_commit_slot += count;
    if (log_commit_slot == int'(row_len[log_commit_row])) begin
      log_commit_row  = (log_commit_row + 1) % R;
      log_commit_slot = 0;
      log_used--;
    end
  endfunction

  function automatic void apply_undo();
    for (int i = W - 1; i >= 0; i--) begin
      if (s_undo_valid[i]) begin
        int k;
        k = find_uop(s_walk_row, i);
        check(k >= 0, $sformatf("undo of (%0d, %0d), which holds no µop", s_walk_row, i));
        if (k >= 0) begin
          check(squashed(prog[k]), $sformatf(
                "undo of (%0d, %0d), which is not squashed", s_walk_row, i));
          check(!prog[k].undone, $sformatf("(%0d, %0d) undone twice", s_walk_row, i));
          prog[k].undone = 1'b1;
        end
        map_dut[s_undo_fp[i]][s_undo_arch[i]] = s_undo_preg[i];
      end
    end
    head_dut[0] -= s_int_return;
    head_dut[1] -= s_fp_return;
  endfunction

  function automatic void apply_unshare();
    for (int i = 0; i < W; i++) begin
      if (s_unshare_valid[i]) begin
        int k;
        check(refs_dut[s_unshare_fp[i]][s_unshare_preg[i]] > 0, $sformatf(
              "unshare of %s p%0d, which has no reference left",
              s_unshare_fp[i] ? "FP" : "integer",
              s_unshare_preg[i]
              ));
        refs_dut[s_unshare_fp[i]][s_unshare_preg[i]]--;
        k = find_uop(s_walk_row, i);
        check(k >= 0 && prog[k].share && squashed(prog[k]), $sformatf(
              "unshare of (%0d, %0d), which holds no squashed share", s_walk_row, i));
        if (k >= 0) begin
          check(!prog[k].unshared, $sformatf("(%0d, %0d) unshared twice", s_walk_row, i));
          prog[k].unshared = 1'b1;
        end
      end
    end
  endfunction

  function automatic void rename_group();
    int row;
    row = log_tail;
    row_shared.delete();
    check(log_used < R, "rename with every row in flight");
    row_share[row] = Sharing ? 1'b0 : 1'(rnd(2));
    for (int i = 0; i < W; i++) begin
      if (i < pl_len) begin
        uop_t u;
        u          = '{default: 0};
        u.seq      = next_seq++;
        u.row      = row;
        u.slot     = i;
        u.rd_valid = pl_slot[i].rd_valid;
        u.fp       = pl_slot[i].fp;
        u.rd       = pl_slot[i].rd;
        u.alloc    = pl_slot[i].rd_valid && !pl_slot[i].zero && !pl_slot[i].move;
        u.branch   = pl_slot[i].branch;
        u.snap     = -1;
        u.killed   = s_kill;
        u.renamed  = cyc;
        if (u.rd_valid) begin
          u.old_preg = map_dut[u.fp][u.rd];
          check(map_spec[u.fp][u.rd] == u.old_preg, "rename map out of step with the expected map");
          u.new_preg = u.alloc ? preg_of(u.fp, head_dut[u.fp]) : 0;

          // An eliminated move shares its source's register, unless that is p0. A row holds
          // shares of at most K registers, as the rename ports allow, so a move to another
          // register past them is renamed as an ordinary µop.
          if (pl_slot[i].move) begin
            int source;
            bit known;
            source = map_dut[u.fp][pl_slot[i].src];
            known  = 1'b0;
            foreach (row_shared[k]) known |= row_shared[k] == ((int'(u.fp) << PregBits) | source);
            if ((u.fp || source != 0) && !known && row_shared.size() >= K) begin
              u.alloc    = 1'b1;
              u.new_preg = preg_of(u.fp, head_dut[u.fp]);
            end else begin
              u.new_preg = source;
              u.share    = u.fp || u.new_preg != 0;
              if (u.share && !known) row_shared.push_back((int'(u.fp) << PregBits) | source);
            end
          end
          if (u.share) begin
            refs_dut[u.fp][u.new_preg]++;
            refs_spec[u.fp][u.new_preg]++;
            if (Sharing) row_share[row] = 1'b1;
          end
          if (u.alloc) begin
            head_dut[u.fp]++;
            head_spec[u.fp]++;
          end
          map_dut[u.fp][u.rd]  = u.new_preg;
          map_spec[u.fp][u.rd] = u.new_preg;
        end
        if (cap_valid && i == cap_slot) begin
          u.snap = cap_id;
          snap_map[cap_id] = map_dut;
          snap_head[cap_id] = head_dut;
          snap_refs[cap_id] = refs_dut;
        end
        log_mem[row][i] = '{
            rd_valid: u.rd_valid,
            rd_fp: u.fp,
            rd: ArchBits'(u.rd),
            alloc: u.alloc,
            share: u.share,
            new_preg: PregBits'(u.new_preg),
            old_preg: PregBits'(u.old_preg)
        };
        prog.push_back(u);
      end else begin
        // Slots past the group hold stale fields, but never a share: the log writes every slot
        // of a row with its group, and the walk numbers the shares of the whole row.
        log_mem[row][i] = '{
            rd_valid: 1'(rnd(2)),
            rd_fp: 1'(rnd(2)),
            rd: ArchBits'(rnd(Arch)),
            alloc: 1'(rnd(2)),
            share: 1'b0,
            new_preg: PregBits'(rnd(1 << PregBits)),
            old_preg: PregBits'(rnd(1 << PregBits))
        };
      end
    end
    row_len[row] = CountBits'(pl_len);
    log_tail     = (log_tail + 1) % R;
    log_used++;
  endfunction

  function automatic void rob_point(longint seq, int row, int keep, bit exc);
    // A branch in the last slot of its row gives (r, length), which squashes
    // what (r + 1, 0) does and orders before it.
    if (!rob_active || seq < rob_seq || (seq == rob_seq && keep > 0 && rob_keep == 0)) begin
      rob_active = 1'b1;
      rob_seq    = seq;
      rob_row    = row;
      rob_keep   = keep;
      rob_exc    = exc;
    end
  endfunction

  // Rows in flight hold exactly the µops that are neither committed nor
  // squashed, in slot order.
  function automatic void check_log();
    int r;
    int k;
    r = log_commit_row;
    k = 0;
    for (int n = 0; n < log_used; n++) begin
      int count;
      count = (n == 0) ? log_commit_slot : 0;
      while (k < prog.size() && prog[k].row == r) begin
        check(prog[k].slot == count, $sformatf(
              "row %0d holds slot %0d out of order", r, prog[k].slot));
        count++;
        k++;
      end
      check(count == int'(row_len[r]) && count > 0, $sformatf(
            "row %0d has length %0d, expected %0d", r, row_len[r], count));
      r = (r + 1) % R;
    end
    check(k == prog.size(), $sformatf("%0d µops lie outside the rows in flight", prog.size() - k));
    check(log_tail == r, $sformatf("tail %0d, expected %0d", log_tail, r));
    if (log_used == 0) check(log_commit_slot == 0, "empty log with a commit slot");
  endfunction

  function automatic void recovery_end();
    int exp_tail;
    check(rob_active, "a recovery ended that was never requested");
    check(m_row == rob_row && m_keep == rob_keep, $sformatf(
          "recovered to (%0d, %0d), expected (%0d, %0d)", m_row, m_keep, rob_row, rob_keep));

    // Undo every squashed µop, youngest first.
    while (prog.size() > 0 && squashed(
        prog[prog.size()-1]
    )) begin
      uop_t u;
      u = prog.pop_back();
      if (u.rd_valid) map_spec[u.fp][u.rd] = u.old_preg;
      if (u.alloc) head_spec[u.fp]--;
      if (u.share) refs_spec[u.fp][u.new_preg]--;
    end
    foreach (prog[k]) check(!squashed(prog[k]), "squashed µop older than a kept one");

    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < Arch; a++) begin
        check(map_dut[c][a] == map_spec[c][a], $sformatf(
              "map %s%0d is p%0d, expected p%0d",
              (c == 1) ? "f" : "x",
              a,
              map_dut[c][a],
              map_spec[c][a]
              ));
      end
      check(head_dut[c] == head_spec[c], $sformatf(
            "%s head at %0d, expected %0d", (c == 1) ? "FP" : "integer", head_dut[c], head_spec[c]
            ));
      if (rob_exc)
        check(head_spec[c] == arch_head[c], "exception head differs from the committed head");
    end
    if (rob_exc) begin
      for (int a = 0; a < Arch; a++) begin
        check(map_spec[0][a] == arch_map[0][a] && map_spec[1][a] == arch_map[1][a],
              "exception map differs from the architectural map");
      end
    end

    if (Sharing) begin
      for (int c = 0; c < 2; c++) begin
        for (int p = 0; p < Pregs; p++) begin
          check(refs_dut[c][p] == refs_spec[c][p], $sformatf(
                "%s p%0d referenced %0d times, expected %0d",
                (c == 1) ? "FP" : "integer",
                p,
                refs_dut[c][p],
                refs_spec[c][p]
                ));
        end
      end
    end

    exp_tail = (rob_keep > 0) ? (rob_row + 1) % R : rob_row;
    check(log_tail == exp_tail, $sformatf("next row %0d, expected %0d", log_tail, exp_tail));
    check_log();
    rob_active = 1'b0;
  endfunction

  function automatic void apply();
    if (pl_reset) begin
      reset_models();
      return;
    end

    m_state     = n_state;
    m_row       = n_row;
    m_keep      = n_keep;
    m_base      = n_base;
    m_valid     = n_valid;
    m_resolved  = n_resolved;
    m_srow      = n_srow;
    m_sslot     = n_sslot;
    m_share_row = n_share_row;
    m_share_low = n_share_low;
    m_share_len = n_share_len;
    m_ready     = 1'b1;
    dec_ready   = !s_busy_next;

    // Recovery actions read the architectural map as it stands in the cycle.
    if (s_restore && s_restore_id < S) begin
      map_dut  = snap_map[s_restore_id];
      head_dut = snap_head[s_restore_id];
      refs_dut = snap_refs[s_restore_id];
    end
    if (s_walk) apply_undo();
    apply_unshare();
    if (s_copy) begin
      map_dut  = arch_map;
      head_dut = arch_head;
    end

    // C2 writes the architectural map at the end of the cycle.
    foreach (c2_uops[k]) begin
      if (c2_uops[k].rd_valid) arch_map[c2_uops[k].fp][c2_uops[k].rd] = c2_uops[k].new_preg;
      if (c2_uops[k].alloc) arch_head[c2_uops[k].fp]++;
    end
    c2_uops = c1_uops;
    c2_busy = c1_busy;
    c1_uops.delete();
    c1_busy          = 1'b0;

    // Commit goes ahead of a cut in the same cycle.
    start_commit_row = log_commit_row;
    start_used       = log_used;
    if (pl_commit > 0) apply_commit(pl_commit);
    if (s_cut) apply_cut(s_cut_row, s_cut_len);

    for (int l = 0; l < 2; l++) begin
      if (pl_res[l] && pl_res_seq[l] >= 0) begin
        foreach (prog[k]) begin
          if (prog[k].seq == pl_res_seq[l]) begin
            prog[k].resolved = 1'b1;
            if (pl_res_mis[l]) rob_point(prog[k].seq + 1, prog[k].row, prog[k].slot + 1, 1'b0);
          end
        end
      end
    end
    if (pl_flush) rob_point(pl_flush_seq, pl_flush_row, pl_flush_slot, pl_flush_exc);

    if (pl_alloc) rename_group();

    if (s_state != MIdle && m_state == MIdle) recovery_end();
    if (m_state == MIdle && !rob_active) check_log();
  endfunction

  // One process runs every cycle, and the sequences only hand it their
  // plan. Verilator inlines every task call, and with the model inlined at
  // each of several hundred calls the build did not finish.
  int unsigned requested;
  int unsigned completed;

  task automatic cycle();
    requested++;
    wait (completed == requested);
  endtask

  initial begin
    requested = 0;
    completed = 0;
    forever begin
      wait (requested != completed);
      drive();
      #2;
      sample ();
      @(posedge clk);
      #1;
      apply();
      clear_plan();
      cyc++;
      completed++;
    end
  end

  // DIRECTED HELPERS
  task automatic reset_env();
    clear_plan();
    repeat (2) begin
      pl_reset = 1'b1;
      cycle();
    end
    st_resets++;

    // Ready rises at the first edge with the reset released.
    pl_garbage = 1'b1;
    cycle();
    walked.delete();
    unshared.delete();
    share_walked.delete();
    last_kill       = -1;
    last_mismatch   = -1;
    last_restore    = -1;
    last_restore_id = -1;
    last_copy       = -1;
    last_cut        = -1;
  endtask

  function automatic slot_plan_t plan_slot(int move_rate);
    slot_plan_t plan;
    plan          = '{default: 0};
    plan.rd_valid = chance(75000);
    plan.fp       = chance(30000);
    plan.rd       = plan.fp ? int'(rnd(FpArch)) : 1 + int'(rnd(IntArch - 1));
    plan.zero     = !plan.fp && chance(10000);
    plan.move     = plan.rd_valid && !plan.zero && chance(move_rate);
    plan.src      = plan.fp ? int'(rnd(FpArch)) : 1 + int'(rnd(IntArch - 1));
    return plan;
  endfunction

  function automatic void plan_group(int len, int branch_slot, bit low_conf);
    pl_alloc = 1'b1;
    pl_len   = len;
    for (int i = 0; i < len; i++) begin
      pl_slot[i]          = plan_slot(15000);
      pl_slot[i].branch   = i == branch_slot;
      pl_slot[i].low_conf = (i == branch_slot) && low_conf;
    end
  endfunction

  // A group with an FP move, which always shares, in each slot of the mask
  // and no other move.
  task automatic share_group(int len, bit [W-1:0] moves, int branch_slot = -1);
    check(m_state == MIdle, "directed rename during a recovery");
    plan_group(len, branch_slot, 1'b0);
    for (int i = 0; i < len; i++) begin
      pl_slot[i].move = moves[i];
      if (moves[i]) begin
        pl_slot[i].rd_valid = 1'b1;
        pl_slot[i].fp       = 1'b1;
        pl_slot[i].zero     = 1'b0;
        pl_slot[i].rd       = int'(rnd(FpArch));
        pl_slot[i].src      = int'(rnd(FpArch));
      end
    end
    cycle();
  endtask

  task automatic group(int len, int branch_slot, bit low_conf);
    check(m_state == MIdle, "directed rename during a recovery");
    plan_group(len, branch_slot, low_conf);
    cycle();
  endtask

  task automatic fill(int rows);
    repeat (rows) group(W, -1, 1'b0);
  endtask

  function automatic bit is_free(int id);
    return id >= 0 && id < S && snap_free[id];
  endfunction

  function automatic int snap_at(int row, int slot);
    int k;
    k = find_uop(row, slot);
    return (k >= 0) ? prog[k].snap : -1;
  endfunction

  function automatic void plan_resolve(bit lane, int row, int slot, bit mispredict);
    int k;
    k = find_uop(row, slot);
    check(k >= 0 && prog[k].branch, $sformatf("directed resolve of (%0d, %0d), no branch", row, slot
          ));
    if (k < 0) return;
    pl_res[lane]            = 1'b1;
    pl_res_row[lane]        = row;
    pl_res_slot[lane]       = slot;
    pl_res_mis[lane]        = mispredict;
    pl_res_snap_valid[lane] = prog[k].snap >= 0;
    pl_res_snap[lane]       = prog[k].snap;
    pl_res_seq[lane]        = prog[k].seq;
  endfunction

  function automatic void plan_flush(bit exception, int row, int slot);
    int k;
    k = find_uop(row, slot);
    check(k >= 0, $sformatf("directed flush of (%0d, %0d), no µop", row, slot));
    if (k < 0) return;
    pl_flush      = 1'b1;
    pl_flush_exc  = exception;
    pl_flush_row  = row;
    pl_flush_slot = slot;
    pl_flush_seq  = prog[k].seq;
  endfunction

  task automatic expect_ready(int at, string what);
    int guard;
    guard = 0;
    while (!dec_ready && guard < Watchdog) begin
      cycle();
      guard++;
    end
    check(dec_ready && int'(cyc) == at, $sformatf(
          "%s: decode ready again at cycle %0d, expected %0d", what, cyc, at));
  endtask

  function automatic bit walked_is(int rows[$]);
    if (walked.size() != rows.size()) return 1'b0;
    foreach (rows[k]) if (walked[k] != rows[k]) return 1'b0;
    return 1'b1;
  endfunction

  // Rows from first to last with a share, which an exception copy walks
  // again in builds with sharing.
  function automatic int share_rows(int first, int last);
    int count;
    count = 0;
    if (!Sharing) return 0;
    for (int x = first; x != (last + 1) % R; x = (x + 1) % R) count += int'(row_share[x]);
    return count;
  endfunction

  function automatic bit list_is(int got[$], int want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (want[k]) if (got[k] != want[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string list_text(string what, int got[$]);
    string text;
    text = what;
    foreach (got[k]) text = $sformatf("%s %0d", text, got[k]);
    return text;
  endfunction

  // Unshares as row * W + slot.
  function automatic string unshared_text();
    string text;
    text = "unshared";
    foreach (unshared[k]) text = $sformatf("%s %0d.%0d", text, unshared[k] / W, unshared[k] % W);
    return text;
  endfunction

  function automatic string walked_text();
    string text;
    text = "walked";
    foreach (walked[k]) text = $sformatf("%s %0d", text, walked[k]);
    return text;
  endfunction

  // DIRECTED CASES
  task automatic case_first_cycle();
    int t;
    reset_env();
    check(resolve_ready == 2'b11 && flush_ready, "ready in the first cycle after reset");
    group(3, 1, 1'b1);
    check(snap_at(0, 1) == 0 && !snap_free[0], "first capture takes snapshot 0");
    t = int'(cyc);
    plan_resolve(0, 0, 1, 1'b1);
    cycle();
    check(last_kill == t, "mispredict after reset accepted");
    expect_ready(t + 2, "first cycle");
    check(last_restore == t + 1 && last_restore_id == 0 && walked.size() == 0,
          "restore of snapshot 0 without a walk");
    check(snap_free[0], "snapshot 0 freed when the recovery ends");
  endtask

  task automatic case_checkpointed();
    int t;
    int a;
    int b;
    int c;
    reset_env();
    fill(2);
    group(W, 3, 1'b1);
    group(W, 0, 1'b1);
    group(4, 2, 1'b1);
    a = snap_at(2, 3);
    b = snap_at(3, 0);
    c = snap_at(4, 2);
    t = int'(cyc);
    plan_resolve(1, 2, 3, 1'b1);
    cycle();
    expect_ready(t + 2, "checkpointed mispredict");
    check(last_restore == t + 1 && last_restore_id == a && walked.size() == 0,
          "checkpointed mispredict restores its own snapshot");
    check(is_free(a) && is_free(b) && is_free(c), "younger and resolved snapshots freed");
    check(log_tail == 3 && int'(row_len[2]) == 4, "row 2 cut after the branch");
  endtask

  task automatic case_walk();
    int t;
    int y;
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(3);
    t = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    expect_ready(t + 2 + 4, "walk of four rows");
    check(walked_is('{5, 4, 3, 2}) && last_restore < t, walked_text());
    check(log_tail == 3 && int'(row_len[2]) == 2, "row 2 cut after the branch");

    // A younger snapshot shortens the walk.
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(1);
    group(W, 0, 1'b1);
    fill(1);
    y = snap_at(4, 0);
    t = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    expect_ready(t + 2 + 3, "restore then walk");
    check(last_restore == t + 1 && last_restore_id == y, "restore of the younger snapshot");
    check(walked_is('{4, 3, 2}), walked_text());
  endtask

  task automatic case_last_slot();
    int t;
    reset_env();
    fill(1);
    group(W, W - 1, 1'b0);
    fill(2);
    t = int'(cyc);
    plan_resolve(0, 1, W - 1, 1'b1);
    cycle();
    expect_ready(t + 2 + 2, "branch in the last slot");
    check(walked_is('{3, 2}), walked_text());

    // The last valid slot of a short row.
    reset_env();
    fill(1);
    group(W - 2, W - 3, 1'b0);
    fill(2);
    t = int'(cyc);
    plan_resolve(1, 1, W - 3, 1'b1);
    cycle();
    expect_ready(t + 2 + 2, "branch in the last slot of a short row");
    check(walked_is('{3, 2}), walked_text());

    // The youngest row: nothing to undo.
    reset_env();
    fill(2);
    group(W, W - 1, 1'b0);
    t = int'(cyc);
    plan_resolve(0, 2, W - 1, 1'b1);
    cycle();
    expect_ready(t + 2, "branch in the last slot of the youngest row");
    check(walked.size() == 0 && last_restore < t && last_cut < t, "no restore, walk or cut");
  endtask

  task automatic case_all_snapshots();
    int t;
    int k;
    reset_env();
    for (int r = 0; r < S; r++) group(W, r % W, 1'b1);
    check(snap_free == '0, "every snapshot in use");
    group(W, 2, 1'b1);
    check(snap_at(S, 2) < 0, "branch renamed without a snapshot when none is free");
    k = S / 2;
    t = int'(cyc);
    plan_resolve(0, k, k % W, 1'b1);
    cycle();
    expect_ready(t + 2, "mispredict with every snapshot in use");
    check(last_restore == t + 1 && last_restore_id == k && walked.size() == 0,
          "restore of the middle snapshot");
    for (int i = 0; i < S; i++) begin
      check(is_free(i) == (i >= k), $sformatf(
            "snapshot %0d free %0d after the restore", i, is_free(i)));
    end

    // Correct resolves free the older ones in the next cycle.
    for (int i = 0; i < k; i += 2) begin
      plan_resolve(0, i, i % W, 1'b0);
      if (i + 1 < k) plan_resolve(1, i + 1, (i + 1) % W, 1'b0);
      check(!is_free(i), "snapshot held until its resolve");
      cycle();
      check(is_free(i) && (i + 1 >= k || snap_free[i+1]), "snapshot freed after a correct resolve");
    end
    check(snap_free == '1, "every snapshot free");
  endtask

  task automatic case_three_requests();
    int t;
    int a;
    int b;
    reset_env();
    fill(1);
    group(W, 2, 1'b1);
    fill(1);
    group(W, 1, 1'b1);
    fill(2);
    a = snap_at(1, 2);
    b = snap_at(3, 1);
    t = int'(cyc);
    plan_resolve(0, 3, 1, 1'b1);
    plan_resolve(1, 1, 2, 1'b1);
    plan_flush(1'b0, 2, 4);
    cycle();
    expect_ready(t + 2, "lane 1 oldest");
    check(last_restore == t + 1 && last_restore_id == a && walked.size() == 0, "lane 1 wins");
    check(is_free(a) && is_free(b), "both snapshots freed");
    check(log_tail == 2 && int'(row_len[1]) == 3, "row 1 cut after the branch");

    // The flush is the oldest.
    reset_env();
    fill(1);
    group(W, 2, 1'b1);
    fill(1);
    group(W, 1, 1'b1);
    fill(1);
    a = snap_at(1, 2);
    t = int'(cyc);
    plan_resolve(0, 3, 1, 1'b1);
    plan_resolve(1, 1, 2, 1'b1);
    plan_flush(1'b0, 0, 3);
    cycle();
    expect_ready(t + 2 + 2, "flush oldest");
    check(last_restore == t + 1 && last_restore_id == a,
          "restore of the nearest snapshot above the flush");
    check(walked_is('{1, 0}), walked_text());

    // A flush at the point of lane 0 wins the tie.
    reset_env();
    fill(1);
    group(W, 2, 1'b0);
    fill(1);
    t = int'(cyc);
    plan_resolve(0, 1, 2, 1'b1);
    plan_flush(1'b0, 1, 3);
    cycle();
    expect_ready(t + 2 + 2, "tie of flush and lane 0");
    check(walked_is('{2, 1}), walked_text());

    // An exception beats both lanes and waits for the commit pipeline.
    reset_env();
    fill(1);
    group(W, 2, 1'b1);
    group(W, 1, 1'b0);
    fill(1);
    t = int'(cyc);
    pl_commit = 2;
    plan_flush(1'b1, 0, 2);
    plan_resolve(0, 2, 1, 1'b1);
    plan_resolve(1, 1, 2, 1'b1);
    cycle();
    expect_ready(t + 4 + share_rows(0, 3), "exception beside two mispredicts");
    check(last_copy == t + 3 && walked.size() == 0 && last_restore < t,
          "copy after the commit drains");
    check(snap_free == '1, "every snapshot free after an exception");
    check(log_tail == 1 && log_commit_row == 1 && log_used == 0,
          "log empty at the commit position");
  endtask

  task automatic case_squashed_resolve();
    int t;
    int d;
    int e;
    reset_env();
    fill(1);
    group(W, 1, 1'b0);
    fill(1);
    group(W, 2, 1'b0);
    group(W, 0, 1'b1);
    group(W, 3, 1'b1);
    fill(1);
    d = snap_at(4, 0);
    e = snap_at(5, 3);
    t = int'(cyc);
    plan_resolve(0, 1, 1, 1'b1);
    plan_resolve(1, 4, 0, 1'b1);
    cycle();
    check(last_kill == t, "older mispredict accepted");
    repeat (2) cycle();
    check(is_free(d) && is_free(e), "squashed snapshots freed by the restore cycle");
    plan_resolve(0, 5, 3, 1'b0);
    plan_resolve(1, 3, 2, 1'b1);
    cycle();
    check(last_kill == t, "resolves of squashed branches ignored");
    expect_ready(t + 2 + 4, "walk past squashed resolves");
    check(last_restore == t + 1 && last_restore_id == d,
          "restore of the squashed branch's snapshot");
    check(walked_is('{4, 3, 2, 1}), walked_text());
    check(is_free(d) && is_free(e), "freed ids stay free");
  endtask

  task automatic case_retarget();
    int t;
    int t2;
    int c;
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(4);
    group(W, 3, 1'b0);
    fill(2);
    t = int'(cyc);
    plan_resolve(0, 7, 3, 1'b1);
    cycle();
    repeat (2) cycle();
    t2 = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    check(last_kill == t2, "older mispredict retargets the walk");
    expect_ready(t2 + 2 + 6, "retarget without a snapshot");
    check(walked_is('{9, 8, 7, 6, 5, 4, 3, 2}), walked_text());

    // A snapshot between the two points.
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(1);
    group(W, 2, 1'b1);
    fill(2);
    group(W, 3, 1'b0);
    fill(2);
    c = snap_at(4, 2);
    t = int'(cyc);
    plan_resolve(0, 7, 3, 1'b1);
    cycle();
    repeat (2) cycle();
    check(last_restore < t, "no snapshot above the first point");
    t2 = int'(cyc);
    plan_resolve(1, 2, 1, 1'b1);
    cycle();
    expect_ready(t2 + 2 + 3, "retarget from a snapshot");
    check(last_restore == t2 + 1 && last_restore_id == c,
          "restore of the snapshot between the points");
    check(walked_is('{9, 8, 4, 3, 2}), walked_text());
  endtask

  task automatic case_full_log();
    int t;
    int first;
    reset_env();

    // Move the commit row away from 0 so the walk wraps.
    fill(R / 2 - 4);
    repeat (R / 2 - 4) begin
      pl_commit = W;
      cycle();
    end
    first = log_commit_row;
    check(log_used == 0 && first == R / 2 - 4, "log drained");
    fill(R);
    check(log_used == R && log_tail == first, "every row in flight");
    t = int'(cyc);
    plan_flush(1'b0, first, 0);
    cycle();
    expect_ready(t + 2 + R, "mismatch in slot 0 of the oldest row");
    check(walked.size() == R && walked[0] == row_dec(first) && walked[R-1] == first, walked_text());
    check(log_used == 0 && log_tail == first && log_commit_row == first && log_commit_slot == 0,
          "every row undone, tail at the commit row");
  endtask

  task automatic case_point_repeat();
    int t;
    int s;
    reset_env();
    fill(2);
    group(W, 1, 1'b1);
    fill(2);
    s = snap_at(2, 1);
    t = int'(cyc);
    plan_flush(1'b0, 2, 2);
    cycle();
    plan_resolve(0, 2, 1, 1'b1);
    check(!is_free(s), "snapshot held during the restore");
    cycle();
    check(last_kill == t, "mispredict at the point ignored");
    check(last_restore == t + 1 && last_restore_id == s, "restore of the branch's snapshot");
    check(is_free(s), "its snapshot freed when the recovery ends");
    expect_ready(t + 2, "mispredict at the point");

    // In the same cycle as the flush.
    reset_env();
    fill(2);
    group(W, 1, 1'b1);
    fill(2);
    s = snap_at(2, 1);
    t = int'(cyc);
    plan_flush(1'b0, 2, 2);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    expect_ready(t + 2, "flush and mispredict at one point");
    check(last_restore == t + 1 && last_restore_id == s && is_free(s), "restore and free");

    // During a walk.
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(2);
    t = int'(cyc);
    plan_flush(1'b0, 2, 2);
    cycle();
    repeat (2) cycle();
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    check(last_kill == t, "mispredict at the point ignored during the walk");
    expect_ready(t + 2 + 3, "walk goes on");
    check(walked_is('{4, 3, 2}), walked_text());
  endtask

  task automatic case_dr1();
    int t;
    int offsets[4] = '{1, 2, 4, 6};
    // A mismatch at slot 2 after two commits of the row.
    reset_env();
    fill(3);
    pl_commit = 2;
    cycle();
    t = int'(cyc);
    plan_flush(1'b0, 0, 2);
    cycle();
    expect_ready(t + 2 + 3, "mismatch in a partly committed row");
    check(walked_is('{2, 1, 0}), walked_text());
    check(log_commit_row == 1 && log_commit_slot == 0 && log_tail == 1 && log_used == 0,
          "cut row freed, commit position on the next row");

    // The branch commits during its own walk, with the cut and after it.
    foreach (offsets[n]) begin
      int guard;
      reset_env();
      group(W, 1, 1'b0);
      fill(2);
      t = int'(cyc);
      plan_resolve(0, 0, 1, 1'b1);
      cycle();
      guard = 0;
      while ((int'(cyc) <= t + offsets[n] || m_state != MIdle) && guard < Watchdog) begin
        if (int'(cyc) == t + offsets[n]) begin
          if (offsets[n] > 4)
            check(log_used == 1 && int'(row_len[0]) == 2,
                  "row kept until its last kept µop commits");
          pl_commit = 2;
        end
        cycle();
        guard++;
      end
      check(walked_is('{2, 1, 0}), walked_text());
      check(log_commit_row == 1 && log_commit_slot == 0 && log_tail == 1 && log_used == 0,
            $sformatf("row freed with the commit %0d cycles after the mispredict", offsets[n]));
    end
  endtask

  task automatic case_dr5();
    int t;
    int t2;
    reset_env();
    fill(3);
    group(W, 2, 1'b0);
    fill(5);
    t = int'(cyc);
    plan_resolve(0, 3, 2, 1'b1);
    cycle();
    repeat (2) cycle();
    check(last_kill == t && walked_is('{8}), "branch walk under way");
    t2 = int'(cyc);
    pl_commit = 2;
    plan_flush(1'b1, 0, 2);
    cycle();
    check(last_kill == t2, "exception takes over the walk");
    expect_ready(t2 + 4 + share_rows(0, 6), "exception during a walk");
    check(last_copy == t2 + 3, $sformatf("copy at %0d, expected %0d", last_copy, t2 + 3));
    check(walked_is('{8, 7}), walked_text());
    check(log_tail == 1 && log_commit_row == 1 && log_used == 0, "log cut at the commit position");
    check(map_dut == arch_map, "map copied from the architectural map");
  endtask

  task automatic case_correct_resolve();
    int t;
    int a;
    reset_env();
    fill(1);
    group(W, 0, 1'b1);
    group(W, 4, 1'b0);
    fill(2);
    a = snap_at(1, 0);
    plan_resolve(0, 1, 0, 1'b0);
    check(!is_free(a), "snapshot taken");
    cycle();
    check(is_free(a), "correct resolve frees its snapshot in the next cycle");

    // During a recovery the free waits for its end.
    reset_env();
    fill(1);
    group(W, 0, 1'b1);
    group(W, 4, 1'b0);
    fill(2);
    a = snap_at(1, 0);
    t = int'(cyc);
    plan_resolve(0, 2, 4, 1'b1);
    cycle();
    cycle();
    plan_resolve(1, 1, 0, 1'b0);
    cycle();
    check(!is_free(a), "free held during the walk");
    cycle();
    check(!is_free(a), "free held during the walk");
    cycle();
    check(int'(cyc) == t + 5 && is_free(a), "free when the recovery ends");
    check(walked_is('{4, 3, 2}), walked_text());
  endtask

  // A snapshot resolved during a recovery whose branch then commits lies
  // behind the commit row, so its row must not be aged from the new commit
  // row by a later recovery.
  task automatic case_committed_branch();
    int t;
    int t2;
    int b;
    reset_env();
    group(W, 0, 1'b1);
    fill(1);
    group(W, 1, 1'b0);
    fill(2);
    group(W, 3, 1'b0);
    fill(2);
    b = snap_at(0, 0);
    t = int'(cyc);
    plan_resolve(0, 5, 3, 1'b1);
    cycle();
    plan_resolve(1, 0, 0, 1'b0);
    cycle();
    pl_commit = W;
    cycle();
    check(log_commit_row == 1 && !is_free(b), "branch committed, its free held");
    t2 = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    check(last_kill == t2 && t2 == t + 3, "retarget after the commit");
    expect_ready(t2 + 2 + 4, "retarget past a committed branch");
    check(last_restore < t && walked_is('{7, 6, 5, 4, 3, 2}), walked_text());
    check(is_free(b), "snapshot of the committed branch freed at the end");

    // A new recovery in the first cycle after one that ends.
    reset_env();
    group(W, 0, 1'b1);
    group(W, W - 1, 1'b0);
    group(W, 1, 1'b0);
    fill(1);
    b = snap_at(0, 0);
    t = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    plan_resolve(1, 0, 0, 1'b0);
    cycle();
    pl_commit = W;
    cycle();
    while (m_state != MIdle) cycle();
    check(int'(cyc) == t + 4 && log_commit_row == 1, "recovery over, row 0 committed");
    check(is_free(b), "free done when the recovery ends");
    t2 = int'(cyc);
    plan_resolve(0, 1, W - 1, 1'b1);
    cycle();
    expect_ready(t2 + 2 + 1, "recovery in the first idle cycle");
    check(last_restore < t && walked_is('{3, 2, 2}), walked_text());
  endtask

  task automatic case_reset_mid_walk();
    int t;
    reset_env();
    fill(10);
    group(W, 2, 1'b1);
    plan_flush(1'b0, 0, 0);
    cycle();
    repeat (4) cycle();
    check(busy, "walk in progress");
    reset_env();
    check(!busy && snap_free == '1, "reset ends the walk");
    group(2, 0, 1'b1);
    t = int'(cyc);
    plan_resolve(0, 0, 0, 1'b1);
    cycle();
    expect_ready(t + 2, "mispredict right after reset");
    check(last_restore == t + 1 && last_restore_id == 0, "restore after reset");
  endtask

  // SHARE CASES
  // A mismatch flush recovers like a mispredict to the µop before the load, and is signalled
  // only when it is the recovery accepted in its cycle.
  task automatic case_mismatch();
    int t;
    int s;
    int raised;
    reset_env();
    fill(2);
    group(W, 1, 1'b1);
    fill(2);
    s = snap_at(2, 1);
    t = int'(cyc);
    plan_flush(1'b0, 2, 4);
    cycle();
    raised = Cfg.MemByp ? t : -1;
    check(last_kill == t && last_mismatch == raised, "mismatch flush accepted and signalled");
    expect_ready(t + 2 + 3, "mismatch at slot 4 walks from the tail to its row");
    check(last_restore < t && walked_is('{4, 3, 2}), walked_text());
    check(log_tail == 3 && int'(row_len[2]) == 4, "the load's row keeps the four older slots");
    check(!is_free(s), "the snapshot of the older branch stays");

    // The same load at slot 0 of its row leaves the row empty.
    reset_env();
    fill(3);
    t = int'(cyc);
    plan_flush(1'b0, 1, 0);
    cycle();
    check(last_mismatch == (Cfg.MemByp ? t : -1), "mismatch at slot 0 signalled");
    expect_ready(t + 2 + 2, "mismatch at slot 0");
    check(walked_is('{2, 1}) && log_tail == 1 && log_used == 1, "row 1 squashed whole");

    // An older mispredict in the same cycle wins, so the flush is not signalled.
    reset_env();
    fill(1);
    group(W, 2, 1'b0);
    fill(2);
    t = int'(cyc);
    plan_flush(1'b0, 2, 3);
    plan_resolve(1, 1, 2, 1'b1);
    cycle();
    check(last_kill == t && last_mismatch == -1, "older mispredict beats the mismatch flush");
    expect_ready(t + 2 + 3, "older mispredict");

    // A mismatch younger than the recovery in progress is ignored, an older one retargets it.
    reset_env();
    fill(2);
    group(W, 1, 1'b0);
    fill(3);
    t = int'(cyc);
    plan_resolve(0, 2, 1, 1'b1);
    cycle();
    plan_flush(1'b0, 4, 2);
    cycle();
    check(last_kill == t && last_mismatch == -1, "younger mismatch ignored during the recovery");
    t = int'(cyc);
    plan_flush(1'b0, 1, 3);
    cycle();
    check(last_kill == t && last_mismatch == (Cfg.MemByp ? t : -1),
          "older mismatch retargets the walk and is signalled");
    expect_ready(t + 2 + 4, "retarget by a mismatch");
    check(walked_is('{5, 4, 3, 2, 1}), walked_text());
    check(log_tail == 2 && int'(row_len[1]) == 3, "row 1 cut before the load");

    // An exception is no mismatch.
    reset_env();
    fill(2);
    t = int'(cyc);
    plan_flush(1'b1, 0, 0);
    cycle();
    check(last_kill == t && last_mismatch == -1, "exception not signalled as a mismatch");
    expect_ready(t + 2 + share_rows(0, 1), "exception");
  endtask

  task automatic case_share_branch_walk();
    int t;
    reset_env();
    fill(1);
    share_group(W, '0, 1);
    share_group(W, W'(6'b100101));
    share_group(W, '0);
    share_group(4, W'(4'b0110));
    t = int'(cyc);
    plan_resolve(0, 1, 1, 1'b1);
    cycle();
    expect_ready(t + 2 + 4, "branch walk over shares");
    check(walked_is('{4, 3, 2, 1}), walked_text());
    check(list_is(unshared, '{4 * W + 1, 4 * W + 2, 2 * W + 0, 2 * W + 2, 2 * W + 5}),
          unshared_text());
    check(share_walked.size() == 0, "no share walk after a branch");
  endtask

  task automatic case_share_exception();
    int t;
    reset_env();
    share_group(W, W'(6'b010011));
    share_group(W, '0);
    share_group(W, W'(6'b001000));
    share_group(W, '0);
    share_group(3, W'(3'b100));
    repeat (2) cycle();
    t = int'(cyc);
    pl_commit = 2;
    plan_flush(1'b1, 0, 2);
    cycle();
    expect_ready(t + 4 + 3, "exception with three rows of shares");
    check(last_copy == t + 3 && walked.size() == 0, "copy after the commit drains, no branch walk");
    check(list_is(share_walked, '{4, 2, 0}), list_text("share walk of", share_walked));
    check(list_is(unshared, '{4 * W + 2, 2 * W + 3, 0 * W + 4}), unshared_text());

    // Every share of the commit row is committed: the row still takes a cycle.
    reset_env();
    share_group(W, W'(6'b000011));
    share_group(W, '0);
    share_group(W, W'(6'b100000));
    repeat (2) cycle();
    t = int'(cyc);
    pl_commit = 2;
    plan_flush(1'b1, 0, 2);
    cycle();
    expect_ready(t + 4 + 2, "exception with the commit row's shares committed");
    check(list_is(share_walked, '{2, 0}), list_text("share walk of", share_walked));
    check(list_is(unshared, '{2 * W + 5}), unshared_text());

    // No row with a share: the timing of a build without sharing.
    reset_env();
    share_group(W, '0);
    share_group(W, '0);
    repeat (2) cycle();
    t = int'(cyc);
    plan_flush(1'b1, 0, 0);
    cycle();
    expect_ready(t + 2, "exception without shares");
    check(last_copy == t + 1 && share_walked.size() == 0 && unshared.size() == 0, "copy alone");
  endtask

  // The exception takes over a branch walk that has undone rows 8 and 7.
  task automatic case_share_takeover();
    int t2;
    reset_env();
    share_group(W, W'(6'b001010));
    share_group(W, '0);
    share_group(W, '0);
    share_group(W, W'(6'b010000), 2);
    share_group(W, '0);
    share_group(W, W'(6'b000001));
    share_group(W, '0);
    share_group(W, W'(6'b100000));
    share_group(W, W'(6'b000100));
    plan_resolve(0, 3, 2, 1'b1);
    cycle();
    repeat (2) cycle();
    check(walked_is('{8}) && list_is(unshared, '{8 * W + 2}), unshared_text());
    t2 = int'(cyc);
    pl_commit = 2;
    plan_flush(1'b1, 0, 2);
    cycle();
    check(last_kill == t2, "exception takes over the walk");
    expect_ready(t2 + 4 + 3, "exception during a walk over shares");
    check(walked_is('{8, 7}), walked_text());
    check(list_is(share_walked, '{5, 3, 0}), list_text("share walk of", share_walked));
    check(list_is(unshared, '{8 * W + 2, 7 * W + 5, 5 * W + 0, 3 * W + 4, 0 * W + 3}),
          unshared_text());
  endtask

  // Every row in flight, so the tail is the commit row.
  task automatic case_share_full_log();
    int t;
    int first;
    int rows  [$];
    reset_env();
    fill(R / 2 - 3);
    repeat (R / 2 - 3) begin
      pl_commit = W;
      cycle();
    end
    first = log_commit_row;
    for (int n = 0; n < R; n++) share_group(W, (n % 3 == 0) ? W'(1 << (n % W)) : '0);
    check(log_used == R && log_tail == first, "every row in flight");
    for (int n = R - 1; n >= 0; n--) if (n % 3 == 0) rows.push_back((first + n) % R);
    repeat (2) cycle();
    t = int'(cyc);
    plan_flush(1'b1, first, 0);
    cycle();
    expect_ready(t + 2 + rows.size(), "exception with every row in flight");
    check(list_is(share_walked, rows), list_text("share walk of", share_walked));
    check(unshared.size() == rows.size(), unshared_text());
  endtask

  // RANDOM TRAFFIC
  int p_alloc;
  int p_commit;
  int p_resolve;
  int p_mispredict;
  int p_flush;
  int p_branch;
  int p_move;
  int reset_hold;

  function automatic bit dispatched(uop_t u);
    return !u.killed && cyc >= u.renamed + 2;
  endfunction

  function automatic int committable();
    int count;
    count = 0;
    if (rob_active && rob_exc) return 0;
    while (count < prog.size() && count < W && prog[count].row == prog[0].row) begin
      if (squashed(
              prog[count]
          ) || !dispatched(
              prog[count]
          ) || (prog[count].branch && !prog[count].resolved)) begin
        break;
      end
      count++;
    end
    return count;
  endfunction

  function automatic void new_phase();
    int unsigned alloc_set[3] = '{90000, 60000, 30000};
    int unsigned commit_set[3] = '{10000, 40000, 80000};
    int unsigned resolve_set[3] = '{5000, 20000, 40000};
    int unsigned mispredict_set[3] = '{10000, 30000, 70000};
    int unsigned flush_set[3] = '{0, 500, 3000};
    int unsigned branch_set[2] = '{10000, 30000};
    int unsigned move_set[3] = '{0, 10000, 40000};
    p_alloc      = alloc_set[rnd(3)];
    p_commit     = commit_set[rnd(3)];
    p_resolve    = resolve_set[rnd(3)];
    p_mispredict = mispredict_set[rnd(3)];
    p_flush      = flush_set[rnd(3)];
    p_branch     = branch_set[rnd(2)];
    p_move       = move_set[rnd(3)];
  endfunction

  function automatic void gen_random();
    int count;
    int first;
    if (cyc % 500 == 0) new_phase();
    if (reset_hold > 0) begin
      pl_reset = 1'b1;
      reset_hold--;
      return;
    end
    if (chance(50)) begin
      pl_reset   = 1'b1;
      reset_hold = int'(rnd(3));
      st_resets++;
      return;
    end
    if (!m_ready) begin
      pl_garbage = chance(50000);
      return;
    end

    if (m_state == MIdle && log_used < R && chance(p_alloc)) begin
      pl_alloc = 1'b1;
      pl_len   = 1 + int'(rnd(W));
      for (int i = 0; i < pl_len; i++) begin
        pl_slot[i]          = plan_slot(p_move);
        pl_slot[i].branch   = chance(p_branch);
        pl_slot[i].low_conf = chance(60000);
      end
    end

    count = 0;
    if (chance(p_commit)) begin
      int most;
      most = committable();
      if (most > 0) count = 1 + int'(rnd(most));
    end
    pl_commit = count;

    first = -1;
    for (int l = 0; l < 2; l++) begin
      if (chance(p_resolve)) begin
        int k;
        k = count + int'(rnd(prog.size() - count + 1));
        for (int n = 0; n < prog.size() - count; n++) begin
          int j;
          j = count + (k - count + n) % (prog.size() - count);
          if (prog[j].branch && !prog[j].resolved && dispatched(
                  prog[j]
              ) && j != first && (!squashed(
                  prog[j]
              ) || rob_active)) begin
            pl_res[l]            = 1'b1;
            pl_res_row[l]        = prog[j].row;
            pl_res_slot[l]       = prog[j].slot;
            pl_res_mis[l]        = chance(p_mispredict);
            pl_res_snap_valid[l] = prog[j].snap >= 0;
            pl_res_snap[l]       = prog[j].snap;
            pl_res_seq[l]        = prog[j].seq;
            first                = j;
            break;
          end
        end
      end
    end

    if (chance(p_flush) && count < prog.size()) begin
      if (chance(50000)) begin
        if (!squashed(prog[count]) && dispatched(prog[count])) begin
          pl_flush      = 1'b1;
          pl_flush_exc  = 1'b1;
          pl_flush_row  = prog[count].row;
          pl_flush_slot = prog[count].slot;
          pl_flush_seq  = prog[count].seq;
        end
      end else begin
        int j;
        j = count + int'(rnd(prog.size() - count));
        if (!squashed(prog[j]) && dispatched(prog[j])) begin
          pl_flush      = 1'b1;
          pl_flush_exc  = 1'b0;
          pl_flush_row  = prog[j].row;
          pl_flush_slot = prog[j].slot;
          pl_flush_seq  = prog[j].seq;
        end
      end
    end
  endfunction

  // Resolve every branch correctly and commit everything.
  task automatic drain();
    int guard;
    guard = 0;
    while ((prog.size() > 0 || m_state != MIdle || c1_busy || c2_busy) && guard < 20 * R * W) begin
      int lane;
      lane = 0;
      if (m_state == MIdle) begin
        foreach (prog[k]) begin
          if (lane < 2 && prog[k].branch && !prog[k].resolved && dispatched(prog[k])) begin
            pl_res[lane]            = 1'b1;
            pl_res_row[lane]        = prog[k].row;
            pl_res_slot[lane]       = prog[k].slot;
            pl_res_mis[lane]        = 1'b0;
            pl_res_snap_valid[lane] = prog[k].snap >= 0;
            pl_res_snap[lane]       = prog[k].snap;
            pl_res_seq[lane]        = prog[k].seq;
            lane++;
          end
        end
      end
      pl_commit = committable();
      cycle();
      guard++;
    end
    check(prog.size() == 0 && m_state == MIdle, "drain finished");
    cycle();
    check(snap_free == '1 && log_used == 0, "after a drain every snapshot and row is free");
  endtask

  task automatic run_random();
    reset_env();
    reset_hold = 0;
    new_phase();
    for (int n = 0; n < RandomCycles; n++) begin
      gen_random();
      cycle();
    end
    drain();
    $display(
        "build %0d random: %0d cycles, %0d recoveries (%0d retargets, %0d exceptions), %0d restores,",
        Build, RandomCycles, st_accepts, st_retargets, st_exceptions, st_restores);
    $display(
        "  %0d walk cycles (%0d with a commit), %0d requests ignored, %0d cycles with every row",
        st_walks, st_commit_in_walk, st_ignored, st_full_log);
    $display("  in flight, %0d branches without a free snapshot, %0d resets", st_snaps_full,
             st_resets);
    $display("  %0d unshares, %0d share walks over %0d rows (%0d rows skipped, %0d from a partly",
             st_unshares, st_share_walks, st_share_rows, st_share_skipped, st_share_partial);
    $display("  committed row), %0d exceptions during a branch walk", st_share_takeovers);
    $display("  %0d mismatch flushes signalled, %0d taken and not accepted", st_mismatches,
             st_mismatch_lost);
    if (Cfg.MemByp) begin
      check(st_mismatches > 0, "random traffic signalled mismatch flushes");
    end else begin
      check(st_mismatches == 0, "no mismatch signal without bypass");
    end
    check(
        st_retargets > 0 && st_exceptions > 0 && st_restores > 0 && st_walks > 0 && st_ignored > 0,
        "random traffic reached retargets, exceptions, restores, walks and ignored requests");
    check(st_full_log > 0 && st_commit_in_walk > 0 && st_resets > 1,
          "random traffic filled the log, committed in a walk and reset");
    // With no more rows than snapshots, every branch in flight finds one free
    if (Cfg.RobRows > Cfg.Snapshots) begin
      check(st_snaps_full > 0, "random traffic found every snapshot taken");
    end
    check(st_share_takeovers > 0, "random traffic raised exceptions during branch walks");
    if (Sharing) begin
      check(st_unshares > 0 && st_share_walks > 0 && st_share_skipped > 0 && st_share_partial > 0,
            "random traffic unshared, walked shares, skipped rows and met a partly committed row");
    end else begin
      check(st_unshares == 0 && st_share_walks == 0, "no unshare without sharing");
    end
  endtask

  initial begin
    int unsigned seed;
    done_o   = 1'b0;
    errors_o = 0;
    errors   = 0;
    cyc      = 0;
    next_seq = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    trace = $test$plusargs("trace");
    rng   = (longint'(seed) << 8) ^ longint'(Build) ^ 64'h9e37_79b9_7f4a_7c15;
    $display("build %0d seed %0d", Build, seed);
    clear_plan();
    reset_models();
    st_accepts         = 0;
    st_retargets       = 0;
    st_exceptions      = 0;
    st_mismatches      = 0;
    st_mismatch_lost   = 0;
    st_restores        = 0;
    st_walks           = 0;
    st_full_log        = 0;
    st_snaps_full      = 0;
    st_ignored         = 0;
    st_resets          = 0;
    st_commit_in_walk  = 0;
    st_share_walks     = 0;
    st_share_rows      = 0;
    st_share_skipped   = 0;
    st_share_takeovers = 0;
    st_share_partial   = 0;
    st_unshares        = 0;
    @(posedge clk);
    #1;

    if (Directed) begin
      case_first_cycle();
      case_checkpointed();
      case_walk();
      case_last_slot();
      case_all_snapshots();
      case_three_requests();
      case_squashed_resolve();
      case_retarget();
      case_full_log();
      case_point_repeat();
      case_dr1();
      case_dr5();
      case_correct_resolve();
      case_committed_branch();
      case_reset_mid_walk();
      case_mismatch();
      if (Sharing) begin
        case_share_branch_walk();
        case_share_exception();
        case_share_takeover();
        case_share_full_log();
      end
      $display("build %0d directed cases done at cycle %0d, %0d errors", Build, cyc, errors);
      st_accepts         = 0;
      st_retargets       = 0;
      st_exceptions      = 0;
      st_mismatches      = 0;
      st_mismatch_lost   = 0;
      st_restores        = 0;
      st_walks           = 0;
      st_resets          = 0;
      st_share_walks     = 0;
      st_share_rows      = 0;
      st_share_skipped   = 0;
      st_share_takeovers = 0;
      st_share_partial   = 0;
      st_unshares        = 0;
    end
    run_random();

    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
