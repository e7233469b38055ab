/* Physical memory protection in the core, four entries (both configurations).
 * CSRs: WARL rules (bits [6:5] read 0, the reserved R = 0 and W = 1 keeps the byte, an entry
 * above the implemented ones reads 0). User mode with NA4, NAPOT and TOR entries: loads and
 * stores allowed by their entry, a load denied by a lower-numbered entry inside a larger
 * allowed one, a store to a read-only entry, a load and a fetch that no entry matches (each an
 * access fault with mtval the address). Machine mode ignores unlocked entries and obeys a
 * locked one; a locked entry and its pmpaddr ignore writes, and so does pmpaddr(i-1) below a
 * locked TOR entry. The trap handler appends (mcause, mtval) records. */
#include "od_test.h"

#define PMP_NA4    0x10
#define PMP_NAPOT  0x18
#define PMP_TOR    0x08
#define PMP_R      0x01
#define PMP_W      0x02
#define PMP_X      0x04
#define PMP_L      0x80
#define ITCM_BASE  0x80000000
#define CODE_BYTES 8192

  .section .data
  .balign 32
rw_buf:
  .word 0x10101010, 0x20202020, 0x30303030, 0x40404040
  .word 0, 0, 0, 0
  .balign 32
ro_buf:
  .word 0xa5a5a5a5, 0, 0, 0, 0, 0, 0, 0

  .section .ydata, "aw"
  .balign 4
y_word:
  .word 0x0badcafe

  .section .axidata, "awx"
  .balign 8
axi_fn:
  li a0, 0x77
  ret

  .section .bss
  .balign 4
rec_count:
  .word 0
rec:
  .space 8 * 16

  .text
  .balign 4
handler:
  la t1, rec_count
  lw t2, 0(t1)
  slli t0, t2, 3
  add t0, t0, t1
  csrr t3, mcause
  sw t3, 4(t0)
  csrr t3, mtval
  sw t3, 8(t0)
  addi t2, t2, 1
  sw t2, 0(t1)
  csrr t3, mcause
  li t0, 8
  beq t3, t0, 2f
  li t0, 1
  beq t3, t0, 1f
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  csrw mepc, s11
  mret
2:
  /* ECALL from user mode: continue in machine mode at s10 */
  jr s10

/* Checks record n: mcause and mtval (a register). */
.macro check_rec n, cause, tval_reg, code
  la t0, rec
  lw t1, 8 * \n(t0)
  check t1, \cause, \code
  lw t1, 8 * \n + 4(t0)
  check_eq t1, \tval_reg, \code + 100
.endm

/* Enters user mode at label. */
.macro enter_user label
  li t0, 0x1800
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

TEST_BEGIN
  .option push
  .option norvc
  la t0, handler
  csrw mtvec, t0
  la s1, rw_buf
  la s2, ro_buf
  la s3, y_word
  la s4, axi_fn
  /* the AXI function runs in machine mode, where no entry matches */
  jalr s4
  check a0, 0x77, 1
  /* WARL: unimplemented entry 15 reads 0 */
  li t0, -1
  csrw pmpaddr15, t0
  csrr t1, pmpaddr15
  check t1, 0, 2
  /* entry 0: NA4 over rw_buf + 8, no permission; entry 1: NAPOT rw_buf (32 bytes) RW;
   * entry 2: NAPOT ro_buf (32 bytes) R; entry 3: NAPOT code (8 KB) X */
  addi t0, s1, 8
  srli t0, t0, 2
  csrw pmpaddr0, t0
  srli t0, s1, 2
  ori t0, t0, 3
  csrw pmpaddr1, t0
  srli t0, s2, 2
  ori t0, t0, 3
  csrw pmpaddr2, t0
  li t0, (ITCM_BASE >> 2) | (CODE_BYTES / 8 - 1)
  csrw pmpaddr3, t0
  li t0, ((PMP_NAPOT | PMP_X) << 24) | ((PMP_NAPOT | PMP_R) << 16) | \
         ((PMP_NAPOT | PMP_R | PMP_W) << 8) | 0x70
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li t2, ((PMP_NAPOT | PMP_X) << 24) | ((PMP_NAPOT | PMP_R) << 16) | \
         ((PMP_NAPOT | PMP_R | PMP_W) << 8) | PMP_NA4
  check_eq t1, t2, 3
  /* reserved R = 0, W = 1 in byte 0: that byte keeps its value */
  li t0, 0x12
  csrw pmpcfg0, t2
  csrrs zero, pmpcfg0, t0
  csrr t1, pmpcfg0
  check_eq t1, t2, 4
  /* machine mode ignores the unlocked entries */
  lw a1, 8(s1)
  check a1, 0x30303030, 5
  sw a1, 0(s2)
  lw a1, 0(s2)
  check a1, 0x30303030, 6
  li a1, 0xa5a5a5a5
  sw a1, 0(s2)
  lw a1, 0(s3)
  check a1, 0x0badcafe, 7
  /* user mode, first phase */
  la s10, m_back1
  la s11, u1_after_fetch
  enter_user u_code1
u_code1:
  lw a1, 0(s1)               /* allowed by entry 1 */
  li a2, 0x5555aaaa
  sw a2, 4(s1)               /* allowed by entry 1 */
  lw a3, 4(s1)
  lw a4, 8(s1)               /* entry 0 denies: record 0 */
  lw a5, 0(s2)               /* entry 2 allows the load */
  sw a2, 0(s2)               /* entry 2 denies the store: record 1 */
  lw a6, 0(s3)               /* no entry: record 2 */
  jalr s4                    /* fetch with no entry: record 3 */
u1_after_fetch:
  ecall                      /* record 4 */
  fail 8
m_back1:
  check a1, 0x10101010, 10
  check a3, 0x5555aaaa, 11
  check a4, 0, 12
  check a5, 0xa5a5a5a5, 13
  check a6, 0, 14
  la t0, rec_count
  lw t1, 0(t0)
  check t1, 5, 15
  addi t2, s1, 8
  check_rec 0, 5, t2, 16
  check_rec 1, 7, s2, 17
  check_rec 2, 5, s3, 18
  check_rec 3, 1, s4, 19
  lw t1, 0(s2)
  check t1, 0xa5a5a5a5, 20
  /* second phase: entry 2 OFF with pmpaddr2 the bottom of entry 3, TOR over the code */
  li t0, ITCM_BASE >> 2
  csrw pmpaddr2, t0
  li t0, (ITCM_BASE + CODE_BYTES) >> 2
  csrw pmpaddr3, t0
  li t0, ((PMP_TOR | PMP_X) << 24) | ((PMP_NAPOT | PMP_R | PMP_W) << 8) | PMP_NA4
  csrw pmpcfg0, t0
  la s10, m_back2
  enter_user u_code2
u_code2:
  li a5, 0
  lw a5, 0(s2)               /* no entry now: record 5 */
  lw a3, 12(s1)
  ecall                      /* record 6 */
  fail 21
m_back2:
  check a5, 0, 22
  check a3, 0x40404040, 23
  la t0, rec_count
  lw t1, 0(t0)
  check t1, 7, 24
  check_rec 5, 5, s2, 25
  /* lock entry 1 read-only: machine mode obeys it, and it ignores writes */
  li t0, ((PMP_TOR | PMP_X) << 24) | ((PMP_L | PMP_NAPOT | PMP_R) << 8) | PMP_NA4
  csrw pmpcfg0, t0
  lw a1, 0(s1)
  check a1, 0x10101010, 26
  li a2, 0x1234
  sw a2, 0(s1)               /* record 7 */
  lw a1, 0(s1)
  check a1, 0x10101010, 27
  la t0, rec_count
  lw t1, 0(t0)
  check t1, 8, 28
  check_rec 7, 7, s1, 29
  csrr t2, pmpaddr1
  csrw pmpaddr1, zero
  csrr t1, pmpaddr1
  check_eq t1, t2, 30
  li t0, (PMP_NAPOT | PMP_R | PMP_W) << 8
  csrs pmpcfg0, t0
  csrr t1, pmpcfg0
  li t2, ((PMP_TOR | PMP_X) << 24) | ((PMP_L | PMP_NAPOT | PMP_R) << 8) | PMP_NA4
  check_eq t1, t2, 31
  /* lock the TOR entry 3: pmpaddr2 (its bottom) and pmpaddr3 ignore writes; byte 2 does not */
  li t0, PMP_L << 24
  csrs pmpcfg0, t0
  csrr t2, pmpaddr2
  csrw pmpaddr2, zero
  csrr t1, pmpaddr2
  check_eq t1, t2, 32
  csrr t2, pmpaddr3
  csrw pmpaddr3, zero
  csrr t1, pmpaddr3
  check_eq t1, t2, 33
  li t0, (PMP_NA4 | PMP_R) << 16
  csrs pmpcfg0, t0
  csrr t1, pmpcfg0
  li t2, ((PMP_L | PMP_TOR | PMP_X) << 24) | ((PMP_NA4 | PMP_R) << 16) | \
         ((PMP_L | PMP_NAPOT | PMP_R) << 8) | PMP_NA4
  check_eq t1, t2, 34
  /* machine-mode code still runs under the locked X-only entry 3 */
  lw a1, 4(s1)
  check a1, 0x5555aaaa, 35
  .option pop
  pass
