[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {proofs}/M188_bind.sv --top bt_csr
prep -top bt_csr
