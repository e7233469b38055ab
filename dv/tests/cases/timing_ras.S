/* Timing: return-stack prediction (timing table: "return (JALR predicted by the return
 * stack), correct: at most 1"; "mispredict ... wrong return address: 3, fixed"; fetch unit
 * page: the return stack has Cfg.ras_depth entries and a push onto a full stack overwrites
 * the oldest entry). Depth D = 4 on npu-control, 2 on sensor-hub, told apart by the end of
 * the X DTCM (__stack_top) in the memory map.
 *
 * A chain of depth k is k nested call/return pairs: a call of a function that calls the next
 * level, down to a leaf. A loop runs two chains per iteration from two call sites A and B.
 * Variant "alt" calls the same chain from both sites, so the outermost return alternates
 * between two return addresses and only the return stack can predict it (the BTB's target is
 * the previous one). Variant "fix" calls from site B a copy of the outermost function, so
 * every return always goes to one address. Variant "nst" is the chain of depth D + 1 with one
 * middle level called and left through t2 (neither a push nor a pop), so it needs only D
 * entries. The variants of one depth execute the same instructions with the same line
 * layout. Each function runs four dependent instructions before its return, so that a
 * correctly predicted return costs no bubble. Each loop runs N iterations twice as warm-up
 * (the back edge's bimodal counter saturates), then N and 2N; T = cost of N iterations.
 * Expected: for k <= D every return is predicted: T_alt(k) = T_fix(k); at k = D + 1 the
 * outermost return of each chain finds the stack empty (the BTB's target is the other site)
 * and mispredicts: T_alt(D+1) - T_nst(D+1) = 2 * N * 3 (and, on npu-control, T_alt(5) -
 * T_fix(5) the same). Sensor-hub's 8-entry BTB holds every branch of each loop: the
 * functions sit on 32-byte boundaries (each BTB set once per 32 bytes) and the copy of the
 * leaf one line further, so that no set holds more than its two ways. All loops are called
 * from one site (jalr in main's table loop) so that every run starts from the same predictor
 * state. */
#include "od_timing.h"

#define N 16
#define PENALTY 3
#define SENSOR_HUB_STACK_TOP 0x80101000

/* chain function: save ra, call the next level, four dependent ALU instructions, return;
 * 32 bytes on a 32-byte boundary, so every function has the same line layout */
.macro chain_fn name, next, save
  .balign 32
\name:
  mv \save, ra
  jal ra, \next
  mv ra, \save
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  ret
.endm

/* the same, calling the next level through t2: no return-stack push */
.macro chain_fn_t2 name, next, save
  .balign 32
\name:
  mv \save, ra
  jal t2, \next
  mv ra, \save
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  ret
.endm

/* level entered through t2 and left through t2: neither a push nor a pop */
.macro t2_fn name, next, save
  .balign 32
\name:
  mv \save, t2
  jal ra, \next
  mv t2, \save
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  jalr zero, 0(t2)
.endm

/* leaf; skip = bytes left out after the 32-byte boundary */
.macro leaf_fn name, skip=0
  .balign 32
  .if \skip
  .skip \skip
  .endif
\name:
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  addi a4, a4, 1
  ret
.endm

/* loop of a1 iterations, two calls per iteration (site A calls fa, site B calls fb) */
.macro ras_loop name, fa, fb
  .balign 32
\name:
  mv s10, ra
  nop
1:
  jal ra, \fa
  .rept 7
  addi a5, a5, 1
  .endr
  jal ra, \fb
  .rept 8
  addi a5, a5, 1
  .endr
  addi a1, a1, -1
  bnez a1, 1b
  mv ra, s10
  ret
.endm

  .data
  .balign 8
/* loop function and iteration count; zero ends the table */
table_npu:
  .word alt_1, N, alt_1, N, alt_1, N, alt_1, 2 * N
  .word fix_1, N, fix_1, N, fix_1, N, fix_1, 2 * N
  .word alt_2, N, alt_2, N, alt_2, N, alt_2, 2 * N
  .word fix_2, N, fix_2, N, fix_2, N, fix_2, 2 * N
  .word alt_3, N, alt_3, N, alt_3, N, alt_3, 2 * N
  .word fix_3, N, fix_3, N, fix_3, N, fix_3, 2 * N
  .word alt_4, N, alt_4, N, alt_4, N, alt_4, 2 * N
  .word fix_4, N, fix_4, N, fix_4, N, fix_4, 2 * N
  .word alt_5, N, alt_5, N, alt_5, N, alt_5, 2 * N
  .word fix_5, N, fix_5, N, fix_5, N, fix_5, 2 * N
  .word nst_5, N, nst_5, N, nst_5, N, nst_5, 2 * N
  .word 0, 0
table_sensor:
  .word alt_1, N, alt_1, N, alt_1, N, alt_1, 2 * N
  .word fix_1, N, fix_1, N, fix_1, N, fix_1, 2 * N
  .word alt_2, N, alt_2, N, alt_2, N, alt_2, 2 * N
  .word fix_2, N, fix_2, N, fix_2, N, fix_2, 2 * N
  .word alt_3, N, alt_3, N, alt_3, N, alt_3, 2 * N
  .word nst_3, N, nst_3, N, nst_3, N, nst_3, 2 * N
  .word 0, 0
  .section .bss
  .balign 8
/* cycles of each table entry */
results:
  .space 4 * 44

  .text
  chain_fn g1, g2, s1
  chain_fn g2, g3, s2
  chain_fn g3, g4, s3
  chain_fn g4, g5, s4
  leaf_fn g5
  chain_fn h1, g2, s1
  chain_fn h2, g3, s2
  chain_fn h3, g4, s3
  chain_fn h4, g5, s4
  leaf_fn h5, 8
  chain_fn x1, x2, s1
  chain_fn_t2 x2, x3, s2
  t2_fn x3, g4, s3
  chain_fn_t2 y3, y4, s3
  t2_fn y4, g5, s4
  ras_loop alt_1, g5, g5
  ras_loop fix_1, g5, h5
  ras_loop alt_2, g4, g4
  ras_loop fix_2, g4, h4
  ras_loop alt_3, g3, g3
  ras_loop fix_3, g3, h3
  ras_loop alt_4, g2, g2
  ras_loop fix_4, g2, h2
  ras_loop alt_5, g1, g1
  ras_loop fix_5, g1, h1
  ras_loop nst_5, x1, x1
  ras_loop nst_3, y3, y3

/* T of table row r (0-based, four entries per row) into dst */
.macro row_t dst, r
  lw t1, (16 * \r + 12)(s7)
  lw t2, (16 * \r + 8)(s7)
  sub \dst, t1, t2
.endm

TEST_BEGIN
  .option push
  .option norvc
  mv s6, ra
  li s9, 4                   /* D */
  la s8, table_npu
  la t2, __stack_top
  li t3, SENSOR_HUB_STACK_TOP
  bne t2, t3, 1f
  li s9, 2
  la s8, table_sensor
1:
  la s7, results
  .balign 8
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
  /* rows: 2(k-1) alt, 2(k-1)+1 fix; then nst(D + 1) */
  row_t a0, 0
  row_t a1, 1
  check_eq a0, a1, 1         /* k = 1: predicted */
  row_t a0, 2
  row_t a1, 3
  check_eq a0, a1, 2         /* k = 2 <= D: predicted */
  li t3, 2
  beq s9, t3, 5f
  /* npu-control, D = 4 */
  row_t a0, 4
  row_t a1, 5
  check_eq a0, a1, 3         /* k = 3: predicted */
  row_t a0, 6
  row_t a1, 7
  check_eq a0, a1, 4         /* k = 4 = D: predicted */
  row_t a0, 8
  row_t a1, 9
  sub a1, a0, a1
  check a1, 2 * N * PENALTY, 5   /* k = 5 = D + 1: the outermost return mispredicts */
  row_t a1, 10
  sub a1, a0, a1
  check a1, 2 * N * PENALTY, 6
  j 6f
5:
  /* sensor-hub, D = 2 */
  row_t a0, 4
  row_t a1, 5
  sub a1, a0, a1
  check a1, 2 * N * PENALTY, 7   /* k = 3 = D + 1 */
6:
  .option pop
  pass
