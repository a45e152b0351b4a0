// R1 of the rename pipeline: operand pointers, move chains and share ports.
module rmr_rename_r1
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         decode_req_t  = logic,
    parameter  type         dec_slot_t    = logic,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_share_t = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned Ports         = 4 * W,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned ArchBits      = rmr_arch_bits(Cfg),
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg),
    localparam int unsigned K             = rmr_share_ports(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input decode_req_t         group_i,
    input dec_slot_t   [W-1:0] dec_i,

    output logic [Ports-1:0]               map_read_fp_o,
    output logic [Ports-1:0][ArchBits-1:0] map_read_arch_o,
    input  logic [Ports-1:0][PregBits-1:0] map_read_preg_i,

    input logic r2_valid_i,
    input stage_group_t r2_group_i,
    input stage_move_t r2_move_i,
    input logic [W-1:0] r2_zero_i,  // other p0 results of R2

    // Final rs2 pointers, for a store that a bypass names in the group
    output logic [W-1:0] value_link_o,
    output logic [W-1:0] value_last_o,
    output logic [W-1:0][SlotBits-1:0] value_slot_o,
    output logic [W-1:0][PregBits-1:0] value_map_preg_o,
    output logic [W-1:0] value_zero_o,
    output logic bypass_fits_o,  // the predicted load's root gets a port
    input logic [W-1:0] predicted_i,  // the load with a confident prediction
    input logic [W-1:0] bypass_i,  // the load taking a value register
    input logic bypass_take_i,  // the same, for any slot
    input logic [SlotBits-1:0] load_slot_i,  // the load the bypass looks up

    output stage_group_t group_o,
    output stage_move_t  move_o,
    output stage_share_t share_o
);

  localparam int unsigned Operands = 4;  // rs1, rs2, rs3 and the old destination
  localparam int unsigned OldDest = 3;

  // MAP READS
  // The ports take the register fields as encoded, so the reads start
  // before the class decode. A port whose operand is absent reads a mapping
  // that is masked below.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < 3; j++) begin
        map_read_fp_o[Operands*i+j]   = dec_i[i].src_fp[j];
        map_read_arch_o[Operands*i+j] = dec_i[i].src[j];
      end
      map_read_fp_o[Operands*i+OldDest]   = dec_i[i].rd_fp;
      map_read_arch_o[Operands*i+OldDest] = dec_i[i].rd;
    end
  end

  // DIRECT POINTERS
  // A pointer into R2 is only taken when R2 completes in the same cycle, so
  // the last-group register holds its target when this group reaches R2.
  function automatic logic [SlotBits-1:0] encode(logic [W-1:0] one_hot);
    logic [SlotBits-1:0] slot;
    slot = '0;
    for (int m = 0; m < W; m++) begin
      if (one_hot[m]) begin
        slot |= SlotBits'(m);
      end
    end
    return slot;
  endfunction

  logic [W-1:0]                             writes;
  logic [W-1:0][Operands-1:0]               operand_valid;
  logic [W-1:0][Operands-1:0]               operand_fp;
  logic [W-1:0][Operands-1:0][ArchBits-1:0] operand_arch;
  logic [W-1:0][Operands-1:0][       W-1:0] writer;  // youngest older writer, one-hot
  logic [W-1:0][Operands-1:0]               operand_link;
  logic [W-1:0][Operands-1:0][SlotBits-1:0] operand_link_slot;
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_map_preg;
  logic [W-1:0]                             r2_writes;  // last writers of the group in R2
  logic [W-1:0]                             r2_x0;  // what an absent operand matches
  logic [W-1:0][Operands-1:0][       W-1:0] r2_match;
  logic [W-1:0][Operands-1:0]               direct_last;
  logic [W-1:0][Operands-1:0][SlotBits-1:0] direct_slot;

  always_comb begin
    for (int k = 0; k < W; k++) begin
      r2_writes[k] = r2_valid_i & r2_group_i.slot[k].rd_valid & r2_group_i.slot[k].last_writer;
      r2_x0[k]     = ~r2_group_i.slot[k].rd_fp & (r2_group_i.slot[k].rd == '0);
    end

    for (int i = 0; i < W; i++) begin
      writes[i] = dec_i[i].rd_valid;
      for (int j = 0; j < 3; j++) begin
        operand_valid[i][j] = dec_i[i].src_valid[j];
        operand_fp[i][j]    = dec_i[i].src_fp[j];
        operand_arch[i][j]  = dec_i[i].src[j];
        operand_link[i][j]  = dec_i[i].src_link[j];
        writer[i][j]        = dec_i[i].src_writer[j];
      end
      operand_valid[i][OldDest] = dec_i[i].rd_valid;
      operand_fp[i][OldDest]    = dec_i[i].rd_fp;
      operand_arch[i][OldDest]  = dec_i[i].rd;
      operand_link[i][OldDest]  = dec_i[i].old_link;
      writer[i][OldDest]        = dec_i[i].old_writer;

      for (int j = 0; j < Operands; j++) begin
        operand_link_slot[i][j] = encode(writer[i][j]);
        operand_map_preg[i][j]  = operand_valid[i][j] ? map_read_preg_i[Operands*i+j] : '0;

        // An absent operand is an integer x0 to the compare.
        for (int k = 0; k < W; k++) begin
          r2_match[i][j][k] = r2_writes[k] & (r2_group_i.slot[k].rd_fp == operand_fp[i][j])
                            & (operand_valid[i][j] ? r2_group_i.slot[k].rd == operand_arch[i][j]
                                                   : r2_x0[k]);
        end
        direct_last[i][j] = ~operand_link[i][j] & (r2_match[i][j] != '0);

        // The last writer of a register in R2 is unique, so an OR encodes it.
        direct_slot[i][j] = operand_link[i][j] ? operand_link_slot[i][j] : encode(r2_match[i][j]);
      end
    end
  end

  // P0 OPERANDS
  // The group in R2 completes in this cycle, and its p0 results are its
  // zero idioms, its unshared eliminated moves and a bypass of p0.
  logic [W-1:0][Operands-1:0] seen;  // written by the group in R2
  logic [W-1:0] zero_idioms;
  logic [W-1:0] r2_zero;  // slots of R2 whose result is p0
  logic [W-1:0][Operands-1:0] direct_zero;  // direct pointer reads p0

  always_comb begin
    for (int i = 0; i < W; i++) begin
      zero_idioms[i] = dec_i[i].zero_idiom;
      r2_zero[i] = r2_group_i.slot[i].zero_idiom | r2_zero_i[i]
                 | (r2_move_i.slot[i].elim & ~r2_move_i.slot[i].share);
    end

    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        seen[i][j] = r2_match[i][j] != '0;
        if (operand_link[i][j]) begin
          direct_zero[i][j] = (writer[i][j] & zero_idioms) != '0;
        end else if (seen[i][j]) begin
          direct_zero[i][j] = (r2_match[i][j] & r2_zero) != '0;
        end else begin
          direct_zero[i][j] = map_read_preg_i[Operands*i+j] == '0;
        end
        direct_zero[i][j] &= ~operand_fp[i][j];
      end
    end
  end

  // SHARE KEYS
  // Shares of one root carry one key: a slot of the group, a slot of the group completing R2, or
  // an architectural register read from the map. The bypassed load is its own slot's root.
  logic [W-1:0]                             sharer;  // move that shares, or the bypassed load
  logic [W-1:0]                             move_sharer;
  logic [W-1:0]                             key_link;
  logic [W-1:0]                             key_last;
  logic [W-1:0][SlotBits-1:0]               key_slot;
  logic [W-1:0][ArchBits-1:0]               key_arch;
  logic [W-1:0]                             over;  // share of a root without a port
  logic [W-1:0]                             move_over;  // the same cut, counting the moves alone
  logic [W-1:0]                             over_taken;  // root numbered K or up if the bypass is taken
  logic [W-1:0]                             over_dropped;  // and if it is not
  logic [W-1:0]                             on_load;  // the predicted load or a move that reads it
  logic [W-1:0]                             value_zero;  // rs2 reads p0, for the bypass
  logic [W-1:0]                             load_reader;  // move whose root is the predicted load
  logic [W-1:0]                             load_dropped;  // the same, with the load not bypassed
  logic [W-1:0]                             cut_taken;  // cut at the ports if the bypass is taken
  logic [W-1:0]                             cut_dropped;  // and if it is not

  // FINAL POINTERS AND MOVES
  logic [W-1:0][Operands-1:0]               final_link;
  logic [W-1:0][Operands-1:0]               final_last;
  logic [W-1:0][Operands-1:0][SlotBits-1:0] final_slot;
  logic [W-1:0][Operands-1:0][PregBits-1:0] final_map_preg;
  logic [W-1:0]                             data_link;  // rs2 pointers cut by the moves alone
  logic [W-1:0]                             data_last;
  logic [W-1:0][SlotBits-1:0]               data_slot;
  logic [W-1:0]                             eliminated;
  logic [W-1:0]                             elim_taken;  // eliminated if the bypass is taken
  logic [W-1:0]                             elim_dropped;
  logic [W-1:0]                             elim_zero;  // eliminated onto p0, no register

  if (Cfg.MovElim) begin : gen_chain
    logic [W-1:0] candidate;
    logic [W-1:0][1:0] source;  // one-hot rs1 or rs2
    logic [W-1:0][Operands-1:0][W-1:0] hop;  // first move on the way
    logic [W-1:0] terminal;  // move whose source is no move
    logic [W-1:0][W-1:0] reach;  // moves behind a move's source
    logic [W-1:0][W-1:0] reach_next;
    logic [W-1:0][Operands-1:0][W-1:0] chain;  // moves passed through, all kept
    logic [W-1:0][Operands-1:0][W-1:0] deepest;  // oldest move of the chain
    logic [W-1:0][Operands-1:0] root_link;
    logic [W-1:0][Operands-1:0] root_last;
    logic [W-1:0][Operands-1:0][SlotBits-1:0] root_slot;
    logic [W-1:0][Operands-1:0][PregBits-1:0] root_map_preg;
    logic [W-1:0][Operands-1:0][ArchBits-1:0] root_arch;
    logic [W-1:0][Operands-1:0] root_zero;
    logic [W-1:0] source_zero;  // direct source reads p0
    logic [W-1:0] move_zero;  // root of the move is p0
    logic [W-1:0] stop_taken;  // moves that stop a chain if the bypass is taken
    logic [W-1:0] stop_dropped;  // and if it is not

    // Full chains
    // The hops between moves are closed by squaring, so the depth grows
    // with the log of the width and not with the chain length. A chain is
    // one hop and the closure behind it, so the closure needs W - 2 hops.
    always_comb begin
      for (int i = 0; i < W; i++) begin
        candidate[i] = dec_i[i].move;
        source[i]    = dec_i[i].move_src ? 2'b10 : 2'b01;
      end

      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < Operands; j++) begin
          hop[i][j] = writer[i][j] & candidate;
        end
        reach[i]    = candidate[i] ? (source[i][1] ? hop[i][1] : hop[i][0]) : '0;
        terminal[i] = candidate[i] & (reach[i] == '0);
      end

      for (int step = 1; step + 2 < W; step = step * 2) begin
        reach_next = reach;
        for (int i = 0; i < W; i++) begin
          for (int m = 0; m < W; m++) begin
            if (reach[i][m]) begin
              reach_next[i] |= reach[m];
            end
          end
        end
        reach = reach_next;
      end

      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < Operands; j++) begin
          chain[i][j] = hop[i][j];
          for (int m = 0; m < W; m++) begin
            if (hop[i][j][m]) begin
              chain[i][j] |= reach[m];
            end
          end
          deepest[i][j] = chain[i][j] & terminal;
        end
      end
    end

    // Roots of the full chains
    // The root is the direct pointer of the deepest move's source, so the
    // late map data passes a single select.
    always_comb begin
      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < Operands; j++) begin
          if (chain[i][j] == '0) begin
            root_link[i][j]     = operand_link[i][j];
            root_last[i][j]     = direct_last[i][j];
            root_slot[i][j]     = direct_slot[i][j];
            root_map_preg[i][j] = operand_map_preg[i][j];
            root_arch[i][j]     = operand_valid[i][j] ? operand_arch[i][j] : '0;
            root_zero[i][j]     = direct_zero[i][j];
          end else begin
            root_link[i][j]     = 1'b0;
            root_last[i][j]     = 1'b0;
            root_slot[i][j]     = '0;
            root_map_preg[i][j] = '0;
            root_arch[i][j]     = '0;
            root_zero[i][j]     = 1'b0;
            for (int m = 0; m < W; m++) begin
              for (int s = 0; s < 2; s++) begin
                if (deepest[i][j][m] && source[m][s]) begin
                  root_link[i][j] |= operand_link[m][s];
                  root_last[i][j] |= direct_last[m][s];
                  root_slot[i][j] |= direct_slot[m][s];
                  root_map_preg[i][j] |= map_read_preg_i[Operands*m+s];
                  root_arch[i][j] |= operand_arch[m][s];
                  root_zero[i][j] |= direct_zero[m][s];
                end
              end
            end
          end
        end
      end
    end

    // p0 roots of the moves
    always_comb begin
      for (int i = 0; i < W; i++) begin
        source_zero[i] = source[i][1] ? direct_zero[i][1] : direct_zero[i][0];
      end
      // Only the deepest move of a chain reads p0 directly, because the
      // others read a move and a move is never a zero idiom, so no terminal
      // bits are needed. An FP move never has p0 for its root.
      for (int i = 0; i < W; i++) begin
        move_zero[i] = source_zero[i];
        for (int m = 0; m < W; m++) begin
          move_zero[i] |= (source[i][1] ? chain[i][1][m] : chain[i][0][m]) & source_zero[m];
        end
        move_zero[i] &= candidate[i] & ~dec_i[i].rd_fp;
      end
    end

    // Keys of the shares
    // The key is the direct pointer of the root, so a move whose root is the
    // predicted load carries that load's slot.
    always_comb begin
      for (int i = 0; i < W; i++) begin
        key_link[i] = 1'b0;
        key_last[i] = 1'b0;
        key_slot[i] = '0;
        key_arch[i] = '0;
        for (int s = 0; s < 2; s++) begin
          if (source[i][s]) begin
            key_link[i] = root_link[i][s];
            key_last[i] = root_last[i][s];
            key_slot[i] = root_slot[i][s];
            key_arch[i] = root_arch[i][s];
          end
        end
        move_sharer[i] = candidate[i] & ~move_zero[i];
      end
    end

    // A move that reads a predicted load which is not bypassed is renamed as an ordinary µop,
    // as when the load's producer leaves flight in R2. The bypass decision comes last, so the
    // outcome of every move is formed for both decisions and selected at the end.
    always_comb begin
      for (int i = 0; i < W; i++) begin
        load_reader[i] = 1'b0;
        for (int m = 0; m < W; m++) begin
          load_reader[i] |= move_sharer[i] & key_link[i] & (key_slot[i] == SlotBits'(m))
                          & predicted_i[m];
        end
      end
    end

    assign load_dropped = load_reader & {W{~bypass_take_i}};
    assign elim_taken   = candidate & ~cut_taken;
    assign elim_dropped = candidate & ~cut_dropped & ~load_reader;
    assign eliminated   = bypass_take_i ? elim_taken : elim_dropped;

    // A move whose root is p0 makes no share, so it is never cut
    assign elim_zero    = candidate & move_zero;

    always_comb begin
      for (int i = 0; i < W; i++) begin
        value_zero[i] = root_zero[i][1] & ((hop[i][1] & move_over) == '0);
      end
    end

    // Final pointers
    // A chain stops at a move declined for the ports, whose new register is
    // read. The port limit cuts whole roots, so the first hop is the only cut.
    // The moves that stop a chain are formed for both outcomes of the bypass,
    // as are the root selects that R2 decodes from the pointers, so the
    // decision only selects at the end.
    always_comb begin
      for (int m = 0; m < W; m++) begin
        stop_taken[m]   = ~on_load[m] & (move_sharer[m] | (Cfg.MemByp & predicted_i[m]))
                        & over_taken[m];
        stop_dropped[m] = (~on_load[m] & move_sharer[m] & ~load_reader[m] & over_dropped[m])
                        | load_reader[m];
      end
    end

    always_comb begin
      move_o = '0;
      for (int i = 0; i < W; i++) begin
        logic [W-1:0] pick_root_kept;
        logic [W-1:0] pick_last_kept;
        logic [W-1:0] pick_root_cut;
        logic         load_kept;
        logic         load_cut;
        logic         cut_source;
        int unsigned  s;

        for (int j = 0; j < Operands; j++) begin
          logic cut_first;

          cut_first = bypass_take_i ? (hop[i][j] & stop_taken) != '0
                                    : (hop[i][j] & stop_dropped) != '0;
          final_map_preg[i][j] = root_map_preg[i][j];
          if (cut_first) begin
            final_link[i][j] = 1'b1;
            final_last[i][j] = 1'b0;
            final_slot[i][j] = operand_link_slot[i][j];
          end else begin
            final_link[i][j] = root_link[i][j];
            final_last[i][j] = root_last[i][j];
            final_slot[i][j] = root_slot[i][j];
            move_o.slot[i].chain[j] = chain[i][j];
          end
        end

        // Root selects of the move's source, kept or cut
        s = dec_i[i].move_src ? 1 : 0;
        for (int k = 0; k < W; k++) begin
          pick_root_kept[k] = root_link[i][s] & (root_slot[i][s] == SlotBits'(k));
          pick_last_kept[k] = ~root_link[i][s] & root_last[i][s] & (root_slot[i][s] == SlotBits'(k));
          pick_root_cut[k]  = operand_link_slot[i][s] == SlotBits'(k);
        end
        load_kept  = root_link[i][s] & (root_slot[i][s] == load_slot_i);
        load_cut   = operand_link_slot[i][s] == load_slot_i;
        cut_source = bypass_take_i ? (hop[i][s] & stop_taken) != '0
                                   : (hop[i][s] & stop_dropped) != '0;

        move_o.slot[i].root_pick = cut_source ? pick_root_cut : pick_root_kept;
        move_o.slot[i].last_pick = cut_source ? '0 : pick_last_kept;
        move_o.slot[i].on_load   = cut_source ? load_cut : load_kept;
        move_o.slot[i].elim      = eliminated[i];
        move_o.slot[i].share     = eliminated[i] & ~move_zero[i];
        move_o.slot[i].source    = dec_i[i].move_src;
        move_o.slot[i].ports     = over[i] & candidate[i];
      end
    end

    // The rs2 pointers with the chain cut by the moves alone, for a store
    // that a bypass names. Only moves older than the load lie on its chain.
    always_comb begin
      for (int i = 0; i < W; i++) begin
        if ((hop[i][1] & move_over) != '0) begin
          data_link[i] = 1'b1;
          data_last[i] = 1'b0;
          data_slot[i] = operand_link_slot[i][1];
        end else begin
          data_link[i] = root_link[i][1];
          data_last[i] = root_last[i][1];
          data_slot[i] = root_slot[i][1];
        end
      end
    end

  end else begin : gen_direct
    always_comb begin
      for (int i = 0; i < W; i++) begin
        for (int j = 0; j < Operands; j++) begin
          final_link[i][j]     = operand_link[i][j];
          final_last[i][j]     = direct_last[i][j];
          final_slot[i][j]     = direct_slot[i][j];
          final_map_preg[i][j] = operand_map_preg[i][j];
        end
        key_link[i] = 1'b0;
        key_last[i] = 1'b0;
        key_slot[i] = '0;
        key_arch[i] = '0;
        data_link[i] = operand_link[i][1];
        data_last[i] = direct_last[i][1];
        data_slot[i] = direct_slot[i][1];
      end
      move_sharer = '0;
      move_o      = '0;
    end

    assign eliminated   = '0;
    assign elim_taken   = '0;
    assign elim_dropped = '0;
    assign elim_zero    = '0;
    assign load_reader  = '0;
    assign load_dropped = '0;

    always_comb begin
      for (int i = 0; i < W; i++) begin
        value_zero[i] = direct_zero[i][1];
      end
    end

    logic unused_inputs;
    assign unused_inputs = ^{r2_move_i, predicted_i, over, move_over, cut_taken, cut_dropped,
                             over_taken, over_dropped, on_load, load_slot_i};
  end

  // ROOT NUMBERS AND PORTS
  // Roots are numbered in slot order of their first share. Those numbered K
  // and up get no port, and their shares are renamed as ordinary µops. The
  // bypass is the first share of its root, because every move that reads
  // the load is younger, and it is taken only when its root gets a port or
  // its value is p0. A bypass of p0 and the moves that read it make no share,
  // so their root is never cut.
  logic [W-1:0][        W-1:0] move_same;  // [i][m], an older move m of the same root
  logic [W-1:0]                first;
  logic [W-1:0]                move_first;
  logic [W-1:0][CountBits-1:0] move_number;
  logic [W-1:0][CountBits-1:0] root_number;
  logic [W-1:0][CountBits-1:0] root_rank;  // from 1, in slot order

  assign sharer = (move_sharer & ~load_dropped) | (bypass_i & {W{Cfg.MemByp}});

  // The moves' own keys, without the load's, give the fit of the bypass,
  // which the load's key then depends on.
  function automatic logic same_key(logic link_a, logic last_a, logic [SlotBits-1:0] slot_a,
                                    logic [ArchBits-1:0] arch_a, logic link_b, logic last_b,
                                    logic [SlotBits-1:0] slot_b, logic [ArchBits-1:0] arch_b);
    return (link_a & link_b & (slot_a == slot_b)) | (last_a & last_b & (slot_a == slot_b))
         | (~link_a & ~last_a & ~link_b & ~last_b & (arch_a == arch_b));
  endfunction

  always_comb begin
    move_same = '0;
    for (int i = 0; i < W; i++) begin
      for (int m = 0; m < i; m++) begin
        move_same[i][m] = move_sharer[i] & move_sharer[m] & (dec_i[m].rd_fp == dec_i[i].rd_fp)
                        & same_key(
          key_link[i],
          key_last[i],
          key_slot[i],
          key_arch[i],
          key_link[m],
          key_last[m],
          key_slot[m],
          key_arch[m]
        );
      end
      move_first[i] = move_sharer[i] & (move_same[i] == '0);
    end
    for (int i = 0; i < W; i++) begin
      move_number[i] = '0;
      for (int m = 0; m < i; m++) begin
        move_number[i] += CountBits'(move_first[m]);
      end
    end
    for (int i = 0; i < W; i++) begin
      logic [CountBits-1:0] number;
      number = move_number[i];
      for (int m = 0; m < i; m++) begin
        if (move_same[i][m] & move_first[m]) begin
          number = move_number[m];
        end
      end
      move_over[i] = move_sharer[i] & (32'(number) >= K);
    end
  end

  // A move that reads the bypassed load joins the load's root. The bypass
  // decision comes last, so every number, rank and cut is formed from the
  // moves alone for both outcomes, and the decision selects one at the end.
  // A taken bypass adds its load as a root of its own, in place of the root
  // that the moves reading the load form among the moves alone. Without it
  // those moves make no share. A taken bypass always fits or is p0, so the
  // shares of the load's root are never cut.
  logic [W-1:0][W-1:0]         root_first;  // [i][m]: m is the first move of i's root
  logic [W-1:0]                reader;  // a move that reads the predicted load
  logic [W-1:0]                reader_first;
  logic [W-1:0]                load_below;  // the predicted load is below the root's first move
  logic [W-1:0]                reader_below;  // so is the first move that reads the load
  logic [W-1:0][CountBits-1:0] number_moves;  // the root's number among the moves alone
  logic [W-1:0][CountBits-1:0] number_taken;
  logic [W-1:0][CountBits-1:0] number_dropped;
  logic [CountBits-1:0]        load_number;
  logic [W-1:0][CountBits-1:0] reader_rank;  // readers of the load below the slot, from 1

  always_comb begin
    for (int i = 0; i < W; i++) begin
      reader[i] = 1'b0;
      for (int m = 0; m < i; m++) begin
        reader[i] |= move_sharer[i] & predicted_i[m] & (dec_i[m].rd_fp == dec_i[i].rd_fp)
                   & key_link[i] & (key_slot[i] == SlotBits'(m));
      end
      on_load[i]      = predicted_i[i] | reader[i];
      reader_first[i] = reader[i] & move_first[i];
    end

    load_number = '0;
    for (int m = 0; m < W; m++) begin
      load_number |= move_number[m] & {CountBits{predicted_i[m]}};
    end

    for (int i = 0; i < W; i++) begin
      root_first[i] = move_first[i] ? W'(1 << i) : '0;
      for (int m = 0; m < i; m++) begin
        root_first[i][m] = move_same[i][m] & move_first[m];
      end
      number_moves[i] = '0;
      load_below[i]   = 1'b0;
      reader_below[i] = 1'b0;
      for (int m = 0; m < W; m++) begin
        if (root_first[i][m]) begin
          number_moves[i] = move_number[m];
          for (int b = 0; b < m; b++) begin
            load_below[i] |= predicted_i[b];
            reader_below[i] |= reader_first[b];
          end
        end
      end
      number_taken[i]   = number_moves[i] + CountBits'(load_below[i] && !reader_below[i]);
      number_dropped[i] = number_moves[i] - CountBits'(reader_below[i]);
      over_taken[i]     = 32'(number_taken[i]) >= K;
      over_dropped[i]   = 32'(number_dropped[i]) >= K;

      reader_rank[i] = CountBits'(1);
      for (int m = 0; m < i; m++) begin
        reader_rank[i] += CountBits'(reader[m]);
      end
    end

    for (int i = 0; i < W; i++) begin
      if (on_load[i]) begin
        first[i]       = sharer[i] & predicted_i[i];
        root_number[i] = load_number;
        root_rank[i]   = predicted_i[i] ? CountBits'(1) : reader_rank[i] + CountBits'(1);
        over[i]        = 1'b0;
      end else begin
        first[i]       = sharer[i] & move_first[i];
        root_number[i] = bypass_take_i ? number_taken[i] : number_dropped[i];
        root_rank[i]   = CountBits'(1);
        for (int m = 0; m < i; m++) begin
          root_rank[i] += CountBits'(move_same[i][m]);
        end
        over[i] = sharer[i] & (bypass_take_i ? over_taken[i] : over_dropped[i]);
      end
      cut_taken[i]   = move_sharer[i] & ~on_load[i] & over_taken[i];
      cut_dropped[i] = move_sharer[i] & ~load_reader[i] & over_dropped[i];
    end
  end

  // Only moves below the load come before it, so the fit reads their firsts.
  // K of them are found by a sort and not by the count, which keeps the
  // adders off the bypass decision.
  always_comb begin
    bypass_fits_o = 1'b1;
    for (int i = 0; i < W; i++) begin
      logic [W-1:0] below;
      logic [W-1:0] sorted;
      for (int k = 0; k < W; k++) begin
        below[k] = k < i;
      end
      sorted = W'(rmr_sort_ones(RmrSortBits'(move_first & below), W));
      if (predicted_i[i] && sorted[K-1]) begin
        bypass_fits_o = 1'b0;
      end
    end
  end

  // BYPASS VALUE POINTERS
  // A store that a bypass names is older than the load, so the moves on
  // its chain are older too and are cut alike whether the bypass is taken
  // or not. The pointers and the p0 test take the cut of the moves alone,
  // which keeps the bypass decision off its own input.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      value_link_o[i]     = data_link[i];
      value_last_o[i]     = data_last[i];
      value_slot_o[i]     = data_slot[i];
      value_map_preg_o[i] = final_map_preg[i][1];
      value_zero_o[i]     = value_zero[i];
    end
  end

  // ALLOCATION ORDER
  // The counts below each slot are summed as adder trees of full adders,
  // because the moves that allocate are known late in R1.
  function automatic logic [CountBits-1:0] count_ones(logic [W-1:0] bits);
    logic [W+1:0] padded;
    logic [CountBits-1:0] count;
    padded = {2'b00, bits};
    count  = '0;
    for (int g = 0; g < W; g += 3) begin
      count += CountBits'(2'(padded[g]) + 2'(padded[g+1]) + 2'(padded[g+2]));
    end
    return count;
  endfunction

  logic [W-1:0]                alloc_int;
  logic [W-1:0]                alloc_fp;
  logic [W-1:0]                alloc_int_taken;  // with the bypass taken
  logic [W-1:0]                alloc_fp_taken;
  logic [W-1:0]                alloc_int_dropped;  // and without it
  logic [W-1:0]                alloc_fp_dropped;
  logic [  W:0][CountBits-1:0] int_taken_below;  // integer allocations of slots below
  logic [  W:0][CountBits-1:0] fp_taken_below;
  logic [  W:0][CountBits-1:0] int_dropped_below;
  logic [  W:0][CountBits-1:0] fp_dropped_below;
  logic [W-1:0]                snap_branch;
  logic [W-1:0]                fp_dest;
  logic [W-1:0]                snap_first;

  always_comb begin
    // The counts are made for both decisions on the bypass, which selects
    // between them behind it.
    for (int i = 0; i < W; i++) begin
      alloc_int_taken[i] = writes[i] & ~dec_i[i].rd_fp & ~dec_i[i].zero_idiom & ~elim_taken[i]
                         & ~predicted_i[i];
      alloc_fp_taken[i] = writes[i] & dec_i[i].rd_fp & ~elim_taken[i] & ~predicted_i[i];
      alloc_int_dropped[i] = writes[i] & ~dec_i[i].rd_fp & ~dec_i[i].zero_idiom & ~elim_dropped[i];
      alloc_fp_dropped[i] = writes[i] & dec_i[i].rd_fp & ~elim_dropped[i];
      alloc_int[i] = bypass_take_i ? alloc_int_taken[i] : alloc_int_dropped[i];
      alloc_fp[i] = bypass_take_i ? alloc_fp_taken[i] : alloc_fp_dropped[i];
      snap_branch[i] = dec_i[i].valid & dec_i[i].branch & group_i.slot[i].low_conf;
      fp_dest[i] = dec_i[i].rd_fp;
    end

    for (int i = 0; i <= W; i++) begin
      logic [W-1:0] below;
      for (int k = 0; k < W; k++) begin
        below[k] = k < i;
      end
      int_taken_below[i] = count_ones(alloc_int_taken & below);
      fp_taken_below[i] = count_ones(alloc_fp_taken & below);
      int_dropped_below[i] = count_ones(alloc_int_dropped & below);
      fp_dropped_below[i] = count_ones(alloc_fp_dropped & below);
    end

    for (int i = 0; i < W; i++) begin
      snap_first[i] = snap_branch[i];
      for (int k = 0; k < i; k++) begin
        snap_first[i] = snap_first[i] & ~snap_branch[k];
      end
    end
  end

  // PORT FIELDS
  always_comb begin
    share_o = '0;
    for (int i = 0; i < W; i++) begin
      for (int r = 0; r < W; r++) begin
        share_o.slot[i].rank[r] = sharer[i] & (root_rank[i] == CountBits'(r + 1));
      end
      for (int p = 0; p < K; p++) begin
        share_o.slot[i].port[p] = sharer[i] & ~over[i] & (root_number[i] == CountBits'(p));
      end
      share_o.slot[i].first  = first[i] & ~over[i];
      share_o.slot[i].bypass = bypass_i[i] & ~over[i];
    end
  end


  // RESULT
  function automatic rmr_log_mem_e log_mem(rmr_mem_e mem, logic has_dest);
    case (mem)
      RmrMemLd:         return has_dest ? RmrLogMemLoad : RmrLogMemNone;
      RmrMemFld:        return RmrLogMemLoad;
      RmrMemSd:         return RmrLogMemStore;
      RmrMemFsd:        return RmrLogMemStore;
      RmrMemStoreOther: return RmrLogMemStoreOther;
      default:          return RmrLogMemNone;
    endcase
  endfunction

  logic unused_fields;
  assign unused_fields = ^{group_i.history, r2_group_i.length, r2_group_i.int_pops, r2_group_i.fp_pops,
                           r2_group_i.int_takes, r2_group_i.fp_takes,
                           r2_group_i.snap_want, r2_group_i.snap_slot};

  always_comb begin
    group_o = '0;
    for (int i = 0; i < W; i++) begin
      group_o.slot[i].valid = dec_i[i].valid;
      group_o.slot[i].rd_valid = writes[i];
      group_o.slot[i].rd_fp = dec_i[i].rd_fp;
      group_o.slot[i].rd = dec_i[i].rd_valid ? dec_i[i].rd : '0;
      group_o.slot[i].last_writer = dec_i[i].last_writer;
      group_o.slot[i].alloc_int = alloc_int[i];
      group_o.slot[i].alloc_fp = alloc_fp[i];
      // A share ranks like an allocation, for the case it is declined
      group_o.slot[i].rank = SlotBits'(dec_i[i].rd_fp
          ? (bypass_take_i ? fp_taken_below[i] : fp_dropped_below[i])
          : (bypass_take_i ? int_taken_below[i] : int_dropped_below[i]));
      group_o.slot[i].src_valid = dec_i[i].src_valid;
      group_o.slot[i].src_fp = dec_i[i].src_fp;
      group_o.slot[i].zero_idiom = writes[i] & dec_i[i].zero_idiom;
      group_o.slot[i].move = writes[i] & dec_i[i].move;
      if (Cfg.MemByp) begin
        group_o.slot[i].mem = log_mem(dec_i[i].mem, writes[i]);
        group_o.slot[i].value_fp = dec_i[i].mem inside {RmrMemSd, RmrMemFsd, RmrMemStoreOther}
                                 ? dec_i[i].src_fp[1] : dec_i[i].rd_fp;
      end
      group_o.slot[i].payload = group_i.slot[i].payload;

      for (int j = 0; j < Operands; j++) begin
        group_o.slot[i].operand[j].link     = final_link[i][j];
        group_o.slot[i].operand[j].last     = final_last[i][j];
        group_o.slot[i].operand[j].slot     = final_slot[i][j];
        group_o.slot[i].operand[j].map_preg = final_map_preg[i][j];
      end

      group_o.length = group_o.length + CountBits'(dec_i[i].valid);
      if (snap_first[i]) begin
        group_o.snap_want = 1'b1;
        group_o.snap_slot = SlotBits'(i);
      end
    end
    group_o.int_pops  = bypass_take_i ? int_taken_below[W] : int_dropped_below[W];
    group_o.fp_pops   = bypass_take_i ? fp_taken_below[W] : fp_dropped_below[W];

    // Registers the group may take: its allocations, every share that is
    // not eliminated onto p0, and the bypassed load with the moves through it
    group_o.int_takes = count_ones(writes & ~zero_idioms & ~fp_dest & ~elim_zero);
    group_o.fp_takes  = count_ones(writes & fp_dest);
  end

  // ASSERTIONS
  // The roots numbered in order over every share, the load's included, as
  // a reference for the numbers selected by the bypass decision above.
  logic [W-1:0][        W-1:0] check_same;  // [i][m]: an older share m of the same root
  logic [W-1:0]                check_first;
  logic [W-1:0][CountBits-1:0] check_below;  // firsts below the slot
  logic [W-1:0][CountBits-1:0] check_number;
  logic [W-1:0][CountBits-1:0] check_rank;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      check_same[i] = move_same[i];
      for (int m = 0; m < i; m++) begin
        check_same[i][m] |= move_sharer[i] & bypass_i[m] & Cfg.MemByp
                          & (dec_i[m].rd_fp == dec_i[i].rd_fp)
                          & key_link[i] & (key_slot[i] == SlotBits'(m));
      end
      check_first[i] = sharer[i] & (check_same[i] == '0);
    end
    for (int i = 0; i < W; i++) begin
      check_below[i] = '0;
      check_rank[i]  = CountBits'(1);
      for (int m = 0; m < i; m++) begin
        check_below[i] += CountBits'(check_first[m]);
        check_rank[i] += CountBits'(check_same[i][m]);
      end
    end
    for (int i = 0; i < W; i++) begin
      check_number[i] = check_first[i] ? check_below[i] : '0;
      for (int m = 0; m < i; m++) begin
        if (check_same[i][m] & check_first[m]) begin
          check_number[i] = check_below[m];
        end
      end
    end
  end

  for (genvar i = 0; i < W; i++) begin : gen_root_checks
    a_root_number :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sharer[i] |-> first[i] == check_first[i] && root_number[i] == check_number[i]
                    && root_rank[i] == check_rank[i])
    else $error("root number, rank or first share of slot %0d differs from the ordered count", i);

    // A taken bypass fits or is p0, so only the other roots are cut
    a_root_cut :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sharer[i] |-> over[i] == (!on_load[i] && 32'(check_number[i]) >= K))
    else $error("cut of slot %0d differs from its root's number", i);

    a_data_pointer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(predicted_i) >> (i + 1)) != 0
      |-> data_link[i] == final_link[i][1] && data_last[i] == final_last[i][1]
          && data_slot[i] == final_slot[i][1])
    else $error("rs2 pointer of slot %0d below the load depends on the bypass", i);

    a_fit_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      predicted_i[i] |-> bypass_fits_o == (32'(move_number[i]) < K))
    else $error("fit of the load in slot %0d differs from the count of roots below it", i);

    // The checks read the decode register, which holds no group before the first one loads
    a_move_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_i[0].valid |-> eliminated[i] == (Cfg.MovElim && dec_i[i].move && !over[i] && !load_dropped[i])
      && (!elim_zero[i] || eliminated[i]))
    else $error("outcome of move %0d differs from its cut", i);
  end

  if (Cfg.MovElim) begin : gen_pick_checks
    a_stops :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_i[0].valid
      |-> (over | load_dropped) == (bypass_take_i ? gen_chain.stop_taken : gen_chain.stop_dropped))
    else $error("moves that stop a chain differ from the cuts");

    for (genvar i = 0; i < W; i++) begin : gen_slot
      logic                link;
      logic                last;
      logic [SlotBits-1:0] slot;

      assign link = final_link[i][dec_i[i].move_src ? 1 : 0];
      assign last = final_last[i][dec_i[i].move_src ? 1 : 0];
      assign slot = final_slot[i][dec_i[i].move_src ? 1 : 0];

      a_root_picks :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_i[0].valid |-> move_o.slot[i].on_load == (link && slot == load_slot_i)
        && move_o.slot[i].root_pick == (link ? W'(1) << slot : '0)
        && move_o.slot[i].last_pick == (!link && last ? W'(1) << slot : '0))
      else $error("root selects of slot %0d differ from its final pointer", i);
    end
  end

endmodule
