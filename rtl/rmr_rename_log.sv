// Rename log of one row per ROB row, with row allocation and lengths.
module rmr_rename_log
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type log_entry_t = logic,
  localparam int unsigned W            = Cfg.Width,
  localparam int unsigned RowBits      = rmr_row_bits(Cfg),
  localparam int unsigned CountBits    = rmr_count_bits(Cfg),
  localparam int unsigned RowCountBits = rmr_row_count_bits(Cfg)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic                    alloc_i,
  input  logic [CountBits-1:0]    alloc_len_i,
  input  log_entry_t [W-1:0]      alloc_entry_i,
  output logic [RowBits-1:0]      tail_row_o,
  output logic                    row_avail_o,
  output logic [RowCountBits-1:0] rows_used_o,

  input  logic                    commit_i,
  input  logic [CountBits-1:0]    commit_count_i,
  output logic [RowBits-1:0]      commit_row_o,
  output logic [CountBits-1:0]    commit_slot_o,

  input  logic [RowBits-1:0]      c1_row_i,
  output log_entry_t [W-1:0]      c1_entry_o,

  input  logic [RowBits-1:0]      walk_row_i,
  output log_entry_t [W-1:0]      walk_entry_o,
  output logic [Cfg.RobRows-1:0][CountBits-1:0] row_len_o,

  input  logic                    cut_i,
  input  logic [RowBits-1:0]      cut_row_i,
  input  logic [CountBits-1:0]    cut_len_i
);
  assign tail_row_o = '0;
  assign row_avail_o = '0;
  assign rows_used_o = '0;
  assign commit_row_o = '0;
  assign commit_slot_o = '0;
  assign c1_entry_o = '0;
  assign walk_entry_o = '0;
  assign row_len_o = '0;
endmodule
