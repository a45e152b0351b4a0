rtl/rmr_pkg.sv
rtl/rmr_ram_sp.sv
rtl/rmr_ram_1r1w.sv
-f rtl/rmr_macros_sim.f
rtl/rmr_bypass_pred.sv
dv/unit/bypass_pred/rmr_bypass_pred_ref.sv
dv/unit/bypass_pred/rmr_bypass_pred_if.sv
dv/unit/bypass_pred/rmr_bypass_pred_tb.sv
