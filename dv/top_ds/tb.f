-f rtl/mtk_ds_top.f
-f dv/models/models.f
+incdir+dv/tb
dv/checkers/mtk_axis_checker.sv
dv/checkers/mtk_apb_checker.sv
dv/tb/mtk_reset_if.sv
dv/tb/mtk_axis_if.sv
dv/tb/mtk_apb_if.sv
dv/tb/mtk_tb_pkg.sv
dv/tb/tb_ds_top.sv
dv/checkers/mtk_ds_line_checker.sv
dv/checkers/mtk_ds_fft_checker.sv
dv/checkers/mtk_ds_cand_checker.sv
dv/checkers/mtk_ds_search_checker.sv
