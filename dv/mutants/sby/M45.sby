[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M45_bind.sv --top bt_ingest_stream
prep -top bt_ingest_stream
cutpoint bt_ram_1r1w
