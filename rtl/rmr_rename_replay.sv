// Replay form of a group in R2 after a decline.
module rmr_rename_replay
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_byp_t   = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg)
) (
    input stage_group_t         group_i,
    input stage_move_t          move_i,
    input stage_byp_t           byp_i,
    input logic         [W-1:0] declined_i,
    input logic         [W-1:0] byp_here_i,  // the kept bypass, one-hot

    output stage_group_t replay_group_o,
    output stage_move_t  replay_move_o,
    output stage_byp_t   replay_byp_o
);

  localparam int unsigned Operands = 4;  // rs1, rs2, rs3 and the old destination

  // Declined moves take registers, and every later slot of their list
  // moves up in the same window. An operand that passed a declined move
  // reads the youngest such move's new register.
  logic [W:0][        W+1:0] int_below;  // bit n: at least n integer allocations below
  logic [W:0][        W+1:0] fp_below;
  logic [W:0][CountBits-1:0] int_before;
  logic [W:0][CountBits-1:0] fp_before;

  always_comb begin
    replay_group_o = group_i;
    replay_move_o  = move_i;
    replay_byp_o   = byp_i;
    if ((declined_i & byp_here_i) != '0) begin
      replay_byp_o.elim  = 1'b0;
      replay_byp_o.share = 1'b0;
    end
    for (int i = 0; i < W; i++) begin
      if (declined_i[i]) begin
        replay_move_o.slot[i].elim       = 1'b0;
        replay_move_o.slot[i].share      = 1'b0;
        replay_group_o.slot[i].alloc_int = ~group_i.slot[i].rd_fp;
        replay_group_o.slot[i].alloc_fp  = group_i.slot[i].rd_fp;
      end
    end

    // Counts as thermometers, as in R1, because the declines come late
    for (int i = 0; i <= W; i++) begin
      int_below[i]    = '0;
      fp_below[i]     = '0;
      int_below[i][0] = 1'b1;
      fp_below[i][0]  = 1'b1;
      for (int k = 0; k < i; k++) begin
        for (int n = W; n > 0; n--) begin
          int_below[i][n] = int_below[i][n] | (int_below[i][n-1] & replay_group_o.slot[k].alloc_int);
          fp_below[i][n]  = fp_below[i][n] | (fp_below[i][n-1] & replay_group_o.slot[k].alloc_fp);
        end
      end

      int_before[i] = '0;
      fp_before[i]  = '0;
      for (int n = 1; n <= W; n++) begin
        if (int_below[i][n] && !int_below[i][n+1]) begin
          int_before[i] |= CountBits'(n);
        end
        if (fp_below[i][n] && !fp_below[i][n+1]) begin
          fp_before[i] |= CountBits'(n);
        end
      end
    end

    for (int i = 0; i < W; i++) begin
      replay_group_o.slot[i].rank = replay_group_o.slot[i].alloc_fp ? SlotBits'(fp_before[i])
                                                                    : SlotBits'(int_before[i]);
    end
    replay_group_o.int_pops = int_before[W];
    replay_group_o.fp_pops  = fp_before[W];

    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        logic [W-1:0] passed;
        passed = move_i.slot[i].chain[j] & declined_i;
        if (passed != '0) begin
          replay_group_o.slot[i].operand[j].link = 1'b1;
          replay_group_o.slot[i].operand[j].last = 1'b0;
          replay_move_o.slot[i].chain[j]         = '0;
          for (int k = 0; k < W; k++) begin
            if (passed[k]) begin
              replay_group_o.slot[i].operand[j].slot = SlotBits'(k);
            end
          end
        end
      end
    end
  end

endmodule
