// Speculative map table with twelve snapshots.
module rmr_map_table
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  localparam int unsigned W        = Cfg.Width,
  localparam int unsigned Ports    = 4 * W,
  localparam int unsigned PregBits = rmr_preg_bits(Cfg),
  localparam int unsigned ArchBits = rmr_arch_bits(Cfg),
  localparam int unsigned SlotBits = rmr_slot_bits(Cfg),
  localparam int unsigned SnapBits = rmr_snap_bits(Cfg)
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  input  logic [Ports-1:0]                       read_fp_i,
  input  logic [Ports-1:0][ArchBits-1:0]         read_arch_i,
  output logic [Ports-1:0][PregBits-1:0]         read_preg_o,

  input  logic [W-1:0]                           write_valid_i,
  input  logic [W-1:0]                           write_fp_i,
  input  logic [W-1:0][ArchBits-1:0]             write_arch_i,
  input  logic [W-1:0][PregBits-1:0]             write_preg_i,

  input  logic                                   snap_capture_i,
  input  logic [SnapBits-1:0]                    snap_id_i,
  input  logic [SlotBits-1:0]                    snap_slot_i,

  input  logic                                   restore_i,
  input  logic [SnapBits-1:0]                    restore_id_i,

  input  logic [W-1:0]                           undo_valid_i,
  input  logic [W-1:0]                           undo_fp_i,
  input  logic [W-1:0][ArchBits-1:0]             undo_arch_i,
  input  logic [W-1:0][PregBits-1:0]             undo_preg_i,

  input  logic                                   copy_i,
  input  logic [Cfg.IntArchRegs-1:0][PregBits-1:0] commit_int_i,
  input  logic [Cfg.FpArchRegs-1:0][PregBits-1:0]  commit_fp_i
);
  assign read_preg_o = '0;
endmodule
