[tasks]
order harq base
order_cover harq base
bound harq
table
pair

[options]
order: mode prove
order: depth 2
order_cover: mode cover
order_cover: depth 12
bound: mode prove
bound: depth 2
table: mode prove
table: depth 1
pair: mode prove
pair: depth 1

[engines]
order: smtbmc bitwuzla
order_cover: smtbmc yices
bound: smtbmc bitwuzla
table: smtbmc yices
pair: smtbmc yices

[script]
base: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_env_fv -f ../../haz.f
bound: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_env_fv -G CHECK_BOUND=1 -f ../../haz.f
table: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_table_env_fv -f ../../haz.f
pair: read_slang -DSYNTHESIS -DFORMAL --top bt_haz_pair_env_fv -f ../../haz.f
harq: prep -top bt_haz_env_fv
harq: cutpoint w:u_harq.op_ready w:u_harq.result_valid w:u_harq.result w:u_harq.view
harq: cutpoint w:u_harq.comb_cmd_ready w:u_harq.land_take w:u_harq.comb_invalid_valid w:u_harq.comb_invalid_job
harq: cutpoint w:u_harq.unpack_push_ready w:u_harq.block_err_take
table: prep -top bt_haz_table_env_fv
pair: prep -top bt_haz_pair_env_fv
opt_clean
memory_map
opt_clean
opt -fast
splitcells
opt_clean
