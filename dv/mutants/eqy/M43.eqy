[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_jobq_fetch
prep -top bt_jobq_fetch

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_jobq_fetch
prep -top bt_jobq_fetch

[strategy sby]
use sby
depth 10
engine smtbmc yices
