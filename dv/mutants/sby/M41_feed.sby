[options]
mode prove
depth 1

[engines]
# yices had not finished the induction step after six minutes
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M41_feed_bind.sv --top bt_jobq
prep -top bt_jobq

# the scheduler is cut away, its readiness and deliveries free within the bound's assumptions
cutpoint w:segmented_ready w:pick_valid w:emit_idle
# the count needs only the fetch unit's count of held slots, the free identifiers, the parser's
# valid and the segmentation state, so every other register of those units is cut free
cutpoint w:u_fetch.*_r w:u_fetch.used_r %d
cutpoint w:u_ids.*_r w:u_ids.free_r %d
cutpoint w:u_parse.*_r w:u_parse.valid_r %d
cutpoint w:u_segment.*_r w:u_segment.state_r %d
select -assert-min 4 t:$check t:$assert t:$assume %u %u

delete -output o:*
opt_clean
memory_map
opt_clean
stat
