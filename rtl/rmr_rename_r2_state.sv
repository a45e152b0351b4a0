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
    output logic [W-1:0] r2_here_o,  // the bypassed load, one-hot
    output logic [W-1:0] r2_through_o,  // eliminated moves whose root is the bypassed load
    output stage_byp_t   r2_byp_o,
    output stage_share_t r2_share_o
);

  localparam bit Sharing = rmr_sharing(Cfg);

  logic unused_fields;
  assign unused_fields = ^{clk_i, r1_advance_i, r1_result_i};

  // MOVE STATE
  if (Cfg.MovElim) begin : gen_move_state
    always_ff @(posedge clk_i) begin
      if (r1_advance_i) begin
        r2_move_o <= r1_move_i;
      end
    end
  end else begin : gen_no_move_state
    assign r2_move_o = '0;

    logic unused_move;
    assign unused_move = ^r1_move_i;
  end

  // SLOTS OF THE BYPASS
  // The bypassed load and the moves through it are decoded on the way in, because the offers of
  // R2 and their ports read them first.
  logic [W-1:0] here_next;
  logic [W-1:0] through_next;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      here_next[i]    = Cfg.MemByp & r1_byp_i.elim & (r1_byp_i.slot == SlotBits'(i));
      through_next[i] = Cfg.MovElim & Cfg.MemByp & r1_move_i.slot[i].elim
                      & r1_move_i.slot[i].on_load & r1_byp_i.elim;
    end
  end

  if (Cfg.MemByp) begin : gen_here_state
    always_ff @(posedge clk_i) begin
      if (r1_advance_i) begin
        r2_here_o    <= here_next;
        r2_through_o <= through_next;
      end
    end
  end else begin : gen_no_here_state
    assign r2_here_o    = '0;
    assign r2_through_o = '0;

    logic unused_here;
    assign unused_here = ^{here_next, through_next};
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
