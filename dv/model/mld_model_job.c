/* Malindang-NPU job-level model */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "mld_model.h"

#define ERR_NONE 0x00
#define ERR_CRC 0x01
#define ERR_OPCODE 0x02
#define ERR_FORMAT 0x03
#define ERR_FLAGS 0x04
#define ERR_ZERO 0x05
#define ERR_LIMIT 0x06
#define ERR_ALIGN 0x07
#define ERR_WINDOW 0x08
#define ERR_RESERVED 0x09
#define ERR_FATAL 0x40

#define DUMP_RECORD_BYTES 4096ull
#define DUMP_CSUM_COL 0
#define DUMP_MAG_COL 256
#define DUMP_CSUM_ROW 512
#define DUMP_MAG_ROW 576

static int popcount64(unsigned long long x) {
  int n = 0;
  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

/* CRC-32, reflected 0xEDB88320, as zlib */
unsigned int mld_model_crc32(const unsigned char *data, unsigned long long len) {
  uint32_t crc = 0xFFFFFFFFu;
  unsigned long long i;
  int bit;

  for (i = 0; i < len; i++) {
    crc ^= data[i];
    for (bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

/* Descriptor fields */
typedef struct {
  uint32_t word[32];
  int opcode, fmt_a, fmt_b, ofmt, irq, barrier, chk_off, dump, relu, clip;
  unsigned m, n, k;
  unsigned long long a_addr, b_addr, c_addr, p_addr, s_addr, d_addr, win_base, win_limit;
  int zero_point, clip_lo, clip_hi;
  uint32_t cookie;
} desc_t;

static unsigned long long addr_pair(const uint32_t *w, int index) {
  return (unsigned long long)w[index] | ((unsigned long long)(w[index + 1] & 0xFF) << 32);
}

static void parse(const unsigned char *bytes, desc_t *d) {
  int i;
  for (i = 0; i < 32; i++)
    d->word[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 | (uint32_t)bytes[4 * i + 2] << 16 |
                 (uint32_t)bytes[4 * i + 3] << 24;
  d->opcode = d->word[0] & 0xFF;
  d->fmt_a = (d->word[0] >> 8) & 3;
  d->fmt_b = (d->word[0] >> 10) & 3;
  d->ofmt = (d->word[0] >> 12) & 7;
  d->irq = (d->word[0] >> 16) & 1;
  d->barrier = (d->word[0] >> 17) & 1;
  d->chk_off = (d->word[0] >> 18) & 1;
  d->dump = (d->word[0] >> 19) & 1;
  d->relu = (d->word[0] >> 20) & 1;
  d->clip = (d->word[0] >> 21) & 1;
  d->m = d->word[1] & 0xFFFF;
  d->n = d->word[1] >> 16;
  d->k = d->word[2] & 0xFFFF;
  d->a_addr = addr_pair(d->word, 4);
  d->b_addr = addr_pair(d->word, 6);
  d->c_addr = addr_pair(d->word, 8);
  d->p_addr = addr_pair(d->word, 10);
  d->s_addr = addr_pair(d->word, 12);
  d->d_addr = addr_pair(d->word, 14);
  d->win_base = addr_pair(d->word, 16);
  d->win_limit = addr_pair(d->word, 18);
  d->zero_point = (int8_t)(d->word[20] & 0xFF);
  d->clip_lo = (int8_t)((d->word[20] >> 8) & 0xFF);
  d->clip_hi = (int8_t)((d->word[20] >> 16) & 0xFF);
  d->cookie = d->word[21];
}

static int elem_bytes(int fmt) { return fmt == MLD_MODEL_FMT_BF16 ? 2 : 1; }

static int out_bytes(int ofmt) {
  if (ofmt == MLD_MODEL_OFMT_BF16) return 2;
  if (ofmt == MLD_MODEL_OFMT_INT32 || ofmt == MLD_MODEL_OFMT_FP32) return 4;
  return 1;
}

static int raw_output(int ofmt) { return ofmt == MLD_MODEL_OFMT_INT32 || ofmt == MLD_MODEL_OFMT_FP32; }

static unsigned blocks(unsigned x) { return (x + 31) / 32; }

static int inside(const desc_t *d, unsigned long long base, unsigned long long size) {
  return base >= d->win_base && base + size <= d->win_limit && base + size >= base;
}

/* Number of tiles the planner makes for a given tile height and stripe width */
static unsigned long long tile_count(const desc_t *d, unsigned m_tile, unsigned width) {
  return (unsigned long long)((d->m + m_tile - 1) / m_tile) * ((d->n + width - 1) / width);
}

/* Planner limits of a build: K bytes per row of A or B, and N */
static void build_limits(int spm_kib, unsigned *k_bytes, unsigned *n_max) {
  if (spm_kib >= 512) {
    *k_bytes = 2592;
    *n_max = 4096;
  } else {
    *k_bytes = 256;
    *n_max = 512;
  }
}

/* Tile height from the scratchpad region plan, 0 when no height fits */
static unsigned plan_tile_height(const desc_t *d, int spm_kib) {
  static const unsigned heights[6] = {256, 128, 64, 32, 16, 8};
  unsigned long long half = (unsigned long long)spm_kib * 512;
  unsigned long long params = raw_output(d->ofmt) ? 0 : (unsigned long long)blocks(d->n) * 384;
  unsigned long long b_buffer = (unsigned long long)blocks(d->k) * 32 * 32 * elem_bytes(d->fmt_b);
  int i;

  for (i = 0; i < 6; i++) {
    unsigned long long a_buffer = (unsigned long long)heights[i] * blocks(d->k) * 32 * elem_bytes(d->fmt_a);
    unsigned long long staging = 2ull * heights[i] * 32 * out_bytes(d->ofmt) + (d->dump ? DUMP_RECORD_BYTES : 0);
    if (params + 3 * b_buffer + 2 * a_buffer + 4 * staging <= half) return heights[i];
    if (params + 2 * b_buffer + 2 * a_buffer + 2 * staging <= half) return heights[i];
  }
  return 0;
}

static int validate_parsed(const desc_t *d, int spm_kib, int dcols, unsigned m_tile) {
  int code = 0x100, fp_a = d->fmt_a != MLD_MODEL_FMT_INT8, fp_b = d->fmt_b != MLD_MODEL_FMT_INT8, i;
  int esize = elem_bytes(d->fmt_a) > elem_bytes(d->fmt_b) ? elem_bytes(d->fmt_a) : elem_bytes(d->fmt_b);
  unsigned k_bytes, n_max;
  unsigned long long a_size, b_size, c_size, p_size;

#define FAIL(x) \
  do {          \
    if ((x) < code) code = (x); \
  } while (0)

  /* Reserved bits and words */
  if (d->word[0] & 0xFFC08000u) FAIL(ERR_RESERVED);
  if (d->word[2] & 0xFFFF0000u) FAIL(ERR_RESERVED);
  for (i = 5; i <= 19; i += 2)
    if (d->word[i] & 0xFFFFFF00u) FAIL(ERR_RESERVED);
  if (d->word[20] & 0xFF000000u) FAIL(ERR_RESERVED);
  for (i = 22; i <= 30; i++)
    if (d->word[i]) FAIL(ERR_RESERVED);

  if (d->opcode != 0x01) FAIL(ERR_OPCODE);

  /* Formats */
  if (d->ofmt > MLD_MODEL_OFMT_FP32 || fp_a != fp_b) FAIL(ERR_FORMAT);
  if (!fp_a && d->ofmt != MLD_MODEL_OFMT_INT8 && d->ofmt != MLD_MODEL_OFMT_INT32) FAIL(ERR_FORMAT);
  if (fp_a && (d->ofmt == MLD_MODEL_OFMT_INT8 || d->ofmt == MLD_MODEL_OFMT_INT32)) FAIL(ERR_FORMAT);

  /* Flags */
  if (d->clip && d->ofmt != MLD_MODEL_OFMT_INT8) FAIL(ERR_FLAGS);
  if (d->relu && raw_output(d->ofmt)) FAIL(ERR_FLAGS);
  if (d->dump && d->chk_off) FAIL(ERR_FLAGS);

  /* Sizes */
  if (d->m == 0 || d->n == 0 || d->k == 0) FAIL(ERR_ZERO);
  build_limits(spm_kib, &k_bytes, &n_max);
  if ((unsigned long long)blocks(d->k) * 32 * esize > k_bytes || d->n > n_max) FAIL(ERR_LIMIT);

  /* A dump record per tile must also fit at some tile height */
  if (d->dump && !plan_tile_height(d, spm_kib)) FAIL(ERR_LIMIT);

  /* Alignment */
  if ((d->a_addr | d->b_addr | d->c_addr | d->s_addr) & 31) FAIL(ERR_ALIGN);
  if (!raw_output(d->ofmt) && (d->p_addr & 31)) FAIL(ERR_ALIGN);
  if (d->dump && (d->d_addr & 31)) FAIL(ERR_ALIGN);

  /* Window, with the dump sized for narrowed stripes */
  a_size = (unsigned long long)blocks(d->k) * d->m * 32 * elem_bytes(d->fmt_a);
  b_size = (unsigned long long)blocks(d->n) * d->k * 32 * elem_bytes(d->fmt_b);
  c_size = (unsigned long long)blocks(d->n) * d->m * 32 * out_bytes(d->ofmt);
  p_size = (unsigned long long)blocks(d->n) * 384;
  if (d->m && d->n && d->k) {
    if (!inside(d, d->a_addr, a_size) || !inside(d, d->b_addr, b_size) || !inside(d, d->c_addr, c_size) ||
        !inside(d, d->s_addr, 32))
      FAIL(ERR_WINDOW);
    if (!raw_output(d->ofmt) && !inside(d, d->p_addr, p_size)) FAIL(ERR_WINDOW);
    if (d->dump && m_tile && !inside(d, d->d_addr, tile_count(d, m_tile, (unsigned)dcols - 1) * DUMP_RECORD_BYTES))
      FAIL(ERR_WINDOW);
  }
#undef FAIL
  return code == 0x100 ? ERR_NONE : code;
}

/* Tile height of a job: the planner's choice, or 8 when the job cannot be planned */
static unsigned default_m_tile(const desc_t *d, int spm_kib) {
  unsigned height = plan_tile_height(d, spm_kib);
  return height ? height : 8;
}

int mld_model_validate(const unsigned char *desc, int spm_kib, int dcols) {
  desc_t d;
  parse(desc, &d);
  if (mld_model_crc32(desc, 124) != d.word[31]) return ERR_CRC;
  return validate_parsed(&d, spm_kib, dcols, default_m_tile(&d, spm_kib));
}

/* Recovery decisions (mld_rcv) */
int mld_model_recover(int pcols, unsigned int *state, int attempt, const unsigned int *verdict,
                      unsigned int *next) {
  unsigned long long fmap = state[0] | ((unsigned long long)state[1] << 32);
  unsigned long long wit = state[3] | ((unsigned long long)state[4] << 32);
  unsigned long long role_fail =
      verdict[MLD_VRD_ROLE_FAIL_LO] | ((unsigned long long)verdict[MLD_VRD_ROLE_FAIL_HI] << 32);
  unsigned long long obs_fail = verdict[MLD_VRD_OBS_FAIL_LO] | ((unsigned long long)verdict[MLD_VRD_OBS_FAIL_HI] << 32);
  unsigned long long obs_eval = verdict[MLD_VRD_OBS_EVAL_LO] | ((unsigned long long)verdict[MLD_VRD_OBS_EVAL_HI] << 32);
  unsigned long long commit = 0, next_wit = 0;
  unsigned long long third = state[5] | ((unsigned long long)state[6] << 32);
  int cls = (int)verdict[MLD_VRD_CLASS], transient = 0, action, p;

  state[5] = 0;
  state[6] = 0;

  /* Commit witnesses that failed again or could not be checked */
  for (p = 0; p < pcols; p++) {
    if (!((wit >> p) & 1)) continue;
    if (((obs_fail >> p) & 1) || !((obs_eval >> p) & 1))
      commit |= 1ull << p;
    else
      transient++;
  }

  if (cls == MLD_MODEL_VC_PASS || cls == MLD_MODEL_VC_DATAEXC) {
    action = MLD_MODEL_ACT_RELEASE;
    if (third) transient++;
    if (verdict[MLD_VRD_MIR_FAIL]) {
      state[2]++;
      if (state[2] >= 2) {
        int role[MLD_MODEL_MAX_PCOLS], logical[MLD_MODEL_MAX_PCOLS], sel[MLD_MODEL_MAX_PCOLS];
        if (mld_model_map(pcols - 3, fmap | commit, 0, role, logical, sel) >= 0)
          for (p = 0; p < pcols; p++)
            if (role[p] == MLD_MODEL_ROLE_MIR) commit |= 1ull << p;
        state[2] = 0;
      }
    } else {
      state[2] = 0;
    }
  } else if (attempt >= 2 || (cls == MLD_MODEL_VC_LOCATED && (role_fail & third))) {
    action = MLD_MODEL_ACT_FATAL;
  } else if (cls == MLD_MODEL_VC_LOCATED) {
    action = MLD_MODEL_ACT_RETRY;
    next_wit = role_fail;
  } else {
    action = attempt == 0 ? MLD_MODEL_ACT_RETRY : MLD_MODEL_ACT_FATAL;
  }

  fmap |= commit;
  if (popcount64(fmap) > 2) {
    action = MLD_MODEL_ACT_FATAL;
    fmap &= ~commit;
  } else if (action == MLD_MODEL_ACT_RETRY && popcount64(fmap | next_wit) > 2) {
    /* A third excluded column has no map, so the witness reruns on the current map */
    state[5] = (unsigned)(next_wit & ~fmap);
    state[6] = (unsigned)((next_wit & ~fmap) >> 32);
    next_wit = 0;
  }

  state[0] = (unsigned)fmap;
  state[1] = (unsigned)(fmap >> 32);
  state[3] = (unsigned)next_wit;
  state[4] = (unsigned)(next_wit >> 32);
  if (next) {
    next[0] = (unsigned)next_wit;
    next[1] = (unsigned)(next_wit >> 32);
    next[2] = (unsigned)commit;
    next[3] = (unsigned)(commit >> 32);
    next[4] = (unsigned)transient;
  }
  return action;
}

/* Memory image access */
typedef struct {
  unsigned char *mem;
  unsigned long long base, size;
  int bad;
} image_t;

static unsigned char *at(image_t *img, unsigned long long addr, unsigned bytes) {
  static unsigned char sink[8];
  if (addr < img->base || addr + bytes > img->base + img->size) {
    img->bad = 1;
    memset(sink, 0, sizeof sink);
    return sink;
  }
  return img->mem + (addr - img->base);
}

static uint32_t load(image_t *img, unsigned long long addr, unsigned bytes) {
  unsigned char *p = at(img, addr, bytes);
  uint32_t v = 0;
  unsigned i;
  for (i = 0; i < bytes; i++) v |= (uint32_t)p[i] << (8 * i);
  return v;
}

static void store(image_t *img, unsigned long long addr, unsigned bytes, uint32_t v) {
  unsigned char *p = at(img, addr, bytes);
  unsigned i;
  for (i = 0; i < bytes; i++) p[i] = (unsigned char)(v >> (8 * i));
}

static float as_float(uint32_t u) {
  float x;
  memcpy(&x, &u, 4);
  return x;
}

/* Round a 128-bit product right by shift to nearest even */
static int64_t round_shift(__int128 value, int shift) {
  __int128 q, rem, half;
  if (shift == 0) return (int64_t)value;
  q = value >> shift;
  rem = value - (q << shift);
  half = (__int128)1 << (shift - 1);
  if (rem > half || (rem == half && (q & 1))) q++;
  if (q > INT64_MAX) return INT64_MAX;
  if (q < INT64_MIN) return INT64_MIN;
  return (int64_t)q;
}

/* Epilogue for one output element */
static uint32_t epilogue(const desc_t *d, image_t *img, unsigned col, uint32_t acc) {
  unsigned long long group = d->p_addr + (unsigned long long)(col >> 5) * 384 + (col & 31) * 4;
  int64_t q;

  if (raw_output(d->ofmt)) return acc;
  if (d->fmt_a == MLD_MODEL_FMT_INT8) {
    int32_t bias = (int32_t)load(img, group, 4);
    int32_t mult = (int32_t)load(img, group + 128, 4);
    int shift = (int)(load(img, group + 256, 4) & 63);
    q = round_shift((__int128)((int64_t)(int32_t)acc + bias) * mult, shift) + d->zero_point;
    if (d->relu && q < d->zero_point) q = d->zero_point;
    if (d->clip) {
      if (q < d->clip_lo) q = d->clip_lo;
      if (q > d->clip_hi) q = d->clip_hi;
    }
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return (uint32_t)q & 0xFF;
  } else {
    float bias = as_float(load(img, group, 4));
    float scale = as_float(load(img, group + 128, 4));
    float y = mld_model_fma(as_float(acc), scale, bias);
    if (d->relu && y < 0.0f) y = 0.0f;
    return mld_model_encode(d->ofmt, y);
  }
}

/* Status record */
static void finish(image_t *img, const desc_t *d, int code, unsigned ring, unsigned long long err_addr,
                   unsigned *st, int write) {
  int i;
  st[0] = (unsigned)code | (1u << 8) | (ring << 16);
  st[1] = d->cookie;
  st[2] = (unsigned)err_addr;
  st[3] = (unsigned)(err_addr >> 32) & 0xFF;
  if (write)
    for (i = 0; i < 8; i++) store(img, d->s_addr + 4u * (unsigned)i, 4, st[i]);
}

/* Run one tile with its retries; returns the action taken last */
static int run_tile(const int *base_cfg, const unsigned short *a, const unsigned short *b, unsigned int *c,
                    unsigned int *fin, unsigned int *vrd, unsigned int *state, int pcols, unsigned *retries,
                    unsigned *transient, unsigned *repairs, int *width_used) {
  int cfg[MLD_CFG_WORDS], attempt, action = MLD_MODEL_ACT_FATAL;
  unsigned int next[8];

  memcpy(cfg, base_cfg, sizeof cfg);
  for (attempt = 0; attempt < 3; attempt++) {
    unsigned long long before = state[0] | ((unsigned long long)state[1] << 32);
    cfg[MLD_CFG_FMAP_LO] = (int)state[0];
    cfg[MLD_CFG_FMAP_HI] = (int)state[1];
    cfg[MLD_CFG_WIT_LO] = (int)state[3];
    cfg[MLD_CFG_WIT_HI] = (int)state[4];
    cfg[MLD_CFG_ATT] = attempt;
    *width_used = popcount64(before | state[3] | ((unsigned long long)state[4] << 32)) == 2
                      ? base_cfg[MLD_CFG_DCOLS] - 1
                      : base_cfg[MLD_CFG_DCOLS];
    if (mld_model_tile(cfg, a, b, c, fin, NULL, vrd) < 0) return MLD_MODEL_ACT_FATAL;
    action = mld_model_recover(pcols, state, attempt, vrd, next);
    *transient += next[4];
    *repairs += (unsigned)popcount64(next[2] | ((unsigned long long)next[3] << 32));
    if (action != MLD_MODEL_ACT_RETRY) break;
    (*retries)++;
  }
  return action;
}

/* Job entry point */
int mld_model_job(const unsigned char *desc, unsigned long long desc_addr, unsigned char *mem,
                  unsigned long long mem_base, unsigned long long mem_size, const int *opt,
                  unsigned int *st) {
  desc_t d;
  image_t img = {mem, mem_base, mem_size, 0};
  int rows = opt[MLD_JOB_ROWS], dcols = opt[MLD_JOB_DCOLS], pcols = dcols + 3, code, action;
  int ea, eb, eo, width_used;
  unsigned ring = (unsigned)opt[MLD_JOB_RING_INDEX] & 0xFFFF, m_tile, m0, n0, i, k, j;
  unsigned tiles = 0, retries = 0, dataexc = 0, transient = 0, repairs = 0, tile_id = 0;
  unsigned int state[8] = {0}, vrd[MLD_VRD_WORDS];
  int cfg[MLD_CFG_WORDS] = {0};
  unsigned short *a, *b;
  unsigned int *c, *fin;
  unsigned kappa = 0, nterm = 0;

  memset(st, 0, sizeof(unsigned int) * MLD_ST_WORDS);
  parse(desc, &d);
  m_tile = opt[MLD_JOB_MT] > 0 ? (unsigned)opt[MLD_JOB_MT] : default_m_tile(&d, opt[MLD_JOB_SPM_KIB]);
  state[0] = (unsigned)opt[MLD_JOB_FMAP_LO];
  state[1] = (unsigned)opt[MLD_JOB_FMAP_HI];

  /* Validate; a descriptor that fails its CRC is never trusted for an address */
  if (mld_model_crc32(desc, 124) != d.word[31]) {
    finish(&img, &d, ERR_CRC, ring, desc_addr, st, 0);
    return ERR_CRC;
  }
  code = validate_parsed(&d, opt[MLD_JOB_SPM_KIB], dcols, m_tile);
  if (code) {
    int writable = !(d.s_addr & 31) && inside(&d, d.s_addr, 32);
    finish(&img, &d, code, ring, desc_addr, st, writable);
    st[MLD_ST_MT] = m_tile;
    return img.bad ? -1 : code;
  }

  ea = elem_bytes(d.fmt_a);
  eb = elem_bytes(d.fmt_b);
  eo = out_bytes(d.ofmt);
  a = (unsigned short *)malloc(sizeof(unsigned short) * (size_t)m_tile * d.k);
  b = (unsigned short *)malloc(sizeof(unsigned short) * (size_t)d.k * dcols);
  c = (unsigned int *)malloc(sizeof(unsigned int) * (size_t)m_tile * dcols);
  fin = (unsigned int *)malloc(sizeof(unsigned int) * (size_t)(m_tile + MLD_MODEL_MAX_CHECK_ROWS) * pcols);

  cfg[MLD_CFG_ROWS] = rows;
  cfg[MLD_CFG_DCOLS] = dcols;
  cfg[MLD_CFG_FMTA] = d.fmt_a;
  cfg[MLD_CFG_FMTB] = d.fmt_b;
  cfg[MLD_CFG_K] = (int)d.k;
  cfg[MLD_CFG_CHKEN] = !d.chk_off;
  cfg[MLD_CFG_NRULE] = opt[MLD_JOB_NRULE];
  code = ERR_NONE;

  /* Tiles in planner order: M-tiles outer, N-stripes inner */
  for (m0 = 0; m0 < d.m && code == ERR_NONE; m0 += m_tile) {
    unsigned mt = d.m - m0 < m_tile ? d.m - m0 : m_tile;
    for (n0 = 0; n0 < d.n && code == ERR_NONE;) {
      int stripe = popcount64(state[0] | ((unsigned long long)state[1] << 32)) == 2 ? dcols - 1 : dcols;
      unsigned w = d.n - n0 < (unsigned)stripe ? d.n - n0 : (unsigned)stripe, done = 0;

      /* Gather the tile's operands */
      for (i = 0; i < mt; i++)
        for (k = 0; k < d.k; k++)
          a[(size_t)i * d.k + k] = (unsigned short)load(
              &img, d.a_addr + ((unsigned long long)(k >> 5) * d.m * 32 + (m0 + i) * 32 + (k & 31)) * ea,
              (unsigned)ea);
      for (k = 0; k < d.k; k++)
        for (j = 0; j < w; j++)
          b[(size_t)k * w + j] = (unsigned short)load(
              &img, d.b_addr + ((unsigned long long)((n0 + j) >> 5) * d.k * 32 + k * 32 + ((n0 + j) & 31)) * eb,
              (unsigned)eb);

      cfg[MLD_CFG_MT] = (int)mt;
      cfg[MLD_CFG_W] = (int)w;
      action = run_tile(cfg, a, b, c, fin, vrd, state, pcols, &retries, &transient, &repairs, &width_used);
      if (action == MLD_MODEL_ACT_FATAL) {
        code = ERR_FATAL;
        break;
      }
      done = (unsigned)width_used < w ? (unsigned)width_used : w;
      tiles++;
      if (vrd[MLD_VRD_CLASS] == MLD_MODEL_VC_DATAEXC) dataexc++;
      if (!d.chk_off && d.fmt_a != MLD_MODEL_FMT_INT8) {
        kappa = vrd[MLD_VRD_KAPPA];
        nterm = vrd[MLD_VRD_NTERM];
      }

      /* Store the released columns */
      for (i = 0; i < mt; i++)
        for (j = 0; j < done; j++) {
          unsigned col = n0 + j;
          store(&img, d.c_addr + ((unsigned long long)(col >> 5) * d.m * 32 + (m0 + i) * 32 + (col & 31)) * eo,
                (unsigned)eo, epilogue(&d, &img, col, c[(size_t)i * w + j]));
        }

      /* Checksum dump */
      if (d.dump) {
        unsigned long long rec = d.d_addr + tile_id * DUMP_RECORD_BYTES;
        int csum_p = -1, mag_p = -1, role[MLD_MODEL_MAX_PCOLS], logical[MLD_MODEL_MAX_PCOLS], sel[MLD_MODEL_MAX_PCOLS];
        int p, kinds = d.fmt_a == MLD_MODEL_FMT_INT8 ? 3 : 5;
        mld_model_map(dcols, state[0] | ((unsigned long long)state[1] << 32), 0, role, logical, sel);
        for (p = 0; p < pcols; p++) {
          if (role[p] == MLD_MODEL_ROLE_CSUM) csum_p = p;
          if (role[p] == MLD_MODEL_ROLE_MAG) mag_p = p;
        }
        for (i = 0; i < mt; i++) {
          store(&img, rec + 4 * (DUMP_CSUM_COL + i), 4, fin[(size_t)i * pcols + csum_p]);
          store(&img, rec + 4 * (DUMP_MAG_COL + i), 4, fin[(size_t)i * pcols + mag_p]);
        }
        for (p = 0; p < pcols; p++) {
          int l = logical[p];
          uint32_t r0, r1, r2, value;
          if (role[p] != MLD_MODEL_ROLE_DATA && role[p] != MLD_MODEL_ROLE_CSUM && role[p] != MLD_MODEL_ROLE_MAG)
            continue;
          if (l < dcols && (unsigned)l >= w) continue;
          r0 = fin[(size_t)mt * pcols + p];
          r1 = fin[(size_t)(mt + 1) * pcols + p];
          r2 = fin[(size_t)(mt + 2) * pcols + p];
          if (kinds == 3) {
            value = 256u * r1 + r0;
          } else {
            float sum = mld_model_fma(1.0f, as_float(r0), as_float(r1));
            sum = mld_model_fma(1.0f, sum, as_float(r2));
            memcpy(&value, &sum, 4);
            store(&img, rec + 4 * (DUMP_MAG_ROW + (unsigned)l), 4, fin[(size_t)(mt + 3) * pcols + p]);
          }
          /* The magnitude column has no checksum-row word in the record */
          if (role[p] != MLD_MODEL_ROLE_MAG) store(&img, rec + 4 * (DUMP_CSUM_ROW + (unsigned)l), 4, value);
        }
      }
      tile_id++;

      /* A retry that ran narrowed leaves the stripe's last column to a one-column run */
      if (done < w) {
        int one[MLD_CFG_WORDS];
        unsigned col = n0 + done;
        memcpy(one, cfg, sizeof one);
        one[MLD_CFG_W] = 1;
        for (k = 0; k < d.k; k++) b[k] = b[(size_t)k * w + done];
        action = run_tile(one, a, b, c, fin, vrd, state, pcols, &retries, &transient, &repairs, &width_used);
        if (action == MLD_MODEL_ACT_FATAL) {
          code = ERR_FATAL;
          break;
        }
        for (i = 0; i < mt; i++)
          store(&img, d.c_addr + ((unsigned long long)(col >> 5) * d.m * 32 + (m0 + i) * 32 + (col & 31)) * eo,
                (unsigned)eo, epilogue(&d, &img, col, c[i]));
        done++;
      }
      n0 += done;
    }
  }

  st[4] = tiles;
  st[5] = retries;
  st[6] = dataexc;
  st[7] = 0;
  finish(&img, &d, code, ring, 0, st, 1);
  st[MLD_ST_KAPPA] = kappa;
  st[MLD_ST_NTERM] = nterm;
  st[MLD_ST_TRANSIENT] = transient;
  st[MLD_ST_REPAIRS] = repairs;
  st[MLD_ST_FATAL] = code == ERR_FATAL;
  st[MLD_ST_FMAP_LO] = state[0];
  st[MLD_ST_FMAP_HI] = state[1];
  st[MLD_ST_MT] = m_tile;
  free(a);
  free(b);
  free(c);
  free(fin);
  return img.bad ? -1 : code;
}
