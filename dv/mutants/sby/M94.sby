[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -f {gold} --top bt_bg_rom
hierarchy -top bt_bg_rom
proc
flatten
rename bt_bg_rom gold
design -stash gold
read_slang -DSYNTHESIS -f {gate} --top bt_bg_rom
hierarchy -top bt_bg_rom
proc
flatten
rename bt_bg_rom gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -keepdc -fine
opt_merge -share_all
opt_clean
setundef -anyseq
setundef -zero -init
stat
