+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_ds_twiddles.v
rtl/mtk_ds_fft_rotate.v
rtl/mtk_ds_fft_butterfly.v
rtl/mtk_ds_fft_swap.v
rtl/mtk_ds_fft_power.v
rtl/mtk_ds_fft.v
rtl/mtk_ds_line.v
dv/unit/ds_fft/tb_ds_fft.sv
dv/checkers/mtk_ds_line_checker.sv
dv/checkers/mtk_ds_fft_checker.sv
