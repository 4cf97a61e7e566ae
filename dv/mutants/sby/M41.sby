[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M41_bind.sv --top bt_jobq
prep -top bt_jobq

# the count argument needs none of the job data, the picks or the emitter's timing
cutpoint w:u_segment.*_r w:u_segment.state_r %d
cutpoint w:u_sched.choice w:emit_idle
select -assert-min 4 t:$check t:$assert t:$assume %u %u

# keep only the logic that the checks read
delete -output o:*
opt_clean
memory_map
opt_clean
stat
