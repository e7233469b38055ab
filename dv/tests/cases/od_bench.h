/* od_bench.h: counter reads and the figure report of the C benchmark programs.
 *
 * A benchmark reads mcycle and minstret around its kernel and ends with od_bench_report,
 * whose four instructions at the symbol bench_report write its figures into t0..t3, where
 * the commit trace shows them (dv/scripts/bench.py reads them there). The report is made
 * once per program, so the symbol is defined once.
 */
#ifndef OD_BENCH_H
#define OD_BENCH_H

#include <stdint.h>

static inline uint32_t od_bench_mcycle(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v));
  return v;
}

static inline uint32_t od_bench_minstret(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v));
  return v;
}

/* Writes f0..f3 into t0..t3 with four uncompressed instructions at bench_report. */
static inline void od_bench_report(uint32_t f0, uint32_t f1, uint32_t f2, uint32_t f3) {
  register uint32_t r0 __asm__("t0") = f0;
  register uint32_t r1 __asm__("t1") = f1;
  register uint32_t r2 __asm__("t2") = f2;
  register uint32_t r3 __asm__("t3") = f3;
  __asm__ volatile(
      ".option push\n.option norvc\n.globl bench_report\nbench_report:\n"
      "  mv t0, %0\n  mv t1, %1\n  mv t2, %2\n  mv t3, %3\n.option pop"
      :
      : "r"(r0), "r"(r1), "r"(r2), "r"(r3));
}

/* A checksum of n words, order-sensitive, for the comparison of two builds' results. */
static inline uint32_t od_bench_checksum(const uint32_t *w, int n) {
  uint32_t h = 2166136261u;
  for (int i = 0; i < n; i++) {
    h = (h ^ w[i]) * 16777619u;
  }
  return h;
}

#endif
