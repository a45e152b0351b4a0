// Resolve and flush intake, snapshot ownership, restore and row walk.
module rmr_recovery
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         resolve_req_t = logic,
    parameter  type         flush_req_t   = logic,
    parameter  type         log_entry_t   = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned ArchBits      = rmr_arch_bits(Cfg),
    localparam int unsigned RowBits       = rmr_row_bits(Cfg),
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg),
    localparam int unsigned SnapBits      = rmr_snap_bits(Cfg),
    localparam int unsigned RowCountBits  = rmr_row_count_bits(Cfg),
    localparam int unsigned K             = rmr_share_ports(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [1:0] resolve_valid_i,
    output logic         [1:0] resolve_ready_o,
    input  resolve_req_t [1:0] resolve_req_i,
    input  logic               flush_valid_i,
    output logic               flush_ready_o,
    input  flush_req_t         flush_req_i,
    output logic               mismatch_o,

    input logic [     RowBits-1:0] tail_row_i,
    input logic [RowCountBits-1:0] rows_used_i,
    input logic [     RowBits-1:0] commit_row_i,
    input logic [   CountBits-1:0] commit_slot_i,
    input logic                    commit_i,        // a commit is accepted in this cycle
    input logic [   CountBits-1:0] commit_count_i,
    input logic                    commit_busy_i,

    output logic [Cfg.Snapshots-1:0] snap_free_o,
    input  logic                     snap_capture_i,
    input  logic [     SnapBits-1:0] snap_id_i,
    input  logic [      RowBits-1:0] snap_row_i,
    input  logic [     SlotBits-1:0] snap_slot_i,

    output logic [RowBits-1:0] walk_row_o,
    output logic [RowBits-1:0] walk_row_next_o,  // read a cycle ahead by the log
    input log_entry_t [W-1:0] walk_entry_i,
    input log_entry_t [W-1:0] walk_entry_next_i,  // the row the log reads for the next cycle
    input logic [Cfg.RobRows-1:0][CountBits-1:0] row_len_i,
    input logic [Cfg.RobRows-1:0] row_share_i,

    output logic                                kill_o,
    output logic                                busy_o,
    output logic                                busy_next_o,
    output logic                                restore_o,
    output logic [ SnapBits-1:0]                restore_id_o,
    output logic [        W-1:0]                undo_valid_o,
    output logic [        W-1:0]                undo_fp_o,
    output logic [        W-1:0][ ArchBits-1:0] undo_arch_o,
    output logic [        W-1:0][ PregBits-1:0] undo_preg_o,
    output logic [CountBits-1:0]                int_return_o,
    output logic [CountBits-1:0]                fp_return_o,
    output logic [        K-1:0]                unshare_valid_o,
    output logic [        K-1:0]                unshare_fp_o,
    output logic [        K-1:0][ PregBits-1:0] unshare_preg_o,
    output logic [        K-1:0][CountBits-1:0] unshare_count_o,
    output logic                                copy_o,
    output logic                                cut_o,
    output logic [  RowBits-1:0]                cut_row_o,
    output logic [CountBits-1:0]                cut_len_o,
    output logic                                walk_cycle_o
);

  localparam int unsigned Snaps = Cfg.Snapshots;
  localparam int unsigned Rows = Cfg.RobRows;
  localparam bit Sharing = rmr_sharing(Cfg);

  typedef enum logic [1:0] {
    RecIdle      = 2'd0,
    RecRestore   = 2'd1,
    RecWalk      = 2'd2,
    RecException = 2'd3
  } rec_state_e;

  // Row r keeps its first keep slots.
  typedef struct packed {
    logic [RowBits-1:0]   row;
    logic [CountBits-1:0] keep;
  } point_t;

  // ROW ORDER
  function automatic logic [RowBits-1:0] row_prev(input logic [RowBits-1:0] row);
    return (row == '0) ? RowBits'(Cfg.RobRows - 1) : row - RowBits'(1);
  endfunction

  // Age is the distance from base, taken mod RobRows. Comparing the wrap of
  // each row against base avoids the subtract and the mod on the intake path.
  function automatic logic row_before(input logic [RowBits-1:0] a, input logic [RowBits-1:0] b,
                                      input logic [RowBits-1:0] base);
    logic a_wrap;
    logic b_wrap;
    a_wrap = a < base;
    b_wrap = b < base;
    return (a_wrap == b_wrap) ? (a < b) : b_wrap;
  endfunction

  function automatic logic point_before(input point_t a, input point_t b,
                                        input logic [RowBits-1:0] base);
    return row_before(a.row, b.row, base) | ((a.row == b.row) & (a.keep < b.keep));
  endfunction

  // Rows past the last one read as empty.
  function automatic logic [CountBits-1:0] row_len(
      input logic [Cfg.RobRows-1:0][CountBits-1:0] lens, input logic [RowBits-1:0] row);
    logic [CountBits-1:0] len;
    len = '0;
    for (int r = 0; r < Cfg.RobRows; r++) begin
      if (row == RowBits'(r)) len = lens[r];
    end
    return len;
  endfunction

  // STATE
  rec_state_e                             state_q;
  rec_state_e                             state_d;
  point_t                                 point_q;
  logic       [RowBits-1:0]               base_q;
  logic       [RowBits-1:0]               walk_row_q;
  logic       [RowBits-1:0]               walk_row_d;
  logic                                   ready_q;

  logic       [  Snaps-1:0]               snap_valid_q;
  logic       [  Snaps-1:0]               snap_valid_d;
  logic       [  Snaps-1:0]               snap_resolved_q;
  logic       [  Snaps-1:0]               snap_resolved_d;
  logic       [  Snaps-1:0]               snap_capture;
  logic       [  Snaps-1:0][ RowBits-1:0] snap_row_q;
  logic       [  Snaps-1:0][SlotBits-1:0] snap_slot_q;
  logic       [  Snaps-1:0][   Snaps-1:0] snap_older_q;  // [i][j]: j was taken before i

  assign busy_o          = state_q != RecIdle;
  assign busy_next_o     = state_d != RecIdle;
  assign resolve_ready_o = {2{ready_q}};
  assign flush_ready_o   = ready_q;
  assign snap_free_o     = ~snap_valid_q;

  // INTAKE
  logic   [RowBits-1:0] base;
  logic                 flush_take;
  point_t               flush_point;
  logic   [        1:0] lane_take;
  point_t [        1:0] lane_point;
  logic                 lane0_before_flush;
  logic                 lane1_before_flush;
  logic                 lane1_before_lane0;
  logic                 pick_flush;
  logic                 pick_lane0;
  logic                 pick_lane1;
  logic                 accept;
  point_t               accept_point;
  logic                 accept_exception;

  always_comb begin
    base        = busy_o ? base_q : commit_row_i;
    flush_take  = flush_valid_i & ready_q;
    flush_point = '{row: flush_req_i.row, keep: CountBits'(flush_req_i.slot)};
    for (int l = 0; l < 2; l++) begin
      lane_take[l] = resolve_valid_i[l] & ready_q & resolve_req_i[l].mispredict;
      lane_point[l] = '{
          row: resolve_req_i[l].row,
          keep: CountBits'(resolve_req_i[l].slot) + CountBits'(1)
      };
    end

    // Ties go to the flush, then lane 0.
    lane0_before_flush = point_before(lane_point[0], flush_point, base);
    lane1_before_flush = point_before(lane_point[1], flush_point, base);
    lane1_before_lane0 = point_before(lane_point[1], lane_point[0], base);
    pick_flush = flush_take & ~(lane_take[0] & lane0_before_flush)
                 & ~(lane_take[1] & lane1_before_flush);
    pick_lane0 = lane_take[0] & ~(flush_take & ~lane0_before_flush)
                 & ~(lane_take[1] & lane1_before_lane0);
    pick_lane1 = lane_take[1] & ~(flush_take & ~lane1_before_flush)
                 & ~(lane_take[0] & ~lane1_before_lane0);

    accept_point = '0;
    if (pick_flush) accept_point = flush_point;
    if (pick_lane0) accept_point = lane_point[0];
    if (pick_lane1) accept_point = lane_point[1];
    accept_exception = pick_flush & (flush_req_i.kind == RmrFlushException);

    // The oldest request is older than the point in progress exactly when
    // any request is, so each is compared on its own.
    if (busy_o) begin
      accept = (flush_take & point_before(flush_point, point_q, base)) |
          (lane_take[0] & point_before(lane_point[0], point_q, base)) |
          (lane_take[1] & point_before(lane_point[1], point_q, base));
    end else begin
      accept = flush_take | (|lane_take);
    end
  end

  assign kill_o = accept;

  // A mismatch flush counts only when it wins the cycle and is accepted.
  assign mismatch_o = Cfg.MemByp & accept & pick_flush & (flush_req_i.kind == RmrFlushMismatch);

  // RESOLVED SNAPSHOTS
  // A resolve of a squashed branch needs no test of its own. Its snapshot is
  // freed by the restore cycle or the exception copy that follows, whatever
  // its resolved bit holds.
  logic [Snaps-1:0] resolve_hit;

  always_comb begin
    resolve_hit = '0;
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < Snaps; i++) begin
        if (resolve_valid_i[l] && ready_q && resolve_req_i[l].snap_valid
            && resolve_req_i[l].snap_id == SnapBits'(i) && snap_valid_q[i]
            && snap_row_q[i] == resolve_req_i[l].row && snap_slot_q[i] == resolve_req_i[l].slot) begin
          resolve_hit[i] = 1'b1;
        end
      end
    end
  end

  // RESTORE CHOICE
  logic [    Snaps-1:0] snap_squashed;
  logic [    Snaps-1:0] snap_candidate;
  logic [    Snaps-1:0] snap_exact;
  logic [    Snaps-1:0] snap_nearest;
  logic                 restore_found;
  logic [ SnapBits-1:0] restore_id;
  logic [  RowBits-1:0] restore_row;
  logic [CountBits-1:0] restore_len;
  logic [CountBits-1:0] point_len;
  logic                 restore_walk;
  logic [  RowBits-1:0] tail_last;

  always_comb begin
    for (int i = 0; i < Snaps; i++) begin
      point_t branch_pos;
      point_t branch_point;
      branch_pos        = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i])};
      branch_point      = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i]) + CountBits'(1)};
      snap_squashed[i]  = snap_valid_q[i] & ~point_before(branch_pos, point_q, base_q);
      snap_candidate[i] = snap_valid_q[i] & ~point_before(branch_point, point_q, base_q);
      snap_exact[i]     = snap_valid_q[i] & (branch_point == point_q);
    end

    // The nearest candidate is the one with no older candidate.
    for (int i = 0; i < Snaps; i++) begin
      snap_nearest[i] = snap_candidate[i] & ~|(snap_candidate & snap_older_q[i]);
    end

    restore_found = |snap_candidate;
    restore_id    = '0;
    restore_row   = '0;
    restore_len   = '0;
    for (int i = 0; i < Snaps; i++) begin
      restore_id |= {SnapBits{snap_nearest[i]}} & SnapBits'(i);
      restore_row |= {RowBits{snap_nearest[i]}} & snap_row_q[i];
      restore_len |= {CountBits{snap_nearest[i]}} & (CountBits'(snap_slot_q[i]) + CountBits'(1));
    end

    // A snapshot exactly at the point leaves nothing to walk. Without one,
    // only the point's own row may be clean.
    point_len = row_len(row_len_i, point_q.row);
    tail_last = row_prev(tail_row_i);
    if (restore_found) begin
      restore_walk = ~|snap_exact;
    end else begin
      restore_walk = ~((tail_last == point_q.row) & (point_len <= point_q.keep));
    end
  end

  // WALK
  logic                 walk_at_point;
  logic                 walk_done;
  logic [CountBits-1:0] walk_low;
  logic [CountBits-1:0] walk_len;
  logic [CountBits-1:0] walk_len_q;  // the length of the walk row, read a cycle ahead
  logic [  RowBits-1:0] walk_row_prev;

  always_comb begin
    walk_at_point = walk_row_q == point_q.row;
    walk_low      = walk_at_point ? point_q.keep : '0;
    walk_len      = walk_len_q;
    walk_row_prev = row_prev(walk_row_q);
    walk_done     = walk_at_point | ((walk_row_prev == point_q.row) & (point_len <= point_q.keep));
  end

  assign walk_row_o      = walk_row_q;
  assign walk_row_next_o = walk_row_d;

  // The walk row's length is read a cycle ahead, like its log entries. Only a cut in the same
  // cycle can change it, which is the restore's cut of the row the walk then starts from.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_len_q <= '0;
    end else if (cut_o && cut_row_o == walk_row_d) begin
      walk_len_q <= cut_len_o;
    end else begin
      walk_len_q <= row_len(row_len_i, walk_row_d);
    end
  end
  assign walk_cycle_o = state_q == RecWalk;

  always_comb begin
    undo_valid_o = '0;
    undo_fp_o    = '0;
    undo_arch_o  = '0;
    undo_preg_o  = '0;
    int_return_o = '0;
    fp_return_o  = '0;
    for (int i = 0; i < W; i++) begin
      if (walk_cycle_o && CountBits'(i) >= walk_low && CountBits'(i) < walk_len
          && walk_entry_i[i].rd_valid) begin
        undo_valid_o[i] = 1'b1;
        undo_fp_o[i]    = walk_entry_i[i].rd_fp;
        undo_arch_o[i]  = walk_entry_i[i].rd;
        undo_preg_o[i]  = walk_entry_i[i].old_preg;
        if (walk_entry_i[i].alloc) begin
          if (walk_entry_i[i].rd_fp) fp_return_o += CountBits'(1);
          else int_return_o += CountBits'(1);
        end
      end
    end
  end

  // OUTPUTS OF THE STATES
  logic exception_copy;
  logic share_walk;  // the exception share walk holds the state after the copy
  logic share_more;  // a row of the share walk is left for the next cycle
  logic [RowBits-1:0] share_row_next;

  assign exception_copy = (state_q == RecException) & ~commit_busy_i & ~share_walk;
  assign restore_o      = (state_q == RecRestore) & restore_found;
  assign restore_id_o   = restore_id;
  assign copy_o         = exception_copy;

  always_comb begin
    cut_o     = 1'b0;
    cut_row_o = '0;
    cut_len_o = '0;
    unique case (state_q)
      RecRestore: begin
        cut_o     = restore_found;
        cut_row_o = restore_row;
        cut_len_o = restore_len;
      end
      RecWalk: begin
        cut_o     = 1'b1;
        cut_row_o = walk_row_q;
        cut_len_o = walk_low;
      end
      RecException: begin
        cut_o     = exception_copy;
        cut_row_o = point_q.row;
        cut_len_o = point_q.keep;
      end
      default: ;
    endcase
  end

  // NEXT STATE
  always_comb begin
    state_d    = state_q;
    walk_row_d = walk_row_q;
    unique case (state_q)
      RecRestore: begin
        state_d    = restore_walk ? RecWalk : RecIdle;
        walk_row_d = restore_found ? restore_row : tail_last;
      end
      RecWalk: begin
        state_d    = walk_done ? RecIdle : RecWalk;
        walk_row_d = walk_row_prev;
      end
      RecException: begin
        state_d = commit_busy_i ? RecException : RecIdle;
        if (share_more) begin
          state_d    = RecException;
          walk_row_d = share_row_next;
        end
      end
      default: ;
    endcase
    if (accept) state_d = accept_exception ? RecException : RecRestore;
  end

  // SHARES
  // The branch walk subtracts the shares of the slots it undoes. After an exception copy the
  // share walk visits, youngest first, every row in flight with a share, one a cycle, and
  // subtracts the shares of its slots not yet committed. It starts from the current tail, so
  // rows that a branch walk has already undone are not subtracted again.
  if (Sharing) begin : g_share
    logic                 share_walk_q;
    logic [CountBits-1:0] point_len_q;  // length of the point row before the copy cuts it
    logic [  RowBits-1:0] share_top;  // rows from the point row up to below this one remain
    logic                 share_all;
    logic [     Rows-1:0] share_rows;
    logic [     Rows-1:0] share_wrapped;
    logic [CountBits-1:0] unshare_len;

    always_comb begin
      share_top = share_walk_q ? walk_row_q : tail_row_i;
      share_all = ~share_walk_q & (rows_used_i == RowCountBits'(Rows));
      for (int r = 0; r < Rows; r++) begin
        logic from_point;
        logic below_top;
        from_point = RowBits'(r) >= point_q.row;
        below_top = RowBits'(r) < share_top;
        share_rows[r] = row_share_i[r] & (share_all | ((point_q.row <= share_top)
            ? (from_point & below_top) : (from_point | below_top)));
        share_wrapped[r] = share_rows[r] & ~from_point;
      end

      // Rows below the point row have wrapped, so they are the younger ones.
      share_row_next = '0;
      for (int r = 0; r < Rows; r++) begin
        if ((share_wrapped == '0) ? share_rows[r] : share_wrapped[r]) share_row_next = RowBits'(r);
      end
      share_more = (exception_copy | share_walk_q) & (share_rows != '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_walk_q <= 1'b0;
        point_len_q  <= '0;
      end else begin
        share_walk_q <= share_more;
        if (exception_copy) point_len_q <= point_len;
      end
    end

    assign share_walk  = share_walk_q;
    assign unshare_len = (share_walk_q & walk_at_point) ? point_len_q : walk_len;

    // Grouping of the row
    // The shares of the row that the log reads for the next cycle are
    // compared pairwise by register, and only the compare bits are
    // registered beside the row. The walk cycle numbers the registers in slot
    // order of their first share and counts the slots it undoes.
    logic [W-1:0][        W-1:0] same_q;  // [i][m], for an older share m of one register
    logic [W-1:0][        W-1:0] same_d;
    logic [W-1:0]                shared;
    logic [W-1:0]                first;
    logic [W-1:0][CountBits-1:0] first_number;
    logic [W-1:0][CountBits-1:0] number;
    logic [W-1:0][        K-1:0] slot_port;
    logic                        row_over;  // more than K registers

    always_comb begin
      same_d = '0;
      for (int i = 0; i < W; i++) begin
        for (int m = 0; m < i; m++) begin
          same_d[i][m] = walk_entry_next_i[i].rd_valid & walk_entry_next_i[i].share
                       & walk_entry_next_i[m].rd_valid & walk_entry_next_i[m].share
                       & (walk_entry_next_i[i].rd_fp == walk_entry_next_i[m].rd_fp)
                       & (walk_entry_next_i[i].new_preg == walk_entry_next_i[m].new_preg);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      same_q <= same_d;
    end

    always_comb begin
      // Numbering takes every share of the row, those past its length included, which all come
      // from one group, so that the length, which is formed late, reaches only the counts.
      for (int i = 0; i < W; i++) begin
        shared[i] = walk_entry_i[i].rd_valid & walk_entry_i[i].share;
      end
      for (int i = 0; i < W; i++) begin
        first[i] = shared[i];
        for (int m = 0; m < i; m++) begin
          first[i] &= ~(same_q[i][m] & shared[m]);
        end
      end
      for (int i = 0; i < W; i++) begin
        first_number[i] = '0;
        for (int m = 0; m < i; m++) begin
          first_number[i] += CountBits'(first[m]);
        end
      end
      row_over = 1'b0;
      for (int i = 0; i < W; i++) begin
        number[i] = first_number[i];
        for (int m = 0; m < i; m++) begin
          if (same_q[i][m] & first[m]) number[i] = first_number[m];
        end
        row_over |= shared[i] & (32'(number[i]) >= K);
        for (int p = 0; p < K; p++) begin
          slot_port[i][p] = shared[i] & (number[i] == CountBits'(p));
        end
      end
    end

    // Walk cycle
    always_comb begin
      for (int p = 0; p < K; p++) begin
        unshare_count_o[p] = '0;
        unshare_fp_o[p]    = 1'b0;
        unshare_preg_o[p]  = '0;
        for (int i = 0; i < W; i++) begin
          if (CountBits'(i) >= walk_low && CountBits'(i) < unshare_len) begin
            unshare_count_o[p] += CountBits'(slot_port[i][p]);
          end
          if (first[i] && slot_port[i][p]) begin
            unshare_fp_o[p]   = walk_entry_i[i].rd_fp;
            unshare_preg_o[p] = walk_entry_i[i].new_preg;
          end
        end
        unshare_valid_o[p] = (walk_cycle_o || share_walk_q) && unshare_count_o[p] != '0;
      end
    end

`ifndef SYNTHESIS
    // The compare bits registered beside the row match the row the walk reads.
    logic [W-1:0][W-1:0] same_now;

    always_comb begin
      same_now = '0;
      for (int i = 0; i < W; i++) begin
        for (int m = 0; m < i; m++) begin
          same_now[i][m] = walk_entry_i[i].rd_valid & walk_entry_i[i].share
                         & walk_entry_i[m].rd_valid & walk_entry_i[m].share
                         & (walk_entry_i[i].rd_fp == walk_entry_i[m].rd_fp)
                         & (walk_entry_i[i].new_preg == walk_entry_i[m].new_preg);
        end
      end
    end

    a_walk_row_within_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_cycle_o || share_walk_q |-> !row_over)
    else $error("walked row holds shares of more than %0d registers", K);

    a_walk_row_grouped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_cycle_o || share_walk_q |-> same_q == same_now)
    else $error("compare bits of the walked row do not match the row");
`endif
  end else begin : g_no_share
    logic unused_share;

    assign share_walk      = 1'b0;
    assign share_more      = 1'b0;
    assign share_row_next  = '0;
    assign unshare_valid_o = '0;
    assign unshare_fp_o    = '0;
    assign unshare_preg_o  = '0;
    assign unshare_count_o = '0;
    assign unused_share    = ^{row_share_i, walk_entry_i, walk_entry_next_i};
  end

  // SNAPSHOT OWNERSHIP
  always_comb begin
    for (int i = 0; i < Snaps; i++) begin
      snap_capture[i] = snap_capture_i & (snap_id_i == SnapBits'(i));
    end

    snap_valid_d    = snap_valid_q;
    snap_resolved_d = snap_resolved_q | resolve_hit;
    if (state_q == RecRestore) snap_valid_d &= ~snap_squashed;
    if (exception_copy) snap_valid_d = '0;

    // Resolved snapshots are freed in the last cycle of a recovery, because
    // the recovery may still restore one. Holding them longer is unsafe: a
    // branch that commits meanwhile would be aged from the new commit row.
    if (!busy_next_o) snap_valid_d &= ~snap_resolved_d;
    snap_resolved_d &= snap_valid_d;

    snap_valid_d |= snap_capture;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q    <= '0;
      snap_resolved_q <= '0;
      snap_row_q      <= '0;
      snap_slot_q     <= '0;
      snap_older_q    <= '0;
    end else begin
      snap_valid_q    <= snap_valid_d;
      snap_resolved_q <= snap_resolved_d;
      for (int i = 0; i < Snaps; i++) begin
        if (snap_capture[i]) begin
          snap_row_q[i]   <= snap_row_i;
          snap_slot_q[i]  <= snap_slot_i;
          snap_older_q[i] <= snap_valid_q;
        end else begin
          snap_older_q[i] <= snap_older_q[i] & ~snap_capture;
        end
      end
    end
  end

  // RECOVERY REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      state_q    <= RecIdle;
      point_q    <= '0;
      base_q     <= '0;
      walk_row_q <= '0;
    end else begin
      ready_q    <= 1'b1;
      state_q    <= state_d;
      walk_row_q <= walk_row_d;
      // Ages stay measured from the commit row of the first acceptance
      // until the recovery ends, because commit moves on during a walk.
      if (accept) begin
        point_q <= accept_point;
        base_q  <= base;
      end
    end
  end

  // ASSERTIONS
  a_walk_len_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == RecWalk |-> walk_len_q == row_len(
      row_len_i, walk_row_q
  ))
  else $error("walk length read ahead differs from the row's length");

  logic in_reset;
  logic one_action;
  logic walk_in_flight;
  logic point_in_flight;
  logic cut_fits;

  function automatic int unsigned row_age(input logic [RowBits-1:0] row,
                                          input logic [RowBits-1:0] from);
    return (row >= from) ? int'(row) - int'(from) : int'(row) + Cfg.RobRows - int'(from);
  endfunction

  assign in_reset = ~rst_ni;
  assign one_action = 32'(restore_o) + 32'(walk_cycle_o) + 32'(copy_o) <= 1;
  assign walk_in_flight = row_age(walk_row_q, commit_row_i) < int'(rows_used_i);
  assign point_in_flight = row_age(accept_point.row, commit_row_i) < int'(rows_used_i);
  assign cut_fits = (cut_len_o <= CountBits'(W)) && (cut_len_o <= row_len(row_len_i, cut_row_o));

  a_one_action :
  assert property (@(posedge clk_i) disable iff (in_reset) one_action);

  a_restore_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) restore_o |-> snap_valid_q[restore_id_o]);

  a_walk_in_flight :
  assert property (@(posedge clk_i) disable iff (in_reset) walk_cycle_o |-> walk_in_flight);

  a_walk_from_tail :
  assert property (@(posedge clk_i) disable iff (in_reset) walk_cycle_o |-> walk_row_q == tail_last);

  a_walk_point_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
    walk_cycle_o && walk_at_point |-> walk_len > point_q.keep);

  a_undo_in_walk :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (|undo_valid_o || int_return_o != '0 || fp_return_o != '0) |-> walk_cycle_o);

  a_cut_len :
  assert property (@(posedge clk_i) disable iff (in_reset) cut_o |-> cut_fits);

  // A mismatch flush must name a µop at or past the commit position after this cycle's commit,
  // or the recovery would hand back registers that the commit writes into the architectural map.
  a_mismatch_not_committed :
  assert property (@(posedge clk_i) disable iff (in_reset)
    flush_valid_i && flush_ready_o && flush_req_i.kind == RmrFlushMismatch
        && flush_req_i.row == commit_row_i
        |-> (CountBits + 1)'(flush_req_i.slot) >= {1'b0, commit_slot_i}
        + (commit_i ? {1'b0, commit_count_i} : '0))
  else
    $error(
        "mismatch flush of (%0d, %0d) names a committed µop", flush_req_i.row, flush_req_i.slot
    );

  a_copy_after_commit :
  assert property (@(posedge clk_i) disable iff (in_reset)
    copy_o |-> !commit_busy_i && commit_row_i == point_q.row && commit_slot_i == point_q.keep);

  a_capture_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    snap_capture_i |-> (snap_capture & snap_valid_q) == '0 && snap_capture != '0);

  a_resolved_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) (snap_resolved_q & ~snap_valid_q) == '0);

  a_capture_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) snap_capture_i |-> !busy_o);

  a_point_in_flight :
  assert property (@(posedge clk_i) disable iff (in_reset) accept && !busy_o |-> point_in_flight);

  a_kill_busy :
  assert property (@(posedge clk_i) disable iff (in_reset) kill_o |-> busy_next_o);

  a_busy_follows :
  assert property (@(posedge clk_i) disable iff (in_reset) busy_next_o |=> busy_o);

  a_idle_follows :
  assert property (@(posedge clk_i) disable iff (in_reset) !busy_next_o |=> !busy_o);

  // Snapshot ids past the last snapshot exist only when the count is no
  // power of two.
  if (Snaps < (1 << SnapBits)) begin : g_id_range
    for (genvar l = 0; l < 2; l++) begin : g_lane
      a_resolve_id :
      assert property (@(posedge clk_i) disable iff (in_reset)
        resolve_valid_i[l] && resolve_ready_o[l] && resolve_req_i[l].snap_valid
        |-> int'(resolve_req_i[l].snap_id) < Snaps);
    end
  end

  a_unshare_in_walk :
  assert property (@(posedge clk_i) disable iff (in_reset)
    |unshare_valid_o |-> walk_cycle_o || share_walk);

  // No request can be older than an exception point, which is the commit position.
  a_share_walk_quiet :
  assert property (@(posedge clk_i) disable iff (in_reset)
    share_walk |-> state_q == RecException && !commit_busy_i && !accept && !restore_o && !cut_o);

  a_share_walk_row :
  assert property (@(posedge clk_i) disable iff (in_reset) share_walk |-> row_share_i[walk_row_q]);

endmodule
