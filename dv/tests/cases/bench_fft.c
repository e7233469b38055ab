/* Benchmark: a 256-point radix-2 complex FFT in Q15 (decimation in time, each stage scaled by
 * 1/2, so the output is the DFT divided by 256). With the DSP extension: the bit-reversed
 * copy by PLW with the bit-reversed post-modify of the specification's pointer update (length
 * 1024 bytes, modifier 512: the 256 word offsets in bit-reversed order), the complex product
 * by two MUL2.HQ into a0 and a1 and one ACC.EXT.P (shift 16, two's-complement rounding,
 * saturation), the butterfly by HADD.H and HSUB.H. The same C source built for plain RV32IMC
 * (bench_fft_rv32.c defines OD_BENCH_RV32) computes the bit reversal of the index, the
 * product sat16((re * re' - im * im' + 2^14) >> 15) and the halving sums per lane in C. The
 * DSP build also runs the plain kernel and fails with the index plus one of the first word
 * that differs; both check the tone of the input in its bin. bench_report leaves kernel
 * cycles (bit reversal included), kernel instructions, a checksum of the outputs (make bench
 * compares the two builds' checksums) and the number of points. */
#include <stdint.h>

#include "od_bench.h"
#ifndef OD_BENCH_RV32
#include "od_dsp.h"
#endif

#define FFT_N 256
/* cos and sin of 2 pi / 256 in Q30 */
#define FFT_COS1 1073418433
#define FFT_SIN1 26350943
/* the input tone: bin 17, amplitude 0.5 */
#define FFT_BIN 17

static uint32_t fft_tw[FFT_N] __attribute__((section(".ydata")));
/* the bit-reversed buffer starts at a multiple of its length (pointer-update table) */
static uint32_t fft_in[FFT_N] __attribute__((section(".ydata"), aligned(4 * FFT_N)));
static uint32_t fft_x[FFT_N];

static inline int32_t fft_re(uint32_t w) { return (int16_t)(w & 0xffffu); }
static inline int32_t fft_im(uint32_t w) { return (int32_t)w >> 16; }
static inline uint32_t fft_pack(int32_t re, int32_t im) {
  return ((uint32_t)im << 16) | ((uint32_t)re & 0xffffu);
}

/* ---- plain C ---- */
static inline int32_t fft_sat16(int32_t v) { return v > 32767 ? 32767 : v < -32768 ? -32768 : v; }

static inline uint32_t fft_cmul(uint32_t b, uint32_t wa, uint32_t wb) {
  const int32_t wr = fft_re(wa);
  const int32_t wi = fft_re(wb);
  const int32_t br = fft_re(b);
  const int32_t bi = fft_im(b);
  return fft_pack(fft_sat16((br * wr - bi * wi + 0x4000) >> 15),
                  fft_sat16((br * wi + bi * wr + 0x4000) >> 15));
}

static inline void fft_bitrev(uint32_t *x, const uint32_t *src) {
  for (int i = 0; i < FFT_N; i++) {
    uint32_t r = 0;
    for (int b = 0; b < 8; b++) r |= ((i >> b) & 1u) << (7 - b);
    x[i] = src[r];
  }
}

#define FFT_BITREV(x, src) fft_bitrev(x, src)
#define FFT_CMUL(b, wa, wb) fft_cmul(b, wa, wb)
#define FFT_HADD(a, t) fft_pack((fft_re(a) + fft_re(t)) >> 1, (fft_im(a) + fft_im(t)) >> 1)
#define FFT_HSUB(a, t) fft_pack((fft_re(a) - fft_re(t)) >> 1, (fft_im(a) - fft_im(t)) >> 1)
#define FFT_KERNEL fft_plain
#include "bench_fft.h"
#undef FFT_BITREV
#undef FFT_CMUL
#undef FFT_HADD
#undef FFT_HSUB
#undef FFT_KERNEL

#ifndef OD_BENCH_RV32
/* ---- DSP extension ---- */
static inline void fft_bitrev_dsp(uint32_t *x, const uint32_t *src) {
  OD_PSET(0, (uint32_t)src);
  OD_BSET(0, (uint32_t)src);
  OD_LSET(0, 4 * FFT_N);
  OD_MSET(0, 2 * FFT_N);
  OD_PMODE(0, OD_PMODE_BITREV);
  for (int i = 0; i < FFT_N; i++) x[i] = OD_PLW_POST(0);
}

#define FFT_BITREV(x, src) fft_bitrev_dsp(x, src)
#define FFT_CMUL(b, wa, wb)                     \
  ({                                            \
    OD_MUL2_HQ(0, b, wa);                       \
    OD_MUL2_HQ(1, b, wb);                       \
    OD_ACC_EXT_P(0, 16, OD_RND_TC, 1);          \
  })
#define FFT_HADD(a, t) OD_HADD_H(a, t)
#define FFT_HSUB(a, t) OD_HSUB_H(a, t)
#define FFT_KERNEL fft_dsp
#include "bench_fft.h"
static uint32_t fft_ref[FFT_N];
#endif

static inline int32_t fft_lim(int32_t v) { return v > 32767 ? 32767 : v < -32767 ? -32767 : v; }

/* Twiddles exp(-2 pi i j / 256) from the rotation by 2 pi / 256 in Q30, rounded to Q15 and
 * limited to +-32767 (so that -im(w) is a Q15 value); the input is the tone exp(2 pi i 17 n /
 * 256) / 2 from the same table plus pseudo-random noise of amplitude 2^-5. */
static void fft_setup(void) {
  int64_t c = 1 << 30;
  int64_t s = 0;
  for (int j = 0; j < FFT_N / 2; j++) {
    const int32_t wr = fft_lim((int32_t)((c + (1 << 14)) >> 15));
    const int32_t wi = -fft_lim((int32_t)((s + (1 << 14)) >> 15));
    fft_tw[2 * j] = fft_pack(wr, -wi);
    fft_tw[2 * j + 1] = fft_pack(wi, wr);
    const int64_t c2 = (c * FFT_COS1 - s * FFT_SIN1 + (1 << 29)) >> 30;
    s = (s * FFT_COS1 + c * FFT_SIN1 + (1 << 29)) >> 30;
    c = c2;
  }
  uint32_t seed = 7u;
  for (int n = 0; n < FFT_N; n++) {
    const int m = (FFT_BIN * n) % FFT_N;
    const int sign = m < FFT_N / 2 ? 1 : -1;
    const uint32_t w = fft_tw[2 * (m % (FFT_N / 2))];
    /* exp(+i theta m) = conj(w) for the table word w of exp(-i theta m) */
    const int32_t re = sign * fft_re(w) / 2;
    const int32_t im = sign * fft_re(fft_tw[2 * (m % (FFT_N / 2)) + 1]) / -2;
    seed = seed * 1103515245u + 12345u;
    fft_in[n] = fft_pack(re + ((int32_t)seed >> 26), im + ((int32_t)(seed << 6) >> 26));
  }
}

int main(void) {
  fft_setup();
#ifdef OD_BENCH_RV32
  void (*timed)(uint32_t *, const uint32_t *, const uint32_t *) = fft_plain;
#else
  void (*timed)(uint32_t *, const uint32_t *, const uint32_t *) = fft_dsp;
#endif
  const uint32_t c0 = od_bench_mcycle();
  const uint32_t i0 = od_bench_minstret();
  timed(fft_x, fft_in, fft_tw);
  const uint32_t c1 = od_bench_mcycle();
  const uint32_t i1 = od_bench_minstret();
#ifndef OD_BENCH_RV32
  fft_plain(fft_ref, fft_in, fft_tw);
  for (int i = 0; i < FFT_N; i++) {
    if (fft_x[i] != fft_ref[i]) return i + 1;
  }
#endif
  /* the tone: 0.5 in its bin, every other bin below 0.05 */
  for (int k = 0; k < FFT_N; k++) {
    const int32_t re = fft_re(fft_x[k]);
    const int32_t im = fft_im(fft_x[k]);
    const int32_t lo = k == FFT_BIN ? 16000 : -1600;
    const int32_t hi = k == FFT_BIN ? 16800 : 1600;
    if (re < lo || re > hi || im < -1600 || im > 1600) return FFT_N + 1 + k;
  }
  od_bench_report(c1 - c0, i1 - i0, od_bench_checksum(fft_x, FFT_N), FFT_N);
  return 0;
}
