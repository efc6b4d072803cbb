/* Malindang-NPU reference model */
#include "mld_model.h"

#include <float.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CANON_NAN 0x7FC00000u
#define EXP_FIELD 0x1FFu

/* Bit views */
static uint32_t f2u(float x) {
  uint32_t u;
  memcpy(&u, &x, 4);
  return u;
}

static float u2f(uint32_t u) {
  float x;
  memcpy(&x, &u, 4);
  return x;
}

static float canon(float x) { return isnan(x) ? u2f(CANON_NAN) : x; }

static int popcount64(uint64_t x) {
  int n = 0;
  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

/* Storage decode */
float mld_model_decode(int fmt, unsigned int code) {
  int sign, exponent, mantissa;
  float value;

  switch (fmt) {
    case MLD_MODEL_FMT_INT8:
      return (float)(int8_t)(code & 0xFF);

    case MLD_MODEL_FMT_E4M3:
      sign = (code >> 7) & 1;
      exponent = (code >> 3) & 0xF;
      mantissa = code & 7;
      if (exponent == 15 && mantissa == 7) return u2f(CANON_NAN);
      if (exponent == 0)
        value = ldexpf((float)mantissa, -9);
      else
        value = ldexpf((float)(8 + mantissa), exponent - 10);
      return sign ? -value : value;

    case MLD_MODEL_FMT_E5M2:
      sign = (code >> 7) & 1;
      exponent = (code >> 2) & 0x1F;
      mantissa = code & 3;
      if (exponent == 31) return mantissa ? u2f(CANON_NAN) : (sign ? -INFINITY : INFINITY);
      if (exponent == 0)
        value = ldexpf((float)mantissa, -16);
      else
        value = ldexpf((float)(4 + mantissa), exponent - 17);
      return sign ? -value : value;

    default:
      return canon(u2f((code & 0xFFFFu) << 16));
  }
}

/* Round a finite value to a binary format with p significand bits */
static double round_format(double x, int precision, int emin, double max_finite, int *overflow) {
  int e;
  double quantum, r;

  *overflow = 0;
  if (x == 0.0) return x;
  frexp(x, &e);
  e -= 1;
  if (e < emin) e = emin;
  quantum = ldexp(1.0, e - (precision - 1));
  r = nearbyint(x / quantum) * quantum;
  if (fabs(r) > max_finite) {
    *overflow = 1;
    r = copysign(max_finite, x);
  }
  return r;
}

/* Output encode with round to nearest even and saturation */
unsigned int mld_model_encode(int ofmt, float value) {
  int overflow, e;
  unsigned sign = signbit(value) ? 1u : 0u;
  double r, m;

  switch (ofmt) {
    case MLD_MODEL_OFMT_E4M3:
      if (isnan(value)) return 0x7F;
      if (isinf(value)) return (sign << 7) | 0x7E;
      r = fabs(round_format(value, 4, -6, 448.0, &overflow));
      if (r == 0.0) return sign << 7;
      frexp(r, &e);
      e -= 1;
      if (e < -6) return (sign << 7) | (unsigned)(r * 512.0);
      m = ldexp(r, 3 - e) - 8.0;
      return (sign << 7) | ((unsigned)(e + 7) << 3) | (unsigned)m;

    case MLD_MODEL_OFMT_E5M2:
      if (isnan(value)) return 0x7E;
      if (isinf(value)) return (sign << 7) | 0x7C;
      r = fabs(round_format(value, 3, -14, 57344.0, &overflow));
      if (r == 0.0) return sign << 7;
      frexp(r, &e);
      e -= 1;
      if (e < -14) return (sign << 7) | (unsigned)(r * 65536.0);
      m = ldexp(r, 2 - e) - 4.0;
      return (sign << 7) | ((unsigned)(e + 15) << 2) | (unsigned)m;

    case MLD_MODEL_OFMT_BF16:
      if (isnan(value)) return 0x7FC0;
      if (isinf(value)) return sign ? 0xFF80 : 0x7F80;
      r = round_format(value, 8, -126, ldexp(255.0, 120), &overflow);
      return f2u((float)r) >> 16 | (sign << 15);

    case MLD_MODEL_OFMT_FP32:
      return f2u(canon(value));

    default:
      if (isnan(value)) return 0;
      r = nearbyint(value);
      if (r > 127.0) r = 127.0;
      if (r < -128.0) r = -128.0;
      return (unsigned)((int)r & 0xFF);
  }
}

/* Narrow operand: {skip, nan, inf, sign, exp[8:0], sig[7:0]}, value sig * 2^(exp-160) */
unsigned int mld_model_unpack(int fmt, unsigned int code) {
  unsigned sign, exponent, mantissa, sig, e;

  switch (fmt) {
    case MLD_MODEL_FMT_INT8:
      return code & 0xFF;

    case MLD_MODEL_FMT_E4M3:
      sign = (code >> 7) & 1;
      e = (code >> 3) & 0xF;
      mantissa = code & 7;
      if (e == 15 && mantissa == 7) return (1u << 19) | (sign << 17);
      sig = (e ? 8 + mantissa : mantissa) << 4;
      exponent = (e ? e : 1) + 146;
      return (sign << 17) | (exponent << 8) | sig;

    case MLD_MODEL_FMT_E5M2:
      sign = (code >> 7) & 1;
      e = (code >> 2) & 0x1F;
      mantissa = code & 3;
      if (e == 31) return (mantissa ? (1u << 19) : (1u << 18)) | (sign << 17);
      sig = (e ? 4 + mantissa : mantissa) << 5;
      exponent = (e ? e : 1) + 138;
      return (sign << 17) | (exponent << 8) | sig;

    default:
      sign = (code >> 15) & 1;
      e = (code >> 7) & 0xFF;
      mantissa = code & 0x7F;
      if (e == 255) return (mantissa ? (1u << 19) : (1u << 18)) | (sign << 17);
      sig = e ? 128 + mantissa : mantissa;
      exponent = (e ? e : 1) + 26;
      return (sign << 17) | (exponent << 8) | sig;
  }
}

/* Narrow to wide operand */
unsigned long long mld_model_widen(unsigned int op) {
  unsigned long long flags = (op >> 17) & 0xF;
  unsigned long long exponent = (op >> 8) & EXP_FIELD;
  unsigned long long sig = (unsigned long long)(op & 0xFF) << 16;
  return (flags << 33) | (exponent << 24) | sig;
}

/* Value of a narrow FP operand */
float mld_model_op_value(unsigned int op) {
  float value;

  if (op & (1u << 19)) return u2f(CANON_NAN);
  if (op & (1u << 18)) return (op & (1u << 17)) ? -INFINITY : INFINITY;
  value = ldexpf((float)(op & 0xFF), (int)((op >> 8) & EXP_FIELD) - 160);
  return (op & (1u << 17)) ? -value : value;
}

/* Wide operand from an FP32 value or a signed 16-bit integer */
static unsigned long long wide_from_float(float x) {
  uint32_t u = f2u(x);
  unsigned long long sign = u >> 31, e = (u >> 23) & 0xFF, frac = u & 0x7FFFFF;

  if (isnan(x)) return 1ull << 35;
  if (isinf(x)) return (1ull << 34) | (sign << 33);
  if (e == 0) return (sign << 33) | (27ull << 24) | frac;
  return (sign << 33) | ((e + 26) << 24) | (frac | 0x800000);
}

static unsigned long long wide_from_int(int32_t x) { return (unsigned long long)(x & 0xFFFFFF); }

/* Fused multiply-add, one rounding to FP32 */
float mld_model_fma(float a, float b, float c) { return canon(fmaf(a, b, c)); }

unsigned int mld_model_fma_bits(unsigned int a, unsigned int b, unsigned int c) {
  return f2u(mld_model_fma(u2f(a), u2f(b), u2f(c)));
}

static float add_rne(float a, float b) { return canon(a + b); }

/*
 * Add rounded toward +infinity. The round-to-nearest sum and its exact error
 * (two-sum) give the upward result without touching the FPU rounding mode,
 * so the compiler cannot fold it away and the caller's mode is irrelevant.
 */
float mld_model_add_up(float a, float b) {
  volatile float s = a + b;
  float bv, err;

  if (!isfinite(s)) return canon(s);
  bv = s - a;
  err = (a - (s - bv)) + (b - bv);
  if (err > 0.0f) s = nextafterf(s, INFINITY);
  return s;
}

/* Keep the 8 leading significand bits, or round up to them */
static float trunc8(float x, int round_up) {
  uint32_t u = f2u(x), mag = u & 0x7FFFFFFF, drop_mask, lead;
  int e = (int)(mag >> 23);

  if (mag == 0 || e == 255) return x;
  if (e > 0) {
    drop_mask = 0xFFFF;
  } else {
    lead = 31 - (uint32_t)__builtin_clz(mag);
    drop_mask = lead >= 8 ? (1u << (lead - 7)) - 1 : 0;
  }
  if (round_up && (mag & drop_mask)) return u2f((u & ~drop_mask) + drop_mask + 1);
  return u2f(u & ~drop_mask);
}

float mld_model_round_up8(float x) { return trunc8(x, 1); }

/* FP check digits */
void mld_model_digits(float s, float *d) {
  if (!isfinite(s)) {
    d[0] = s;
    d[1] = 0.0f;
    d[2] = 0.0f;
    return;
  }
  d[0] = trunc8(s, 0);
  d[1] = trunc8(s - d[0], 0);
  d[2] = (s - d[0]) - d[1];
}

/* Interleaved sums */
static float sum4(const float *x, int count, int stride, int round_up) {
  float lane[4] = {0.0f, 0.0f, 0.0f, 0.0f};
  int i;

  for (i = 0; i < count; i++) {
    float v = x[(size_t)i * stride];
    lane[i & 3] = round_up ? mld_model_add_up(lane[i & 3], v) : add_rne(lane[i & 3], v);
  }
  if (round_up) return mld_model_add_up(mld_model_add_up(lane[0], lane[1]), mld_model_add_up(lane[2], lane[3]));
  return add_rne(add_rne(lane[0], lane[1]), add_rne(lane[2], lane[3]));
}

/* Threshold */
void mld_model_threshold(int k_len, int m_rows, int rule, unsigned int *kappa, unsigned int *nterm) {
  mld_model_threshold_rows(k_len, m_rows, 32, rule, kappa, nterm);
}

void mld_model_threshold_rows(int k_len, int m_rows, int rows, int rule, unsigned int *kappa,
                              unsigned int *nterm) {
  unsigned passes = (unsigned)(k_len + rows - 1) / (unsigned)rows;
  unsigned depth = m_rows > 32 ? (unsigned)m_rows : 32u;
  unsigned base = 4u * ((unsigned)k_len + passes) + 2u * ((depth + 3u) >> 2) + 8u;

  *kappa = base + (base >> 4) + 1u;
  *nterm = base;
  if (rule == MLD_MODEL_NRULE_SUBNORMAL) *nterm = base + (((unsigned)k_len * (depth + 3u) + 1u) >> 1);
}

/*
 * FP check. Returns 0 pass, 1 fail, 2 not evaluable. Both sides are held as
 * exact double-double values (two-sum) so the comparison does not round.
 */
static void two_sum(double a, double b, double *hi, double *lo) {
  volatile double s = a + b;
  double bv = s - a;
  *hi = s;
  *lo = (a - (s - bv)) + (b - bv);
}

int mld_model_fp_check(float x, float y, float mag, unsigned int kappa, unsigned int nterm,
                       int one_sided) {
  double diff_hi, diff_lo, thr_hi, thr_lo, e1, e2;

  if (!isfinite(x) || !isfinite(y) || !isfinite(mag)) return 2;
  two_sum((double)kappa * ldexp((double)fabsf(mag), -24), ldexp((double)nterm, -149), &thr_hi, &thr_lo);
  if (thr_hi > (double)FLT_MAX) return 2;
  two_sum((double)x, -(double)y, &diff_hi, &diff_lo);
  if (!one_sided && (diff_hi < 0.0 || (diff_hi == 0.0 && diff_lo < 0.0))) {
    diff_hi = -diff_hi;
    diff_lo = -diff_lo;
  }

  /* Compare hi parts first; close values differ exactly (Sterbenz) */
  if (diff_hi > 2.0 * thr_hi || diff_hi < 0.5 * thr_hi) {
    e1 = diff_hi - thr_hi;
    if (e1 != 0.0) return e1 > 0.0;
  }
  e1 = diff_hi - thr_hi;
  e2 = diff_lo - thr_lo;
  return (e1 + e2) > 0.0;
}

/* Tile map: in-order assignment of the enabled logical columns */
int mld_model_map(int dcols, unsigned long long fmap, unsigned long long wit, int *role, int *logical,
                  int *sel) {
  int pcols = dcols + 3, p, index, count, width, offset;
  int order[MLD_MODEL_MAX_PCOLS];
  int committed_logical[MLD_MODEL_MAX_PCOLS];
  unsigned long long excluded;
  int pass;

  /* Committed map first so that each witness knows its old logical column */
  for (pass = 0; pass < 2; pass++) {
    excluded = pass ? (fmap | wit) : fmap;
    if (popcount64(excluded) > 2) return -1;
    width = popcount64(excluded) == 2 ? dcols - 1 : dcols;
    count = 0;
    for (index = 0; index < width; index++) order[count++] = index;
    order[count++] = dcols;
    order[count++] = dcols + 1;

    index = 0;
    for (p = 0; p < pcols; p++) {
      int *out = pass ? logical : committed_logical;
      if ((excluded >> p) & 1) {
        out[p] = -1;
        if (pass) role[p] = MLD_MODEL_ROLE_OFF;
        continue;
      }
      if (index < count) {
        out[p] = order[index++];
        if (pass)
          role[p] = out[p] < dcols ? MLD_MODEL_ROLE_DATA
                    : out[p] == dcols ? MLD_MODEL_ROLE_CSUM : MLD_MODEL_ROLE_MAG;
      } else {
        out[p] = dcols + 1;
        if (pass) role[p] = MLD_MODEL_ROLE_MIR;
      }
    }
  }

  for (p = 0; p < pcols; p++) {
    if (((wit >> p) & 1) && !((fmap >> p) & 1)) {
      logical[p] = committed_logical[p];
      role[p] = MLD_MODEL_ROLE_WIT;
    }
  }

  /* Remap selects and the wide-column rule */
  for (p = 0; p < pcols; p++) {
    sel[p] = 0;
    if (logical[p] < 0) continue;
    offset = logical[p] - p;
    if (offset == 0)
      sel[p] = 0;
    else if (offset == -1)
      sel[p] = 1;
    else if (offset == -2)
      sel[p] = 2;
    else if (offset == 1 && (p == dcols - 1 || p == dcols))
      sel[p] = 3;
    else
      return -2;
    if ((role[p] == MLD_MODEL_ROLE_CSUM || role[p] == MLD_MODEL_ROLE_MAG) && p < dcols - 1) return -3;
  }
  return popcount64(fmap | wit) == 2 ? dcols - 1 : dcols;
}

/* Fault injection */
static mld_model_hook_t hook_fn;
static void *hook_ctx;
static int hook_col = -1;
static int stuck_col = -1, stuck_bit, stuck_value, stuck_attempts;

void mld_model_set_hook(mld_model_hook_t hook, void *ctx, int pcol) {
  hook_fn = hook;
  hook_ctx = ctx;
  hook_col = hook ? pcol : -1;
}

void mld_model_set_stuck(int pcol, int bit, int value, int attempts) {
  stuck_col = pcol;
  stuck_bit = bit;
  stuck_value = value;
  stuck_attempts = attempts;
}

void mld_model_clear_faults(void) {
  hook_fn = NULL;
  hook_col = -1;
  stuck_col = -1;
}

/* Tile workspace */
typedef struct {
  int rows, dcols, pcols, int_mode, m_rows, k_len, width, check_rows, attempt;
  int nchk, total_rows;
  int kind[MLD_MODEL_MAX_MT + MLD_MODEL_MAX_CHECK_ROWS];
  int role[MLD_MODEL_MAX_PCOLS], logical[MLD_MODEL_MAX_PCOLS], sel[MLD_MODEL_MAX_PCOLS];
  float *act;     /* total_rows x K activations */
  int32_t *act_int;
  float *wgt;     /* K x (dcols+2) weights by logical column */
  int32_t *wgt_int;
  unsigned char *skip_a; /* total_rows x K */
  const unsigned char *k_absent;
  uint32_t *fin;  /* total_rows x pcols */
  float wsum[MLD_MODEL_MAX_PCOLS], wabs[MLD_MODEL_MAX_PCOLS];
  int32_t wsum_int[MLD_MODEL_MAX_PCOLS], wabs_int[MLD_MODEL_MAX_PCOLS];
  int nonfinite;
} tile_t;

static int row_of_kind(const tile_t *t, int kind) {
  int r;
  for (r = t->m_rows; r < t->total_rows; r++)
    if (t->kind[r] == kind) return r;
  return -1;
}

/* Weight of logical column l at k, as loaded */
static float weight_fp(const tile_t *t, int k, int l) { return t->wgt[(size_t)k * (t->dcols + 2) + l]; }

static int weight_valid(const tile_t *t, int l) { return l >= t->dcols || l < t->width; }

/* Build check rows and weight sums (mld_cse) */
static void encode_checks(tile_t *t, const float *a, const int32_t *a_int) {
  int i, k, l, n = t->dcols + 2;
  /* The scratch rows hold a column of M_t or K values, or a row of the n check weights */
  size_t length = (size_t)(t->m_rows > t->k_len ? t->m_rows : t->k_len);
  if (length < (size_t)n) length = (size_t)n;
  float *column = (float *)malloc(sizeof(float) * length);
  float *absval = (float *)malloc(sizeof(float) * length);

  /* Per-k checksum and magnitude weights over logical data columns */
  for (k = 0; k < t->k_len; k++) {
    float *row = &t->wgt[(size_t)k * n];
    if (t->int_mode) {
      int32_t sum = 0, mag = 0;
      for (l = 0; l < t->width; l++) {
        sum += t->wgt_int[(size_t)k * n + l];
        mag += abs(t->wgt_int[(size_t)k * n + l]);
      }
      t->wgt_int[(size_t)k * n + t->dcols] = sum;
      t->wgt_int[(size_t)k * n + t->dcols + 1] = mag;
      row[t->dcols] = (float)sum;
      row[t->dcols + 1] = (float)mag;
    } else {
      for (l = 0; l < t->width; l++) absval[l] = fabsf(row[l]);
      row[t->dcols] = sum4(row, t->width, 1, 0);
      row[t->dcols + 1] = sum4(absval, t->width, 1, 1);
    }
  }

  /* Per-tile sums of the weights sent to each logical column */
  for (l = 0; l < n; l++) {
    if (!weight_valid(t, l)) {
      t->wsum[l] = 0.0f;
      t->wabs[l] = 0.0f;
      t->wsum_int[l] = 0;
      t->wabs_int[l] = 0;
      continue;
    }
    if (t->int_mode) {
      uint32_t sum = 0, mag = 0;
      for (k = 0; k < t->k_len; k++) {
        sum += (uint32_t)t->wgt_int[(size_t)k * n + l];
        mag += (uint32_t)abs(t->wgt_int[(size_t)k * n + l]);
      }
      t->wsum_int[l] = (int32_t)sum;
      t->wabs_int[l] = (int32_t)mag;
      t->wsum[l] = (float)sum;
      t->wabs[l] = 0.0f;
    } else {
      for (k = 0; k < t->k_len; k++) {
        column[k] = weight_fp(t, k, l);
        absval[k] = fabsf(column[k]);
      }
      t->wsum[l] = sum4(column, t->k_len, 1, 0);
      t->wabs[l] = sum4(absval, t->k_len, 1, 1);
    }
  }

  /* Non-finite operands among the valid elements */
  t->nonfinite = 0;
  if (!t->int_mode) {
    for (i = 0; i < t->m_rows * t->k_len; i++)
      if (!t->skip_a[i] && !isfinite(a[i])) t->nonfinite = 1;
    for (k = 0; k < t->k_len; k++)
      for (l = 0; l < t->width; l++)
        if (!isfinite(weight_fp(t, k, l))) t->nonfinite = 1;
  }

  /* Check row activations per k */
  for (k = 0; k < t->k_len; k++) {
    int count = 0;
    for (i = 0; i < t->m_rows; i++) {
      if (t->skip_a[(size_t)i * t->k_len + k]) continue;
      if (t->int_mode) {
        column[count] = (float)a_int[(size_t)i * t->k_len + k];
      } else {
        column[count] = a[(size_t)i * t->k_len + k];
      }
      absval[count] = fabsf(column[count]);
      count++;
    }
    for (i = t->m_rows; i < t->total_rows; i++)
      t->skip_a[(size_t)i * t->k_len + k] = t->k_absent && t->k_absent[k] ? 1 : 0;

    if (t->int_mode) {
      int32_t s = 0, lo;
      for (i = 0; i < count; i++) s += (int32_t)column[i];
      lo = (int8_t)(s & 0xFF);
      t->act_int[(size_t)row_of_kind(t, MLD_MODEL_RK_DIG0) * t->k_len + k] = lo;
      t->act_int[(size_t)row_of_kind(t, MLD_MODEL_RK_DIG1) * t->k_len + k] = (s - lo) / 256;
      t->act_int[(size_t)row_of_kind(t, MLD_MODEL_RK_WCHK) * t->k_len + k] = 1;
      t->act_int[(size_t)row_of_kind(t, MLD_MODEL_RK_WABS) * t->k_len + k] = 1;
    } else {
      float d[3];
      float s = sum4(column, count, 1, 0);
      mld_model_digits(s, d);
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_DIG0) * t->k_len + k] = d[0];
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_DIG1) * t->k_len + k] = d[1];
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_DIG2) * t->k_len + k] = d[2];
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_MAG) * t->k_len + k] =
          mld_model_round_up8(sum4(absval, count, 1, 1));
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_WCHK) * t->k_len + k] = 1.0f;
      t->act[(size_t)row_of_kind(t, MLD_MODEL_RK_WABS) * t->k_len + k] = 1.0f;
    }
  }
  free(column);
  free(absval);
}

/* Narrow operand of an activation value for the hook */
static unsigned int op_from_float(float x) {
  uint32_t u = f2u(x);
  unsigned sign = u >> 31;
  int e;
  float m;

  if (isnan(x)) return 1u << 19;
  if (isinf(x)) return (1u << 18) | (sign << 17);
  if (x == 0.0f) return sign << 17;
  m = frexpf(fabsf(x), &e);
  return (sign << 17) | ((unsigned)(e - 8 + 160) << 8) | (unsigned)ldexpf(m, 8);
}

/* Array and accumulator (mld_pea, mld_acc) */
static void run_array(tile_t *t) {
  int p, r, s, k, passes = (t->k_len + t->rows - 1) / t->rows, n = t->dcols + 2;
  int nrows = t->total_rows;
  uint32_t *pass_out = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)nrows);
  unsigned int *hook_act = (unsigned int *)malloc(sizeof(unsigned int) * (size_t)nrows * t->rows);
  unsigned long long *hook_wgt = (unsigned long long *)malloc(sizeof(unsigned long long) * (size_t)t->rows);

  for (p = 0; p < t->pcols; p++) {
    int l = t->logical[p];
    int mag_col = l == t->dcols + 1;
    if (t->role[p] == MLD_MODEL_ROLE_OFF || l < 0) {
      for (r = 0; r < nrows; r++) t->fin[(size_t)r * t->pcols + p] = 0;
      continue;
    }

    for (s = 0; s < passes; s++) {
      int k0 = s * t->rows, k1 = k0 + t->rows > t->k_len ? t->k_len : k0 + t->rows;
      for (r = 0; r < nrows; r++) {
        int mag_row = t->kind[r] == MLD_MODEL_RK_MAG || t->kind[r] == MLD_MODEL_RK_WABS;
        if (t->int_mode) {
          uint32_t acc = 0;
          for (k = k0; k < k1; k++) {
            int32_t av = t->act_int[(size_t)r * t->k_len + k], wv = t->wgt_int[(size_t)k * n + l];
            if (t->skip_a[(size_t)r * t->k_len + k] || !weight_valid(t, l)) continue;
            if (mag_col) av = abs(av);
            if (mag_row) wv = abs(wv);
            acc += (uint32_t)(av * wv);
          }
          pass_out[r] = acc;
        } else {
          float acc = 0.0f;
          for (k = k0; k < k1; k++) {
            float av = t->act[(size_t)r * t->k_len + k], wv = weight_fp(t, k, l);
            if (t->skip_a[(size_t)r * t->k_len + k] || !weight_valid(t, l)) continue;
            if (mag_col) av = fabsf(av);
            if (mag_row) wv = fabsf(wv);
            acc = mld_model_fma(av, wv, acc);
          }
          pass_out[r] = f2u(acc);
        }
      }

      /* Substitute the faulty column's pass results */
      if (p == stuck_col && ((stuck_attempts >> (t->attempt < 8 ? t->attempt : 7)) & 1)) {
        for (r = 0; r < nrows; r++)
          pass_out[r] = stuck_value ? pass_out[r] | (1u << stuck_bit) : pass_out[r] & ~(1u << stuck_bit);
      }
      if (hook_fn && p == hook_col) {
        for (r = 0; r < nrows; r++)
          for (k = 0; k < t->rows; k++) {
            int kk = k0 + k;
            unsigned op = 1u << 20;
            if (kk < k1 && !t->skip_a[(size_t)r * t->k_len + kk])
              op = t->int_mode ? (unsigned)(t->act_int[(size_t)r * t->k_len + kk] & 0xFF)
                               : op_from_float(t->act[(size_t)r * t->k_len + kk]);
            hook_act[(size_t)r * t->rows + k] = op;
          }
        for (k = 0; k < t->rows; k++) {
          int kk = k0 + k;
          if (kk >= k1 || !weight_valid(t, l))
            hook_wgt[k] = 1ull << 36;
          else
            hook_wgt[k] = t->int_mode ? wide_from_int(t->wgt_int[(size_t)kk * n + l])
                                      : wide_from_float(weight_fp(t, kk, l));
        }
        hook_fn(hook_ctx, p, s, t->attempt, nrows, t->rows, hook_act, hook_wgt, t->kind, pass_out);
      }

      /* Accumulate across passes */
      for (r = 0; r < nrows; r++) {
        uint32_t *cell = &t->fin[(size_t)r * t->pcols + p];
        if (s == 0)
          *cell = pass_out[r];
        else if (t->int_mode)
          *cell += pass_out[r];
        else
          *cell = f2u(add_rne(u2f(*cell), u2f(pass_out[r])));
      }
    }
  }
  free(pass_out);
  free(hook_act);
  free(hook_wgt);
}

/* Checker (mld_chk) */

/* Print a failing FP check of one column when MLD_MODEL_TRACE is set */
static void trace_check(const char *what, int p, float x, float y, float mag, unsigned kappa, unsigned nterm) {
  if (!getenv("MLD_MODEL_TRACE")) return;
  printf("[model] column %d: %s check fails, x %08x y %08x mag %08x kappa %u n %u\n", p, what, f2u(x), f2u(y),
         f2u(mag), kappa, nterm);
}

static int big_or_nonfinite(float x) { return !isfinite(x) || fabsf(x) >= 0x1p127f; }

static void check_tile(tile_t *t, int rule, unsigned int *vrd) {
  int p, r, i, pcols = t->pcols;
  int csum_p = -1, mag_p = -1;
  int fail[MLD_MODEL_MAX_PCOLS] = {0}, unevaluable[MLD_MODEL_MAX_PCOLS] = {0};
  int dig0 = row_of_kind(t, MLD_MODEL_RK_DIG0), dig1 = row_of_kind(t, MLD_MODEL_RK_DIG1);
  int dig2 = row_of_kind(t, MLD_MODEL_RK_DIG2), magrow = row_of_kind(t, MLD_MODEL_RK_MAG);
  int wchk = row_of_kind(t, MLD_MODEL_RK_WCHK), wabs_row = row_of_kind(t, MLD_MODEL_RK_WABS);
  int row_fail = 0, first_row = 0x1FF, exc_count = 0, nrole_fail = 0, cls;
  unsigned long long role_fail = 0, obs_fail = 0, obs_eval = 0;
  unsigned kappa = 0, nterm = 0;
  float *column = (float *)malloc(sizeof(float) * (size_t)(t->total_rows + pcols));
  const uint32_t *v = t->fin;

  memset(vrd, 0, sizeof(unsigned int) * MLD_VRD_WORDS);
  for (p = 0; p < pcols; p++) {
    if (t->role[p] == MLD_MODEL_ROLE_CSUM) csum_p = p;
    if (t->role[p] == MLD_MODEL_ROLE_MAG) mag_p = p;
  }
  if (!t->check_rows) {
    vrd[MLD_VRD_FIRST_ROW] = 0x1FF;
    free(column);
    return;
  }
  if (!t->int_mode) mld_model_threshold_rows(t->k_len, t->m_rows, t->rows, rule, &kappa, &nterm);

  /* Row checks on data, digit and weight check rows */
  for (r = 0; r < t->total_rows; r++) {
    int result, count = 0;
    if (t->kind[r] == MLD_MODEL_RK_MAG || t->kind[r] == MLD_MODEL_RK_WABS) continue;
    if (t->int_mode) {
      uint32_t sum = 0;
      for (p = 0; p < pcols; p++)
        if (t->role[p] == MLD_MODEL_ROLE_DATA) sum += v[(size_t)r * pcols + p];
      result = sum != v[(size_t)r * pcols + csum_p];
    } else {
      /* Data columns are summed in logical order, which is physical order */
      for (p = 0; p < pcols; p++)
        if (t->role[p] == MLD_MODEL_ROLE_DATA) column[count++] = u2f(v[(size_t)r * pcols + p]);
      result = mld_model_fp_check(sum4(column, count, 1, 0), u2f(v[(size_t)r * pcols + csum_p]),
                                  u2f(v[(size_t)r * pcols + mag_p]), kappa, nterm, 0);
    }
    if (result == 2) exc_count++;
    if (result == 1) {
      row_fail = 1;
      if (r < first_row) first_row = r;
    }
  }

  /* Column, corner and weight checks */
  for (p = 0; p < pcols; p++) {
    int l = t->logical[p], mag_type = l == t->dcols + 1, result;
    if (t->role[p] == MLD_MODEL_ROLE_OFF || l < 0) continue;

    if (t->int_mode) {
      if (!mag_type) {
        int64_t sum = 0, ref;
        for (i = 0; i < t->m_rows; i++) sum += (int32_t)v[(size_t)i * pcols + p];
        ref = 256 * (int64_t)(int32_t)v[(size_t)dig1 * pcols + p] + (int32_t)v[(size_t)dig0 * pcols + p];
        if (sum != ref) fail[p] = 1;
      }
      if (v[(size_t)wchk * pcols + p] != (uint32_t)t->wsum_int[l]) fail[p] = 1;
      if (v[(size_t)wabs_row * pcols + p] != (uint32_t)t->wabs_int[l]) fail[p] = 1;
      continue;
    }

    for (i = 0; i < t->m_rows; i++) column[i] = u2f(v[(size_t)i * pcols + p]);
    if (mag_type) {
      float s = sum4(column, t->m_rows, 1, 1), vm = u2f(v[(size_t)magrow * pcols + p]);
      result = mld_model_fp_check(s, vm, vm, kappa, nterm, 1);
      if (result == 1) trace_check("corner", p, s, vm, vm, kappa, nterm);
    } else {
      float y = add_rne(add_rne(u2f(v[(size_t)dig0 * pcols + p]), u2f(v[(size_t)dig1 * pcols + p])),
                        u2f(v[(size_t)dig2 * pcols + p]));
      float s = sum4(column, t->m_rows, 1, 0), vm = u2f(v[(size_t)magrow * pcols + p]);
      result = mld_model_fp_check(s, y, vm, kappa, nterm, 0);
      if (result == 1) trace_check("column", p, s, y, vm, kappa, nterm);
    }
    if (result == 1) fail[p] = 1;
    if (result == 2) unevaluable[p] = 1;

    result = mld_model_fp_check(u2f(v[(size_t)wchk * pcols + p]), t->wsum[l], t->wabs[l], kappa, nterm, 0);
    if (result == 1) trace_check("weight", p, u2f(v[(size_t)wchk * pcols + p]), t->wsum[l], t->wabs[l], kappa, nterm);
    if (result == 1) fail[p] = 1;
    if (result == 2) unevaluable[p] = 1;
    result = mld_model_fp_check(u2f(v[(size_t)wabs_row * pcols + p]), t->wabs[l], t->wabs[l], kappa, nterm, 0);
    if (result == 1)
      trace_check("magnitude weight", p, u2f(v[(size_t)wabs_row * pcols + p]), t->wabs[l], t->wabs[l], kappa, nterm);
    if (result == 1) fail[p] = 1;
    if (result == 2) unevaluable[p] = 1;

    /* A non-finite result that no operand or magnitude explains is a fault */
    for (r = 0; r < t->total_rows && !t->nonfinite; r++) {
      float x = u2f(v[(size_t)r * pcols + p]);
      int weight_row = t->kind[r] == MLD_MODEL_RK_WCHK || t->kind[r] == MLD_MODEL_RK_WABS;
      if (isfinite(x)) continue;
      if (big_or_nonfinite(u2f(v[(size_t)r * pcols + mag_p])) ||
          big_or_nonfinite(u2f(v[(size_t)magrow * pcols + p])))
        continue;
      if (weight_row && big_or_nonfinite(t->wabs[l])) continue;
      fail[p] = 1;
    }
  }

  /* Collect role and observer results */
  for (p = 0; p < pcols; p++) {
    int role = t->role[p];
    if (role == MLD_MODEL_ROLE_DATA || role == MLD_MODEL_ROLE_CSUM || role == MLD_MODEL_ROLE_MAG) {
      if (fail[p]) {
        role_fail |= 1ull << p;
        nrole_fail++;
      } else if (unevaluable[p]) {
        exc_count++;
      }
    } else if (role == MLD_MODEL_ROLE_MIR || role == MLD_MODEL_ROLE_WIT) {
      if (fail[p]) obs_fail |= 1ull << p;
      if (!unevaluable[p] || fail[p]) obs_eval |= 1ull << p;
      if (role == MLD_MODEL_ROLE_MIR && fail[p]) vrd[MLD_VRD_MIR_FAIL] = 1;
    }
  }

  /* Verdict class */
  if ((row_fail && nrole_fail == 0) || nrole_fail > 2)
    cls = MLD_MODEL_VC_UNLOC;
  else if (nrole_fail > 0)
    cls = MLD_MODEL_VC_LOCATED;
  else if (exc_count > 0)
    cls = MLD_MODEL_VC_DATAEXC;
  else
    cls = MLD_MODEL_VC_PASS;

  vrd[MLD_VRD_CLASS] = (unsigned)cls;
  vrd[MLD_VRD_ROLE_FAIL_LO] = (unsigned)role_fail;
  vrd[MLD_VRD_ROLE_FAIL_HI] = (unsigned)(role_fail >> 32);
  vrd[MLD_VRD_OBS_FAIL_LO] = (unsigned)obs_fail;
  vrd[MLD_VRD_OBS_FAIL_HI] = (unsigned)(obs_fail >> 32);
  vrd[MLD_VRD_OBS_EVAL_LO] = (unsigned)obs_eval;
  vrd[MLD_VRD_OBS_EVAL_HI] = (unsigned)(obs_eval >> 32);
  vrd[MLD_VRD_FIRST_ROW] = (unsigned)first_row;
  vrd[MLD_VRD_EXC_COUNT] = exc_count > 0xFFFF ? 0xFFFF : (unsigned)exc_count;
  vrd[MLD_VRD_KAPPA] = kappa;
  vrd[MLD_VRD_NTERM] = nterm;
  vrd[MLD_VRD_ROW_FAIL] = (unsigned)row_fail;
  vrd[MLD_VRD_NONFINITE] = (unsigned)t->nonfinite;
  free(column);
}

/* Tile entry point */
int mld_model_tile(const int *cfg, const unsigned short *a, const unsigned short *b, unsigned int *c,
                   unsigned int *fin, unsigned int *cse, unsigned int *verdict) {
  return mld_model_tile_masked(cfg, a, NULL, NULL, b, c, fin, cse, verdict);
}

int mld_model_tile_masked(const int *cfg, const unsigned short *a, const unsigned char *skip,
                          const unsigned char *k_absent, const unsigned short *b, unsigned int *c,
                          unsigned int *fin, unsigned int *cse, unsigned int *verdict) {
  tile_t t;
  int i, k, l, p, n, width;
  unsigned long long fmap = (unsigned)cfg[MLD_CFG_FMAP_LO] | ((unsigned long long)(unsigned)cfg[MLD_CFG_FMAP_HI] << 32);
  unsigned long long wit = (unsigned)cfg[MLD_CFG_WIT_LO] | ((unsigned long long)(unsigned)cfg[MLD_CFG_WIT_HI] << 32);
  unsigned int local_vrd[MLD_VRD_WORDS];
  float *a_val;
  int32_t *a_int;

  memset(&t, 0, sizeof t);
  t.rows = cfg[MLD_CFG_ROWS];
  t.dcols = cfg[MLD_CFG_DCOLS];
  t.pcols = t.dcols + 3;
  t.int_mode = cfg[MLD_CFG_FMTA] == MLD_MODEL_FMT_INT8;
  t.m_rows = cfg[MLD_CFG_MT];
  t.k_len = cfg[MLD_CFG_K];
  t.check_rows = cfg[MLD_CFG_CHKEN];
  t.attempt = cfg[MLD_CFG_ATT];
  if (t.rows < 1 || t.dcols < 2 || t.pcols > MLD_MODEL_MAX_PCOLS || t.m_rows < 1 || t.m_rows > MLD_MODEL_MAX_MT ||
      t.k_len < 1)
    return -1;
  if ((cfg[MLD_CFG_FMTA] == MLD_MODEL_FMT_INT8) != (cfg[MLD_CFG_FMTB] == MLD_MODEL_FMT_INT8)) return -1;

  width = mld_model_map(t.dcols, fmap, wit, t.role, t.logical, t.sel);
  if (width < 0) return -2;
  t.width = cfg[MLD_CFG_W] < width ? cfg[MLD_CFG_W] : width;
  if (t.width < 1) return -1;

  /* Row kinds */
  t.nchk = t.check_rows ? (t.int_mode ? 4 : 6) : 0;
  t.total_rows = t.m_rows + t.nchk;
  for (i = 0; i < t.m_rows; i++) t.kind[i] = MLD_MODEL_RK_DATA;
  if (t.check_rows) {
    i = t.m_rows;
    t.kind[i++] = MLD_MODEL_RK_DIG0;
    t.kind[i++] = MLD_MODEL_RK_DIG1;
    if (!t.int_mode) {
      t.kind[i++] = MLD_MODEL_RK_DIG2;
      t.kind[i++] = MLD_MODEL_RK_MAG;
    }
    t.kind[i++] = MLD_MODEL_RK_WCHK;
    t.kind[i++] = MLD_MODEL_RK_WABS;
  }

  /* Decode operands */
  n = t.dcols + 2;
  t.act = (float *)calloc((size_t)t.total_rows * t.k_len, sizeof(float));
  t.act_int = (int32_t *)calloc((size_t)t.total_rows * t.k_len, sizeof(int32_t));
  t.skip_a = (unsigned char *)calloc((size_t)t.total_rows * t.k_len, 1);
  t.wgt = (float *)calloc((size_t)t.k_len * n, sizeof(float));
  t.wgt_int = (int32_t *)calloc((size_t)t.k_len * n, sizeof(int32_t));
  t.fin = (uint32_t *)calloc((size_t)t.total_rows * t.pcols, sizeof(uint32_t));
  a_val = t.act;
  a_int = t.act_int;
  for (i = 0; i < t.m_rows; i++)
    for (k = 0; k < t.k_len; k++) {
      unsigned code = a[(size_t)i * t.k_len + k];
      a_val[(size_t)i * t.k_len + k] = mld_model_decode(cfg[MLD_CFG_FMTA], code);
      a_int[(size_t)i * t.k_len + k] = (int8_t)(code & 0xFF);
    }
  for (k = 0; k < t.k_len; k++)
    for (l = 0; l < t.width; l++) {
      unsigned code = b[(size_t)k * cfg[MLD_CFG_W] + l];
      t.wgt[(size_t)k * n + l] = mld_model_decode(cfg[MLD_CFG_FMTB], code);
      t.wgt_int[(size_t)k * n + l] = (int8_t)(code & 0xFF);
    }

  /* Apply the element masks; an absent k has no term in any row or sum */
  t.k_absent = k_absent;
  if (skip) memcpy(t.skip_a, skip, (size_t)t.m_rows * t.k_len);
  if (k_absent)
    for (k = 0; k < t.k_len; k++) {
      if (!k_absent[k]) continue;
      for (i = 0; i < t.total_rows; i++) t.skip_a[(size_t)i * t.k_len + k] = 1;
      for (l = 0; l < n; l++) {
        t.wgt[(size_t)k * n + l] = 0.0f;
        t.wgt_int[(size_t)k * n + l] = 0;
      }
    }

  /* Encode, compute, check */
  if (t.check_rows)
    encode_checks(&t, a_val, a_int);
  else {
    for (k = 0; k < t.k_len; k++) {
      float *row = &t.wgt[(size_t)k * n];
      float absval[MLD_MODEL_MAX_PCOLS];
      for (l = 0; l < t.width; l++) absval[l] = fabsf(row[l]);
      row[t.dcols] = t.int_mode ? 0.0f : sum4(row, t.width, 1, 0);
      row[t.dcols + 1] = t.int_mode ? 0.0f : sum4(absval, t.width, 1, 1);
    }
  }
  run_array(&t);
  check_tile(&t, cfg[MLD_CFG_NRULE], verdict ? verdict : local_vrd);

  /* Outputs through the output remap */
  if (c) {
    for (l = 0; l < t.width; l++) {
      int src = -1;
      for (p = 0; p < t.pcols; p++)
        if (t.role[p] == MLD_MODEL_ROLE_DATA && t.logical[p] == l) src = p;
      for (i = 0; i < t.m_rows; i++) c[(size_t)i * cfg[MLD_CFG_W] + l] = src >= 0 ? t.fin[(size_t)i * t.pcols + src] : 0;
    }
  }
  if (fin) memcpy(fin, t.fin, sizeof(uint32_t) * (size_t)t.total_rows * t.pcols);
  if (cse) {
    for (l = 0; l < n; l++) {
      cse[l] = t.int_mode ? (uint32_t)t.wsum_int[l] : f2u(t.wsum[l]);
      cse[n + l] = t.int_mode ? (uint32_t)t.wabs_int[l] : f2u(t.wabs[l]);
    }
    cse[2 * n] = (unsigned)t.nonfinite;
  }

  free(t.act);
  free(t.act_int);
  free(t.skip_a);
  free(t.wgt);
  free(t.wgt_int);
  free(t.fin);
  return verdict ? (int)verdict[MLD_VRD_CLASS] : (int)local_vrd[MLD_VRD_CLASS];
}
