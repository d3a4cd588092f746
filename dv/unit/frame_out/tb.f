+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_1p.v
rtl/mtk_sram_2p.v
rtl/mtk_frame_queue.v
rtl/mtk_axis_reader.v
rtl/mtk_frame_out.v
dv/checkers/mtk_frame_out_checker.sv
dv/unit/frame_out/tb_frame_out.sv
