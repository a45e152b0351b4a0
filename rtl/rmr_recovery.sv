// Resolve and flush intake, snapshot ownership, restore and row walk.
module rmr_recovery
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type resolve_req_t = logic,
  parameter type flush_req_t = logic,
  parameter type log_entry_t = logic,
  localparam int unsigned W            = Cfg.Width,
  localparam int unsigned PregBits     = rmr_preg_bits(Cfg),
  localparam int unsigned ArchBits     = rmr_arch_bits(Cfg),
  localparam int unsigned RowBits      = rmr_row_bits(Cfg),
  localparam int unsigned SlotBits     = rmr_slot_bits(Cfg),
  localparam int unsigned CountBits    = rmr_count_bits(Cfg),
  localparam int unsigned SnapBits     = rmr_snap_bits(Cfg),
  localparam int unsigned RowCountBits = rmr_row_count_bits(Cfg)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  logic [1:0]                 resolve_valid_i,
  output logic [1:0]                 resolve_ready_o,
  input  resolve_req_t [1:0]         resolve_req_i,
  input  logic                       flush_valid_i,
  output logic                       flush_ready_o,
  input  flush_req_t                 flush_req_i,

  input  logic [RowBits-1:0]         tail_row_i,
  input  logic [RowCountBits-1:0]    rows_used_i,
  input  logic [RowBits-1:0]         commit_row_i,
  input  logic [CountBits-1:0]       commit_slot_i,
  input  logic                       commit_busy_i,

  output logic [Cfg.Snapshots-1:0]   snap_free_o,
  input  logic                       snap_capture_i,
  input  logic [SnapBits-1:0]        snap_id_i,
  input  logic [RowBits-1:0]         snap_row_i,
  input  logic [SlotBits-1:0]        snap_slot_i,

  output logic [RowBits-1:0]         walk_row_o,
  input  log_entry_t [W-1:0]         walk_entry_i,
  input  logic [Cfg.RobRows-1:0][CountBits-1:0] row_len_i,

  output logic                       kill_o,
  output logic                       busy_o,
  output logic                       busy_next_o,
  output logic                       restore_o,
  output logic [SnapBits-1:0]        restore_id_o,
  output logic [W-1:0]               undo_valid_o,
  output logic [W-1:0]               undo_fp_o,
  output logic [W-1:0][ArchBits-1:0] undo_arch_o,
  output logic [W-1:0][PregBits-1:0] undo_preg_o,
  output logic [CountBits-1:0]       int_return_o,
  output logic [CountBits-1:0]       fp_return_o,
  output logic                       copy_o,
  output logic                       cut_o,
  output logic [RowBits-1:0]         cut_row_o,
  output logic [CountBits-1:0]       cut_len_o,
  output logic                       walk_cycle_o
);
  assign resolve_ready_o = '0;
  assign flush_ready_o = '0;
  assign snap_free_o = '0;
  assign walk_row_o = '0;
  assign kill_o = '0;
  assign busy_o = '0;
  assign busy_next_o = '0;
  assign restore_o = '0;
  assign restore_id_o = '0;
  assign undo_valid_o = '0;
  assign undo_fp_o = '0;
  assign undo_arch_o = '0;
  assign undo_preg_o = '0;
  assign int_return_o = '0;
  assign fp_return_o = '0;
  assign copy_o = '0;
  assign cut_o = '0;
  assign cut_row_o = '0;
  assign cut_len_o = '0;
  assign walk_cycle_o = '0;
endmodule
