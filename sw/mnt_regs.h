#ifndef MNT_REGS_H
#define MNT_REGS_H

#include <stdint.h>

/* register offsets */
#define MNT_REG_ID              0x000u
#define MNT_REG_CTRL            0x004u
#define MNT_REG_STATUS          0x008u
#define MNT_REG_QUEUE_PUSH      0x00Cu
#define MNT_REG_IRQ_STATUS      0x010u
#define MNT_REG_IRQ_ENABLE      0x014u
#define MNT_REG_LAYER_STATUS    0x018u
#define MNT_REG_ERR_ADDR        0x01Cu
#define MNT_REG_LAYER_CYCLES    0x020u
#define MNT_REG_CNT_LAYERS      0x024u
#define MNT_REG_CNT_CORRECTED   0x028u
#define MNT_REG_CNT_RETRIES     0x02Cu
#define MNT_REG_CNT_UNCORR      0x030u
#define MNT_REG_CNT_LOG_DROPPED 0x034u
#define MNT_REG_LOG_STATUS      0x040u
#define MNT_REG_LOG_POP         0x044u
#define MNT_REG_LOG_ENTRY0      0x048u
#define MNT_REG_LOG_ENTRY1      0x04Cu
#define MNT_REG_LOG_ENTRY2      0x050u
#define MNT_REG_LOG_ENTRY3      0x054u

/* ID */
#define MNT_ID_MAGIC(v)         (((v) >> 16) & 0xFFFFu)
#define MNT_ID_VERSION(v)       (((v) >> 8) & 0xFFu)
#define MNT_ID_N(v)             ((v) & 0xFFu)
#define MNT_ID_MAGIC_VALUE      0x4D4Eu

/* CTRL, write-one pulses */
#define MNT_CTRL_RESUME         (1u << 0)
#define MNT_CTRL_ABORT          (1u << 1)
#define MNT_CTRL_FLUSH          (1u << 2)
#define MNT_CTRL_FAULT_CLR      (1u << 3)

/* STATUS */
#define MNT_STATUS_BUSY         (1u << 0)
#define MNT_STATUS_HALTED       (1u << 1)
#define MNT_STATUS_FAULT        (1u << 2)
#define MNT_STATUS_ABORTING     (1u << 3)
#define MNT_STATUS_QLEVEL(v)    (((v) >> 8) & 0x1Fu)

/* IRQ_STATUS and IRQ_ENABLE */
#define MNT_IRQ_LAYER_DONE      (1u << 0)
#define MNT_IRQ_LAYER_ERROR     (1u << 1)
#define MNT_IRQ_CORRECTED       (1u << 2)
#define MNT_IRQ_LOG_OVERFLOW    (1u << 3)

/* LAYER_STATUS */
#define MNT_LSTAT_CODE(v)       ((v) & 0xFu)
#define MNT_LSTAT_CLIENT(v)     (((v) >> 8) & 0x7u)
#define MNT_LSTAT_LAYER(v)      (((v) >> 16) & 0xFFFFu)

enum mnt_code {
  MNT_CODE_OK = 0,
  MNT_CODE_REJECTED = 1,
  MNT_CODE_RD_SLVERR = 2,
  MNT_CODE_RD_DECERR = 3,
  MNT_CODE_WR_SLVERR = 4,
  MNT_CODE_WR_DECERR = 5,
  MNT_CODE_ABORTED = 6,
  MNT_CODE_UNCORRECTABLE = 7
};

enum mnt_client {
  MNT_CLIENT_DESC = 0,
  MNT_CLIENT_PARAM = 1,
  MNT_CLIENT_WGT = 2,
  MNT_CLIENT_ACT = 3,
  MNT_CLIENT_WRITE = 4
};

/* error log */
#define MNT_LOG_LEVEL(v)        ((v) & 0x1Fu)
#define MNT_LOG_LAYER(e0)       ((e0) & 0xFFFFu)
#define MNT_LOG_CHANNEL(e0)     (((e0) >> 16) & 0x1FFFu)
#define MNT_LOG_TILE(e1)        ((e1) & 0xFFFFFu)
#define MNT_LOG_RETRY(e1)       (((e1) >> 27) & 0x1u)
#define MNT_LOG_KIND(e1)        (((e1) >> 28) & 0x7u)
#define MNT_LOG_PIXEL(e2)       ((e2) & 0x3FFFFu)

enum mnt_verdict {
  MNT_VRD_CLEAN = 0,
  MNT_VRD_CORRECTED = 1,
  MNT_VRD_ROW_CHECK = 2,
  MNT_VRD_COL_CHECK = 3,
  MNT_VRD_UNCORR = 4,
  MNT_VRD_CHECKER = 5,
  MNT_VRD_TIMEOUT = 6
};

#define MNT_CHK_COPIES          (1u << 0)
#define MNT_CHK_WEIGHT          (1u << 1)
#define MNT_CHK_EXIT            (1u << 2)
#define MNT_CHK_SIDEBAND        (1u << 3)
#define MNT_CHK_DRAIN           (1u << 4)
#define MNT_CHK_RECORD          (1u << 5)
#define MNT_CHK_OUTPUT          (1u << 6)

#define MNT_TMO_TILE            (1u << 0)
#define MNT_TMO_STALL           (1u << 1)

/* layer descriptor, 16 words at a 64-byte aligned address */
struct mnt_desc {
  uint32_t config;
  uint32_t channels;
  uint32_t in_size;
  uint32_t out_size;
  uint32_t in_base;
  uint32_t in_plane;
  uint32_t in_row;
  uint32_t wgt_base;
  uint32_t param_base;
  uint32_t out_base;
  uint32_t out_plane;
  uint32_t out_row;
  uint32_t reserved[4];
};

#define MNT_DESC_LAYER(id)      ((uint32_t)(id) & 0xFFFFu)
#define MNT_DESC_KSIZE_1        (0u << 16)
#define MNT_DESC_KSIZE_3        (1u << 16)
#define MNT_DESC_KSIZE_5        (2u << 16)
#define MNT_DESC_KSIZE_7        (3u << 16)
#define MNT_DESC_STRIDE2        (1u << 18)
#define MNT_DESC_PAD_TOP(p)     (((uint32_t)(p) & 0x7u) << 20)
#define MNT_DESC_PAD_LEFT(p)    (((uint32_t)(p) & 0x7u) << 24)
#define MNT_DESC_RELU           (1u << 28)
#define MNT_DESC_RAW            (1u << 29)
#define MNT_DESC_CHANNELS(c, k) (((uint32_t)(c) & 0x1FFFu) | (((uint32_t)(k) & 0x1FFFu) << 16))
#define MNT_DESC_SIZE(h, w)     (((uint32_t)(h) & 0x3FFu) | (((uint32_t)(w) & 0x3FFu) << 16))

#endif
