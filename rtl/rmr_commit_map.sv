// Commit pipeline, architectural map and register releases.
module rmr_commit_map
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type commit_req_t = logic,
  parameter type log_entry_t = logic,
  localparam int unsigned W         = Cfg.Width,
  localparam int unsigned PregBits  = rmr_preg_bits(Cfg),
  localparam int unsigned RowBits   = rmr_row_bits(Cfg),
  localparam int unsigned CountBits = rmr_count_bits(Cfg)
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  input  logic                                     commit_valid_i,
  output logic                                     commit_ready_o,
  input  commit_req_t                              commit_req_i,
  input  logic [RowBits-1:0]                       commit_row_i,
  input  logic [CountBits-1:0]                     commit_slot_i,

  output logic [RowBits-1:0]                       c1_row_o,
  input  log_entry_t [W-1:0]                       c1_entry_i,

  output logic [W-1:0]                             int_release_valid_o,
  output logic [W-1:0][PregBits-1:0]               int_release_preg_o,
  output logic [CountBits-1:0]                     int_commit_pops_o,
  output logic [W-1:0]                             fp_release_valid_o,
  output logic [W-1:0][PregBits-1:0]               fp_release_preg_o,
  output logic [CountBits-1:0]                     fp_commit_pops_o,

  output logic [Cfg.IntArchRegs-1:0][PregBits-1:0] int_map_o,
  output logic [Cfg.FpArchRegs-1:0][PregBits-1:0]  fp_map_o,
  output logic                                     busy_o
);
  assign commit_ready_o = '0;
  assign c1_row_o = '0;
  assign int_release_valid_o = '0;
  assign int_release_preg_o = '0;
  assign int_commit_pops_o = '0;
  assign fp_release_valid_o = '0;
  assign fp_release_preg_o = '0;
  assign fp_commit_pops_o = '0;
  assign int_map_o = '0;
  assign fp_map_o = '0;
  assign busy_o = '0;
endmodule
