-f dv/tb/rmr_tb.f
dv/unit/idle_unknown/rmr_idle_unknown_env.sv
dv/unit/idle_unknown/rmr_idle_unknown_tb.sv
