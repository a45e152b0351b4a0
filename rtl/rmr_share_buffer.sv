// In-flight shared register buffer with referenced and committed counters.
module rmr_share_buffer
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgDefault,
    localparam int unsigned W = Cfg.Width,
    localparam int unsigned K = rmr_share_ports(Cfg),
    localparam int unsigned PregBits = rmr_preg_bits(Cfg),
    localparam int unsigned SnapBits = rmr_snap_bits(Cfg),
    localparam int unsigned CountBits = rmr_count_bits(Cfg),
    localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // RENAME SIDE (R2), one port per root register
    input logic [K-1:0] share_valid_i,
    input logic [K-1:0] share_fp_i,
    input logic [K-1:0][PregBits-1:0] share_preg_i,
    input logic [K-1:0] share_new_i,  // allocated by the same group, no match
    input logic [K-1:0] share_joined_i,  // names the register of a lower port
    input logic [K-1:0][PregBits-1:0] share_tag_i,  // final register of a share_new port
    input logic [K-1:0][CountBits-1:0] share_count_i,  // shares offered, at least one
    input logic [K-1:0][W-1:0] share_capture_i,  // [p][r - 1]: rank r is kept by a snapshot
    input logic [K-1:0][W-1:0] share_bypass_i,  // [p][r - 1]: rank r is the bypassed load
    output logic [K-1:0][W-1:0] share_accept_o,  // [p][r - 1]: rank r is accepted
    output logic [K-1:0] share_full_o,  // new register without a free entry
    input logic share_apply_i,  // the group completes

    // WALK DECREMENTS
    input logic [K-1:0]                unshare_valid_i,
    input logic [K-1:0]                unshare_fp_i,
    input logic [K-1:0][ PregBits-1:0] unshare_preg_i,
    input logic [K-1:0][CountBits-1:0] unshare_count_i,

    // COMMIT SIDE (C2)
    input  logic [W-1:0]               commit_valid_i,
    input  logic [W-1:0]               commit_fp_i,
    input  logic [W-1:0][PregBits-1:0] commit_preg_i,
    output logic [W-1:0]               commit_release_o,
    input  logic [W-1:0]               retire_valid_i,    // one lane a committed share
    input  logic [W-1:0]               retire_fp_i,
    input  logic [W-1:0][PregBits-1:0] retire_preg_i,

    // ZOMBIE RELEASE
    output logic                zombie_valid_o,
    output logic                zombie_fp_o,
    output logic [PregBits-1:0] zombie_preg_o,
    input  logic                zombie_taken_i,

    // SNAPSHOTS AND RECOVERY
    input logic                snap_capture_i,
    input logic [SnapBits-1:0] snap_id_i,
    input logic                restore_i,
    input logic [SnapBits-1:0] restore_id_i,
    input logic                recovering_i,

    output logic [ShareCountBits-1:0] used_o,  // entries in use, for the status port
    output logic                      trim_o
);

  localparam int unsigned Entries = Cfg.ShareEntries;
  localparam int unsigned Snapshots = Cfg.Snapshots;
  localparam int unsigned CounterBits = Cfg.CounterBits;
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

  function automatic counter_t count_ranks_of(logic [W-1:0] ranks);
    counter_t total;
    total = '0;
    for (int r = 0; r < W; r++) begin
      total = total + counter_t'(ranks[r]);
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

  // PORT MATCH
  // Each port names one register. A port that names the register of a lower port comes marked
  // as joined, and the lower port offers its shares too. It takes part in the match, which keeps
  // the late join off the match, but never in an entry's update or in an allocation. Walk decrements come only while the pipeline is empty and use the
  // same ports. A port takes its tag by the share valid bit, which settles long before the walk
  // valid bits, to keep the walk control off the decline path.
  tag_t     [        K-1:0]              share_tag;
  tag_t     [        K-1:0]              entry_tag;  // written into a new entry
  tag_t     [        K-1:0]              port_tag;
  count_t   [        K-1:0]              port_count;
  logic     [        K-1:0][Entries-1:0] port_hit;
  logic     [        K-1:0][Entries-1:0] share_hit;
  logic     [        K-1:0][Entries-1:0] walk_hit;
  logic                                  walking;

  // The final register arrives after the decline, so it stays out of the match block.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      entry_tag[p] = {share_fp_i[p], share_new_i[p] ? share_tag_i[p] : share_preg_i[p]};
    end
  end

  always_comb begin
    for (int p = 0; p < K; p++) begin
      share_tag[p]  = {share_fp_i[p], share_preg_i[p]};
      port_tag[p]   = share_valid_i[p] ? share_tag[p] : {unshare_fp_i[p], unshare_preg_i[p]};
      port_count[p] = share_valid_i[p] ? share_count_i[p] : unshare_count_i[p];
      for (int e = 0; e < Entries; e++) begin
        port_hit[p][e]  = valid_q[e] && tag_q[e] == port_tag[p];
        share_hit[p][e] = port_hit[p][e] && share_valid_i[p] && !share_new_i[p];
        walk_hit[p][e]  = port_hit[p][e] && unshare_valid_i[p];
      end
    end
  end

  assign walking = |unshare_valid_i;

  // FREE ENTRIES
  // The k-th new register of the group takes the k-th entry free at the start of the cycle. The
  // order comes from registered bits alone and settles beside the matches.
  localparam int unsigned Half = Entries / 2;

  logic [Entries-1:0]              free_start;
  logic [        K:0][  Entries:0] free_below;  // [m][e]: at least m free entries below e
  logic [        K:0][  Entries:0] upper_below;  // the same from the upper half
  logic [      K-1:0][Entries-1:0] free_pick;  // [k]: the k-th free entry
  logic [        K:0]              enough;  // [m]: at least m entries free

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
      for (int m = 1; m <= K; m++) begin
        if (e < Half) begin
          free_below[m][e+1] = free_below[m][e] || (free_start[e] && free_below[m-1][e]);
        end else begin
          upper_below[m][e+1] = upper_below[m][e] || (free_start[e] && upper_below[m-1][e]);
        end
      end
    end
    for (int e = Half + 1; e < Entries; e++) begin
      for (int m = 1; m <= K; m++) begin
        for (int t = 0; t <= m; t++) begin
          free_below[m][e] |= free_below[t][Half] && upper_below[m-t][e];
        end
      end
    end
    for (int k = 0; k < K; k++) begin
      for (int e = 0; e < Entries; e++) begin
        free_pick[k][e] = free_start[e] && free_below[k][e] && !free_below[k+1][e];
      end
    end
    for (int m = 0; m <= K; m++) begin
      enough[m] = 1'b0;
      for (int t = 0; t <= m; t++) begin
        enough[m] |= free_below[t][Half] && upper_below[m-t][Entries];
      end
    end
  end

  // ACCEPTED SHARES
  // A port that matches an entry gets the entry's headroom, the complement of referenced because
  // the limit is all ones. A port that matches none needs a new entry, and its shares are all
  // accepted when one is free at its rank among the new registers, and none otherwise. The
  // answer is a thermometer of the ranks that would be accepted, formed per entry from
  // registered counters, so the match only steers an AND-OR. It is not cut to the port's count,
  // which keeps the count off the answer, and the pipeline reads it only at the ranks it offers.
  localparam logic [W-1:0] LimitRanks = W'((1 << (CounterMax < W ? CounterMax : W)) - 1);
  logic [W-1:0] limit_ranks;  // ranks a new entry can take

  assign limit_ranks = LimitRanks;

  logic     [Entries-1:0][W-1:0] room_ranks;  // [e][r - 1]: r shares fit
  logic     [      K-1:0][W-1:0] count_ranks;  // [p][r - 1]: the port offers r shares
  logic     [      K-1:0][W-1:0] matched_ranks;
  logic     [      K-1:0]        new_fits;
  logic     [      K-1:0]        matched;
  logic     [      K-1:0]        new_register;
  logic     [      K-1:0][  K:0] new_below;  // [p][m]: at least m new registers below port p
  logic     [      K-1:0][K-1:0] rank_select;  // [k][p]: port p holds the k-th new register
  logic     [      K-1:0]        rank_taken;
  tag_t     [      K-1:0]        rank_tag;
  counter_t [      K-1:0]        rank_count;
  counter_t [      K-1:0]        rank_capture;
  logic     [      K-1:0]        rank_bypass;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      counter_t room;
      room = ~referenced_q[e];
      for (int r = 1; r <= W; r++) begin
        room_ranks[e][r-1] = 32'(r) <= 32'(room);
      end
    end
    for (int p = 0; p < K; p++) begin
      for (int r = 1; r <= W; r++) begin
        count_ranks[p][r-1] = 32'(r) <= 32'(share_count_i[p]) && 32'(r) <= CounterMax;
      end
      matched[p] = |share_hit[p];
      matched_ranks[p] = '0;
      for (int e = 0; e < Entries; e++) begin
        matched_ranks[p] |= room_ranks[e] & {W{share_hit[p][e]}};
      end
      new_register[p] = share_valid_i[p] && !matched[p] && !share_joined_i[p];
    end
  end

  // RANK AMONG THE NEW REGISTERS
  // The matches come late, so the rank is not counted. Each port instead tests every set of
  // lower ports for all of them holding new registers, and the free-entry thermometer, which
  // comes from registered bits, is read at each count that such a set reaches.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      new_below[p]    = '0;
      new_below[p][0] = 1'b1;
      for (int lower = 1; lower < (1 << p); lower++) begin
        logic all_new;
        int   size;
        all_new = 1'b1;
        size    = 0;
        for (int q = 0; q < p; q++) begin
          if (lower[q]) begin
            all_new &= new_register[q];
            size++;
          end
        end
        new_below[p][size] |= all_new;
      end
    end

    for (int p = 0; p < K; p++) begin
      new_fits[p] = enough[1];
      for (int m = 1; m < K; m++) begin
        new_fits[p] &= !new_below[p][m] || enough[m+1];
      end
      share_full_o[p] = new_register[p] && !new_fits[p];
      // A port that matches gets no new-register answer, and one that does not has no
      // matched ranks, so the two are joined without a select.
      share_accept_o[p] = matched_ranks[p] | (limit_ranks & {W{new_register[p] && new_fits[p]}});
    end

    for (int k = 0; k < K; k++) begin
      rank_count[k]   = '0;
      rank_capture[k] = '0;
      rank_bypass[k]  = 1'b0;
      for (int p = 0; p < K; p++) begin
        rank_select[k][p] = new_register[p] && new_below[p][k] && !new_below[p][k+1];
        rank_count[k] |= clip(share_count_i[p]) & {CounterBits{rank_select[k][p]}};
        rank_capture[k] |= count_ranks_of(
            count_ranks[p] & share_capture_i[p]
        ) & {CounterBits{rank_select[k][p]}};
        rank_bypass[k] |= (share_bypass_i[p] != '0) && rank_select[k][p];
      end
      rank_taken[k] = |rank_select[k];
    end
  end

  always_comb begin
    for (int k = 0; k < K; k++) begin
      rank_tag[k] = '0;
      for (int p = 0; p < K; p++) begin
        rank_tag[k] |= entry_tag[p] & {TagBits{rank_select[k][p]}};
      end
    end
  end

  // ALLOCATION
  // A register allocated by the group is matched on its early name, and the entry stores the
  // final one, which a decline of an older slot can shift. Neither is ever on the list of an
  // entry, so the names differ only in the stored tag. A new register past the free entries
  // finds no entry at its rank.
  logic     [Entries-1:0] alloc;
  logic     [Entries-1:0] alloc_taken;  // the allocation if the group completes
  tag_t     [Entries-1:0] alloc_tag;
  counter_t [Entries-1:0] alloc_count;
  counter_t [Entries-1:0] alloc_capture;
  logic     [Entries-1:0] alloc_bypass;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      alloc_taken[e]   = 1'b0;
      alloc_tag[e]     = '0;
      alloc_count[e]   = '0;
      alloc_capture[e] = '0;
      alloc_bypass[e]  = 1'b0;
      for (int k = 0; k < K; k++) begin
        alloc_taken[e] |= free_pick[k][e] && rank_taken[k];
        alloc_tag[e] |= rank_tag[k] & {TagBits{free_pick[k][e]}};
        alloc_count[e] |= rank_count[k] & {CounterBits{free_pick[k][e]}};
        alloc_capture[e] |= rank_capture[k] & {CounterBits{free_pick[k][e]}};
        alloc_bypass[e] |= rank_bypass[k] && free_pick[k][e];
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
  logic   [      W-1:0][Entries-1:0] retire_hit;
  count_t [Entries-1:0]              retire_count;

  always_comb begin
    for (int l = 0; l < W; l++) begin
      for (int e = 0; e < Entries; e++) begin
        retire_hit[l][e] = retire_valid_i[l] && valid_q[e]
            && tag_q[e] == {retire_fp_i[l], retire_preg_i[l]};
      end
    end
    for (int e = 0; e < Entries; e++) begin
      logic [W-1:0] lanes;
      for (int l = 0; l < W; l++) begin
        lanes[l] = retire_hit[l][e];
      end
      retire_count[e] = count_ones(lanes);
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
  // the port that names an entry adds its accepted shares or takes its walk decrements. A trim
  // never meets a restore or a walk. The valid bits read the raw port count, to keep the clip off
  // their path, and do so only for a trim at referenced one or for walk decrements, where the
  // two counts agree.
  logic     [Entries-1:0] valid_applied;
  logic     [Entries-1:0] valid_kept;
  counter_t [Entries-1:0] entry_count;
  counter_t [Entries-1:0] share_count;
  counter_t [Entries-1:0] capture_shares;
  logic     [Entries-1:0] share_bypass;
  counter_t [      K-1:0] capture_kept;  // accepted shares that a snapshot keeps

  // Declines come in the order of the ranks, so the kept shares are the accepted ranks that the
  // snapshot's mask holds.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      capture_kept[p] = count_ranks_of(matched_ranks[p] & count_ranks[p] & share_capture_i[p]);
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      counter_t      room;
      counter_t      capture_offered;
      logic          walked;
      counter_t      base;
      counter_t      reference;
      wide_counter_t commits;
      logic          released;
      logic          emptied;
      logic          emptied_kept;  // the same if the group does not complete
      logic          orphaned;

      room            = ~referenced_q[e];
      walked          = 1'b0;
      entry_count[e]  = '0;
      capture_offered = '0;
      share_bypass[e] = 1'b0;
      for (int p = 0; p < K; p++) begin
        if ((share_hit[p][e] && !share_joined_i[p]) || walk_hit[p][e]) begin
          entry_count[e] |= clip(port_count[p]);
        end
        if (share_hit[p][e] && !share_joined_i[p]) begin
          capture_offered |= capture_kept[p];
        end
        share_bypass[e] |= share_hit[p][e] && !share_joined_i[p]
            && (room_ranks[e] & share_bypass_i[p]) != '0;
        walked |= walk_hit[p][e];
      end
      share_count[e]    = (entry_count[e] > room) ? room : entry_count[e];
      capture_shares[e] = capture_offered;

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
        emptied = referenced_q[e] == counter_t'(1) && entry_count[e] == '0;
        emptied_kept = referenced_q[e] == counter_t'(1);
        orphaned = 1'b0;
      end else begin
        reference = walking ? base - entry_count[e] : share_apply_i ? base + share_count[e] : base;
        commits   = wide_counter_t'(committed_q[e]) + wide_counter_t'(commit_count[e]);
        if (walking) begin
          emptied = entry_count[e] == base && commits == '0;
          emptied_kept = emptied;
          orphaned = !released && 32'(commits) + 32'(entry_count[e]) > 32'(base);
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
        retired_d[e]    = Cfg.MemByp ? retired_q[e] + counter_t'(retire_count[e])
            - counter_t'(trim_select[e] && retired_q[e] != '0) : '0;
        bias_d[e] = bias_q[e] + counter_t'(trim_select[e]);
      end
    end
  end

  // SNAPSHOT CONTENT
  // A snapshot holds the state just after its branch, so the shares of younger slots of the
  // group are left out. Declines come in slot order, so the shares a snapshot keeps are the
  // accepted ones up to the port's capture count. An entry that only younger slots allocate is
  // not held at all.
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
  // The bypass is the first share of its port, so it is accepted whenever the port's is.
  if (Cfg.MemByp) begin : gen_bypass
    logic [Entries-1:0] bypass_q;
    logic [Entries-1:0] bypass_d;

    always_comb begin
      for (int e = 0; e < Entries; e++) begin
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
    assign unused_bypass = ^{share_bypass_i, alloc_bypass, share_bypass};
  end

  // ENTRIES IN USE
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

  logic [K-1:0] bypass_ports;

  always_comb begin
    for (int p = 0; p < K; p++) begin
      bypass_ports[p] = share_bypass_i[p] != '0;
    end
  end

  a_bypass_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      share_bypass_i
  ) && (bypass_ports & ~share_valid_i) == '0)
  else $error("bypass rank on more than one share or on no port");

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
  logic [      K-1:0][Entries-1:0] zombie_match;
  logic [      W-1:0][Entries-1:0] commit_zombie_match;
  logic [      W-1:0][Entries-1:0] retire_zombie_match;
  logic                            tag_clash;
  logic                            port_clash;
  logic                            walk_underflow;
  logic [Entries-1:0]              retired_wrap;

  always_comb begin
    tag_clash      = 1'b0;
    port_clash     = 1'b0;
    walk_underflow = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      int walk_count;
      walk_count   = 0;
      snap_held[e] = 1'b0;
      for (int s = 0; s < Snapshots; s++) begin
        snap_held[e] |= snap_valid_q[s][e];
      end
      named_by_share[e] = 1'b0;
      for (int p = 0; p < K; p++) begin
        named_by_share[e] |= share_hit[p][e];
        zombie_match[p][e] = zombie_q[e] && tag_q[e] == share_tag[p];
        if (walk_hit[p][e]) begin
          walk_count += 32'(unshare_count_i[p]);
        end
      end
      for (int l = 0; l < W; l++) begin
        commit_zombie_match[l][e] = zombie_q[e] && tag_q[e] == commit_tag[l];
      end
      walk_underflow |= walk_count > 32'(restore_i ? restored[e] : referenced_q[e]);
      for (int l = 0; l < W; l++) begin
        retire_zombie_match[l][e] = zombie_q[e] && tag_q[e] == {retire_fp_i[l], retire_preg_i[l]};
      end
      retired_wrap[e] = Cfg.MemByp && valid_q[e] && !alloc[e]
          && (32'(retired_q[e]) + 32'(retire_count[e]) < 32'(trim_select[e] && retired_q[e] != '0)
          || 32'(retired_q[e]) + 32'(retire_count[e])
          - 32'(trim_select[e] && retired_q[e] != '0) > CounterMax);
      for (int f = e + 1; f < Entries; f++) begin
        tag_clash |= (valid_q[e] || zombie_q[e]) && (valid_q[f] || zombie_q[f])
            && tag_q[e] == tag_q[f];
      end
    end
    for (int p = 0; p < K; p++) begin
      for (int q = 0; q < p; q++) begin
        port_clash |= share_valid_i[p] && share_valid_i[q] && !share_joined_i[p]
            && !share_joined_i[q] && !share_new_i[p] && !share_new_i[q]
            && share_tag[p] == share_tag[q];
        port_clash |= unshare_valid_i[p] && unshare_valid_i[q]
            && {unshare_fp_i[p], unshare_preg_i[p]} == {unshare_fp_i[q], unshare_preg_i[q]};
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

  // The rank of each port among the new registers is counted here, and the answers formed from
  // the sets of lower ports must agree with it.
  count_t [K-1:0] new_rank;
  logic           rank_mismatch;

  always_comb begin
    rank_mismatch = 1'b0;
    for (int p = 0; p < K; p++) begin
      new_rank[p] = '0;
      for (int q = 0; q < p; q++) begin
        new_rank[p] = new_rank[p] + count_t'(new_register[q]);
      end
      rank_mismatch |= new_fits[p] != enough[new_rank[p]+1];
      for (int k = 0; k < K; k++) begin
        rank_mismatch |= rank_select[k][p] != (new_register[p] && new_rank[p] == count_t'(k));
      end
    end
  end

  // The shares applied to each entry are counted again from the accepted counts at the ports:
  // that of the port that names the entry, or of the port whose new register it takes.
  logic apply_miscount;

  always_comb begin
    apply_miscount = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      int expected;
      expected = 0;
      for (int p = 0; p < K; p++) begin
        if (alloc[e] ? (new_register[p] && free_pick[new_rank[p]][e])
            : (share_hit[p][e] && !share_joined_i[p])) begin
          expected += $countones(share_accept_o[p] & count_ranks[p]);
        end
      end
      if (alloc[e]) begin
        apply_miscount |= expected != 32'(alloc_count[e]);
      end else if (valid_q[e]) begin
        apply_miscount |= expected != 32'(share_count[e]);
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
    assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_free[e] || !named_by_share[e])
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

  for (genvar p = 0; p < K; p++) begin : gen_port_checks
    a_share_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !share_valid_i[p] || !(|zombie_match[p]))
    else $error("share port %0d names a zombie", p);

    a_accept_ranks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (share_accept_o[p] & (share_accept_o[p] + 1'b1)) == '0)
    else $error("share port %0d accepts ranks that are not the lowest ones", p);

    a_share_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !share_valid_i[p] || (share_count_i[p] != '0
          && ((share_capture_i[p] | share_bypass_i[p]) & ~count_ranks[p]) == '0))
    else $error("share port %0d offers no share, or masks a rank it does not offer", p);

    a_unshare_matched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !unshare_valid_i[p] || (|port_hit[p] && unshare_count_i[p] != '0))
    else $error("walk port %0d names no valid entry or takes nothing", p);
  end

  for (genvar l = 0; l < W; l++) begin : gen_lane_checks
    a_commit_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_valid_i[l] || !(|commit_zombie_match[l]))
    else $error("commit lane %0d names a zombie", l);

    a_commit_single_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !commit_valid_i[l] || |commit_hit[l] || commit_youngest[l])
    else $error("commit lanes release register %0d twice", commit_preg_i[l]);

    a_retire_no_zombie :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_valid_i[l] || !(|retire_zombie_match[l]))
    else $error("retire lane %0d names a zombie", l);
  end

  a_new_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rank_mismatch)
  else $error("new-register answers differ from the counted rank among the ports");

  a_applied_shares_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !share_apply_i || !apply_miscount)
  else $error("applied shares differ from the accepted counts of the ports");

  a_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_clash)
  else $error("two ports name one register");

  a_unique_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_clash)
  else $error("two entries hold one register");

  a_walk_within_referenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_underflow)
  else $error("walk decrements exceed referenced");
`endif

endmodule
