+incdir+rtl
+incdir+dv/unit/decimator
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_decimator.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_decimator_checker.sv
dv/unit/decimator/tb_decimator.sv
