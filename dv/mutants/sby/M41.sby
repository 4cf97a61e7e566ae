[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M41_bind.sv --top bt_jobq
prep -top bt_jobq
cutpoint bt_ram_1r1w
