/* bench_biquad.h: the kernel of bench_biquad, a cascade of Q31 biquad sections in direct
 * form I, written once over the operations BQ_MUL, BQ_MAC, BQ_MSU (accumulator = / += / -=
 * the Q31 x Q31 product of a coefficient and a sample) and BQ_OUT (the accumulator doubled and
 * saturated to Q31). bench_biquad.c includes it once with the DSP-extension intrinsics and
 * once with their plain C definitions; BQ_KERNEL names the function.
 *
 * Coefficients are stored halved (b0/2, b1/2, b2/2, a1/2, a2/2 in Q31, so that |a1| may reach
 * 2): the accumulator holds y/2 and BQ_OUT doubles it. The cascade runs section by section
 * over the block in place, each section's coefficients and state in registers.
 */
static void BQ_KERNEL(int32_t *buf, int n, const int32_t *coef, int32_t *state) {
  for (int s = 0; s < BQ_SECTIONS; s++) {
    const int32_t b0 = coef[5 * s + 0];
    const int32_t b1 = coef[5 * s + 1];
    const int32_t b2 = coef[5 * s + 2];
    const int32_t a1 = coef[5 * s + 3];
    const int32_t a2 = coef[5 * s + 4];
    int32_t x1 = state[4 * s + 0];
    int32_t x2 = state[4 * s + 1];
    int32_t y1 = state[4 * s + 2];
    int32_t y2 = state[4 * s + 3];
    BQ_ACC_DECL
    for (int i = 0; i < n; i++) {
      const int32_t x0 = buf[i];
      BQ_MUL(b0, x0);
      BQ_MAC(b1, x1);
      BQ_MAC(b2, x2);
      BQ_MSU(a1, y1);
      BQ_MSU(a2, y2);
      const int32_t y0 = BQ_OUT();
      x2 = x1;
      x1 = x0;
      y2 = y1;
      y1 = y0;
      buf[i] = y0;
    }
    state[4 * s + 0] = x1;
    state[4 * s + 1] = x2;
    state[4 * s + 2] = y1;
    state[4 * s + 3] = y2;
  }
}
