rtl/rmr_pkg.sv
rtl/rmr_clock_gate.sv
rtl/rmr_free_list.sv
dv/unit/free_list/rmr_free_list_tb.sv
