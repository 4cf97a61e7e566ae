[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_enc_out_hdr
prep -top bt_enc_out_hdr

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_enc_out_hdr
prep -top bt_enc_out_hdr

[strategy sby]
use sby
depth 10
engine smtbmc yices
