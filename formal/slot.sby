[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL --top bt_slot_env_fv -f ../../slot.f
cover: read_slang -DSYNTHESIS -DFORMAL --top bt_slot_env_fv -G SWEPT=1 -f ../../slot.f
prep -top bt_slot_env_fv
cutpoint w:u_slot.ram_rdata w:u_slot.view_rdata
opt_clean
memory_map
opt_clean
opt -fast
splitcells
opt_clean
