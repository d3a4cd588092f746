+incdir+rtl
rtl/mtk_regs_channel.v
rtl/mtk_regs.v
dv/checkers/mtk_regs_checker.sv
dv/unit/regs/regs_header_dpi.c
dv/unit/regs/tb_regs.sv
