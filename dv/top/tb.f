-f rtl/mtk_rx_top.f
-f dv/models/models.f
+incdir+dv/tb
dv/checkers/mtk_axis_checker.sv
dv/checkers/mtk_apb_checker.sv
dv/tb/mtk_reset_if.sv
dv/tb/mtk_axis_if.sv
dv/tb/mtk_apb_if.sv
dv/tb/mtk_tb_pkg.sv
dv/tb/mtk_frame_cover.sv
dv/tb/tb_top.sv
dv/checkers/mtk_agc_checker.sv
dv/checkers/mtk_burst_det_checker.sv
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_ctx_engine_checker.sv
dv/checkers/mtk_dd_pll_checker.sv
dv/checkers/mtk_decimator_checker.sv
dv/checkers/mtk_derotator_checker.sv
dv/checkers/mtk_filter_array_checker.sv
dv/checkers/mtk_fll_timing_checker.sv
dv/checkers/mtk_frame_out_checker.sv
dv/checkers/mtk_frame_sync_checker.sv
dv/checkers/mtk_input_sched_checker.sv
dv/checkers/mtk_regs_checker.sv
dv/checkers/mtk_sram_bank_checker.sv
dv/checkers/mtk_freq_est_checker.sv
