/* od_csr.h: control and status register addresses of the Omaha-DSP core and access macros.
 *
 * Addresses follow the specification's programmer's model: the RISC-V machine and user CSRs
 * the core implements and the DSP extension's CSRs in the custom ranges. The macros take the
 * CSR as a name or number known to the assembler (for example OD_CSR_MCYCLE or 0xB00).
 * Usable from C and from assembly (only the defines are visible to the assembler).
 */
#ifndef OD_CSR_H
#define OD_CSR_H

/* Floating point */
#define OD_CSR_FFLAGS     0x001
#define OD_CSR_FRM        0x002
#define OD_CSR_FCSR       0x003
/* DSP extension, user read/write */
#define OD_CSR_DSPSTAT    0x800 /* bit 0 SV: sticky saturation */
#define OD_CSR_DSPFLAGS   0x801 /* f0..f7 [7:0]; Z, N, V of ak in [8+3k], [9+3k], [10+3k] */
#define OD_CSR_DSPXV      0x802 /* V of xk in bit k (k = 1..31) */
#define OD_CSR_LPSTART0   0x804
#define OD_CSR_LPEND0     0x805
#define OD_CSR_LPCOUNT0   0x806
#define OD_CSR_LPSTART1   0x808
#define OD_CSR_LPEND1     0x809
#define OD_CSR_LPCOUNT1   0x80A
#define OD_CSR_LBCTL      0x80C /* loop-buffer lock control */
/* User counters */
#define OD_CSR_CYCLE      0xC00
#define OD_CSR_INSTRET    0xC02
#define OD_CSR_CYCLEH     0xC80
#define OD_CSR_INSTRETH   0xC82
/* Machine mode */
#define OD_CSR_MSTATUS    0x300
#define OD_CSR_MISA       0x301
#define OD_CSR_MIE        0x304
#define OD_CSR_MTVEC      0x305
#define OD_CSR_MCOUNTEREN 0x306
#define OD_CSR_MSTATUSH   0x310
#define OD_CSR_MSCRATCH   0x340
#define OD_CSR_MEPC       0x341
#define OD_CSR_MCAUSE     0x342
#define OD_CSR_MTVAL      0x343
#define OD_CSR_MIP        0x344
#define OD_CSR_PMPCFG0    0x3A0
#define OD_CSR_PMPCFG1    0x3A1
#define OD_CSR_PMPADDR0   0x3B0
#define OD_CSR_SHSTAT     0x7C0 /* shadow-stack depth and overflow */
#define OD_CSR_MCYCLE     0xB00
#define OD_CSR_MINSTRET   0xB02
#define OD_CSR_MCYCLEH    0xB80
#define OD_CSR_MINSTRETH  0xB82
/* Event counters (programmer's model, "Event counters"): mhpmcounterK and its select
 * mhpmeventK for K = 3 .. 2 + the configuration's counter count (8 in npu-control, 4 in
 * sensor-hub); the others read 0. */
#define OD_CSR_MCOUNTINHIBIT 0x320
#define OD_CSR_MHPMEVENT3    0x323
#define OD_CSR_MHPMEVENT4    0x324
#define OD_CSR_MHPMEVENT5    0x325
#define OD_CSR_MHPMEVENT6    0x326
#define OD_CSR_MHPMEVENT7    0x327
#define OD_CSR_MHPMEVENT8    0x328
#define OD_CSR_MHPMEVENT9    0x329
#define OD_CSR_MHPMEVENT10   0x32A
#define OD_CSR_MHPMCOUNTER3  0xB03
#define OD_CSR_MHPMCOUNTER4  0xB04
#define OD_CSR_MHPMCOUNTER5  0xB05
#define OD_CSR_MHPMCOUNTER6  0xB06
#define OD_CSR_MHPMCOUNTER7  0xB07
#define OD_CSR_MHPMCOUNTER8  0xB08
#define OD_CSR_MHPMCOUNTER9  0xB09
#define OD_CSR_MHPMCOUNTER10 0xB0A
#define OD_CSR_MHPMCOUNTER3H  0xB83
#define OD_CSR_MHPMCOUNTER4H  0xB84
#define OD_CSR_MHPMCOUNTER5H  0xB85
#define OD_CSR_MHPMCOUNTER6H  0xB86
#define OD_CSR_MHPMCOUNTER7H  0xB87
#define OD_CSR_MHPMCOUNTER8H  0xB88
#define OD_CSR_MHPMCOUNTER9H  0xB89
#define OD_CSR_MHPMCOUNTER10H 0xB8A
/* user read-only views, readable in U mode with mcounteren bit K */
#define OD_CSR_HPMCOUNTER3   0xC03
#define OD_CSR_HPMCOUNTER3H  0xC83
#define OD_CSR_MVENDORID  0xF11
#define OD_CSR_MARCHID    0xF12
#define OD_CSR_MIMPID     0xF13
#define OD_CSR_MHARTID    0xF14

/* mstatus fields */
#define OD_MSTATUS_MIE      0x00000008u
#define OD_MSTATUS_MPIE     0x00000080u
#define OD_MSTATUS_MPP_MASK 0x00001800u
#define OD_MSTATUS_MPP_M    0x00001800u
#define OD_MSTATUS_MPP_U    0x00000000u
#define OD_MSTATUS_FS_MASK  0x00006000u /* 0 Off: F instructions and fcsr illegal */
#define OD_MSTATUS_FS_INIT  0x00002000u
#define OD_MSTATUS_FS_CLEAN 0x00004000u
#define OD_MSTATUS_FS_DIRTY 0x00006000u /* set by every retired write of FP state */
#define OD_MSTATUS_SD       0x80000000u /* read-only: FS = Dirty */

/* mip fields */
#define OD_MIP_MEIP         0x00000800u /* the interrupt controller's pending output */

/* mtvec modes */
#define OD_MTVEC_DIRECT   0u
#define OD_MTVEC_VECTORED 1u

/* mcause values */
#define OD_MCAUSE_INTR              0x80000000u
#define OD_EXC_INSTR_MISALIGNED     0u
#define OD_EXC_INSTR_ACCESS         1u
#define OD_EXC_ILLEGAL              2u
#define OD_EXC_BREAKPOINT           3u
#define OD_EXC_LOAD_MISALIGNED      4u
#define OD_EXC_LOAD_ACCESS          5u
#define OD_EXC_STORE_MISALIGNED     6u
#define OD_EXC_STORE_ACCESS         7u
#define OD_EXC_ECALL_U              8u
#define OD_EXC_ECALL_M              11u
#define OD_EXC_SHADOW_OVERFLOW      24u
#define OD_EXC_HWLOOP_SETUP         25u
#define OD_IRQ_M_SOFT               3u
#define OD_IRQ_M_TIMER              7u
#define OD_IRQ_M_EXT                11u

/* mcountinhibit bits: mcycle, minstret, and counter K at bit K */
#define OD_MCOUNTINHIBIT_CY  0x00000001u
#define OD_MCOUNTINHIBIT_IR  0x00000004u
#define OD_MCOUNTINHIBIT_HPM(k) (1u << (k))

/* Event select values (mhpmeventK), od_hpm_event_e of the shared definitions */
#define OD_HPM_NONE         0u  /* counts nothing */
#define OD_HPM_FETCH_EMPTY  1u  /* D holds no instruction and nothing else stops issue */
#define OD_HPM_LOAD_USE     2u  /* issue waits for a load result */
#define OD_HPM_MUL_USE      3u  /* issue waits for a multiply or ACC.EXT result */
#define OD_HPM_OTHER_DEP    4u  /* issue waits for an FPU, CSR, flag or frm dependency */
#define OD_HPM_PAIR_REFUSED 5u  /* two presented, one issued */
#define OD_HPM_MISPREDICT   6u  /* redirects from E1 (events) */
#define OD_HPM_TCM_REFUSED  7u  /* E1 stalls on a registered TCM refusal */
#define OD_HPM_SB_FULL      8u  /* a store waits in D for a store-buffer entry */
#define OD_HPM_DIV_BUSY     9u  /* E1 stalls on an integer divide */
#define OD_HPM_FDIV_BUSY    10u /* E1 stalls on FDIV.S or FSQRT.S */
#define OD_HPM_REPLAY       11u /* loads replayed from W (events) */
#define OD_HPM_SERIAL_WAIT  12u /* E1 stalls while an access outside the TCMs completes */
#define OD_HPM_FLUSH_W      13u /* flushes from W (events) */
#define OD_HPM_DUAL_RETIRE  14u /* cycles in which two instructions retire */
#define OD_HPM_NUM_EVENTS   15u

/* DSPFLAGS fields: Z, N, V of accumulator k (OD_DSPFLAGS_Z is that of a0) */
#define OD_DSPFLAGS_ACC_Z(k) (0x100u << (3 * (k)))
#define OD_DSPFLAGS_ACC_N(k) (0x200u << (3 * (k)))
#define OD_DSPFLAGS_ACC_V(k) (0x400u << (3 * (k)))
#define OD_DSPFLAGS_Z OD_DSPFLAGS_ACC_Z(0)
#define OD_DSPFLAGS_N OD_DSPFLAGS_ACC_N(0)
#define OD_DSPFLAGS_V OD_DSPFLAGS_ACC_V(0)

#ifndef __ASSEMBLER__
#include <stdint.h>

#define OD_STR_(x) #x
#define OD_STR(x) OD_STR_(x)

/* Read a CSR. */
#define od_csr_read(csr)                                              \
  ({                                                                  \
    uint32_t od_v_;                                                   \
    __asm__ volatile("csrr %0, " OD_STR(csr) : "=r"(od_v_)::"memory"); \
    od_v_;                                                            \
  })

/* Write a CSR. */
#define od_csr_write(csr, val) \
  __asm__ volatile("csrw " OD_STR(csr) ", %0" ::"r"((uint32_t)(val)) : "memory")

/* Set bits of a CSR. */
#define od_csr_set(csr, val) \
  __asm__ volatile("csrs " OD_STR(csr) ", %0" ::"r"((uint32_t)(val)) : "memory")

/* Clear bits of a CSR. */
#define od_csr_clear(csr, val) \
  __asm__ volatile("csrc " OD_STR(csr) ", %0" ::"r"((uint32_t)(val)) : "memory")

/* Swap: write val, return the old value. */
#define od_csr_swap(csr, val)                                       \
  ({                                                                \
    uint32_t od_v_;                                                 \
    __asm__ volatile("csrrw %0, " OD_STR(csr) ", %1"                \
                     : "=r"(od_v_)                                  \
                     : "r"((uint32_t)(val))                         \
                     : "memory");                                   \
    od_v_;                                                          \
  })

/* 64-bit cycle counter read, consistent across a carry into the high half. */
static inline uint64_t od_read_mcycle64(void) {
  uint32_t hi;
  uint32_t lo;
  uint32_t hi2;
  do {
    hi = od_csr_read(OD_CSR_MCYCLEH);
    lo = od_csr_read(OD_CSR_MCYCLE);
    hi2 = od_csr_read(OD_CSR_MCYCLEH);
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

/* 64-bit read of a counter pair (CSR names of the low and high halves), consistent across a
 * carry into the high half. */
#define od_read_counter64(lo_csr, hi_csr)                  \
  ({                                                       \
    uint32_t od_hi_;                                       \
    uint32_t od_lo_;                                       \
    do {                                                   \
      od_hi_ = od_csr_read(hi_csr);                        \
      od_lo_ = od_csr_read(lo_csr);                        \
    } while (od_hi_ != od_csr_read(hi_csr));               \
    ((uint64_t)od_hi_ << 32) | od_lo_;                     \
  })
#endif /* __ASSEMBLER__ */

#endif /* OD_CSR_H */
