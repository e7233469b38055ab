/* Benchmark: table-driven control code. A byte-stream protocol decoder (a state machine
 * dispatched through a switch, with a byte-class table) feeds a command interpreter (a
 * second switch over eight opcodes): the kind of code that sequences engine commands.
 *
 * Packet: sync byte 0xA5, command (0..7), length (0..15), payload, checksum (XOR of command,
 * length and payload). A packet with a command above 7 or a length above 15 is dropped after
 * that byte, one with a wrong checksum after its checksum byte; every other byte outside a
 * packet counts as noise. The stream (4 KB, pseudo-random: valid packets, corrupted
 * checksums, bad headers and noise) is decoded twice; the second pass is the measured
 * region. The figures are left in t0..t3 by the instructions at bench_report: cycles and
 * instructions of the second pass, then of both passes (mcycle, minstret). The decoder's
 * result (interpreter state and packet counts) is checked against a second implementation
 * written without tables or a state machine; a mismatch fails with the number of the field
 * plus one.
 *
 * Event counters: mhpmcounter3..10 count the events of the programmer's model ("Event
 * counters") listed in hpm_events over the measured pass (started after the first mcycle read,
 * stopped after the last, through mcountinhibit); bench_events leaves a presence flag and the
 * eight counts. */
#include <stdint.h>

#include "od_csr.h"

#define STREAM_BYTES 4096
#define SYNC 0xA5u
#define MAX_CMD 7u
#define MAX_LEN 15u

typedef struct {
  uint32_t acc;
  uint32_t reg[4];
  uint32_t ok;
  uint32_t bad_sum;
  uint32_t bad_hdr;
  uint32_t noise;
} vm_t;

enum { ST_SYNC, ST_CMD, ST_LEN, ST_PAY, ST_SUM };
enum { CL_DATA, CL_SYNC };

static uint8_t stream[STREAM_BYTES];
static uint8_t byte_class[256];

static inline uint32_t rd_mcycle(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v));
  return v;
}

static inline uint32_t rd_minstret(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v));
  return v;
}

/* Counters 3..10 and their events, in the order of the report. */
#define HPM_USED 8u
#define HPM_MASK (0xffu << 3)
static const uint32_t hpm_events[HPM_USED] = {
    OD_HPM_FETCH_EMPTY, OD_HPM_LOAD_USE,  OD_HPM_MUL_USE, OD_HPM_OTHER_DEP,
    OD_HPM_PAIR_REFUSED, OD_HPM_MISPREDICT, OD_HPM_SB_FULL, OD_HPM_DUAL_RETIRE};

/* Counters inhibited, selects programmed, counts cleared. */
static void hpm_setup(void) {
  od_csr_set(OD_CSR_MCOUNTINHIBIT, HPM_MASK);
  od_csr_write(OD_CSR_MHPMEVENT3, hpm_events[0]);
  od_csr_write(OD_CSR_MHPMEVENT4, hpm_events[1]);
  od_csr_write(OD_CSR_MHPMEVENT5, hpm_events[2]);
  od_csr_write(OD_CSR_MHPMEVENT6, hpm_events[3]);
  od_csr_write(OD_CSR_MHPMEVENT7, hpm_events[4]);
  od_csr_write(OD_CSR_MHPMEVENT8, hpm_events[5]);
  od_csr_write(OD_CSR_MHPMEVENT9, hpm_events[6]);
  od_csr_write(OD_CSR_MHPMEVENT10, hpm_events[7]);
  od_csr_write(OD_CSR_MHPMCOUNTER3, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER4, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER5, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER6, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER7, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER8, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER9, 0);
  od_csr_write(OD_CSR_MHPMCOUNTER10, 0);
}

/* The low halves (the measured pass is far shorter than 2^32 cycles). */
static void hpm_read(uint32_t *n) {
  n[0] = od_csr_read(OD_CSR_MHPMCOUNTER3);
  n[1] = od_csr_read(OD_CSR_MHPMCOUNTER4);
  n[2] = od_csr_read(OD_CSR_MHPMCOUNTER5);
  n[3] = od_csr_read(OD_CSR_MHPMCOUNTER6);
  n[4] = od_csr_read(OD_CSR_MHPMCOUNTER7);
  n[5] = od_csr_read(OD_CSR_MHPMCOUNTER8);
  n[6] = od_csr_read(OD_CSR_MHPMCOUNTER9);
  n[7] = od_csr_read(OD_CSR_MHPMCOUNTER10);
}

static uint32_t lcg(uint32_t *seed) {
  *seed = *seed * 1103515245u + 12345u;
  return *seed >> 16;
}

/* Command interpreter: one case per opcode. */
static void execute(vm_t *vm, uint32_t cmd, const uint8_t *pay, uint32_t len) {
  uint32_t k;
  switch (cmd) {
    case 0: /* ADD: sum of the payload into acc */
      for (k = 0; k < len; k++) vm->acc += pay[k];
      break;
    case 1: /* XOR: payload shifted by its position */
      for (k = 0; k < len; k++) vm->acc ^= (uint32_t)pay[k] << (k & 7u);
      break;
    case 2: /* MAX: largest payload byte into reg[2] */
      for (k = 0; k < len; k++) {
        if (pay[k] > vm->reg[2]) vm->reg[2] = pay[k];
      }
      break;
    case 3: /* STORE: acc into reg[pay[0] & 3] */
      vm->reg[len ? (pay[0] & 3u) : 0u] = vm->acc;
      break;
    case 4: /* ROTATE acc left by 3 */
      vm->acc = (vm->acc << 3) | (vm->acc >> 29);
      break;
    case 5: /* SCALE: acc * 31 + len */
      vm->acc = vm->acc * 31u + len;
      break;
    case 6: /* COUNT: payload bytes with the top bit set into reg[1] */
      for (k = 0; k < len; k++) vm->reg[1] += pay[k] >> 7;
      break;
    default: /* CLEAR */
      vm->acc = 0;
      break;
  }
}

/* The measured decoder: a state machine over the byte stream. */
static void decode(vm_t *vm, const uint8_t *s, uint32_t n) {
  uint32_t state = ST_SYNC;
  uint32_t cmd = 0;
  uint32_t len = 0;
  uint32_t got = 0;
  uint32_t sum = 0;
  uint8_t pay[MAX_LEN + 1];
  for (uint32_t i = 0; i < n; i++) {
    uint32_t b = s[i];
    switch (state) {
      case ST_SYNC:
        if (byte_class[b] == CL_SYNC) {
          state = ST_CMD;
        } else {
          vm->noise++;
        }
        break;
      case ST_CMD:
        if (b > MAX_CMD) {
          vm->bad_hdr++;
          state = ST_SYNC;
        } else {
          cmd = b;
          sum = b;
          state = ST_LEN;
        }
        break;
      case ST_LEN:
        if (b > MAX_LEN) {
          vm->bad_hdr++;
          state = ST_SYNC;
        } else {
          len = b;
          sum ^= b;
          got = 0;
          state = len ? ST_PAY : ST_SUM;
        }
        break;
      case ST_PAY:
        pay[got++] = (uint8_t)b;
        sum ^= b;
        if (got == len) state = ST_SUM;
        break;
      default:
        if (b == sum) {
          execute(vm, cmd, pay, len);
          vm->ok++;
        } else {
          vm->bad_sum++;
        }
        state = ST_SYNC;
        break;
    }
  }
}

/* Reference decoder: packet by packet with explicit indices and an if-else interpreter. */
static void decode_ref(vm_t *vm, const uint8_t *s, uint32_t n) {
  uint32_t i = 0;
  while (i < n) {
    if (s[i] != SYNC) {
      vm->noise++;
      i++;
      continue;
    }
    if (i + 1 >= n) break;
    uint32_t cmd = s[i + 1];
    if (cmd > MAX_CMD) {
      vm->bad_hdr++;
      i += 2;
      continue;
    }
    if (i + 2 >= n) break;
    uint32_t len = s[i + 2];
    if (len > MAX_LEN) {
      vm->bad_hdr++;
      i += 3;
      continue;
    }
    if (i + 3 + len >= n) break;
    const uint8_t *p = &s[i + 3];
    uint32_t sum = cmd ^ len;
    for (uint32_t k = 0; k < len; k++) sum ^= p[k];
    if (s[i + 3 + len] != sum) {
      vm->bad_sum++;
    } else {
      vm->ok++;
      if (cmd == 0) {
        for (uint32_t k = 0; k < len; k++) vm->acc += p[k];
      } else if (cmd == 1) {
        for (uint32_t k = 0; k < len; k++) vm->acc ^= (uint32_t)p[k] << (k % 8);
      } else if (cmd == 2) {
        for (uint32_t k = 0; k < len; k++) vm->reg[2] = p[k] > vm->reg[2] ? p[k] : vm->reg[2];
      } else if (cmd == 3) {
        vm->reg[len == 0 ? 0 : p[0] % 4] = vm->acc;
      } else if (cmd == 4) {
        vm->acc = (vm->acc << 3) | (vm->acc >> 29);
      } else if (cmd == 5) {
        vm->acc = vm->acc * 31 + len;
      } else if (cmd == 6) {
        for (uint32_t k = 0; k < len; k++) vm->reg[1] += (p[k] & 0x80) ? 1 : 0;
      } else {
        vm->acc = 0;
      }
    }
    i += 4 + len;
  }
}

/* The stream: valid packets (70 %), wrong checksums, bad headers and noise (10 % each). */
static void make_stream(void) {
  uint32_t seed = 2026u;
  uint32_t i = 0;
  while (i < STREAM_BYTES) {
    uint32_t kind = lcg(&seed) % 10u;
    if (kind < 8) {
      uint32_t cmd = lcg(&seed) & 7u;
      uint32_t len = lcg(&seed) & 15u;
      uint32_t sum = cmd ^ len;
      uint8_t pkt[4 + MAX_LEN];
      pkt[0] = SYNC;
      pkt[1] = (uint8_t)cmd;
      pkt[2] = (uint8_t)len;
      for (uint32_t k = 0; k < len; k++) {
        pkt[3 + k] = (uint8_t)lcg(&seed);
        sum ^= pkt[3 + k];
      }
      pkt[3 + len] = (uint8_t)(kind == 7 ? sum ^ 0x10u : sum);
      for (uint32_t k = 0; k < 4 + len && i < STREAM_BYTES; k++) stream[i++] = pkt[k];
    } else if (kind == 8) {
      stream[i++] = SYNC;
      if (i < STREAM_BYTES) stream[i++] = (uint8_t)(8u + (lcg(&seed) & 0x7fu));
    } else {
      uint32_t b = lcg(&seed) & 0xffu;
      stream[i++] = (uint8_t)(b == SYNC ? 0u : b);
    }
  }
}

static void vm_clear(vm_t *vm) {
  vm->acc = 1;
  for (int k = 0; k < 4; k++) vm->reg[k] = 0;
  vm->ok = 0;
  vm->bad_sum = 0;
  vm->bad_hdr = 0;
  vm->noise = 0;
}

int main(void) {
  vm_t vm;
  vm_t ref;
  for (uint32_t b = 0; b < 256; b++) byte_class[b] = (b == SYNC) ? CL_SYNC : CL_DATA;
  make_stream();

  vm_clear(&vm);
  uint32_t c0 = rd_mcycle();
  uint32_t i0 = rd_minstret();
  decode(&vm, stream, STREAM_BYTES);
  vm_clear(&vm);
  uint32_t present = 0;
  uint32_t n[HPM_USED] = {0};
  hpm_setup();
  present = 1;
  uint32_t c1 = rd_mcycle();
  od_csr_clear(OD_CSR_MCOUNTINHIBIT, HPM_MASK);
  uint32_t i1 = rd_minstret();
  decode(&vm, stream, STREAM_BYTES);
  uint32_t c2 = rd_mcycle();
  uint32_t i2 = rd_minstret();
  od_csr_set(OD_CSR_MCOUNTINHIBIT, HPM_MASK);
  hpm_read(n);

  vm_clear(&ref);
  decode_ref(&ref, stream, STREAM_BYTES);
  const uint32_t *a = (const uint32_t *)&vm;
  const uint32_t *e = (const uint32_t *)&ref;
  for (uint32_t f = 0; f < sizeof(vm_t) / 4; f++) {
    if (a[f] != e[f]) return (int)f + 1;
  }
  /* every kind of packet occurs */
  if (ref.ok == 0 || ref.bad_sum == 0 || ref.bad_hdr == 0 || ref.noise == 0) return 20;

  register uint32_t r0 __asm__("t0") = c2 - c1;
  register uint32_t r1 __asm__("t1") = i2 - i1;
  register uint32_t r2 __asm__("t2") = c2 - c0;
  register uint32_t r3 __asm__("t3") = i2 - i0;
  __asm__ volatile(
      ".option push\n.option norvc\n.globl bench_report\nbench_report:\n"
      "  mv t0, %0\n  mv t1, %1\n  mv t2, %2\n  mv t3, %3\n.option pop"
      :
      : "r"(r0), "r"(r1), "r"(r2), "r"(r3));
  __asm__ volatile(
      ".option push\n.option norvc\n.globl bench_events\nbench_events:\n"
      "  mv t0, %0\n  mv t1, %1\n  mv t2, %2\n  mv t3, %3\n  mv t4, %4\n  mv t5, %5\n"
      "  mv t6, %6\n  mv a6, %7\n  mv a7, %8\n.option pop"
      :
      : "r"(present), "r"(n[0]), "r"(n[1]), "r"(n[2]), "r"(n[3]), "r"(n[4]), "r"(n[5]),
        "r"(n[6]), "r"(n[7])
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a6", "a7");
  return 0;
}
