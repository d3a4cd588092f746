# ============================================================================
# M40.ys : carrier estimator against its M40 mutant
# ============================================================================
# step_reg is left unmatched, since the mutant loads it with 31 instead of 0
# on a restart. Every other net of the two designs must stay equal.

# Designs
read_slang -I gold/rtl gold/rtl/mtk_freq_est.v gold/rtl/mtk_freq_cordic.v gold/rtl/mtk_mult.v gold/rtl/mtk_ctx_bank.v gold/rtl/mtk_sram_1p.v --top mtk_freq_est -G NUM_CHANNELS=4
prep -top mtk_freq_est
memory_map
opt_clean
flatten
rename mtk_freq_est gold
design -stash gold

read_slang -I gate/rtl gate/rtl/mtk_freq_est.v gate/rtl/mtk_freq_cordic.v gate/rtl/mtk_mult.v gate/rtl/mtk_ctx_bank.v gate/rtl/mtk_sram_1p.v --top mtk_freq_est -G NUM_CHANNELS=4
prep -top mtk_freq_est
memory_map
opt_clean
flatten
rename mtk_freq_est gate
design -stash gate

# Proof
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist M40.blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
