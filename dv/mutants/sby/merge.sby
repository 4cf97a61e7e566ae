[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal {proofs}/equiv_assert.v
proc
design -stash equiv_map

read_slang -DSYNTHESIS --keep-hierarchy --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 -f {gold} {macros} --top {module}
hierarchy -top {module}
proc {module}
memory {module}
opt_clean {module}
# an x on either side becomes a free value, so an x that only one side has must be harmless
setundef -undriven -anyseq {module}
rename {module} gold
blackbox A:top %n
design -stash gold

read_slang -DSYNTHESIS --keep-hierarchy --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 -f {gate} {macros} --top {module}
hierarchy -top {module}
proc {module}
memory {module}
opt_clean {module}
setundef -undriven -anyseq {module}
rename {module} gate
design -stash gate

# submodules come from unchanged sources, so the original's copies serve both sides
design -copy-from gold -as gold gold
design -copy-from gold =A:blackbox
design -copy-from gate -as gate gate
select -assert-none =A:init

# merge identical cells across the two sides
equiv_make gold gate equiv
hierarchy -top equiv
select -assert-min 1 t:$equiv
equiv_struct -icells
# the new pairs that the merge leaves undriven are kept for the prover
setattr -set keep 1 t:$equiv
opt_clean
equiv_status
equiv_remove

# an unmerged pair is left to the prover, its registers starting from zero on both sides
setundef -zero -init
techmap -map %equiv_map t:$equiv
cutpoint -blackbox
opt_clean
setundef -anyseq
stat
