// od_mac_ref: DPI-C shim between the MAC unit test and the C++ reference model.
//
// The shim owns one od::Model of its own (separate from the model instance behind the
// od_model_* functions of the core scoreboard) whose accumulators hold the predicted
// architectural state of the MAC unit. od_mac_ref_exec() runs one custom-0 instruction
// through the model's ordinary instruction path: it writes the GPR operands into the
// registers the instruction names, places the instruction at the start of the ITCM, points
// the pc at it and steps the model once. The expected accumulator, GPR result and dynamic
// flags are then read from the model's architectural state. Nothing here computes MAC
// arithmetic.
#include <cstdint>
#include <cstdio>

#include "../../model/od_model.h"

namespace {

od::Model* g_ref = nullptr;

constexpr uint64_t kAcc40Mask = 0xffffffffffull;

}  // namespace

extern "C" {

// Creates the model (npu-control memory map) with every accumulator zero. 0 on success.
int od_mac_ref_init(void) {
  if (g_ref == nullptr) g_ref = new od::Model();
  return g_ref->init(0);
}

// Sets accumulator idx to the 40-bit value (the model keeps it sign-extended).
void od_mac_ref_set_acc(unsigned int idx, unsigned long long value) {
  if (g_ref == nullptr || idx > 3) return;
  uint64_t u = (uint64_t)value & kAcc40Mask;
  g_ref->acc[idx] = (int64_t)(u << 24) >> 24;
}

// Accumulator idx as a 40-bit value, zero-extended.
unsigned long long od_mac_ref_get_acc(unsigned int idx) {
  if (g_ref == nullptr || idx > 3) return 0;
  return (uint64_t)g_ref->acc[idx] & kAcc40Mask;
}

// Executes the custom-0 instruction insn with rs1 = a and rs2 = b. Returns 0 and the GPR
// result (ACC.EXT; 0 otherwise) and the flags Z, N, V the instruction wrote; 1 when the model
// trapped (an illegal encoding: a testbench error), 2 when the model is not initialised.
int od_mac_ref_exec(unsigned int insn, unsigned int a, unsigned int b, unsigned int* gpr,
                    unsigned int* z, unsigned int* n, unsigned int* v) {
  if (g_ref == nullptr || g_ref->itcm_.data.size() < 4) return 2;
  const uint32_t rd = (insn >> 7) & 31u;
  const uint32_t rs1 = (insn >> 15) & 31u;
  const uint32_t rs2 = (insn >> 20) & 31u;
  // rs1 last: where both fields name one register the operands are equal.
  if (rs2 != 0) g_ref->x[rs2] = b;
  if (rs1 != 0) g_ref->x[rs1] = a;
  for (int i = 0; i < 4; ++i) g_ref->itcm_.data[i] = (uint8_t)(insn >> (8 * i));
  g_ref->pc = g_ref->itcm_.base;
  // Accumulator flags start from a value no instruction leaves, so a missing update is
  // visible; the flags read are those of the destination (an accumulator, or the GPR of
  // funct3 011).
  for (int i = 0; i < 4; ++i) g_ref->acc_flags[i] = 8u;
  const uint32_t freg = (((insn >> 12) & 7u) == 3u) ? rd : od::kFlagRegAcc + (rd & 3u);
  od::Commit c = g_ref->step();
  if (c.trap != 0) {
    std::fprintf(stderr, "od_mac_ref: model trapped on insn %08x (cause %u)\n", insn, c.cause);
    return 1;
  }
  *gpr = (rd != 0 && c.rd_addr == rd) ? c.rd_wdata : 0u;
  const uint32_t fl = g_ref->reg_flags(freg);
  *z = (fl & 8u) ? 2u : (fl & od::kDynZ) ? 1u : 0u;
  *n = (fl & 8u) ? 2u : (fl & od::kDynN) ? 1u : 0u;
  *v = (fl & 8u) ? 2u : (fl & od::kDynV) ? 1u : 0u;
  return 0;
}

}  // extern "C"
