# ============================================================================
# M42.eqy : decision PLL against its M42 mutant
# ============================================================================

[gold]
read_slang -I gold/rtl gold/rtl/mtk_dd_pll.v gold/rtl/mtk_ctx_bank.v gold/rtl/mtk_sram_1p.v gold/rtl/mtk_mult.v gold/rtl/mtk_sine_table.v gold/rtl/mtk_pll_recip_table.v gold/rtl/mtk_pll_log_table.v --top mtk_dd_pll -G NUM_CHANNELS=4
prep -top mtk_dd_pll
memory_map
opt_clean

[gate]
read_slang -I gate/rtl gate/rtl/mtk_dd_pll.v gate/rtl/mtk_ctx_bank.v gate/rtl/mtk_sram_1p.v gate/rtl/mtk_mult.v gate/rtl/mtk_sine_table.v gate/rtl/mtk_pll_recip_table.v gate/rtl/mtk_pll_log_table.v --top mtk_dd_pll -G NUM_CHANNELS=4
prep -top mtk_dd_pll
memory_map
opt_clean

[strategy sat]
use sat
depth 5
