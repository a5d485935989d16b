# TMR survival check for ak_tmr_reg (run from the repository root by
# syn/tmr_keep_check.sh). tmr_keep_top holds one ak_tmr_reg of WIDTH 8:
# 3*8 copy flip-flops plus the ak_mismatch flip-flop must remain.

# 1. Flat read (read_slang flattens by default), flattening synthesis, then
#    the hardest merging yosys has.
read_slang -Irtl/include rtl/common/ak_tmr_reg.v rtl/common/ak_tmr_reg_copy.v syn/tmr_keep_top.v --top tmr_keep_top
synth -flatten -top tmr_keep_top
opt -full
opt_merge -share_all
opt_clean
stat
select -assert-count 25 t:$_*DFF*
design -reset

# 2. Hierarchical read as the ORFS flow does (--keep-hierarchy), synth -top,
#    then remove every keep_hierarchy, flatten and merge again.
read_slang --keep-hierarchy -Irtl/include rtl/common/ak_tmr_reg.v rtl/common/ak_tmr_reg_copy.v syn/tmr_keep_top.v --top tmr_keep_top
synth -top tmr_keep_top
stat
setattr -mod -unset keep_hierarchy
flatten
opt -full
opt_merge -share_all
opt_clean
stat
select -assert-count 25 t:$_*DFF*
design -reset

# 3. Reset synchronizer with four copies of its last stage: the first stage
#    and the four copies must remain.
read_slang rtl/common/ak_rst_sync.v --top ak_rst_sync -G COPIES=4
synth -flatten -top ak_rst_sync
opt -full
opt_merge -share_all
opt_clean
stat
select -assert-count 5 t:$_*DFF*
