+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_crc16.v
rtl/mtk_sync_search.v
rtl/mtk_frame_sync.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_frame_sync_checker.sv
dv/unit/frame_sync/tb_frame_sync.sv
