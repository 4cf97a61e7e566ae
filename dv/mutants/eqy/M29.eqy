[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_harq_haz
prep -top bt_harq_haz

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_harq_haz
prep -top bt_harq_haz

[strategy sby]
use sby
depth 10
engine smtbmc yices
