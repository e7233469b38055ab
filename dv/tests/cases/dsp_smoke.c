/* DSP-extension smoke test through the od_dsp.h intrinsics: packed 16-bit add and
 * saturating add, 32-bit saturating add, clip, a two-lane multiply-accumulate read back with
 * ACC.EXT, a compare into a static flag and instructions predicated on it. Expected values
 * follow the specification's DSP-extension tables. */
#include <stdint.h>

#include "od_csr.h"
#include "od_dsp.h"

int main(void) {
  volatile uint32_t a = 0x7fff0001u; /* lanes: h1 = 32767, h0 = 1 */
  volatile uint32_t b = 0x00020003u; /* lanes: h1 = 2, h0 = 3 */
  if (OD_ADD_H(a, b) != 0x80010004u) return 1;  /* wraps per lane */
  if (OD_ADDS_H(a, b) != 0x7fff0004u) return 2; /* saturates h1 */
  if (OD_ADDS_W(0x7ffffff0u, 0x100u) != 0x7fffffffu) return 3;
  if (OD_CLIP_W(1000u, 7) != 127u) return 4;    /* clamp to [-128, 127] */
  if (OD_CLIP_W((uint32_t)-1000, 7) != (uint32_t)-128) return 5;
  /* acc0 = 32767 * 2 + 1 * 3 = 65537, then += 65537 */
  OD_ACC_CLR(0);
  OD_MAC2_H(0, a, b);
  OD_MAC2_H(0, a, b);
  if (OD_ACC_EXT_W(0, 0, OD_RND_TRUNC, 0) != 131074u) return 6;
  if (OD_ACC_EXT_W(0, 1, OD_RND_TRUNC, 0) != 65537u) return 7;
  /* f3 = (5 < 7); a predicated-on and a predicated-off add */
  volatile uint32_t five = 5;
  OD_CMPI_LT(3, five, 7);
  OD_CMPI_LT(4, five, 2);
  uint32_t r = OD_ADD_H_P(OD_PRED_F(3), 0xdeadu, 0x00010001u, 0x00010001u);
  if (r != 0x00020002u) return 8;
  r = OD_ADD_H_P(OD_PRED_F(4), 0xdeadu, 0x00010001u, 0x00010001u);
  if (r != 0xdeadu) return 9;
  if ((od_csr_read(OD_CSR_DSPFLAGS) & 0x18u) != 0x08u) return 10;
  return 0;
}
