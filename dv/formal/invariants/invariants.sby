# Register invariants of rmr_rat on the formal build, one task a proof.
# Every proof is bounded model checking from reset: a task passes when no
# trace of up to its depth in cycles (reset included) breaks its assertion.
# No proof is by induction. The reach task shows the step at which the
# traffic first reaches each cover point, bypass, trim and zombie release
# among them. The bypass predictor is read from the cut library, in which
# its lookup result is a free input of every cycle.

[tasks]
free_or_mapped
shared_counts
alloc_unmapped
drain_lists
drain_buffer
reach

[options]
free_or_mapped: mode bmc
free_or_mapped: depth 9
shared_counts: mode bmc
shared_counts: depth 9
alloc_unmapped: mode bmc
alloc_unmapped: depth 11
drain_lists: mode bmc
drain_lists: depth 10
drain_buffer: mode bmc
drain_buffer: depth 10
reach: mode cover
reach: depth 13
vcd off
timeout 7200

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f rtl/rmr_rat.f --libmap cut.map -L cut rmr_invariants.sv rmr_invariants_bind.sv rmr_invariants_env.sv --top rmr_invariants_env
free_or_mapped: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=1
shared_counts: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=16
alloc_unmapped: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=2
drain_lists: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=4
drain_buffer: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=8
reach: read_slang rtl/rmr_pkg.sv rmr_invariants_top.sv --top rmr_invariants_top -G Check=0
hierarchy -top rmr_invariants_top
cutpoint -blackbox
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
rmr_bypass_pred_cut.sv
rmr_formal_free.sv
cut.map
