/* od_timing.h: cycle measurement of the timing programs.
 *
 * time_block runs n copies and then 2n copies of a block, each between two reads of mcycle,
 * and leaves dst = cycles(2n copies) - cycles(n copies): the cost of n copies in steady
 * state, with the fixed cost of entering and leaving the block (counter reads, pipeline
 * fill) cancelled. Each run starts on an 8-byte boundary so both see the same fetch-line
 * alignment. Uses t0, t1 and s11; the block must not. Timing programs are 32-bit code
 * (norvc) without linker relaxation (norelax) so that instruction positions are exact.
 */
#ifndef OD_TIMING_H
#define OD_TIMING_H

#include "od_test.h"

  .option norvc
  .option norelax

.macro time_block dst, body, n
  .balign 8
  csrr t0, mcycle
  .rept \n
  \body
  .endr
  csrr t1, mcycle
  sub s11, t1, t0
  .balign 8
  csrr t0, mcycle
  .rept 2 * \n
  \body
  .endr
  csrr t1, mcycle
  sub \dst, t1, t0
  sub \dst, \dst, s11
.endm

#endif
