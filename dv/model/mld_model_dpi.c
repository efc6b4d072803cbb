/* Reference model DPI wrappers */
#include "svdpi.h"

#include "mld_model.h"

/* Verilator compiles C sources as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int mld_model_job_dpi(const svOpenArrayHandle desc, long long desc_addr, const svOpenArrayHandle mem,
                      long long mem_base, const svOpenArrayHandle opt, const svOpenArrayHandle st) {
  return mld_model_job((const unsigned char *)svGetArrayPtr(desc), (unsigned long long)desc_addr,
                       (unsigned char *)svGetArrayPtr(mem), (unsigned long long)mem_base,
                       (unsigned long long)(svSize(mem, 1)), (const int *)svGetArrayPtr(opt),
                       (unsigned int *)svGetArrayPtr(st));
}

int mld_model_tile_dpi(const svOpenArrayHandle cfg, const svOpenArrayHandle a, const svOpenArrayHandle b,
                       const svOpenArrayHandle c, const svOpenArrayHandle fin, const svOpenArrayHandle cse,
                       const svOpenArrayHandle verdict) {
  return mld_model_tile((const int *)svGetArrayPtr(cfg), (const unsigned short *)svGetArrayPtr(a),
                        (const unsigned short *)svGetArrayPtr(b), (unsigned int *)svGetArrayPtr(c),
                        (unsigned int *)svGetArrayPtr(fin), (unsigned int *)svGetArrayPtr(cse),
                        (unsigned int *)svGetArrayPtr(verdict));
}

int mld_model_validate_dpi(const svOpenArrayHandle desc, int spm_kib, int dcols) {
  return mld_model_validate((const unsigned char *)svGetArrayPtr(desc), spm_kib, dcols);
}

int mld_model_crc32_dpi(const svOpenArrayHandle data, int len) {
  return (int)mld_model_crc32((const unsigned char *)svGetArrayPtr(data), (unsigned long long)len);
}

void mld_model_set_stuck_dpi(int pcol, int bit, int value, int attempts) {
  mld_model_set_stuck(pcol, bit, value, attempts);
}

void mld_model_clear_faults_dpi(void) { mld_model_clear_faults(); }

#ifdef __cplusplus
}
#endif
