+incdir+rtl
+incdir+dv/unit/fll_timing
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_sram_2p.v
rtl/mtk_ctx_bank.v
rtl/mtk_mult.v
rtl/mtk_sine_table.v
rtl/mtk_derotator.v
rtl/mtk_decimator.v
rtl/mtk_filter_coeffs.v
rtl/mtk_filter_clip.v
rtl/mtk_filter_mac.v
rtl/mtk_filter_line.v
rtl/mtk_filter_array.v
rtl/mtk_timing_sincos.v
rtl/mtk_timing_loop.v
rtl/mtk_farrow.v
rtl/mtk_fll_timing.v
dv/checkers/mtk_ctx_bank_checker.sv
dv/checkers/mtk_sram_bank_checker.sv
dv/checkers/mtk_derotator_checker.sv
dv/checkers/mtk_decimator_checker.sv
dv/checkers/mtk_filter_array_checker.sv
dv/checkers/mtk_fll_timing_checker.sv
dv/unit/fll_timing/tb_fll_timing_lock.sv
dv/unit/fll_timing/tb_fll_timing_fll.sv
dv/unit/fll_timing/tb_fll_timing_chain.sv
dv/unit/fll_timing/tb_fll_timing_events.sv
dv/unit/fll_timing/tb_fll_timing_pullin.sv
dv/unit/fll_timing/tb_fll_timing_exact.sv
