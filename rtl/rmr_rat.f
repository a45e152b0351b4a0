rmr_pkg.sv
rmr_group_decode.sv
rmr_map_table.sv
rmr_free_list.sv
rmr_rename_log.sv
rmr_commit_map.sv
rmr_recovery.sv
rmr_rename_pipe.sv
rmr_rat.sv
