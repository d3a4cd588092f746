+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_freq_cordic.v
rtl/mtk_freq_est.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_freq_est_checker.sv
dv/unit/freq_est/tb_freq_est.sv
