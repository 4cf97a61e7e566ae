[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_reg_slice
prep -top bt_reg_slice

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_reg_slice
prep -top bt_reg_slice

[match *]
gold-nomatch push

[partition *]
amend o_ready

[strategy sby]
use sby
depth 10
engine smtbmc yices
