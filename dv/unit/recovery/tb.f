rtl/rmr_pkg.sv
rtl/rmr_recovery.sv
dv/unit/recovery/rmr_recovery_env.sv
dv/unit/recovery/rmr_recovery_tb.sv
