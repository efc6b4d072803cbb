/* False-alarm run on fault-free FP tiles */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "mld_model.h"

#define SETS 6

static const char *set_name[SETS] = {"(-1,1)", "(-100,100)", "cancelling columns", "tiny values",
                                     "negative B columns", "+-0.5 zero row sums"};

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double uniform(double lo, double hi) { return lo + (hi - lo) * (double)(next_random() >> 11) * 0x1p-53; }

static unsigned short code_of(int fmt, double value) { return (unsigned short)mld_model_encode(fmt, (float)value); }

/* Fill one tile of a set */
static void fill(int set, int fmt, int m_rows, int k_len, int width, unsigned short *a, unsigned short *b) {
  int i, k, j;
  double tiny_a = ldexp(1.0, -55 - (int)(next_random() % 10)), tiny_b = ldexp(1.0, -70 - (int)(next_random() % 10));

  for (i = 0; i < m_rows; i++)
    for (k = 0; k < k_len; k++) {
      double value;
      switch (set) {
        case 1: value = uniform(-100, 100); break;
        case 3: value = uniform(-1, 1) * tiny_a; break;
        default: value = uniform(-1, 1); break;
      }
      a[i * k_len + k] = code_of(fmt, value);
    }

  /* Mirror rows so that every column sum cancels, with one small leftover */
  if (set == 2) {
    for (i = 0; i + 1 < m_rows; i += 2)
      for (k = 0; k < k_len; k++) a[(i + 1) * k_len + k] = a[i * k_len + k] ^ (fmt == MLD_MODEL_FMT_BF16 ? 0x8000 : 0x80);
    for (k = 0; k < k_len; k++) a[k] = code_of(fmt, mld_model_decode(fmt, a[k]) + uniform(-1e-3, 1e-3));
  }

  for (k = 0; k < k_len; k++)
    for (j = 0; j < width; j++) {
      double value;
      switch (set) {
        case 1: value = uniform(-100, 100); break;
        case 3: value = uniform(-1, 1) * tiny_b; break;
        case 4: value = -uniform(0, 1); break;
        case 5: value = (j < width / 2) == ((next_random() >> 7) & 1) ? 0.5 : -0.5; break;
        default: value = uniform(-1, 1); break;
      }
      b[k * width + j] = code_of(fmt, value);
    }

  /* Pair weights so that each row of B sums to zero */
  if (set == 5)
    for (k = 0; k < k_len; k++)
      for (j = 0; j + width / 2 < width && j < width / 2; j++)
        b[k * width + j + width / 2] = b[k * width + j] ^ (fmt == MLD_MODEL_FMT_BF16 ? 0x8000 : 0x80);
}

int main(int argc, char **argv) {
  long tiles = argc > 1 ? atol(argv[1]) : 100000, t;
  long alarms[2][SETS] = {{0}}, exceptions[SETS] = {0}, per_set[SETS] = {0};
  int rule, set, fmt;
  int cfg[MLD_CFG_WORDS] = {0};
  unsigned int vrd[MLD_VRD_WORDS];
  unsigned short *a = (unsigned short *)malloc(sizeof(unsigned short) * 64 * 96), *b = (unsigned short *)malloc(sizeof(unsigned short) * 96 * 32);

  /* Keep progress visible when the output goes to a log */
  setvbuf(stdout, NULL, _IOLBF, 0);
  printf("false-alarm run: %ld fault-free FP tiles, ROWS 32, DCOLS 32\n", tiles);
  cfg[MLD_CFG_ROWS] = 32;
  cfg[MLD_CFG_DCOLS] = 32;
  cfg[MLD_CFG_CHKEN] = 1;
  for (t = 0; t < tiles; t++) {
    set = (int)(t % SETS);
    fmt = 1 + (int)((t / SETS) % 3);
    cfg[MLD_CFG_FMTA] = fmt;
    cfg[MLD_CFG_FMTB] = fmt;
    cfg[MLD_CFG_MT] = 30 + (int)(next_random() % 35);
    cfg[MLD_CFG_K] = 30 + (int)(next_random() % 67);
    cfg[MLD_CFG_W] = 32;
    fill(set, fmt, cfg[MLD_CFG_MT], cfg[MLD_CFG_K], 32, a, b);
    per_set[set]++;
    for (rule = 0; rule < 2; rule++) {
      int cls;
      cfg[MLD_CFG_NRULE] = rule;
      cls = mld_model_tile(cfg, a, b, NULL, NULL, NULL, vrd);
      if (cls == MLD_MODEL_VC_LOCATED || cls == MLD_MODEL_VC_UNLOC || cls < 0) alarms[rule][set]++;
      if (rule == MLD_MODEL_NRULE_SUBNORMAL && cls == MLD_MODEL_VC_DATAEXC) exceptions[set]++;
    }
    if ((t + 1) % 10000 == 0) printf("  %ld tiles\n", t + 1);
  }

  printf("%-22s %8s %14s %14s %12s\n", "set", "tiles", "alarms (n=b)", "alarms (spec)", "data exc");
  for (set = 0; set < SETS; set++)
    printf("%-22s %8ld %14ld %14ld %12ld\n", set_name[set], per_set[set], alarms[0][set], alarms[1][set],
           exceptions[set]);
  {
    long total = 0, base_total = 0;
    for (set = 0; set < SETS; set++) {
      total += alarms[1][set];
      base_total += alarms[0][set];
    }
    printf("false alarms: %ld with the specified threshold, %ld with n = b, target below %g\n", total, base_total,
           (double)tiles / 100000.0);
    free(a);
    free(b);
    if ((double)total >= (double)tiles / 100000.0 || tiles < 100000) {
      printf("TEST FAILED\n");
      return 1;
    }
  }
  printf("TEST PASSED\n");
  return 0;
}
