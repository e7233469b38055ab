/* Benchmark: a cascade of four Q31 biquad sections (direct form I) over a block of 256
 * samples, with the Q31 x Q31 multiply-accumulates of the DSP extension (MULWW.Q, MACWW.Q,
 * MSUWW.Q into accumulator a0, ACC.SLL by one and a saturating ACC.EXT), against the same C
 * source built for plain RV32IMC (bench_biquad_rv32.c defines OD_BENCH_RV32), where the
 * operations are the specification's arithmetic in C: the product
 * q = 2 * hh + (hl >>> 15) + (lh >>> 15) + (ll >> 31) of the four 16-bit partial products
 * (section "Q31 fractional mode"), sums wrapping in 40 bits and the saturation to Q31 of
 * ACC.EXT. The DSP build also runs the plain kernel on the same input and fails with the
 * index plus one of the first output that differs. mcycle and minstret are read around the
 * timed kernel; bench_report leaves kernel cycles, kernel instructions, a checksum of the
 * outputs (make bench compares the two builds' checksums) and the number of
 * section-samples. */
#include <stdint.h>

#include "od_bench.h"
#ifndef OD_BENCH_RV32
#include "od_dsp.h"
#endif

#define BQ_SECTIONS 4
#define BQ_SAMPLES 256

/* Halved Q31 coefficients b0, b1, b2, a1, a2 of four low-pass sections (double zero at
 * z = -1, unit gain at DC), poles at radius 0.9, 0.85, 0.95, 0.8 and angles 0.1, 0.35, 0.6,
 * 1.2 rad. */
static const int32_t bq_coef[5 * BQ_SECTIONS] = {
    5098261,   10196522,  5098261,   -1923079657, 869730877,
    33706471,  67412941,  33706471,  -1714694409, 775778468,
    89754705,  179509410, 89754705,  -1683775000, 969051996,
    284602677, 569205355, 284602677, -622525882,  687194767};

static int32_t bq_buf[BQ_SAMPLES];
static int32_t bq_state[4 * BQ_SECTIONS];

/* ---- plain C operations ---- */
static inline int64_t bq_wrap40(int64_t v) { return (int64_t)((uint64_t)v << 24) >> 24; }

/* The Q31 x Q31 product of MACWW.Q from its four partial products. */
static inline int64_t bq_q31ww(int32_t a, int32_t b) {
  const int32_t a1 = a >> 16;
  const int32_t b1 = b >> 16;
  const uint32_t a0 = (uint32_t)a & 0xffffu;
  const uint32_t b0 = (uint32_t)b & 0xffffu;
  const int32_t hh = a1 * b1;
  const int32_t hl = a1 * (int32_t)b0;
  const int32_t lh = (int32_t)a0 * b1;
  const uint32_t ll = a0 * b0;
  return 2 * (int64_t)hh + (hl >> 15) + (lh >> 15) + (ll >> 31);
}

static inline int32_t bq_sat32(int64_t v) {
  return v > INT32_MAX ? INT32_MAX : v < INT32_MIN ? INT32_MIN : (int32_t)v;
}

#define BQ_ACC_DECL int64_t bq_acc = 0;
#define BQ_MUL(c, v) (bq_acc = bq_q31ww(c, v))
#define BQ_MAC(c, v) (bq_acc = bq_wrap40(bq_acc + bq_q31ww(c, v)))
#define BQ_MSU(c, v) (bq_acc = bq_wrap40(bq_acc - bq_q31ww(c, v)))
#define BQ_OUT() bq_sat32(bq_wrap40(bq_acc * 2))
#define BQ_KERNEL biquad_plain
#include "bench_biquad.h"
#undef BQ_ACC_DECL
#undef BQ_MUL
#undef BQ_MAC
#undef BQ_MSU
#undef BQ_OUT
#undef BQ_KERNEL

#ifndef OD_BENCH_RV32
/* ---- DSP-extension operations, accumulator a0 ---- */
#define BQ_ACC_DECL
#define BQ_MUL(c, v) OD_MULWW_Q(0, c, v)
#define BQ_MAC(c, v) OD_MACWW_Q(0, c, v)
#define BQ_MSU(c, v) OD_MSUWW_Q(0, c, v)
#define BQ_OUT() ({ OD_ACC_SLL(0, 1); (int32_t)OD_ACC_EXT_W(0, 0, OD_RND_TRUNC, 1); })
#define BQ_KERNEL biquad_dsp
#include "bench_biquad.h"
static int32_t bq_ref[BQ_SAMPLES] __attribute__((section(".ydata")));
#endif

static int32_t bq_input[BQ_SAMPLES] __attribute__((section(".ydata")));

/* A pseudo-random signal of amplitude 0.25 and a step of 0.5 in the second half. */
static void bq_make_input(void) {
  uint32_t seed = 2024u;
  for (int i = 0; i < BQ_SAMPLES; i++) {
    seed = seed * 1103515245u + 12345u;
    bq_input[i] = ((int32_t)seed >> 2) + (i >= BQ_SAMPLES / 2 ? 0x40000000 : 0);
  }
}

#ifndef OD_BENCH_RV32
static void bq_run(void (*kernel)(int32_t *, int, const int32_t *, int32_t *), int32_t *buf) {
  for (int i = 0; i < 4 * BQ_SECTIONS; i++) bq_state[i] = 0;
  for (int i = 0; i < BQ_SAMPLES; i++) buf[i] = bq_input[i];
  kernel(buf, BQ_SAMPLES, bq_coef, bq_state);
}
#endif

int main(void) {
  bq_make_input();
#ifdef OD_BENCH_RV32
  void (*timed)(int32_t *, int, const int32_t *, int32_t *) = biquad_plain;
#else
  void (*timed)(int32_t *, int, const int32_t *, int32_t *) = biquad_dsp;
#endif
  for (int i = 0; i < 4 * BQ_SECTIONS; i++) bq_state[i] = 0;
  for (int i = 0; i < BQ_SAMPLES; i++) bq_buf[i] = bq_input[i];
  const uint32_t c0 = od_bench_mcycle();
  const uint32_t i0 = od_bench_minstret();
  timed(bq_buf, BQ_SAMPLES, bq_coef, bq_state);
  const uint32_t c1 = od_bench_mcycle();
  const uint32_t i1 = od_bench_minstret();
#ifndef OD_BENCH_RV32
  bq_run(biquad_plain, bq_ref);
  for (int i = 0; i < BQ_SAMPLES; i++) {
    if (bq_buf[i] != bq_ref[i]) return i + 1;
  }
#endif
  /* the cascade passes the step: the last output is near 0.5 (unit gain at DC) */
  if (bq_buf[BQ_SAMPLES - 1] < 0x30000000 || bq_buf[BQ_SAMPLES - 1] > 0x50000000) {
    return BQ_SAMPLES + 1;
  }
  od_bench_report(c1 - c0, i1 - i0, od_bench_checksum((const uint32_t *)bq_buf, BQ_SAMPLES),
                  BQ_SECTIONS * BQ_SAMPLES);
  return 0;
}
