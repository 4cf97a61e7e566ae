[tasks]
order base
order_cover base
bound

[options]
order: mode prove
order: depth 2
order_cover: mode cover
order_cover: depth 12
bound: mode prove
bound: depth 2

[engines]
order: smtbmc bitwuzla
order_cover: smtbmc yices
bound: smtbmc bitwuzla

[script]
base: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_env_fv -f ../../haz.f
bound: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_env_fv -G CHECK_BOUND=1 -f ../../haz.f
prep -top bt_haz_env_fv
cutpoint w:u_harq.op_ready w:u_harq.result_valid w:u_harq.result w:u_harq.view
cutpoint w:u_harq.comb_cmd_ready w:u_harq.land_take w:u_harq.comb_invalid_valid w:u_harq.comb_invalid_job
opt_clean
memory_map
opt_clean
opt -fast
splitcells
opt_clean
