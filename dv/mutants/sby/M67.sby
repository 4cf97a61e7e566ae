[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 -f {gold} {macros} --top bt_dpath
hierarchy -top bt_dpath
proc
flatten
rename bt_dpath gold
design -stash gold
read_slang -DSYNTHESIS --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 -f {gate} {macros} --top bt_dpath
hierarchy -top bt_dpath
proc
flatten
rename bt_dpath gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_slang -DSYNTHESIS {macros} --top fakeregfile_128x64 --top fakeregfile_64x64 --top fakeregfile_32x46
blackbox fakeregfile_*
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
memory
opt -keepdc -fine
opt_merge -share_all
opt -keepdc -fine
opt_clean
cutpoint -blackbox
setundef -anyseq
setundef -zero -init
stat
