+incdir+rtl
+incdir+dv/unit/decimator
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_sine_table.v
rtl/mtk_derotator.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_derotator_checker.sv
dv/unit/derotator/tb_derotator.sv
