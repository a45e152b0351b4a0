# PATH GROUPS
# Each group names its start and end points by register name within a unit
# instance (u_unit/register*), or by top-level port where the pattern has no
# slash. An empty side is open. Through points are nets at a unit's ports.
set path_groups {
  r1 {
    title   "R1 register through decode and map reads to the R2 register"
    from    {u_rename_pipe/r1_*}
    through {}
    to      {u_rename_pipe/r2_q*}
  }
  r1_map_read {
    title   "R1 register through the map table read ports to the R2 register"
    from    {u_rename_pipe/r1_*}
    through {u_map_table/read_preg_o*}
    to      {u_rename_pipe/r2_q*}
  }
  r1_forward {
    title   "R2 register through the R1 forwarding compare back to the R2 register"
    from    {u_rename_pipe/r2_q*}
    through {}
    to      {u_rename_pipe/r2_q*}
  }
  r2 {
    title   "R2 register and free-list windows through assignment and select"
    from    {u_rename_pipe/r2_* u_rename_pipe/last_preg_q* u_int_free_list/window_* u_fp_free_list/window_*}
    through {}
    to      {u_map_table/* u_int_free_list/* u_fp_free_list/* u_rename_log/* u_rename_pipe/u_dispatch/dispatch_* u_rename_pipe/last_preg_q*}
  }
  r2_assign {
    title   "R2 register through destination assignment and operand select"
    from    {u_rename_pipe/r2_q*}
    through {}
    to      {u_map_table/* u_int_free_list/* u_fp_free_list/* u_rename_log/* u_rename_pipe/u_dispatch/dispatch_* u_rename_pipe/last_preg_q*}
  }
  r2_map {
    title   "R2 to the map table and its snapshots"
    from    {u_rename_pipe/r2_* u_rename_pipe/last_preg_q* u_int_free_list/window_* u_fp_free_list/window_*}
    through {}
    to      {u_map_table/*}
  }
  r2_free_lists {
    title   "R2 to both free lists"
    from    {u_rename_pipe/r2_* u_rename_pipe/last_preg_q* u_int_free_list/window_* u_fp_free_list/window_*}
    through {}
    to      {u_int_free_list/* u_fp_free_list/*}
  }
  r2_log {
    title   "R2 to the rename log"
    from    {u_rename_pipe/r2_* u_rename_pipe/last_preg_q* u_int_free_list/window_* u_fp_free_list/window_*}
    through {}
    to      {u_rename_log/*}
  }
  r2_dispatch {
    title   "R2 to the dispatch register"
    from    {u_rename_pipe/r2_* u_rename_pipe/last_preg_q* u_int_free_list/window_* u_fp_free_list/window_*}
    through {}
    to      {u_rename_pipe/u_dispatch/dispatch_*}
  }
  c2 {
    title   "Commit C2 to the architectural map and the free lists"
    from    {u_commit_map/c2_*}
    through {}
    to      {u_commit_map/int_map_q* u_commit_map/fp_map_q* u_int_free_list/* u_fp_free_list/*}
  }
  recovery_kill {
    title   "Resolve and flush inputs through the kill to the flops of the pipe"
    from    {resolve_valid_i* resolve_req_i* flush_valid_i flush_req_i*}
    through {}
    to      {u_rename_pipe/*}
  }
  recovery_intake {
    title   "Resolve and flush inputs to the recovery state"
    from    {resolve_valid_i* resolve_req_i* flush_valid_i flush_req_i*}
    through {}
    to      {u_recovery/*}
  }
  recovery_restore {
    title   "Snapshot restore to the map table and the free-list heads"
    from    {u_recovery/*}
    through {u_recovery/restore_o u_recovery/restore_id_o*}
    to      {u_map_table/* u_int_free_list/* u_fp_free_list/*}
  }
  recovery_walk {
    title   "Row walk from the walk row through the log read to the map and the heads"
    from    {u_recovery/walk_row_q*}
    through {}
    to      {}
  }
  all {
    title   "Worst path of the block"
    from    {}
    through {}
    to      {}
  }
}
