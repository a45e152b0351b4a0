rtl/rmr_pkg.sv
rtl/rmr_clock_gate.sv
rtl/rmr_ram_sp.sv
rtl/rmr_ram_1r1w.sv
rtl/rmr_group_decode.sv
rtl/rmr_map_table.sv
rtl/rmr_free_list.sv
rtl/rmr_rename_log.sv
rtl/rmr_commit_map.sv
rtl/rmr_recovery.sv
rtl/rmr_share_buffer.sv
rtl/rmr_bypass_pred.sv
rtl/rmr_rename_bypass.sv
rtl/rmr_rename_r1.sv
rtl/rmr_rename_r2.sv
rtl/rmr_rename_dispatch.sv
rtl/rmr_rename_events.sv
rtl/rmr_rename_share_ports.sv
rtl/rmr_rename_r2_state.sv
rtl/rmr_rename_pipe.sv
rtl/rmr_rat.sv
