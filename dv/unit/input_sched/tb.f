+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_2p.v
rtl/mtk_input_sched.v
dv/checkers/mtk_sram_bank_checker.sv
dv/checkers/mtk_input_sched_checker.sv
dv/unit/input_sched/tb_input_sched.sv
