+incdir+rtl
+incdir+dv/unit/decimator
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_burst_det.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_burst_det_checker.sv
dv/unit/burst_det/tb_burst_det.sv
