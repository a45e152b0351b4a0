// Event counts and event register of the rename pipeline.
module rmr_rename_events
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         event_t       = logic,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_move_t  = logic,
    parameter  type         stage_byp_t   = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned CountBits     = rmr_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         r2_valid_i,
    input logic         r2_complete_i,
    input stage_group_t r2_group_i,
    input stage_move_t  r2_move_i,
    input stage_byp_t   r2_byp_i,

    input logic [W-1:0] move_elim_i,          // final outcome
    input logic         byp_made_i,
    input logic [W-1:0] decline_saturated_i,  // declines by cause, flight declines left out
    input logic [W-1:0] decline_full_i,
    input logic [W-1:0] decline_ports_i,
    input logic         trim_i,
    input logic         snap_capture_i,
    input logic         snap_any_free_i,

    input logic                 int_short_i,
    input logic                 fp_short_i,
    input logic                 row_avail_i,
    input logic                 dispatch_blocked_i,
    input logic                 rec_busy_i,
    input logic                 walk_cycle_i,
    input logic                 mismatch_i,
    input logic [CountBits-1:0] train_dropped_i,

    output event_t event_o
);

  // EVENTS
  logic   [CountBits-1:0] move_count;
  logic   [CountBits-1:0] elim_count;
  logic   [CountBits-1:0] zero_idiom_count;
  logic   [CountBits-1:0] decline_saturated_count;
  logic   [CountBits-1:0] decline_full_count;
  logic   [CountBits-1:0] decline_ports_count;
  event_t                 event_d;
  event_t                 event_q;

  always_comb begin
    move_count              = '0;
    elim_count              = '0;
    zero_idiom_count        = '0;
    decline_saturated_count = '0;
    decline_full_count      = '0;
    decline_ports_count     = CountBits'(r2_byp_i.ports);
    for (int i = 0; i < W; i++) begin
      move_count = move_count + CountBits'(r2_group_i.slot[i].move);
      elim_count = elim_count + CountBits'(move_elim_i[i]);
      zero_idiom_count = zero_idiom_count + CountBits'(r2_group_i.slot[i].zero_idiom);
      decline_saturated_count = decline_saturated_count + CountBits'(decline_saturated_i[i]);
      decline_full_count = decline_full_count + CountBits'(decline_full_i[i]);
      decline_ports_count = decline_ports_count + CountBits'(decline_ports_i[i]);
    end
  end

  always_comb begin
    event_d                   = '0;
    event_d.renamed           = r2_complete_i ? r2_group_i.length : '0;
    event_d.move_eligible     = r2_complete_i ? move_count : '0;
    event_d.move_eliminated   = r2_complete_i ? elim_count : '0;
    event_d.zero_idiom        = r2_complete_i ? zero_idiom_count : '0;
    event_d.decline_saturated = r2_complete_i ? decline_saturated_count : '0;
    event_d.decline_full      = r2_complete_i ? decline_full_count : '0;
    event_d.decline_ports     = r2_complete_i ? decline_ports_count : '0;
    event_d.trim              = trim_i;
    event_d.snap_taken        = snap_capture_i;
    event_d.snap_unavailable  = r2_complete_i & r2_group_i.snap_want & ~snap_any_free_i;
    event_d.walk_cycle        = walk_cycle_i;
    event_d.stall_int_regs    = r2_valid_i & int_short_i;
    event_d.stall_fp_regs     = r2_valid_i & fp_short_i;
    event_d.stall_row         = r2_valid_i & ~row_avail_i;
    event_d.stall_dispatch    = r2_valid_i & dispatch_blocked_i;
    event_d.stall_recovery    = rec_busy_i;
    event_d.byp_predicted     = r2_complete_i & r2_byp_i.predicted;
    event_d.byp_made          = r2_complete_i & byp_made_i;
    event_d.byp_declined      = r2_complete_i & r2_byp_i.predicted & ~byp_made_i;
    event_d.byp_mismatch      = Cfg.MemByp & mismatch_i;
    event_d.train_dropped     = Cfg.MemByp ? train_dropped_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

  // Only the counted fields of R2 are read here.
  logic unused_fields;
  assign unused_fields = ^{r2_group_i, r2_move_i, r2_byp_i};

endmodule
