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
`define MTK_DS_LOOKS          7
`define MTK_DS_LOOKS_W        3
`define MTK_DS_HANDOFF_LOOKS  5
`define MTK_DS_ENTRY_SHIFT    1
`define MTK_DS_SUM_W          19
`define MTK_DS_FLOOR_FRAC     4
`define MTK_DS_FLOOR_W        20
`define MTK_DS_FLOOR_LEAK     8
`define MTK_DS_THRESH_W       8
`define MTK_DS_THRESH_FRAC    3
`define MTK_DS_THRESH_RESET   8'd47

// ----------------------------------------------------------------------------
// Search bank row, one per channel
// ----------------------------------------------------------------------------
// The floor, bin powers and sums are held in fewer bits than they are
// computed with, which their values never exceed.
`define MTK_DS_FLOOR_HELD_W   13
`define MTK_DS_POWER_HELD_W   15
`define MTK_DS_SUM_HELD_W     18

`define MTK_DS_ROW_SEARCHING  0
`define MTK_DS_ROW_HALF_OPEN  1
`define MTK_DS_ROW_FLOOR_OK   2
`define MTK_DS_ROW_FILL       9:3
`define MTK_DS_ROW_FLOOR      22:10
`define MTK_DS_ROW_EVEN_P     37:23
`define MTK_DS_ROW_EVEN_K     44:38
`define MTK_DS_ROW_CAND_LSB   45
`define MTK_DS_ROW_W          445

// Candidate record at MTK_DS_ROW_CAND_LSB + i x MTK_DS_CAND_W. A record is
// valid when its count of looks is not zero.
`define MTK_DS_CAND_PHASE     6:0
`define MTK_DS_CAND_BIN       13:7
`define MTK_DS_CAND_SUM       31:14
`define MTK_DS_CAND_LOOKS     34:32
`define MTK_DS_CAND_EVEN      49:35
`define MTK_DS_CAND_W         50

// ----------------------------------------------------------------------------
// Channel states, held by the tracking unit
// ----------------------------------------------------------------------------
`define MTK_DS_STATE_W        2
`define MTK_DS_ST_SEARCH      2'd0
`define MTK_DS_ST_PULL_IN     2'd1
`define MTK_DS_ST_TRACK       2'd2
`define MTK_DS_ST_FRAME       2'd3

// ----------------------------------------------------------------------------
// Handoff store, one row per channel, written at a detection
// ----------------------------------------------------------------------------
`define MTK_DS_HANDOFF_DELAY  16'd8
`define MTK_DS_HO_SIDX        15:0
`define MTK_DS_HO_GEN         19:16
`define MTK_DS_HO_PHASE       26:20
`define MTK_DS_HO_BIN         33:27
`define MTK_DS_HO_W           34

// 75 Hz per search bin, in 1/16 of a frequency-word LSB
`define MTK_DS_BIN_STEP       2048

// ----------------------------------------------------------------------------
// Slot schedule, clocks after issue unless noted
// ----------------------------------------------------------------------------
`define MTK_DS_SEARCH_IN      36
`define MTK_DS_SEARCH_LAT_MAX 112
`define MTK_DS_TRACK_IN       36
`define MTK_DS_TRACK_LAT      16
`define MTK_DS_FLLH_WRITE_MAX 52
`define MTK_DS_EV_PHASE_TRACK 4'd8
`define MTK_DS_EV_PHASE_SYNC  4'd12

// ----------------------------------------------------------------------------
// Tracking unit and synchronizer
// ----------------------------------------------------------------------------
`define MTK_DS_SYMBOL_BEATS   256
`define MTK_DS_IDLE_SIDX      8'hFF
`define MTK_DS_CODE_PHASE_W   16
`define MTK_DS_SYNC_TIMEOUT   7'd24
`define MTK_DS_PLL_FREQ_SHIFT 16
`define MTK_DS_HDR_SEL_LSB    86
`define MTK_DS_HDR_SEL_W      4

// ----------------------------------------------------------------------------
// APB register map, offsets as in Mintaka-RX unless listed
// ----------------------------------------------------------------------------
`define MTK_DS_ID_VALUE       32'h4D544B44
`define MTK_DS_VERSION_VALUE  32'h00000001

`define MTK_DS_PARAM_CHANNELS 7:0
`define MTK_DS_PARAM_CODES    15:8
`define MTK_DS_PARAM_CHIPS    23:16

`define MTK_DS_REG_TABLE      16'h0800
`define MTK_DS_REG_TABLE_LAST 16'h087C
`define MTK_DS_TABLE_STRIDE   8
`define MTK_DS_REG_CH_PHASE   5'h0C
`define MTK_DS_REG_CH_NOSYNC  5'h1C

// Channel configuration fields
`define MTK_DS_CFG_ENABLE     0
`define MTK_DS_CFG_CRC_DROP   3
`define MTK_DS_CFG_CODE       7:4
`define MTK_DS_CFG_THRESH     15:8
`define MTK_DS_CFG_SYNC_ERR   19:16
`define MTK_DS_CFG_DOT_RUN    23:20
`define MTK_DS_CFG_MASK       32'h00FF_FFF9
`define MTK_DS_CFG_RESET      32'h0081_2F00

// Channel status fields
`define MTK_DS_STATUS_BUSY    0
`define MTK_DS_STATUS_LOCK    1
`define MTK_DS_STATUS_CFGPEND 3
`define MTK_DS_STATUS_ACTIVE  4
`define MTK_DS_STATUS_STATE   6:5
`define MTK_DS_STATUS_RSSI    15:8
`define MTK_DS_STATUS_FREQ    31:16

// ----------------------------------------------------------------------------
// Register RAM row, the Mintaka-RX row with the DS fields above it
// ----------------------------------------------------------------------------
// MTK_ROW_SQ_LEVEL holds THRESH, MTK_ROW_RATE stays 0 and MTK_ROW_SQ holds
// the squelch that the synchronizer reports.
`define MTK_DS_TGEN_W         8
`define MTK_DS_RAM_CODE       114:111
`define MTK_DS_RAM_TGEN       122:115
`define MTK_DS_RAM_STATE      124:123
`define MTK_DS_RAM_PHASE      140:125
`define MTK_DS_RAM_NOSYNC     156:141
`define MTK_DS_RAM_W          157

`endif
