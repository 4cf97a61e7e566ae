[tasks]
order cut base
order_cover cut base
drain cut
room port
room_cover port

[options]
order: mode prove
order: depth 1
order_cover: mode cover
order_cover: depth 40
drain: mode prove
drain: depth 1
room: mode bmc
room: depth 36
room_cover: mode cover
room_cover: depth 24

[engines]
order: smtbmc yices
order_cover: smtbmc yices
drain: smtbmc yices
room: abc bmc3
room_cover: smtbmc yices

[script]
base: read_slang -DSYNTHESIS -DFORMAL --top bt_rob_env_fv -f ../../rob.f
drain: read_slang -DSYNTHESIS -DFORMAL --top bt_rob_env_fv -G CHECK_PROGRESS=1 -f ../../rob.f
port: read_slang -DSYNTHESIS -DFORMAL --top bt_rob_env_fv -G READY_PORT=1 -f ../../rob.f
prep -top bt_rob_env_fv
cut: cutpoint w:u_out.space w:u_out.abort_mask w:job_free_valid w:job_free_id
port: cutpoint w:u_out.head_done w:u_out.head_status w:u_out.head_flags
port: chformal -assert -remove bt_rob_env_fv/* bt_rob_env_fv/g_port.l_room %d
port: chformal -cover -remove bt_rob_env_fv/rob_fv.*
cutpoint w:u_out.rd_data
opt_clean
memory_map
opt_clean
opt -fast
splitcells
opt_clean
