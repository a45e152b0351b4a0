// Circular free list with a six-register window and head snapshots.
module rmr_free_list
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t    Cfg       = RmrCfgDefault,
  parameter int unsigned Entries   = 223,
  parameter int unsigned FirstFree = 1,
  parameter int unsigned InitCount = 223,
  localparam int unsigned W             = Cfg.Width,
  localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
  localparam int unsigned CountBits     = rmr_count_bits(Cfg),
  localparam int unsigned SnapBits      = rmr_snap_bits(Cfg),
  localparam int unsigned FreeCountBits = rmr_free_count_bits(Cfg)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  output logic [W-1:0][PregBits-1:0] window_o,
  output logic [CountBits-1:0]       window_count_o,
  input  logic [CountBits-1:0]       pop_count_i,

  input  logic                       snap_capture_i,
  input  logic [SnapBits-1:0]        snap_id_i,
  input  logic [CountBits-1:0]       snap_pops_i,
  input  logic                       restore_i,
  input  logic [SnapBits-1:0]        restore_id_i,
  input  logic [CountBits-1:0]       return_count_i,
  input  logic                       copy_i,

  input  logic [W-1:0]               release_valid_i,
  input  logic [W-1:0][PregBits-1:0] release_preg_i,
  input  logic [CountBits-1:0]       commit_pops_i,

  output logic [FreeCountBits-1:0]   free_count_o
);
  assign window_o = '0;
  assign window_count_o = '0;
  assign free_count_o = '0;
endmodule
