[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top bt_enc_hand_env_fv -f ../../enc_hand.f
prep -top bt_enc_hand_env_fv
opt_clean
memory_map
opt_clean
