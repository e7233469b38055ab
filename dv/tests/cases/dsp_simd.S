/* Packed SIMD and saturating ALU (custom-1): halfword and byte lane arithmetic (wrapping and
 * saturating), absolute value, minimum, maximum, pack, lane shifts by a register and by an
 * immediate, 32-bit saturating operations, clip and the rounding shifts; back-to-back
 * dependent SIMD operations forwarded like the ALU, and the V flag and sticky SV they set.
 * Expected values follow the specification's custom-1 table. */
#include "od_test.h"
#include "od_dsp_asm.h"

TEST_BEGIN
  .option push
  .option norvc
  csrw OD_CSR_DSPSTAT, zero
  li a1, 0x7fff0001
  li a2, 0x00020003
  od_simd 0, 0, 10, 11, 12   /* ADD.H */
  check a0, 0x80010004, 1
  csrr a0, OD_CSR_DSPSTAT
  check a0, 0, 2
  od_simd 0, 2, 10, 11, 12   /* ADDS.H: h1 saturates */
  check a0, 0x7fff0004, 3
  check_znv 0, 0, 1, 4       /* V of a0 */
  li a1, 0x00010003
  li a2, 0x00020001
  od_simd 0, 1, 10, 11, 12   /* SUB.H */
  check a0, 0xffff0002, 5
  li a1, 0x80000005
  li a2, 0x00010006
  od_simd 0, 3, 10, 11, 12   /* SUBS.H */
  check a0, 0x8000ffff, 6
  li a1, 0x8000fffe
  od_simd 0, 4, 10, 11, 0    /* ABS.H */
  check a0, 0x7fff0002, 7
  li a1, 0x0005fff0
  li a2, 0x0003000a
  od_simd 0, 5, 10, 11, 12   /* MIN.H */
  check a0, 0x0003fff0, 8
  od_simd 0, 6, 10, 11, 12   /* MAX.H */
  check a0, 0x0005000a, 9
  li a1, 0x1111aaaa
  li a2, 0x2222bbbb
  od_simd 0, 7, 10, 11, 12   /* PACK.H */
  check a0, 0xbbbbaaaa, 10
  /* bytes */
  li a1, 0x7f01ff80
  li a2, 0x01010101
  od_simd 1, 0, 10, 11, 12   /* ADD.B */
  check a0, 0x80020081, 11
  li a2, 0x01010180
  od_simd 1, 2, 10, 11, 12   /* ADDS.B */
  check a0, 0x7f020080, 12
  od_simd 1, 1, 10, 11, 12   /* SUB.B */
  od_simd 1, 3, 10, 11, 12   /* SUBS.B */
  li a1, 0x80ff0102
  od_simd 1, 4, 10, 11, 0    /* ABS.B */
  check a0, 0x7f010102, 13
  od_simd 1, 5, 10, 11, 12   /* MIN.B */
  od_simd 1, 6, 10, 11, 12   /* MAX.B */
  /* halfword shifts */
  li a1, 0x12348001
  li a2, 4
  od_simd 2, 0, 10, 11, 12   /* SLL.H by a register */
  check a0, 0x23400010, 14
  od_simd 2, 1, 10, 11, 12   /* SRL.H */
  od_simd 2, 2, 10, 11, 12   /* SRA.H */
  od_simd 2, 3, 10, 11, 12   /* SLLS.H */
  check a0, 0x7fff8000, 15
  od_simd 2, 5, 10, 11, 4    /* SRL.H by 4 */
  check a0, 0x01230800, 16
  od_simd 2, 6, 10, 11, 4    /* SRA.H by 4 */
  check a0, 0x0123f800, 17
  od_simd 2, 4, 10, 11, 15   /* SLL.H by 15 */
  od_simd 2, 7, 10, 11, 1    /* SLLS.H by 1 */
  /* byte shifts */
  li a1, 0x40ff0181
  od_simd 3, 4, 10, 11, 1    /* SLL.B by 1 */
  check a0, 0x80fe0202, 18
  od_simd 3, 6, 10, 11, 1    /* SRA.B by 1 */
  check a0, 0x20ff00c0, 19
  od_simd 3, 5, 10, 11, 7    /* SRL.B by 7 */
  od_simd 3, 7, 10, 11, 2    /* SLLS.B by 2 */
  li a2, 3
  od_simd 3, 0, 10, 11, 12
  od_simd 3, 1, 10, 11, 12
  od_simd 3, 2, 10, 11, 12
  od_simd 3, 3, 10, 11, 12
  /* 32-bit saturating */
  li a1, 0x7ffffff0
  li a2, 0x100
  od_simd 4, 0, 10, 11, 12   /* ADDS.W */
  check a0, 0x7fffffff, 20
  li a1, 0x80000000
  li a2, 1
  od_simd 4, 1, 10, 11, 12   /* SUBS.W */
  check a0, 0x80000000, 21
  od_simd 4, 2, 10, 11, 0    /* ABSS.W */
  check a0, 0x7fffffff, 22
  li a1, 0x00400000
  li a2, 10
  od_simd 4, 3, 10, 11, 12   /* SLLS.W */
  check a0, 0x7fffffff, 23
  /* clip and rounding shifts */
  li a1, 1000
  od_simd 5, 0, 10, 11, 7    /* CLIP.W to [-128, 127] */
  check a0, 127, 24
  li a1, -5
  od_simd 5, 1, 10, 11, 8    /* CLIPU.W to [0, 255] */
  check a0, 0, 25
  li a1, 7
  od_simd 5, 2, 10, 11, 1    /* SRAR.W */
  check a0, 4, 26
  li a1, 5
  od_simd 5, 3, 10, 11, 1    /* SRARC.W: 2.5 to even */
  check a0, 2, 27
  li a1, 7
  od_simd 5, 3, 10, 11, 1
  check a0, 4, 28
  li a1, 0x7fffffff
  od_simd 5, 2, 10, 11, 1    /* no 32-bit overflow in the rounding add */
  check a0, 0x40000000, 29
  od_simd 5, 2, 10, 11, 0    /* n = 0 */
  check a0, 0x7fffffff, 30
  /* a dependent chain: each result feeds the next SIMD instruction with no stall */
  li a1, 0x00010001
  od_simd 0, 0, 12, 11, 11
  od_simd 0, 0, 12, 12, 11
  od_simd 0, 0, 12, 12, 12
  od_simd 0, 2, 12, 12, 12
  check a2, 0x000c000c, 31
  csrr a0, OD_CSR_DSPSTAT
  check a0, 1, 32            /* SV collected the saturations above */
  csrw OD_CSR_DSPSTAT, zero
  csrr a0, OD_CSR_DSPSTAT
  check a0, 0, 33
  .option pop
  pass
