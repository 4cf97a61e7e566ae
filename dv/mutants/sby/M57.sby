[options]
mode prove
depth 6
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M57_bind.sv --top bt_load
prep -top bt_load
