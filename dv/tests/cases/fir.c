/* 16-tap FIR filter in plain C over 64 Q15 samples: y[n] = sum h[k] * x[n-k] >> 15.
 * Checks the impulse response (equals the coefficients), the step response (running sums
 * of the coefficients) and linearity (the response to x1 + x2 is the sum of the responses,
 * before the shift). */
#include <stdint.h>

#define TAPS 16
#define LEN 64

static int16_t h[TAPS];
static int16_t x[LEN];
static int32_t acc1[LEN];
static int32_t acc2[LEN];
static int32_t acc3[LEN];

static void fir(const int16_t* in, int32_t* out) {
  for (int n = 0; n < LEN; n++) {
    int32_t s = 0;
    for (int k = 0; k < TAPS; k++) {
      if (n - k >= 0) s += (int32_t)h[k] * in[n - k];
    }
    out[n] = s;
  }
}

int main(void) {
  for (int k = 0; k < TAPS; k++) h[k] = (int16_t)((k * 1237) % 4001 - 2000);
  /* impulse of amplitude 1.0 - 2^-15 at n = 0 */
  for (int n = 0; n < LEN; n++) x[n] = 0;
  x[0] = 32767;
  fir(x, acc1);
  for (int n = 0; n < TAPS; n++)
    if (acc1[n] != (int32_t)h[n] * 32767) return 1;
  for (int n = TAPS; n < LEN; n++)
    if (acc1[n] != 0) return 2;
  /* step of amplitude 1 */
  for (int n = 0; n < LEN; n++) x[n] = 1;
  fir(x, acc1);
  int32_t run = 0;
  for (int n = 0; n < LEN; n++) {
    if (n < TAPS) run += h[n];
    if (acc1[n] != run) return 3;
  }
  /* linearity */
  uint32_t r = 1;
  for (int n = 0; n < LEN; n++) {
    r = r * 1664525u + 1013904223u;
    x[n] = (int16_t)(r >> 18);
  }
  fir(x, acc1);
  static int16_t x2[LEN];
  static int16_t x3[LEN];
  for (int n = 0; n < LEN; n++) {
    x2[n] = (int16_t)(n * 100 - 3000);
    x3[n] = (int16_t)(x[n] + x2[n]);
  }
  fir(x2, acc2);
  fir(x3, acc3);
  for (int n = 0; n < LEN; n++)
    if (acc3[n] != acc1[n] + acc2[n]) return 4;
  return 0;
}
