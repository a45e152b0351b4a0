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
    input logic [W-1:0] byp_here_i,
    input logic [PregBits-1:0] value_outside_i,  // bypass value from outside the group
    output logic [W-1:0] allocated_o,  // takes a register without a decline

    // Late
    input logic [W-1:0] declined_i,
    output logic [W-1:0] takes_o,  // ordinary µops in the final outcome
    output logic [PregBits-1:0] value_final_o,
    output logic [W-1:0][Operands-1:0][PregBits-1:0] operand_preg_o,
    output logic [W-1:0][PregBits-1:0] dest_preg_o,
    output logic [W-1:0][PregBits-1:0] alloc_final_o  // the register each slot takes after declines
);

  // Only the slots, move state and value selects are read here.
  logic unused_fields;
  assign unused_fields = ^{group_i, byp_i};

  // LIST CANDIDATES
  // Slot i takes window[rank + d], where d counts the declined shares of
  // its class below it. Every d is selected here from registered state, so
  // the decline only picks one candidate at the end.
  logic [W-1:0][W-1:0][PregBits-1:0] list_pick;  // [slot][d]
  logic [W-1:0][W-1:0]               same_class;  // [slot][older slot]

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
      for (int k = 0; k < W; k++) begin
        same_class[i][k] = (k < i) & (group_i.slot[k].rd_fp == group_i.slot[i].rd_fp);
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

  // BYPASS VALUE
  // The candidates for every shift are picked before the declines.
  logic [       W-1:0][PregBits-1:0] value_pick;  // [d]
  logic [       W-1:0]               value_shift;
  logic [PregBits-1:0]               value_final;

  always_comb begin
    for (int d = 0; d < W; d++) begin
      value_pick[d]  = '0;
      value_shift[d] = 1'b0;
      for (int k = 0; k < W; k++) begin
        value_pick[d]  = value_pick[d] | (list_pick[k][d] & {PregBits{byp_i.pick_slot[k]}});
        value_shift[d] = value_shift[d] | (shift[k][d] & byp_i.pick_slot[k]);
      end
    end
    value_final = value_outside_i;
    for (int d = 0; d < W; d++) begin
      value_final = value_final | (value_pick[d] & {PregBits{value_shift[d]}});
    end
  end

  assign value_final_o = value_final;

  // R2 OPERAND SELECT
  // Links only name slots that take a register, a zero idiom or the bypass,
  // because R1 follows every kept move to its root. An operand that passed
  // a declined move reads the youngest such move's new register. Each
  // operand is one AND-OR over the final registers of the slots, the bypass
  // value and its early root, with selects made from the declines.
  logic [W-1:0]                             kept_byp;
  logic [W-1:0][Operands-1:0][       W-1:0] pick_alloc;
  logic [W-1:0][Operands-1:0]               pick_value;
  logic [W-1:0][Operands-1:0]               pick_early;
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_early;

  assign kept_byp = byp_here_i & ~declined_i;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        operand_sel_t         operand;
        logic         [W-1:0] link_hot;
        logic         [W-1:0] passed;
        logic         [W-1:0] youngest;
        logic                 passed_any;

        operand = group_i.slot[i].operand[j];
        operand_early[i][j] = operand.map_preg;
        for (int k = 0; k < W; k++) begin
          link_hot[k] = operand.link & (operand.slot == SlotBits'(k));
          if (operand.last && operand.slot == SlotBits'(k)) begin
            operand_early[i][j] = last_preg_i[k];
          end
        end

        passed = move_i.slot[i].chain[j] & declined_i;
        for (int k = 0; k < W; k++) begin
          youngest[k] = passed[k];
          for (int m = k + 1; m < W; m++) begin
            youngest[k] &= ~passed[m];
          end
        end
        passed_any = passed != '0;

        pick_alloc[i][j] = youngest | ({W{~passed_any}} & link_hot & takes_o);
        pick_value[i][j] = ~passed_any & ((link_hot & kept_byp) != '0);
        pick_early[i][j] = ~passed_any & ~operand.link;

        operand_preg_o[i][j] = (value_final & {PregBits{pick_value[i][j]}})
                             | (operand_early[i][j] & {PregBits{pick_early[i][j]}});
        for (int k = 0; k < W; k++) begin
          operand_preg_o[i][j] |= alloc_final[k] & {PregBits{pick_alloc[i][j][k]}};
        end
      end
    end
  end

  // DESTINATIONS
  // A kept move takes its source's register. The same selects are used, so
  // the destination does not wait for the operand. Only accepted offers of a
  // new register use the tag, and for them the tag is the destination.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic [         1:0] source;  // rs1 or rs2
      logic                kept_move;
      logic [       W-1:0] dest_alloc;
      logic                dest_value;
      logic                dest_early;
      logic [PregBits-1:0] early;

      source     = {1'b0, move_i.slot[i].source};
      kept_move  = move_i.slot[i].elim & ~declined_i[i];
      dest_alloc = {W{kept_move}} & pick_alloc[i][source];
      dest_alloc[i] |= takes_o[i];
      dest_value     = (kept_move & pick_value[i][source]) | kept_byp[i];
      dest_early     = kept_move & pick_early[i][source];
      early          = operand_early[i][source];

      dest_preg_o[i] = (value_final & {PregBits{dest_value}}) | (early & {PregBits{dest_early}});
      for (int k = 0; k < W; k++) begin
        dest_preg_o[i] |= alloc_final[k] & {PregBits{dest_alloc[k]}};
      end
    end
  end

  assign alloc_final_o = alloc_final;

endmodule
