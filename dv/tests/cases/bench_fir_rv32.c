/* Benchmark: the 64-tap Q15 FIR of bench_fir in plain RV32IMC C, for the ratio: 256 outputs,
 * samples in the X DTCM, coefficients in the Y DTCM, the same pseudo-random inputs and the
 * same formula y[n] = sat16((sum_k 2 * x[n + k] * h[k] + 2^15) >> 16). mcycle and minstret
 * are read around the first output (the inner loop) and around the whole kernel; the figures
 * are left in t0..t3 by the instructions at bench_report (inner cycles, inner instructions,
 * kernel cycles, kernel instructions), where the commit trace shows them. The outputs are
 * checked against a second, straightforward computation. */
#include <stdint.h>

#include "od_csr.h"

#define NS 256
#define NT 64

static int16_t xs[NS + NT];
static int16_t coef[NT] __attribute__((section(".ydata")));
static int16_t yout[NS];

static inline uint32_t rd_mcycle(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v));
  return v;
}

static inline uint32_t rd_minstret(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v));
  return v;
}

static inline int16_t fir_one(const int16_t *x, const int16_t *h) {
  int32_t acc = 0;
  for (int k = 0; k < NT; k++) {
    acc += (int32_t)x[k] * h[k];
  }
  int32_t v = (2 * acc + 0x8000) >> 16;
  if (v > 32767) v = 32767;
  if (v < -32768) v = -32768;
  return (int16_t)v;
}

int main(void) {
  uint32_t seed = 12345u;
  for (int i = 0; i < NS + NT; i++) {
    seed = seed * 1103515245u + 1234u;
    xs[i] = (int16_t)((((int32_t)seed >> 20) & 0xfff) - 2048);
  }
  for (int k = 0; k < NT; k++) {
    seed = seed * 1103515245u + 1234u;
    coef[k] = (int16_t)((((int32_t)seed >> 20) & 0xfff) - 2048);
  }
  uint32_t c0 = rd_mcycle();
  uint32_t i0 = rd_minstret();
  yout[0] = fir_one(&xs[0], coef);
  uint32_t c1 = rd_mcycle();
  uint32_t i1 = rd_minstret();
  for (int n = 1; n < NS; n++) {
    yout[n] = fir_one(&xs[n], coef);
  }
  uint32_t c2 = rd_mcycle();
  uint32_t i2 = rd_minstret();
  for (int n = 0; n < NS; n++) {
    int32_t acc = 0;
    for (int k = 0; k < NT; k++) acc += xs[n + k] * coef[k];
    if (yout[n] != (int16_t)((2 * acc + 0x8000) >> 16)) return n + 1;
  }
  register uint32_t r0 __asm__("t0") = c1 - c0;
  register uint32_t r1 __asm__("t1") = i1 - i0;
  register uint32_t r2 __asm__("t2") = c2 - c0;
  register uint32_t r3 __asm__("t3") = i2 - i0;
  __asm__ volatile(
      ".option push\n.option norvc\n.globl bench_report\nbench_report:\n"
      "  mv t0, %0\n  mv t1, %1\n  mv t2, %2\n  mv t3, %3\n.option pop"
      :
      : "r"(r0), "r"(r1), "r"(r2), "r"(r3));
  return 0;
}
