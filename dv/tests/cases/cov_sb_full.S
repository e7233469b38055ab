/* A full store buffer (LSU page: Cfg.sb_entries = 4 entries of one word, allocated in E1,
 * committed at W, drained from the head when the head's bank is not refused): byte,
 * halfword and word stores into bank 0 of the Y DTCM, one per cycle, under FIXED AXI slave
 * bursts aimed at bank 0 of the Y DTCM's upper half (+axi_traffic=fixed
 * +axi_traffic_bank=0). A sub-word drain holds the bank for its read and its write cycle
 * (TCM page, "Words, lanes and check bits"), and the slave's forced slot (TCM page,
 * "Arbitration") refuses the bank to the core for a cycle now and then, so drains fall
 * behind the stores: a store waits in D for an entry, and event counter 3 with HPM_SB_FULL
 * must count. The last bytes written are read back and compared with the values the stores
 * wrote (later stores to a byte win); the reference model checks every load. */
#include "od_test.h"

#define ROUNDS 40

  .section .ydata, "aw"
  .balign 16
buf:
  .word 0, 0, 0, 0

  .text
TEST_BEGIN
  .option push
  .option norvc
  la s2, buf
  li a1, 0x11
  li a2, 0x22
  li a3, 0x33
  li a4, 0x44
  li a5, 0x5566
  li a6, 0x778899aa
  li t0, 8                     /* HPM_SB_FULL */
  csrw 0x323, t0
  csrw 0xb03, zero
  csrw 0x320, zero
  fence
  .rept ROUNDS
  sb a1, 0(s2)
  sb a2, 1(s2)
  sw a6, 4(s2)
  sb a3, 2(s2)
  sb a4, 3(s2)
  sh a5, 6(s2)
  sb a1, 4(s2)
  sw a6, 0(s2)
  sb a2, 5(s2)
  sh a5, 2(s2)
  sb a3, 0(s2)
  sb a4, 7(s2)
  .endr
  fence
  li t2, 0xf8
  csrw 0x320, t2
  csrr s3, 0xb03
  beqz s3, no_wait
  lw t1, 0(s2)
  check t1, 0x55669933, 2
  lw t1, 4(s2)
  check t1, 0x44662211, 3
  .option pop
  pass
no_wait:
  fail 1
