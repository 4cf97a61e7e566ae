[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_jobq_segment
prep -top bt_jobq_segment

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_jobq_segment
prep -top bt_jobq_segment

[strategy sby]
use sby
depth 3
engine smtbmc yices
