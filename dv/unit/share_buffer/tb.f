rtl/rmr_pkg.sv
rtl/rmr_clock_gate.sv
rtl/rmr_share_buffer.sv
dv/unit/share_buffer/rmr_share_buffer_tb.sv
