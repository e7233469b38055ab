/* A full store buffer: byte and halfword stores into one DTCM bank, one per cycle. Each
 * drains as a read-merge-write that holds the bank for its read and its write cycle (TCM
 * page, "Write data and read-merge-write"), so the buffer (Cfg.sb_entries = 4 entries of
 * one word each, LSU page) fills and a store waits in D for an entry: event counter 3 with
 * HPM_SB_FULL must count. The bytes written are then read back and compared with the values
 * the stores wrote (later stores to a byte win); the reference model checks every load. */
#include "od_test.h"

  .data
  .balign 8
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
  li t0, 8                     /* HPM_SB_FULL */
  csrw 0x323, t0
  csrw 0xb03, zero
  csrw 0x320, zero
  fence
  sb a1, 0(s2)
  sb a2, 1(s2)
  sb a3, 2(s2)
  sb a4, 3(s2)
  sb a1, 4(s2)
  sb a2, 5(s2)
  sh a5, 6(s2)
  sb a3, 0(s2)
  sb a4, 1(s2)
  sh a5, 2(s2)
  sb a1, 7(s2)
  sb a2, 4(s2)
  fence
  li t2, 0xf8
  csrw 0x320, t2
  csrr s3, 0xb03
  beqz s3, no_wait
  lw t1, 0(s2)
  check t1, 0x55664433, 2
  lw t1, 4(s2)
  check t1, 0x11662222, 3
  .option pop
  pass
no_wait:
  fail 1
