[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/bg_padding_bind.sv --top bt_dsched
prep -top bt_dsched
