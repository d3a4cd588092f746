/* ============================================================================
 * mtk_rx_regs.h : Mintaka-RX register map for software
 * ============================================================================
 */
#ifndef MTK_RX_REGS_H
#define MTK_RX_REGS_H

/* ----------------------------------------------------------------------------
 * Identification
 * ------------------------------------------------------------------------- */
#define MTK_RX_ID_VALUE              0x4D544B52u
#define MTK_RX_VERSION_VALUE         0x00010000u
#define MTK_RX_MAX_CHANNELS          128u

/* ----------------------------------------------------------------------------
 * Global registers, byte offsets
 * ------------------------------------------------------------------------- */
#define MTK_RX_REG_ID                0x000u
#define MTK_RX_REG_VERSION           0x004u
#define MTK_RX_REG_PARAM             0x008u
#define MTK_RX_REG_IRQ_ENABLE        0x00Cu
#define MTK_RX_REG_IRQ_STATUS        0x010u
#define MTK_RX_REG_LEVELS            0x014u
#define MTK_RX_REG_FRAMES_OUT        0x018u
#define MTK_RX_REG_FRAMES_LOST       0x01Cu
#define MTK_RX_REG_FRAME_PEND(w)     (0x020u + 4u * (unsigned)(w))
#define MTK_RX_REG_CRC_PEND(w)       (0x030u + 4u * (unsigned)(w))
#define MTK_RX_REG_OVR_PEND(w)       (0x040u + 4u * (unsigned)(w))
#define MTK_RX_PEND_WORDS            4u

/* Pending word and bit of a channel */
#define MTK_RX_PEND_WORD(ch)         ((unsigned)(ch) >> 5)
#define MTK_RX_PEND_BIT(ch)          (1u << ((unsigned)(ch) & 31u))

/* ----------------------------------------------------------------------------
 * Per-channel registers
 * ------------------------------------------------------------------------- */
#define MTK_RX_CH_BASE               0x1000u
#define MTK_RX_CH_STRIDE             0x20u
#define MTK_RX_CH_CFG                0x00u
#define MTK_RX_CH_CMD                0x04u
#define MTK_RX_CH_STATUS             0x08u
#define MTK_RX_CH_CRC_CNT            0x10u
#define MTK_RX_CH_OVR_CNT            0x14u
#define MTK_RX_CH_ABT_CNT            0x18u

/* Byte address of register reg of channel ch */
#define MTK_RX_CH_ADDR(ch, reg) \
  (MTK_RX_CH_BASE + MTK_RX_CH_STRIDE * (unsigned)(ch) + (unsigned)(reg))

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define MTK_RX_IRQ_ENABLE_RESET      0x00000000u
#define MTK_RX_IRQ_STATUS_RESET      0x00000000u
#define MTK_RX_LEVELS_RESET          0x00000000u
#define MTK_RX_FRAMES_OUT_RESET      0x00000000u
#define MTK_RX_FRAMES_LOST_RESET     0x00000000u
#define MTK_RX_PEND_RESET            0x00000000u
#define MTK_RX_CFG_RESET             0x00813C00u
#define MTK_RX_CMD_RESET             0x00000000u
#define MTK_RX_STATUS_RESET          0x00000000u
#define MTK_RX_CNT_RESET             0x00000000u

/* ----------------------------------------------------------------------------
 * PARAM
 * ------------------------------------------------------------------------- */
#define MTK_RX_PARAM_CHANNELS_SHIFT  0
#define MTK_RX_PARAM_CHANNELS_MASK   0x000000FFu

/* ----------------------------------------------------------------------------
 * IRQ_ENABLE and IRQ_STATUS, one bit per source
 * ------------------------------------------------------------------------- */
#define MTK_RX_IRQ_FRAME_SHIFT       0
#define MTK_RX_IRQ_FRAME_MASK        0x00000001u
#define MTK_RX_IRQ_CRC_SHIFT         1
#define MTK_RX_IRQ_CRC_MASK          0x00000002u
#define MTK_RX_IRQ_OVR_SHIFT         2
#define MTK_RX_IRQ_OVR_MASK          0x00000004u
#define MTK_RX_IRQ_ALL_MASK          0x00000007u

/* ----------------------------------------------------------------------------
 * LEVELS
 * ------------------------------------------------------------------------- */
#define MTK_RX_LEVELS_IN_FIFO_SHIFT  0
#define MTK_RX_LEVELS_IN_FIFO_MASK   0x000001FFu
#define MTK_RX_LEVELS_QUEUE_SHIFT    16
#define MTK_RX_LEVELS_QUEUE_MASK     0x01FF0000u

/* ----------------------------------------------------------------------------
 * CFG
 * ------------------------------------------------------------------------- */
#define MTK_RX_CFG_ENABLE_SHIFT      0
#define MTK_RX_CFG_ENABLE_MASK       0x00000001u
#define MTK_RX_CFG_RATE_SHIFT        1
#define MTK_RX_CFG_RATE_MASK         0x00000006u
#define MTK_RX_CFG_CRC_DROP_SHIFT    3
#define MTK_RX_CFG_CRC_DROP_MASK     0x00000008u
#define MTK_RX_CFG_SQ_LEVEL_SHIFT    8
#define MTK_RX_CFG_SQ_LEVEL_MASK     0x0000FF00u
#define MTK_RX_CFG_SYNC_ERR_SHIFT    16
#define MTK_RX_CFG_SYNC_ERR_MASK     0x000F0000u
#define MTK_RX_CFG_DOT_RUN_SHIFT     20
#define MTK_RX_CFG_DOT_RUN_MASK      0x00F00000u

/* RATE codes, 3 is refused with an error */
#define MTK_RX_RATE_9K6              0u
#define MTK_RX_RATE_4K8              1u
#define MTK_RX_RATE_2K4              2u

/* ----------------------------------------------------------------------------
 * CMD
 * ------------------------------------------------------------------------- */
#define MTK_RX_CMD_CLEAR_SHIFT       0
#define MTK_RX_CMD_CLEAR_MASK        0x00000001u

/* ----------------------------------------------------------------------------
 * STATUS
 * ------------------------------------------------------------------------- */
#define MTK_RX_STATUS_BUSY_SHIFT     0
#define MTK_RX_STATUS_BUSY_MASK      0x00000001u
#define MTK_RX_STATUS_LOCK_SHIFT     1
#define MTK_RX_STATUS_LOCK_MASK      0x00000002u
#define MTK_RX_STATUS_SQ_OPEN_SHIFT  2
#define MTK_RX_STATUS_SQ_OPEN_MASK   0x00000004u
#define MTK_RX_STATUS_CFG_PEND_SHIFT 3
#define MTK_RX_STATUS_CFG_PEND_MASK  0x00000008u
#define MTK_RX_STATUS_ACTIVE_SHIFT   4
#define MTK_RX_STATUS_ACTIVE_MASK    0x00000010u
#define MTK_RX_STATUS_RATE_SHIFT     5
#define MTK_RX_STATUS_RATE_MASK      0x00000060u
#define MTK_RX_STATUS_RSSI_SHIFT     8
#define MTK_RX_STATUS_RSSI_MASK      0x0000FF00u
#define MTK_RX_STATUS_FREQ_SHIFT     16
#define MTK_RX_STATUS_FREQ_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * CRC_CNT and OVR_CNT
 * ------------------------------------------------------------------------- */
#define MTK_RX_CNT_VALUE_SHIFT       0
#define MTK_RX_CNT_VALUE_MASK        0x0000FFFFu
#define MTK_RX_CNT_CLEAR_MASK        0x00000001u

/* ----------------------------------------------------------------------------
 * ABT_CNT, one saturating field per abort reason, cleared by bit 8k under
 * strobe k
 * ------------------------------------------------------------------------- */
#define MTK_RX_ABT_LENGTH_SHIFT      0
#define MTK_RX_ABT_LENGTH_MASK       0x000000FFu
#define MTK_RX_ABT_TIMEOUT_SHIFT     8
#define MTK_RX_ABT_TIMEOUT_MASK      0x0000FF00u
#define MTK_RX_ABT_SLIP_SHIFT        16
#define MTK_RX_ABT_SLIP_MASK         0x00FF0000u
#define MTK_RX_ABT_CLEAR_SHIFT       24
#define MTK_RX_ABT_CLEAR_MASK        0xFF000000u
#define MTK_RX_ABT_FIELD_MAX         0xFFu
#define MTK_RX_ABT_CLEAR_ALL         0x01010101u

/* ----------------------------------------------------------------------------
 * Frame header words on the output stream
 * ------------------------------------------------------------------------- */
#define MTK_RX_HDR_WORDS             3u
#define MTK_RX_HDR0_CHANNEL_SHIFT    0
#define MTK_RX_HDR0_CHANNEL_MASK     0x0000007Fu
#define MTK_RX_HDR0_LENGTH_SHIFT     8
#define MTK_RX_HDR0_LENGTH_MASK      0x00007F00u
#define MTK_RX_HDR0_CRC_ERR_SHIFT    16
#define MTK_RX_HDR0_CRC_ERR_MASK     0x00010000u
#define MTK_RX_HDR0_INVERTED_SHIFT   17
#define MTK_RX_HDR0_INVERTED_MASK    0x00020000u
#define MTK_RX_HDR0_CLIP_SHIFT       18
#define MTK_RX_HDR0_CLIP_MASK        0x00040000u
#define MTK_RX_HDR0_RATE_SHIFT       20
#define MTK_RX_HDR0_RATE_MASK        0x00300000u
#define MTK_RX_HDR1_FREQ_SHIFT       0
#define MTK_RX_HDR1_FREQ_MASK        0x0000FFFFu
#define MTK_RX_HDR1_RSSI_SHIFT       16
#define MTK_RX_HDR1_RSSI_MASK        0x00FF0000u
#define MTK_RX_HDR1_SNR_SHIFT        24
#define MTK_RX_HDR1_SNR_MASK         0xFF000000u

#endif /* MTK_RX_REGS_H */
