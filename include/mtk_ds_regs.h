/* ============================================================================
 * mtk_ds_regs.h : Mintaka-DS register map for software
 * ============================================================================
 */
#ifndef MTK_DS_REGS_H
#define MTK_DS_REGS_H

/* ----------------------------------------------------------------------------
 * Identification
 * ------------------------------------------------------------------------- */
#define MTK_DS_ID_VALUE              0x4D544B44u
#define MTK_DS_VERSION_VALUE         0x00000001u
#define MTK_DS_MAX_CHANNELS          128u
#define MTK_DS_CODES                 16u
#define MTK_DS_CHIPS                 64u

/* ----------------------------------------------------------------------------
 * Global registers, byte offsets
 * ------------------------------------------------------------------------- */
#define MTK_DS_REG_ID                0x000u
#define MTK_DS_REG_VERSION           0x004u
#define MTK_DS_REG_PARAM             0x008u
#define MTK_DS_REG_IRQ_ENABLE        0x00Cu
#define MTK_DS_REG_IRQ_STATUS        0x010u
#define MTK_DS_REG_LEVELS            0x014u
#define MTK_DS_REG_FRAMES_OUT        0x018u
#define MTK_DS_REG_FRAMES_LOST       0x01Cu
#define MTK_DS_REG_FRAME_PEND(w)     (0x020u + 4u * (unsigned)(w))
#define MTK_DS_REG_CRC_PEND(w)       (0x030u + 4u * (unsigned)(w))
#define MTK_DS_REG_OVR_PEND(w)       (0x040u + 4u * (unsigned)(w))
#define MTK_DS_PEND_WORDS            4u

/* Pending word and bit of a channel */
#define MTK_DS_PEND_WORD(ch)         ((unsigned)(ch) >> 5)
#define MTK_DS_PEND_BIT(ch)          (1u << ((unsigned)(ch) & 31u))

/* ----------------------------------------------------------------------------
 * Code table, two words per entry, bit n of an entry is chip n
 * ------------------------------------------------------------------------- */
#define MTK_DS_REG_TABLE             0x800u
#define MTK_DS_TABLE_STRIDE          0x8u
#define MTK_DS_REG_CODE_LO(e)        (MTK_DS_REG_TABLE + MTK_DS_TABLE_STRIDE * (unsigned)(e))
#define MTK_DS_REG_CODE_HI(e)        (MTK_DS_REG_CODE_LO(e) + 4u)

/* ----------------------------------------------------------------------------
 * Per-channel registers
 * ------------------------------------------------------------------------- */
#define MTK_DS_CH_BASE               0x1000u
#define MTK_DS_CH_STRIDE             0x20u
#define MTK_DS_CH_CFG                0x00u
#define MTK_DS_CH_CMD                0x04u
#define MTK_DS_CH_STATUS             0x08u
#define MTK_DS_CH_PHASE              0x0Cu
#define MTK_DS_CH_CRC_CNT            0x10u
#define MTK_DS_CH_OVR_CNT            0x14u
#define MTK_DS_CH_ABT_CNT            0x18u
#define MTK_DS_CH_NOSYNC_CNT         0x1Cu

/* Byte address of register reg of channel ch */
#define MTK_DS_CH_ADDR(ch, reg) \
  (MTK_DS_CH_BASE + MTK_DS_CH_STRIDE * (unsigned)(ch) + (unsigned)(reg))

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define MTK_DS_IRQ_ENABLE_RESET      0x00000000u
#define MTK_DS_IRQ_STATUS_RESET      0x00000000u
#define MTK_DS_LEVELS_RESET          0x00000000u
#define MTK_DS_FRAMES_OUT_RESET      0x00000000u
#define MTK_DS_FRAMES_LOST_RESET     0x00000000u
#define MTK_DS_PEND_RESET            0x00000000u
#define MTK_DS_CODE_RESET            0x00000000u
#define MTK_DS_CFG_RESET             0x00812F00u
#define MTK_DS_CMD_RESET             0x00000000u
#define MTK_DS_STATUS_RESET          0x00000000u
#define MTK_DS_PHASE_RESET           0x00000000u
#define MTK_DS_CNT_RESET             0x00000000u

/* ----------------------------------------------------------------------------
 * PARAM
 * ------------------------------------------------------------------------- */
#define MTK_DS_PARAM_CHANNELS_SHIFT  0
#define MTK_DS_PARAM_CHANNELS_MASK   0x000000FFu
#define MTK_DS_PARAM_CODES_SHIFT     8
#define MTK_DS_PARAM_CODES_MASK      0x0000FF00u
#define MTK_DS_PARAM_CHIPS_SHIFT     16
#define MTK_DS_PARAM_CHIPS_MASK      0x00FF0000u

/* ----------------------------------------------------------------------------
 * IRQ_ENABLE and IRQ_STATUS, one bit per source
 * ------------------------------------------------------------------------- */
#define MTK_DS_IRQ_FRAME_SHIFT       0
#define MTK_DS_IRQ_FRAME_MASK        0x00000001u
#define MTK_DS_IRQ_CRC_SHIFT         1
#define MTK_DS_IRQ_CRC_MASK          0x00000002u
#define MTK_DS_IRQ_OVR_SHIFT         2
#define MTK_DS_IRQ_OVR_MASK          0x00000004u
#define MTK_DS_IRQ_ALL_MASK          0x00000007u

/* ----------------------------------------------------------------------------
 * LEVELS
 * ------------------------------------------------------------------------- */
#define MTK_DS_LEVELS_IN_FIFO_SHIFT  0
#define MTK_DS_LEVELS_IN_FIFO_MASK   0x000001FFu
#define MTK_DS_LEVELS_QUEUE_SHIFT    16
#define MTK_DS_LEVELS_QUEUE_MASK     0x01FF0000u

/* ----------------------------------------------------------------------------
 * CFG
 * ------------------------------------------------------------------------- */
#define MTK_DS_CFG_ENABLE_SHIFT      0
#define MTK_DS_CFG_ENABLE_MASK       0x00000001u
#define MTK_DS_CFG_CRC_DROP_SHIFT    3
#define MTK_DS_CFG_CRC_DROP_MASK     0x00000008u
#define MTK_DS_CFG_CODE_SHIFT        4
#define MTK_DS_CFG_CODE_MASK         0x000000F0u
#define MTK_DS_CFG_THRESH_SHIFT      8
#define MTK_DS_CFG_THRESH_MASK       0x0000FF00u
#define MTK_DS_CFG_SYNC_ERR_SHIFT    16
#define MTK_DS_CFG_SYNC_ERR_MASK     0x000F0000u
#define MTK_DS_CFG_DOT_RUN_SHIFT     20
#define MTK_DS_CFG_DOT_RUN_MASK      0x00F00000u

/* THRESH is T in units of 1/8 */
#define MTK_DS_THRESH_FRAC_BITS      3

/* ----------------------------------------------------------------------------
 * CMD
 * ------------------------------------------------------------------------- */
#define MTK_DS_CMD_CLEAR_SHIFT       0
#define MTK_DS_CMD_CLEAR_MASK        0x00000001u

/* ----------------------------------------------------------------------------
 * STATUS
 * ------------------------------------------------------------------------- */
#define MTK_DS_STATUS_BUSY_SHIFT     0
#define MTK_DS_STATUS_BUSY_MASK      0x00000001u
#define MTK_DS_STATUS_LOCK_SHIFT     1
#define MTK_DS_STATUS_LOCK_MASK      0x00000002u
#define MTK_DS_STATUS_CFG_PEND_SHIFT 3
#define MTK_DS_STATUS_CFG_PEND_MASK  0x00000008u
#define MTK_DS_STATUS_ACTIVE_SHIFT   4
#define MTK_DS_STATUS_ACTIVE_MASK    0x00000010u
#define MTK_DS_STATUS_STATE_SHIFT    5
#define MTK_DS_STATUS_STATE_MASK     0x00000060u
#define MTK_DS_STATUS_RSSI_SHIFT     8
#define MTK_DS_STATUS_RSSI_MASK      0x0000FF00u
#define MTK_DS_STATUS_FREQ_SHIFT     16
#define MTK_DS_STATUS_FREQ_MASK      0xFFFF0000u

/* Channel states in STATUS.STATE */
#define MTK_DS_STATE_SEARCH          0u
#define MTK_DS_STATE_PULL_IN         1u
#define MTK_DS_STATE_TRACK           2u
#define MTK_DS_STATE_FRAME           3u

/* ----------------------------------------------------------------------------
 * PHASE, code phase in 1/256 beat modulo 256 beats
 * ------------------------------------------------------------------------- */
#define MTK_DS_PHASE_VALUE_SHIFT     0
#define MTK_DS_PHASE_VALUE_MASK      0x0000FFFFu

/* ----------------------------------------------------------------------------
 * CRC_CNT, OVR_CNT and NOSYNC_CNT
 * ------------------------------------------------------------------------- */
#define MTK_DS_CNT_VALUE_SHIFT       0
#define MTK_DS_CNT_VALUE_MASK        0x0000FFFFu
#define MTK_DS_CNT_CLEAR_MASK        0x00000001u

/* ----------------------------------------------------------------------------
 * ABT_CNT, one saturating field per abort reason, cleared by bit 8k under
 * strobe k
 * ------------------------------------------------------------------------- */
#define MTK_DS_ABT_LENGTH_SHIFT      0
#define MTK_DS_ABT_LENGTH_MASK       0x000000FFu
#define MTK_DS_ABT_TIMEOUT_SHIFT     8
#define MTK_DS_ABT_TIMEOUT_MASK      0x0000FF00u
#define MTK_DS_ABT_SLIP_SHIFT        16
#define MTK_DS_ABT_SLIP_MASK         0x00FF0000u
#define MTK_DS_ABT_CLEAR_SHIFT       24
#define MTK_DS_ABT_CLEAR_MASK        0xFF000000u
#define MTK_DS_ABT_FIELD_MAX         0xFFu
#define MTK_DS_ABT_CLEAR_ALL         0x01010101u

/* ----------------------------------------------------------------------------
 * Frame header words on the output stream
 * ------------------------------------------------------------------------- */
#define MTK_DS_HDR_WORDS             3u
#define MTK_DS_HDR0_CHANNEL_SHIFT    0
#define MTK_DS_HDR0_CHANNEL_MASK     0x0000007Fu
#define MTK_DS_HDR0_LENGTH_SHIFT     8
#define MTK_DS_HDR0_LENGTH_MASK      0x00007F00u
#define MTK_DS_HDR0_CRC_ERR_SHIFT    16
#define MTK_DS_HDR0_CRC_ERR_MASK     0x00010000u
#define MTK_DS_HDR0_INVERTED_SHIFT   17
#define MTK_DS_HDR0_INVERTED_MASK    0x00020000u
#define MTK_DS_HDR0_CLIP_SHIFT       18
#define MTK_DS_HDR0_CLIP_MASK        0x00040000u
#define MTK_DS_HDR0_CODE_SHIFT       20
#define MTK_DS_HDR0_CODE_MASK        0x00F00000u
#define MTK_DS_HDR1_FREQ_SHIFT       0
#define MTK_DS_HDR1_FREQ_MASK        0x0000FFFFu
#define MTK_DS_HDR1_RSSI_SHIFT       16
#define MTK_DS_HDR1_RSSI_MASK        0x00FF0000u
#define MTK_DS_HDR1_SNR_SHIFT        24
#define MTK_DS_HDR1_SNR_MASK         0xFF000000u

#endif /* MTK_DS_REGS_H */
