[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -f {gold} {macros} {proofs}/M129_bind.sv --top bt_enc_seg
prep -top bt_enc_seg
