# Register invariants of rmr_rat on the formal build, one task a proof.
# Every proof is bounded model checking from reset: a task passes when no
# trace of up to its depth in cycles (reset included) breaks its assertion.
# No proof is by induction. The reach task shows that the traffic of the
# environment reaches shares, walks, restores, exceptions, register reuse and
# drains within its depth.

[tasks]
free_or_mapped
shared_counts
alloc_unmapped
drain_lists
drain_buffer
reach

[options]
free_or_mapped: mode bmc
free_or_mapped: depth 10
shared_counts: mode bmc
shared_counts: depth 9
alloc_unmapped: mode bmc
alloc_unmapped: depth 11
drain_lists: mode bmc
drain_lists: depth 12
drain_buffer: mode bmc
drain_buffer: depth 13
reach: mode cover
reach: depth 13
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f rtl/rmr_rat.f rmr_invariants.sv rmr_invariants_bind.sv rmr_invariants_env.sv --top rmr_invariants_env
free_or_mapped: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=1
shared_counts: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=16
alloc_unmapped: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=2
drain_lists: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=4
drain_buffer: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=8
reach: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=0
hierarchy -top rmr_invariants_top
proc
flatten
opt_clean
formalff -declockgate
prep -top rmr_invariants_top

[files]
rtl ../../../rtl
rmr_invariants.sv
rmr_invariants_bind.sv
rmr_invariants_env.sv
rmr_invariants_top.sv
