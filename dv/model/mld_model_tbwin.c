/* Window job output checks for the top-level testbench */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

uint8_t *tbmem_image(void);
uint8_t *tbmem_golden(void);

#define WIN_SNAPSHOTS 64

static uint8_t *snapshot[WIN_SNAPSHOTS];
static long long snapshot_lo[WIN_SNAPSHOTS], snapshot_hi[WIN_SNAPSHOTS];

/* Keep the bytes of a region as they are before the engine runs the job */
int winsb_snapshot(long long lo, long long hi) {
  for (int i = 0; i < WIN_SNAPSHOTS; i++) {
    if (snapshot[i]) continue;
    snapshot[i] = (uint8_t *)malloc((size_t)(hi - lo));
    memcpy(snapshot[i], tbmem_image() + lo, (size_t)(hi - lo));
    snapshot_lo[i] = lo;
    snapshot_hi[i] = hi;
    return i;
  }
  return -1;
}

/* Count bytes of the region that hold neither the old nor the expected value, and free the snapshot */
int winsb_stray(int handle) {
  uint8_t *image = tbmem_image(), *golden = tbmem_golden();
  int bad = 0, written = 0;
  if (handle < 0 || handle >= WIN_SNAPSHOTS || !snapshot[handle]) return -1;
  for (long long a = snapshot_lo[handle]; a < snapshot_hi[handle]; a++) {
    uint8_t old = snapshot[handle][a - snapshot_lo[handle]];
    if (image[a] != old) written++;
    if (image[a] == old || image[a] == golden[a]) continue;
    if (bad < 8)
      printf("[sb] MISMATCH output byte 0x%llx of a failed job: old 0x%02x, expected 0x%02x, seen 0x%02x\n", a, old,
             golden[a], image[a]);
    bad++;
  }
  printf("[sb] failed job: %d of %lld output bytes written, %d neither old nor expected\n", written,
         snapshot_hi[handle] - snapshot_lo[handle], bad);
  free(snapshot[handle]);
  snapshot[handle] = NULL;
  return bad;
}

#ifdef __cplusplus
}
#endif
