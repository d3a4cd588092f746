+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_sram_2p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_farrow.v
rtl/mtk_freq_cordic.v
rtl/mtk_sine_table.v
rtl/mtk_ds_track_corr.v
rtl/mtk_ds_track_symbol.v
rtl/mtk_ds_track_pull.v
rtl/mtk_ds_track.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_ds_track_checker.sv
dv/unit/ds_track/tb_ds_track.sv
