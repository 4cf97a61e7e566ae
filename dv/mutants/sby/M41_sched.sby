[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M41_sched_bind.sv --top bt_jobq_sched
prep -top bt_jobq_sched

# the count needs no job data, entry time or aging compare
cutpoint w:choice
select -assert-min 4 t:$check t:$assert t:$assume %u %u

delete -output o:*
opt_clean
memory_map
opt_clean
stat
