[gold]
read_slang {gold} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

[gate]
read_slang {gate} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

# The decoder and the rename pipeline are kept, and every other unit is a black box.
[script]
blackbox rmr_map_table* rmr_free_list* rmr_rename_log* rmr_commit_map* rmr_recovery*
prep -top rmr_rat -flatten
memory_map
opt_clean

# The decoder's outputs are not matched, so a field that the pipeline never reads is
# judged where it would show: at the pipeline's registers and at the boxes' inputs.
[match *]
gold-nomatch r1_dec
gold-nomatch u_group_decode.*
gold-nomatch u_rename_pipe.r1_dec_i

[strategy sat]
use sat
depth 5
