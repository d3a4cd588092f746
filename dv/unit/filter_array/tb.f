+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_filter_coeffs.v
rtl/mtk_filter_clip.v
rtl/mtk_filter_mac.v
rtl/mtk_filter_line.v
rtl/mtk_filter_array.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_filter_array_checker.sv
dv/unit/filter_array/tb_filter_array.sv
