[tasks]
progress
frame
isolation

[options]
progress: mode prove
frame: mode prove
isolation: mode bmc
isolation: depth 60

[engines]
progress: abc pdr
frame: abc pdr
isolation: smtbmc bitwuzla

[script]
progress: read_slang -DFORMAL -I. mtk_ctx_formal_top.sv mtk_ctx_engine.v mtk_ctx_bank.v mtk_sram_1p.v mtk_sram_2p.v --top mtk_ctx_formal_top
frame: read_slang -DFORMAL -I. mtk_ctx_formal_top.sv mtk_ctx_frame_props.sv mtk_ctx_engine.v mtk_ctx_bank.v mtk_sram_1p.v mtk_sram_2p.v --top mtk_ctx_formal_top
isolation: read_slang -DFORMAL -I. mtk_ctx_miter.sv mtk_ctx_engine.v mtk_ctx_bank.v mtk_sram_1p.v mtk_sram_2p.v --top mtk_ctx_miter
prep
memory_map

[files]
mtk_ctx_formal_top.sv
frame: mtk_ctx_frame_props.sv
isolation: mtk_ctx_miter.sv
../../rtl/mtk_defs.vh
../../rtl/mtk_ctx_engine.v
../../rtl/mtk_ctx_bank.v
../../rtl/mtk_sram_1p.v
../../rtl/mtk_sram_2p.v
