[gold]
read_slang -DSYNTHESIS -f {gold} --top bt_bg_rom
prep -top bt_bg_rom

[gate]
read_slang -DSYNTHESIS -f {gate} --top bt_bg_rom
prep -top bt_bg_rom

[strategy sby]
use sby
depth 10
engine smtbmc yices
