// In-flight shared register buffer with referenced and committed counters.
module rmr_share_buffer
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgDefault,
    localparam int unsigned W = Cfg.Width,
    localparam int unsigned PregBits = rmr_preg_bits(Cfg),
    localparam int unsigned SnapBits = rmr_snap_bits(Cfg),
    localparam int unsigned SlotBits = rmr_slot_bits(Cfg),
    localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // RENAME SIDE (R2)
    input  logic [W-1:0]               share_valid_i,
    input  logic [W-1:0]               share_fp_i,
    input  logic [W-1:0][PregBits-1:0] share_preg_i,
    input  logic [W-1:0]               share_new_i,        // allocated by the same group, no match
    input  logic [W-1:0][PregBits-1:0] share_tag_i,        // final register of a share_new offer
    input  logic [W-1:0]               share_bypass_i,     // the bypassed load
    output logic [W-1:0]               share_decline_o,
    output logic [W-1:0]               share_saturated_o,  // decline cause: counter, else no entry
    output logic [W-1:0]               share_limit_o,      // its entry is at the limit
    input  logic                       share_apply_i,      // the group completes

    // WALK DECREMENTS
    input logic [W-1:0]               unshare_valid_i,
    input logic [W-1:0]               unshare_fp_i,
    input logic [W-1:0][PregBits-1:0] unshare_preg_i,

    // COMMIT SIDE (C2)
    input  logic [       W-1:0]               commit_valid_i,
    input  logic [       W-1:0]               commit_fp_i,
    input  logic [       W-1:0][PregBits-1:0] commit_preg_i,
    output logic [       W-1:0]               commit_release_o,
    input  logic                              retire_valid_i,
    input  logic                              retire_fp_i,
    input  logic [PregBits-1:0]               retire_preg_i,

    // ZOMBIE RELEASE
    output logic                zombie_valid_o,
    output logic                zombie_fp_o,
    output logic [PregBits-1:0] zombie_preg_o,
    input  logic                zombie_taken_i,

    // SNAPSHOTS AND RECOVERY
    input logic                snap_capture_i,
    input logic [SnapBits-1:0] snap_id_i,
    input logic [SlotBits-1:0] snap_slot_i,     // slot of the branch; younger shares are left out
    input logic                restore_i,
    input logic [SnapBits-1:0] restore_id_i,
    input logic                recovering_i,

    output logic                      hint_clear_o,
    output logic [ShareCountBits-1:0] free_entries_o,
    output logic [ShareCountBits-1:0] used_o,          // entries in use, for the status port
    output logic                      trim_o
);

  localparam int unsigned Entries = Cfg.ShareEntries;
  localparam int unsigned Snapshots = Cfg.Snapshots;
  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned CountBits = rmr_count_bits(Cfg);
  localparam int unsigned TagBits = PregBits + 1;
  localparam int unsigned CounterMax = (1 << CounterBits) - 1;

  typedef logic [CounterBits-1:0] counter_t;
  typedef logic [CounterBits:0] wide_counter_t;  // takes a commit of W past the limit
  typedef logic [CountBits-1:0] count_t;  // 0 to W
  typedef logic [TagBits-1:0] tag_t;  // {fp, preg}

  function automatic count_t count_ones(logic [W-1:0] bits);
    count_t total;
    total = '0;
    for (int k = 0; k < W; k++) begin
      total = total + count_t'(bits[k]);
    end
    return total;
  endfunction

  function automatic counter_t clip(count_t value);
    return (32'(value) > CounterMax) ? counter_t'(CounterMax) : counter_t'(value);
  endfunction

  function automatic logic [Entries-1:0] lowest(logic [Entries-1:0] bits);
    logic [Entries-1:0] result;
    logic               seen;
    result = '0;
    seen   = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      result[e] = bits[e] && !seen;
      seen      = seen || bits[e];
    end
    return result;
  endfunction

  // STATE
  logic     [  Entries-1:0]              valid_q;  // live entry, never a zombie
  logic     [  Entries-1:0]              valid_d;
  logic     [  Entries-1:0]              zombie_q;
  logic     [  Entries-1:0]              zombie_d;
  tag_t     [  Entries-1:0]              tag_q;
  counter_t [  Entries-1:0]              referenced_q;
  counter_t [  Entries-1:0]              referenced_d;
  counter_t [  Entries-1:0]              committed_q;
  counter_t [  Entries-1:0]              committed_d;
  counter_t [  Entries-1:0]              retired_q;
  counter_t [  Entries-1:0]              retired_d;
  counter_t [  Entries-1:0]              bias_q;
  counter_t [  Entries-1:0]              bias_d;
  logic     [Snapshots-1:0][Entries-1:0] snap_valid_q;
  logic     [Snapshots-1:0][Entries-1:0] snap_valid_d;
  counter_t [Snapshots-1:0][Entries-1:0] snap_count;  // referenced plus bias at capture
  logic     [  Entries-1:0]              entry_bypass;  // a bypass has shared the entry

  // RENAME AND WALK MATCH
  // Walk decrements come only while the pipeline is empty, so they use the match ports of the
  // rename side. The port takes its tag by the share request, which settles long before the walk
  // valid bits, to keep the walk control off the decline path.
  tag_t     [        W-1:0]              share_tag;
  tag_t     [        W-1:0]              entry_tag;  // written into a new entry
  tag_t     [        W-1:0]              port_tag;
  logic     [        W-1:0][Entries-1:0] port_hit;
  logic     [        W-1:0][Entries-1:0] share_hit;
  logic                                  walking;

  // The final register arrives after the decline, so it stays out of the match block.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      entry_tag[i] = share_new_i[i] ? {share_fp_i[i], share_tag_i[i]} : {share_fp_i[i], share_preg_i[i]};
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      share_tag[i] = {share_fp_i[i], share_preg_i[i]};
      port_tag[i]  = share_valid_i[i] ? share_tag[i] : {unshare_fp_i[i], unshare_preg_i[i]};
      for (int e = 0; e < Entries; e++) begin
        port_hit[i][e]  = valid_q[e] && tag_q[e] == port_tag[i];
        share_hit[i][e] = port_hit[i][e] && share_valid_i[i] && !share_new_i[i];
      end
    end
  end

  assign walking = |unshare_valid_i;

  // REQUEST GROUPS
  // Shares and walk decrements are grouped by register alike.
  logic   [W-1:0]        port_valid;
  logic   [W-1:0][W-1:0] same_register;  // [i][j], for an older request j
  logic   [W-1:0]        first_request;
  count_t [W-1:0]        request_rank;  // from 1, in slot order within its group
  count_t [W-1:0]        group_size;
  logic   [W-1:0]        capture_port;  // slot at or before the branch of a capture
  count_t [W-1:0]        capture_group_size;

  assign port_valid = share_valid_i | unshare_valid_i;

  always_comb begin
    same_register = '0;
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < i; j++) begin
        same_register[i][j] = port_valid[i] && port_valid[j] && port_tag[i] == port_tag[j];
      end
    end
    for (int i = 0; i < W; i++) begin
      first_request[i] = share_valid_i[i] && !(|same_register[i]);
      request_rank[i]  = count_ones(same_register[i]) + count_t'(1);
      group_size[i]    = '0;
      for (int k = 0; k < W; k++) begin
        if (k == i || same_register[k][i]) begin
          group_size[i] = group_size[i] + count_t'(1);
        end
      end
    end
    for (int i = 0; i < W; i++) begin
      capture_port[i] = i <= 32'(snap_slot_i);
    end
    for (int j = 0; j < W; j++) begin
      capture_group_size[j] = '0;
      for (int k = 0; k < W; k++) begin
        if (capture_port[k] && (k == j || same_register[k][j])) begin
          capture_group_size[j] = capture_group_size[j] + count_t'(1);
        end
      end
    end
  end

  // DECLINES
  // The headroom of a counter is its complement, because the limit is all ones. Each entry tests
  // every request rank against its own registered counter, so the late matches only steer short
  // selects.
  logic [W-1:0] matched;
  counter_t [W-1:0] headroom;
  logic [W-1:0] saturated;
  logic [W-1:0] new_register;
  count_t [W-1:0] alloc_rank;  // free entries taken by older registers of the group
  logic [W:0] enough;  // [m]: at least m entries free at the start of the cycle
  logic [Entries-1:0][W:1] past_limit;  // [e][r]: a share of rank r finds no headroom
  logic [W-1:0][Entries-1:0] over_limit;  // [i][e]: the same for request i
  logic [W-1:0][W:0] room_left;  // [j][m]: at least m free entries left for slot j
  logic [W:0] free_left;
  logic [W-1:0] full_first;
  logic [W-1:0] full;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      counter_t room;
      room = ~referenced_q[e];
      for (int r = 1; r <= W; r++) begin
        past_limit[e][r] = 32'(r) > 32'(room);
      end
    end
    for (int i = 0; i < W; i++) begin
      matched[i]  = |share_hit[i];
      headroom[i] = '0;
      for (int e = 0; e < Entries; e++) begin
        headroom[i] |= ~referenced_q[e] & {CounterBits{share_hit[i][e]}};
        over_limit[i][e] = 1'b0;
        for (int r = 1; r <= W; r++) begin
          over_limit[i][e] |= past_limit[e][r] && request_rank[i] == count_t'(r);
        end
      end
      if (matched[i]) begin
        saturated[i] = |(share_hit[i] & over_limit[i]);
      end else begin
        saturated[i] = 32'(request_rank[i]) > CounterMax;
      end
      new_register[i] = first_request[i] && !matched[i];
    end
    // The free entries left to each slot pass down the slots as a thermometer code, each new
    // register shifting it by one.
    free_left = enough;
    for (int j = 0; j < W; j++) begin
      room_left[j] = free_left;
      if (new_register[j]) begin
        free_left = {1'b0, free_left[W:1]};
      end
    end
    for (int j = 0; j < W; j++) begin
      alloc_rank[j] = '0;
      for (int k = 0; k < j; k++) begin
        alloc_rank[j] = alloc_rank[j] + count_t'(new_register[k]);
      end
      full_first[j] = new_register[j] && !room_left[j][1];
    end
    for (int i = 0; i < W; i++) begin
      full[i] = full_first[i];
      for (int j = 0; j < i; j++) begin
        full[i] |= same_register[i][j] && full_first[j];
      end
    end
  end

  assign share_decline_o   = share_valid_i & (full | saturated);
  assign share_saturated_o = share_valid_i & ~full & saturated;

  // A hint is only worth setting on an entry already at the limit. One that reaches it in the
  // completing cycle is caught by the next group.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      share_limit_o[i] = matched[i] && headroom[i] == '0;
    end
  end

  // ALLOCATION
  // The k-th new register of the group takes the k-th entry free at the start of the cycle. The
  // order of the free entries comes from registered bits alone and settles beside the matches,
  // so only the late selects of the new registers run on to the entries. A register allocated by
  // the group is grouped on its early name, and the entry stores the final one, which a decline
  // of an older slot can shift. Neither is ever on the list of an entry, so the names differ
  // only in the stored tag. A register declined for
  // a full buffer finds no free entry at its rank, and shares past the limit are clipped from the
  // count, so an allocation holds the accepted shares alone.
  localparam int unsigned Half = Entries / 2;

  logic     [Entries-1:0]              free_start;
  logic     [        W:0][  Entries:0] free_below;  // [m][e]: at least m free entries below e
  logic     [        W:0][  Entries:0] upper_below;  // the same from the upper half
  logic     [      W-1:0][Entries-1:0] free_pick;  // [k]: the k-th free entry
  logic     [      W-1:0][      W-1:0] rank_select;  // [k][j]: new register j is the k-th
  logic     [      W-1:0]              rank_taken;
  tag_t     [      W-1:0]              rank_tag;
  counter_t [      W-1:0]              rank_count;
  counter_t [      W-1:0]              rank_capture;  // shares of the slots a snapshot keeps
  logic     [Entries-1:0]              alloc;
  logic     [Entries-1:0]              alloc_taken;  // the allocation if the group completes
  tag_t     [Entries-1:0]              alloc_tag;
  counter_t [Entries-1:0]              alloc_count;
  counter_t [Entries-1:0]              alloc_capture;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      free_start[e] = !valid_q[e] && !zombie_q[e];
    end
    // Each half counts from its own start, and the upper half then adds the count of the lower
    // one, so no chain runs through all the entries.
    free_below  = '0;
    upper_below = '0;
    for (int e = 0; e <= Entries; e++) begin
      free_below[0][e]  = 1'b1;
      upper_below[0][e] = 1'b1;
    end
    for (int e = 0; e < Entries; e++) begin
      for (int m = 1; m <= W; m++) begin
        if (e < Half) begin
          free_below[m][e+1] = free_below[m][e] || (free_start[e] && free_below[m-1][e]);
        end else begin
          upper_below[m][e+1] = upper_below[m][e] || (free_start[e] && upper_below[m-1][e]);
        end
      end
    end
    for (int e = Half + 1; e < Entries; e++) begin
      for (int m = 1; m <= W; m++) begin
        for (int t = 0; t <= m; t++) begin
          free_below[m][e] |= free_below[t][Half] && upper_below[m-t][e];
        end
      end
    end
    for (int k = 0; k < W; k++) begin
      for (int e = 0; e < Entries; e++) begin
        free_pick[k][e] = free_start[e] && free_below[k][e] && !free_below[k+1][e];
      end
    end
    for (int m = 0; m <= W; m++) begin
      enough[m] = 1'b0;
      for (int t = 0; t <= m; t++) begin
        enough[m] |= free_below[t][Half] && upper_below[m-t][Entries];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < W; k++) begin
      rank_tag[k]     = '0;
      rank_count[k]   = '0;
      rank_capture[k] = '0;
      for (int j = 0; j < W; j++) begin
        rank_select[k][j] = new_register[j] && alloc_rank[j] == count_t'(k);
        rank_tag[k] |= entry_tag[j] & {TagBits{rank_select[k][j]}};
        rank_count[k] |= clip(group_size[j]) & {CounterBits{rank_select[k][j]}};
        rank_capture[k] |= clip(capture_group_size[j]) & {CounterBits{rank_select[k][j]}};
      end
      rank_taken[k] = |rank_select[k];
    end
    for (int e = 0; e < Entries; e++) begin
      alloc_taken[e]   = 1'b0;
      alloc_tag[e]     = '0;
      alloc_count[e]   = '0;
      alloc_capture[e] = '0;
      for (int k = 0; k < W; k++) begin
        alloc_taken[e] |= free_pick[k][e] && rank_taken[k];
        alloc_tag[e] |= rank_tag[k] & {TagBits{free_pick[k][e]}};
        alloc_count[e] |= rank_count[k] & {CounterBits{free_pick[k][e]}};
        alloc_capture[e] |= rank_capture[k] & {CounterBits{free_pick[k][e]}};
      end
      alloc[e] = share_apply_i && alloc_taken[e];
    end
  end

  // COMMIT MATCH AND FREE TEST
  // The new committed count is compared with referenced as it stands at the start of the cycle,
  // by testing the number of commits against the difference of the two stored counters. Each
  // lane also makes the test on its own, with its rank among the lanes that name one register
  // and the difference selected by its match, which is shorter than through the entry.
  tag_t     [      W-1:0]              commit_tag;
  logic     [      W-1:0][Entries-1:0] commit_hit;
  count_t   [Entries-1:0]              commit_count;
  logic     [Entries-1:0]              commit_free;
  counter_t [Entries-1:0]              commit_slack;
  logic     [      W-1:0]              commit_youngest;
  count_t   [      W-1:0]              commit_rank;  // from 1, in lane order among one register
  logic     [      W-1:0]              commit_frees;  // youngest lane of an entry that it frees

  always_comb begin
    for (int l = 0; l < W; l++) begin
      commit_tag[l] = {commit_fp_i[l], commit_preg_i[l]};
      for (int e = 0; e < Entries; e++) begin
        commit_hit[l][e] = commit_valid_i[l] && valid_q[e] && tag_q[e] == commit_tag[l];
      end
    end
    for (int e = 0; e < Entries; e++) begin
      logic [W-1:0] lanes;
      for (int l = 0; l < W; l++) begin
        lanes[l] = commit_hit[l][e];
      end
      commit_count[e] = count_ones(lanes);
      commit_slack[e] = referenced_q[e] - committed_q[e];
      commit_free[e]  = 32'(commit_count[e]) > 32'(commit_slack[e]);
    end
    for (int l = 0; l < W; l++) begin
      counter_t slack;
      commit_youngest[l] = 1'b1;
      commit_rank[l] = count_t'(1);
      for (int k = 0; k < W; k++) begin
        if (commit_valid_i[k] && commit_tag[k] == commit_tag[l]) begin
          if (k > l) commit_youngest[l] = 1'b0;
          if (k < l) commit_rank[l] = commit_rank[l] + count_t'(1);
        end
      end
      slack = '0;
      for (int e = 0; e < Entries; e++) begin
        slack |= commit_slack[e] & {CounterBits{commit_hit[l][e]}};
      end
      commit_frees[l] = commit_youngest[l] && |commit_hit[l] && 32'(commit_rank[l]) > 32'(slack);
      commit_release_o[l] = commit_valid_i[l] && (!(|commit_hit[l]) || commit_frees[l]);
    end
  end

  // RETIRE MATCH
  logic [Entries-1:0] retire_hit;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      retire_hit[e] = retire_valid_i && valid_q[e] && tag_q[e] == {retire_fp_i, retire_preg_i};
    end
  end

  // TRIM
  // Every entry that qualifies is trimmed in the same cycle, and the trim merges with that
  // cycle's shares, commits and retires. The bias keeps a capture in the same cycle exact. A
  // bypass may come after the overwrite it shares past, so an entry that a bypass has shared
  // gives up only a retired sharer's reference. A move always reads a mapping that its
  // overwriter has not yet killed, so a committed overwrite is enough for the other entries.
  logic [Entries-1:0] trim_select;
  logic               trim_allowed;

  assign trim_allowed = !restore_i && !recovering_i;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      trim_select[e] = trim_allowed && valid_q[e] && committed_q[e] != '0
          && (!entry_bypass[e] || retired_q[e] != '0);
    end
  end

  assign trim_o = |trim_select;

  // RESTORE SELECT
  // Decoded so that an id past the last snapshot reads as holding no entry.
  logic     [Entries-1:0] restore_valid;
  counter_t [Entries-1:0] restore_count;

  always_comb begin
    restore_valid = '0;
    restore_count = '0;
    for (int s = 0; s < Snapshots; s++) begin
      if (restore_id_i == SnapBits'(s)) begin
        restore_valid = snap_valid_q[s];
        restore_count = snap_count[s];
      end
    end
  end

  counter_t [Entries-1:0] restored;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      restored[e] = restore_valid[e] ? restore_count[e] - bias_q[e] : '0;
    end
  end

  // ZOMBIE RELEASE
  logic [Entries-1:0] zombie_first;
  tag_t               zombie_tag;

  always_comb begin
    zombie_first = lowest(zombie_q);
    zombie_tag   = '0;
    for (int e = 0; e < Entries; e++) begin
      zombie_tag |= tag_q[e] & {TagBits{zombie_first[e]}};
    end
  end

  assign zombie_valid_o = |zombie_q;
  assign zombie_fp_o    = zombie_tag[PregBits];
  assign zombie_preg_o  = zombie_tag[PregBits-1:0];

  // NEXT ENTRY STATE
  // Every source of the cycle is merged into one next value. A restore replaces referenced, and
  // the match ports add shares or take walk decrements. A trim never meets a restore or a walk.
  // Shares past the limit are declined in slot order, so the accepted shares of an entry are its
  // matches clipped to its headroom. Only referenced takes the clipped count. The valid bits
  // read the raw count, to keep the clip off their path, and do so only for a trim at referenced
  // one or for walk decrements, where the two counts agree.
  logic     [      W-1:0][Entries-1:0] share_taken;  // accepted share, if the group completes
  logic     [Entries-1:0]              lowered;
  logic     [Entries-1:0]              valid_applied;
  logic     [Entries-1:0]              valid_kept;
  counter_t [Entries-1:0]              port_count;
  counter_t [Entries-1:0]              share_count;
  counter_t [Entries-1:0]              capture_shares;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic          [W-1:0] lanes;
      logic          [W-1:0] capture_lanes;
      counter_t              room;
      logic                  walked;
      counter_t              base;
      counter_t              reference;
      wide_counter_t         commits;
      logic                  released;
      logic                  emptied;
      logic                  emptied_kept;  // the same if the group does not complete
      logic                  orphaned;

      room   = ~referenced_q[e];
      walked = 1'b0;
      for (int i = 0; i < W; i++) begin
        share_taken[i][e] = share_hit[i][e] && 32'(request_rank[i]) <= 32'(room);
        lanes[i] = share_hit[i][e] || (port_hit[i][e] && unshare_valid_i[i]);
        capture_lanes[i] = share_hit[i][e] && capture_port[i];
        walked |= port_hit[i][e] && unshare_valid_i[i];
      end
      port_count[e] = counter_t'(count_ones(lanes));
      share_count[e] = (port_count[e] > room) ? room : port_count[e];
      capture_shares[e] = counter_t'(count_ones(capture_lanes));
      if (capture_shares[e] > room) begin
        capture_shares[e] = room;
      end

      // The rule tests the base value against the port count rather than their sum, to keep an
      // adder off the path to the valid bits. Shares never take an entry below its committed
      // count, so outside a walk the base alone decides. Commit frees ahead of the rule, so a
      // register is released once.
      base = restore_i ? restored[e] : referenced_q[e];
      released = commit_free[e];
      // A trimmed entry has committed of one or more, so a commit on it frees it, and shares
      // keep it.
      if (trim_select[e]) begin
        reference = referenced_q[e] - counter_t'(1) + (share_apply_i ? share_count[e] : '0);
        commits   = wide_counter_t'(committed_q[e]) + wide_counter_t'(commit_count[e])
            - wide_counter_t'(1);
        emptied = referenced_q[e] == counter_t'(1) && port_count[e] == '0;
        emptied_kept = referenced_q[e] == counter_t'(1);
        orphaned = 1'b0;
      end else begin
        reference = walking ? base - port_count[e] : share_apply_i ? base + share_count[e] : base;
        commits   = wide_counter_t'(committed_q[e]) + wide_counter_t'(commit_count[e]);
        if (walking) begin
          emptied = port_count[e] == base && commits == '0;
          emptied_kept = emptied;
          orphaned = !released && 32'(commits) + 32'(port_count[e]) > 32'(base);
        end else begin
          emptied = base == '0 && commits == '0;
          emptied_kept = emptied;
          orphaned = !released && commits > wide_counter_t'(base);
        end
      end

      // Both outcomes of the group are formed, so the late apply selects last.
      valid_applied[e] = alloc_taken[e] || (valid_q[e] && !released && !emptied && !orphaned);
      valid_kept[e] = valid_q[e] && !released && !emptied_kept && !orphaned;
      valid_d[e] = share_apply_i ? valid_applied[e] : valid_kept[e];
      zombie_d[e] = (zombie_q[e] && !(zombie_taken_i && zombie_first[e]))
          || (valid_q[e] && orphaned);

      // At most W decrements never bring a counter at the limit back to it.
      lowered[e] = valid_q[e] && referenced_q[e] == counter_t'(CounterMax)
          && (walked || trim_select[e] || (restore_i && restored[e] != counter_t'(CounterMax)));

      if (alloc[e]) begin
        referenced_d[e] = alloc_count[e];
        committed_d[e]  = '0;
        retired_d[e]    = '0;
        bias_d[e]       = '0;
      end else begin
        referenced_d[e] = reference;
        committed_d[e] = commits[CounterBits-1:0];
        // Only the bypass needs the retired count, so it stays zero without it. An entry that
        // no bypass has shared may trim with retired at zero, which then stays at zero.
        retired_d[e]    = Cfg.MemByp ? retired_q[e] + counter_t'(retire_hit[e])
            - counter_t'(trim_select[e] && retired_q[e] != '0) : '0;
        bias_d[e] = bias_q[e] + counter_t'(trim_select[e]);
      end
    end
  end

  assign hint_clear_o = |lowered;

  // SNAPSHOT CONTENT
  // A snapshot holds the state just after its branch, so the shares of younger slots of the
  // group are left out. An entry that only younger slots allocate is not held at all.
  logic     [Entries-1:0] capture_valid;
  counter_t [Entries-1:0] capture_count;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      // A capture comes only with a completing group, so it takes the allocation as made
      if (alloc_taken[e]) begin
        capture_valid[e] = alloc_capture[e] != '0;
        capture_count[e] = alloc_capture[e];
      end else begin
        capture_valid[e] = valid_d[e];
        capture_count[e] = referenced_q[e] + bias_q[e] + capture_shares[e];
      end
    end
  end

  // SNAPSHOT VALID BITS
  // An entry freed or made a zombie leaves every snapshot. A capture takes the next state.
  logic [Entries-1:0] dropped;

  assign dropped = valid_q & ~valid_d;

  always_comb begin
    for (int s = 0; s < Snapshots; s++) begin
      if (snap_capture_i && snap_id_i == SnapBits'(s)) begin
        snap_valid_d[s] = capture_valid;
      end else begin
        snap_valid_d[s] = snap_valid_q[s] & ~dropped;
      end
    end
  end

  // SNAPSHOT COUNTERS
  // Written only at capture through the snapshot's own gated clock, and never reset. A capture
  // meets no restore, walk or trim, so the biased value is the stored sum plus the older shares.
  for (genvar s = 0; s < Snapshots; s++) begin : gen_snapshot
    logic                   capture_enable;
    logic                   capture_clk;
    counter_t [Entries-1:0] snap_count_q;

    assign capture_enable = snap_capture_i && snap_id_i == SnapBits'(s);

    rmr_clock_gate u_clock_gate (
        .clk_i        (clk_i),
        .enable_i     (capture_enable),
        .test_enable_i(1'b0),
        .clk_o        (capture_clk)
    );

    always_ff @(posedge capture_clk) begin
      snap_count_q <= capture_count;
    end

    assign snap_count[s] = snap_count_q;
  end

  // BYPASS BITS
  // Set by an applied bypass share, the allocation included, and cleared with the valid bit.
  if (Cfg.MemByp) begin : gen_bypass
    logic [Entries-1:0] bypass_q;
    logic [Entries-1:0] bypass_d;
    logic [      W-1:0] group_bypass;  // [j]: an accepted share of new register j bypasses
    logic [      W-1:0] rank_bypass;
    logic [Entries-1:0] alloc_bypass;
    logic [Entries-1:0] share_bypass;

    always_comb begin
      for (int j = 0; j < W; j++) begin
        group_bypass[j] = 1'b0;
        for (int k = 0; k < W; k++) begin
          group_bypass[j] |= (k == j || same_register[k][j]) && share_valid_i[k]
              && share_bypass_i[k] && !saturated[k];
        end
      end
      for (int k = 0; k < W; k++) begin
        rank_bypass[k] = |(rank_select[k] & group_bypass);
      end
      for (int e = 0; e < Entries; e++) begin
        alloc_bypass[e] = 1'b0;
        for (int k = 0; k < W; k++) begin
          alloc_bypass[e] |= free_pick[k][e] && rank_bypass[k];
        end
        share_bypass[e] = 1'b0;
        for (int i = 0; i < W; i++) begin
          share_bypass[e] |= share_taken[i][e] && share_bypass_i[i];
        end
        if (!share_apply_i) begin
          bypass_d[e] = valid_kept[e] && bypass_q[e];
        end else if (alloc_taken[e]) begin
          bypass_d[e] = alloc_bypass[e];
        end else begin
          bypass_d[e] = valid_applied[e] && (bypass_q[e] || share_bypass[e]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= '0;
      end else begin
        bypass_q <= bypass_d;
      end
    end

    assign entry_bypass = bypass_q;
  end else begin : gen_no_bypass
    logic unused_bypass;

    assign entry_bypass  = '0;
    assign unused_bypass = ^share_bypass_i;
  end

  // ENTRY COUNTS
  // Both come from the registered bits alone, so no share, decline or apply of the cycle reaches
  // the pre-decline in R1.
  assign free_entries_o = ShareCountBits'($countones(free_start));
  assign used_o = ShareCountBits'($countones(valid_q | zombie_q));

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      zombie_q     <= '0;
      referenced_q <= '0;
      committed_q  <= '0;
      retired_q    <= '0;
      bias_q       <= '0;
      snap_valid_q <= '0;
    end else begin
      valid_q      <= valid_d;
      zombie_q     <= zombie_d;
      referenced_q <= referenced_d;
      committed_q  <= committed_d;
      retired_q    <= retired_d;
      bias_q       <= bias_d;
      snap_valid_q <= snap_valid_d;
    end
  end

  // Tags are data, read only under a valid or zombie bit.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (alloc[e]) begin
        tag_q[e] <= alloc_tag[e];
      end
    end
  end

  // ASSERTIONS
  a_share_apart_from_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(|share_valid_i) || (!walking && !restore_i))
  else $error("share requests meet a restore or walk decrements");

  a_bypass_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      share_bypass_i
  ) && (share_bypass_i & ~share_valid_i) == '0)
  else $error("bypass flag on more than one share or on no share");

  a_restore_apart_from_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(restore_i && walking))
  else $error("restore meets walk decrements");

  a_capture_apart_from_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !snap_capture_i || (!restore_i && !walking))
  else $error("snapshot capture meets a restore or walk decrements");

  a_ids_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!snap_capture_i || 32'(snap_id_i) < Snapshots) && (!restore_i || 32'(restore_id_i) < Snapshots))
  else $error("snapshot id out of range");

  a_zombie_taken_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !zombie_taken_i || zombie_valid_o)
  else $error("zombie taken while none is offered");

  if (!Cfg.MemByp) begin : gen_no_zombie_check
    a_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni) zombie_q == '0)
    else $error("zombie entry in a build without memory bypassing");
  end


`ifndef SYNTHESIS
  // Compare arrays and checks that only the assertions read
  logic [Entries-1:0]              snap_held;
  logic [Entries-1:0]              named_by_share;
  logic [      W-1:0][Entries-1:0] zombie_match;
  logic [      W-1:0][Entries-1:0] commit_zombie_match;
  logic [Entries-1:0]              retire_tag_match;
  logic                            tag_clash;
  logic                            walk_underflow;
  logic [Entries-1:0]              retired_wrap;

  always_comb begin
    tag_clash      = 1'b0;
    walk_underflow = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      logic   [W-1:0] walk_lanes;
      count_t         walk_count;
      snap_held[e] = 1'b0;
      for (int s = 0; s < Snapshots; s++) begin
        snap_held[e] |= snap_valid_q[s][e];
      end
      named_by_share[e] = 1'b0;
      for (int i = 0; i < W; i++) begin
        named_by_share[e] |= share_hit[i][e];
        zombie_match[i][e] = zombie_q[e] && tag_q[e] == share_tag[i];
        commit_zombie_match[i][e] = zombie_q[e] && tag_q[e] == commit_tag[i];
        walk_lanes[i] = port_hit[i][e] && unshare_valid_i[i];
      end
      walk_count = count_ones(walk_lanes);
      walk_underflow |= 32'(walk_count) > 32'(restore_i ? restored[e] : referenced_q[e]);
      retire_tag_match[e] = tag_q[e] == {retire_fp_i, retire_preg_i};
      retired_wrap[e] = Cfg.MemByp && valid_q[e] && !alloc[e]
          && (32'(retired_q[e]) + 32'(retire_hit[e]) < 32'(trim_select[e] && retired_q[e] != '0)
          || 32'(retired_q[e]) + 32'(retire_hit[e]) - 32'(trim_select[e] && retired_q[e] != '0)
          > CounterMax);
      for (int f = e + 1; f < Entries; f++) begin
        tag_clash |= (valid_q[e] || zombie_q[e]) && (valid_q[f] || zombie_q[f])
            && tag_q[e] == tag_q[f];
      end
    end
  end

  // An entry held by a snapshot in two cycles in a row keeps its tag.
  logic [Entries-1:0] snap_held_q;
  tag_t [Entries-1:0] tag_last_q;
  logic [Entries-1:0] tag_moved;

  always_ff @(posedge clk_i) begin
    snap_held_q <= snap_held;
    tag_last_q  <= tag_q;
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      tag_moved[e] = snap_held[e] && snap_held_q[e] && tag_q[e] != tag_last_q[e];
    end
  end

  // Applied shares are counted again from the decline outputs, per entry: those that name it,
  // or those of its register where the group allocates it, found by the early name.
  logic apply_miscount;

  always_comb begin
    apply_miscount = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      logic [W-1:0] accepted;
      logic [W-1:0] taken;
      tag_t         group_tag;
      group_tag = '0;
      for (int k = 0; k < W; k++) begin
        for (int j = 0; j < W; j++) begin
          group_tag |= share_tag[j] & {TagBits{free_pick[k][e] && rank_select[k][j]}};
        end
      end
      for (int i = 0; i < W; i++) begin
        accepted[i] = share_valid_i[i] && !share_decline_o[i]
            && (alloc[e] ? share_tag[i] == group_tag : share_hit[i][e]);
        taken[i] = share_taken[i][e];
      end
      if (alloc[e]) begin
        apply_miscount |= 32'(count_ones(accepted)) != 32'(alloc_count[e]);
      end else begin
        apply_miscount |= accepted != taken || 32'(count_ones(accepted)) != 32'(share_count[e]);
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_entry_checks
    a_committed_within :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q[e] || committed_q[e] <= referenced_q[e])
    else $error("entry %0d has committed above referenced", e);

    a_retired_within :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q[e] || retired_q[e] <= referenced_q[e])
    else $error("entry %0d has retired above referenced", e);

    a_retired_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !retired_wrap[e])
    else $error("entry %0d wraps its retired count", e);

    a_valid_or_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_q[e] && zombie_q[e]))
    else $error("entry %0d is both valid and a zombie", e);

    a_commit_not_freeing_shared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_free[e] || !(|named_by_share[e]))
    else $error("commit frees entry %0d while a share names it", e);

    a_bypass_on_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !entry_bypass[e] || valid_q[e])
    else $error("entry %0d carries a bypass bit and is not valid", e);

    for (genvar s = 0; s < Snapshots; s++) begin : gen_snapshot_checks
      a_snapshot_entry_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !snap_valid_q[s][e] || valid_q[e])
      else $error("snapshot %0d holds entry %0d, which is not valid", s, e);
    end

    a_snapshot_entry_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_moved[e])
    else $error("entry %0d changed its tag while a snapshot holds it", e);
  end

  for (genvar i = 0; i < W; i++) begin : gen_port_checks
    a_share_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !share_valid_i[i] || !(|zombie_match[i]))
    else $error("share port %0d names a zombie", i);

    a_unshare_matched :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !unshare_valid_i[i] || |port_hit[i])
    else $error("walk port %0d names no valid entry", i);

    a_commit_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_valid_i[i] || !(|commit_zombie_match[i]))
    else $error("commit lane %0d names a zombie", i);

    a_commit_single_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_valid_i[i] || |commit_hit[i] || commit_youngest[i])
    else $error("commit lanes release register %0d twice", commit_preg_i[i]);
  end

  a_retire_no_zombie :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !retire_valid_i || !(|(retire_tag_match & zombie_q)))
  else $error("retire names a zombie");

  a_applied_shares_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !share_apply_i || !apply_miscount)
  else $error("applied shares differ from the offers not declined");

  a_unique_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_clash)
  else $error("two entries hold one register");

  a_walk_within_referenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_underflow)
  else $error("walk decrements exceed referenced");
`endif

endmodule
