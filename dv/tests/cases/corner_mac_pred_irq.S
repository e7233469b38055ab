/* Corner case: a MAC in E2 feeding an extension instruction predicated on the flags it sets,
 * in the paired slot of the next bundle, with an interrupt between them. An edge source is set
 * pending through IPSET, then after k = 0..15 no-operations (one copy of the sequence per k) a
 * run starts: MAC2.H (slot 1; it sets Z, N and V of its accumulator in E2), then an FGET
 * predicated on Z, N or V of that accumulator (the next bundle, forwarded from the MAC in W)
 * that copies one of its flags into a static flag, then a SIMD add predicated on that static
 * flag. Over the sweep the entry lands between a MAC and its consumer: the MAC retires before
 * the entry and the predicated instruction replays after the return with the flags the shadow
 * stack restores (the handler's own MACs change the flags of both accumulators). The reference
 * model checks every instruction; the testbench (+expect_corner=mac_pred_irq) requires that an
 * entry met a MAC and its predicated consumer. */
#include "od_irq_test.h"
#include "od_dsp_asm.h"

  irq_log_data 4

  .text
  irq_vectors vtab, 2

irq_exception:
  fail 99

/* The handler changes the accumulators and their flags; the shadow stack restores both. */
irq_action:
  li t1, 0x7fff7fff
  mac2_h 0, 6, 6
  mac2_h 1, 6, 6
  mac2_h 3, 6, 6
  ret

/* One try: IPSET, k no-operations, the pairs, then wait for the handler's return. */
.macro try k
  irq_log_reset
  acc_clr 0
  acc_clr 1
  irq_set 1
  .option push
  .option norvc
  .rept \k
  nop
  .endr
  .rept 3
  mac2_h 0, 18, 19           /* a0 += products of s2, s3: flags of accumulator a0 */
  fget 1, 0, 0, 1, 9         /* under Z(a0): f0 = N(a0) */
  od_simd 0, 0, 10, 10, 18, 1    /* under f0 */
  mac2_h 1, 18, 20           /* a1 += 0: Z(a1) set */
  fget 0, 1, 1, 1, 12        /* under !Z(a1): f1 = Z(a1) */
  od_simd 0, 0, 11, 11, 19, 2    /* under f1 */
  mac2_h 0, 19, 19
  fget 1, 2, 0, 1, 10        /* under N(a0): f2 = N(a0) */
  od_simd 0, 0, 12, 12, 18, 3    /* under f2 */
  mac2_h 1, 19, 18
  fget 2, 3, 1, 1, 14        /* under !V(a1): f3 = V(a1) */
  od_simd 0, 0, 13, 13, 19, 4    /* under f3 */
  .endr
  .rept 12
  nop
  .endr
  .option pop
  check_log_len 2, 1 + \k
.endm

TEST_BEGIN
  irq_on vtab
  irq_edge 1, 4
  li s2, 0x00030005          /* operands: products of both signs, zero and non-zero */
  li s3, 0xfffd0002
  li s4, 0
  .set .Lk, 0
  .rept 16
  try .Lk
  .set .Lk, .Lk + 1
  .endr
  pass
