/* bench_requant.h: the kernel of bench_requant, requantization of an int32 vector to int8,
 * y = clamp(srar(rnd(x * scale, 31), shift) + zero_point, -128, 127), four elements per
 * iteration through RQ_FOUR (four int32 inputs to one word of four int8 results, element 0
 * in the least significant byte). bench_requant.c includes it with the DSP-extension
 * intrinsics and with plain C; RQ_KERNEL names the function.
 */
static void RQ_KERNEL(uint32_t *out, const int32_t *in, int n, int32_t scale, int32_t zp) {
  RQ_SETUP
  for (int i = 0; i < n; i += 4) {
    out[i / 4] = RQ_FOUR(in[i], in[i + 1], in[i + 2], in[i + 3]);
  }
}
