/* od_irq.h: interrupt controller and shadow stack of the Omaha-DSP core: register offsets
 * and fields, trap-unit CSRs, a header-only C driver, and assembly macros for the vector
 * table and the shadow-stack spill and refill handler.
 *
 * The controller's registers sit at OD_IRQ_BASE (the core-local peripheral region); only
 * aligned 32-bit loads and stores reach them (a byte or halfword access is an access fault).
 * Source i enters with mcause = 0x8000_0000 | (32 + i) at its SRC_VEC handler when HWV is
 * set, else at mtvec.BASE + 4 * (32 + i) in vectored mode (the table 512-byte aligned: the
 * word is formed by concatenation); source 64 is the bus-error source. The defines are usable from assembly; the driver functions from C only.
 */
#ifndef OD_IRQ_H
#define OD_IRQ_H

#include "od_csr.h"

#define OD_IRQ_BASE        0x80300000

/* Register offsets (word w of a banked vector holds sources 32w..32w+31) */
#define OD_IRQ_INFO        0x0000 /* RO [7:0] sources, [11:8] priority bits, [15:12] latency */
#define OD_IRQ_CTRL        0x0004 /* RW [0] EN, [7:4] THRESH (0: none) */
#define OD_IRQ_STATUS      0x0008 /* RO [6:0] ID, [11:8] LEVEL, [30] PRESENT, [31] REQ */
#define OD_IRQ_SWI         0x000C /* WO [6:0] SRC, [31] SET: set (1) or clear (0) its pending bit */
#define OD_IRQ_BERR        0x0010 /* RW1C [0] FLAG: a write failed; write 1 to clear */
#define OD_IRQ_BERR_ADDR   0x0014 /* RO first failing address since FLAG was clear */
#define OD_IRQ_BERR_CTRL   0x0018 /* RW [0] IE of the bus-error source, [1] ACTIVE (RO) */
#define OD_IRQ_IE(w)       (0x0100 + 4 * (w))
#define OD_IRQ_IP(w)       (0x0108 + 4 * (w)) /* write: edge sources take the bit */
#define OD_IRQ_IPSET(w)    (0x0110 + 4 * (w)) /* WO: 1 sets an edge source's pending bit */
#define OD_IRQ_IPCLR(w)    (0x0118 + 4 * (w)) /* WO: 1 clears it */
#define OD_IRQ_TRIG(w)     (0x0120 + 4 * (w)) /* 0 level (high), 1 rising edge */
#define OD_IRQ_ACTIVE(w)   (0x0128 + 4 * (w)) /* RO: taken, handler not returned */
#define OD_IRQ_EFFPRIO(k)  (0x0200 + 4 * (k)) /* RO: source 8k+j in [4j+3:4j], k = 0..8 */
#define OD_IRQ_SRC_CFG(i)  (0x1000 + 4 * (i))
#define OD_IRQ_SRC_VEC(i)  (0x2000 + 4 * (i)) /* [31:2] handler address, [0] HWV */

/* IC_CTRL fields */
#define OD_IRQ_CTRL_EN           0x1
#define OD_IRQ_CTRL_THRESH(t)    (((t) & 0xf) << 4)
/* IC_CTRL.THRESH = 0 is no threshold; t = 1..15 holds back levels 0..t. */
/* SRC_CFG fields: PRIO 0..15, every level usable (level 0 interrupts thread code; IE keeps a
 * source from being taken); morphing moves the effective priority by MSTEP towards MLIMIT
 * every MPERIOD cycles while the source waits (pending, enabled, not active) */
#define OD_IRQ_CFG_PRIO(p)       ((p) & 0xf)
#define OD_IRQ_CFG_MLIMIT(l)     (((l) & 0xf) << 4)
#define OD_IRQ_CFG_MSTEP(s)      (((s) & 0xf) << 8)
#define OD_IRQ_CFG_MDIR_LOWER    (1 << 12)
#define OD_IRQ_CFG_MEN           (1 << 13)
#define OD_IRQ_CFG_MPERIOD(n)    (((n) & 0xffff) << 16)

/* SRC_VEC: handler table entry; with HWV the entry goes to the handler itself */
#define OD_IRQ_VEC_HWV           0x1

/* IC_SWI: software interrupt of edge source src */
#define OD_IRQ_SWI_SET(src)      (0x80000000 | ((src) & 0x7f))
#define OD_IRQ_SWI_CLEAR(src)    ((src) & 0x7f)

/* The bus-error source: its number in every configuration (SRC_CFG, SRC_VEC, EFFPRIO[8]) */
#define OD_IRQ_SRC_BUS_ERROR     64

/* Causes and vectors */
#define OD_IRQ_CAUSE_BASE        32
#define OD_IRQ_MCAUSE(i)         (0x80000000 | (OD_IRQ_CAUSE_BASE + (i)))
#define OD_MIE_MEIE              0x800 /* mie.MEIE gates every controller source */

/* Trap-unit CSRs of the shadow stack (machine mode) */
#define OD_CSR_SHWSEL            0x7C1 /* [4:0] word of the oldest frame in SHWDATA */
#define OD_CSR_SHWDATA           0x7C2 /* read/write that word */
/* SHSTAT fields */
#define OD_SHSTAT_DEPTH_MASK     0x0000000f
#define OD_SHSTAT_CAPACITY_SHIFT 4
#define OD_SHSTAT_OVF            0x00000100 /* overflow or refill exception being handled */
#define OD_SHSTAT_REFILL         0x00000200 /* it is a refill */
#define OD_SHSTAT_XSAT           0x00000800 /* an exception at XNEST = 15 was not counted */
#define OD_SHSTAT_SPILLED_SHIFT  16
#define OD_SHSTAT_CMD_DROP       0x40000000 /* remove the oldest frame (it has been spilled) */
#define OD_SHSTAT_CMD_INSERT     0x80000000 /* add a zero frame below the oldest */
#define OD_SH_FRAME_WORDS        19
#define OD_SH_FRAME_BYTES        (4 * OD_SH_FRAME_WORDS)
/* Frame word 2: [0] MPIE, [2:1] MPP, [8:4] running level, [15:9] source ([3] reads 0) */
#define OD_SH_W2_LEVEL_SHIFT     4          /* 5 bits: 0 thread mode, 16 + L level L */
#define OD_SH_W2_SRC_SHIFT       9
/* Frame word 9: DSPFLAGS layout, [20] DSPSTAT.SV, [21] LBCTL.LOCK; word 18: DSPXV */
#define OD_SH_W9_SV              0x00100000
#define OD_SH_W9_LBCTL_LOCK      0x00200000

#ifdef __ASSEMBLER__

/* Vector table for mtvec mode 1, first part: label name (aligned to 512 bytes, as vectored
 * entry forms the table word by concatenation), then the
 * words of causes 0..31 (word 0 takes every exception) jumping to exc_label. The word of
 * source i (cause 32 + i) follows: the program lists `j handler` for sources 0, 1, ... */
.macro OD_IRQ_VECTORS_HEAD name, exc_label
  .balign 512
\name:
  .rept 32
  j \exc_label
  .endr
.endm

/* Shadow-stack spill and refill handler (entered as the exception EXC_SHADOW_OVERFLOW, with
 * MIE = 0). mscratch must hold the address of the save area of OD_SHADOW_SPILL_DATA. Overflow
 * (SHSTAT.REFILL = 0): the oldest frame is read through SHWSEL/SHWDATA into the software
 * stack and dropped. Refill (REFILL = 1): a frame is inserted and written from the newest
 * spilled one. Then MRET, which restores the trap state saved by the exception. Uses no
 * register it does not restore; touches only the save area and the spill stack. */
.macro OD_SHADOW_SPILL_HANDLER label
\label:
  csrrw t0, mscratch, t0
  sw t1, 0(t0)
  sw t2, 4(t0)
  sw t3, 8(t0)
  lw t1, 12(t0)
  csrr t2, OD_CSR_SHSTAT
  andi t2, t2, OD_SHSTAT_REFILL
  bnez t2, .Lod_refill\@
  li t2, 0
.Lod_spill_word\@:
  csrw OD_CSR_SHWSEL, t2
  csrr t3, OD_CSR_SHWDATA
  sw t3, 0(t1)
  addi t1, t1, 4
  addi t2, t2, 1
  li t3, OD_SH_FRAME_WORDS
  bltu t2, t3, .Lod_spill_word\@
  li t3, OD_SHSTAT_CMD_DROP
  csrw OD_CSR_SHSTAT, t3
  j .Lod_done\@
.Lod_refill\@:
  addi t1, t1, -OD_SH_FRAME_BYTES
  li t3, OD_SHSTAT_CMD_INSERT
  csrw OD_CSR_SHSTAT, t3
  li t2, 0
.Lod_refill_word\@:
  csrw OD_CSR_SHWSEL, t2
  slli t3, t2, 2
  add t3, t3, t1
  lw t3, 0(t3)
  csrw OD_CSR_SHWDATA, t3
  addi t2, t2, 1
  li t3, OD_SH_FRAME_WORDS
  bltu t2, t3, .Lod_refill_word\@
.Lod_done\@:
  sw t1, 12(t0)
  lw t1, 0(t0)
  lw t2, 4(t0)
  lw t3, 8(t0)
  csrrw t0, mscratch, t0
  mret
.endm

/* Save area (label) and spill stack for nframes frames, in .bss. */
.macro OD_SHADOW_SPILL_DATA label, nframes
  .pushsection .bss
  .balign 4
\label:
  .space 16
\label\()_stack:
  .space OD_SH_FRAME_BYTES * \nframes
  .popsection
.endm

/* Points mscratch at the save area and resets the spill stack. Uses t0, t1. */
.macro OD_SHADOW_SPILL_INIT label
  la t0, \label
  la t1, \label\()_stack
  sw t1, 12(t0)
  csrw mscratch, t0
.endm

#else /* C */

#include <stdint.h>

static inline volatile uint32_t *od_irq_reg(uint32_t offset)
{
  return (volatile uint32_t *)(OD_IRQ_BASE + offset);
}

static inline uint32_t od_irq_sources(void)
{
  return *od_irq_reg(OD_IRQ_INFO) & 0xff;
}

/* Source set-up: trigger (1 edge, 0 level), priority (0..15), enable. */
static inline void od_irq_setup(unsigned src, int edge, unsigned prio, int enable)
{
  uint32_t bit = 1u << (src & 31);
  unsigned w = src >> 5;
  *od_irq_reg(OD_IRQ_SRC_CFG(src)) = OD_IRQ_CFG_PRIO(prio);
  uint32_t trig = *od_irq_reg(OD_IRQ_TRIG(w));
  *od_irq_reg(OD_IRQ_TRIG(w)) = edge ? (trig | bit) : (trig & ~bit);
  uint32_t ie = *od_irq_reg(OD_IRQ_IE(w));
  *od_irq_reg(OD_IRQ_IE(w)) = enable ? (ie | bit) : (ie & ~bit);
}

/* Morphing: from prio, move by step towards limit every period cycles while waiting. */
static inline void od_irq_morph(unsigned src, unsigned prio, unsigned limit, unsigned step,
                                int lower, unsigned period)
{
  *od_irq_reg(OD_IRQ_SRC_CFG(src)) = OD_IRQ_CFG_PRIO(prio) | OD_IRQ_CFG_MLIMIT(limit) |
                                     OD_IRQ_CFG_MSTEP(step) |
                                     (lower ? OD_IRQ_CFG_MDIR_LOWER : 0) | OD_IRQ_CFG_MEN |
                                     OD_IRQ_CFG_MPERIOD(period);
}

/* Bus-error source: priority, enable; the handler reads the address and clears the flag. */
static inline void od_irq_bus_error_setup(unsigned prio, int enable)
{
  *od_irq_reg(OD_IRQ_SRC_CFG(OD_IRQ_SRC_BUS_ERROR)) = OD_IRQ_CFG_PRIO(prio);
  *od_irq_reg(OD_IRQ_BERR_CTRL) = enable ? 1u : 0u;
}

static inline uint32_t od_irq_bus_error_take(void)
{
  uint32_t addr = *od_irq_reg(OD_IRQ_BERR_ADDR);
  *od_irq_reg(OD_IRQ_BERR) = 1u;
  return addr;
}

static inline void od_irq_set_pending(unsigned src)
{
  *od_irq_reg(OD_IRQ_IPSET(src >> 5)) = 1u << (src & 31);
}

static inline void od_irq_clear_pending(unsigned src)
{
  *od_irq_reg(OD_IRQ_IPCLR(src >> 5)) = 1u << (src & 31);
}

/* Handler table: source src enters handler directly (hardware vectoring) when hw is set, else
 * through the mtvec table. The handler must be 4-byte aligned. */
static inline void od_irq_set_handler(unsigned src, void (*handler)(void), int hw)
{
  *od_irq_reg(OD_IRQ_SRC_VEC(src)) = ((uint32_t)handler & ~3u) | (hw ? OD_IRQ_VEC_HWV : 0);
}

/* Software interrupt: raise (or withdraw) edge source src with one store. */
static inline void od_irq_software(unsigned src, int raise)
{
  *od_irq_reg(OD_IRQ_SWI) = raise ? OD_IRQ_SWI_SET(src) : OD_IRQ_SWI_CLEAR(src);
}

/* Presentation on with a threshold, mie.MEIE and mstatus.MIE on. */
static inline void od_irq_enable(unsigned thresh)
{
  *od_irq_reg(OD_IRQ_CTRL) = OD_IRQ_CTRL_EN | OD_IRQ_CTRL_THRESH(thresh);
  __asm__ volatile("csrs mie, %0" : : "r"(OD_MIE_MEIE));
  __asm__ volatile("csrs mstatus, %0" : : "r"(OD_MSTATUS_MIE));
}

static inline void od_irq_disable(void)
{
  __asm__ volatile("csrc mstatus, %0" : : "r"(OD_MSTATUS_MIE));
}

/* Vectored mode: table built with OD_IRQ_VECTOR_TABLE. */
static inline void od_irq_set_vectors(const void *table)
{
  __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)table | 1u));
}

static inline uint32_t od_shstat(void)
{
  uint32_t v;
  __asm__ volatile("csrr %0, 0x7C0" : "=r"(v));
  return v;
}

#endif /* __ASSEMBLER__ */

#endif /* OD_IRQ_H */
