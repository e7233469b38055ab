/* Every dual-issue class pair the pairing rules allow (architecture chapter, "Issue slots and
 * pairing"; decode and issue page, "Pairing"): 119 pairs of older and younger instruction
 * class, each once. Pipe 0 takes branches, jumps, loads, stores and pointer accesses, pipe 1
 * multiply, divide, MAC and SIMD, both pipes the ALU (LUI and AUIPC included), the FP class
 * (FLW in pipe 0, FADD.S in pipe 1) and the branch-file instructions; a DIV pairs only as the
 * older. The two instructions of a pair are independent (the younger reads no register the
 * older writes, they write different registers), the branch is not taken and the jump goes
 * to the next instruction, so nothing is flushed. A FENCE (which issues alone) before each
 * pair starts it at the head of D. Expected: event counter 3 with HPM_DUAL_RETIRE (cycles in
 * which two instructions retire) counts exactly 119 over the pairs, and the last load, PLW
 * and stores read and write the values the program put there; the reference model checks
 * every retired instruction. */
#include "od_dsp_asm.h"
#include "od_test.h"

#define NUM_PAIRS 119

  .data
  .balign 8
buf:
  .word 0x11112222, 0x33334444, 0, 0

  .text
/* One representative instruction per class, as the older (_0: writes t0, ft0, a0 of the
 * MAC, f1) or the younger (_1: t1, ft1, a1, f2) of its pair; sources s0, s1, fs0, fs1, p0 and
 * the buffer at s2 are never written inside the pairs. */
.macro ins_ALU_0
  add t0, s0, s1
.endm
.macro ins_ALU_1
  sub t1, s0, s1
.endm
.macro ins_LUI_0
  lui t0, 0x12345
.endm
.macro ins_LUI_1
  auipc t1, 0x54321
.endm
.macro ins_BRANCH_0
  bne s0, s0, cov_fail
.endm
.macro ins_BRANCH_1
  beq s0, s1, cov_fail
.endm
.macro ins_JUMP_0
  jal zero, .+4
.endm
.macro ins_JUMP_1
  jal zero, .+4
.endm
.macro ins_LOAD_0
  lw t0, 0(s2)
.endm
.macro ins_LOAD_1
  lw t1, 4(s2)
.endm
.macro ins_STORE_0
  sw s0, 8(s2)
.endm
.macro ins_STORE_1
  sw s1, 12(s2)
.endm
.macro ins_MUL_0
  mul t0, s0, s1
.endm
.macro ins_MUL_1
  mulh t1, s0, s1
.endm
.macro ins_DIV_0
  div t0, s0, s1
.endm
.macro ins_FPL_0
  flw ft0, 0(s2)
.endm
.macro ins_FPL_1
  flw ft1, 4(s2)
.endm
.macro ins_FPA_0
  fadd.s ft0, fs0, fs1
.endm
.macro ins_FPA_1
  fmul.s ft1, fs0, fs1
.endm
.macro ins_MAC_0
  mac2_h 0, 8, 9
.endm
.macro ins_MAC_1
  mac2_h 1, 8, 9
.endm
.macro ins_SIMD_0
  od_simd 0, 0, 5, 8, 9        /* ADD.H t0, s0, s1 */
.endm
.macro ins_SIMD_1
  od_simd 0, 1, 6, 8, 9        /* SUB.H t1, s0, s1 */
.endm
.macro ins_FLAG_0
  cmp 0, 1, 8, 9               /* CMP.EQ f1, s0, s1 */
.endm
.macro ins_FLAG_1
  cmp 2, 2, 8, 9               /* CMP.LT f2, s0, s1 */
.endm
.macro ins_AGU_0
  plw 5, 0, 0                  /* PLW t0, [p0] */
.endm
.macro ins_AGU_1
  plw 6, 0, 0                  /* PLW t1, [p0] */
.endm

.macro pair older, younger
  fence
  ins_\older\()_0
  ins_\younger\()_1
.endm

TEST_BEGIN
  .option push
  .option norvc
  la s2, buf
  li s0, 0x00070005
  li s1, 0x00020003
  fmv.w.x fs0, s0
  fmv.w.x fs1, s1
  pset 0, 18                   /* p0 = buf, linear */
  li t0, 14                    /* HPM_DUAL_RETIRE */
  csrw 0x323, t0
  csrw 0xb03, zero
  csrw 0x320, zero             /* every counter counts */
  fence
  fence
  pair ALU, ALU
  pair ALU, LUI
  pair ALU, BRANCH
  pair ALU, JUMP
  pair ALU, LOAD
  pair ALU, STORE
  pair ALU, MUL
  pair ALU, FPA
  pair ALU, MAC
  pair ALU, SIMD
  pair ALU, FLAG
  pair ALU, AGU
  pair LUI, ALU
  pair LUI, LUI
  pair LUI, BRANCH
  pair LUI, JUMP
  pair LUI, LOAD
  pair LUI, STORE
  pair LUI, MUL
  pair LUI, FPA
  pair LUI, MAC
  pair LUI, SIMD
  pair LUI, FLAG
  pair LUI, AGU
  pair BRANCH, ALU
  pair BRANCH, LUI
  pair BRANCH, MUL
  pair BRANCH, FPA
  pair BRANCH, MAC
  pair BRANCH, SIMD
  pair BRANCH, FLAG
  pair JUMP, ALU
  pair JUMP, LUI
  pair JUMP, MUL
  pair JUMP, FPA
  pair JUMP, MAC
  pair JUMP, SIMD
  pair JUMP, FLAG
  pair LOAD, ALU
  pair LOAD, LUI
  pair LOAD, MUL
  pair LOAD, FPA
  pair LOAD, MAC
  pair LOAD, SIMD
  pair LOAD, FLAG
  pair STORE, ALU
  pair STORE, LUI
  pair STORE, MUL
  pair STORE, FPA
  pair STORE, MAC
  pair STORE, SIMD
  pair STORE, FLAG
  pair MUL, ALU
  pair MUL, LUI
  pair MUL, BRANCH
  pair MUL, JUMP
  pair MUL, LOAD
  pair MUL, STORE
  pair MUL, FPL
  pair MUL, FLAG
  pair MUL, AGU
  pair DIV, ALU
  pair DIV, LUI
  pair DIV, BRANCH
  pair DIV, JUMP
  pair DIV, LOAD
  pair DIV, STORE
  pair DIV, FPL
  pair DIV, FLAG
  pair DIV, AGU
  pair FPL, ALU
  pair FPL, LUI
  pair FPA, BRANCH
  pair FPA, JUMP
  pair FPA, LOAD
  pair FPA, STORE
  pair FPL, MUL
  pair FPL, FPA
  pair FPL, MAC
  pair FPL, SIMD
  pair FPL, FLAG
  pair FPA, AGU
  pair MAC, ALU
  pair MAC, LUI
  pair MAC, BRANCH
  pair MAC, JUMP
  pair MAC, LOAD
  pair MAC, STORE
  pair MAC, FPL
  pair MAC, FLAG
  pair MAC, AGU
  pair SIMD, ALU
  pair SIMD, LUI
  pair SIMD, BRANCH
  pair SIMD, JUMP
  pair SIMD, LOAD
  pair SIMD, STORE
  pair SIMD, FPL
  pair SIMD, FLAG
  pair SIMD, AGU
  pair FLAG, ALU
  pair FLAG, LUI
  pair FLAG, BRANCH
  pair FLAG, JUMP
  pair FLAG, LOAD
  pair FLAG, STORE
  pair FLAG, MUL
  pair FLAG, FPA
  pair FLAG, MAC
  pair FLAG, SIMD
  pair FLAG, FLAG
  pair FLAG, AGU
  pair AGU, ALU
  pair AGU, LUI
  pair AGU, MUL
  pair AGU, FPA
  pair AGU, MAC
  pair AGU, SIMD
  pair AGU, FLAG
  fence
  li t2, 0xf8
  csrw 0x320, t2               /* counters 3..7 stop */
  csrr a1, 0xb03
  check a1, NUM_PAIRS, 1
  lw a2, 8(s2)
  check_eq a2, s0, 2
  lw a2, 12(s2)
  check_eq a2, s1, 3
  check t0, 0x11112222, 4      /* the last older: PLW t0, [p0] */
  .option pop
  pass
cov_fail:
  fail 5
