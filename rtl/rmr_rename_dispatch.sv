// Dispatch register behind R2 of the rename pipeline.
module rmr_rename_dispatch
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg            = RmrCfgDefault,
    parameter  type         dispatch_rsp_t = logic,
    parameter  type         stage_group_t  = logic,
    localparam int unsigned W              = Cfg.Width,
    localparam int unsigned Operands       = 4,
    localparam int unsigned PregBits       = rmr_preg_bits(Cfg),
    localparam int unsigned RowBits        = rmr_row_bits(Cfg),
    localparam int unsigned SlotBits       = rmr_slot_bits(Cfg),
    localparam int unsigned SnapBits       = rmr_snap_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic          dispatch_valid_o,
    input  logic          dispatch_ready_i,
    output dispatch_rsp_t dispatch_rsp_o,
    output logic          blocked_o,         // full and not taken

    input logic                                                    kill_i,
    input logic                                                    r2_complete_i,
    input logic         [ RowBits-1:0]                             r2_row_i,
    input stage_group_t                                            r2_group_i,
    input logic         [       W-1:0]                             move_elim_i,     // final outcome
    input logic         [       W-1:0]                             byp_load_i,
    input logic         [       W-1:0][PregBits-1:0]               dest_preg_i,
    input logic         [       W-1:0][Operands-1:0][PregBits-1:0] operand_preg_i,
    input logic                                                    snap_capture_i,
    input logic         [SnapBits-1:0]                             snap_id_i
);

  // DISPATCH REGISTER
  logic          dispatch_valid_q;
  logic          dispatch_valid_d;
  dispatch_rsp_t dispatch_q;
  dispatch_rsp_t dispatch_d;

  always_comb begin
    dispatch_d     = '0;
    dispatch_d.row = r2_row_i;
    for (int i = 0; i < W; i++) begin
      if (r2_group_i.slot[i].valid) begin
        dispatch_d.slot[i].valid      = 1'b1;
        dispatch_d.slot[i].rd.valid   = r2_group_i.slot[i].rd_valid;
        dispatch_d.slot[i].rd.fp      = r2_group_i.slot[i].rd_valid & r2_group_i.slot[i].rd_fp;
        dispatch_d.slot[i].rd.preg    = dest_preg_i[i];
        dispatch_d.slot[i].move_elim  = move_elim_i[i];
        dispatch_d.slot[i].byp_load   = byp_load_i[i];
        dispatch_d.slot[i].zero_idiom = r2_group_i.slot[i].zero_idiom;
        dispatch_d.slot[i].payload    = r2_group_i.slot[i].payload;
        if (r2_group_i.slot[i].src_valid[0]) begin
          dispatch_d.slot[i].rs1.valid = 1'b1;
          dispatch_d.slot[i].rs1.fp    = r2_group_i.slot[i].src_fp[0];
          dispatch_d.slot[i].rs1.preg  = operand_preg_i[i][0];
        end
        if (r2_group_i.slot[i].src_valid[1]) begin
          dispatch_d.slot[i].rs2.valid = 1'b1;
          dispatch_d.slot[i].rs2.fp    = r2_group_i.slot[i].src_fp[1];
          dispatch_d.slot[i].rs2.preg  = operand_preg_i[i][1];
        end
        if (r2_group_i.slot[i].src_valid[2]) begin
          dispatch_d.slot[i].rs3.valid = 1'b1;
          dispatch_d.slot[i].rs3.fp    = r2_group_i.slot[i].src_fp[2];
          dispatch_d.slot[i].rs3.preg  = operand_preg_i[i][2];
        end
        if (snap_capture_i && r2_group_i.snap_slot == SlotBits'(i)) begin
          dispatch_d.slot[i].snap_valid = 1'b1;
          dispatch_d.slot[i].snap_id    = snap_id_i;
        end
      end
    end
  end

  assign blocked_o        = dispatch_valid_q & ~dispatch_ready_i;
  assign dispatch_valid_d = ~kill_i & (r2_complete_i | blocked_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_valid_q <= 1'b0;
    end else begin
      dispatch_valid_q <= dispatch_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_complete_i) begin
      dispatch_q <= dispatch_d;
    end
  end

  assign dispatch_valid_o = dispatch_valid_q;
  assign dispatch_rsp_o   = dispatch_q;

  // Only the operands, destination and snapshot fields of R2 are read here.
  logic unused_fields;
  assign unused_fields = ^{r2_group_i, operand_preg_i};

  // ASSERTIONS
  logic [W-1:0] dispatch_byp;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      dispatch_byp[i] = dispatch_rsp_o.slot[i].byp_load;
    end
  end

  a_dispatch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o && !dispatch_ready_i && !kill_i
    |=> dispatch_valid_o && $stable(
      dispatch_rsp_o
  ))
  else $error("dispatch response changed while stalled");

  a_dispatch_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o |-> dispatch_rsp_o.slot[0].valid)
  else $error("dispatch group without slot 0");

  for (genvar i = 0; i < W; i++) begin : gen_slot_checks
    if (i > 0) begin : gen_prefix
      a_dispatch_prefix :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].valid |-> dispatch_rsp_o.slot[i-1].valid)
      else $error("dispatch slot valids are not a prefix");
    end

    for (genvar k = 0; k < i; k++) begin : gen_pair
      a_one_snapshot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].snap_valid
        |-> !dispatch_rsp_o.slot[k].snap_valid)
      else $error("two snapshots in one group");
    end

    if (Cfg.MovElim) begin : gen_move
      a_dispatch_elim_source :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].move_elim
        |-> (dispatch_rsp_o.slot[i].rs1.valid
             && dispatch_rsp_o.slot[i].rd.preg == dispatch_rsp_o.slot[i].rs1.preg)
            || (dispatch_rsp_o.slot[i].rs2.valid
             && dispatch_rsp_o.slot[i].rd.preg == dispatch_rsp_o.slot[i].rs2.preg))
      else $error("eliminated move does not take its source register");
    end else begin : gen_plain
      a_no_move_elim :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o |-> !dispatch_rsp_o.slot[i].move_elim)
      else $error("move_elim set in a build without move elimination");
    end
  end

  if (Cfg.MemByp) begin : gen_byp_checks
    a_dispatch_byp_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_o |-> $onehot0(
        dispatch_byp
    ))
    else $error("more than one bypassed load in a group");
  end else begin : gen_no_byp_checks
    a_no_byp_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_o |-> dispatch_byp == '0)
    else $error("byp_load set in a build without memory bypass");
  end

endmodule
