// Share ports of R2: the fields and register of each port, ports that meet on one register, and
// the declines.
module rmr_rename_share_ports
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_byp_t   = logic,
    parameter  type         stage_share_t = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg),
    localparam int unsigned K             = rmr_share_ports(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input stage_group_t group_i,
    input stage_move_t move_i,
    input stage_byp_t byp_i,
    input stage_share_t share_i,
    input logic [W-1:0] share_made_i,  // shares that the group offers
    input logic [W-1:0] share_slot_new_i,  // the share names a new register
    input logic [W-1:0] value_share_i,  // the bypassed load or a move through it
    input logic [PregBits-1:0] value_outside_i,
    input logic [W-1:0][PregBits-1:0] last_preg_i,
    input logic [W-1:0][PregBits-1:0] alloc_final_i,

    output logic [K-1:0]                share_valid_o,
    output logic [K-1:0]                share_joined_o,   // names the register of a lower port
    output logic [K-1:0]                share_fp_o,
    output logic [K-1:0][ PregBits-1:0] share_preg_o,
    output logic [K-1:0]                share_new_o,
    output logic [K-1:0][ PregBits-1:0] share_tag_o,
    output logic [K-1:0][CountBits-1:0] share_count_o,
    output logic [K-1:0][        W-1:0] share_capture_o,
    output logic [K-1:0][        W-1:0] share_bypass_o,
    input  logic [K-1:0][        W-1:0] share_accept_i,
    input  logic [K-1:0]                share_full_i,

    output logic [W-1:0] declined_buffer_o,
    output logic [W-1:0] declined_full_o,
    output logic [W-1:0] declined_saturated_o
);

  localparam bit Sharing = rmr_sharing(Cfg);

  logic unused_fields;
  assign unused_fields = ^{group_i, move_i, byp_i, share_i};

  // TYPES
  // Port fields, counted in R2 from the registered slots to keep the adders out of R1
  typedef struct packed {
    logic [W-1:0]         first;    // slot of the root's first share
    logic [CountBits-1:0] count;
    logic [CountBits-1:0] capture;  // shares at or before the snapshot's branch
    logic                 bypass;   // the bypassed load is a share of the root
  } share_port_t;


  // PORT FIELDS
  share_port_t [K-1:0] r2_port;

  always_comb begin
    for (int p = 0; p < K; p++) begin
      r2_port[p] = '0;
      for (int i = 0; i < W; i++) begin
        if (share_i.slot[i].port[p]) begin
          r2_port[p].first[i] = share_i.slot[i].first;
          r2_port[p].count    = r2_port[p].count + 1'b1;
          r2_port[p].capture  = r2_port[p].capture + CountBits'(SlotBits'(i) <= group_i.snap_slot);
          r2_port[p].bypass |= share_i.slot[i].bypass;
        end
      end
    end
  end

  // PORT REGISTERS
  // Each port takes its register from the root of its first share, in one
  // AND-OR over the map value, the last group's registers, the early
  // allocations of the group and the bypass value, with selects made from
  // registered bits alone. The registers of the ports are compared pairwise,
  // and a port that names the register of a lower port is not offered, so no
  // two ports meet on one entry. The names are early ones, which a decline
  // never changes for a register from the map, and which are distinct for
  // new registers.
  logic [K-1:0] port_live;  // some share of the port is offered
  logic [K-1:0][K-1:0] port_meets;  // [p][q]: names the register of the lower live port q
  logic [K-1:0][K-1:0] joins;  // [p][q]: port p joins port q, the lowest it meets
  logic [K-1:0] joined;
  logic [W-1:0][PregBits-1:0] source_map;  // map value of a move's source
  logic [K-1:0][W-1:0] pick_map;
  logic [K-1:0][W-1:0] pick_last;
  logic [K-1:0][W-1:0] pick_slot;
  logic [K-1:0] pick_value;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      source_map[i] = move_i.slot[i].source ? group_i.slot[i].operand[1].map_preg
                                               : group_i.slot[i].operand[0].map_preg;
    end
    for (int p = 0; p < K; p++) begin
      pick_map[p]    = '0;
      pick_last[p]   = '0;
      pick_slot[p]   = '0;
      pick_value[p]  = 1'b0;
      port_live[p]   = (r2_port[p].first & share_made_i) != '0;
      share_fp_o[p]  = 1'b0;
      share_new_o[p] = 1'b0;
      for (int i = 0; i < W; i++) begin
        if (r2_port[p].first[i]) begin
          pick_value[p] |= value_share_i[i];
          pick_slot[p] |= value_share_i[i] ? byp_i.pick_slot : move_i.slot[i].root_pick;
          pick_last[p] |= value_share_i[i] ? '0 : move_i.slot[i].last_pick;
          pick_map[p][i] = ~value_share_i[i] & (move_i.slot[i].root_pick == '0)
                         & (move_i.slot[i].last_pick == '0);
          share_fp_o[p] |= group_i.slot[i].rd_fp;
          share_new_o[p] |= share_slot_new_i[i];
        end
      end
    end
  end

  // The final register comes after the declines, and only a new entry's tag
  // takes it, straight from the slot that allocates the register.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      share_tag_o[p] = '0;
      for (int k = 0; k < W; k++) begin
        share_tag_o[p] |= alloc_final_i[k] & {PregBits{pick_slot[p][k]}};
      end
    end
  end

  // A register that the group allocates never matches an entry, so the
  // match takes no name from the list window. Two such ports meet exactly
  // when they pick the same slot, which compares registered bits. The new
  // flag settles last, so it only masks the bypass value at the end.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      logic [PregBits-1:0] outside;
      logic [PregBits-1:0] early;
      outside = value_outside_i & {PregBits{pick_value[p]}};
      early   = '0;
      for (int i = 0; i < W; i++) begin
        early |= (source_map[i] & {PregBits{pick_map[p][i]}})
               | (last_preg_i[i] & {PregBits{pick_last[p][i]}});
      end
      share_preg_o[p] = early | (outside & {PregBits{~share_new_o[p]}});
    end
  end

  // Ports that meet on one register
  // A port that names the register of a lower live port joins the lowest
  // such port, and its shares rank after those of the ports below it that
  // go to the same target. The buffer sees one port per register, whose
  // snapshot and bypass ranks are masks over the joined order. Only a live
  // port joins, because a bypass whose producer left flight keeps its port
  // fields and would otherwise add its shares to the target's count.
  always_comb begin
    for (int p = 0; p < K; p++) begin
      port_meets[p] = '0;
      joins[p]      = '0;
      for (int q = 0; q < p; q++) begin
        port_meets[p][q] = port_live[p] && port_live[q] && share_fp_o[q] == share_fp_o[p]
                        && share_new_o[q] == share_new_o[p]
                        && (share_new_o[p] ? pick_slot[q] == pick_slot[p]
                                           : share_preg_o[q] == share_preg_o[p]);
        joins[p][q] = port_meets[p][q] && (port_meets[p] & ((1 << q) - 1)) == '0;
      end
      joined[p] = port_live[p] && port_meets[p] != '0;
    end
  end

  // RANKS AT THE TARGETS
  // Shares rank at their target by port and then by slot, because a root's
  // own ranks follow slot order. A share's rank is its own rank shifted by
  // the shares of the lower ports that go to the same target. The shares of
  // every set of lower ports are counted ahead from the registered ports,
  // by a sort of their slots, so the joins only pick a set and shift by it,
  // and no adder lies on the way to the buffer's snapshot ranks or the
  // declines.
  localparam int unsigned Lower = (K > 1) ? 1 << (K - 1) : 1;  // sets of ports below the top one

  logic [Lower-1:0][W:0] set_count;  // [m]: one-hot count of the shares of the ports in m
  logic [K-1:0][K-1:0] target_of;  // [p][t]: the shares of port p go to target t
  logic [K-1:0][K-1:0] same_target;  // [p][q]
  logic [K-1:0][W:0] port_offset;  // [p]: one-hot count of the shares ahead of port p
  logic [W-1:0][K-1:0] slot_target;  // [i][t]
  logic [W-1:0][W-1:0] target_rank;  // [i]: one-hot, bit r - 1 for rank r at its target
  logic [W-1:0]        to_branch;

  always_comb begin
    for (int m = 0; m < Lower; m++) begin
      logic [W-1:0] slots;
      logic [W+1:0] edge_bits;
      slots = '0;
      for (int i = 0; i < W; i++) begin
        for (int q = 0; q < K; q++) begin
          slots[i] |= m[q] & share_i.slot[i].port[q];  // m holds no top port
        end
      end
      edge_bits = {1'b0, W'(rmr_sort_ones(RmrSortBits'(slots), W)), 1'b1};
      for (int c = 0; c <= W; c++) begin
        set_count[m][c] = edge_bits[c] & ~edge_bits[c+1];
      end
    end
    for (int i = 0; i < W; i++) begin
      to_branch[i] = SlotBits'(i) <= group_i.snap_slot;
    end
  end

  always_comb begin
    for (int p = 0; p < K; p++) begin
      for (int t = 0; t < K; t++) begin
        target_of[p][t] = (p == t) ? ~joined[p] : joins[p][t];
      end
    end
    for (int p = 0; p < K; p++) begin
      for (int q = 0; q < K; q++) begin
        same_target[p][q] = (target_of[p] & target_of[q]) != '0;
      end
    end

    // The set of lower ports at the same target picks the count ahead
    for (int p = 0; p < K; p++) begin
      port_offset[p] = '0;
      for (int m = 0; m < Lower; m++) begin
        logic picked;
        picked = (m >> p) == 0;
        for (int q = 0; q < p; q++) begin
          picked &= m[q] == same_target[p][q];
        end
        port_offset[p] |= set_count[m] & {(W + 1) {picked}};
      end
    end

    for (int i = 0; i < W; i++) begin
      logic [W:0] offset;
      offset = '0;
      for (int t = 0; t < K; t++) begin
        slot_target[i][t] = 1'b0;
        for (int p = 0; p < K; p++) begin
          slot_target[i][t] |= share_i.slot[i].port[p] & target_of[p][t];
        end
      end
      for (int p = 0; p < K; p++) begin
        offset |= port_offset[p] & {(W + 1) {share_i.slot[i].port[p]}};
      end
      target_rank[i] = '0;
      for (int r = 0; r < W; r++) begin
        for (int c = 0; c + r < W; c++) begin
          target_rank[i][c+r] |= share_i.slot[i].rank[r] & offset[c];
        end
      end
    end
  end

  // FIELDS OF THE TARGETS
  always_comb begin
    for (int t = 0; t < K; t++) begin
      share_valid_o[t]   = port_live[t];
      share_joined_o[t]  = joined[t];
      share_count_o[t]   = r2_port[t].count;
      share_capture_o[t] = '0;
      share_bypass_o[t]  = '0;
      for (int p = t + 1; p < K; p++) begin
        if (joins[p][t]) begin
          share_count_o[t] = share_count_o[t] + r2_port[p].count;
        end
      end
      for (int i = 0; i < W; i++) begin
        share_capture_o[t] |= target_rank[i] & {W{slot_target[i][t] & to_branch[i]}};
        share_bypass_o[t] |= target_rank[i] & {W{slot_target[i][t] & share_i.slot[i].bypass}};
      end
      share_capture_o[t] &= {W{share_valid_o[t] & ~joined[t]}};
      share_bypass_o[t] &= {W{share_valid_o[t] & ~joined[t]}};
    end
  end

  // DECLINES
  // A slot is declined when its target does not accept its rank, which no
  // port that was not offered does. The answers pass one AND-OR.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic kept;
      logic full;
      kept = 1'b0;
      full = 1'b0;
      for (int t = 0; t < K; t++) begin
        kept |= slot_target[i][t] & ((share_accept_i[t] & target_rank[i]) != '0);
        full |= slot_target[i][t] & share_full_i[t];
      end
      declined_buffer_o[i]    = Sharing & share_made_i[i] & ~kept;
      declined_full_o[i]      = declined_buffer_o[i] & full;
      declined_saturated_o[i] = declined_buffer_o[i] & ~full;
    end
  end

  // ASSERTIONS
  if (Sharing) begin : gen_share_checks
    logic [W-1:0] accepted;

    assign accepted = share_made_i & ~declined_buffer_o;

    // The applied shares of a port, with the ports that join it, equal the
    // offers that are not declined.
    logic [K-1:0][W-1:0] port_slots;

    always_comb begin
      for (int t = 0; t < K; t++) begin
        for (int i = 0; i < W; i++) begin
          port_slots[t][i] = share_i.slot[i].port[t];
          for (int p = t + 1; p < K; p++) begin
            port_slots[t][i] |= joins[p][t] & share_i.slot[i].port[p];
          end
        end
      end
    end

`ifndef SYNTHESIS
    // The reference: each port's shares shifted by the counts of the ports that come before them
    // at their target, and the declines as each port's answer is read at the slot's rank so
    // shifted. The sorted ranks, the snapshot and bypass masks and the declines must equal it.
    logic [K-1:0][CountBits-1:0] offset;  // ranks of its target below the port's own
    logic [K-1:0][W-1:0] own_capture;  // thermometer of the port's own capture count
    logic [K-1:0][W-1:0] capture_by_port;
    logic [K-1:0][W-1:0] bypass_by_port;
    logic [W-1:0] kept_by_port;
    logic [W-1:0] full_by_port;

    always_comb begin
      for (int p = 0; p < K; p++) begin
        for (int r = 0; r < W; r++) begin
          own_capture[p][r] = 32'(r) < 32'(r2_port[p].capture);
        end
        offset[p] = '0;
        for (int q = 0; q < p; q++) begin
          if (joins[p][q]) begin
            offset[p] = r2_port[q].count;
            for (int m = q + 1; m < p; m++) begin
              if (joins[m][q]) offset[p] = offset[p] + r2_port[m].count;
            end
          end
        end
      end
      for (int t = 0; t < K; t++) begin
        capture_by_port[t] = own_capture[t];
        bypass_by_port[t]  = W'(r2_port[t].bypass);
        for (int p = t + 1; p < K; p++) begin
          if (joins[p][t]) begin
            capture_by_port[t] |= own_capture[p] << offset[p];
            bypass_by_port[t] |= W'(r2_port[p].bypass) << offset[p];
          end
        end
        capture_by_port[t] &= {W{share_valid_o[t] & ~joined[t]}};
        bypass_by_port[t] &= {W{share_valid_o[t] & ~joined[t]}};
      end
      for (int i = 0; i < W; i++) begin
        kept_by_port[i] = 1'b0;
        full_by_port[i] = 1'b0;
        for (int p = 0; p < K; p++) begin
          kept_by_port[i] |= share_i.slot[i].port[p] & ~joined[p]
                           & ((share_accept_i[p] & share_i.slot[i].rank) != '0);
          full_by_port[i] |= share_i.slot[i].port[p] & ~joined[p] & share_full_i[p];
          for (int q = 0; q < p; q++) begin
            if (joins[p][q]) begin
              kept_by_port[i] |= share_i.slot[i].port[p]
                  & ((share_accept_i[q] & (share_i.slot[i].rank << offset[p])) != '0);
              full_by_port[i] |= share_i.slot[i].port[p] & share_full_i[q];
            end
          end
        end
      end
    end

    a_declines_by_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      declined_buffer_o == (share_made_i & ~kept_by_port)
      && declined_full_o == (declined_buffer_o & full_by_port))
    else $error("declines differ from the answers read port by port");

    a_ranks_by_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      share_capture_o == capture_by_port && share_bypass_o == bypass_by_port)
    else $error("snapshot or bypass ranks differ from the ports shifted by their offsets");

    for (genvar i = 0; i < W; i++) begin : gen_rank_check
      a_target_rank :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_made_i[i] |-> $onehot(slot_target[i]) && ($countones(share_i.slot[i].port) == 1)
        && target_rank[i] == (share_i.slot[i].rank
                              << ((share_i.slot[i].port & joined) != '0
                                  ? offset[$clog2(share_i.slot[i].port)] : '0)))
      else $error("rank of slot %0d at its target differs from its own rank shifted", i);

      a_bypass_first :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_made_i[i] && share_i.slot[i].bypass |-> share_i.slot[i].rank[0])
      else $error("bypassed load in slot %0d is not the first share of its root", i);
    end
`endif

    for (genvar p = 0; p < K; p++) begin : gen_share_port
      a_share_not_p0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_valid_o[p] |-> share_fp_o[p]
                             || (share_new_o[p] ? share_tag_o[p] : share_preg_o[p]) != '0)
      else $error("share of p0 offered");

      a_port_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni) share_valid_o[p] && !joined[p] |-> $countones(
          share_made_i & port_slots[p]
      ) == 32'(share_count_o[p]) && $onehot(
          r2_port[p].first & share_made_i
      ))
      else $error("port %0d offers a count other than its shares", p);

      a_port_accepted :
      assert property (@(posedge clk_i) disable iff (!rst_ni) share_valid_o[p] && !joined[p] |-> $countones(
          accepted & port_slots[p]
      ) == $countones(
          share_accept_i[p] & W'((1 << share_count_o[p]) - 1)
      ))
      else $error("applied shares of port %0d differ from the offers not declined", p);

      a_port_unoffered_declined :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !share_valid_o[p] && !joined[p] |-> (accepted & port_slots[p]) == '0)
      else $error("share of port %0d kept without an offer", p);

      a_port_joins_offered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) joined[p] |-> $onehot(
          joins[p]
      ) && (share_valid_o & joins[p]) != '0)
      else $error("port %0d joins no offered port", p);
    end
  end else begin : gen_no_share_checks
    logic unused_checks;
    assign unused_checks = ^{clk_i, rst_ni};
  end

endmodule
