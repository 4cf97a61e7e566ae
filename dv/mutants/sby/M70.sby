[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M70_bind.sv --top bt_chk
prep -top bt_chk
