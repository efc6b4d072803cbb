// Operand generators
#include <math.h>
#include <stdint.h>
#include <string.h>

// Verilator builds these sources as C++
#ifdef __cplusplus
extern "C" {
#endif

void tbmem_wr8(long long addr, int value);
int tbmem_rd8(long long addr);

#define GEN_RANDOM 0
#define GEN_TINY 1
#define GEN_CANCEL 2
#define GEN_SMALL 3

static uint64_t state = 0x9E3779B97F4A7C15ull;

void tbgen_seed(int seed) { state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed << 17) ^ (uint32_t)seed; }

static uint32_t next(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return (uint32_t)(state >> 16);
}

// Decode a storage code, NaN and infinity included
static float decode(int fmt, uint32_t code) {
  if (fmt == 3) {
    uint32_t bits = code << 16;
    float value;
    memcpy(&value, &bits, 4);
    return value;
  }
  int sign = (code >> 7) & 1;
  int exp_bits = fmt == 1 ? 4 : 5;
  int man_bits = 7 - exp_bits;
  int bias = fmt == 1 ? 7 : 15;
  int exp = (code >> man_bits) & ((1 << exp_bits) - 1);
  int man = code & ((1 << man_bits) - 1);
  float value;
  if (fmt == 1 && exp == 15 && man == 7) return NAN;
  if (fmt == 2 && exp == 31) return man ? NAN : (sign ? -INFINITY : INFINITY);
  if (exp == 0)
    value = ldexpf((float)man, 1 - bias - man_bits);
  else
    value = ldexpf((float)(man | (1 << man_bits)), exp - bias - man_bits);
  return sign ? -value : value;
}

static int exponent_field(int fmt, uint32_t code) {
  if (fmt == 3) return (code >> 7) & 0xFF;
  return fmt == 1 ? (code >> 3) & 0xF : (code >> 2) & 0x1F;
}

static uint32_t nan_code(int fmt) { return fmt == 3 ? 0x7FC1 : (fmt == 1 ? 0x7F : 0x7E); }

static uint32_t negate(int fmt, uint32_t code) {
  if (fmt == 0) return (uint32_t)(-(int8_t)code) & 0xFF;
  return code ^ (fmt == 3 ? 0x8000 : 0x80);
}

// Draw one code of the given kind
static uint32_t draw(int fmt, int mode, float range) {
  if (fmt == 0) {
    if (mode == GEN_TINY || mode == GEN_SMALL) return (uint32_t)((int)(next() % 5) - 2) & 0xFF;
    if (mode == GEN_CANCEL) return (uint32_t)((int)(next() % 255) - 127) & 0xFF;
    return next() & 0xFF;
  }
  uint32_t mask = fmt == 3 ? 0xFFFF : 0xFF;
  for (;;) {
    uint32_t code = next() & mask;
    float value = decode(fmt, code);
    if (isnan(value) || isinf(value)) continue;
    if (mode == GEN_TINY) {
      if (exponent_field(fmt, code) > 2) continue;
      return code;
    }
    if (mode == GEN_SMALL) {
      if (fabsf(value) > 4.0f || value != truncf(value)) continue;
      return code;
    }
    if (fabsf(value) < range) return code;
  }
}

static long long element_addr(long long base, int fmt, int rows, int row, int col) {
  int bytes = fmt == 3 ? 2 : 1;
  return base + ((long long)(col / 32) * rows + row) * 32 * bytes + (long long)(col % 32) * bytes;
}

static void put(long long addr, int fmt, uint32_t code) {
  tbmem_wr8(addr, code & 0xFF);
  if (fmt == 3) tbmem_wr8(addr + 1, (code >> 8) & 0xFF);
}

static uint32_t get(long long addr, int fmt) {
  uint32_t code = (uint32_t)tbmem_rd8(addr);
  if (fmt == 3) code |= (uint32_t)tbmem_rd8(addr + 1) << 8;
  return code;
}

// Fill a matrix stored as [ceil(cols/32)][rows][32]
void tbgen_matrix(long long base, int fmt, int rows, int cols, int mode, double range) {
  int padded = (cols + 31) / 32 * 32;
  for (int row = 0; row < rows; row++) {
    for (int col = 0; col < padded; col++) {
      long long addr = element_addr(base, fmt, rows, row, col);
      uint32_t code;
      if (col >= cols)
        code = fmt == 0 ? next() & 0xFF : nan_code(fmt);
      else if (mode == GEN_CANCEL && (row & 1))
        code = negate(fmt, get(element_addr(base, fmt, rows, row - 1, col), fmt));
      else
        code = draw(fmt, mode, (float)range);
      put(addr, fmt, code);
    }
  }
}

// Set one element of such a matrix
void tbgen_element(long long base, int fmt, int rows, int row, int col, int code) {
  put(element_addr(base, fmt, rows, row, col), fmt, (uint32_t)code);
}

int tbgen_nan_code(int fmt) { return (int)nan_code(fmt); }

// Fill a parameter block with bias, multiplier or scale, and shift
void tbgen_params(long long base, int n, int fp, int identity) {
  int groups = (n + 31) / 32;
  for (int g = 0; g < groups; g++) {
    for (int j = 0; j < 32; j++) {
      long long at = base + (long long)g * 384 + j * 4;
      uint32_t bias, scale, shift;
      if (fp) {
        float b = identity ? 0.0f : ldexpf((float)((int)(next() % 2001) - 1000), -8);
        float s = identity ? 1.0f : ldexpf((float)(next() % 1000 + 24), -12);
        memcpy(&bias, &b, 4);
        memcpy(&scale, &s, 4);
        shift = 0;
      } else {
        bias = identity ? 0 : (uint32_t)((int)(next() % 4001) - 2000);
        scale = identity ? 1u << 30 : (next() & 0x3FFFFFFF) | 0x20000000;
        shift = identity ? 30 : 30 + next() % 8;
      }
      for (int b = 0; b < 4; b++) {
        tbmem_wr8(at + b, (bias >> (8 * b)) & 0xFF);
        tbmem_wr8(at + 128 + b, (scale >> (8 * b)) & 0xFF);
        tbmem_wr8(at + 256 + b, (shift >> (8 * b)) & 0xFF);
      }
    }
  }
}

uint32_t tbgen_random(void) { return next(); }

#ifdef __cplusplus
}
#endif
