+incdir+rtl
+incdir+dv/unit/decimator
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_agc.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_agc_checker.sv
dv/unit/agc/tb_agc.sv
