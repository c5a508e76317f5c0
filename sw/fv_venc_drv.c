/* Fulmar-VENC driver (see fv_venc_drv.h). C99, no library beyond memcpy. */
#include "fv_venc_drv.h"

#include <string.h>

#define FLD(reg_fld, v) (((uint32_t)(v) << reg_fld##_SHIFT) & reg_fld##_MASK)
#define GET(reg_fld, v) (((uint32_t)(v) & reg_fld##_MASK) >> reg_fld##_SHIFT)

static uint32_t rd(fv_venc_dev *d, uint32_t ofs) { return d->ops->read32(d->ctx, ofs); }

static int wr(fv_venc_dev *d, uint32_t ofs, uint32_t v) {
  return d->ops->write32(d->ctx, ofs, v) ? FV_ERR_BUS : FV_OK;
}

static uint32_t ch_rd(fv_venc_dev *d, uint32_t ch, uint32_t ofs) {
  return rd(d, FV_CH_OFS(ch, ofs));
}

static int ch_wr(fv_venc_dev *d, uint32_t ch, uint32_t ofs, uint32_t v) {
  return wr(d, FV_CH_OFS(ch, ofs), v);
}

/* Write the LO/HI pair of a 40-bit base address; LO carries the aligned low bits. */
static int ch_wr_addr(fv_venc_dev *d, uint32_t ch, uint32_t lo_ofs, uint32_t hi_ofs,
                      uint64_t addr) {
  int rc = ch_wr(d, ch, lo_ofs, (uint32_t)addr);
  if (rc == FV_OK) {
    rc = ch_wr(d, ch, hi_ofs, (uint32_t)(addr >> 32) & 0xFFu);
  }
  return rc;
}

int fv_venc_init(fv_venc_dev *dev, const fv_venc_ops *ops, void *ctx) {
  uint32_t v;
  uint32_t i;
  if (dev == NULL || ops == NULL || ops->read32 == NULL || ops->write32 == NULL) {
    return FV_ERR_ARG;
  }
  memset(dev, 0, sizeof(*dev));
  dev->ops = ops;
  dev->ctx = ctx;
  if (rd(dev, FV_ID_OFS) != FV_ID_VALUE) {
    return FV_ERR_ID;
  }
  v = rd(dev, FV_VERSION_OFS);
  if (GET(FV_VERSION_MAJOR, v) != GET(FV_VERSION_MAJOR, FV_VERSION_RESET)) {
    return FV_ERR_VERSION;
  }
  v = rd(dev, FV_CFG0_OFS);
  dev->num_ch = GET(FV_CFG0_NUM_CH, v);
  dev->max_width = GET(FV_CFG0_MAX_WIDTH, v);
  if (dev->num_ch == 0 || dev->num_ch > FV_VENC_MAX_CH) {
    return FV_ERR_ID;
  }
  dev->max_height = GET(FV_CFG1_MAX_HEIGHT, rd(dev, FV_CFG1_OFS));
  dev->axi_data_w = GET(FV_CFG3_AXI_DATA_W, rd(dev, FV_CFG3_OFS));
  for (i = 0; i < dev->num_ch; i++) {
    dev->ch[i].head = GET(FV_CH_DESC_HEAD_HEAD, ch_rd(dev, i, FV_CH_DESC_HEAD_OFS));
    dev->ch[i].bs_rd = GET(FV_CH_BS_RD_PTR_PTR, ch_rd(dev, i, FV_CH_BS_RD_PTR_OFS));
  }
  return FV_OK;
}

int fv_venc_soft_reset(fv_venc_dev *dev, uint32_t max_polls) {
  uint32_t n;
  uint32_t i;
  /* CTRL is written whole: keep the fractional-search enable as it is. */
  int rc = wr(dev, FV_CTRL_OFS,
              FV_CTRL_SOFT_RST_MASK | (rd(dev, FV_CTRL_OFS) & FV_CTRL_FME_EN_MASK));
  if (rc != FV_OK) {
    return rc;
  }
  for (n = 0; n < max_polls; n++) {
    if ((rd(dev, FV_CTRL_OFS) & FV_CTRL_SOFT_RST_MASK) == 0) {
      for (i = 0; i < dev->num_ch; i++) {
        dev->ch[i].head = 0;
        dev->ch[i].bs_rd = 0;
      }
      return FV_OK;
    }
  }
  return FV_ERR_TIMEOUT;
}

int fv_venc_start(fv_venc_dev *dev, uint32_t prescale_div, int irq_en) {
  int rc;
  if (prescale_div > (FV_TIMER_PRESCALE_DIV_MASK >> FV_TIMER_PRESCALE_DIV_SHIFT)) {
    return FV_ERR_ARG;
  }
  rc = wr(dev, FV_TIMER_PRESCALE_OFS, FLD(FV_TIMER_PRESCALE_DIV, prescale_div));
  if (rc != FV_OK) {
    return rc;
  }
  return wr(dev, FV_CTRL_OFS, FV_CTRL_EN_MASK | (irq_en ? FV_CTRL_IRQ_EN_MASK : 0u) |
                                  (rd(dev, FV_CTRL_OFS) & FV_CTRL_FME_EN_MASK));
}

static int aligned(uint64_t a, uint64_t align) { return (a & (align - 1u)) == 0; }

static int cfg_valid(const fv_venc_ch_cfg *c) {
  if (!aligned(c->desc_base, 128) || !aligned(c->stg_base, 256) || !aligned(c->save_base, 256) ||
      !aligned(c->bs_base, 256)) {
    return 0;
  }
  if ((c->desc_base | c->stg_base | c->save_base | c->bs_base) >> 40) {
    return 0;
  }
  if (c->desc_entries < 2 || c->desc_entries > 0xFFFFu || c->desc_bytes == 0 ||
      c->desc_cpu == NULL) {
    return 0;
  }
  if (c->stg_slot_bytes == 0 || !aligned(c->stg_slot_bytes, 256) ||
      (c->stg_slot_bytes & ~FV_CH_STG_SLOT_SIZE_BYTES_MASK) != 0) {
    return 0;
  }
  if (c->stg_slots < 4 || c->stg_slots > 16) {
    return 0;
  }
  if (c->bs_bytes == 0 || !aligned(c->bs_bytes, 256) ||
      (c->bs_bytes & ~FV_CH_BS_SIZE_BYTES_MASK) != 0 || c->bs_cpu == NULL) {
    return 0;
  }
  if (c->ch_class > FV_CLASS_RT || c->late_skip > 1 ||
      c->wrr_quantum < FV_CH_WRR_WEIGHT_QUANTUM_MIN ||
      c->wrr_quantum > FV_CH_WRR_WEIGHT_QUANTUM_MAX || c->axqos > 15) {
    return 0;
  }
  if (c->reg_rate > 0xFFFFu || (c->reg_rate != 0 && c->reg_rate < FV_REG_RATE_MIN) ||
      c->reg_depth > 0xFFFFFFu || c->level_idc > 255) {
    return 0;
  }
  if (c->chroma_qp_ofs < FV_CH_STREAM_CHROMA_QP_OFS_MIN ||
      c->chroma_qp_ofs > FV_CH_STREAM_CHROMA_QP_OFS_MAX || c->slice_h > FV_SLICE_FRAME) {
    return 0;
  }
  /* Whole-frame slices leave no preemption point: a best-effort channel may not use them. */
  if (c->ch_class == FV_CLASS_BE && c->slice_h == FV_SLICE_FRAME) {
    return 0;
  }
  if (c->rc_mode > FV_RC_VBR || c->qp_i > 51 || c->qp_p > 51 || c->qp_b > 51 ||
      c->qp_max > 51 || c->qp_min > c->qp_max || c->dqp_row > FV_CH_RC_QP_LIMIT_DQP_ROW_MAX) {
    return 0;
  }
  if ((c->tgt_mb_i | c->tgt_mb_p | c->tgt_mb_b | c->gain) > 0xFFFFFFu) {
    return 0;
  }
  if ((c->int_enable & ~FV_CH_INT_ENABLE_WMASK) != 0) {
    return 0;
  }
  return 1;
}

int fv_venc_ch_setup(fv_venc_dev *dev, uint32_t ch, const fv_venc_ch_cfg *c) {
  int rc = FV_OK;
  uint32_t qp;
  uint32_t qp_limit;
  uint32_t stream;
  if (ch >= dev->num_ch || c == NULL || !cfg_valid(c)) {
    return FV_ERR_ARG;
  }
  /* The setup registers are locked while the channel is enabled or busy. */
  if ((ch_rd(dev, ch, FV_CH_CTRL_OFS) & FV_CH_CTRL_EN_MASK) != 0 ||
      (ch_rd(dev, ch, FV_CH_STATUS_OFS) & FV_CH_STATUS_BUSY_MASK) != 0) {
    return FV_ERR_BUSY;
  }
  qp = FLD(FV_CH_RC_QP_QP_I, c->qp_i) | FLD(FV_CH_RC_QP_QP_P, c->qp_p) |
       FLD(FV_CH_RC_QP_QP_B, c->qp_b);
  qp_limit = FLD(FV_CH_RC_QP_LIMIT_QP_MIN, c->qp_min) | FLD(FV_CH_RC_QP_LIMIT_QP_MAX, c->qp_max) |
             FLD(FV_CH_RC_QP_LIMIT_DQP_ROW, c->dqp_row);
  stream = FLD(FV_CH_STREAM_LEVEL_IDC, c->level_idc) |
           FLD(FV_CH_STREAM_CHROMA_QP_OFS, (uint32_t)c->chroma_qp_ofs) |
           FLD(FV_CH_STREAM_SLICE_H, c->slice_h);
  /* Each step runs only while the previous ones succeeded. */
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_CLASS_OFS, FLD(FV_CH_CLASS_CLASS, c->ch_class));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_DL_POLICY_OFS,
                              FLD(FV_CH_DL_POLICY_LATE_SKIP, c->late_skip));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_WRR_WEIGHT_OFS,
                              FLD(FV_CH_WRR_WEIGHT_QUANTUM, c->wrr_quantum));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_QOS_OFS, FLD(FV_CH_QOS_AXQOS, c->axqos));
  if (rc == FV_OK) rc = ch_wr_addr(dev, ch, FV_CH_DESC_BASE_LO_OFS, FV_CH_DESC_BASE_HI_OFS,
                                   c->desc_base);
  /* Writing the size clears HEAD and TAIL. */
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_DESC_SIZE_OFS,
                              FLD(FV_CH_DESC_SIZE_ENTRIES, c->desc_entries));
  if (rc == FV_OK) rc = ch_wr_addr(dev, ch, FV_CH_STG_BASE_LO_OFS, FV_CH_STG_BASE_HI_OFS,
                                   c->stg_base);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_STG_SLOT_SIZE_OFS, c->stg_slot_bytes);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_STG_SLOT_CNT_OFS,
                              FLD(FV_CH_STG_SLOT_CNT_COUNT, c->stg_slots));
  if (rc == FV_OK) rc = ch_wr_addr(dev, ch, FV_CH_SAVE_BASE_LO_OFS, FV_CH_SAVE_BASE_HI_OFS,
                                   c->save_base);
  if (rc == FV_OK) rc = ch_wr_addr(dev, ch, FV_CH_BS_BASE_LO_OFS, FV_CH_BS_BASE_HI_OFS,
                                   c->bs_base);
  /* Writing the size clears both ring pointers. */
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_BS_SIZE_OFS, c->bs_bytes);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_STREAM_OFS, stream);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_REG_RATE_OFS, FLD(FV_CH_REG_RATE_RATE, c->reg_rate));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_REG_DEPTH_OFS,
                              FLD(FV_CH_REG_DEPTH_DEPTH, c->reg_depth));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_MODE_OFS, FLD(FV_CH_RC_MODE_MODE, c->rc_mode));
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_QP_OFS, qp);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_QP_LIMIT_OFS, qp_limit);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_TGT_MB_I_OFS, c->tgt_mb_i);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_TGT_MB_P_OFS, c->tgt_mb_p);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_TGT_MB_B_OFS, c->tgt_mb_b);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_RC_GAIN_OFS, c->gain);
  /* Stale causes of an earlier use of the channel are cleared before they are enabled. */
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_INT_STATUS_OFS, FV_CH_INT_STATUS_WMASK);
  if (rc == FV_OK) rc = ch_wr(dev, ch, FV_CH_INT_ENABLE_OFS, c->int_enable);
  if (rc != FV_OK) {
    return rc;
  }
  dev->ch[ch].desc_entries = c->desc_entries;
  dev->ch[ch].desc_bytes = c->desc_bytes;
  dev->ch[ch].desc_cpu = (uint8_t *)c->desc_cpu;
  dev->ch[ch].head = 0;
  dev->ch[ch].bs_bytes = c->bs_bytes;
  dev->ch[ch].bs_cpu = c->bs_cpu;
  dev->ch[ch].bs_rd = 0;
  return ch_wr(dev, ch, FV_CH_CTRL_OFS, FV_CH_CTRL_EN_MASK);
}

uint32_t fv_venc_desc_free(fv_venc_dev *dev, uint32_t ch) {
  fv_venc_ch *c;
  uint32_t tail;
  if (ch >= dev->num_ch || dev->ch[ch].desc_entries == 0) {
    return 0;
  }
  c = &dev->ch[ch];
  tail = GET(FV_CH_DESC_TAIL_TAIL, ch_rd(dev, ch, FV_CH_DESC_TAIL_OFS));
  /* One entry stays empty so that HEAD == TAIL means empty. */
  return (tail + c->desc_entries - c->head - 1u) % c->desc_entries;
}

int fv_venc_doorbell(fv_venc_dev *dev, uint32_t ch, uint32_t head) {
  int rc;
  if (ch >= dev->num_ch || head >= dev->ch[ch].desc_entries) {
    return FV_ERR_ARG;
  }
  /* The descriptors must be visible in memory before the encoder sees the new head. */
  if (dev->ops->wmb != NULL) {
    dev->ops->wmb(dev->ctx);
  }
  rc = ch_wr(dev, ch, FV_CH_DESC_HEAD_OFS, FLD(FV_CH_DESC_HEAD_HEAD, head));
  if (rc == FV_OK) {
    dev->ch[ch].head = head;
  }
  return rc;
}

int fv_venc_desc_push(fv_venc_dev *dev, uint32_t ch, const void *desc) {
  fv_venc_ch *c;
  uint32_t next;
  if (ch >= dev->num_ch || desc == NULL || dev->ch[ch].desc_cpu == NULL) {
    return FV_ERR_ARG;
  }
  if (fv_venc_desc_free(dev, ch) == 0) {
    return FV_ERR_FULL;
  }
  c = &dev->ch[ch];
  memcpy(c->desc_cpu + (size_t)c->head * c->desc_bytes, desc, c->desc_bytes);
  next = c->head + 1u;
  if (next == c->desc_entries) {
    next = 0;
  }
  return fv_venc_doorbell(dev, ch, next);
}

uint32_t fv_venc_isr(fv_venc_dev *dev, uint32_t causes[FV_VENC_MAX_CH]) {
  uint32_t pend = GET(FV_IRQ_SUMMARY_PEND, rd(dev, FV_IRQ_SUMMARY_OFS));
  uint32_t served = 0;
  uint32_t ch;
  for (ch = 0; ch < FV_VENC_MAX_CH; ch++) {
    uint32_t st;
    causes[ch] = 0;
    if (ch >= dev->num_ch || (pend & (1u << ch)) == 0) {
      continue;
    }
    st = ch_rd(dev, ch, FV_CH_INT_STATUS_OFS) & ch_rd(dev, ch, FV_CH_INT_ENABLE_OFS);
    /* Clear only the causes read: a cause raised after the read stays pending. */
    if (st != 0 && ch_wr(dev, ch, FV_CH_INT_STATUS_OFS, st) == FV_OK) {
      causes[ch] = st;
      served |= 1u << ch;
    }
  }
  return served;
}

int fv_venc_abort(fv_venc_dev *dev, uint32_t ch, uint32_t max_polls) {
  uint32_t n;
  int rc;
  if (ch >= dev->num_ch) {
    return FV_ERR_ARG;
  }
  rc = ch_wr(dev, ch, FV_CH_ABORT_OFS, FV_CH_ABORT_ABORT_MASK);
  if (rc != FV_OK) {
    return rc;
  }
  for (n = 0; n < max_polls; n++) {
    if ((ch_rd(dev, ch, FV_CH_ABORT_OFS) & FV_CH_ABORT_ABORT_MASK) == 0) {
      break;
    }
  }
  if (n == max_polls) {
    return FV_ERR_TIMEOUT;
  }
  /* The ABORT_DONE cause is consumed here; an interrupt-driven caller sees it in the ISR. */
  rc = ch_wr(dev, ch, FV_CH_INT_STATUS_OFS, FV_CH_INT_STATUS_ABORT_DONE_MASK);
  if (rc != FV_OK) {
    return rc;
  }
  if ((ch_rd(dev, ch, FV_CH_CTRL_OFS) & FV_CH_CTRL_EN_MASK) != 0 ||
      (ch_rd(dev, ch, FV_CH_STATUS_OFS) & FV_CH_STATUS_BUSY_MASK) != 0) {
    return FV_ERR_BUSY;
  }
  return FV_OK;
}

int fv_venc_ch_restart(fv_venc_dev *dev, uint32_t ch, int drop_pending) {
  int rc = FV_OK;
  if (ch >= dev->num_ch) {
    return FV_ERR_ARG;
  }
  if (drop_pending) {
    uint32_t tail = GET(FV_CH_DESC_TAIL_TAIL, ch_rd(dev, ch, FV_CH_DESC_TAIL_OFS));
    rc = ch_wr(dev, ch, FV_CH_DESC_HEAD_OFS, FLD(FV_CH_DESC_HEAD_HEAD, tail));
    if (rc == FV_OK) {
      dev->ch[ch].head = tail;
    }
  }
  if (rc == FV_OK) {
    rc = ch_wr(dev, ch, FV_CH_CTRL_OFS, FV_CH_CTRL_EN_MASK);
  }
  return rc;
}

uint32_t fv_venc_bs_avail(fv_venc_dev *dev, uint32_t ch) {
  fv_venc_ch *c;
  uint32_t wp;
  if (ch >= dev->num_ch || dev->ch[ch].bs_bytes == 0) {
    return 0;
  }
  c = &dev->ch[ch];
  wp = GET(FV_CH_BS_WR_PTR_PTR, ch_rd(dev, ch, FV_CH_BS_WR_PTR_OFS));
  if (wp >= c->bs_bytes) {
    return 0;
  }
  return (wp + c->bs_bytes - c->bs_rd) % c->bs_bytes;
}

int fv_venc_bs_consume(fv_venc_dev *dev, uint32_t ch, uint32_t n) {
  fv_venc_ch *c;
  uint32_t rp;
  int rc;
  if (ch >= dev->num_ch || n > fv_venc_bs_avail(dev, ch)) {
    return FV_ERR_ARG;
  }
  c = &dev->ch[ch];
  rp = c->bs_rd + n;
  if (rp >= c->bs_bytes) {
    rp -= c->bs_bytes;
  }
  rc = ch_wr(dev, ch, FV_CH_BS_RD_PTR_OFS, FLD(FV_CH_BS_RD_PTR_PTR, rp));
  if (rc == FV_OK) {
    c->bs_rd = rp;
  }
  return rc;
}

uint32_t fv_venc_bs_read(fv_venc_dev *dev, uint32_t ch, uint8_t *dst, uint32_t max) {
  fv_venc_ch *c;
  uint32_t n;
  uint32_t first;
  if (ch >= dev->num_ch || dst == NULL || dev->ch[ch].bs_cpu == NULL) {
    return 0;
  }
  c = &dev->ch[ch];
  n = fv_venc_bs_avail(dev, ch);
  if (n > max) {
    n = max;
  }
  first = c->bs_bytes - c->bs_rd;
  if (first > n) {
    first = n;
  }
  memcpy(dst, c->bs_cpu + c->bs_rd, first);
  memcpy(dst + first, c->bs_cpu, n - first);
  if (n != 0 && fv_venc_bs_consume(dev, ch, n) != FV_OK) {
    return 0;
  }
  return n;
}
