[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeregfile_128x64.sv {repo}/rtl/macros/fakeregfile_64x64.sv {proofs}/M65_bind.sv --top bt_dpath
prep -top bt_dpath
