/* bench_fft.h: the kernel of bench_fft, a 256-point radix-2 decimation-in-time FFT on complex
 * Q15 words (real part in h0, imaginary part in h1), written once over FFT_BITREV (the
 * bit-reversed copy of the input), FFT_CMUL (the product of a word and a twiddle, rounded to
 * Q15 and saturated) and FFT_HADD, FFT_HSUB (per lane (a + t) >> 1, (a - t) >> 1, the scaling
 * by 1/2 of each stage). bench_fft.c includes it with the DSP-extension intrinsics and with
 * plain C; FFT_KERNEL names the function. tw holds two words per twiddle w = exp(-2 pi i j /
 * 256), j = 0..127: {-im(w), re(w)} and {re(w), im(w)} (h1, h0).
 */
static void FFT_KERNEL(uint32_t *x, const uint32_t *src, const uint32_t *tw) {
  FFT_BITREV(x, src);
  for (int half = 1, step = FFT_N / 2; half < FFT_N; half *= 2, step /= 2) {
    for (int j = 0; j < half; j++) {
      const uint32_t wa = tw[2 * j * step];
      const uint32_t wb = tw[2 * j * step + 1];
      for (int k = j; k < FFT_N; k += 2 * half) {
        const uint32_t a = x[k];
        const uint32_t t = FFT_CMUL(x[k + half], wa, wb);
        x[k] = FFT_HADD(a, t);
        x[k + half] = FFT_HSUB(a, t);
      }
    }
  }
}
