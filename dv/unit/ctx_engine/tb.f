+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_sram_2p.v
rtl/mtk_ctx_bank.v
rtl/mtk_ctx_engine.v
dv/checkers/mtk_sram_bank_checker.sv
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_ctx_engine_checker.sv
dv/unit/ctx_engine/tb_ctx_engine.sv
dv/unit/ctx_engine/tb_ctx_bank.sv
