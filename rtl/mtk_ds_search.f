+incdir+rtl
rtl/mtk_sram_1p.v
rtl/mtk_ctx_bank.v
rtl/mtk_ds_line.v
rtl/mtk_ds_twiddles.v
rtl/mtk_ds_fft_rotate.v
rtl/mtk_ds_fft_butterfly.v
rtl/mtk_ds_fft_swap.v
rtl/mtk_ds_fft_power.v
rtl/mtk_ds_fft.v
rtl/mtk_ds_cand_stream.v
rtl/mtk_ds_cand.v
rtl/mtk_ds_search.v
