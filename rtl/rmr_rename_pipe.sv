// Rename pipeline: skid buffer, R1, R2 and the dispatch register.
module rmr_rename_pipe
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type decode_req_t = logic,
  parameter type dispatch_rsp_t = logic,
  parameter type event_t = logic,
  parameter type dec_slot_t = logic,
  parameter type log_entry_t = logic,
  localparam int unsigned W         = Cfg.Width,
  localparam int unsigned Ports     = 4 * W,
  localparam int unsigned PregBits  = rmr_preg_bits(Cfg),
  localparam int unsigned ArchBits  = rmr_arch_bits(Cfg),
  localparam int unsigned RowBits   = rmr_row_bits(Cfg),
  localparam int unsigned SlotBits  = rmr_slot_bits(Cfg),
  localparam int unsigned CountBits = rmr_count_bits(Cfg),
  localparam int unsigned SnapBits  = rmr_snap_bits(Cfg)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  logic                           decode_valid_i,
  output logic                           decode_ready_o,
  input  decode_req_t                    decode_req_i,

  output logic                           dispatch_valid_o,
  input  logic                           dispatch_ready_i,
  output dispatch_rsp_t                  dispatch_rsp_o,

  output decode_req_t                    r1_group_o,
  input  dec_slot_t [W-1:0]              r1_dec_i,

  output logic [Ports-1:0]               map_read_fp_o,
  output logic [Ports-1:0][ArchBits-1:0] map_read_arch_o,
  input  logic [Ports-1:0][PregBits-1:0] map_read_preg_i,
  output logic [W-1:0]                   map_write_valid_o,
  output logic [W-1:0]                   map_write_fp_o,
  output logic [W-1:0][ArchBits-1:0]     map_write_arch_o,
  output logic [W-1:0][PregBits-1:0]     map_write_preg_o,

  input  logic [W-1:0][PregBits-1:0]     int_window_i,
  input  logic [CountBits-1:0]           int_window_count_i,
  output logic [CountBits-1:0]           int_pops_o,
  output logic [CountBits-1:0]           int_snap_pops_o,
  input  logic [W-1:0][PregBits-1:0]     fp_window_i,
  input  logic [CountBits-1:0]           fp_window_count_i,
  output logic [CountBits-1:0]           fp_pops_o,
  output logic [CountBits-1:0]           fp_snap_pops_o,

  input  logic [Cfg.Snapshots-1:0]       snap_free_i,
  output logic                           snap_capture_o,
  output logic [SnapBits-1:0]            snap_capture_id_o,
  output logic [SlotBits-1:0]            snap_capture_slot_o,

  output logic                           log_alloc_o,
  output logic [CountBits-1:0]           log_alloc_len_o,
  output log_entry_t [W-1:0]             log_alloc_entry_o,
  input  logic [RowBits-1:0]             tail_row_i,
  input  logic                           row_avail_i,

  input  logic                           kill_i,
  input  logic                           rec_busy_i,
  input  logic                           rec_busy_next_i,
  input  logic                           walk_cycle_i,

  output event_t                         event_o
);
  assign decode_ready_o = '0;
  assign dispatch_valid_o = '0;
  assign dispatch_rsp_o = '0;
  assign r1_group_o = '0;
  assign map_read_fp_o = '0;
  assign map_read_arch_o = '0;
  assign map_write_valid_o = '0;
  assign map_write_fp_o = '0;
  assign map_write_arch_o = '0;
  assign map_write_preg_o = '0;
  assign int_pops_o = '0;
  assign int_snap_pops_o = '0;
  assign fp_pops_o = '0;
  assign fp_snap_pops_o = '0;
  assign snap_capture_o = '0;
  assign snap_capture_id_o = '0;
  assign snap_capture_slot_o = '0;
  assign log_alloc_o = '0;
  assign log_alloc_len_o = '0;
  assign log_alloc_entry_o = '0;
  assign event_o = '0;
endmodule
