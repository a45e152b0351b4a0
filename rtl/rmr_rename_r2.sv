// Register assignment in R2 of the rename pipeline, before and after the declines.
module rmr_rename_r2
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_byp_t   = logic,
    parameter  type         operand_sel_t = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned Operands      = 4,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg)
) (
    input stage_group_t                       group_i,
    input stage_move_t                        move_i,
    input stage_byp_t                         byp_i,
    input logic         [W-1:0][PregBits-1:0] int_window_i,
    input logic         [W-1:0][PregBits-1:0] fp_window_i,
    input logic         [W-1:0][PregBits-1:0] last_preg_i,

    // Early
    output logic [       W-1:0]               allocated_o,   // takes a register without a decline
    output logic [       W-1:0][PregBits-1:0] root_early_o,  // the source of each move
    output logic [PregBits-1:0]               value_alloc_o,

    // Late
    input logic [W-1:0] byp_here_i,
    input logic [W-1:0] through_i,
    input logic [W-1:0] declined_i,
    input logic [PregBits-1:0] value_final_i,
    output logic [W-1:0] takes_o,  // ordinary µops in the final outcome
    output logic [PregBits-1:0] value_final_alloc_o,
    output logic [W-1:0][Operands-1:0][PregBits-1:0] operand_preg_o,
    output logic [W-1:0][PregBits-1:0] dest_preg_o,
    output logic [W-1:0][PregBits-1:0] share_tag_o
);

  // Only the slots, move state and value selects are read here.
  logic unused_fields;
  assign unused_fields = ^{group_i, byp_i};

  // LIST CANDIDATES
  // Slot i takes window[rank + d], where d counts the declined shares of
  // its class below it. Every d is selected here from registered state, so
  // the decline only picks one candidate at the end.
  logic [W-1:0][       W-1:0][PregBits-1:0] list_pick;  // [slot][d]
  logic [W-1:0][PregBits-1:0]               alloc_early;  // d of zero, for the buffer match
  logic [W-1:0][       W-1:0]               same_class;  // [slot][older slot]

  always_comb begin
    for (int i = 0; i < W; i++) begin
      allocated_o[i] = group_i.slot[i].alloc_int | group_i.slot[i].alloc_fp;
      for (int d = 0; d < W; d++) begin
        list_pick[i][d] = '0;
        for (int k = 0; k < W; k++) begin
          if (32'(group_i.slot[i].rank) + d == k) begin
            list_pick[i][d] = group_i.slot[i].rd_fp ? fp_window_i[k] : int_window_i[k];
          end
        end
      end
      alloc_early[i] = allocated_o[i] ? list_pick[i][0] : '0;
      for (int k = 0; k < W; k++) begin
        same_class[i][k] = (k < i) & (group_i.slot[k].rd_fp == group_i.slot[i].rd_fp);
      end
    end
  end

  // EARLY SOURCES OF THE MOVES
  // The buffer groups and matches on the registers ranked in R1. A register
  // from the list never matches an entry, and distinct slots take distinct
  // ones, so the late re-rank cannot change a match.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      operand_sel_t source;
      source = move_i.slot[i].source ? group_i.slot[i].operand[1] : group_i.slot[i].operand[0];
      root_early_o[i] = source.map_preg;
      for (int k = 0; k < W; k++) begin
        if (source.slot == SlotBits'(k)) begin
          if (source.link) begin
            root_early_o[i] = alloc_early[k];
          end else if (source.last) begin
            root_early_o[i] = last_preg_i[k];
          end
        end
      end
    end
  end

  assign takes_o = allocated_o | declined_i;

  // LATE RE-RANK
  logic [W-1:0][       W-1:0] shift;  // [slot][d], one-hot
  logic [W-1:0][PregBits-1:0] alloc_final;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic [W:0] below;  // bit n: at least n declines of the class below
      below    = '0;
      below[0] = 1'b1;
      for (int k = 0; k < W; k++) begin
        if (same_class[i][k]) begin
          for (int n = W; n > 0; n--) begin
            below[n] = below[n] | (below[n-1] & declined_i[k]);
          end
        end
      end
      alloc_final[i] = '0;
      for (int d = 0; d < W; d++) begin
        shift[i][d]    = below[d] & ~below[d+1];
        alloc_final[i] = alloc_final[i] | (list_pick[i][d] & {PregBits{shift[i][d]}});
      end
    end
  end

  always_comb begin
    value_alloc_o       = '0;
    value_final_alloc_o = '0;
    for (int k = 0; k < W; k++) begin
      value_alloc_o = value_alloc_o | (alloc_early[k] & {PregBits{byp_i.pick_slot[k]}});
      value_final_alloc_o = value_final_alloc_o | (alloc_final[k] & {PregBits{byp_i.pick_slot[k]}});
    end
  end

  // R2 OPERAND SELECT
  // Links only name slots that take a register, a zero idiom or the bypass,
  // because R1 follows every kept move to its root. An operand that passed
  // a declined_i move reads the youngest such move's new register.
  logic [W-1:0][PregBits-1:0]               link_preg;  // final register that a link reads
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_root;

  always_comb begin
    for (int k = 0; k < W; k++) begin
      if (byp_here_i[k] && !declined_i[k]) begin
        link_preg[k] = value_final_i;
      end else begin
        link_preg[k] = takes_o[k] ? alloc_final[k] : '0;
      end
    end

    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        logic [W-1:0] passed;
        operand_root[i][j] = group_i.slot[i].operand[j].map_preg;
        for (int k = 0; k < W; k++) begin
          if (group_i.slot[i].operand[j].slot == SlotBits'(k)) begin
            if (group_i.slot[i].operand[j].link) begin
              operand_root[i][j] = link_preg[k];
            end else if (group_i.slot[i].operand[j].last) begin
              operand_root[i][j] = last_preg_i[k];
            end
          end
        end

        passed = move_i.slot[i].chain[j] & declined_i;
        operand_preg_o[i][j] = operand_root[i][j];
        for (int k = 0; k < W; k++) begin
          if (passed[k]) begin
            operand_preg_o[i][j] = alloc_final[k];
          end
        end
      end

      if (takes_o[i]) begin
        dest_preg_o[i] = alloc_final[i];
      end else if (move_i.slot[i].elim) begin
        dest_preg_o[i] = move_i.slot[i].source ? operand_preg_o[i][1] : operand_preg_o[i][0];
      end else if (byp_here_i[i]) begin
        dest_preg_o[i] = value_final_i;
      end else begin
        dest_preg_o[i] = '0;
      end

      // Only accepted offers of a new register use the tag
      share_tag_o[i] = through_i[i] || byp_here_i[i] ? value_final_i
                     : move_i.slot[i].source ? operand_root[i][1] : operand_root[i][0];
    end
  end

endmodule
