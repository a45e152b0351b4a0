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

  function automatic logic [RowBits-1:0] row_next(input logic [RowBits-1:0] row);
    return (row == RowBits'(Cfg.RobRows - 1)) ? '0 : row + RowBits'(1);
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

  // Highest row of a mask. The rows are taken in groups of eight, so that the
  // priority chain stays short and the result is an OR of one-hot terms.
  localparam int unsigned RowGroups = (Cfg.RobRows + 7) / 8;

  typedef struct packed {
    logic               found;
    logic [RowBits-1:0] row;
  } row_pick_t;

  function automatic row_pick_t highest_row(input logic [Cfg.RobRows-1:0] rows);
    logic      [RowGroups*8-1:0]      padded;
    logic      [  RowGroups-1:0]      group_any;
    logic      [  RowGroups-1:0][2:0] group_low;
    row_pick_t                        pick;
    padded = (RowGroups * 8)'(rows);
    for (int g = 0; g < RowGroups; g++) begin
      group_any[g] = |padded[g*8+:8];
      group_low[g] = '0;
      for (int j = 0; j < 8; j++) begin
        if (padded[g*8+j]) group_low[g] = 3'(j);
      end
    end
    pick.found = |group_any;
    pick.row   = '0;
    for (int g = 0; g < RowGroups; g++) begin
      logic higher;
      higher = 1'b0;
      for (int h = g + 1; h < RowGroups; h++) higher |= group_any[h];
      if (group_any[g] && !higher) pick.row |= RowBits'(g * 8 + int'(group_low[g]));
    end
    return pick;
  endfunction

  // Highest row of a mask below the row top. The groups below the group of top are chosen
  // whole, so that top, which comes late, only selects among results of the groups.
  function automatic row_pick_t highest_below(input logic [Cfg.RobRows-1:0] rows,
                                              input logic [RowBits-1:0] top);
    logic        [RowGroups*8-1:0]      padded;
    logic        [  RowGroups-1:0]      group_any;
    logic        [  RowGroups-1:0][2:0] group_low;
    logic        [  RowGroups-1:0]      group_below;
    logic        [            7:0]      own;  // rows of the group of top, below top
    logic        [            2:0]      own_low;
    int unsigned                        top_group;
    int unsigned                        top_low;
    row_pick_t                          pick;
    padded    = (RowGroups * 8)'(rows);
    top_group = int'(top) >> 3;
    top_low   = int'(top) & 7;
    own       = '0;
    for (int g = 0; g < RowGroups; g++) begin
      group_any[g] = |padded[g*8+:8];
      group_low[g] = '0;
      for (int j = 0; j < 8; j++) begin
        if (padded[g*8+j]) group_low[g] = 3'(j);
      end
      group_below[g] = group_any[g] & (g < top_group);
      if (g == top_group) own = padded[g*8+:8];
    end

    own_low = '0;
    for (int j = 0; j < 8; j++) begin
      own[j] &= j < top_low;
      if (own[j]) own_low = 3'(j);
    end

    pick.found = (own != '0) | (group_below != '0);
    pick.row   = RowBits'(top_group * 8 + int'(own_low));
    if (own == '0) begin
      pick.row = '0;
      for (int g = 0; g < RowGroups; g++) begin
        logic higher;
        higher = 1'b0;
        for (int h = g + 1; h < RowGroups; h++) higher |= group_below[h];
        if (group_below[g] && !higher) pick.row |= RowBits'(g * 8 + int'(group_low[g]));
      end
    end
    return pick;
  endfunction

  // Youngest row with a share among the rows from the point row up to below the top, or among
  // every row. Rows below the point row have wrapped, so they are the younger ones. The row
  // has no meaning when none is found.
  function automatic row_pick_t youngest_share(input logic [Cfg.RobRows-1:0] shares,
                                               input logic [RowBits-1:0] point_row,
                                               input logic [RowBits-1:0] top, input logic all);
    logic      [Cfg.RobRows-1:0] from_point;
    row_pick_t                   young;  // with every row in range
    row_pick_t                   old;
    row_pick_t                   below;
    row_pick_t                   pick;
    for (int r = 0; r < Cfg.RobRows; r++) begin
      from_point[r] = RowBits'(r) >= point_row;
    end
    young = highest_row(shares & ~from_point);
    old   = highest_row(shares & from_point);
    below = highest_below(shares, top);

    // With the range wrapped, every row below the top is younger than the point row.
    if (all) begin
      pick = young.found ? young : old;
    end else if (point_row > top) begin
      pick = below.found ? below : old;
    end else begin
      pick.found = below.found & (below.row >= point_row);
      pick.row   = below.row;
    end
    return pick;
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

  // SHARE GROUPING
  // The shares of a row are grouped by register with pairwise compares of the slots' registers
  // and share flags. The registers are numbered in slot order of their first share, and each
  // goes out on the port of its number. Every share of the row counts, those past its length
  // included, which all come from one group.
  typedef struct packed {
    logic [W-1:0][K-1:0]        slot_port;  // [i][p]: the share of slot i goes out on port p
    logic [K-1:0]               port_fp;
    logic [K-1:0][PregBits-1:0] port_preg;
    logic                       over;       // more than K registers
  } row_group_t;

  function automatic row_group_t group_row(input log_entry_t [W-1:0] entry);
    row_group_t                group;
    logic       [W-1:0]        shared;
    logic       [W-1:0][W-1:0] same;  // [i][m], for an older share m of one register
    logic       [W-1:0]        first;
    logic       [  K:0]        rank;
    logic       [W-1:0][K-1:0] lead_port;  // slot i holds the first share of port p

    for (int i = 0; i < W; i++) begin
      shared[i] = entry[i].rd_valid & entry[i].share;
    end
    same = '0;
    for (int i = 0; i < W; i++) begin
      for (int m = 0; m < i; m++) begin
        same[i][m] = shared[i] & shared[m] & (entry[i].rd_fp == entry[m].rd_fp)
                   & (entry[i].new_preg == entry[m].new_preg);
      end
    end
    for (int i = 0; i < W; i++) begin
      first[i] = shared[i] & ~|same[i];
    end

    // Numbering of the first shares, with the count of older ones kept one-hot and its top bit
    // for K or more, which keeps adders off the path
    rank = (K + 1)'(1);
    group.over = 1'b0;
    for (int i = 0; i < W; i++) begin
      lead_port[i] = {K{first[i]}} & rank[K-1:0];
      group.over |= first[i] & rank[K];
      if (first[i]) begin
        rank[K] = rank[K] | rank[K-1];
        for (int p = K - 1; p > 0; p--) rank[p] = rank[p-1];
        rank[0] = 1'b0;
      end
    end

    // Later shares follow the first share of their register
    for (int i = 0; i < W; i++) begin
      for (int p = 0; p < K; p++) begin
        group.slot_port[i][p] = lead_port[i][p];
        for (int m = 0; m < i; m++) begin
          group.slot_port[i][p] |= same[i][m] & lead_port[m][p];
        end
      end
    end

    group.port_fp   = '0;
    group.port_preg = '0;
    for (int p = 0; p < K; p++) begin
      for (int i = 0; i < W; i++) begin
        group.port_fp[p] |= lead_port[i][p] & entry[i].rd_fp;
        group.port_preg[p] |= {PregBits{lead_port[i][p]}} & entry[i].new_preg;
      end
    end
    return group;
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
  // Every snapshot is tested against a point in the cycle the point is accepted, a snapshot
  // taken in that cycle included, so that the restore cycle starts from registers.
  logic [    Snaps-1:0] snap_squashed;
  logic [    Snaps-1:0] snap_candidate;
  logic [    Snaps-1:0] snap_exact;
  logic [    Snaps-1:0] snap_squashed_q;  // the point squashes the branch
  logic [    Snaps-1:0] snap_squashed_d;
  logic [    Snaps-1:0] snap_covers_q;  // the snapshot is at or younger than the point
  logic [    Snaps-1:0] snap_covers_d;
  logic [    Snaps-1:0] snap_nearest;
  logic                 restore_found;
  logic [ SnapBits-1:0] restore_id;
  logic [  RowBits-1:0] restore_row;
  logic [CountBits-1:0] restore_len;
  logic [CountBits-1:0] point_len;
  logic                 restore_walk;
  logic [  RowBits-1:0] tail_last;

  // A snapshot taken in this cycle is tested once, from the capture inputs.
  always_comb begin
    point_t taken_pos;
    point_t taken_point;
    logic   taken_squashed;
    logic   taken_covers;
    taken_pos      = '{row: snap_row_i, keep: CountBits'(snap_slot_i)};
    taken_point    = '{row: snap_row_i, keep: CountBits'(snap_slot_i) + CountBits'(1)};
    taken_squashed = ~point_before(taken_pos, accept_point, base);
    taken_covers   = ~point_before(taken_point, accept_point, base);
    for (int i = 0; i < Snaps; i++) begin
      point_t branch_pos;
      point_t branch_point;
      branch_pos = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i])};
      branch_point = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i]) + CountBits'(1)};
      snap_squashed_d[i] = snap_capture[i] ? taken_squashed :
          ~point_before(branch_pos, accept_point, base);
      snap_covers_d[i] = snap_capture[i] ? taken_covers :
          ~point_before(branch_point, accept_point, base);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_squashed_q <= '0;
      snap_covers_q   <= '0;
    end else if (accept) begin
      snap_squashed_q <= snap_squashed_d;
      snap_covers_q   <= snap_covers_d;
    end
  end

  always_comb begin
    snap_squashed  = snap_valid_q & snap_squashed_q;
    snap_candidate = snap_valid_q & snap_covers_q;
    // The snapshot is exactly at the point when it covers the point and its branch is not
    // squashed, because the branch is the slot just before the snapshot's point.
    snap_exact     = snap_valid_q & snap_covers_q & ~snap_squashed_q;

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
  // Whether the walk row is the point row, and the slots that the walk undoes in it, are found
  // a cycle ahead with the row and its length. The point they take can only change by an
  // acceptance, which is never followed by a walk or share walk cycle.
  logic                 walk_at_point_q;
  logic                 walk_at_point_d;
  logic                 walk_done;
  logic [CountBits-1:0] walk_low;
  logic [CountBits-1:0] walk_len;  // the length of the walk row, for the checks
  logic [CountBits-1:0] walk_len_d;  // the length of the next walk row
  logic [CountBits-1:0] walk_end_d;  // end of the slots undone, with the share walk's own
  logic [        W-1:0] walk_slots_q;  // slots of the walk row that the walk undoes
  logic [        W-1:0] walk_slots_d;
  logic [  RowBits-1:0] walk_row_prev;

  always_comb begin
    walk_low = walk_at_point_q ? point_q.keep : '0;
    walk_len = row_len(row_len_i, walk_row_q);
    walk_row_prev = row_prev(walk_row_q);
    walk_done = walk_at_point_q | ((walk_row_prev == point_q.row) & (point_len <= point_q.keep));
  end

  assign walk_row_o      = walk_row_q;
  assign walk_row_next_o = walk_row_d;

  // The walk row's length is read a cycle ahead, like its log entries. Only a cut in the same
  // cycle can change it, which is the restore's cut of the row the walk then starts from.
  always_comb begin
    walk_len_d = row_len(row_len_i, walk_row_d);
    if (cut_o && cut_row_o == walk_row_d) walk_len_d = cut_len_o;

    walk_at_point_d = walk_row_d == point_q.row;
    for (int i = 0; i < W; i++) begin
      walk_slots_d[i] = (walk_at_point_d ? (CountBits'(i) >= point_q.keep) : 1'b1)
          && CountBits'(i) < walk_end_d;
    end
  end

  // After reset the walk row and the point are both row 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_at_point_q <= 1'b1;
      walk_slots_q <= '0;
    end else begin
      walk_at_point_q <= walk_at_point_d;
      walk_slots_q <= walk_slots_d;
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
      if (walk_cycle_o && walk_slots_q[i] && walk_entry_i[i].rd_valid) begin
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
    logic                      share_walk_q;
    logic      [CountBits-1:0] point_len_q;  // length of the point row before the copy cuts it
    logic      [  RowBits-1:0] tail_next;  // the tail after this cycle's cut, as the log sets it
    logic      [  RowBits-1:0] tail_next_q;
    logic                      tail_share;  // the row at tail_next_q makes a share
    row_pick_t                 share_next_q;  // the next row of the share walk, found a cycle ahead
    row_pick_t                 share_pick;
    logic      [  RowBits-1:0] ahead_point;
    logic      [  RowBits-1:0] ahead_top;
    logic                      ahead_all;
    logic      [CountBits-1:0] point_len_d;

    // Each row of the share walk is found a cycle ahead, so that the log read of the walk
    // starts from a register. The first row is found in every cycle before the copy, from the
    // tail that the log will hold. Only a group that takes a row in the acceptance cycle can
    // move that tail, and its row is then the youngest one in flight.
    always_comb begin
      tail_next = tail_row_i;
      if (cut_o) tail_next = (cut_len_o != '0) ? row_next(cut_row_o) : cut_row_o;

      tail_share = 1'b0;
      for (int r = 0; r < Rows; r++) begin
        tail_share |= row_share_i[r] & (tail_next_q == RowBits'(r));
      end
      share_pick = share_next_q;
      if (tail_row_i != tail_next_q && tail_share) begin
        share_pick.found = 1'b1;
        share_pick.row   = tail_next_q;
      end
      share_row_next = share_pick.row;
      share_more = (exception_copy | share_walk_q) & share_pick.found;

      // The first row of a copy is searched from the commit row, which is the point of the
      // copy. A commit in the cycle before would hold the copy back, so the row stays put.
      if (share_more) begin
        ahead_point = point_q.row;
        ahead_top   = share_pick.row;
        ahead_all   = 1'b0;
      end else begin
        ahead_point = commit_row_i;
        ahead_top   = tail_next;
        ahead_all   = (rows_used_i == RowCountBits'(Rows)) && (tail_next == tail_row_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_walk_q <= 1'b0;
        point_len_q  <= '0;
        tail_next_q  <= '0;
        share_next_q <= '0;
      end else begin
        share_walk_q <= share_more;
        point_len_q  <= point_len_d;
        tail_next_q  <= tail_next;
        share_next_q <= youngest_share(row_share_i, ahead_point, ahead_top, ahead_all);
      end
    end

    // At the point row the share walk takes the length from before the copy.
    assign share_walk  = share_walk_q;
    assign point_len_d = exception_copy ? point_len : point_len_q;
    assign walk_end_d  = (share_more && walk_at_point_d) ? point_len_d : walk_len_d;

    // Grouping of the row
    // The row that the log reads for the next cycle is grouped here, and only the ports of its
    // slots and the registers of the ports are kept beside it, so that the walk cycle counts
    // the slots it undoes and nothing more.
    row_group_t group_q;

    always_ff @(posedge clk_i) begin
      group_q <= group_row(walk_entry_next_i);
    end

    // Walk cycle
    always_comb begin
      for (int p = 0; p < K; p++) begin
        unshare_count_o[p] = '0;
        for (int i = 0; i < W; i++) begin
          unshare_count_o[p] += CountBits'(walk_slots_q[i] & group_q.slot_port[i][p]);
        end
        unshare_valid_o[p] = (walk_cycle_o || share_walk_q) && unshare_count_o[p] != '0;
      end
      unshare_fp_o   = group_q.port_fp;
      unshare_preg_o = group_q.port_preg;
    end

`ifndef SYNTHESIS
    // The rows found ahead match the rows that the walk would find now.
    row_pick_t share_now;

    assign share_now = youngest_share(
        row_share_i,
        point_q.row,
        share_walk_q ? walk_row_q : tail_row_i,
        !share_walk_q && rows_used_i == RowCountBits'(Rows)
    );

    a_share_row_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      exception_copy || share_walk_q |-> share_pick.found == share_now.found
          && (!share_now.found || share_pick.row == share_now.row))
    else $error("share row found ahead differs from the youngest share row");

    a_share_slots_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      share_walk_q |-> walk_at_point_q == (walk_row_q == point_q.row)
          && walk_slots_q == slots_between(
        walk_low, walk_at_point_q ? point_len_q : walk_len
    ))
    else $error("share walk slots found ahead differ from those of the walk row");

    a_tail_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) && tail_row_i != tail_next_q |-> tail_row_i == row_next(
        tail_next_q
    ))
    else $error("tail moved by more than one row");

    // The grouping kept beside the row matches the row the walk reads.
    row_group_t group_now;

    assign group_now = group_row(walk_entry_i);

    a_walk_row_within_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_cycle_o || share_walk_q |-> !group_now.over)
    else $error("walked row holds shares of more than %0d registers", K);

    a_walk_row_grouped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_cycle_o || share_walk_q |-> group_q == group_now)
    else $error("grouping of the walked row does not match the row");
`endif
  end else begin : g_no_share
    logic unused_share;

    assign share_walk      = 1'b0;
    assign share_more      = 1'b0;
    assign walk_end_d      = walk_len_d;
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
  function automatic logic [W-1:0] slots_between(input logic [CountBits-1:0] low,
                                                 input logic [CountBits-1:0] high);
    logic [W-1:0] slots;
    for (int i = 0; i < W; i++) begin
      slots[i] = CountBits'(i) >= low && CountBits'(i) < high;
    end
    return slots;
  endfunction

  // The snapshot tests made at the acceptance hold for the snapshots and the point as they
  // stand in the restore cycle.
  logic [Snaps-1:0] squashed_now;
  logic [Snaps-1:0] covers_now;
  logic [Snaps-1:0] exact_now;

  always_comb begin
    for (int i = 0; i < Snaps; i++) begin
      point_t branch_pos;
      point_t branch_point;
      branch_pos      = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i])};
      branch_point    = '{row: snap_row_q[i], keep: CountBits'(snap_slot_q[i]) + CountBits'(1)};
      squashed_now[i] = ~point_before(branch_pos, point_q, base_q);
      covers_now[i]   = ~point_before(branch_point, point_q, base_q);
      exact_now[i]    = branch_point == point_q;
    end
  end

  a_restore_tests_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == RecRestore |-> snap_squashed_q == squashed_now && snap_covers_q == covers_now
        && (snap_covers_q & ~snap_squashed_q) == exact_now)
  else $error("snapshot tests made at the acceptance differ from those of the restore cycle");

  a_walk_slots_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_cycle_o |-> walk_at_point_q == (walk_row_q == point_q.row)
        && walk_slots_q == slots_between(
      walk_low, walk_len
  ))
  else $error("walk slots found ahead differ from those of the walk row");

  // No request can be older than an exception point, which is the commit position.
  a_copy_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_o |-> !accept);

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
    walk_cycle_o && walk_at_point_q |-> walk_len > point_q.keep);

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
