[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/rom_request_bind.sv --top bt_dsched_fill
prep -top bt_dsched_fill
