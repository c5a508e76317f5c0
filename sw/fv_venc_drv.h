/* Fulmar-VENC driver: register-level control of the encoder over a register-access callback.
 *
 * No operating-system dependency: the platform supplies read32 and write32 (APB4 register
 * accesses at byte offsets from the block's base) and, optionally, a write barrier that makes
 * descriptor memory writes visible to the encoder before a register write. Interrupt wiring,
 * sleeping and memory allocation stay with the caller.
 *
 * Rate-control fields are those of doc/algorithms-coding.rst (rate control); software computes
 * the per-MB targets and the gain from its bit rate, frame rate and frame size.
 *
 * Descriptors: the driver copies a prepared descriptor (laid out as doc/formats.rst specifies)
 * into the ring slot at the head and rings the doorbell; it does not fill descriptor fields.
 */
#ifndef FV_VENC_DRV_H
#define FV_VENC_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "fv_venc_regs.h"

#define FV_VENC_MAX_CH 8u

/* Return codes */
#define FV_OK 0
#define FV_ERR_ID (-1)      /* ID register does not read FV_ID_VALUE */
#define FV_ERR_VERSION (-2) /* register map major version differs from the header's */
#define FV_ERR_ARG (-3)     /* argument out of range or misaligned */
#define FV_ERR_BUS (-4)     /* the platform reported PSLVERR */
#define FV_ERR_BUSY (-5)    /* channel enabled or busy */
#define FV_ERR_TIMEOUT (-6) /* polling limit reached */
#define FV_ERR_FULL (-7)    /* descriptor ring full */

typedef struct fv_venc_ops {
  /* Read the 32-bit register at byte offset ofs. */
  uint32_t (*read32)(void *ctx, uint32_t ofs);
  /* Write the 32-bit register at byte offset ofs with PSTRB all ones; return 0, or nonzero
   * when the platform observed PSLVERR (platforms that cannot observe it return 0). */
  int (*write32)(void *ctx, uint32_t ofs, uint32_t val);
  /* Optional (may be NULL): order earlier memory writes before the next register write. */
  void (*wmb)(void *ctx);
} fv_venc_ops;

/* Channel setup. Addresses are encoder (AXI) addresses; the CPU pointers view the same memory. */
typedef struct fv_venc_ch_cfg {
  uint64_t desc_base;       /* 128-byte aligned */
  uint32_t desc_entries;    /* 2..65535 */
  uint32_t desc_bytes;      /* descriptor size (doc/formats.rst) */
  void *desc_cpu;           /* CPU view of the descriptor ring */
  uint64_t stg_base;        /* 256-byte aligned */
  uint32_t stg_slot_bytes;  /* multiple of 256, not zero */
  uint32_t stg_slots;       /* 4..16 */
  uint64_t save_base;       /* 256-byte aligned */
  uint64_t bs_base;         /* 256-byte aligned */
  uint32_t bs_bytes;        /* multiple of 256, not zero */
  const uint8_t *bs_cpu;    /* CPU view of the bitstream ring */
  uint32_t ch_class;        /* FV_CLASS_BE or FV_CLASS_RT */
  uint32_t late_skip;       /* CH_DL_POLICY.LATE_SKIP */
  uint32_t wrr_quantum;     /* 1..255 groups */
  uint32_t axqos;           /* 0..15 */
  uint32_t reg_rate;        /* 0 (unregulated) or FV_REG_RATE_MIN..65535, 1/256 byte/cycle */
  uint32_t reg_depth;       /* bytes */
  uint32_t level_idc;       /* SPS level_idc */
  int32_t chroma_qp_ofs;    /* -12..12 */
  uint32_t slice_h;         /* FV_SLICE_ROW, FV_SLICE_GROUP or FV_SLICE_FRAME */
  uint32_t rc_mode;         /* FV_RC_FIXED_QP, FV_RC_CBR or FV_RC_VBR */
  uint32_t qp_i;            /* RC_QP_I, 0..51 */
  uint32_t qp_p;            /* RC_QP_P, 0..51 */
  uint32_t qp_b;            /* RC_QP_B, 0..51 */
  uint32_t qp_min;          /* RC_QP_MIN, 0..51 */
  uint32_t qp_max;          /* RC_QP_MAX, qp_min..51 */
  uint32_t dqp_row;         /* RC_DQP_ROW, 0..12 */
  uint32_t tgt_mb_i;        /* RC_TGT_MB_I, 1/16 bit per MB, 24 bits */
  uint32_t tgt_mb_p;        /* RC_TGT_MB_P */
  uint32_t tgt_mb_b;        /* RC_TGT_MB_B */
  uint32_t gain;            /* RC_GAIN, 24 bits */
  uint32_t int_enable;      /* CH_INT_ENABLE value */
} fv_venc_ch_cfg;

typedef struct fv_venc_ch {
  uint32_t desc_entries;
  uint32_t desc_bytes;
  uint8_t *desc_cpu;
  uint32_t head;            /* software copy of CH_DESC_HEAD */
  uint32_t bs_bytes;
  const uint8_t *bs_cpu;
  uint32_t bs_rd;           /* software copy of CH_BS_RD_PTR */
} fv_venc_ch;

typedef struct fv_venc_dev {
  const fv_venc_ops *ops;
  void *ctx;
  uint32_t num_ch;
  uint32_t max_width;
  uint32_t max_height;
  uint32_t axi_data_w;
  fv_venc_ch ch[FV_VENC_MAX_CH];
} fv_venc_dev;

/* Read ID, VERSION and the configuration registers; fill dev. */
int fv_venc_init(fv_venc_dev *dev, const fv_venc_ops *ops, void *ctx);
/* Soft reset: start it and poll CTRL.SOFT_RST up to max_polls reads. */
int fv_venc_soft_reset(fv_venc_dev *dev, uint32_t max_polls);
/* Set the deadline tick prescaler (core cycles per tick minus one) and CTRL.EN / IRQ_EN. */
int fv_venc_start(fv_venc_dev *dev, uint32_t prescale_div, int irq_en);
/* Configure a disabled, idle channel from cfg and enable it. */
int fv_venc_ch_setup(fv_venc_dev *dev, uint32_t ch, const fv_venc_ch_cfg *cfg);
/* Free descriptor slots (reads CH_DESC_TAIL). */
uint32_t fv_venc_desc_free(fv_venc_dev *dev, uint32_t ch);
/* Copy one prepared descriptor into the head slot and ring the doorbell. */
int fv_venc_desc_push(fv_venc_dev *dev, uint32_t ch, const void *desc);
/* Write CH_DESC_HEAD (the doorbell) after the descriptors up to head-1 are in memory. */
int fv_venc_doorbell(fv_venc_dev *dev, uint32_t ch, uint32_t head);
/* Interrupt service: for every channel in IRQ_SUMMARY.PEND, read the enabled causes, clear
 * exactly those (W1C) and store them in causes[ch]; return the mask of channels served. */
uint32_t fv_venc_isr(fv_venc_dev *dev, uint32_t causes[FV_VENC_MAX_CH]);
/* Abort the channel's frames: write CH_ABORT, poll until done, clear ABORT_DONE. The channel
 * is left disabled with NEED_IDR set. */
int fv_venc_abort(fv_venc_dev *dev, uint32_t ch, uint32_t max_polls);
/* After an abort: optionally drop the pending descriptors (HEAD := TAIL), then re-enable. The
 * next descriptor pushed must be an IDR frame. */
int fv_venc_ch_restart(fv_venc_dev *dev, uint32_t ch, int drop_pending);
/* Bytes published in the bitstream ring and not yet consumed (reads CH_BS_WR_PTR). */
uint32_t fv_venc_bs_avail(fv_venc_dev *dev, uint32_t ch);
/* Copy up to max bytes out of the ring (wrapping), then advance CH_BS_RD_PTR past them. */
uint32_t fv_venc_bs_read(fv_venc_dev *dev, uint32_t ch, uint8_t *dst, uint32_t max);
/* Advance CH_BS_RD_PTR by n bytes (n at most fv_venc_bs_avail). */
int fv_venc_bs_consume(fv_venc_dev *dev, uint32_t ch, uint32_t n);

#endif /* FV_VENC_DRV_H */
