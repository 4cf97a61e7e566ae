[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M138_bind.sv --top bt_enc_ldpc
prep -top bt_enc_ldpc
