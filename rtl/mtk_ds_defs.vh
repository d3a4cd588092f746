// ============================================================================
// mtk_ds_defs.vh : Mintaka-DS widths, fields and codes
// ============================================================================
`ifndef MTK_DS_DEFS_VH
`define MTK_DS_DEFS_VH

`include "mtk_defs.vh"

// ----------------------------------------------------------------------------
// Spreading code and air frame
// ----------------------------------------------------------------------------
`define MTK_DS_CHIPS          64
`define MTK_DS_CODES          16
`define MTK_DS_CODE_SEL_W     4
`define MTK_DS_PREAMBLE_SYMS  64

// ----------------------------------------------------------------------------
// Slot tag, the Mintaka-RX tag with the DS configuration appended
// ----------------------------------------------------------------------------
`define MTK_DS_TAG_CODE       89:86
`define MTK_DS_TAG_THRESH     97:90
`define MTK_DS_TAG_W          98

// ----------------------------------------------------------------------------
// Search line, two samples per chip, 4-bit I and Q
// ----------------------------------------------------------------------------
`define MTK_DS_Q_W            4
`define MTK_DS_Q_MAX          7
`define MTK_DS_Q_SHIFT        7
`define MTK_DS_LINE_LEN       64
`define MTK_DS_PHASE_W        7
`define MTK_DS_FILL_W         7

// ----------------------------------------------------------------------------
// FFT word lengths (algorithm document, code search)
// ----------------------------------------------------------------------------
`define MTK_DS_TW_FRAC        8
`define MTK_DS_TW_W           10
`define MTK_DS_FFT_IN_W       6
`define MTK_DS_FFT_S1_W       8
`define MTK_DS_FFT_T1_W       9
`define MTK_DS_FFT_S2_W       11
`define MTK_DS_FFT_T2_W       12
`define MTK_DS_FFT_OUT_W      14
`define MTK_DS_ENERGY_W       13

// ----------------------------------------------------------------------------
// Bins and powers
// ----------------------------------------------------------------------------
`define MTK_DS_BIN_W          7
`define MTK_DS_BIN_MAX        34
`define MTK_DS_LANES          4
`define MTK_DS_POWER_W        16
`define MTK_DS_POWER_SHIFT    6

// ----------------------------------------------------------------------------
// Candidates, floor and detection
// ----------------------------------------------------------------------------
`define MTK_DS_CANDS          8
`define MTK_DS_CAND_IDX_W     3
`define MTK_DS_LOOKS          4
`define MTK_DS_LOOKS_W        3
`define MTK_DS_HANDOFF_LOOKS  2
`define MTK_DS_SUM_W          19
`define MTK_DS_FLOOR_FRAC     4
`define MTK_DS_FLOOR_W        20
`define MTK_DS_FLOOR_LEAK     8
`define MTK_DS_THRESH_W       8
`define MTK_DS_THRESH_FRAC    3
`define MTK_DS_THRESH_RESET   8'd40

// ----------------------------------------------------------------------------
// Search bank row, one per channel
// ----------------------------------------------------------------------------
`define MTK_DS_ROW_SEARCHING  0
`define MTK_DS_ROW_HALF_OPEN  1
`define MTK_DS_ROW_FLOOR_OK   2
`define MTK_DS_ROW_FILL       9:3
`define MTK_DS_ROW_FLOOR      29:10
`define MTK_DS_ROW_EVEN_P     45:30
`define MTK_DS_ROW_EVEN_K     52:46
`define MTK_DS_ROW_CAND_LSB   53
`define MTK_DS_ROW_W          477

// Candidate record at MTK_DS_ROW_CAND_LSB + i x MTK_DS_CAND_W
`define MTK_DS_CAND_VALID     0
`define MTK_DS_CAND_PHASE     7:1
`define MTK_DS_CAND_BIN       14:8
`define MTK_DS_CAND_SUM       33:15
`define MTK_DS_CAND_LOOKS     36:34
`define MTK_DS_CAND_EVEN      52:37
`define MTK_DS_CAND_W         53

`endif
