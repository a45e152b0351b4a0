[gold]
read_slang {gold} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

[gate]
read_slang {gate} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

# Every unit but the two free lists is a black box. The inputs of a box are compared like outputs.
[script]
blackbox rmr_rename_pipe* rmr_map_table* rmr_group_decode* rmr_rename_log* rmr_commit_map* rmr_recovery*
prep -top rmr_rat -flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5
