+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_sine_table.v
rtl/mtk_pll_log_table.v
rtl/mtk_pll_recip_table.v
rtl/mtk_dd_pll.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_dd_pll_checker.sv
dv/unit/dd_pll/tb_dd_pll.sv
