[gold]
read_slang -DSYNTHESIS -f {gold} {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeregfile_128x64.sv {repo}/rtl/macros/fakeregfile_64x64.sv --top bt_dpath
prep -top bt_dpath

[gate]
read_slang -DSYNTHESIS -f {gate} {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeregfile_128x64.sv {repo}/rtl/macros/fakeregfile_64x64.sv --top bt_dpath
prep -top bt_dpath

[strategy sby]
use sby
depth 10
engine smtbmc yices
