// Testbench memory image
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

// Verilator builds these sources as C++
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_REGIONS 512

#define MAX_WRITE_REPORT 8

static uint8_t *mem_bytes;
static uint8_t *golden_bytes;
static uint8_t *write_count;
static uint8_t *unchecked_bytes;
static uint64_t mem_size;

static uint64_t region_lo[MAX_REGIONS];
static uint64_t region_hi[MAX_REGIONS];
static int region_count;
static int region_check;
static uint64_t stray_bytes;
static uint64_t stray_first;
static uint64_t bad_writes;
static uint64_t bad_write_first;

// Allocate and clear the image
void tbmem_init(long long size) {
  free(mem_bytes);
  free(golden_bytes);
  free(write_count);
  free(unchecked_bytes);
  mem_size = (uint64_t)size;
  mem_bytes = (uint8_t *)calloc(mem_size, 1);
  golden_bytes = (uint8_t *)calloc(mem_size, 1);
  write_count = (uint8_t *)calloc(mem_size, 1);
  unchecked_bytes = (uint8_t *)calloc(mem_size, 1);
  if (!mem_bytes || !golden_bytes || !write_count || !unchecked_bytes) {
    fprintf(stderr, "tbmem: cannot allocate %llu bytes\n", (unsigned long long)mem_size);
    exit(1);
  }
  region_count = 0;
  region_check = 0;
  stray_bytes = 0;
  stray_first = 0;
  bad_writes = 0;
  bad_write_first = 0;
}

uint8_t *tbmem_image(void) { return mem_bytes; }

uint8_t *tbmem_golden(void) { return golden_bytes; }

uint64_t tbmem_image_size(void) { return mem_size; }

int tbmem_in_range(long long addr, int bytes) {
  return addr >= 0 && (uint64_t)addr + (uint64_t)bytes <= mem_size;
}

// Byte and word access, testbench writes go to both images
int tbmem_rd8(long long addr) {
  if (!tbmem_in_range(addr, 1)) return 0;
  return mem_bytes[addr];
}

void tbmem_wr8(long long addr, int value) {
  if (!tbmem_in_range(addr, 1)) return;
  mem_bytes[addr] = (uint8_t)value;
  golden_bytes[addr] = (uint8_t)value;
}

int tbmem_rd32(long long addr) {
  uint32_t value = 0;
  for (int i = 3; i >= 0; i--) value = (value << 8) | (uint32_t)tbmem_rd8(addr + i);
  return (int)value;
}

void tbmem_wr32(long long addr, int value) {
  for (int i = 0; i < 4; i++) tbmem_wr8(addr + i, ((uint32_t)value >> (8 * i)) & 0xFF);
}

void tbmem_fill(long long addr, long long bytes, int value) {
  if (addr < 0 || (uint64_t)(addr + bytes) > mem_size) return;
  memset(mem_bytes + addr, value, (size_t)bytes);
  memset(golden_bytes + addr, value, (size_t)bytes);
}

// Fill with bytes from a small LCG so runs repeat exactly
void tbmem_fill_random(long long addr, long long bytes, int seed) {
  uint32_t state = (uint32_t)seed * 2654435761u + 12345u;
  for (long long i = 0; i < bytes; i++) {
    state = state * 1664525u + 1013904223u;
    tbmem_wr8(addr + i, state >> 24);
  }
}

// Beat access for the AXI model
void tbmem_read_beat(long long addr, svBitVecVal *data) {
  for (int w = 0; w < 8; w++) data[w] = (svBitVecVal)tbmem_rd32(addr + 4 * w);
}

static int region_allows(uint64_t addr) {
  for (int r = 0; r < region_count; r++)
    if (addr >= region_lo[r] && addr < region_hi[r]) return 1;
  return 0;
}

static void bad_write(uint64_t byte_addr, const char *what, int expected, int seen) {
  if (bad_writes == 0) bad_write_first = byte_addr;
  if (bad_writes < MAX_WRITE_REPORT) {
    if (expected < 0)
      printf("[mem] WRITE ERROR byte 0x%llx: %s\n", (unsigned long long)byte_addr, what);
    else
      printf("[mem] WRITE ERROR byte 0x%llx: %s, expected 0x%02x, seen 0x%02x\n", (unsigned long long)byte_addr,
             what, expected, seen);
  }
  bad_writes++;
}

// Check one W beat against the expected image as it is sent
//
// The expected image already holds the final result of every submitted job, so every strobed byte
// must equal it, and no byte of a region may be written twice before the region is registered again.
void tbmem_check_beat(long long addr, const svBitVecVal *data, const svBitVecVal *strb) {
  if (!region_check) return;
  for (int b = 0; b < 32; b++) {
    if (!((strb[0] >> b) & 1)) continue;
    uint64_t byte_addr = (uint64_t)addr + b;
    int seen = (data[b / 4] >> (8 * (b % 4))) & 0xFF;
    if (!region_allows(byte_addr)) {
      if (stray_bytes == 0) stray_first = byte_addr;
      stray_bytes++;
      bad_write(byte_addr, "outside every registered region", -1, 0);
      continue;
    }
    if (byte_addr >= mem_size) continue;
    if (write_count[byte_addr] != 0) bad_write(byte_addr, "written a second time", golden_bytes[byte_addr], seen);
    else if (!unchecked_bytes[byte_addr] && seen != golden_bytes[byte_addr])
      bad_write(byte_addr, "differs from the final result", golden_bytes[byte_addr], seen);
    if (write_count[byte_addr] < 255) write_count[byte_addr]++;
  }
}

void tbmem_write_beat(long long addr, const svBitVecVal *data, const svBitVecVal *strb) {
  for (int b = 0; b < 32; b++) {
    if (!((strb[0] >> b) & 1)) continue;
    uint64_t byte_addr = (uint64_t)addr + b;
    if (byte_addr < mem_size) mem_bytes[byte_addr] = (data[b / 4] >> (8 * (b % 4))) & 0xFF;
  }
}

// Writable regions
void tbmem_region_clear(void) { region_count = 0; }

void tbmem_region_add(long long lo, long long hi) {
  if (region_count == MAX_REGIONS) {
    fprintf(stderr, "tbmem: region table full\n");
    exit(1);
  }
  region_lo[region_count] = (uint64_t)lo;
  region_hi[region_count] = (uint64_t)hi;
  region_count++;

  // Start a fresh write count for the new owner of these bytes
  if (lo < 0) lo = 0;
  if ((uint64_t)hi > mem_size) hi = (long long)mem_size;
  if (hi > lo) {
    memset(write_count + lo, 0, (size_t)(hi - lo));
    memset(unchecked_bytes + lo, 0, (size_t)(hi - lo));
  }
}

// Leave bytes whose value the model cannot give out of the value check, but not out of the count
void tbmem_region_unchecked(long long lo, long long hi) {
  if (lo < 0) lo = 0;
  if ((uint64_t)hi > mem_size) hi = (long long)mem_size;
  if (hi > lo) memset(unchecked_bytes + lo, 1, (size_t)(hi - lo));
}

long long tbmem_bad_writes(void) { return (long long)bad_writes; }

long long tbmem_bad_write_first(void) { return (long long)bad_write_first; }

// Count how many region bytes in [lo, hi) the engine wrote
long long tbmem_written_bytes(long long lo, long long hi) {
  long long count = 0;
  if (lo < 0) lo = 0;
  if ((uint64_t)hi > mem_size) hi = (long long)mem_size;
  for (long long a = lo; a < hi; a++) count += write_count[a] != 0;
  return count;
}

void tbmem_region_check(int enable) { region_check = enable; }

long long tbmem_stray_bytes(void) { return (long long)stray_bytes; }

long long tbmem_stray_first(void) { return (long long)stray_first; }

void tbmem_stray_clear(void) {
  stray_bytes = 0;
  stray_first = 0;
}

// Take the design's bytes as expected, after a reset or a failed job
void tbmem_sync_golden(long long lo, long long hi) {
  if (lo < 0) lo = 0;
  if ((uint64_t)hi > mem_size) hi = (long long)mem_size;
  if (hi > lo) memcpy(golden_bytes + lo, mem_bytes + lo, (size_t)(hi - lo));
}

#ifdef __cplusplus
}
#endif
