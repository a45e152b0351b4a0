// Testbench shell that flattens the port structs of rmr_rat for C++ harnesses.
module rmr_tb_top
  import rmr_pkg::*;
#(
  parameter int unsigned Build = RmrBuildPlain
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // DECODE
  input  logic        decode_valid_i,
  output logic        decode_ready_o,
  input  logic [31:0] dec_valid_i,
  input  logic [31:0] dec_insn_i      [8],
  input  logic [31:0] dec_pc_i        [8],
  input  logic [31:0] dec_low_conf_i,
  input  logic [31:0] dec_payload_i   [8],
  input  logic [31:0] dec_history_i,

  // DISPATCH
  output logic        dispatch_valid_o,
  input  logic        dispatch_ready_i,
  output logic [31:0] disp_row_o,
  output logic [31:0] disp_valid_o,
  output logic [31:0] disp_operand_valid_o [8],  // bit 0 rd, 1 rs1, 2 rs2, 3 rs3
  output logic [31:0] disp_operand_fp_o    [8],
  output logic [31:0] disp_rd_o            [8],
  output logic [31:0] disp_rs1_o           [8],
  output logic [31:0] disp_rs2_o           [8],
  output logic [31:0] disp_rs3_o           [8],
  output logic [31:0] disp_move_elim_o,
  output logic [31:0] disp_zero_idiom_o,
  output logic [31:0] disp_byp_load_o,
  output logic [31:0] disp_snap_valid_o,
  output logic [31:0] disp_snap_id_o       [8],
  output logic [31:0] disp_payload_o       [8],

  // RESOLVE, COMMIT, FLUSH
  input  logic [1:0]  resolve_valid_i,
  output logic [1:0]  resolve_ready_o,
  input  logic [31:0] res_row_i        [2],
  input  logic [31:0] res_slot_i       [2],
  input  logic [1:0]  res_snap_valid_i,
  input  logic [31:0] res_snap_id_i    [2],
  input  logic [1:0]  res_mispredict_i,
  input  logic        commit_valid_i,
  output logic        commit_ready_o,
  input  logic [31:0] com_count_i,
  input  logic [31:0] com_pc_i         [8],
  input  logic [31:0] com_addr_i       [8],
  input  logic [31:0] com_history_i,
  input  logic        flush_valid_i,
  output logic        flush_ready_o,
  input  logic        flush_kind_i,
  input  logic [31:0] flush_row_i,
  input  logic [31:0] flush_slot_i,

  // EVENTS AND STATUS
  output logic [31:0] event_renamed_o,
  output logic [31:0] event_move_eligible_o,
  output logic [31:0] event_move_eliminated_o,
  output logic [31:0] event_zero_idiom_o,
  output logic [31:0] event_decline_saturated_o,
  output logic [31:0] event_decline_full_o,
  output logic [31:0] event_decline_ports_o,
  output logic [31:0] event_flags_o,  // see FLAG BITS below
  output logic [31:0] event_train_dropped_o,
  output logic [31:0] status_int_free_o,
  output logic [31:0] status_fp_free_o,
  output logic [31:0] status_rows_used_o,
  output logic [31:0] status_share_used_o,
  output logic        status_recovering_o,
  output logic        status_commit_busy_o
);

  localparam rmr_cfg_t    Cfg            = rmr_build_cfg(rmr_build_e'(Build));
  localparam int unsigned W              = Cfg.Width;
  localparam int unsigned PregBits       = rmr_preg_bits(Cfg);
  localparam int unsigned RowBits        = rmr_row_bits(Cfg);
  localparam int unsigned SlotBits       = rmr_slot_bits(Cfg);
  localparam int unsigned CountBits      = rmr_count_bits(Cfg);
  localparam int unsigned SnapBits       = rmr_snap_bits(Cfg);
  localparam int unsigned RowCountBits   = rmr_row_count_bits(Cfg);
  localparam int unsigned FreeCountBits  = rmr_free_count_bits(Cfg);
  localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg);

  // PORT TYPES
  // The same fields as the defaults of rmr_rat, passed in explicitly because
  // a type parameter of an instance cannot be named from outside it.
  typedef struct packed {
    logic                       valid;
    logic [31:0]                insn;
    logic [Cfg.PcBits-1:0]      pc;
    logic                       low_conf;
    logic [Cfg.PayloadBits-1:0] payload;
  } decode_slot_t;
  typedef struct packed {
    decode_slot_t [W-1:0]    slot;
    logic [Cfg.HistBits-1:0] history;
  } decode_req_t;
  typedef struct packed {
    logic                valid;
    logic                fp;
    logic [PregBits-1:0] preg;
  } operand_t;
  typedef struct packed {
    logic                       valid;
    operand_t                   rd;
    operand_t                   rs1;
    operand_t                   rs2;
    operand_t                   rs3;
    logic                       move_elim;
    logic                       zero_idiom;
    logic                       byp_load;
    logic                       snap_valid;
    logic [SnapBits-1:0]        snap_id;
    logic [Cfg.PayloadBits-1:0] payload;
  } dispatch_slot_t;
  typedef struct packed {
    logic [RowBits-1:0]     row;
    dispatch_slot_t [W-1:0] slot;
  } dispatch_rsp_t;
  typedef struct packed {
    logic [RowBits-1:0]  row;
    logic [SlotBits-1:0] slot;
    logic                snap_valid;
    logic [SnapBits-1:0] snap_id;
    logic                mispredict;
  } resolve_req_t;
  typedef struct packed {
    logic [Cfg.PcBits-1:0]   pc;
    logic [Cfg.AddrBits-1:0] addr;
  } commit_slot_t;
  typedef struct packed {
    logic [CountBits-1:0]    count;
    commit_slot_t [W-1:0]    slot;
    logic [Cfg.HistBits-1:0] history;
  } commit_req_t;
  typedef struct packed {
    rmr_flush_e          kind;
    logic [RowBits-1:0]  row;
    logic [SlotBits-1:0] slot;
  } flush_req_t;
  typedef struct packed {
    logic [CountBits-1:0] renamed;
    logic [CountBits-1:0] move_eligible;
    logic [CountBits-1:0] move_eliminated;
    logic [CountBits-1:0] zero_idiom;
    logic [CountBits-1:0] decline_saturated;
    logic [CountBits-1:0] decline_full;
    logic [CountBits-1:0] decline_ports;
    logic                 trim;
    logic                 byp_predicted;
    logic                 byp_made;
    logic                 byp_declined;
    logic                 byp_mismatch;
    logic                 snap_taken;
    logic                 snap_unavailable;
    logic                 walk_cycle;
    logic                 stall_int_regs;
    logic                 stall_fp_regs;
    logic                 stall_row;
    logic                 stall_dispatch;
    logic                 stall_recovery;
    logic [CountBits-1:0] train_dropped;
  } event_t;
  typedef struct packed {
    logic [FreeCountBits-1:0]  int_free;
    logic [FreeCountBits-1:0]  fp_free;
    logic [RowCountBits-1:0]   rows_used;
    logic [ShareCountBits-1:0] share_used;
    logic                      recovering;
    logic                      commit_busy;
  } status_t;

  decode_req_t        decode_req;
  dispatch_rsp_t      dispatch_rsp;
  resolve_req_t [1:0] resolve_req;
  commit_req_t        commit_req;
  flush_req_t         flush_req;
  event_t             events;
  status_t            status;

  // DEVICE
  // A synthesized netlist takes no parameters, because its build was fixed in synthesis.
`ifdef RMR_NETLIST
  rmr_rat u_rat (
`else
  rmr_rat #(
    .Cfg           (Cfg),
    .decode_slot_t (decode_slot_t),
    .decode_req_t  (decode_req_t),
    .operand_t     (operand_t),
    .dispatch_slot_t(dispatch_slot_t),
    .dispatch_rsp_t(dispatch_rsp_t),
    .resolve_req_t (resolve_req_t),
    .commit_slot_t (commit_slot_t),
    .commit_req_t  (commit_req_t),
    .flush_req_t   (flush_req_t),
    .event_t       (event_t),
    .status_t      (status_t)
  ) u_rat (
`endif
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .decode_valid_i  (decode_valid_i),
    .decode_ready_o  (decode_ready_o),
    .decode_req_i    (decode_req),
    .dispatch_valid_o(dispatch_valid_o),
    .dispatch_ready_i(dispatch_ready_i),
    .dispatch_rsp_o  (dispatch_rsp),
    .resolve_valid_i (resolve_valid_i),
    .resolve_ready_o (resolve_ready_o),
    .resolve_req_i   (resolve_req),
    .commit_valid_i  (commit_valid_i),
    .commit_ready_o  (commit_ready_o),
    .commit_req_i    (commit_req),
    .flush_valid_i   (flush_valid_i),
    .flush_ready_o   (flush_ready_o),
    .flush_req_i     (flush_req),
    .event_o         (events),
    .status_o        (status)
  );

  // REQUESTS
  always_comb begin
    decode_req = '0;
    for (int i = 0; i < W; i++) begin
      decode_req.slot[i].valid    = dec_valid_i[i];
      decode_req.slot[i].insn     = dec_insn_i[i];
      decode_req.slot[i].pc       = dec_pc_i[i][Cfg.PcBits-1:0];
      decode_req.slot[i].low_conf = dec_low_conf_i[i];
      decode_req.slot[i].payload  = dec_payload_i[i][Cfg.PayloadBits-1:0];
    end
    decode_req.history = dec_history_i[Cfg.HistBits-1:0];

    resolve_req = '0;
    for (int lane = 0; lane < 2; lane++) begin
      resolve_req[lane].row        = res_row_i[lane][RowBits-1:0];
      resolve_req[lane].slot       = res_slot_i[lane][SlotBits-1:0];
      resolve_req[lane].snap_valid = res_snap_valid_i[lane];
      resolve_req[lane].snap_id    = res_snap_id_i[lane][SnapBits-1:0];
      resolve_req[lane].mispredict = res_mispredict_i[lane];
    end

    commit_req = '0;
    commit_req.count = com_count_i[CountBits-1:0];
    for (int i = 0; i < W; i++) begin
      commit_req.slot[i].pc   = com_pc_i[i][Cfg.PcBits-1:0];
      commit_req.slot[i].addr = com_addr_i[i][Cfg.AddrBits-1:0];
    end
    commit_req.history = com_history_i[Cfg.HistBits-1:0];

    flush_req      = '0;
    flush_req.kind = rmr_flush_e'(flush_kind_i);
    flush_req.row  = flush_row_i[RowBits-1:0];
    flush_req.slot = flush_slot_i[SlotBits-1:0];
  end

  // RESPONSES
  always_comb begin
    disp_row_o        = 32'(dispatch_rsp.row);
    disp_valid_o      = '0;
    disp_move_elim_o  = '0;
    disp_zero_idiom_o = '0;
    disp_byp_load_o   = '0;
    disp_snap_valid_o = '0;
    for (int i = 0; i < 8; i++) begin
      disp_operand_valid_o[i] = '0;
      disp_operand_fp_o[i]    = '0;
      disp_rd_o[i]            = '0;
      disp_rs1_o[i]           = '0;
      disp_rs2_o[i]           = '0;
      disp_rs3_o[i]           = '0;
      disp_snap_id_o[i]       = '0;
      disp_payload_o[i]       = '0;
    end
    for (int i = 0; i < W; i++) begin
      disp_valid_o[i]         = dispatch_rsp.slot[i].valid;
      disp_operand_valid_o[i] = {28'd0, dispatch_rsp.slot[i].rs3.valid, dispatch_rsp.slot[i].rs2.valid,
                                 dispatch_rsp.slot[i].rs1.valid, dispatch_rsp.slot[i].rd.valid};
      disp_operand_fp_o[i]    = {28'd0, dispatch_rsp.slot[i].rs3.fp, dispatch_rsp.slot[i].rs2.fp,
                                 dispatch_rsp.slot[i].rs1.fp, dispatch_rsp.slot[i].rd.fp};
      disp_rd_o[i]            = 32'(dispatch_rsp.slot[i].rd.preg);
      disp_rs1_o[i]           = 32'(dispatch_rsp.slot[i].rs1.preg);
      disp_rs2_o[i]           = 32'(dispatch_rsp.slot[i].rs2.preg);
      disp_rs3_o[i]           = 32'(dispatch_rsp.slot[i].rs3.preg);
      disp_move_elim_o[i]     = dispatch_rsp.slot[i].move_elim;
      disp_zero_idiom_o[i]    = dispatch_rsp.slot[i].zero_idiom;
      disp_byp_load_o[i]      = dispatch_rsp.slot[i].byp_load;
      disp_snap_valid_o[i]    = dispatch_rsp.slot[i].snap_valid;
      disp_snap_id_o[i]       = 32'(dispatch_rsp.slot[i].snap_id);
      disp_payload_o[i]       = 32'(dispatch_rsp.slot[i].payload);
    end
  end

  // FLAG BITS
  // 0 trim, 1 byp_predicted, 2 byp_made, 3 byp_declined, 4 byp_mismatch,
  // 5 snap_taken, 6 snap_unavailable, 7 walk_cycle, 8 stall_int_regs,
  // 9 stall_fp_regs, 10 stall_row, 11 stall_dispatch, 12 stall_recovery
  assign event_flags_o = {19'd0, events.stall_recovery, events.stall_dispatch, events.stall_row,
                          events.stall_fp_regs, events.stall_int_regs, events.walk_cycle,
                          events.snap_unavailable, events.snap_taken, events.byp_mismatch,
                          events.byp_declined, events.byp_made, events.byp_predicted, events.trim};

  assign event_renamed_o              = 32'(events.renamed);
  assign event_move_eligible_o        = 32'(events.move_eligible);
  assign event_move_eliminated_o      = 32'(events.move_eliminated);
  assign event_zero_idiom_o           = 32'(events.zero_idiom);
  assign event_decline_saturated_o    = 32'(events.decline_saturated);
  assign event_decline_full_o         = 32'(events.decline_full);
  assign event_decline_ports_o        = 32'(events.decline_ports);
  assign event_train_dropped_o        = 32'(events.train_dropped);

  assign status_int_free_o    = 32'(status.int_free);
  assign status_fp_free_o     = 32'(status.fp_free);
  assign status_rows_used_o   = 32'(status.rows_used);
  assign status_share_used_o  = 32'(status.share_used);
  assign status_recovering_o  = status.recovering;
  assign status_commit_busy_o = status.commit_busy;

endmodule
