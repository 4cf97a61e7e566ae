[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top bt_disp_close_env_fv -f ../../disp_close.f
prep -top bt_disp_close_env_fv
opt_clean
memory_map
opt_clean
opt -fast
