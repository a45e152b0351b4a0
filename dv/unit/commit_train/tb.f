rtl/rmr_pkg.sv
rtl/rmr_commit_map.sv
dv/unit/commit_train/rmr_commit_train_env.sv
dv/unit/commit_train/rmr_commit_train_tb.sv
