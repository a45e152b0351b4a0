[gold]
read_slang {gold} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

[gate]
read_slang {gate} --top rmr_rat -G Build={build} --ignore-assertions --keep-hierarchy

# The commit pipeline is kept, and every other unit is a black box. In a build without memory
# bypass the training request has no reader, so only the inputs of the boxes can show it.
# Internal net names are purged as well, because a mutant that turns on the training leaves
# the request's named net in rmr_rat without a driver, and the check compares it as unknown.
[script]
blackbox rmr_rename_pipe* rmr_map_table* rmr_group_decode* rmr_free_list* rmr_rename_log* rmr_recovery* rmr_share_buffer* rmr_bypass_pred*
prep -top rmr_rat -flatten
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 5
