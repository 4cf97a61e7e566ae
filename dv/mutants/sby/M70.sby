[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} {repo}/rtl/macros/bt_fakeram_model.sv {repo}/rtl/macros/bt_fakeregfile_model.sv {repo}/rtl/macros/fakeram7_128x64.sv {repo}/rtl/macros/fakeram7_2048x39.sv {repo}/rtl/macros/fakeram7_256x256.sv {repo}/rtl/macros/fakeram7_256x32.sv {repo}/rtl/macros/fakeram7_256x34.sv {repo}/rtl/macros/fakeram7_64x21.sv {repo}/rtl/macros/fakeram7_64x25.sv {repo}/rtl/macros/fakeram7_64x256.sv {repo}/rtl/macros/fakeram7_64x28.sv {repo}/rtl/macros/fakeram_256x128.sv {repo}/rtl/macros/fakeram_256x64.sv {repo}/rtl/macros/fakeram_32x46.sv {repo}/rtl/macros/fakeram_512x8.sv {repo}/rtl/macros/fakeram_64x20.sv {repo}/rtl/macros/fakeram_64x22.sv {repo}/rtl/macros/fakeregfile_128x64.sv {repo}/rtl/macros/fakeregfile_32x46.sv {repo}/rtl/macros/fakeregfile_64x64.sv {proofs}/M70_bind.sv --top bt_chk
prep -top bt_chk
