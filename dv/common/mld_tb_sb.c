// Job scoreboard on the model
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mld_model.h"

// Verilator builds these sources as C++
#ifdef __cplusplus
extern "C" {
#endif

uint8_t *tbmem_image(void);
uint8_t *tbmem_golden(void);
uint64_t tbmem_image_size(void);
void tbmem_region_add(long long lo, long long hi);
void tbmem_region_unchecked(long long lo, long long hi);

#define MAX_JOBS 64
#define ERR_FATAL 0x40
#define MAX_REPORT 12

typedef struct {
  int used;
  uint64_t desc_addr;
  uint64_t c_lo, c_hi;
  uint32_t m, n, k, obytes;
  uint64_t a_addr, b_addr;
  int int8_raw;
  uint64_t s_addr;
  uint64_t d_lo, d_hi;
  int code;
  int status_written;
  uint8_t *c_before;
  uint8_t *c_clean;
  uint8_t *c_beside;
  uint8_t *d_before;
  unsigned int st[MLD_ST_WORDS];
} sb_job_t;

static sb_job_t jobs[MAX_JOBS];

// Stuck bit armed with sb_fault_stuck, so that it can be armed again after a fault-free run
static int stuck_armed, stuck_col, stuck_bit, stuck_value, hook_armed;

// Regions of every job since the start, for naming mismatches
#define MAX_NAMED 2048
static uint64_t named_lo[MAX_NAMED], named_hi[MAX_NAMED];
static const char *named_kind[MAX_NAMED];
static int named_count;

static void name_region(uint64_t lo, uint64_t hi, const char *kind) {
  if (named_count == MAX_NAMED || hi <= lo) return;
  named_lo[named_count] = lo;
  named_hi[named_count] = hi;
  named_kind[named_count] = kind;
  named_count++;
}

static uint32_t word_at(const uint8_t *image, uint64_t addr) {
  return (uint32_t)image[addr] | (uint32_t)image[addr + 1] << 8 | (uint32_t)image[addr + 2] << 16 |
         (uint32_t)image[addr + 3] << 24;
}

static uint64_t addr_at(const uint8_t *desc, int word) {
  return (uint64_t)word_at(desc, 4 * word) | (uint64_t)(word_at(desc, 4 * word + 4) & 0xFF) << 32;
}

static int fmt_bytes(int ofmt) {
  if (ofmt == MLD_MODEL_OFMT_BF16) return 2;
  if (ofmt == MLD_MODEL_OFMT_INT32 || ofmt == MLD_MODEL_OFMT_FP32) return 4;
  return 1;
}

// Run the model on the expected image and record the regions it may write
int sb_submit(long long desc_addr, int ring_index, int rows, int dcols, int spm_kib, int m_tile,
              int fmap_lo, int fmap_hi) {
  uint8_t *golden = tbmem_golden();
  uint64_t size = tbmem_image_size();
  uint8_t desc[128];
  int opt[MLD_JOB_WORDS] = {0};
  int handle = -1;

  for (int j = 0; j < MAX_JOBS; j++)
    if (!jobs[j].used) {
      handle = j;
      break;
    }
  if (handle < 0) {
    fprintf(stderr, "[sb] job table full\n");
    return -1;
  }
  if ((uint64_t)desc_addr + 128 > size) {
    fprintf(stderr, "[sb] descriptor 0x%llx outside memory\n", desc_addr);
    return -1;
  }
  memcpy(desc, golden + desc_addr, 128);

  sb_job_t *job = &jobs[handle];
  memset(job, 0, sizeof(*job));
  job->used = 1;
  job->desc_addr = (uint64_t)desc_addr;

  uint32_t w0 = word_at(desc, 0);
  uint32_t w1 = word_at(desc, 4);
  uint32_t m = w1 & 0xFFFF, n = w1 >> 16;
  int ofmt = (w0 >> 12) & 7;
  job->c_lo = addr_at(desc, 8);
  job->c_hi = job->c_lo + (uint64_t)((n + 31) / 32) * m * 32 * fmt_bytes(ofmt);
  job->m = m;
  job->n = n;
  job->obytes = (uint32_t)fmt_bytes(ofmt);
  job->k = word_at(desc, 8) & 0xFFFF;
  job->a_addr = addr_at(desc, 4);
  job->b_addr = addr_at(desc, 6);
  job->int8_raw = ofmt == MLD_MODEL_OFMT_INT32 && ((w0 >> 8) & 15) == 0;
  job->s_addr = addr_at(desc, 12);
  job->d_lo = addr_at(desc, 14);
  job->d_hi = job->d_lo;

  // Keep a copy to find the dump extent afterwards
  uint8_t *before = (uint8_t *)malloc(size);
  memcpy(before, golden, size);

  opt[MLD_JOB_ROWS] = rows;
  opt[MLD_JOB_DCOLS] = dcols;
  opt[MLD_JOB_SPM_KIB] = spm_kib;
  opt[MLD_JOB_MT] = m_tile;
  opt[MLD_JOB_RING_INDEX] = ring_index;
  opt[MLD_JOB_FMAP_LO] = fmap_lo;
  opt[MLD_JOB_FMAP_HI] = fmap_hi;
  opt[MLD_JOB_NRULE] = MLD_MODEL_NRULE_SUBNORMAL;
  job->code = mld_model_job(desc, (unsigned long long)desc_addr, golden, 0, size, opt, job->st);

  // Bytes the model wrote outside C and the status record belong to the dump
  for (uint64_t a = 0; a < size; a++) {
    if (golden[a] == before[a]) continue;
    if (a >= job->c_lo && a < job->c_hi) continue;
    if (a >= job->s_addr && a < job->s_addr + 32) continue;
    if (a < job->d_lo) {
      fprintf(stderr, "[sb] model wrote 0x%llx outside the job's regions\n", (unsigned long long)a);
      continue;
    }
    if (a + 1 > job->d_hi) job->d_hi = a + 1;
  }

  // Register a window job's whole output tensor, because an output byte that already holds its result is
  // left unchanged by the model but still written by the engine
  int opcode = w0 & 0xFF;
  if (opcode >= 0x02 && opcode <= 0x05 && job->code == 0 && job->d_lo == addr_at(desc, 8)) {
    uint32_t size_hw = word_at(desc, 88), chans = word_at(desc, 92);
    uint32_t geo = word_at(desc, 96), pads = word_at(desc, 100);
    int h = size_hw & 0xFFFF, w = size_hw >> 16;
    int kh = geo & 15, kw = (geo >> 4) & 15, sh = (geo >> 8) & 15, sw = (geo >> 12) & 15;
    int dh = (geo >> 16) & 15, dw = (geo >> 20) & 15;
    int pt = pads & 255, pb = (pads >> 8) & 255, pl = (pads >> 16) & 255, pr = pads >> 24;
    uint64_t oh = (uint64_t)((h + pt + pb - dh * (kh - 1) - 1) / sh + 1);
    uint64_t ow = (uint64_t)((w + pl + pr - dw * (kw - 1) - 1) / sw + 1);
    uint64_t channels = opcode == 0x02 ? chans >> 16 : chans & 0xFFFF;
    uint64_t end = job->d_lo + (channels + 31) / 32 * oh * ow * 32 * (uint64_t)fmt_bytes(ofmt);
    if (end > job->d_hi) job->d_hi = end;
  }
  job->status_written = memcmp(before + job->s_addr, golden + job->s_addr, 32) != 0;
  job->c_before = (uint8_t *)malloc(job->c_hi - job->c_lo);
  memcpy(job->c_before, before + job->c_lo, job->c_hi - job->c_lo);
  job->d_hi = (job->d_hi + 31) & ~(uint64_t)31;
  if (job->d_hi > job->d_lo) {
    job->d_before = (uint8_t *)malloc(job->d_hi - job->d_lo);
    memcpy(job->d_before, before + job->d_lo, job->d_hi - job->d_lo);
  }

  // A FATAL job may still store tiles that passed while another tile was diagnosed, in any order, so keep
  // the fault-free C as a second allowed value. Only a plain stuck bit can be armed again afterwards.
  if (job->code == ERR_FATAL && job->c_hi > job->c_lo && !hook_armed) {
    unsigned int st[MLD_ST_WORDS];
    mld_model_clear_faults();
    job->c_clean = (uint8_t *)malloc(job->c_hi - job->c_lo);
    mld_model_job(desc, (unsigned long long)desc_addr, before, 0, size, opt, st);
    memcpy(job->c_clean, before + job->c_lo, job->c_hi - job->c_lo);
    if (stuck_armed) mld_model_set_stuck(stuck_col, stuck_bit, stuck_value, 0xFF);

    // A tile that passes beside the fatal one on the stuck column holds the stuck bit's error below the
    // check bound, so keep the tiles that pass with the fault as a third allowed value
    if (stuck_armed) {
      job->c_beside = (uint8_t *)malloc(job->c_hi - job->c_lo);
      mld_model_set_fatal_beside(1);
      mld_model_job(desc, (unsigned long long)desc_addr, before, 0, size, opt, st);
      mld_model_set_fatal_beside(0);
      memcpy(job->c_beside, before + job->c_lo, job->c_hi - job->c_lo);
    }
  }
  free(before);

  // Cross-check the model on INT8 jobs with raw output by a plain matrix product, plus the residual as a
  // 32-bit integer
  if (job->code == 0 && ofmt == MLD_MODEL_OFMT_INT32 && ((w0 >> 8) & 15) == 0) {
    uint64_t a_addr = addr_at(desc, 4), b_addr = addr_at(desc, 6);
    uint32_t k_len = word_at(desc, 8) & 0xFFFF;
    int residual = (w0 >> 22) & 1;
    uint64_t r_addr = addr_at(desc, 26);
    int wrong = 0;
    for (uint32_t i = 0; i < m; i++)
      for (uint32_t j = 0; j < n; j++) {
        uint64_t offset = (((uint64_t)(j / 32) * m + i) * 32 + j % 32) * 4;
        uint32_t sum = residual ? word_at(golden, r_addr + offset) : 0;
        for (uint32_t k = 0; k < k_len; k++) {
          int8_t a = (int8_t)golden[a_addr + ((uint64_t)(k / 32) * m + i) * 32 + k % 32];
          int8_t b = (int8_t)golden[b_addr + ((uint64_t)(j / 32) * k_len + k) * 32 + j % 32];
          sum += (uint32_t)(a * b);
        }
        if (word_at(golden, job->c_lo + offset) != sum) wrong++;
      }
    if (wrong) printf("[sb] MODEL DISAGREES with the plain INT8 product in %d elements\n", wrong);
  }

  name_region(job->c_lo, job->c_hi, "C");
  name_region(job->s_addr, job->s_addr + 32, "status");
  name_region(job->d_lo, job->d_hi, "dump");
  tbmem_region_add((long long)job->c_lo, (long long)job->c_hi);
  tbmem_region_add((long long)job->s_addr, (long long)job->s_addr + 32);
  if (job->d_hi > job->d_lo) tbmem_region_add((long long)job->d_lo, (long long)job->d_hi);
  if (job->c_clean) tbmem_region_unchecked((long long)job->c_lo, (long long)job->c_hi);
  return handle;
}

int sb_code(int handle) { return jobs[handle].code; }

int sb_st_word(int handle, int index) { return (int)jobs[handle].st[index]; }

long long sb_dump_bytes(int handle) { return (long long)(jobs[handle].d_hi - jobs[handle].d_lo); }

int sb_status_written(int handle) { return jobs[handle].status_written; }

void sb_release(int handle) {
  if (handle < 0 || handle >= MAX_JOBS) return;
  free(jobs[handle].c_before);
  free(jobs[handle].c_clean);
  free(jobs[handle].c_beside);
  free(jobs[handle].d_before);
  jobs[handle].c_before = NULL;
  jobs[handle].c_clean = NULL;
  jobs[handle].c_beside = NULL;
  jobs[handle].d_before = NULL;
  jobs[handle].used = 0;
}

// Count C bytes of an interrupted job that hold neither the old nor the expected value
int sb_partial_check(int handle) {
  sb_job_t *job = &jobs[handle];
  uint8_t *image = tbmem_image();
  uint8_t *golden = tbmem_golden();
  int bad = 0, written = 0, beside = 0;
  for (uint64_t a = job->c_lo; a < job->c_hi; a++) {
    uint8_t old = job->c_before[a - job->c_lo];
    if (image[a] != old) written++;
    if (image[a] == old || image[a] == golden[a]) continue;
    if (job->c_clean && image[a] == job->c_clean[a - job->c_lo]) continue;
    if (job->c_beside && image[a] == job->c_beside[a - job->c_lo]) {
      beside++;
      continue;
    }
    if (bad < MAX_REPORT)
      printf("[sb] MISMATCH C byte 0x%llx of an interrupted job: old 0x%02x, expected 0x%02x, seen 0x%02x\n",
             (unsigned long long)a, old, golden[a], image[a]);
    bad++;
  }
  printf("[sb] interrupted job: %d of %llu C bytes written\n", written,
         (unsigned long long)(job->c_hi - job->c_lo));
  if (beside)
    printf("[sb] interrupted job: %d C bytes hold the stuck bit's error of a tile that passed beside the fatal one\n",
           beside);
  return bad;
}

// Overwrite the expected status record words of a job that the model cannot predict
void sb_expect_status(int handle, int word, int value) {
  sb_job_t *job = &jobs[handle];
  uint8_t *golden = tbmem_golden();
  for (int b = 0; b < 4; b++) golden[job->s_addr + 4 * word + b] = ((uint32_t)value >> (8 * b)) & 0xFF;
}

// Undo the model's outputs for a job that the specification rejects
void sb_revert(int handle) {
  sb_job_t *job = &jobs[handle];
  uint8_t *golden = tbmem_golden();
  memcpy(golden + job->c_lo, job->c_before, job->c_hi - job->c_lo);
  if (job->d_before) memcpy(golden + job->d_lo, job->d_before, job->d_hi - job->d_lo);
}

// Accept the design's C and dump bytes for a job that ended with an error
void sb_accept_outputs(int handle, int status_from_word) {
  sb_job_t *job = &jobs[handle];
  uint8_t *image = tbmem_image();
  uint8_t *golden = tbmem_golden();
  memcpy(golden + job->c_lo, image + job->c_lo, job->c_hi - job->c_lo);
  if (job->d_hi > job->d_lo) memcpy(golden + job->d_lo, image + job->d_lo, job->d_hi - job->d_lo);
  if (status_from_word < 8)
    memcpy(golden + job->s_addr + 4 * status_from_word, image + job->s_addr + 4 * status_from_word,
           32 - 4 * status_from_word);
}

static const char *region_name(uint64_t addr) {
  for (int r = named_count - 1; r >= 0; r--)
    if (addr >= named_lo[r] && addr < named_hi[r]) return named_kind[r];
  return "outside";
}

// Compare the whole image with the expected one
int sb_compare(long long lo, long long hi, int quiet) {
  uint8_t *image = tbmem_image();
  uint8_t *golden = tbmem_golden();
  uint64_t size = tbmem_image_size();
  int mismatches = 0;
  if (hi < 0 || (uint64_t)hi > size) hi = (long long)size;
  for (uint64_t a = (uint64_t)lo; a < (uint64_t)hi; a++) {
    if (image[a] == golden[a]) continue;
    if (mismatches < MAX_REPORT && !quiet)
      printf("[sb] MISMATCH %s byte 0x%llx: expected 0x%02x, seen 0x%02x\n", region_name(a),
             (unsigned long long)a, golden[a], image[a]);
    mismatches++;
  }
  if (mismatches > MAX_REPORT && !quiet) printf("[sb] ... %d mismatching bytes in all\n", mismatches);
  return mismatches;
}

// Name the element of C that a byte belongs to
static void c_element(const sb_job_t *job, uint64_t addr, uint32_t *row, uint32_t *col) {
  uint64_t offset = addr - job->c_lo;
  uint64_t block_bytes = (uint64_t)job->m * 32 * job->obytes;
  uint64_t within = offset % block_bytes;
  *row = (uint32_t)(within / (32 * job->obytes));
  *col = (uint32_t)(offset / block_bytes * 32 + (within % (32 * job->obytes)) / job->obytes);
}

// Look for a pass that is missing or counted twice in a wrong INT8 result
static void explain_int8(const sb_job_t *job, uint32_t row, uint32_t col, uint32_t seen) {
  const uint8_t *golden = tbmem_golden();
  uint32_t total = 0, part[512] = {0};
  int rows = 8;
  for (uint32_t k = 0; k < job->k; k++) {
    int8_t a = (int8_t)golden[job->a_addr + ((uint64_t)(k / 32) * job->m + row) * 32 + k % 32];
    int8_t b = (int8_t)golden[job->b_addr + ((uint64_t)(col / 32) * job->k + k) * 32 + col % 32];
    part[(k / rows) % 512] += (uint32_t)(a * b);
    total += (uint32_t)(a * b);
  }
  for (uint32_t p = 0; p * rows < job->k; p++) {
    if (seen == total - part[p]) printf("[sb] note: C[%u][%u] equals the product without k %u..%u\n", row, col, p * rows, p * rows + rows - 1);
    if (seen == total + part[p]) printf("[sb] note: C[%u][%u] equals the product with k %u..%u twice\n", row, col, p * rows, p * rows + rows - 1);
  }
}

int sb_job_compare(int handle) {
  sb_job_t *job = &jobs[handle];
  uint8_t *image = tbmem_image();
  uint8_t *golden = tbmem_golden();
  int bad = 0;
  for (uint64_t a = job->c_lo; a < job->c_hi; a += job->obytes) {
    uint32_t row, col, expected = 0, seen = 0;
    if (!memcmp(image + a, golden + a, job->obytes)) continue;
    for (int b = (int)job->obytes - 1; b >= 0; b--) {
      expected = expected << 8 | golden[a + b];
      seen = seen << 8 | image[a + b];
    }
    c_element(job, a, &row, &col);
    if (bad == 0 && job->int8_raw && col < job->n) explain_int8(job, row, col, seen);
    if (bad < MAX_REPORT)
      printf("[sb] MISMATCH C[%u][%u]%s at 0x%llx: expected 0x%0*x, seen 0x%0*x\n", row, col,
             col >= job->n ? " (padding)" : "", (unsigned long long)a, 2 * job->obytes, expected,
             2 * job->obytes, seen);
    bad++;
  }
  if (bad > MAX_REPORT) printf("[sb] ... %d mismatching elements of C in all\n", bad);
  bad += sb_compare((long long)job->s_addr, (long long)job->s_addr + 32, 0);
  if (job->d_hi > job->d_lo) bad += sb_compare((long long)job->d_lo, (long long)job->d_hi, 0);
  return bad;
}

// Model helpers for directed expectations
int sb_crc32(long long addr, int bytes) {
  return (int)mld_model_crc32(tbmem_golden() + addr, (unsigned long long)bytes);
}

int sb_validate(long long addr, int spm_kib, int dcols) {
  return mld_model_validate(tbmem_golden() + addr, spm_kib, dcols);
}

// Fault injection in the model, mirroring the testbench's forces on the array results
static int flip_col = -1, flip_bit, flip_rows, flip_tiles, flip_tile;

static void flip_hook(void *ctx, int pcol, int pass, int attempt, int nrows, int lanes, const unsigned int *act,
                      const unsigned long long *wgt, const int *kind, unsigned int *out) {
  (void)ctx;
  (void)lanes;
  (void)act;
  (void)wgt;
  (void)kind;
  if (pcol != flip_col || attempt != 0 || pass != 0) return;
  flip_tiles++;
  if (flip_tiles != flip_tile + 1) return;
  for (int r = 0; r < nrows && r < flip_rows; r++) out[r] ^= 1u << flip_bit;
}

void sb_fault_stuck(int pcol, int bit, int value) {
  stuck_armed = 1;
  stuck_col = pcol;
  stuck_bit = bit;
  stuck_value = value;
  mld_model_set_stuck(pcol, bit, value, 0xFF);
}

// Stuck bit from one tile of the job on, for jobs whose tiles all use every data column
static int from_bit, from_value, from_tile, from_tiles_seen;

static void stuck_from_hook(void *ctx, int pcol, int pass, int attempt, int nrows, int lanes,
                            const unsigned int *act, const unsigned long long *wgt, const int *kind,
                            unsigned int *out) {
  (void)ctx;
  (void)pcol;
  (void)lanes;
  (void)act;
  (void)wgt;
  (void)kind;
  if (pass == 0 && attempt == 0) from_tiles_seen++;
  if (from_tiles_seen - 1 < from_tile) return;
  for (int r = 0; r < nrows; r++) out[r] = from_value ? out[r] | (1u << from_bit) : out[r] & ~(1u << from_bit);
}

void sb_fault_stuck_from(int pcol, int bit, int value, int first_tile) {
  from_bit = bit;
  from_value = value;
  from_tile = first_tile;
  from_tiles_seen = 0;
  hook_armed = 1;
  mld_model_set_hook(stuck_from_hook, NULL, pcol);
}

// Flip a bit in the first rows of the first pass of the job's first tile only
void sb_fault_flip(int pcol, int bit, int rows) {
  flip_col = pcol;
  flip_bit = bit;
  flip_rows = rows;
  flip_tiles = 0;
  flip_tile = 0;
  hook_armed = 1;
  mld_model_set_hook(flip_hook, NULL, pcol);
}

// Same flip in the first pass of tile index tile of the job
void sb_fault_flip_tile(int pcol, int bit, int rows, int tile) {
  sb_fault_flip(pcol, bit, rows);
  flip_tile = tile;
}

void sb_fault_clear(void) {
  flip_col = -1;
  stuck_armed = 0;
  hook_armed = 0;
  mld_model_clear_faults();
}

#ifdef __cplusplus
}
#endif
