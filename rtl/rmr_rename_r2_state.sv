// R2 registers of the move, bypass and share state, with their selects decoded on the way in.
module rmr_rename_r2_state
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_byp_t   = logic,
    parameter  type         stage_share_t = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg)
) (
    input logic clk_i,

    input logic         r1_advance_i,
    input stage_group_t r1_result_i,
    input stage_move_t  r1_move_i,
    input stage_byp_t   r1_byp_i,
    input stage_share_t r1_share_i,

    output stage_move_t  r2_move_o,
    output stage_byp_t   r2_byp_o,
    output stage_byp_t   r2_byp_next_o,  // the bypass R2 holds in the next cycle
    output stage_share_t r2_share_o
);

  localparam bit Sharing = rmr_sharing(Cfg);

  logic unused_fields;
  assign unused_fields = ^{clk_i, r1_result_i};

  // MOVE STATE
  if (Cfg.MovElim) begin : gen_move_state
    // A move whose root is the load is marked on the way into R2, and the slot
    // of its root decoded, which keeps the compares off R2's share requests.
    stage_move_t r1_move_on_load;

    always_comb begin
      r1_move_on_load = r1_move_i;
      for (int i = 0; i < W; i++) begin
        logic                link;
        logic                last;
        logic [SlotBits-1:0] slot;
        link = r1_move_i.slot[i].source ? r1_result_i.slot[i].operand[1].link
                                      : r1_result_i.slot[i].operand[0].link;
        last = r1_move_i.slot[i].source ? r1_result_i.slot[i].operand[1].last
                                      : r1_result_i.slot[i].operand[0].last;
        slot = r1_move_i.slot[i].source ? r1_result_i.slot[i].operand[1].slot
                                      : r1_result_i.slot[i].operand[0].slot;
        r1_move_on_load.slot[i].on_load = link & (slot == r1_byp_i.slot);
        for (int k = 0; k < W; k++) begin
          r1_move_on_load.slot[i].root_pick[k] = link & (slot == SlotBits'(k));
          r1_move_on_load.slot[i].last_pick[k] = ~link & last & (slot == SlotBits'(k));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (r1_advance_i) begin
        r2_move_o <= r1_move_on_load;
      end
    end
  end else begin : gen_no_move_state
    assign r2_move_o = '0;

    logic unused_move;
    assign unused_move = ^r1_move_i;
  end

  // BYPASS STATE
  // The value register of the bypass is one AND-OR over every source in
  // R2, with the selects decoded before the register.
  stage_byp_t r1_byp_picked;

  always_comb begin
    logic value_alloc_any;
    value_alloc_any = 1'b0;
    for (int k = 0; k < W; k++) begin
      if (r1_byp_i.value.slot == SlotBits'(k)) begin
        value_alloc_any = r1_result_i.slot[k].alloc_int | r1_result_i.slot[k].alloc_fp;
      end
    end
    r1_byp_picked = r1_byp_i;
    for (int k = 0; k < W; k++) begin
      r1_byp_picked.pick_last[k] = ~r1_byp_i.value.link & r1_byp_i.value.last
                                 & (r1_byp_i.value.slot == SlotBits'(k));
      r1_byp_picked.pick_stored[k] = ~r1_byp_i.value.link & r1_byp_i.last_value
                                   & (r1_byp_i.value.slot == SlotBits'(k));
      r1_byp_picked.pick_slot[k] = r1_byp_i.value.link & value_alloc_any
                                 & (r1_byp_i.value.slot == SlotBits'(k));
    end
    r1_byp_picked.pick_map = ~r1_byp_i.value.link & ~r1_byp_i.value.last & ~r1_byp_i.last_value;
  end

  assign r2_byp_next_o = r1_advance_i ? r1_byp_picked : r2_byp_o;

  if (Cfg.MemByp) begin : gen_byp_state
    always_ff @(posedge clk_i) begin
      if (r1_advance_i) begin
        r2_byp_o <= r1_byp_picked;
      end
    end
  end else begin : gen_no_byp_state
    assign r2_byp_o = '0;

    logic unused_byp;
    assign unused_byp = ^r1_byp_picked;
  end

  // SHARE STATE
  if (Sharing) begin : gen_share_state
    always_ff @(posedge clk_i) begin
      if (r1_advance_i) begin
        r2_share_o <= r1_share_i;
      end
    end
  end else begin : gen_no_share_state
    assign r2_share_o = '0;

    logic unused_share;
    assign unused_share = ^r1_share_i;
  end

endmodule
