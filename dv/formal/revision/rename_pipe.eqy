[gold]
read_slang {gold} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

[gate]
read_slang {gate} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

# The rename pipeline is kept with its submodules, and every other unit is a black box, whose
# inputs are compared like outputs. The design is flattened without merging equal signals,
# which picked different names on the two sides, and every net keeps one name only, because the
# ports of the modules split out of the pipeline repeat the names of the pipeline's own nets.
[script]
blackbox rmr_group_decode* rmr_map_table* rmr_free_list* rmr_rename_log* rmr_commit_map* rmr_recovery* rmr_share_buffer* rmr_bypass_pred*
hierarchy -top rmr_rat
proc
flatten
opt_clean -purge
memory_map
opt_clean

[match *]
gold-nomatch *.clk_i
gate-nomatch *.clk_i
gold-nomatch *.rst_ni
gate-nomatch *.rst_ni

[strategy sat]
use sat
depth 5
