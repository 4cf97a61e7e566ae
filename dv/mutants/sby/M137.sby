[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M137_bind.sv --top bt_enc_ldpc
prep -top bt_enc_ldpc
