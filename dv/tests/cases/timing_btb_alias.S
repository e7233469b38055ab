/* Timing: BTB aliasing (the BTB has Cfg.btb_entries entries in sets of two ways indexed by
 * the line address bits above the 8-byte line offset; a taken branch that is not in the table
 * replaces the set's round-robin victim; timing table: "predicted-taken branch or jump, BTB
 * hit: at most 1", "mispredict, including a BTB miss on a taken branch or jump: 3, fixed").
 *
 * Taken branches 256 bytes apart fall into one BTB set in both configurations (32 sets of 8
 * bytes on npu-control, 4 on sensor-hub: 256 is a multiple of both set strides). A loop of
 * blocks, each block on a 256-byte boundary plus a shift: a load, four dependent ALU
 * instructions, then a taken branch to the next block at the block's offset 20 (the last
 * block's branch is the loop's back edge). The load needs slot 0, so a predicted branch never
 * pairs with the first instruction of its target and every variant issues the same pairs.
 * Variant "same": every shift 0, so all the loop's branches share one set; variant "spread":
 * shifts 0, 8, 16, so each branch has a set of its own. The two variants execute the same
 * instructions with the same line layout. With two branches (within the two ways) both
 * variants predict every branch: T_same = T_spread. With three branches (one more than the
 * ways) each allocation evicts the branch that is needed next, so every branch misses:
 * T_same - T_spread = 3 * N * 3 (three evictions per iteration, each costing the mispredict
 * penalty, while the four instructions ahead of each predicted branch hide its fetch bubble).
 * Each loop runs N iterations twice as warm-up (the back edge's bimodal counter saturates and
 * main's branches settle in the BTB), then N and 2N, called from one site in main; T = cost
 * of N iterations. */
#include "od_timing.h"

#define N 16
#define PENALTY 3

/* block: a load (slot 0 only, so it never pairs with the branch into the block), four
 * dependent instructions, then a jump to next at offset 20 */
.macro blk name, next, shift
  .balign 256
  .if \shift
  .skip \shift
  .endif
\name:
  lw t4, 0(s5)
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  j \next
.endm

/* last block: the back edge to head at offset 20, then the return in the next line */
.macro blk_last name, head, shift
  .balign 256
  .if \shift
  .skip \shift
  .endif
\name:
  lw t4, 0(s5)
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a1, a1, -1
  bnez a1, \head
  nop                        /* the return in the next line, outside the set */
  ret
.endm

  .data
  .balign 8
load_word:
  .word 0x600d
/* loop function and iteration count; zero ends the table */
table:
  .word same2, N, same2, N, same2, N, same2, 2 * N
  .word spread2, N, spread2, N, spread2, N, spread2, 2 * N
  .word same3, N, same3, N, same3, N, same3, 2 * N
  .word spread3, N, spread3, N, spread3, N, spread3, 2 * N
  .word 0, 0
  .section .bss
  .balign 8
results:
  .space 4 * 16

  .text
  blk same2, same2_b, 0
  blk_last same2_b, same2, 0
  blk spread2, spread2_b, 0
  blk_last spread2_b, spread2, 8
  blk same3, same3_b, 0
  blk same3_b, same3_c, 0
  blk_last same3_c, same3, 0
  blk spread3, spread3_b, 0
  blk spread3_b, spread3_c, 8
  blk_last spread3_c, spread3, 16

/* T of table row r (four entries per row) into dst */
.macro row_t dst, r
  lw t1, (16 * \r + 12)(s7)
  lw t2, (16 * \r + 8)(s7)
  sub \dst, t1, t2
.endm

TEST_BEGIN
  .option push
  .option norvc
  mv s6, ra
  la s5, load_word
  la s8, table
  la s7, results
  /* main's taken branches (the jalr and the j) at line offsets 0 and 3 of a 32-byte block:
   * outside the shared set (line 2) on sensor-hub */
  .balign 32
  nop
  nop
  nop
  nop
2:
  lw a2, 0(s8)
  beqz a2, 3f
  lw a1, 4(s8)
  csrr t0, mcycle
  jalr ra, 0(a2)
  csrr t1, mcycle
  sub t1, t1, t0
  sw t1, 0(s7)
  addi s8, s8, 8
  addi s7, s7, 4
  j 2b
3:
  mv ra, s6
  la s7, results
  row_t a0, 0
  row_t a1, 1
  check_eq a0, a1, 1         /* two branches in one set: no eviction */
  row_t a0, 2
  row_t a1, 3
  sub a1, a0, a1
  check a1, 3 * N * PENALTY, 2   /* three branches in one set: one eviction per branch */
  .option pop
  pass
