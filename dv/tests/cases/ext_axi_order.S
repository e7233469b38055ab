/* Ordering of AXI loads after AXI stores (programmer's model, "Memory attributes"; timing
 * chapter, "Accesses outside the DTCMs", row "load after a store outside the DTCMs"): a load
 * from device memory is not granted while an earlier store to device memory waits for its B
 * response, a load from memory not while an earlier store to its 8-byte granule does; other
 * loads do not wait for stores. Each case, a store followed by a load, is timed once with the
 * AXI memory agent's write-response latency at B1 and once at B2 (simulation register
 * axi_slave_ctl word 1; reads answered with L = 1): the load that waits for the B response
 * takes exactly B2 - B1 cycles more, the one that does not the same cycles:
 *   1 SW device word D1, LW device word D0            waits: B2 - B1
 *   2 SW memory word G, LW memory word G + 4          waits (same granule): B2 - B1
 *   3 SW memory word G, LW memory word G + 8          no wait: 0
 *   4 SW memory word G, LW device word D0             no wait: 0
 *   5 SW device word D1, LW memory word G + 8         no wait: 0
 * Before each timing every earlier store has its B response (a device load, loads of both
 * granules and a delay). The loaded values are checked by the program and the model. */
#include "od_ext.h"

#define B1 2
#define B2 22
#define SETTLE 60

  ext_ctl_data

  .section .axidata, "aw"
  .balign 8
gran:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444

.macro settle
  lw t2, 0(s2)
  lw t2, 0(s3)
  lw t2, 8(s3)
  li t2, SETTLE
.Ls\@:
  addi t2, t2, -1
  bnez t2, .Ls\@
.endm

.macro time_once dst, st_op, st_off, st_base, ld_off, ld_base
  settle
  .balign 8
  csrr t0, mcycle
  \st_op a2, \st_off(\st_base)
  lw a1, \ld_off(\ld_base)
  csrr t1, mcycle
  sub \dst, t1, t0
.endm

/* case k: the store and the load at both write-response latencies; dst = cycles(B2) - cycles(B1) */
.macro order_case dst, st_off, st_base, ld_off, ld_base
  ext_b_latency B1
  time_once s4, sw, \st_off, \st_base, \ld_off, \ld_base
  ext_b_latency B2
  time_once s5, sw, \st_off, \st_base, \ld_off, \ld_base
  sub \dst, s5, s4
.endm

TEST_BEGIN
  .option push
  .option norvc
  li s2, EXT_DEV
  la s3, gran
  li a2, 0x0d0d0d0d
  sw a2, 0(s2)
  sw a2, 8(s2)
  ext_rd_latency 1

  order_case s0, 8, s2, 0, s2
  check_eq a1, a2, 1
  check s0, B2 - B1, 2

  order_case s0, 0, s3, 4, s3
  check a1, 0x22222222, 3
  check s0, B2 - B1, 4

  order_case s0, 0, s3, 8, s3
  check a1, 0x33333333, 5
  check s0, 0, 6

  order_case s0, 0, s3, 0, s2
  check_eq a1, a2, 7
  check s0, 0, 8

  order_case s0, 8, s2, 8, s3
  check a1, 0x33333333, 9
  check s0, 0, 10

  lw t2, 0(s3)
  check_eq t2, a2, 11
  ext_b_latency 0
  ext_rd_latency 0
  settle
  .option pop
  pass
