/* Host-side test of the Fulmar-VENC driver and of the generated register header.
 *
 * 1. Parses the register description (CSV) independently of the generator and checks every
 *    register offset, field shift, width and mask, reset value and write mask of
 *    fv_venc_regs.h against it; every register and field of the description must appear in
 *    the table below, and every table entry in the description.
 * 2. Builds a register model from the description (access types, reset values, unmapped
 *    addresses, locked registers, legal ranges, full-strobe rule, interrupt summary, abort and
 *    soft-reset completion after a few polls) and runs the driver against it.
 *
 * Usage: fv_venc_drv_test REGS.csv CFG_MULTICAM.vh CFG_SENSOR.vh
 * Prints "TEST PASSED fv_venc_drv_test" and exits 0 only when every check holds.
 */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fv_venc_drv.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                         \
  do {                                           \
    checks++;                                    \
    if (!(cond)) {                               \
      failures++;                                \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                       \
      printf("\n");                              \
    }                                            \
  } while (0)

/* ------------------------------------------------------------------------------------------
 * Register description, parsed from the CSV
 * ---------------------------------------------------------------------------------------- */
#define MAX_REGS 96
#define MAX_FIELDS 12
#define MAX_CFG 64

typedef struct {
  char name[32];
  int msb;
  int lsb;
  char access[8];
  char reset[48];
  int has_range;
  long lo;
  long hi;
} field_t;

typedef struct {
  char name[32];
  int channel;        /* 1: channel block */
  uint32_t ofs;
  char domain[8];
  char rule[8];
  int nfields;
  field_t f[MAX_FIELDS];
} reg_t;

typedef struct {
  char name[40];
  long value;
} cfgval_t;

static reg_t regs[MAX_REGS];
static int nregs;
static uint32_t ch_base;
static uint32_t ch_stride;
static uint32_t id_value;
static cfgval_t cfgs[2][MAX_CFG];
static int ncfg[2];

/* Split one CSV line into cells; double quotes protect commas. */
static int split_csv(char *line, char **cells, int max) {
  int n = 0;
  char *p = line;
  while (n < max) {
    char *out = p;
    cells[n++] = p;
    if (*p == '"') {
      char *q = p + 1;
      while (*q && !(*q == '"' && q[1] != '"')) {
        *out++ = *q++;
      }
      if (*q == '"') q++;
      p = q;
    } else {
      while (*p && *p != ',' && *p != '\n' && *p != '\r') p++;
      out = p;
    }
    if (*p == ',') {
      *out = '\0';
      p++;
    } else {
      *out = '\0';
      break;
    }
  }
  return n;
}

static void load_csv(const char *path) {
  FILE *fp = fopen(path, "r");
  char line[1024];
  int lineno = 0;
  if (fp == NULL) {
    printf("TEST FAILED fv_venc_drv_test: cannot open %s\n", path);
    exit(1);
  }
  while (fgets(line, sizeof line, fp)) {
    char *c[12];
    int n;
    lineno++;
    if (lineno == 1) continue; /* header row */
    n = split_csv(line, c, 12);
    if (n != 12) {
      printf("TEST FAILED fv_venc_drv_test: %s:%d has %d cells\n", path, lineno, n);
      exit(1);
    }
    if (strcmp(c[0], "CONST") == 0) {
      uint32_t v = (uint32_t)strtoul(c[7], NULL, 0);
      if (strcmp(c[2], "CH_BASE") == 0) ch_base = v;
      if (strcmp(c[2], "CH_STRIDE") == 0) ch_stride = v;
      if (strcmp(c[2], "ID_VALUE") == 0) id_value = v;
    } else if (strcmp(c[0], "REG") == 0) {
      reg_t *r = &regs[nregs++];
      if (nregs > MAX_REGS) {
        printf("TEST FAILED fv_venc_drv_test: too many registers\n");
        exit(1);
      }
      snprintf(r->name, sizeof r->name, "%s", c[2]);
      r->channel = strcmp(c[1], "channel") == 0;
      r->ofs = (uint32_t)strtoul(c[3], NULL, 0);
      snprintf(r->domain, sizeof r->domain, "%s", c[8]);
      snprintf(r->rule, sizeof r->rule, "%s", c[9]);
    } else if (strcmp(c[0], "FIELD") == 0) {
      reg_t *r = &regs[nregs - 1];
      field_t *f = &r->f[r->nfields++];
      if (nregs == 0 || r->nfields > MAX_FIELDS) {
        printf("TEST FAILED fv_venc_drv_test: bad field at line %d\n", lineno);
        exit(1);
      }
      snprintf(f->name, sizeof f->name, "%s", c[2]);
      f->msb = atoi(c[4]);
      f->lsb = atoi(c[5]);
      snprintf(f->access, sizeof f->access, "%s", c[6]);
      snprintf(f->reset, sizeof f->reset, "%s", c[7]);
      if (c[10][0]) {
        char *dots = strstr(c[10], "..");
        f->has_range = dots != NULL;
        if (dots) {
          f->lo = strtol(c[10], NULL, 0);
          f->hi = strtol(dots + 2, NULL, 0);
        }
      }
    }
  }
  fclose(fp);
}

static void load_cfg(int k, const char *path) {
  FILE *fp = fopen(path, "r");
  char line[512];
  if (fp == NULL) {
    printf("TEST FAILED fv_venc_drv_test: cannot open %s\n", path);
    exit(1);
  }
  while (fgets(line, sizeof line, fp) && ncfg[k] < MAX_CFG) {
    char name[40];
    long v;
    if (sscanf(line, " localparam integer %39[A-Z0-9_] = %ld", name, &v) == 2) {
      snprintf(cfgs[k][ncfg[k]].name, sizeof cfgs[k][0].name, "%s", name);
      cfgs[k][ncfg[k]++].value = v;
    }
  }
  fclose(fp);
}

static uint32_t field_mask(const field_t *f) {
  uint32_t w = (uint32_t)(f->msb - f->lsb + 1);
  return (w == 32 ? 0xFFFFFFFFu : ((1u << w) - 1u)) << f->lsb;
}

/* Reset value of a field: a number, or cfg:NAME or cfg:NAME/DIV from configuration k. */
static uint32_t field_reset(const field_t *f, int k) {
  if (strncmp(f->reset, "cfg:", 4) == 0) {
    char name[48];
    const char *slash = strchr(f->reset, '/');
    long div = slash ? strtol(slash + 1, NULL, 0) : 1;
    size_t len = slash ? (size_t)(slash - f->reset - 4) : strlen(f->reset) - 4;
    int i;
    snprintf(name, sizeof name, "%.*s", (int)len, f->reset + 4);
    for (i = 0; i < ncfg[k]; i++) {
      if (strcmp(cfgs[k][i].name, name) == 0) return (uint32_t)(cfgs[k][i].value / div);
    }
    CHECK(0, "configuration value %s not found", name);
    return 0;
  }
  return (uint32_t)strtoul(f->reset, NULL, 0);
}

static uint32_t reg_reset(const reg_t *r, int k) {
  uint32_t v = 0;
  int i;
  for (i = 0; i < r->nfields; i++) v |= field_reset(&r->f[i], k) << r->f[i].lsb;
  return v;
}

static uint32_t reg_amask(const reg_t *r, const char *access) {
  uint32_t m = 0;
  int i;
  for (i = 0; i < r->nfields; i++) {
    if (access == NULL || strcmp(r->f[i].access, access) == 0) m |= field_mask(&r->f[i]);
  }
  return m;
}

static const reg_t *find_reg(const char *name) {
  int i;
  for (i = 0; i < nregs; i++) {
    if (strcmp(regs[i].name, name) == 0) return &regs[i];
  }
  return NULL;
}

static const field_t *find_field(const reg_t *r, const char *name) {
  int i;
  for (i = 0; r && i < r->nfields; i++) {
    if (strcmp(r->f[i].name, name) == 0) return &r->f[i];
  }
  return NULL;
}

/* ------------------------------------------------------------------------------------------
 * Header table: every register and field of the description, named by its macros
 * ---------------------------------------------------------------------------------------- */
typedef struct {
  const char *reg;
  uint32_t ofs;
  uint32_t reset[2];
  uint32_t wmask;
} hreg_t;

typedef struct {
  const char *reg;
  const char *fld;
  uint32_t shift;
  uint32_t width;
  uint32_t mask;
} hfld_t;

#define R(n) {#n, FV_##n##_OFS, {FV_##n##_RESET, FV_##n##_RESET}, FV_##n##_WMASK}
#define RC(n) {#n, FV_##n##_OFS, {FV_##n##_RESET_MULTICAM, FV_##n##_RESET_SENSOR}, FV_##n##_WMASK}
#define F(r, f) {#r, #f, FV_##r##_##f##_SHIFT, FV_##r##_##f##_WIDTH, FV_##r##_##f##_MASK}

static const hreg_t hregs[] = {
    R(ID), R(VERSION), RC(CFG0), RC(CFG1), RC(CFG2), RC(CFG3), RC(CFG4), R(CTRL), R(GSTATUS),
    R(TIMER), R(TIMER_PRESCALE), R(IRQ_SUMMARY), R(CH_CTRL), R(CH_STATUS), R(CH_ABORT),
    R(CH_CLASS), R(CH_DL_POLICY), R(CH_WRR_WEIGHT), R(CH_QOS), R(CH_DESC_BASE_LO),
    R(CH_DESC_BASE_HI), R(CH_DESC_SIZE), R(CH_DESC_HEAD), R(CH_DESC_TAIL), R(CH_STG_BASE_LO),
    R(CH_STG_BASE_HI), R(CH_STG_SLOT_SIZE), R(CH_STG_SLOT_CNT), R(CH_SAVE_BASE_LO),
    R(CH_SAVE_BASE_HI), R(CH_BS_BASE_LO), R(CH_BS_BASE_HI), R(CH_BS_SIZE), R(CH_BS_WR_PTR),
    R(CH_BS_RD_PTR), R(CH_STREAM), R(CH_REG_RATE), R(CH_REG_DEPTH), R(CH_RC_MODE), R(CH_RC_QP),
    R(CH_RC_QP_LIMIT), R(CH_RC_TGT_MB_I), R(CH_RC_TGT_MB_P), R(CH_RC_TGT_MB_B), R(CH_RC_GAIN),
    R(CH_ERR_ADDR_LO), R(CH_ERR_ADDR_HI), R(CH_ERR_INFO), R(CH_REF_BYTES), R(CH_DL_MISS),
    R(CH_INT_STATUS), R(CH_INT_ENABLE), R(CH_INT_SET),
};

static const hfld_t hflds[] = {
    F(ID, ID), F(VERSION, MAJOR), F(VERSION, MINOR), F(VERSION, PATCH), F(CFG0, NUM_CH),
    F(CFG0, FRAMES_IN_FLIGHT), F(CFG0, ROWS_IN_TURN), F(CFG0, GROUP_ROWS), F(CFG0, MAX_WIDTH),
    F(CFG1, MAX_HEIGHT), F(CFG1, GROUP_SKEW), F(CFG1, P_SR_X), F(CFG1, P_SR_Y), F(CFG2, B_SR_X),
    F(CFG2, B_SR_Y), F(CFG2, IME_CAND), F(CFG2, RFC_BANKS), F(CFG3, AXI_DATA_W),
    F(CFG3, AXI_ADDR_W), F(CFG3, MAX_RD_OUT), F(CFG3, MAX_WR_OUT), F(CFG4, BELT_KB), F(CTRL, EN),
    F(CTRL, IRQ_EN), F(CTRL, FME_EN), F(CTRL, SOFT_RST), F(GSTATUS, IDLE), F(TIMER, TICK),
    F(TIMER_PRESCALE, DIV),
    F(IRQ_SUMMARY, PEND), F(IRQ_SUMMARY, RAW), F(CH_CTRL, EN), F(CH_STATUS, BUSY),
    F(CH_STATUS, NEED_IDR), F(CH_STATUS, RING_STALL), F(CH_STATUS, DESC_EMPTY),
    F(CH_STATUS, PREEMPTED), F(CH_STATUS, LAST_STATUS), F(CH_STATUS, LAST_DESC),
    F(CH_ABORT, ABORT), F(CH_CLASS, CLASS), F(CH_DL_POLICY, LATE_SKIP), F(CH_WRR_WEIGHT, QUANTUM),
    F(CH_QOS, AXQOS), F(CH_DESC_BASE_LO, ADDR), F(CH_DESC_BASE_HI, ADDR), F(CH_DESC_SIZE, ENTRIES),
    F(CH_DESC_HEAD, HEAD), F(CH_DESC_TAIL, TAIL), F(CH_STG_BASE_LO, ADDR), F(CH_STG_BASE_HI, ADDR),
    F(CH_STG_SLOT_SIZE, BYTES), F(CH_STG_SLOT_CNT, COUNT), F(CH_SAVE_BASE_LO, ADDR),
    F(CH_SAVE_BASE_HI, ADDR), F(CH_BS_BASE_LO, ADDR), F(CH_BS_BASE_HI, ADDR), F(CH_BS_SIZE, BYTES),
    F(CH_BS_WR_PTR, PTR), F(CH_BS_RD_PTR, PTR), F(CH_STREAM, LEVEL_IDC),
    F(CH_STREAM, CHROMA_QP_OFS), F(CH_STREAM, SLICE_H), F(CH_REG_RATE, RATE),
    F(CH_REG_DEPTH, DEPTH), F(CH_RC_MODE, MODE), F(CH_RC_QP, QP_I), F(CH_RC_QP, QP_P),
    F(CH_RC_QP, QP_B), F(CH_RC_QP_LIMIT, QP_MIN), F(CH_RC_QP_LIMIT, QP_MAX),
    F(CH_RC_QP_LIMIT, DQP_ROW), F(CH_RC_TGT_MB_I, BITS), F(CH_RC_TGT_MB_P, BITS),
    F(CH_RC_TGT_MB_B, BITS), F(CH_RC_GAIN, GAIN), F(CH_ERR_ADDR_LO, ADDR),
    F(CH_ERR_ADDR_HI, ADDR), F(CH_ERR_INFO, CLIENT),
    F(CH_ERR_INFO, RESP), F(CH_ERR_INFO, WRITE), F(CH_ERR_INFO, VALID), F(CH_REF_BYTES, BYTES),
    F(CH_DL_MISS, COUNT), F(CH_INT_STATUS, SLICE_DONE), F(CH_INT_STATUS, FRAME_DONE),
    F(CH_INT_STATUS, FRAME_ERR), F(CH_INT_STATUS, ABORT_DONE), F(CH_INT_STATUS, RING_STALL),
    F(CH_INT_STATUS, DESC_EMPTY), F(CH_INT_ENABLE, SLICE_DONE), F(CH_INT_ENABLE, FRAME_DONE),
    F(CH_INT_ENABLE, FRAME_ERR), F(CH_INT_ENABLE, ABORT_DONE), F(CH_INT_ENABLE, RING_STALL),
    F(CH_INT_ENABLE, DESC_EMPTY), F(CH_INT_SET, SLICE_DONE), F(CH_INT_SET, FRAME_DONE),
    F(CH_INT_SET, FRAME_ERR), F(CH_INT_SET, ABORT_DONE), F(CH_INT_SET, RING_STALL),
    F(CH_INT_SET, DESC_EMPTY),
};

#define NELEM(a) ((int)(sizeof(a) / sizeof((a)[0])))

static void check_header(void) {
  int i;
  int j;
  int nfld = 0;
  CHECK(ch_base == FV_CH_BASE, "CH_BASE 0x%X, header 0x%X", ch_base, FV_CH_BASE);
  CHECK(ch_stride == FV_CH_STRIDE, "CH_STRIDE 0x%X, header 0x%X", ch_stride, FV_CH_STRIDE);
  CHECK(id_value == FV_ID_VALUE, "ID_VALUE 0x%X, header 0x%X", id_value, FV_ID_VALUE);
  CHECK(nregs == NELEM(hregs), "description has %d registers, table %d", nregs, NELEM(hregs));
  for (i = 0; i < NELEM(hregs); i++) {
    const reg_t *r = find_reg(hregs[i].reg);
    CHECK(r != NULL, "register %s not in the description", hregs[i].reg);
    if (r == NULL) continue;
    CHECK(r->ofs == hregs[i].ofs, "%s offset 0x%X, header 0x%X", r->name, r->ofs, hregs[i].ofs);
    for (j = 0; j < 2; j++) {
      CHECK(reg_reset(r, j) == hregs[i].reset[j], "%s reset (config %d) 0x%08X, header 0x%08X",
            r->name, j, reg_reset(r, j), hregs[i].reset[j]);
    }
    CHECK((reg_amask(r, "RW") | reg_amask(r, "W1C") | reg_amask(r, "W1S") |
           reg_amask(r, "WO")) == hregs[i].wmask,
          "%s write mask differs", r->name);
  }
  for (i = 0; i < nregs; i++) nfld += regs[i].nfields;
  CHECK(nfld == NELEM(hflds), "description has %d fields, table %d", nfld, NELEM(hflds));
  for (i = 0; i < NELEM(hflds); i++) {
    const field_t *f = find_field(find_reg(hflds[i].reg), hflds[i].fld);
    CHECK(f != NULL, "field %s.%s not in the description", hflds[i].reg, hflds[i].fld);
    if (f == NULL) continue;
    CHECK((uint32_t)f->lsb == hflds[i].shift, "%s.%s shift", hflds[i].reg, hflds[i].fld);
    CHECK((uint32_t)(f->msb - f->lsb + 1) == hflds[i].width, "%s.%s width", hflds[i].reg,
          hflds[i].fld);
    CHECK(field_mask(f) == hflds[i].mask, "%s.%s mask", hflds[i].reg, hflds[i].fld);
  }
  /* Channel blocks must not overlap each other nor the global block. */
  for (i = 0; i < nregs; i++) {
    if (regs[i].channel) {
      CHECK(regs[i].ofs < ch_stride, "%s outside the channel block", regs[i].name);
    } else {
      CHECK(regs[i].ofs < ch_base, "%s inside the channel area", regs[i].name);
    }
  }
}

/* ------------------------------------------------------------------------------------------
 * Register model
 * ---------------------------------------------------------------------------------------- */
#define MODEL_CFG 0 /* multi-camera */
#define ABORT_POLLS 3
#define SRST_POLLS 2

typedef struct {
  uint32_t val[0x1000 / 4];
  const reg_t *reg[0x1000 / 4];
  int chan[0x1000 / 4];
  uint32_t num_ch;
  int slverr;       /* number of PSLVERR responses */
  int writes;       /* number of write accesses */
  int abort_wait[FV_VENC_MAX_CH];
  int srst_wait;
  uint32_t busy_ch; /* channels whose STATUS.BUSY the test forces */
} model_t;

static model_t m;

static uint32_t addr_of(const char *name, uint32_t ch) {
  const reg_t *r = find_reg(name);
  if (r == NULL) {
    CHECK(0, "model: no register %s", name);
    return 0;
  }
  return r->channel ? ch_base + ch * ch_stride + r->ofs : r->ofs;
}

static uint32_t fmask(const char *reg, const char *fld) {
  const field_t *f = find_field(find_reg(reg), fld);
  if (f == NULL) {
    CHECK(0, "model: no field %s.%s", reg, fld);
    return 0;
  }
  return field_mask(f);
}

static uint32_t *mreg(const char *name, uint32_t ch) { return &m.val[addr_of(name, ch) / 4]; }

static void model_reset(uint32_t num_ch) {
  int i;
  uint32_t ch;
  memset(&m, 0, sizeof m);
  m.num_ch = num_ch;
  for (i = 0; i < nregs; i++) {
    const reg_t *r = &regs[i];
    for (ch = 0; ch < (r->channel ? num_ch : 1u); ch++) {
      uint32_t a = r->channel ? ch_base + ch * ch_stride + r->ofs : r->ofs;
      m.reg[a / 4] = r;
      m.chan[a / 4] = (int)ch;
      m.val[a / 4] = reg_reset(r, MODEL_CFG);
    }
  }
}

static void model_step(void) {
  uint32_t ch;
  for (ch = 0; ch < m.num_ch; ch++) {
    if (m.abort_wait[ch] > 0 && --m.abort_wait[ch] == 0) {
      *mreg("CH_ABORT", ch) &= ~fmask("CH_ABORT", "ABORT");
      *mreg("CH_CTRL", ch) &= ~fmask("CH_CTRL", "EN");
      *mreg("CH_STATUS", ch) |= fmask("CH_STATUS", "NEED_IDR");
      *mreg("CH_STATUS", ch) &= ~fmask("CH_STATUS", "BUSY");
      *mreg("CH_INT_STATUS", ch) |= fmask("CH_INT_STATUS", "ABORT_DONE");
    }
  }
  if (m.srst_wait > 0 && --m.srst_wait == 0) {
    *mreg("CTRL", 0) &= ~(fmask("CTRL", "SOFT_RST") | fmask("CTRL", "EN"));
    for (ch = 0; ch < m.num_ch; ch++) *mreg("CH_CTRL", ch) &= ~fmask("CH_CTRL", "EN");
  }
}

static uint32_t model_read(void *ctx, uint32_t ofs) {
  const reg_t *r;
  uint32_t v;
  (void)ctx;
  model_step();
  if (ofs >= 0x1000 || (ofs & 3u) || (r = m.reg[ofs / 4]) == NULL) {
    m.slverr++;
    return 0;
  }
  if (strcmp(r->name, "IRQ_SUMMARY") == 0) {
    uint32_t ch;
    v = 0;
    for (ch = 0; ch < m.num_ch; ch++) {
      uint32_t st = *mreg("CH_INT_STATUS", ch);
      if (st & *mreg("CH_INT_ENABLE", ch)) v |= 1u << (ch + 0);
      if (st) v |= 1u << (ch + 16);
    }
    return v;
  }
  v = m.val[ofs / 4];
  if (strcmp(r->name, "CH_STATUS") == 0 && (m.busy_ch >> m.chan[ofs / 4]) & 1u) {
    v |= fmask("CH_STATUS", "BUSY");
  }
  return v & ~reg_amask(r, "WO");
}

static int field_in_range(const reg_t *r, uint32_t v) {
  int i;
  for (i = 0; i < r->nfields; i++) {
    const field_t *f = &r->f[i];
    uint32_t w = (uint32_t)(f->msb - f->lsb + 1);
    long x = (long)((v & field_mask(f)) >> f->lsb);
    if (!f->has_range) continue;
    if (f->lo < 0 && (x >> (w - 1)) & 1) x -= 1L << w; /* two's complement field */
    if (x < f->lo || x > f->hi) return 0;
  }
  return 1;
}

static int setup_valid(uint32_t ch) {
  return *mreg("CH_DESC_SIZE", ch) >= 2 && *mreg("CH_STG_SLOT_CNT", ch) >= 4 &&
         *mreg("CH_STG_SLOT_CNT", ch) <= 16 &&
         *mreg("CH_STG_SLOT_SIZE", ch) != 0 && *mreg("CH_BS_SIZE", ch) != 0;
}

static int model_write(void *ctx, uint32_t ofs, uint32_t v) {
  const reg_t *r;
  uint32_t *p;
  uint32_t ch;
  uint32_t rw;
  (void)ctx;
  model_step();
  m.writes++;
  if (ofs >= 0x1000 || (ofs & 3u) || (r = m.reg[ofs / 4]) == NULL) goto err;
  p = &m.val[ofs / 4];
  ch = (uint32_t)m.chan[ofs / 4];
  rw = reg_amask(r, "RW");
  if ((rw | reg_amask(r, "W1C") | reg_amask(r, "W1S") | reg_amask(r, "WO")) == 0) goto err;
  if (strcmp(r->rule, "lock") == 0 &&
      ((*mreg("CH_CTRL", ch) & fmask("CH_CTRL", "EN")) || ((m.busy_ch >> ch) & 1u))) {
    goto err;
  }
  if (!field_in_range(r, v)) goto err;
  if (strcmp(r->name, "CH_RC_QP_LIMIT") == 0 &&
      (v & fmask("CH_RC_QP_LIMIT", "QP_MIN")) > (v & fmask("CH_RC_QP_LIMIT", "QP_MAX")) >> 8) {
    goto err;
  }
  if (strcmp(r->name, "CH_DESC_HEAD") == 0 && v >= *mreg("CH_DESC_SIZE", ch)) goto err;
  if (strcmp(r->name, "CH_BS_RD_PTR") == 0 && v >= *mreg("CH_BS_SIZE", ch)) goto err;
  if (strcmp(r->name, "CH_CTRL") == 0 && (v & 1u) && !(*p & 1u) && !setup_valid(ch)) goto err;
  *p = (*p & ~rw) | (v & rw);
  *p &= ~(v & reg_amask(r, "W1C"));
  *p |= v & reg_amask(r, "W1S");
  if (strcmp(r->name, "CH_INT_SET") == 0) *mreg("CH_INT_STATUS", ch) |= v & reg_amask(r, "WO");
  if (strcmp(r->name, "CH_DESC_SIZE") == 0) {
    *mreg("CH_DESC_HEAD", ch) = 0;
    *mreg("CH_DESC_TAIL", ch) = 0;
  }
  if (strcmp(r->name, "CH_BS_SIZE") == 0) {
    *mreg("CH_BS_WR_PTR", ch) = 0;
    *mreg("CH_BS_RD_PTR", ch) = 0;
  }
  if (strcmp(r->name, "CH_ABORT") == 0 && (v & 1u)) m.abort_wait[ch] = ABORT_POLLS;
  if (strcmp(r->name, "CTRL") == 0 && (v & fmask("CTRL", "SOFT_RST"))) m.srst_wait = SRST_POLLS;
  return 0;
err:
  m.slverr++;
  return 1;
}

static const fv_venc_ops model_ops = {model_read, model_write, NULL};

/* ------------------------------------------------------------------------------------------
 * Driver tests
 * ---------------------------------------------------------------------------------------- */
#define DESC_BYTES 128u
#define DESC_ENTRIES 4u
#define BS_BYTES 256u

static uint8_t desc_ring[DESC_ENTRIES * DESC_BYTES];
static uint8_t bs_ring[BS_BYTES];

static fv_venc_ch_cfg base_cfg(void) {
  fv_venc_ch_cfg c;
  memset(&c, 0, sizeof c);
  c.desc_base = 0x1234567880ull;
  c.desc_entries = DESC_ENTRIES;
  c.desc_bytes = DESC_BYTES;
  c.desc_cpu = desc_ring;
  c.stg_base = 0x0100200000ull;
  c.stg_slot_bytes = 0x19100;
  c.stg_slots = 8;
  c.save_base = 0x0100300000ull;
  c.bs_base = 0xAB00400000ull;
  c.bs_bytes = BS_BYTES;
  c.bs_cpu = bs_ring;
  c.ch_class = FV_CLASS_RT;
  c.late_skip = 1;
  c.wrr_quantum = 3;
  c.axqos = 9;
  c.reg_rate = 0x0280;
  c.reg_depth = 8192;
  c.level_idc = 40;
  c.chroma_qp_ofs = -3;
  c.slice_h = FV_SLICE_FRAME;
  c.rc_mode = FV_RC_CBR;
  c.qp_i = 30;
  c.qp_p = 32;
  c.qp_b = 34;
  c.qp_min = 10;
  c.qp_max = 45;
  c.dqp_row = 3;
  c.tgt_mb_i = 0x12345;
  c.tgt_mb_p = 0x6789A;
  c.tgt_mb_b = 0xBCDEF;
  c.gain = 0xFEDCBA;
  c.int_enable = FV_CH_INT_ENABLE_SLICE_DONE_MASK | FV_CH_INT_ENABLE_FRAME_DONE_MASK;
  return c;
}

static void test_model_reset_and_errors(void) {
  int e;
  /* Reset values read back through the model equal the generated ones. */
  CHECK(model_read(NULL, FV_CFG0_OFS) == FV_CFG0_RESET_MULTICAM, "CFG0 reset");
  CHECK(model_read(NULL, FV_CH_OFS(7, FV_CH_STATUS_OFS)) == FV_CH_STATUS_RESET, "STATUS reset");
  CHECK(model_read(NULL, FV_CH_OFS(2, FV_CH_RC_QP_OFS)) == FV_CH_RC_QP_RESET, "RC_QP reset");
  CHECK(model_read(NULL, FV_CH_OFS(2, FV_CH_RC_QP_LIMIT_OFS)) == FV_CH_RC_QP_LIMIT_RESET,
        "RC_QP_LIMIT reset");
  /* PSLVERR cases. */
  e = m.slverr;
  CHECK(model_write(NULL, FV_ID_OFS, 0) != 0, "write to ID accepted");
  CHECK(model_write(NULL, FV_CH_OFS(1, FV_CH_DESC_TAIL_OFS), 1) != 0, "write to TAIL accepted");
  CHECK(model_write(NULL, 0x034, 0) != 0, "write to a gap accepted");
  CHECK(model_write(NULL, FV_CH_OFS(8, 0), 0) != 0, "write beyond the last channel accepted");
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_RC_MODE_OFS), 3) != 0, "reserved RC mode accepted");
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_STREAM_OFS), 13u << 8) != 0, "QP offset 13 taken");
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_CTRL_OFS), 1) != 0, "enable without setup taken");
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_RC_QP_LIMIT_OFS), 13u << 16) != 0,
        "row QP step 13 accepted");
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_RC_QP_LIMIT_OFS), 20u | (19u << 8)) != 0,
        "QP_MIN above QP_MAX accepted");
  CHECK(m.slverr - e == 9, "expected 9 PSLVERR, got %d", m.slverr - e);
  CHECK(model_write(NULL, FV_CH_OFS(0, FV_CH_STREAM_OFS), 0x1F00u | 40u) == 0,
        "QP offset -1 refused");
}

static void test_init(fv_venc_dev *d) {
  uint32_t *id = &m.val[FV_ID_OFS / 4];
  uint32_t *ver = &m.val[FV_VERSION_OFS / 4];
  uint32_t keep = *id;
  *id ^= 1u;
  CHECK(fv_venc_init(d, &model_ops, NULL) == FV_ERR_ID, "bad ID accepted");
  *id = keep;
  keep = *ver;
  *ver += 1u << FV_VERSION_MAJOR_SHIFT;
  CHECK(fv_venc_init(d, &model_ops, NULL) == FV_ERR_VERSION, "bad major version accepted");
  *ver = keep;
  CHECK(fv_venc_init(d, &model_ops, NULL) == FV_OK, "init failed");
  CHECK(d->num_ch == 8, "num_ch %u", d->num_ch);
  CHECK(d->max_width == 4096, "max_width %u", d->max_width);
  CHECK(d->max_height == 2304, "max_height %u", d->max_height);
  CHECK(d->axi_data_w == 128, "axi_data_w %u", d->axi_data_w);
  CHECK(fv_venc_soft_reset(d, 1) == FV_ERR_TIMEOUT, "soft reset done too early");
  CHECK(fv_venc_soft_reset(d, 10) == FV_OK, "soft reset did not finish");
  CHECK(fv_venc_start(d, 99, 1) == FV_OK, "start failed");
  CHECK(*mreg("TIMER_PRESCALE", 0) == 99, "prescaler %u", *mreg("TIMER_PRESCALE", 0));
  /* EN and IRQ_EN set; FME_EN keeps its reset value 1. */
  CHECK(*mreg("CTRL", 0) == (FV_CTRL_EN_MASK | FV_CTRL_IRQ_EN_MASK | FV_CTRL_FME_EN_MASK),
        "CTRL 0x%X", *mreg("CTRL", 0));
}

static void test_setup(fv_venc_dev *d) {
  fv_venc_ch_cfg c = base_cfg();
  int w;
  /* Rejected configurations write nothing. */
  w = m.writes;
  c.bs_base += 0x80;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "misaligned ring accepted");
  c = base_cfg();
  c.desc_base += 0x40;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "descriptor ring not 128-byte aligned");
  c = base_cfg();
  c.stg_slots = 17;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "more than 16 staging slots accepted");
  c = base_cfg();
  c.ch_class = FV_CLASS_BE;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "best-effort whole-frame slices accepted");
  c = base_cfg();
  c.qp_min = 50;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "QP_MIN > QP_MAX accepted");
  c = base_cfg();
  c.reg_rate = FV_REG_RATE_MIN - 1;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_ARG, "regulator rate below REG_RATE_MIN accepted");
  c = base_cfg();
  CHECK(fv_venc_ch_setup(d, 8, &c) == FV_ERR_ARG, "channel 8 accepted");
  CHECK(m.writes == w, "rejected setup wrote registers");
  /* A busy channel refuses setup. */
  c = base_cfg();
  m.busy_ch = 1u << 3;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_BUSY, "busy channel set up");
  m.busy_ch = 0;
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_OK, "setup failed");
  CHECK(*mreg("CH_DESC_BASE_LO", 3) == 0x34567880u, "desc base lo 0x%X",
        *mreg("CH_DESC_BASE_LO", 3));
  CHECK(*mreg("CH_DESC_BASE_HI", 3) == 0x12u, "desc base hi");
  CHECK(*mreg("CH_BS_BASE_HI", 3) == 0xABu, "bs base hi");
  CHECK(*mreg("CH_DESC_SIZE", 3) == DESC_ENTRIES, "desc size");
  CHECK(*mreg("CH_STG_SLOT_SIZE", 3) == 0x19100u, "slot size");
  CHECK(*mreg("CH_STG_SLOT_CNT", 3) == 8u, "slot count");
  CHECK(*mreg("CH_BS_SIZE", 3) == BS_BYTES, "bs size");
  CHECK(*mreg("CH_CLASS", 3) == FV_CLASS_RT, "class");
  CHECK(*mreg("CH_WRR_WEIGHT", 3) == 3u, "weight");
  CHECK(*mreg("CH_QOS", 3) == 9u, "qos");
  CHECK(*mreg("CH_DL_POLICY", 3) == 1u, "deadline policy");
  CHECK(*mreg("CH_REG_RATE", 3) == 0x280u && *mreg("CH_REG_DEPTH", 3) == 8192u, "regulator");
  CHECK(*mreg("CH_STREAM", 3) == (40u | (0x1Du << 8) | (2u << 16)), "stream 0x%X",
        *mreg("CH_STREAM", 3));
  CHECK(*mreg("CH_RC_MODE", 3) == FV_RC_CBR, "rc mode");
  CHECK(*mreg("CH_RC_QP", 3) == (30u | (32u << 8) | (34u << 16)), "rc qp 0x%X",
        *mreg("CH_RC_QP", 3));
  CHECK(*mreg("CH_RC_QP_LIMIT", 3) == (10u | (45u << 8) | (3u << 16)), "rc qp limit 0x%X",
        *mreg("CH_RC_QP_LIMIT", 3));
  CHECK(*mreg("CH_RC_TGT_MB_I", 3) == 0x12345u && *mreg("CH_RC_TGT_MB_P", 3) == 0x6789Au &&
            *mreg("CH_RC_TGT_MB_B", 3) == 0xBCDEFu && *mreg("CH_RC_GAIN", 3) == 0xFEDCBAu,
        "rc targets and gain");
  CHECK(*mreg("CH_INT_ENABLE", 3) == 3u, "int enable");
  CHECK(*mreg("CH_CTRL", 3) == 1u, "channel not enabled");
  /* Enabled: setup refused, and a locked register refuses a direct write. */
  CHECK(fv_venc_ch_setup(d, 3, &c) == FV_ERR_BUSY, "enabled channel set up again");
  CHECK(model_write(NULL, FV_CH_OFS(3, FV_CH_BS_SIZE_OFS), 512) != 0, "locked write accepted");
  CHECK(*mreg("CH_BS_SIZE", 3) == BS_BYTES, "locked register changed");
}

static void test_descriptors(fv_venc_dev *d) {
  uint8_t desc[DESC_BYTES];
  uint32_t i;
  for (i = 0; i < 3; i++) {
    memset(desc, (int)(0xA0 + i), sizeof desc);
    CHECK(fv_venc_desc_push(d, 3, desc) == FV_OK, "push %u failed", i);
  }
  CHECK(*mreg("CH_DESC_HEAD", 3) == 3u, "head %u", *mreg("CH_DESC_HEAD", 3));
  CHECK(fv_venc_desc_free(d, 3) == 0, "ring of 4 with 3 pending not full");
  CHECK(fv_venc_desc_push(d, 3, desc) == FV_ERR_FULL, "push into a full ring");
  CHECK(desc_ring[1 * DESC_BYTES + 5] == 0xA1 && desc_ring[2 * DESC_BYTES] == 0xA2,
        "descriptor contents");
  /* Hardware completes two frames; the next two pushes wrap to slot 0. */
  *mreg("CH_DESC_TAIL", 3) = 2;
  CHECK(fv_venc_desc_free(d, 3) == 2, "free %u", fv_venc_desc_free(d, 3));
  memset(desc, 0xB3, sizeof desc);
  CHECK(fv_venc_desc_push(d, 3, desc) == FV_OK, "push into slot 3");
  memset(desc, 0xB0, sizeof desc);
  CHECK(fv_venc_desc_push(d, 3, desc) == FV_OK, "push into slot 0");
  CHECK(*mreg("CH_DESC_HEAD", 3) == 1u, "head after wrap %u", *mreg("CH_DESC_HEAD", 3));
  CHECK(desc_ring[3 * DESC_BYTES + DESC_BYTES - 1] == 0xB3 && desc_ring[0] == 0xB0,
        "wrapped contents");
  CHECK(fv_venc_doorbell(d, 3, DESC_ENTRIES) == FV_ERR_ARG, "head beyond the ring accepted");
}

static void test_isr(fv_venc_dev *d) {
  uint32_t causes[FV_VENC_MAX_CH];
  uint32_t served;
  CHECK(model_write(NULL, FV_CH_OFS(3, FV_CH_INT_SET_OFS),
                    FV_CH_INT_SET_SLICE_DONE_MASK | FV_CH_INT_SET_RING_STALL_MASK) == 0,
        "INT_SET refused");
  CHECK(model_write(NULL, FV_CH_OFS(5, FV_CH_INT_SET_OFS), FV_CH_INT_SET_FRAME_ERR_MASK) == 0,
        "INT_SET refused");
  CHECK(model_read(NULL, FV_CH_OFS(3, FV_CH_INT_SET_OFS)) == 0, "INT_SET reads nonzero");
  CHECK(model_read(NULL, FV_IRQ_SUMMARY_OFS) == ((1u << 3) | (0x28u << 16)), "summary 0x%X",
        model_read(NULL, FV_IRQ_SUMMARY_OFS));
  served = fv_venc_isr(d, causes);
  CHECK(served == (1u << 3), "served 0x%X", served);
  CHECK(causes[3] == FV_CH_INT_STATUS_SLICE_DONE_MASK, "causes 0x%X", causes[3]);
  CHECK(causes[5] == 0, "disabled cause reported");
  CHECK(*mreg("CH_INT_STATUS", 3) == FV_CH_INT_STATUS_RING_STALL_MASK,
        "disabled cause cleared or enabled cause kept: 0x%X", *mreg("CH_INT_STATUS", 3));
  CHECK(*mreg("CH_INT_STATUS", 5) == FV_CH_INT_STATUS_FRAME_ERR_MASK, "other channel cleared");
  CHECK(fv_venc_isr(d, causes) == 0, "second service found causes");
}

static void test_abort(fv_venc_dev *d) {
  *mreg("CH_STATUS", 3) &= ~fmask("CH_STATUS", "NEED_IDR");
  CHECK(fv_venc_abort(d, 3, 1) == FV_ERR_TIMEOUT, "abort finished too early");
  CHECK(fv_venc_abort(d, 3, 10) == FV_OK, "abort failed");
  CHECK((*mreg("CH_CTRL", 3) & 1u) == 0, "channel still enabled");
  CHECK(*mreg("CH_STATUS", 3) & fmask("CH_STATUS", "NEED_IDR"), "NEED_IDR not set");
  CHECK((*mreg("CH_INT_STATUS", 3) & FV_CH_INT_STATUS_ABORT_DONE_MASK) == 0,
        "ABORT_DONE not cleared");
  *mreg("CH_DESC_TAIL", 3) = 3;
  CHECK(fv_venc_ch_restart(d, 3, 1) == FV_OK, "restart failed");
  CHECK(*mreg("CH_DESC_HEAD", 3) == 3u, "pending descriptors not dropped");
  CHECK(*mreg("CH_CTRL", 3) == 1u, "channel not re-enabled");
  CHECK(fv_venc_desc_free(d, 3) == DESC_ENTRIES - 1u, "ring not empty after restart");
}

static void hw_write_bytes(const uint8_t *src, uint32_t n) {
  uint32_t wp = *mreg("CH_BS_WR_PTR", 3);
  uint32_t i;
  for (i = 0; i < n; i++) {
    bs_ring[wp] = src[i];
    wp = (wp + 1u) % BS_BYTES;
  }
  *mreg("CH_BS_WR_PTR", 3) = wp;
}

static void test_bitstream(fv_venc_dev *d) {
  uint8_t first[250];
  /* Start code, slice NAL header, then 00 00 03 01 with the wrap after the first 00. */
  uint8_t nal[20] = {0x00, 0x00, 0x00, 0x01, 0x41, 0x00, 0x00, 0x03, 0x01, 0x9A,
                     0x00, 0x00, 0x03, 0x02, 0x33, 0x44, 0x55, 0x66, 0x77, 0x80};
  uint8_t out[64];
  uint32_t n;
  uint32_t i;
  for (i = 0; i < sizeof first; i++) first[i] = (uint8_t)(i * 7u + 1u);
  CHECK(fv_venc_bs_avail(d, 3) == 0, "ring not empty");
  hw_write_bytes(first, sizeof first);
  CHECK(fv_venc_bs_avail(d, 3) == 250u, "avail %u", fv_venc_bs_avail(d, 3));
  CHECK(fv_venc_bs_consume(d, 3, 251) == FV_ERR_ARG, "consumed more than published");
  CHECK(fv_venc_bs_consume(d, 3, 250) == FV_OK, "consume failed");
  CHECK(*mreg("CH_BS_RD_PTR", 3) == 250u, "rd ptr %u", *mreg("CH_BS_RD_PTR", 3));
  /* The NAL unit wraps after six bytes, inside an emulation-prevention sequence. */
  memset(bs_ring, 0x5A, sizeof bs_ring);
  hw_write_bytes(nal, sizeof nal);
  CHECK(*mreg("CH_BS_WR_PTR", 3) == 14u, "wr ptr %u", *mreg("CH_BS_WR_PTR", 3));
  CHECK(fv_venc_bs_avail(d, 3) == 20u, "avail across the wrap %u", fv_venc_bs_avail(d, 3));
  n = fv_venc_bs_read(d, 3, out, 8);
  CHECK(n == 8 && memcmp(out, nal, 8) == 0, "first part across the wrap");
  n = fv_venc_bs_read(d, 3, out, sizeof out);
  CHECK(n == 12 && memcmp(out, nal + 8, 12) == 0, "second part after the wrap");
  CHECK(*mreg("CH_BS_RD_PTR", 3) == 14u, "rd ptr after the wrap %u", *mreg("CH_BS_RD_PTR", 3));
  CHECK(fv_venc_bs_avail(d, 3) == 0, "ring not empty after reading");
}

int main(int argc, char **argv) {
  fv_venc_dev dev;
  setvbuf(stdout, NULL, _IONBF, 0);
  if (argc != 4) {
    printf("usage: %s REGS.csv CFG_MULTICAM.vh CFG_SENSOR.vh\nTEST FAILED fv_venc_drv_test\n",
           argv[0]);
    return 1;
  }
  load_csv(argv[1]);
  load_cfg(0, argv[2]);
  load_cfg(1, argv[3]);
  CHECK(nregs > 0 && ncfg[0] > 0 && ncfg[1] > 0, "empty description or configuration");
  check_header();
  model_reset(8);
  test_model_reset_and_errors();
  test_init(&dev);
  test_setup(&dev);
  test_descriptors(&dev);
  test_isr(&dev);
  test_abort(&dev);
  test_bitstream(&dev);
  printf("%d checks, %d failed\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED fv_venc_drv_test\n");
    return 1;
  }
  printf("TEST PASSED fv_venc_drv_test\n");
  return 0;
}
