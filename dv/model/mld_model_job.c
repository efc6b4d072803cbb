/* Malindang-NPU job-level model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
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
#define ERR_KERNEL 0x0B
#define ERR_STRIDE 0x0C
#define ERR_DILATION 0x0D
#define ERR_PADDING 0x0E
#define ERR_FOOTPRINT 0x0F
#define ERR_FATAL 0x40

#define DUMP_RECORD_BYTES 4096ull
#define DUMP_CSUM_COL 0
#define DUMP_MAG_COL 256
#define DUMP_CSUM_ROW 512
#define DUMP_MAG_ROW 576

#define OP_GEMM 0x01
#define OP_CONV 0x02
#define OP_DW 0x03
#define OP_MAXPOOL 0x04
#define OP_AVGPOOL 0x05

#define WIN_MAX_OUT_WIDTH 256
#define WIN_MAX_PIXELS 65535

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
  int opcode, fmt_a, fmt_b, ofmt, irq, barrier, chk_off, dump, relu, clip, residual;
  unsigned m, n, k;
  unsigned long long a_addr, b_addr, c_addr, p_addr, s_addr, d_addr, win_base, win_limit, r_addr;
  unsigned h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr, oh, ow;
  int zero_point, clip_lo, clip_hi;
  uint32_t cookie;
} desc_t;

static unsigned long long addr_pair(const uint32_t *w, int index) {
  return (unsigned long long)w[index] | ((unsigned long long)(w[index + 1] & 0xFF) << 32);
}

/* Output size along one axis, 0 when no window fits */
static unsigned out_size(unsigned in, unsigned pad, unsigned kernel, unsigned stride, unsigned dilation) {
  long long span = (long long)in + pad - (long long)dilation * ((long long)kernel - 1) - 1;
  if (span < 0 || stride == 0 || kernel == 0) return 0;
  return (unsigned)(span / stride) + 1;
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
  d->residual = (d->word[0] >> 22) & 1;
  d->r_addr = addr_pair(d->word, 26);

  /* Window geometry */
  d->h = d->word[22] & 0xFFFF;
  d->w = d->word[22] >> 16;
  d->c = d->word[23] & 0xFFFF;
  d->co = d->word[23] >> 16;
  d->kh = d->word[24] & 15;
  d->kw = (d->word[24] >> 4) & 15;
  d->sh = (d->word[24] >> 8) & 15;
  d->sw = (d->word[24] >> 12) & 15;
  d->dh = (d->word[24] >> 16) & 15;
  d->dw = (d->word[24] >> 20) & 15;
  d->pt = d->word[25] & 0xFF;
  d->pb = (d->word[25] >> 8) & 0xFF;
  d->pl = (d->word[25] >> 16) & 0xFF;
  d->pr = d->word[25] >> 24;
  d->oh = out_size(d->h, d->pt + d->pb, d->kh, d->sh, d->dh);
  d->ow = out_size(d->w, d->pl + d->pr, d->kw, d->sw, d->dw);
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
    unsigned long long staging = 2ull * heights[i] * 32 * out_bytes(d->ofmt) * (d->residual ? 2 : 1) +
                                 (d->dump ? DUMP_RECORD_BYTES : 0);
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
  if (d->word[0] & 0xFF808000u) FAIL(ERR_RESERVED);
  if (d->word[2] & 0xFFFF0000u) FAIL(ERR_RESERVED);
  for (i = 5; i <= 19; i += 2)
    if (d->word[i] & 0xFFFFFF00u) FAIL(ERR_RESERVED);
  if (d->word[20] & 0xFF000000u) FAIL(ERR_RESERVED);
  for (i = 22; i <= 25; i++)
    if (d->word[i]) FAIL(ERR_RESERVED);
  if (d->word[27] & 0xFFFFFF00u) FAIL(ERR_RESERVED);
  for (i = 28; i <= 30; i++)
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
  if (d->residual && (d->r_addr & 31)) FAIL(ERR_ALIGN);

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
    if (d->residual && !inside(d, d->r_addr, c_size)) FAIL(ERR_WINDOW);
    if (d->dump && m_tile && !inside(d, d->d_addr, tile_count(d, m_tile, (unsigned)dcols - 1) * DUMP_RECORD_BYTES))
      FAIL(ERR_WINDOW);
  }
#undef FAIL
  return code == 0x100 ? ERR_NONE : code;
}

/* Window jobs */
static int is_window(const desc_t *d) { return d->opcode >= OP_CONV && d->opcode <= OP_AVGPOOL; }

static int is_pool(const desc_t *d) { return d->opcode == OP_MAXPOOL || d->opcode == OP_AVGPOOL; }

static unsigned win_channels_out(const desc_t *d) { return d->opcode == OP_CONV ? d->co : d->c; }

static unsigned long long win_pixels(const desc_t *d) { return (unsigned long long)d->oh * d->ow; }

static unsigned win_k(const desc_t *d) { return d->kh * d->kw * blocks(d->c) * 32; }

static int win_has_params(const desc_t *d) { return !is_pool(d) && !raw_output(d->ofmt); }

/* Region sizes of a window job for tiles of a given number of output rows */
static unsigned long long win_footprint(const desc_t *d, unsigned rows, int b_count, int staging_count) {
  unsigned band = (rows - 1) * d->sh + (d->kh - 1) * d->dh + 1;
  unsigned long long params = win_has_params(d) ? (unsigned long long)blocks(win_channels_out(d)) * 384 : 0;
  unsigned long long b_buffer = 0, a_buffer, staging;

  if (band > d->h) band = d->h;
  if (d->opcode == OP_CONV) b_buffer = (unsigned long long)win_k(d) * 32 * elem_bytes(d->fmt_b);
  if (d->opcode == OP_DW) b_buffer = (unsigned long long)d->kh * d->kw * 32 * elem_bytes(d->fmt_b);
  a_buffer = (unsigned long long)band * d->w * (d->opcode == OP_CONV ? blocks(d->c) : 1) * 32 * elem_bytes(d->fmt_a);
  staging = 2ull * rows * d->ow * 32 * out_bytes(d->ofmt) * (d->residual ? 2 : 1) +
            (d->dump ? DUMP_RECORD_BYTES : 0);
  return params + (unsigned long long)b_count * b_buffer + 2 * a_buffer + (unsigned long long)staging_count * staging;
}

/* Output rows per tile: the most that fit 256 pixels and the scratchpad half */
static unsigned win_tile_rows(const desc_t *d, int spm_kib) {
  unsigned long long half = (unsigned long long)spm_kib * 512;
  unsigned rows;
  if (!d->ow || !d->oh) return 1;
  rows = WIN_MAX_OUT_WIDTH / d->ow;
  if (rows > d->oh) rows = d->oh;
  if (rows < 1) rows = 1;
  while (rows > 1 && win_footprint(d, rows, 2, 2) > half) rows--;
  return rows;
}

static int validate_window(const desc_t *d, int spm_kib, int dcols, unsigned tile_rows) {
  int fp_a = d->fmt_a != MLD_MODEL_FMT_INT8, fp_b = d->fmt_b != MLD_MODEL_FMT_INT8, i;
  int esize = elem_bytes(d->fmt_a) > elem_bytes(d->fmt_b) ? elem_bytes(d->fmt_a) : elem_bytes(d->fmt_b);
  unsigned kmax = d->opcode == OP_CONV ? 7 : 3, n = win_channels_out(d), k_bytes, n_max;
  unsigned long long a_size, b_size = 0, c_size, m_tile;

  /* Formats */
  if (d->ofmt > MLD_MODEL_OFMT_FP32 || fp_a != fp_b) return ERR_FORMAT;
  if (!fp_a && d->ofmt != MLD_MODEL_OFMT_INT8 && d->ofmt != MLD_MODEL_OFMT_INT32) return ERR_FORMAT;
  if (fp_a && (d->ofmt == MLD_MODEL_OFMT_INT8 || d->ofmt == MLD_MODEL_OFMT_INT32)) return ERR_FORMAT;
  if (is_pool(d) && (d->fmt_b != d->fmt_a || d->ofmt != d->fmt_a)) return ERR_FORMAT;

  /* Flags */
  if (d->clip && d->ofmt != MLD_MODEL_OFMT_INT8) return ERR_FLAGS;
  if (d->relu && raw_output(d->ofmt)) return ERR_FLAGS;
  if (d->dump && d->chk_off) return ERR_FLAGS;
  if (is_pool(d) && (d->relu || d->clip || d->dump || d->residual)) return ERR_FLAGS;
  if (d->opcode == OP_DW && d->dump) return ERR_FLAGS;

  /* Geometry in the order of the window rules */
  if (!d->h || !d->w || !d->c || (d->opcode == OP_CONV && !d->co)) return ERR_ZERO;
  if (!d->kh || !d->kw || d->kh > kmax || d->kw > kmax) return ERR_KERNEL;
  if (!d->sh || !d->sw || d->sh > 7 || d->sw > 7) return ERR_STRIDE;
  if (!d->dh || !d->dw || d->dh > 7 || d->dw > 7) return ERR_DILATION;
  if (d->pt > 7 || d->pb > 7 || d->pl > 7 || d->pr > 7) return ERR_PADDING;
  if (d->h + d->pt + d->pb < d->dh * (d->kh - 1) + 1 || d->w + d->pl + d->pr < d->dw * (d->kw - 1) + 1)
    return ERR_PADDING;

  build_limits(spm_kib, &k_bytes, &n_max);
  if (d->h > 4095 || d->w > 4095 || d->c > 2048) return ERR_LIMIT;
  if (d->opcode == OP_CONV && (d->co > n_max || (unsigned long long)win_k(d) * esize > k_bytes)) return ERR_LIMIT;
  if (d->ow > WIN_MAX_OUT_WIDTH || win_pixels(d) > WIN_MAX_PIXELS) return ERR_LIMIT;

  if (win_footprint(d, 1, 2, 2) > (unsigned long long)spm_kib * 512) return ERR_FOOTPRINT;

  /* Alignment, window and reserved fields, as for GEMM */
  if ((d->a_addr | d->c_addr | d->s_addr) & 31) return ERR_ALIGN;
  if (!is_pool(d) && (d->b_addr & 31)) return ERR_ALIGN;
  if (win_has_params(d) && (d->p_addr & 31)) return ERR_ALIGN;
  if (d->dump && (d->d_addr & 31)) return ERR_ALIGN;
  if (d->residual && (d->r_addr & 31)) return ERR_ALIGN;

  a_size = (unsigned long long)blocks(d->c) * d->h * d->w * 32 * elem_bytes(d->fmt_a);
  if (d->opcode == OP_CONV) b_size = (unsigned long long)blocks(d->co) * win_k(d) * 32 * elem_bytes(d->fmt_b);
  if (d->opcode == OP_DW) b_size = (unsigned long long)blocks(d->c) * d->kh * d->kw * 32 * elem_bytes(d->fmt_b);
  c_size = (unsigned long long)blocks(n) * win_pixels(d) * 32 * out_bytes(d->ofmt);
  m_tile = (unsigned long long)tile_rows * d->ow;
  if (!inside(d, d->a_addr, a_size) || !inside(d, d->c_addr, c_size) || !inside(d, d->s_addr, 32)) return ERR_WINDOW;
  if (b_size && !inside(d, d->b_addr, b_size)) return ERR_WINDOW;
  if (win_has_params(d) && !inside(d, d->p_addr, (unsigned long long)blocks(n) * 384)) return ERR_WINDOW;
  if (d->residual && !inside(d, d->r_addr, c_size)) return ERR_WINDOW;
  if (d->dump && m_tile &&
      !inside(d, d->d_addr,
              (win_pixels(d) + m_tile - 1) / m_tile * ((n + (unsigned)dcols - 2) / ((unsigned)dcols - 1)) *
                  DUMP_RECORD_BYTES))
    return ERR_WINDOW;

  if (d->word[0] & 0xFF808000u) return ERR_RESERVED;
  if (d->word[1] || d->word[2]) return ERR_RESERVED;
  for (i = 5; i <= 19; i += 2)
    if (d->word[i] & 0xFFFFFF00u) return ERR_RESERVED;
  if (d->word[20] & 0xFF000000u) return ERR_RESERVED;
  if (d->opcode != OP_CONV && d->co) return ERR_RESERVED;
  if (d->word[24] & 0xFF000000u) return ERR_RESERVED;
  if (d->word[27] & 0xFFFFFF00u) return ERR_RESERVED;
  for (i = 28; i <= 30; i++)
    if (d->word[i]) return ERR_RESERVED;
  if (is_pool(d) && d->b_addr) return ERR_RESERVED;
  return ERR_NONE;
}

/* Tile height of a job: the planner's choice, or 8 when the job cannot be planned */
static unsigned default_m_tile(const desc_t *d, int spm_kib) {
  unsigned height = plan_tile_height(d, spm_kib);
  return height ? height : 8;
}

/* Validation of any opcode; tile_size is M_t for GEMM and output rows per tile for window jobs */
static int validate_any(const desc_t *d, int spm_kib, int dcols, unsigned tile_size) {
  if (is_window(d)) return validate_window(d, spm_kib, dcols, tile_size);
  return validate_parsed(d, spm_kib, dcols, tile_size);
}

int mld_model_validate(const unsigned char *desc, int spm_kib, int dcols) {
  desc_t d;
  parse(desc, &d);
  if (mld_model_crc32(desc, 124) != d.word[31]) return ERR_CRC;
  return validate_any(&d, spm_kib, dcols, is_window(&d) ? win_tile_rows(&d, spm_kib) : default_m_tile(&d, spm_kib));
}

/* Recovery decisions (mld_rcv) */
static unsigned long long state_pair(const unsigned int *words, int index) {
  return words[index] | ((unsigned long long)words[index + 1] << 32);
}

static void put_pair(unsigned int *words, int index, unsigned long long value) {
  words[index] = (unsigned)value;
  words[index + 1] = (unsigned)(value >> 32);
}

int mld_model_recover(int pcols, unsigned int *state, int attempt, const unsigned int *verdict,
                      unsigned int *next) {
  unsigned long long fmap = state_pair(state, 0);
  unsigned long long wit = state_pair(state, 3);
  unsigned long long third = state_pair(state, 5);
  unsigned long long narrow = state_pair(state, 7);
  unsigned long long role_fail = state_pair(verdict, MLD_VRD_ROLE_FAIL_LO);
  unsigned long long obs_fail = state_pair(verdict, MLD_VRD_OBS_FAIL_LO);
  unsigned long long obs_eval = state_pair(verdict, MLD_VRD_OBS_EVAL_LO);
  unsigned long long commit = 0, next_wit = 0, next_third = 0, next_narrow = 0, fresh;
  int cls = (int)verdict[MLD_VRD_CLASS], transient = 0, passed = 0, plain = 0, action, p;
  int next_attempt = attempt < 2 ? attempt + 1 : 2;

  /* Witness evidence: a repeat failure or an unevaluable check is permanent */
  for (p = 0; p < pcols; p++) {
    if (!((wit >> p) & 1)) continue;
    if (((obs_fail >> p) & 1) || !((obs_eval >> p) & 1))
      commit |= 1ull << p;
    else
      passed = 1;
  }

  /* Own-map witness run: the columns under diagnosis repeated their roles, and data exception does not pass */
  if (narrow) {
    if (cls == MLD_MODEL_VC_UNLOC || cls == MLD_MODEL_VC_DATAEXC)
      commit |= narrow;
    else
      commit |= role_fail & narrow;
    if (narrow & ~commit) passed = 1;
  }
  transient = passed;
  fresh = role_fail & ~fmap & ~narrow;

  if ((cls == MLD_MODEL_VC_PASS || cls == MLD_MODEL_VC_DATAEXC) && !(narrow && commit)) {
    action = MLD_MODEL_ACT_RELEASE;

    /* A third-column witness run or a plain retry of an unlocated failure that passes was a transient */
    if (third || state[9]) transient = 1;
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
  } else if (narrow && !(cls == MLD_MODEL_VC_LOCATED && fresh)) {
    /* An own-map witness run that does not pass is never stored, and the tile runs again on the new map */
    action = MLD_MODEL_ACT_RETRY;
    next_attempt = 2;
  } else if (third && cls == MLD_MODEL_VC_LOCATED && (role_fail & third)) {
    action = MLD_MODEL_ACT_FATAL;
  } else if (attempt >= 2) {
    action = MLD_MODEL_ACT_FATAL;
  } else if (cls == MLD_MODEL_VC_LOCATED && fresh) {
    /* A third or second excluded column first gets a witness run on the failed run's map */
    int excluded = popcount64(fmap | commit | fresh);
    action = MLD_MODEL_ACT_RETRY;
    if (excluded >= 3)
      next_third = fresh;
    else if (excluded == 2)
      next_narrow = fresh;
    else
      next_wit = fresh;
  } else {
    action = attempt == 0 ? MLD_MODEL_ACT_RETRY : MLD_MODEL_ACT_FATAL;
    plain = cls != MLD_MODEL_VC_LOCATED;
  }

  fmap |= commit;
  if (popcount64(fmap) > 2) {
    action = MLD_MODEL_ACT_FATAL;
    fmap &= ~commit;
  }

  put_pair(state, 0, fmap);
  put_pair(state, 3, next_wit);
  put_pair(state, 5, next_third);
  put_pair(state, 7, next_narrow);
  state[9] = (unsigned)plain;
  if (next) {
    put_pair(next, 0, next_wit);
    put_pair(next, 2, commit);
    next[4] = (unsigned)transient;
    next[5] = (unsigned)next_attempt;
    put_pair(next, 6, next_narrow);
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

/* Residual element of an output position, as stored in the output format */
static uint32_t residual_code(const desc_t *d, image_t *img, unsigned long long m_total, unsigned row, unsigned col) {
  unsigned eo = (unsigned)out_bytes(d->ofmt);
  return load(img, d->r_addr + ((unsigned long long)(col >> 5) * m_total * 32 + (unsigned long long)row * 32 + (col & 31)) * eo,
              eo);
}

static float canon_nan(float x) {
  uint32_t nan = 0x7FC00000u;
  return isnan(x) ? as_float(nan) : x;
}

/* Epilogue for one output element, with the residual code when the job has one */
static uint32_t epilogue(const desc_t *d, image_t *img, unsigned col, uint32_t acc, int has_res, uint32_t res) {
  unsigned long long group = d->p_addr + (unsigned long long)(col >> 5) * 384 + (col & 31) * 4;
  int64_t q;

  /* Raw output adds the residual word directly */
  if (raw_output(d->ofmt)) {
    uint32_t sum;
    float value;
    if (!has_res) return acc;
    if (d->ofmt == MLD_MODEL_OFMT_INT32) return acc + res;
    value = canon_nan(as_float(acc) + as_float(res));
    memcpy(&sum, &value, 4);
    return sum;
  }

  if (d->fmt_a == MLD_MODEL_FMT_INT8) {
    int32_t bias = (int32_t)load(img, group, 4);
    int32_t mult = (int32_t)load(img, group + 128, 4);
    int shift = (int)(load(img, group + 256, 4) & 63);
    int32_t sum = (int32_t)((uint32_t)acc + (uint32_t)bias);
    q = round_shift((__int128)sum * mult, shift);

    /* The residual takes the place of the zero point in the clamp */
    q += has_res ? (int64_t)(int8_t)(res & 0xFF) : d->zero_point;
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    if (d->relu && q < d->zero_point) q = d->zero_point;
    if (d->clip) {
      if (q < d->clip_lo) q = d->clip_lo;
      if (q > d->clip_hi) q = d->clip_hi;
    }
    return (uint32_t)q & 0xFF;
  } else {
    float bias = as_float(load(img, group, 4));
    float scale = as_float(load(img, group + 128, 4));
    float y = canon_nan(as_float(acc) * scale);
    y = canon_nan(y + bias);
    if (has_res) y = canon_nan(y + mld_model_decode(d->ofmt, res));
    if (d->relu && (y < 0.0f || (y == 0.0f && signbit(y)))) y = 0.0f;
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

/* Skip a fatal tile and go on with the job's other tiles, set by mld_model_set_fatal_beside */
static int fatal_beside;

void mld_model_set_fatal_beside(int on) { fatal_beside = on; }

/* Run one tile with its retries from run number attempt; returns the action taken last */
static int run_tile(const int *base_cfg, const unsigned short *a, const unsigned char *skip,
                    const unsigned char *k_absent, const unsigned short *b, unsigned int *c, unsigned int *fin,
                    unsigned int *vrd, unsigned int *state, int pcols, unsigned *retries, unsigned *transient,
                    unsigned *repairs, int *width_used, int *attempt) {
  int cfg[MLD_CFG_WORDS], action = MLD_MODEL_ACT_RETRY;
  unsigned int next[8];

  memcpy(cfg, base_cfg, sizeof cfg);
  while (action == MLD_MODEL_ACT_RETRY) {
    unsigned long long before = state[0] | ((unsigned long long)state[1] << 32);
    cfg[MLD_CFG_FMAP_LO] = (int)state[0];
    cfg[MLD_CFG_FMAP_HI] = (int)state[1];
    cfg[MLD_CFG_WIT_LO] = (int)state[3];
    cfg[MLD_CFG_WIT_HI] = (int)state[4];
    cfg[MLD_CFG_ATT] = *attempt;
    *width_used = popcount64(before | state[3] | ((unsigned long long)state[4] << 32)) == 2
                      ? base_cfg[MLD_CFG_DCOLS] - 1
                      : base_cfg[MLD_CFG_DCOLS];
    if (mld_model_tile_masked(cfg, a, skip, k_absent, b, c, fin, NULL, vrd) < 0) return MLD_MODEL_ACT_FATAL;
    action = mld_model_recover(pcols, state, *attempt, vrd, next);
    if (getenv("MLD_MODEL_TRACE"))
      printf("[model] tile MT %d W %d run %d: verdict class %u, role columns 0x%llx, row fail %u, action %d\n",
             cfg[MLD_CFG_MT], cfg[MLD_CFG_W], *attempt, vrd[MLD_VRD_CLASS],
             (unsigned long long)vrd[MLD_VRD_ROLE_FAIL_LO] | ((unsigned long long)vrd[MLD_VRD_ROLE_FAIL_HI] << 32),
             vrd[MLD_VRD_ROW_FAIL], action);
    *transient += next[4];
    *repairs += (unsigned)popcount64(next[2] | ((unsigned long long)next[3] << 32));
    if (action != MLD_MODEL_ACT_RETRY) break;
    (*retries)++;
    *attempt = (int)next[5];
  }
  return action;
}

/* Input pixel of a window tap, or -1 when the tap is padding */
static long long tap_pixel(const desc_t *d, unsigned oy, unsigned ox, unsigned kh, unsigned kw) {
  long long iy = (long long)oy * d->sh - d->pt + (long long)kh * d->dh;
  long long ix = (long long)ox * d->sw - d->pl + (long long)kw * d->dw;
  if (iy < 0 || ix < 0 || iy >= d->h || ix >= d->w) return -1;
  return iy * d->w + ix;
}

/* Element address of a feature map in [ceil(C/32)][H][W][32] */
static unsigned long long fmap_addr(const desc_t *d, unsigned long long pixel, unsigned channel) {
  return d->a_addr + (((unsigned long long)(channel >> 5) * d->h * d->w + pixel) * 32 + (channel & 31)) *
                         (unsigned)elem_bytes(d->fmt_a);
}

/* Status words of a finished job */
typedef struct {
  unsigned tiles, retries, dataexc, transient, repairs, kappa, nterm;
  int lane;
} counts_t;

/* Word 3 above the address byte: transients, columns committed, failing window lane */
static unsigned word3_counts(const counts_t *n) {
  unsigned transient = n->transient > 255 ? 255 : n->transient;
  unsigned repairs = n->repairs > 255 ? 255 : n->repairs;
  unsigned lane = n->lane >= 0 ? (1u << 31) | ((unsigned)n->lane & 0x3F) << 24 : 0;
  return transient << 8 | repairs << 16 | lane;
}

static int close_job(image_t *img, const desc_t *d, int code, unsigned ring, const counts_t *n, unsigned int *state,
                     unsigned m_tile, unsigned int *st) {
  st[4] = n->tiles;
  st[5] = n->retries;
  st[6] = n->dataexc;
  st[7] = 0;
  finish(img, d, code, ring, 0, st, 0);
  st[3] |= word3_counts(n);
  for (int i = 0; i < 8; i++) store(img, d->s_addr + 4u * (unsigned)i, 4, st[i]);
  st[MLD_ST_KAPPA] = n->kappa;
  st[MLD_ST_NTERM] = n->nterm;
  st[MLD_ST_TRANSIENT] = n->transient;
  st[MLD_ST_REPAIRS] = n->repairs;
  st[MLD_ST_FATAL] = code == ERR_FATAL;
  st[MLD_ST_FMAP_LO] = state[0];
  st[MLD_ST_FMAP_HI] = state[1];
  st[MLD_ST_MT] = m_tile;
  return img->bad ? -1 : code;
}

/* Stuck bit on one lane of the window stream, -1 when off */
static int lane_fault_lane = -1, lane_fault_bit, lane_fault_value;

void mld_model_set_lane_fault(int lane, int bit, int value) {
  lane_fault_lane = lane;
  lane_fault_bit = bit;
  lane_fault_value = value;
}

/* Apply the stuck bit to an FP value in the wide operand layout (24-bit significand) */
static float stuck_wide_fp(float x) {
  uint32_t u;
  int e;
  unsigned sig;
  float m;
  if (lane_fault_lane < 0 || lane_fault_bit > 23 || !isfinite(x)) return x;
  memcpy(&u, &x, 4);
  if (x == 0.0f) {
    sig = 0;
    e = -149;
  } else {
    m = frexpf(fabsf(x), &e);
    sig = (unsigned)ldexpf(m, 24);
    e -= 24;
  }
  sig = lane_fault_value ? sig | (1u << lane_fault_bit) : sig & ~(1u << lane_fault_bit);
  m = ldexpf((float)sig, e);
  return (u >> 31) ? -m : m;
}

static int32_t stuck_wide_int(int32_t x) {
  uint32_t wide = (uint32_t)x & 0xFFFFFF;
  if (lane_fault_lane < 0 || lane_fault_bit > 23) return x;
  wide = lane_fault_value ? wide | (1u << lane_fault_bit) : wide & ~(1u << lane_fault_bit);
  return (int32_t)(wide << 8) >> 8;
}

/* Ones-pixel check: the lane's tap sum against the plain sum of the weights */
static int ones_check(const float *wgt, unsigned taps, float one) {
  float lane = 0.0f, plain = 0.0f;
  unsigned t;
  for (t = 0; t < taps; t++) {
    lane = mld_model_fma(wgt[t], one, lane);
    plain = canon_nan(plain + wgt[t]);
  }
  if (isnan(lane) && isnan(plain)) return 0;
  return memcmp(&lane, &plain, 4) != 0;
}

/* Depthwise identity check of one lane and output row: 0 pass, 1 fail, 2 not evaluable */
static int dw_row_check(const float *y, const float *x, const unsigned char *valid, const float *wgt, unsigned ow,
                        unsigned taps, int stuck) {
  float left[4] = {0}, total, right = 0.0f, mag = 0.0f, sum[4], up[4];
  unsigned ox, t, kappa = 2 * taps + 2 * ((ow + 3) / 4) + 10, nterm = taps * (2 * ow + 2) + ow + 8;
  int read_nonfinite = 0;

  for (ox = 0; ox < ow; ox++) left[ox & 3] = canon_nan(left[ox & 3] + y[ox]);
  total = canon_nan(canon_nan(left[0] + left[1]) + canon_nan(left[2] + left[3]));
  for (t = 0; t < taps; t++) {
    float s, a;
    memset(sum, 0, sizeof sum);
    memset(up, 0, sizeof up);
    for (ox = 0; ox < ow; ox++) {
      float v = x[(size_t)ox * taps + t];
      if (!valid[(size_t)ox * taps + t]) continue;
      if (!isfinite(v)) read_nonfinite = 1;
      sum[ox & 3] = canon_nan(sum[ox & 3] + v);
      up[ox & 3] = mld_model_add_up(up[ox & 3], fabsf(v));
    }
    s = canon_nan(canon_nan(sum[0] + sum[1]) + canon_nan(sum[2] + sum[3]));
    a = mld_model_add_up(mld_model_add_up(up[0], up[1]), mld_model_add_up(up[2], up[3]));
    if (stuck) {
      s = stuck_wide_fp(s);
      a = stuck_wide_fp(a);
    }
    if (!isfinite(wgt[t])) read_nonfinite = 1;
    right = mld_model_fma(wgt[t], s, right);
    mag = mld_model_fma(fabsf(wgt[t]), a, mag);
  }
  if (read_nonfinite) return 2;
  return mld_model_fp_check(total, right, mag, kappa, nterm, 0);
}

/* Depthwise convolution and pooling in the post-processor lanes */
static int run_lanes(image_t *img, const desc_t *d, unsigned rows_per_tile, unsigned dcols, unsigned stripe,
                     counts_t *n) {
  unsigned taps = d->kh * d->kw, groups = blocks(d->c), oy0, g, first, oy, ox, lane, t;
  unsigned long long m_total = win_pixels(d);
  int fp = d->fmt_a != MLD_MODEL_FMT_INT8, eo = out_bytes(d->ofmt);
  float *x = (float *)malloc(sizeof(float) * (size_t)d->ow * taps);
  float *x_in = (float *)malloc(sizeof(float) * (size_t)d->ow * taps);
  int stuck = 0;
  size_t pending = 0, pending_max = (size_t)rows_per_tile * d->ow * dcols;
  unsigned long long *pending_addr = (unsigned long long *)malloc(sizeof(unsigned long long) * pending_max);
  uint32_t *pending_value = (uint32_t *)malloc(sizeof(uint32_t) * pending_max);
  int32_t *xi = (int32_t *)malloc(sizeof(int32_t) * (size_t)d->ow * taps);
  uint32_t *code = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)d->ow * taps);
  unsigned char *valid = (unsigned char *)malloc((size_t)d->ow * taps);
  float *y = (float *)malloc(sizeof(float) * d->ow);
  uint32_t *out = (uint32_t *)malloc(sizeof(uint32_t) * d->ow);
  float wgt[9];
  int32_t wgt_int[9];

  /* Tiles in planner order: row bands outer, then channel groups, DCOLS lanes per tile */
  for (oy0 = 0; oy0 < d->oh; oy0 += rows_per_tile) {
    unsigned oy1 = oy0 + rows_per_tile < d->oh ? oy0 + rows_per_tile : d->oh;
    for (g = 0; g < groups; g++)
    for (first = 0; first < 32 && 32 * g + first < d->c; first += stripe) {
      unsigned lanes = d->c - 32 * g < 32 ? d->c - 32 * g : 32;
      int unevaluable = 0, failed = 0;
      if (lanes > first + stripe) lanes = first + stripe;
      for (oy = oy0; oy < oy1; oy++)
        for (lane = first; lane < lanes; lane++) {
          unsigned ch = 32 * g + lane;

          /* Gather the taps of every pixel of the row */
          for (ox = 0; ox < d->ow; ox++)
            for (t = 0; t < taps; t++) {
              long long pixel = tap_pixel(d, oy, ox, t / d->kw, t % d->kw);
              size_t at_t = (size_t)ox * taps + t;
              valid[at_t] = pixel >= 0;
              code[at_t] = pixel >= 0 ? load(img, fmap_addr(d, (unsigned long long)pixel, ch), (unsigned)elem_bytes(d->fmt_a)) : 0;
              x[at_t] = mld_model_decode(d->fmt_a, code[at_t]);
              xi[at_t] = (int8_t)(code[at_t] & 0xFF);
            }
          stuck = (int)(lane - first) == lane_fault_lane;
          for (ox = 0; stuck && ox < d->ow * taps; ox++)
            if (valid[ox]) {
              x_in[ox] = x[ox];
              x[ox] = stuck_wide_fp(x[ox]);
              xi[ox] = stuck_wide_int(xi[ox]);
            } else {
              x_in[ox] = x[ox];
            }
          if (d->opcode == OP_DW)
            for (t = 0; t < taps; t++) {
              uint32_t wc = load(img, d->b_addr + ((unsigned long long)(g * taps + t) * 32 + lane) * elem_bytes(d->fmt_b),
                                 (unsigned)elem_bytes(d->fmt_b));
              wgt[t] = mld_model_decode(d->fmt_b, wc);
              wgt_int[t] = (int8_t)(wc & 0xFF);
            }

          for (ox = 0; ox < d->ow; ox++) {
            const size_t base = (size_t)ox * taps;
            if (d->opcode == OP_DW) {
              /* Multiply-add chain over the valid taps */
              uint32_t acc_int = 0;
              float acc = 0.0f;
              for (t = 0; t < taps; t++) {
                if (!valid[base + t]) continue;
                if (fp)
                  acc = mld_model_fma(x[base + t], wgt[t], acc);
                else
                  acc_int += (uint32_t)(xi[base + t] * wgt_int[t]);
              }
              y[ox] = acc;
              if (fp)
                memcpy(&out[ox], &acc, 4);
              else
                out[ox] = acc_int;
            } else if (d->opcode == OP_MAXPOOL) {
              /* Largest valid tap, the earlier one on ties */
              int best = -1, nan_seen = 0;
              for (t = 0; t < taps; t++) {
                if (!valid[base + t]) continue;
                if (fp && isnan(x[base + t])) nan_seen = 1;
                if (best < 0 || (fp ? x[base + t] > x[base + best] : xi[base + t] > xi[base + best])) best = (int)t;
              }
              if (nan_seen)
                out[ox] = d->fmt_a == MLD_MODEL_FMT_BF16 ? 0x7FC0 : d->fmt_a == MLD_MODEL_FMT_E4M3 ? 0x7F : 0x7E;
              else if (best >= 0 && stuck)
                out[ox] = fp ? mld_model_encode(d->ofmt, x[base + best]) : (uint32_t)xi[base + best] & 0xFF;
              else
                out[ox] = best < 0 ? 0 : code[base + best];
            } else {
              /* Average of the valid taps */
              unsigned count = 0;
              int32_t sum_int = 0;
              float sum = 0.0f;
              for (t = 0; t < taps; t++) {
                if (!valid[base + t]) continue;
                count++;
                sum_int += xi[base + t];
                sum = canon_nan(sum + x[base + t]);
              }
              if (!count) {
                out[ox] = 0;
              } else if (fp) {
                out[ox] = mld_model_encode(d->ofmt, canon_nan(sum * (1.0f / (float)count)));
              } else {
                int32_t quotient = sum_int >= 0 ? sum_int / (int32_t)count : -((-sum_int + (int32_t)count - 1) / (int32_t)count);
                int32_t twice_rem = 2 * (sum_int - quotient * (int32_t)count);
                if (twice_rem > (int32_t)count || (twice_rem == (int32_t)count && (quotient & 1))) quotient++;
                out[ox] = (uint32_t)quotient & 0xFF;
              }
            }
          }

          /* Check the row identity before the epilogue */
          if (d->opcode == OP_DW && fp && !d->chk_off) {
            int result = dw_row_check(y, stuck ? x_in : x, valid, wgt, d->ow, taps, stuck);
            if (result == 2) unevaluable = 1;
            if (result == 1 || (stuck && ones_check(wgt, taps, stuck_wide_fp(1.0f)))) failed = 1;
          }
          if (failed && n->lane < 0) n->lane = (int)(lane - first);
          if (d->opcode == OP_DW && !fp && !d->chk_off && stuck) {
            int32_t lane_sum = 0, plain = 0, one = stuck_wide_int(1);
            for (t = 0; t < taps; t++) {
              lane_sum += wgt_int[t] * one;
              plain += wgt_int[t];
            }
            if (lane_sum != plain) failed = 1;
            if (failed && n->lane < 0) n->lane = (int)(lane - first);
          }

          /* Epilogue and store */
          for (ox = 0; ox < d->ow; ox++) {
            unsigned row = oy * d->ow + ox;
            uint32_t value = out[ox];
            if (d->opcode == OP_DW)
              value = epilogue(d, img, ch, value, d->residual,
                               d->residual ? residual_code(d, img, m_total, row, ch) : 0);
            pending_addr[pending] =
                d->c_addr + ((unsigned long long)g * m_total * 32 + (unsigned long long)row * 32 + lane) * eo;
            pending_value[pending++] = value;
          }
        }
      /* Store a released tile only */
      for (t = 0; !failed && t < pending; t++) store(img, pending_addr[t], (unsigned)eo, pending_value[t]);
      pending = 0;

      /* A failing window tile is unlocated: one plain retry, then fatal */
      if (failed) n->retries++;
      if (!failed) n->tiles++;
      if (unevaluable && !failed) n->dataexc++;
      if (failed) {
        free(x);
        free(x_in);
        free(xi);
        free(code);
        free(valid);
        free(y);
        free(out);
        free(pending_addr);
        free(pending_value);
        return ERR_FATAL;
      }
    }
  }
  free(pending_addr);
  free(pending_value);
  free(x);
  free(x_in);
  free(xi);
  free(code);
  free(valid);
  free(y);
  free(out);
  return ERR_NONE;
}

/* Job entry point */
int mld_model_job(const unsigned char *desc, unsigned long long desc_addr, unsigned char *mem,
                  unsigned long long mem_base, unsigned long long mem_size, const int *opt,
                  unsigned int *st) {
  desc_t d;
  image_t img = {mem, mem_base, mem_size, 0};
  int rows = opt[MLD_JOB_ROWS], dcols = opt[MLD_JOB_DCOLS], pcols = dcols + 3, code, action, conv;
  int ea, eb, eo, width_used, job_stripe, attempt;
  unsigned ring = (unsigned)opt[MLD_JOB_RING_INDEX] & 0xFFFF, m_tile, tile_size, m0, n0, i, k, j;
  unsigned m_total, n_total, k_total, tile_id = 0;
  unsigned int state[10] = {0}, saved[10], vrd[MLD_VRD_WORDS];
  int fatal_seen = 0;
  int cfg[MLD_CFG_WORDS] = {0};
  counts_t n = {0, 0, 0, 0, 0, 0, 0, -1};
  unsigned short *a, *b;
  unsigned char *skip, *k_absent = NULL;
  unsigned int *c, *fin;

  memset(st, 0, sizeof(unsigned int) * MLD_ST_WORDS);
  parse(desc, &d);
  conv = d.opcode == OP_CONV;

  /* The option word gives M_t for GEMM and output rows per tile for window jobs */
  if (is_window(&d)) {
    tile_size = opt[MLD_JOB_MT] > 0 ? (unsigned)opt[MLD_JOB_MT] : win_tile_rows(&d, opt[MLD_JOB_SPM_KIB]);
    m_tile = tile_size * (d.ow ? d.ow : 1);
  } else {
    tile_size = opt[MLD_JOB_MT] > 0 ? (unsigned)opt[MLD_JOB_MT] : default_m_tile(&d, opt[MLD_JOB_SPM_KIB]);
    m_tile = tile_size;
  }
  state[0] = (unsigned)opt[MLD_JOB_FMAP_LO];
  state[1] = (unsigned)opt[MLD_JOB_FMAP_HI];

  /* Validate; a descriptor that fails its CRC is never trusted for an address */
  if (mld_model_crc32(desc, 124) != d.word[31]) {
    finish(&img, &d, ERR_CRC, ring, desc_addr, st, 0);
    return ERR_CRC;
  }
  code = validate_any(&d, opt[MLD_JOB_SPM_KIB], dcols, tile_size);
  if (code) {
    int writable = !(d.s_addr & 31) && inside(&d, d.s_addr, 32);
    finish(&img, &d, code, ring, desc_addr, st, writable);
    st[MLD_ST_MT] = m_tile;
    return img.bad ? -1 : code;
  }

  /* Lane operations leave the array alone */
  if (is_window(&d) && !conv) {
    unsigned stripe = popcount64(state[0] | ((unsigned long long)state[1] << 32)) == 2 ? (unsigned)dcols - 1 : (unsigned)dcols;
    code = run_lanes(&img, &d, tile_size, (unsigned)dcols, stripe, &n);
    return close_job(&img, &d, code, ring, &n, state, m_tile, st);
  }

  m_total = conv ? (unsigned)win_pixels(&d) : d.m;
  n_total = conv ? d.co : d.n;
  k_total = conv ? win_k(&d) : d.k;
  if (m_tile > MLD_MODEL_MAX_MT) m_tile = MLD_MODEL_MAX_MT;
  ea = elem_bytes(d.fmt_a);
  eb = elem_bytes(d.fmt_b);
  eo = out_bytes(d.ofmt);
  a = (unsigned short *)malloc(sizeof(unsigned short) * (size_t)m_tile * k_total);
  skip = (unsigned char *)calloc((size_t)m_tile * k_total, 1);
  b = (unsigned short *)malloc(sizeof(unsigned short) * (size_t)k_total * dcols);
  c = (unsigned int *)malloc(sizeof(unsigned int) * (size_t)m_tile * dcols);
  fin = (unsigned int *)malloc(sizeof(unsigned int) * (size_t)(m_tile + MLD_MODEL_MAX_CHECK_ROWS) * pcols);

  /* Input channels past C are absent from every sum */
  if (conv && d.c % 32) {
    k_absent = (unsigned char *)calloc(k_total, 1);
    for (k = 0; k < k_total; k++) k_absent[k] = ((k >> 5) % blocks(d.c)) * 32 + (k & 31) >= d.c;
  }

  cfg[MLD_CFG_ROWS] = rows;
  cfg[MLD_CFG_DCOLS] = dcols;
  cfg[MLD_CFG_FMTA] = d.fmt_a;
  cfg[MLD_CFG_FMTB] = d.fmt_b;
  cfg[MLD_CFG_K] = (int)k_total;
  cfg[MLD_CFG_CHKEN] = !d.chk_off;
  cfg[MLD_CFG_NRULE] = opt[MLD_JOB_NRULE];
  code = ERR_NONE;

  /* Tiles in planner order: M-tiles outer, N-stripes inner, at the stripe width of the job's start */
  job_stripe = popcount64(state[0] | ((unsigned long long)state[1] << 32)) == 2 ? dcols - 1 : dcols;
  for (m0 = 0; m0 < m_total && code == ERR_NONE; m0 += m_tile) {
    unsigned mt = m_total - m0 < m_tile ? m_total - m0 : m_tile;
    for (n0 = 0; n0 < n_total && code == ERR_NONE;) {
      unsigned w = n_total - n0 < (unsigned)job_stripe ? n_total - n0 : (unsigned)job_stripe, done = 0;

      /* Gather the tile's operands; convolution rows come from the input windows */
      for (i = 0; i < mt; i++)
        for (k = 0; k < k_total; k++) {
          size_t at_k = (size_t)i * k_total + k;
          if (conv) {
            unsigned m = m0 + i, tap = (k >> 5) / blocks(d.c), ch = ((k >> 5) % blocks(d.c)) * 32 + (k & 31);
            long long pixel = tap_pixel(&d, m / d.ow, m % d.ow, tap / d.kw, tap % d.kw);
            skip[at_k] = pixel < 0 || ch >= d.c;
            a[at_k] = skip[at_k] ? 0 : (unsigned short)load(&img, fmap_addr(&d, (unsigned long long)pixel, ch), (unsigned)ea);
          } else {
            a[at_k] = (unsigned short)load(
                &img, d.a_addr + ((unsigned long long)(k >> 5) * d.m * 32 + (m0 + i) * 32 + (k & 31)) * ea, (unsigned)ea);
          }
        }
      for (k = 0; k < k_total; k++)
        for (j = 0; j < w; j++)
          b[(size_t)k * w + j] = (unsigned short)load(
              &img, d.b_addr + ((unsigned long long)((n0 + j) >> 5) * k_total * 32 + k * 32 + ((n0 + j) & 31)) * eb,
              (unsigned)eb);

      cfg[MLD_CFG_MT] = (int)mt;
      cfg[MLD_CFG_W] = (int)w;
      attempt = 0;
      memcpy(saved, state, sizeof saved);
      action = run_tile(cfg, a, conv ? skip : NULL, k_absent, b, c, fin, vrd, state, pcols, &n.retries, &n.transient,
                        &n.repairs, &width_used, &attempt);

      /* Leave a fatal tile unwritten on its map and plan the next one as if it never ran */
      if (action == MLD_MODEL_ACT_FATAL && fatal_beside) {
        memcpy(state, saved, sizeof saved);
        fatal_seen = 1;
        tile_id++;
        n0 += w;
        continue;
      }
      if (action == MLD_MODEL_ACT_FATAL) {
        code = ERR_FATAL;
        break;
      }
      done = (unsigned)width_used < w ? (unsigned)width_used : w;
      n.tiles++;
      if (vrd[MLD_VRD_CLASS] == MLD_MODEL_VC_DATAEXC) n.dataexc++;
      if (!d.chk_off && d.fmt_a != MLD_MODEL_FMT_INT8) {
        n.kappa = vrd[MLD_VRD_KAPPA];
        n.nterm = vrd[MLD_VRD_NTERM];
      }

      /* Store the released columns */
      for (i = 0; i < mt; i++)
        for (j = 0; j < done; j++) {
          unsigned col = n0 + j;
          uint32_t res = d.residual ? residual_code(&d, &img, m_total, m0 + i, col) : 0;
          store(&img, d.c_addr + ((unsigned long long)(col >> 5) * m_total * 32 + (m0 + i) * 32 + (col & 31)) * eo,
                (unsigned)eo, epilogue(&d, &img, col, c[(size_t)i * w + j], d.residual, res));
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

      /* A tile that ran narrowed leaves its last column to a tail run, which starts on the column's
         32-bit staging word because the scratchpad masks whole words. The tail keeps the ATT of the
         run that passed. */
      if (done < w) {
        int one[MLD_CFG_WORDS];
        unsigned col = n0 + done, back = eo == 4 ? 0 : col % (4u / (unsigned)eo), g = back + 1;
        memcpy(one, cfg, sizeof one);
        one[MLD_CFG_W] = (int)g;
        for (k = 0; k < k_total; k++)
          for (j = 0; j < g; j++) b[(size_t)k * g + j] = b[(size_t)k * w + done - back + j];
        memcpy(saved, state, sizeof saved);
        action = run_tile(one, a, conv ? skip : NULL, k_absent, b, c, fin, vrd, state, pcols, &n.retries,
                          &n.transient, &n.repairs, &width_used, &attempt);
        if (action == MLD_MODEL_ACT_FATAL && fatal_beside) {
          memcpy(state, saved, sizeof saved);
          fatal_seen = 1;
          n0 += done + 1;
          continue;
        }
        if (action == MLD_MODEL_ACT_FATAL) {
          code = ERR_FATAL;
          break;
        }
        for (i = 0; i < mt; i++) {
          uint32_t res = d.residual ? residual_code(&d, &img, m_total, m0 + i, col) : 0;
          store(&img, d.c_addr + ((unsigned long long)(col >> 5) * m_total * 32 + (m0 + i) * 32 + (col & 31)) * eo,
                (unsigned)eo, epilogue(&d, &img, col, c[(size_t)i * g + back], d.residual, res));
        }
        done++;
      }
      n0 += done;
    }
  }

  if (fatal_seen && code == ERR_NONE) code = ERR_FATAL;
  free(a);
  free(skip);
  free(b);
  free(c);
  free(fin);
  free(k_absent);
  return close_job(&img, &d, code, ring, &n, state, m_tile, st);
}
