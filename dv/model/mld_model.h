/* Malindang-NPU reference model */
#ifndef MLD_MODEL_H
#define MLD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Operand and output formats */
#define MLD_MODEL_FMT_INT8 0
#define MLD_MODEL_FMT_E4M3 1
#define MLD_MODEL_FMT_E5M2 2
#define MLD_MODEL_FMT_BF16 3

#define MLD_MODEL_OFMT_INT8 0
#define MLD_MODEL_OFMT_E4M3 1
#define MLD_MODEL_OFMT_E5M2 2
#define MLD_MODEL_OFMT_BF16 3
#define MLD_MODEL_OFMT_INT32 4
#define MLD_MODEL_OFMT_FP32 5

/* Verdict classes */
#define MLD_MODEL_VC_PASS 0
#define MLD_MODEL_VC_DATAEXC 1
#define MLD_MODEL_VC_LOCATED 2
#define MLD_MODEL_VC_UNLOC 3

/* Column roles */
#define MLD_MODEL_ROLE_OFF 0
#define MLD_MODEL_ROLE_DATA 1
#define MLD_MODEL_ROLE_CSUM 2
#define MLD_MODEL_ROLE_MAG 3
#define MLD_MODEL_ROLE_MIR 4
#define MLD_MODEL_ROLE_WIT 5

/* Row kinds, also the order of check rows after the data rows */
#define MLD_MODEL_RK_DATA 0
#define MLD_MODEL_RK_DIG0 1
#define MLD_MODEL_RK_DIG1 2
#define MLD_MODEL_RK_DIG2 3
#define MLD_MODEL_RK_MAG 4
#define MLD_MODEL_RK_WCHK 5
#define MLD_MODEL_RK_WABS 6

/* Recovery actions */
#define MLD_MODEL_ACT_RELEASE 0
#define MLD_MODEL_ACT_RETRY 1
#define MLD_MODEL_ACT_FATAL 2

/* Rules for the n term of the FP threshold */
#define MLD_MODEL_NRULE_BASE 0
#define MLD_MODEL_NRULE_SUBNORMAL 1

/* Size limits */
#define MLD_MODEL_MAX_PCOLS 64
#define MLD_MODEL_MAX_MT 256
#define MLD_MODEL_MAX_CHECK_ROWS 6

/* Tile configuration words */
#define MLD_CFG_ROWS 0
#define MLD_CFG_DCOLS 1
#define MLD_CFG_FMTA 2
#define MLD_CFG_FMTB 3
#define MLD_CFG_MT 4
#define MLD_CFG_K 5
#define MLD_CFG_W 6
#define MLD_CFG_CHKEN 7
#define MLD_CFG_FMAP_LO 8
#define MLD_CFG_FMAP_HI 9
#define MLD_CFG_WIT_LO 10
#define MLD_CFG_WIT_HI 11
#define MLD_CFG_ATT 12
#define MLD_CFG_NRULE 13
#define MLD_CFG_WORDS 16

/* Verdict record words */
#define MLD_VRD_CLASS 0
#define MLD_VRD_ROLE_FAIL_LO 1
#define MLD_VRD_ROLE_FAIL_HI 2
#define MLD_VRD_OBS_FAIL_LO 3
#define MLD_VRD_OBS_FAIL_HI 4
#define MLD_VRD_OBS_EVAL_LO 5
#define MLD_VRD_OBS_EVAL_HI 6
#define MLD_VRD_FIRST_ROW 7
#define MLD_VRD_EXC_COUNT 8
#define MLD_VRD_KAPPA 9
#define MLD_VRD_NTERM 10
#define MLD_VRD_ROW_FAIL 11
#define MLD_VRD_NONFINITE 12
#define MLD_VRD_MIR_FAIL 13
#define MLD_VRD_WORDS 16

/* Job result words: 0 to 7 are the status record as written to memory */
#define MLD_ST_KAPPA 8
#define MLD_ST_NTERM 9
#define MLD_ST_TRANSIENT 10
#define MLD_ST_REPAIRS 11
#define MLD_ST_FATAL 12
#define MLD_ST_FMAP_LO 13
#define MLD_ST_FMAP_HI 14
#define MLD_ST_MT 15
#define MLD_ST_WORDS 16

/* Job build and run options */
#define MLD_JOB_ROWS 0
#define MLD_JOB_DCOLS 1
#define MLD_JOB_SPM_KIB 2
#define MLD_JOB_MT 3
#define MLD_JOB_RING_INDEX 4
#define MLD_JOB_FMAP_LO 5
#define MLD_JOB_FMAP_HI 6
#define MLD_JOB_NRULE 7
#define MLD_JOB_WORDS 8

/*
 * Column hook. It is called once per pass of a hooked physical column with
 * the pass's rows in accumulator order. act holds the narrow operand of
 * every lane (rows x ROWS, MLD_OP layout), wgt the wide weight of every
 * lane (MLD_WOP layout), kind the row kind of each row. out holds the
 * fault-free pass results (FP32 or INT32 bits) and may be overwritten.
 */
typedef void (*mld_model_hook_t)(void *ctx, int pcol, int pass, int attempt, int nrows, int lanes,
                                 const unsigned int *act, const unsigned long long *wgt,
                                 const int *kind, unsigned int *out);

/* Formats */
float mld_model_decode(int fmt, unsigned int code);
unsigned int mld_model_encode(int ofmt, float value);
unsigned int mld_model_unpack(int fmt, unsigned int code);
unsigned long long mld_model_widen(unsigned int op);
float mld_model_op_value(unsigned int op);
float mld_model_fma(float a, float b, float c);
unsigned int mld_model_fma_bits(unsigned int a, unsigned int b, unsigned int c);
float mld_model_add_up(float a, float b);
float mld_model_round_up8(float x);
void mld_model_digits(float s, float *d);

/* Threshold */
void mld_model_threshold(int k_len, int m_rows, int rule, unsigned int *kappa, unsigned int *nterm);
void mld_model_threshold_rows(int k_len, int m_rows, int rows, int rule, unsigned int *kappa,
                              unsigned int *nterm);
int mld_model_fp_check(float x, float y, float mag, unsigned int kappa, unsigned int nterm,
                       int one_sided);

/* Tile map */
int mld_model_map(int dcols, unsigned long long fmap, unsigned long long wit, int *role, int *logical,
                  int *sel);

/*
 * Tile. a and b are storage codes (M_t x K and K x W, row major). c receives
 * the logical outputs (M_t x W), fin the finished physical rows
 * ((M_t + check rows) x PCOLS), cse the weight sums (DCOLS+2), their
 * magnitudes (DCOLS+2) and the non-finite flag. Any output may be NULL.
 * Returns the verdict class.
 */
int mld_model_tile(const int *cfg, const unsigned short *a, const unsigned short *b, unsigned int *c,
                   unsigned int *fin, unsigned int *cse, unsigned int *verdict);

/*
 * Tile with element masks. skip (M_t x K, may be NULL) marks masked A
 * elements, k_absent (K, may be NULL) marks reduction indices that carry no
 * term in any row, check row or weight sum (padded input channels).
 */
int mld_model_tile_masked(const int *cfg, const unsigned short *a, const unsigned char *skip,
                          const unsigned char *k_absent, const unsigned short *b, unsigned int *c,
                          unsigned int *fin, unsigned int *cse, unsigned int *verdict);

/*
 * Stuck bit on one lane of the window stream (lane within the tile, bit of
 * the wide operand), for depthwise convolution and pooling. lane -1 clears it.
 */
void mld_model_set_lane_fault(int lane, int bit, int value);

/* Fault injection on one physical column */
void mld_model_set_hook(mld_model_hook_t hook, void *ctx, int pcol);
void mld_model_set_stuck(int pcol, int bit, int value, int attempts);
void mld_model_clear_faults(void);

/* Leave fatal tiles unwritten and run the job's other tiles, for the tiles that a FATAL job may release */
void mld_model_set_fatal_beside(int on);

/*
 * Recovery. state (at least 10 words) holds the committed fault map (words 0,
 * 1), the mirror failure streak (2), the provisional witness set (3, 4), the
 * columns of a third-column witness run (5, 6), the columns of a narrowing
 * witness run (7, 8) and a flag for a plain retry of an unlocated failure (9)
 * between calls.
 * Returns the action and sets next (witness set lo, hi, commit lo, hi,
 * transient flag, ATT of the next run, narrowing witness set lo, hi).
 */
int mld_model_recover(int pcols, unsigned int *state, int attempt, const unsigned int *verdict,
                      unsigned int *next);

/* Descriptor */
unsigned int mld_model_crc32(const unsigned char *data, unsigned long long len);
int mld_model_validate(const unsigned char *desc, int spm_kib, int dcols);

/*
 * Job. Computes C (and the dump area when flagged) into the memory image
 * mem[0 .. mem_size) at bus address mem_base, writes the status record, and
 * fills st (MLD_ST_WORDS). opt holds MLD_JOB_* words. Returns the error code.
 */
int mld_model_job(const unsigned char *desc, unsigned long long desc_addr, unsigned char *mem,
                  unsigned long long mem_base, unsigned long long mem_size, const int *opt,
                  unsigned int *st);

#ifdef __cplusplus
}
#endif

#endif
