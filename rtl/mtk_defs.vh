// ============================================================================
// mtk_defs.vh : shared widths, fields and codes
// ============================================================================
`ifndef MTK_DEFS_VH
`define MTK_DEFS_VH

// ----------------------------------------------------------------------------
// Channels and slot
// ----------------------------------------------------------------------------
`define MTK_CH_W            7
`define MTK_SLOT_CYCLES     16
`define MTK_PHASE_W         4
`define MTK_EVENT_DELAY     8
`define MTK_EVENT_TGT_W     4

// ----------------------------------------------------------------------------
// Input word
// ----------------------------------------------------------------------------
`define MTK_IN_W            12
`define MTK_IN_I_LSB        0
`define MTK_IN_Q_LSB        16
`define MTK_FIFO_DEPTH      256
`define MTK_FIFO_LEVEL_W    9

// ----------------------------------------------------------------------------
// Sample widths along the chain
// ----------------------------------------------------------------------------
`define MTK_AGC_W           12
`define MTK_ROT_W           12
`define MTK_LINE_W          10
`define MTK_FILT_W          16
`define MTK_SYM_W           16
`define MTK_SOFT_W          8

// ----------------------------------------------------------------------------
// Symbol rates
// ----------------------------------------------------------------------------
`define MTK_RATE_W          2
`define MTK_RATE_9K6        2'd0
`define MTK_RATE_4K8        2'd1
`define MTK_RATE_2K4        2'd2

// ----------------------------------------------------------------------------
// Slot tag
// ----------------------------------------------------------------------------
`define MTK_IDX_W           32
`define MTK_SIDX_W          16
`define MTK_GEN_W           4
`define MTK_DPHASE_W        2

`define MTK_TAG_CH          6:0
`define MTK_TAG_IDX         38:7
`define MTK_TAG_SIDX        54:39
`define MTK_TAG_GEN         58:55
`define MTK_TAG_RATE        60:59
`define MTK_TAG_DPHASE      62:61
`define MTK_TAG_CLR         63
`define MTK_TAG_DISCARD     64
`define MTK_TAG_TRACK       65
`define MTK_TAG_REACQ       66
`define MTK_TAG_CFGPEND     67
`define MTK_TAG_DSTROBE     68
`define MTK_TAG_SQ_LEVEL    76:69
`define MTK_TAG_SYNC_ERR    80:77
`define MTK_TAG_DOT_RUN     84:81
`define MTK_TAG_CRC_DROP    85
`define MTK_TAG_W           86

// ----------------------------------------------------------------------------
// Side band added by the AGC and the derotator
// ----------------------------------------------------------------------------
`define MTK_RSSI_W          8
`define MTK_FREQ_W          16
`define MTK_SNR_W           8

`define MTK_SIDE_RSSI       7:0
`define MTK_SIDE_SQ         8
`define MTK_SIDE_CLIP       9
`define MTK_SIDE_FREQ       25:10
`define MTK_SIDE_SETTLE     26
`define MTK_SIDE_W          27

// Gain code G = 8 E + j of the AGC, in the RSSI field up to the filter array
`define MTK_GAIN_EXP        7:3
`define MTK_GAIN_BIN        2:0

// ----------------------------------------------------------------------------
// FLL correction history, one row per channel, 1/16 frequency LSB units
// ----------------------------------------------------------------------------
`define MTK_FLL_ERR_W       18
`define MTK_FLLH_ERR0       17:0
`define MTK_FLLH_ERR1       35:18
`define MTK_FLLH_ERR2       53:36
`define MTK_FLLH_SIDX       69:54
`define MTK_FLLH_GEN        73:70
`define MTK_FLLH_W          74

// Carrier estimate (1/16 frequency LSB) and timing phase (2^-24 symbol)
`define MTK_EST_W           21
`define MTK_EST_THETA_W     24

// Samples in SETTLE after the estimate, per rate
`define MTK_EST_SETTLE_9K6  21
`define MTK_EST_SETTLE_4K8  22
`define MTK_EST_SETTLE_2K4  22

// ----------------------------------------------------------------------------
// Channel events
// ----------------------------------------------------------------------------
`define MTK_EV_W            2
`define MTK_EV_NONE         2'd0
`define MTK_EV_TRACK        2'd1
`define MTK_EV_REACQ        2'd2
`define MTK_EV_CONFIG       2'd3

// ----------------------------------------------------------------------------
// Air frame
// ----------------------------------------------------------------------------
`define MTK_SYNC_WORD       16'h2DD4
`define MTK_PREAMBLE_SYMS   32
`define MTK_MAX_LEN         64
`define MTK_LEN_W           7
`define MTK_BIDX_W          6
`define MTK_CRC_POLY        16'h1021
`define MTK_CRC_INIT        16'hFFFF

// ----------------------------------------------------------------------------
// Frame records, synchronizer to output
// ----------------------------------------------------------------------------
`define MTK_FR_OP_W         2
`define MTK_FR_START        2'd0
`define MTK_FR_BYTE         2'd1
`define MTK_FR_END          2'd2
`define MTK_FR_ABORT        2'd3

`define MTK_FR_FLAG_CRCERR  0
`define MTK_FR_FLAG_INV     1
`define MTK_FR_FLAG_CLIP    2
`define MTK_FR_FLAG_DROP    3
`define MTK_FR_FLAGS_W      4

`define MTK_ABORT_W         2
`define MTK_ABORT_LENGTH    2'd0
`define MTK_ABORT_TIMEOUT   2'd1
`define MTK_ABORT_SLIP      2'd2
`define MTK_ABORT_CLEAR     2'd3

// ----------------------------------------------------------------------------
// Output header words
// ----------------------------------------------------------------------------
`define MTK_HDR_WORDS       3
`define MTK_HDR0_CH         6:0
`define MTK_HDR0_LEN        14:8
`define MTK_HDR0_CRCERR     16
`define MTK_HDR0_INV        17
`define MTK_HDR0_CLIP       18
`define MTK_HDR0_RATE       21:20
`define MTK_HDR1_FREQ       15:0
`define MTK_HDR1_RSSI       23:16
`define MTK_HDR1_SNR        31:24

// ----------------------------------------------------------------------------
// APB register map
// ----------------------------------------------------------------------------
`define MTK_APB_ADDR_W      16
`define MTK_ID_VALUE        32'h4D544B52
`define MTK_VERSION_VALUE   32'h00010000

`define MTK_REG_ID          16'h0000
`define MTK_REG_VERSION     16'h0004
`define MTK_REG_PARAM       16'h0008
`define MTK_REG_IRQ_ENABLE  16'h000C
`define MTK_REG_IRQ_STATUS  16'h0010
`define MTK_REG_LEVELS      16'h0014
`define MTK_REG_FRAMES_OUT  16'h0018
`define MTK_REG_FRAMES_LOST 16'h001C
`define MTK_REG_FRAME_PEND  16'h0020
`define MTK_REG_CRC_PEND    16'h0030
`define MTK_REG_OVR_PEND    16'h0040

`define MTK_REG_CH_BASE     16'h1000
`define MTK_REG_CH_STRIDE   32
`define MTK_REG_CH_CFG      5'h00
`define MTK_REG_CH_CMD      5'h04
`define MTK_REG_CH_STATUS   5'h08
`define MTK_REG_CH_CRC_CNT  5'h10
`define MTK_REG_CH_OVR_CNT  5'h14
`define MTK_REG_CH_ABT_CNT  5'h18

`define MTK_IRQ_FRAME       0
`define MTK_IRQ_CRC         1
`define MTK_IRQ_OVR         2
`define MTK_IRQ_W           3

// Channel configuration fields
`define MTK_CFG_ENABLE      0
`define MTK_CFG_RATE        2:1
`define MTK_CFG_CRC_DROP    3
`define MTK_CFG_SQ_LEVEL    15:8
`define MTK_CFG_SYNC_ERR    19:16
`define MTK_CFG_DOT_RUN     23:20
`define MTK_CFG_RESET       32'h0081_3C00

// Channel status fields
`define MTK_ST_BUSY         0
`define MTK_ST_LOCK         1
`define MTK_ST_SQ           2
`define MTK_ST_CFGPEND      3
`define MTK_ST_ACTIVE       4
`define MTK_ST_RATE         6:5
`define MTK_ST_RSSI         15:8
`define MTK_ST_FREQ         31:16

`define MTK_CNT_W           16

// ABT_CNT, one 8-bit field per abort reason at bit 8 x reason
`define MTK_ABT_CNT_W       8
`define MTK_ABT_LENGTH      7:0
`define MTK_ABT_TIMEOUT     15:8
`define MTK_ABT_SLIP        23:16
`define MTK_ABT_CLEAR       31:24

// ----------------------------------------------------------------------------
// Register RAM row, one per channel
// ----------------------------------------------------------------------------
`define MTK_ROW_ENABLE      0
`define MTK_ROW_RATE        2:1
`define MTK_ROW_CRC_DROP    3
`define MTK_ROW_SQ_LEVEL    11:4
`define MTK_ROW_SYNC_ERR    15:12
`define MTK_ROW_DOT_RUN     19:16
`define MTK_ROW_BUSY        20
`define MTK_ROW_LOCK        21
`define MTK_ROW_SQ          22
`define MTK_ROW_RSSI        30:23
`define MTK_ROW_FREQ        46:31
`define MTK_ROW_CRC_CNT     62:47
`define MTK_ROW_OVR_CNT     78:63
`define MTK_ROW_ABT_LSB     79
`define MTK_ROW_W           111

// Deferred input overruns per channel, at most 240
`define MTK_OVR_DEFER_W     8

`endif
