#include "ppl_model.h"

/* 128-bit products, since age times free units times valid units passes 64 bits */
typedef struct {
  unsigned long long high;
  unsigned long long low;
} wide_t;

static wide_t multiply(unsigned long long x, unsigned long long y)
{
  unsigned long long x0 = x & 0xffffffffull;
  unsigned long long x1 = x >> 32;
  unsigned long long y0 = y & 0xffffffffull;
  unsigned long long y1 = y >> 32;
  unsigned long long p00 = x0 * y0;
  unsigned long long p01 = x0 * y1;
  unsigned long long p10 = x1 * y0;
  unsigned long long p11 = x1 * y1;
  unsigned long long middle = (p00 >> 32) + (p01 & 0xffffffffull) + (p10 & 0xffffffffull);
  wide_t result;
  result.low = (p00 & 0xffffffffull) | (middle << 32);
  result.high = p11 + (p01 >> 32) + (p10 >> 32) + (middle >> 32);
  return result;
}

/* x times y times z, where x times y fits 64 bits */
static wide_t product(unsigned long long x, unsigned long long y, unsigned long long z)
{
  return multiply(x * y, z);
}

static int compare(wide_t a, wide_t b)
{
  if (a.high != b.high) {
    return a.high > b.high ? 1 : -1;
  }
  if (a.low != b.low) {
    return a.low > b.low ? 1 : -1;
  }
  return 0;
}

/*
 * cost-benefit score age * (1 - u) / 2u with u = valid / capacity, which is
 * age * (capacity - valid) / (2 * valid); two scores compare by cross
 * multiplication, so the result is exact
 */
int ppl_gc_compare(long long age_a, unsigned valid_a, unsigned capacity_a, long long age_b,
                   unsigned valid_b, unsigned capacity_b)
{
  unsigned long long free_a;
  unsigned long long free_b;
  if (age_a < 0) {
    age_a = 0;
  }
  if (age_b < 0) {
    age_b = 0;
  }
  if (valid_a == 0 || valid_b == 0) {
    return valid_a == valid_b ? 0 : valid_a == 0 ? 1 : -1;
  }
  free_a = valid_a < capacity_a ? capacity_a - valid_a : 0;
  free_b = valid_b < capacity_b ? capacity_b - valid_b : 0;
  return compare(product(free_a, valid_b, (unsigned long long)age_a),
                 product(free_b, valid_a, (unsigned long long)age_b));
}
