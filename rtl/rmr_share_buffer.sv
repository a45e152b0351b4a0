// In-flight shared register buffer with referenced and committed counters.
module rmr_share_buffer
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgDefault,
    localparam int unsigned W = Cfg.Width,
    localparam int unsigned PregBits = rmr_preg_bits(Cfg),
    localparam int unsigned SnapBits = rmr_snap_bits(Cfg),
    localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // RENAME SIDE (R2)
    input  logic [W-1:0]               share_valid_i,
    input  logic [W-1:0]               share_fp_i,
    input  logic [W-1:0][PregBits-1:0] share_preg_i,
    input  logic [W-1:0]               share_new_i,        // allocated by the same group, no match
    output logic [W-1:0]               share_decline_o,
    output logic [W-1:0]               share_saturated_o,  // decline cause: counter, else no entry
    input  logic                       share_apply_i,      // the group completes with no decline

    // WALK DECREMENTS
    input logic [W-1:0]               unshare_valid_i,
    input logic [W-1:0]               unshare_fp_i,
    input logic [W-1:0][PregBits-1:0] unshare_preg_i,

    // COMMIT SIDE (C2)
    input  logic [W-1:0]               commit_valid_i,
    input  logic [W-1:0]               commit_fp_i,
    input  logic [W-1:0][PregBits-1:0] commit_preg_i,
    output logic [W-1:0]               commit_release_o,
    input  logic                       retire_valid_i,
    input  logic                       retire_fp_i,
    input  logic [PregBits-1:0]        retire_preg_i,

    // ZOMBIE RELEASE
    output logic                zombie_valid_o,
    output logic                zombie_fp_o,
    output logic [PregBits-1:0] zombie_preg_o,
    input  logic                zombie_taken_i,

    // SNAPSHOTS AND RECOVERY
    input logic                snap_capture_i,
    input logic [SnapBits-1:0] snap_id_i,
    input logic                restore_i,
    input logic [SnapBits-1:0] restore_id_i,
    input logic                recovering_i,

    output logic                      hint_clear_o,
    output logic [ShareCountBits-1:0] free_entries_o,
    output logic                      trim_o
);

  assign share_decline_o   = share_valid_i;
  assign share_saturated_o = '0;
  assign commit_release_o  = '1;
  assign zombie_valid_o    = 1'b0;
  assign zombie_fp_o       = 1'b0;
  assign zombie_preg_o     = '0;
  assign hint_clear_o      = 1'b0;
  assign free_entries_o    = '0;
  assign trim_o            = 1'b0;

endmodule
