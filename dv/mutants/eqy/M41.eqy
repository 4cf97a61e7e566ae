[gold]
read_slang -DSYNTHESIS -f {gold} {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeregfile_64x64.sv {proofs}/M41_env.sv --top bt_jobq_sched_room
prep -flatten -top bt_jobq_sched_room

[gate]
read_slang -DSYNTHESIS -f {gate} {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeregfile_64x64.sv {proofs}/M41_env.sv --top bt_jobq_sched_room
prep -flatten -top bt_jobq_sched_room

[match *]
gold-nomatch u_sched.i_enq_valid
gold-nomatch u_sched.u_jobs.i_we

[strategy sby]
use sby
depth 10
engine smtbmc yices
