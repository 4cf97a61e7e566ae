[tasks]
prove small
prove_full full
cover small

[options]
prove: mode prove
prove: depth 2
prove_full: mode prove
prove_full: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
small: read_slang -DSYNTHESIS -DFORMAL --top bt_enc_pack_env_fv -f ../../enc_pack.f
full: read_slang -DSYNTHESIS -DFORMAL --top bt_enc_pack_env_fv -G IN_W=64 -G OUT_W=256 -f ../../enc_pack.f
prep -top bt_enc_pack_env_fv
opt_clean
