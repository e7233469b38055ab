/* Benchmark: requantization of a 256-element int32 vector to int8 with a Q31 scale, a right shift
 * and a zero point, y = clamp(srar(rnd(x * scale, 31), RQ_SHIFT) + zp, -128, 127), with rnd the
 * two's-complement rounding of the exact 64-bit product and srar the rounding shift right. With
 * the DSP extension (section "Q31 fractional mode" and custom-1): MULHR.WQ, SRAR.W, the zero
 * point added, NARS.WH to packed halves and NARS.HB to four bytes; the same C source built for
 * plain RV32IMC (bench_requant_rv32.c defines OD_BENCH_RV32) computes the formula per element in
 * C with a 64-bit product. The saturations of the DSP sequence (32-bit rounding result, 16-bit
 * and 8-bit narrowing) give the one clamp of the formula. The DSP build also runs the plain
 * kernel and fails with the index plus one of the first word that differs. bench_report leaves
 * kernel cycles, kernel instructions, a checksum of the outputs (make bench compares the two
 * builds' checksums) and the number of elements. */
#include <stdint.h>

#include "od_bench.h"
#ifndef OD_BENCH_RV32
#include "od_dsp.h"
#endif

#define RQ_N 256
#define RQ_SHIFT 3
/* 0.7297 in Q31 and a zero point of -7 */
#define RQ_SCALE 1567018818
#define RQ_ZP (-7)

static int32_t rq_in[RQ_N];
static uint32_t rq_out[RQ_N / 4];

/* ---- plain C: the formula per element ---- */
static inline uint32_t rq_one(int32_t x, int32_t scale, int32_t zp) {
  const int64_t r = ((int64_t)x * scale + (1ll << 30)) >> 31;
  int64_t y = ((r + (1 << (RQ_SHIFT - 1))) >> RQ_SHIFT) + zp;
  y = y > 127 ? 127 : y < -128 ? -128 : y;
  return (uint32_t)y & 0xffu;
}

#define RQ_SETUP
#define RQ_FOUR(a, b, c, d)                                                      \
  (rq_one(a, scale, zp) | rq_one(b, scale, zp) << 8 | rq_one(c, scale, zp) << 16 | \
   rq_one(d, scale, zp) << 24)
#define RQ_KERNEL requant_plain
#include "bench_requant.h"
#undef RQ_SETUP
#undef RQ_FOUR
#undef RQ_KERNEL

#ifndef OD_BENCH_RV32
/* ---- DSP extension ---- */
/* The intrinsics are volatile asm statements and keep their order: the four loads are made before
 * the products (an empty asm statement takes their values), the four products before the rounding
 * shifts, so each consumer is two issue cycles after its producer (load and MULHR.WQ: L = 2). r +
 * zp cannot wrap (|r| <= 2^28), so the zero point is a base-ISA add and the narrowing saturations
 * give the clamp. */
#define RQ_SETUP
#define RQ_FOUR(a, b, c, d)                                       \
  ({                                                              \
    int32_t x0 = (a);                                             \
    int32_t x1 = (b);                                             \
    int32_t x2 = (c);                                             \
    int32_t x3 = (d);                                             \
    __asm__ volatile("" : "+r"(x0), "+r"(x1), "+r"(x2), "+r"(x3)); \
    const uint32_t m0 = OD_MULHR_WQ(x0, scale);                   \
    const uint32_t m1 = OD_MULHR_WQ(x1, scale);                   \
    const uint32_t m2 = OD_MULHR_WQ(x2, scale);                   \
    const uint32_t m3 = OD_MULHR_WQ(x3, scale);                   \
    const uint32_t r0 = OD_SRAR_W(m0, RQ_SHIFT) + (uint32_t)zp;   \
    const uint32_t r1 = OD_SRAR_W(m1, RQ_SHIFT) + (uint32_t)zp;   \
    const uint32_t r2 = OD_SRAR_W(m2, RQ_SHIFT) + (uint32_t)zp;   \
    const uint32_t r3 = OD_SRAR_W(m3, RQ_SHIFT) + (uint32_t)zp;   \
    OD_NARS_HB(OD_NARS_WH(r0, r1), OD_NARS_WH(r2, r3));           \
  })
#define RQ_KERNEL requant_dsp
#include "bench_requant.h"
static uint32_t rq_ref[RQ_N / 4];
#endif

int main(void) {
  /* inputs over the whole int32 range, both signs, and the extremes */
  uint32_t seed = 99u;
  for (int i = 0; i < RQ_N; i++) {
    seed = seed * 1103515245u + 12345u;
    rq_in[i] = (int32_t)seed >> (i & 31);
  }
  rq_in[0] = INT32_MIN;
  rq_in[1] = INT32_MAX;
  rq_in[2] = 0;
  rq_in[3] = 44;
#ifdef OD_BENCH_RV32
  void (*timed)(uint32_t *, const int32_t *, int, int32_t, int32_t) = requant_plain;
#else
  void (*timed)(uint32_t *, const int32_t *, int, int32_t, int32_t) = requant_dsp;
#endif
  const uint32_t c0 = od_bench_mcycle();
  const uint32_t i0 = od_bench_minstret();
  timed(rq_out, rq_in, RQ_N, RQ_SCALE, RQ_ZP);
  const uint32_t c1 = od_bench_mcycle();
  const uint32_t i1 = od_bench_minstret();
#ifndef OD_BENCH_RV32
  requant_plain(rq_ref, rq_in, RQ_N, RQ_SCALE, RQ_ZP);
  for (int i = 0; i < RQ_N / 4; i++) {
    if (rq_out[i] != rq_ref[i]) return i + 1;
  }
#endif
  /* the extremes saturate, 0 gives the zero point, 44 * 0.7297 / 8 rounds to 4 */
  if (rq_out[0] != 0xfdf97f80u) return RQ_N + 1;
  od_bench_report(c1 - c0, i1 - i0, od_bench_checksum(rq_out, RQ_N / 4), RQ_N);
  return 0;
}
