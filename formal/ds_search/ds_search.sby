[tasks]
pairing2
pairing4
progress2
progress4
line2
line4
fft

[options]
mode prove
fft: depth 48

[engines]
pairing2: abc pdr
pairing4: abc pdr
progress2: abc pdr
progress4: abc pdr
line2: abc pdr
line4: abc pdr
fft: smtbmc yices

[script]
progress2: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_search_formal_top.sv mtk_sram_1p.v mtk_ctx_bank.v mtk_ds_line.v mtk_ds_twiddles.v mtk_ds_fft_rotate.v mtk_ds_fft_butterfly.v mtk_ds_fft_swap.v mtk_ds_fft_power.v mtk_ds_fft.v mtk_ds_cand_stream.v mtk_ds_cand.v mtk_ds_search.v --top mtk_ds_search_formal_top -G NUM_CHANNELS=2
progress4: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_search_formal_top.sv mtk_sram_1p.v mtk_ctx_bank.v mtk_ds_line.v mtk_ds_twiddles.v mtk_ds_fft_rotate.v mtk_ds_fft_butterfly.v mtk_ds_fft_swap.v mtk_ds_fft_power.v mtk_ds_fft.v mtk_ds_cand_stream.v mtk_ds_cand.v mtk_ds_search.v --top mtk_ds_search_formal_top -G NUM_CHANNELS=4
pairing2: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_cand_formal_top.sv mtk_sram_1p.v mtk_ctx_bank.v mtk_ds_cand_stream.v mtk_ds_cand.v --top mtk_ds_cand_formal_top -G NUM_CHANNELS=2
pairing4: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_cand_formal_top.sv mtk_sram_1p.v mtk_ctx_bank.v mtk_ds_cand_stream.v mtk_ds_cand.v --top mtk_ds_cand_formal_top -G NUM_CHANNELS=4
line2: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_line_formal_top.sv mtk_ds_line.v mtk_sram_1p.v --top mtk_ds_line_formal_top -G NUM_CHANNELS=2
line4: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_formal_env.sv mtk_ds_line_formal_top.sv mtk_ds_line.v mtk_sram_1p.v --top mtk_ds_line_formal_top -G NUM_CHANNELS=4
fft: read_slang -DFORMAL -I. --allow-hierarchical-const mtk_ds_fft_formal_top.sv mtk_ds_twiddles.v mtk_ds_fft_rotate.v mtk_ds_fft_butterfly.v mtk_ds_fft_swap.v mtk_ds_fft_power.v mtk_ds_fft.v --top mtk_ds_fft_formal_top
prep
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
pairing2: mtk_ds_cand_formal_top.sv
pairing4: mtk_ds_cand_formal_top.sv
progress2: mtk_ds_search_formal_top.sv
progress4: mtk_ds_search_formal_top.sv
mtk_ds_formal_env.sv
line2: mtk_ds_line_formal_top.sv
line4: mtk_ds_line_formal_top.sv
fft: mtk_ds_fft_formal_top.sv
../../rtl/mtk_defs.vh
../../rtl/mtk_ds_defs.vh
../../rtl/mtk_ds_line.v
../../rtl/mtk_ds_twiddles.v
../../rtl/mtk_ds_fft_rotate.v
../../rtl/mtk_ds_fft_butterfly.v
../../rtl/mtk_ds_fft_swap.v
../../rtl/mtk_ds_fft_power.v
../../rtl/mtk_ds_fft.v
../../rtl/mtk_ctx_bank.v
../../rtl/mtk_ds_cand_stream.v
../../rtl/mtk_ds_cand.v
../../rtl/mtk_ds_search.v
../../rtl/mtk_sram_1p.v
