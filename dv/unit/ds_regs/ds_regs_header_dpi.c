/* ============================================================================
 * ds_regs_header_dpi.c : DS register header constants for the testbench
 * ============================================================================
 */
#include <string.h>

#include "../../../include/mtk_ds_regs.h"

/* Verilator compiles this file as C++, so the DPI functions are kept at C
   linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* Access kinds, as in tb_ds_regs.sv */
enum { ACC_RO = 0, ACC_RW = 1, ACC_W1C = 2, ACC_WO = 3, ACC_RW1C = 4 };

typedef struct {
  const char *name;
  unsigned offset;
  int access;
  unsigned reset;
  unsigned mask;
  int per_channel;
} reg_entry;

#define CFG_FIELDS                                                      \
  (MTK_DS_CFG_ENABLE_MASK | MTK_DS_CFG_CRC_DROP_MASK |                  \
   MTK_DS_CFG_CODE_MASK | MTK_DS_CFG_THRESH_MASK |                      \
   MTK_DS_CFG_SYNC_ERR_MASK | MTK_DS_CFG_DOT_RUN_MASK)

#define STATUS_FIELDS                                                   \
  (MTK_DS_STATUS_BUSY_MASK | MTK_DS_STATUS_LOCK_MASK |                  \
   MTK_DS_STATUS_CFG_PEND_MASK | MTK_DS_STATUS_ACTIVE_MASK |            \
   MTK_DS_STATUS_STATE_MASK | MTK_DS_STATUS_RSSI_MASK |                 \
   MTK_DS_STATUS_FREQ_MASK)

#define ABT_FIELDS                                                      \
  (MTK_DS_ABT_LENGTH_MASK | MTK_DS_ABT_TIMEOUT_MASK |                   \
   MTK_DS_ABT_SLIP_MASK | MTK_DS_ABT_CLEAR_MASK)

/* PARAM depends on NUM_CHANNELS, which the testbench supplies */
static const reg_entry regs[] = {
    {"ID", MTK_DS_REG_ID, ACC_RO, MTK_DS_ID_VALUE, 0xFFFFFFFFu, 0},
    {"VERSION", MTK_DS_REG_VERSION, ACC_RO, MTK_DS_VERSION_VALUE,
     0xFFFFFFFFu, 0},
    {"PARAM", MTK_DS_REG_PARAM, ACC_RO, 0,
     MTK_DS_PARAM_CHANNELS_MASK | MTK_DS_PARAM_CODES_MASK |
         MTK_DS_PARAM_CHIPS_MASK,
     0},
    {"IRQ_ENABLE", MTK_DS_REG_IRQ_ENABLE, ACC_RW, MTK_DS_IRQ_ENABLE_RESET,
     MTK_DS_IRQ_ALL_MASK, 0},
    {"IRQ_STATUS", MTK_DS_REG_IRQ_STATUS, ACC_RO, MTK_DS_IRQ_STATUS_RESET,
     MTK_DS_IRQ_ALL_MASK, 0},
    {"LEVELS", MTK_DS_REG_LEVELS, ACC_RO, MTK_DS_LEVELS_RESET,
     MTK_DS_LEVELS_IN_FIFO_MASK | MTK_DS_LEVELS_QUEUE_MASK, 0},
    {"FRAMES_OUT", MTK_DS_REG_FRAMES_OUT, ACC_RO, MTK_DS_FRAMES_OUT_RESET,
     0xFFFFFFFFu, 0},
    {"FRAMES_LOST", MTK_DS_REG_FRAMES_LOST, ACC_RO, MTK_DS_FRAMES_LOST_RESET,
     0xFFFFFFFFu, 0},
    {"FRAME_PEND0", MTK_DS_REG_FRAME_PEND(0), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"FRAME_PEND1", MTK_DS_REG_FRAME_PEND(1), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"FRAME_PEND2", MTK_DS_REG_FRAME_PEND(2), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"FRAME_PEND3", MTK_DS_REG_FRAME_PEND(3), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"CRC_PEND0", MTK_DS_REG_CRC_PEND(0), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"CRC_PEND1", MTK_DS_REG_CRC_PEND(1), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"CRC_PEND2", MTK_DS_REG_CRC_PEND(2), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"CRC_PEND3", MTK_DS_REG_CRC_PEND(3), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"OVR_PEND0", MTK_DS_REG_OVR_PEND(0), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"OVR_PEND1", MTK_DS_REG_OVR_PEND(1), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"OVR_PEND2", MTK_DS_REG_OVR_PEND(2), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"OVR_PEND3", MTK_DS_REG_OVR_PEND(3), ACC_W1C, MTK_DS_PEND_RESET,
     0xFFFFFFFFu, 0},
    {"CFG", MTK_DS_CH_CFG, ACC_RW, MTK_DS_CFG_RESET, CFG_FIELDS, 1},
    {"CMD", MTK_DS_CH_CMD, ACC_WO, MTK_DS_CMD_RESET, MTK_DS_CMD_CLEAR_MASK, 1},
    {"STATUS", MTK_DS_CH_STATUS, ACC_RO, MTK_DS_STATUS_RESET, STATUS_FIELDS,
     1},
    {"PHASE", MTK_DS_CH_PHASE, ACC_RO, MTK_DS_PHASE_RESET,
     MTK_DS_PHASE_VALUE_MASK, 1},
    {"CRC_CNT", MTK_DS_CH_CRC_CNT, ACC_RW1C, MTK_DS_CNT_RESET,
     MTK_DS_CNT_VALUE_MASK, 1},
    {"OVR_CNT", MTK_DS_CH_OVR_CNT, ACC_RW1C, MTK_DS_CNT_RESET,
     MTK_DS_CNT_VALUE_MASK, 1},
    {"ABT_CNT", MTK_DS_CH_ABT_CNT, ACC_RW1C, MTK_DS_CNT_RESET, ABT_FIELDS, 1},
    {"NOSYNC_CNT", MTK_DS_CH_NOSYNC_CNT, ACC_RW1C, MTK_DS_CNT_RESET,
     MTK_DS_CNT_VALUE_MASK, 1},
};

#define ENTRY(x) {#x, (unsigned)(x)}

typedef struct {
  const char *name;
  unsigned value;
} const_entry;

static const const_entry consts[] = {
    ENTRY(MTK_DS_ID_VALUE),
    ENTRY(MTK_DS_VERSION_VALUE),
    ENTRY(MTK_DS_MAX_CHANNELS),
    ENTRY(MTK_DS_CODES),
    ENTRY(MTK_DS_CHIPS),
    ENTRY(MTK_DS_CH_BASE),
    ENTRY(MTK_DS_CH_STRIDE),
    ENTRY(MTK_DS_PEND_WORDS),
    ENTRY(MTK_DS_REG_TABLE),
    ENTRY(MTK_DS_TABLE_STRIDE),
    ENTRY(MTK_DS_CODE_RESET),
    ENTRY(MTK_DS_PARAM_CHANNELS_SHIFT),
    ENTRY(MTK_DS_PARAM_CODES_SHIFT),
    ENTRY(MTK_DS_PARAM_CHIPS_SHIFT),
    ENTRY(MTK_DS_IRQ_FRAME_MASK),
    ENTRY(MTK_DS_IRQ_CRC_MASK),
    ENTRY(MTK_DS_IRQ_OVR_MASK),
    ENTRY(MTK_DS_LEVELS_IN_FIFO_SHIFT),
    ENTRY(MTK_DS_LEVELS_QUEUE_SHIFT),
    ENTRY(MTK_DS_CFG_RESET),
    ENTRY(MTK_DS_CFG_ENABLE_MASK),
    ENTRY(MTK_DS_CFG_CRC_DROP_MASK),
    ENTRY(MTK_DS_CFG_CODE_SHIFT),
    ENTRY(MTK_DS_CFG_CODE_MASK),
    ENTRY(MTK_DS_CFG_THRESH_SHIFT),
    ENTRY(MTK_DS_CFG_THRESH_MASK),
    ENTRY(MTK_DS_CFG_SYNC_ERR_SHIFT),
    ENTRY(MTK_DS_CFG_SYNC_ERR_MASK),
    ENTRY(MTK_DS_CFG_DOT_RUN_SHIFT),
    ENTRY(MTK_DS_CFG_DOT_RUN_MASK),
    ENTRY(MTK_DS_THRESH_FRAC_BITS),
    ENTRY(MTK_DS_CMD_CLEAR_MASK),
    ENTRY(MTK_DS_STATUS_BUSY_MASK),
    ENTRY(MTK_DS_STATUS_LOCK_MASK),
    ENTRY(MTK_DS_STATUS_CFG_PEND_MASK),
    ENTRY(MTK_DS_STATUS_ACTIVE_MASK),
    ENTRY(MTK_DS_STATUS_STATE_SHIFT),
    ENTRY(MTK_DS_STATUS_STATE_MASK),
    ENTRY(MTK_DS_STATUS_RSSI_SHIFT),
    ENTRY(MTK_DS_STATUS_RSSI_MASK),
    ENTRY(MTK_DS_STATUS_FREQ_SHIFT),
    ENTRY(MTK_DS_STATUS_FREQ_MASK),
    ENTRY(MTK_DS_STATE_SEARCH),
    ENTRY(MTK_DS_STATE_PULL_IN),
    ENTRY(MTK_DS_STATE_TRACK),
    ENTRY(MTK_DS_STATE_FRAME),
    ENTRY(MTK_DS_PHASE_VALUE_MASK),
    ENTRY(MTK_DS_CNT_VALUE_MASK),
    ENTRY(MTK_DS_CNT_CLEAR_MASK),
    ENTRY(MTK_DS_ABT_CLEAR_ALL),
};

int mtk_ds_hdr_reg_count(void) { return (int)(sizeof regs / sizeof regs[0]); }

void mtk_ds_hdr_reg(int index, unsigned *offset, int *access, unsigned *reset,
                    unsigned *mask, int *per_channel) {
  const reg_entry *r = &regs[index];
  *offset = r->offset;
  *access = r->access;
  *reset = r->reset;
  *mask = r->mask;
  *per_channel = r->per_channel;
}

/* Returns 1 and the value when the name is known, 0 otherwise */
int mtk_ds_hdr_const(const char *name, unsigned *value) {
  unsigned i;
  for (i = 0; i < sizeof consts / sizeof consts[0]; i++) {
    if (strcmp(consts[i].name, name) == 0) {
      *value = consts[i].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

unsigned mtk_ds_hdr_ch_addr(int channel, unsigned reg) {
  return MTK_DS_CH_ADDR(channel, reg);
}

unsigned mtk_ds_hdr_code_addr(int entry, int high) {
  return high ? MTK_DS_REG_CODE_HI(entry) : MTK_DS_REG_CODE_LO(entry);
}

unsigned mtk_ds_hdr_pend_addr(int source, int word) {
  switch (source) {
    case 0: return MTK_DS_REG_FRAME_PEND(word);
    case 1: return MTK_DS_REG_CRC_PEND(word);
    default: return MTK_DS_REG_OVR_PEND(word);
  }
}

int mtk_ds_hdr_reg_index(const char *name) {
  int i;
  for (i = 0; i < mtk_ds_hdr_reg_count(); i++) {
    if (strcmp(regs[i].name, name) == 0) return i;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
