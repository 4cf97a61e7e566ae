[tasks]
queue free
queue_bmc free
rate bound lemmas
rate_tags free lemmas
rate_cover bound

[options]
queue: mode bmc
queue: depth 2
queue_bmc: mode bmc
queue_bmc: depth 14
rate: mode prove
rate: depth 1
rate_tags: mode prove
rate_tags: depth 1
rate_cover: mode cover
rate_cover: depth 36

[engines]
smtbmc yices

[script]
free: read_slang -DSYNTHESIS -DFORMAL --top bt_wr_env_fv -f ../../wr.f
bound: read_slang -DSYNTHESIS -DFORMAL --top bt_wr_env_fv -G B_BOUND=8 -f ../../wr.f
prep -top bt_wr_env_fv
queue: chformal -assert -remove bt_wr_env_fv/l_order_empty bt_wr_env_fv/l_feed bt_wr_env_fv/l_rate* bt_wr_env_fv/l_prefetch_supply bt_wr_env_fv/l_tags_free bt_wr_env_fv/l_aw_tags bt_wr_env_fv/l_w_tags
lemmas: chformal -assert2assume bt_wr_env_fv/*_burst bt_wr_env_fv/*_open bt_wr_env_fv/*_head bt_wr_env_fv/*_next bt_wr_env_fv/*_newest bt_wr_env_fv/l_bursts_closed
rate_cover: chformal -assert -remove bt_wr_env_fv
opt_clean
memory_map
opt_clean
opt -fast
splitcells
opt_clean
