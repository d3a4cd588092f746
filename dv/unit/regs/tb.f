+incdir+rtl
-f dv/models/models.f
rtl/mtk_sram_2p.v
rtl/mtk_regs_store.v
rtl/mtk_regs.v
dv/checkers/mtk_sram_bank_checker.sv
dv/checkers/mtk_regs_checker.sv
dv/unit/regs/regs_header_dpi.c
dv/unit/regs/tb_regs.sv
dv/unit/ds_regs/ds_regs_header_dpi.c
dv/unit/ds_regs/tb_ds_regs.sv
