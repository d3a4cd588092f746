+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_ds_cand_stream.v
rtl/mtk_ds_cand.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_ds_cand_checker.sv
dv/unit/ds_cand/tb_ds_cand.sv
