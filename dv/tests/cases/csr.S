/* Zicsr: CSRRW, CSRRS, CSRRC and their immediate forms on mscratch, read-only identity
 * CSRs (misa, mhartid), reads with rs1 = x0 that do not write, and the counters: mcycle and
 * minstret increase, minstret counts retired instructions exactly, cycle and instret mirror
 * mcycle and minstret. The counter values are not architectural constants, so this program
 * is checked against the reference model only. */
#include "od_test.h"

TEST_BEGIN
  li a1, 0x12345678
  csrw mscratch, a1
  csrr a2, mscratch
  check a2, 0x12345678, 1
  li a3, 0x0000ff00
  csrrs a4, mscratch, a3
  check a4, 0x12345678, 2
  csrr a4, mscratch
  check a4, 0x1234ff78, 3
  csrrc a4, mscratch, a1
  check a4, 0x1234ff78, 4
  csrr a4, mscratch
  check a4, 0x0000a900, 5
  csrrwi a4, mscratch, 0x15
  check a4, 0x0000a900, 6
  csrrsi a4, mscratch, 0x0a
  check a4, 0x15, 7
  csrrci a4, mscratch, 0x01
  check a4, 0x1f, 8
  csrr a4, mscratch
  check a4, 0x1e, 9
  csrrs a4, mscratch, zero
  check a4, 0x1e, 10
  csrr a5, misa
  check a5, 0x40901124, 11
  csrr a5, mhartid
  check a5, 0, 12
  csrr a5, mvendorid
  check a5, 0, 13
  /* counters */
  csrr s0, mcycle
  csrr s1, minstret
  nop
  nop
  nop
  csrr s2, minstret
  csrr s3, mcycle
  sub a1, s2, s1
  check a1, 4, 14             /* three nops and the first minstret read retired between */
  bltu s0, s3, 1f
  fail 15
1:
  csrr s4, cycle
  csrr s5, mcycle
  bgeu s5, s4, 2f
  fail 16
2:
  csrr s4, instret
  csrr s5, minstret
  sub a1, s5, s4
  check a1, 1, 17
  csrr a1, mcycleh
  csrr a1, minstreth
  check a1, 0, 18
  /* mcycle is writable */
  csrw mcycle, zero
  csrr a1, mcycle
  li a2, 1000
  bltu a1, a2, 3f
  fail 19
3:
  pass
