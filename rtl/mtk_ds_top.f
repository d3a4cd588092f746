+incdir+rtl
rtl/mtk_sram_1p.v
rtl/mtk_sram_2p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_input_sched.v
rtl/mtk_ctx_engine.v
rtl/mtk_agc.v
rtl/mtk_burst_det.v
rtl/mtk_sine_table.v
rtl/mtk_derotator.v
rtl/mtk_decimator.v
rtl/mtk_filter_coeffs.v
rtl/mtk_filter_clip.v
rtl/mtk_filter_mac.v
rtl/mtk_filter_line.v
rtl/mtk_filter_array.v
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
rtl/mtk_farrow.v
rtl/mtk_freq_cordic.v
rtl/mtk_ds_track_corr.v
rtl/mtk_ds_track_symbol.v
rtl/mtk_ds_track_pull.v
rtl/mtk_ds_track.v
rtl/mtk_pll_log_table.v
rtl/mtk_pll_recip_table.v
rtl/mtk_dd_pll.v
rtl/mtk_crc16.v
rtl/mtk_sync_search.v
rtl/mtk_frame_sync.v
rtl/mtk_frame_queue.v
rtl/mtk_axis_reader.v
rtl/mtk_frame_out.v
rtl/mtk_regs_store.v
rtl/mtk_regs.v
rtl/mtk_ds_top.v
