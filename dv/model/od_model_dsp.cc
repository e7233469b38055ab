// od_model: DSP extension of the programmer's model. Format XR: [31:28] predicate,
// [27:25] sub-operation, [24:20] rs2, [19:15] rs1, [14:12] funct3, [11:7] rd, [6:0] opcode.
// custom-0 MAC unit and accumulators, custom-1 packed SIMD and saturating ALU, custom-2 branch
// file, custom-3 pointer registers, addressing modes, hardware loops and loop-buffer control.
// The dynamic flags Z, N, V belong to each integer register and accumulator (written with
// the register); a dynamic predicate tests those of the instruction's flag register. A
// predicated-off instruction retires with no side effect; a reserved predicate or a nonzero
// must-be-zero field is an illegal instruction.
#include "od_model.h"

namespace od {

namespace {

constexpr int64_t kAcc40Mask = (int64_t)0xffffffffffll;

// xop values of the extended custom-0 groups (section "Extended custom-0 operations")
constexpr uint32_t kXopComplex = 1;  // complex Q15 MAC into an accumulator pair
constexpr uint32_t kXopRound = 2;    // Q31 x Q31 rounded
constexpr uint32_t kXopExact = 3;    // exact-rule forms
constexpr uint32_t kXopDual = 4;     // dual-lane, exchanged and difference MACs
constexpr uint32_t kXopEtsi = 5;     // ETSI-compatible Q15 forms

inline uint32_t field(uint32_t v, int hi, int lo) {
  return (v >> lo) & ((1u << (hi - lo + 1)) - 1u);
}

// Wraps to 40 bits, sign-extended.
inline int64_t wrap40(int64_t v) {
  uint64_t u = (uint64_t)v & (uint64_t)kAcc40Mask;
  return (int64_t)(u << 24) >> 24;
}

inline int64_t clamp(int64_t v, int64_t lo, int64_t hi, bool* sat) {
  if (v < lo) {
    *sat = true;
    return lo;
  }
  if (v > hi) {
    *sat = true;
    return hi;
  }
  return v;
}

inline int32_t lane_h(uint32_t v, int i) { return (int16_t)(v >> (16 * i)); }
inline int32_t lane_b(uint32_t v, int i) { return (int8_t)(v >> (8 * i)); }
inline uint32_t lane_bu(uint32_t v, int i) { return (v >> (8 * i)) & 0xff; }

// Arithmetic shift right of a signed value by s (0..63) with rounding mode rnd:
// 0 truncate, 1 add half then truncate, 2 round half to even.
inline int64_t shift_round(int64_t v, uint32_t s, uint32_t rnd) {
  if (s == 0) return v;
  int64_t q = v >> s;  // floor
  int64_t rem = v - (q << s);
  int64_t half = (int64_t)1 << (s - 1);
  if (rnd == 1) {
    if (rem >= half) ++q;
  } else if (rnd == 2) {
    if (rem > half || (rem == half && (q & 1))) ++q;
  }
  return q;
}

// ACC.EXT with a 16-bit result: the shifted and rounded accumulator, clamped to the signed
// 16-bit range when sat_en is set (setting *sat), as its low 16 bits.
inline uint32_t extract16(int64_t acc_v, uint32_t s, uint32_t rnd, uint32_t sat_en, bool* sat) {
  int64_t v = shift_round(acc_v, s, rnd);
  if (sat_en) v = clamp(v, INT16_MIN, INT16_MAX, sat);
  return (uint32_t)v & 0xffffu;
}

// Number of bits below bit w-1 of the w-bit value v equal to bit w-1.
inline uint32_t count_sign(uint32_t v, int w) {
  uint32_t top = (v >> (w - 1)) & 1u;
  uint32_t n = 0;
  for (int i = w - 2; i >= 0 && ((v >> i) & 1u) == top; --i) ++n;
  return n;
}

}  // namespace

// Branch file: static flags, and the dynamic flags of each register's latest write. Z and N
// of an integer register are those of its value (x0: Z = 1, N = 0, V = 0); V is kept per
// register. An accumulator's Z, N and V are kept as written (DSPFLAGS may set them apart from
// the value).
uint32_t Model::reg_flags(uint32_t freg) const {
  if (freg >= kFlagRegAcc) return acc_flags[(freg - kFlagRegAcc) & 3u];
  uint32_t k = freg & 31u;
  uint32_t v = x[k];
  if (k == 0) v = 0;
  const bool vf = k != 0 && ((xv >> k) & 1u) != 0;
  return (v == 0 ? kDynZ : 0u) | ((v >> 31) ? kDynN : 0u) | (vf ? kDynV : 0u);
}

// A predicate on the flag register freg of the instruction (dsp_extension, "Predication").
bool Model::pred_true(uint32_t pred, uint32_t freg) const {
  if (pred == 0) return true;
  if (pred <= 8) return (sflags >> (pred - 1)) & 1u;
  uint32_t fl = reg_flags(freg);
  switch (pred) {
    case 9: return (fl & kDynZ) != 0;
    case 10: return (fl & kDynN) != 0;
    case 11: return (fl & kDynV) != 0;
    case 12: return (fl & kDynZ) == 0;
    case 13: return (fl & kDynN) == 0;
    case 14: return (fl & kDynV) == 0;
    default: return false;
  }
}

// An accumulator write: Z on the 40-bit value, N its bit 39, V from a saturating form.
void Model::set_acc_flags(uint32_t k, int64_t value, bool v) {
  acc_flags[k & 3u] = (value == 0 ? kDynZ : 0u) | (((value >> 39) & 1) ? kDynN : 0u) |
                      (v ? kDynV : 0u);
  if (v) dspstat |= 1u;
}

// V of an integer register after its write (write_x set it to 0). x0 is never written, so a
// saturating result discarded into x0 writes no V and leaves DSPSTAT.SV unchanged.
void Model::set_x_v(uint32_t rd, bool v) {
  if (rd == 0 || !v) return;
  xv |= 1u << rd;
  dspstat |= 1u;
}

// DSPFLAGS: [7:0] f0..f7, [8 + 3k] Z, [9 + 3k] N, [10 + 3k] V of ak; [31:20] read 0.
uint32_t Model::dspflags() const {
  uint32_t v = sflags & 0xffu;
  for (uint32_t k = 0; k < 4; ++k) v |= (acc_flags[k] & 7u) << (8 + 3 * k);
  return v;
}

void Model::set_dspflags(uint32_t v) {
  sflags = v & 0xffu;
  for (uint32_t k = 0; k < 4; ++k) acc_flags[k] = (v >> (8 + 3 * k)) & 7u;
}

// ---------------------------------------------------------------------------------------------
// custom-0: MAC unit
// ---------------------------------------------------------------------------------------------
void Model::exec_custom0(uint32_t insn, Commit* c) {
  uint32_t pred = field(insn, 31, 28);
  uint32_t sub = field(insn, 27, 25);
  uint32_t rs2 = field(insn, 24, 20);
  uint32_t rs1 = field(insn, 19, 15);
  uint32_t funct3 = field(insn, 14, 12);
  uint32_t rd = field(insn, 11, 7);
  if (pred == 15) illegal(insn);
  uint32_t a = x[rs1];
  uint32_t b = x[rs2];
  // flag register: the destination, accumulator or (funct3 011, funct3 010 sub 7) GPR
  const bool gpr_dst = funct3 == 3 || (funct3 == 2 && sub == 7);
  const uint32_t freg = gpr_dst ? rd : kFlagRegAcc + (rd & 3u);
  // xop = rd[4:2] of the accumulate forms (section "Extended custom-0 operations")
  if (funct3 != 2 && funct3 != 3 && field(rd, 4, 2) != 0) {
    exec_custom0_xop(insn, c);
    return;
  }
  if (funct3 == 2 && sub == 7) {
    exec_acc_norm_extv(insn, c);
    return;
  }
  if (funct3 == 2) {
    if (field(rd, 4, 2) != 0) illegal(insn);
    switch (sub) {
      case 0: if (rs1 != 0 || rs2 != 0) illegal(insn); break;
      case 1:
      case 2: if (rs2 != 0) illegal(insn); break;
      case 3:
      case 4: if (rs1 != 0) illegal(insn); break;
      case 5: if (rs2 != 0 || field(rs1, 4, 2) != 0) illegal(insn); break;
      case 6: if (field(rs1, 4, 2) != 0 || field(rs1, 1, 0) == 3) illegal(insn); break;
      default: illegal(insn);
    }
    if (!pred_true(pred, freg)) return;
    int64_t& acc_r = acc[rd & 3];
    int64_t r = 0;
    switch (sub) {
      case 0: r = 0; break;
      case 1: r = (int32_t)a; break;
      case 2: r = wrap40((acc_r & 0xffffffffll) | ((int64_t)(a & 0xff) << 32)); break;
      case 3: r = acc_r >> rs2; break;
      case 4: r = wrap40((int64_t)((uint64_t)acc_r << rs2)); break;
      case 5: r = wrap40(acc_r + acc[rs1 & 3]); break;
      case 6:  // ACC.RND: round to a multiple of 2^s in place, wrapping in 40 bits
        r = wrap40((int64_t)((uint64_t)shift_round(acc_r, rs2, rs1 & 3) << rs2));
        break;
    }
    acc_r = r;
    set_acc_flags(rd, r, false);
    return;
  }
  if (funct3 == 3 && sub <= 2) {  // ACC.EXT, ACC.EXT.P
    uint32_t rnd = field(rs2, 4, 3);
    uint32_t sat_en = field(rs2, 2, 2);
    if (rnd == 3 || (sub == 2 && (rs2 & 1u) != 0)) illegal(insn);
    if (!pred_true(pred, freg)) return;
    bool sat = false;
    uint32_t r = 0;
    if (sub == 0) {
      int64_t v = shift_round(acc[rs2 & 3], rs1, rnd);
      if (sat_en) v = clamp(v, INT32_MIN, INT32_MAX, &sat);
      r = (uint32_t)v;
    } else if (sub == 1) {
      r = (uint32_t)(int32_t)(int16_t)extract16(acc[rs2 & 3], rs1, rnd, sat_en, &sat);
    } else {
      uint32_t k = rs2 & 2u;
      uint32_t lo = extract16(acc[k], rs1, rnd, sat_en, &sat);
      uint32_t hi = extract16(acc[k + 1], rs1, rnd, sat_en, &sat);
      r = (hi << 16) | lo;
    }
    write_x(rd, r, c);
    set_x_v(rd, sat);
    return;
  }
  if (funct3 == 3) {  // MULHR.WQ, MULHRC.WQ, MULH.WQ; CMULR.HQ, CMULRJ.HQ
    if (sub >= 5 && !dsp_planned_forms) illegal(insn);  // MULH.WQ and CMULR not enabled
    if (!pred_true(pred, freg)) return;
    bool sat = false;
    uint32_t r = 0;
    if (sub <= 5) {
      int64_t p = (int64_t)(int32_t)a * (int64_t)(int32_t)b;
      uint32_t mode = (sub == 3) ? 1u : (sub == 4) ? 2u : 0u;  // sub 5: floor
      r = (uint32_t)clamp(shift_round(p, 31, mode), INT32_MIN, INT32_MAX, &sat);
    } else {
      // undoubled Q30 parts of rs1 * rs2 (sub 6) or rs1 * conj(rs2) (sub 7), each rounded
      // half up to Q15 and clamped to 16 bits: lane 0 real, lane 1 imaginary
      const int64_t a0 = lane_h(a, 0), a1 = lane_h(a, 1), b0 = lane_h(b, 0), b1 = lane_h(b, 1);
      const int64_t re = (sub == 6) ? a0 * b0 - a1 * b1 : a0 * b0 + a1 * b1;
      const int64_t im = (sub == 6) ? a0 * b1 + a1 * b0 : a1 * b0 - a0 * b1;
      const int64_t lo = clamp(shift_round(re, 15, 1), INT16_MIN, INT16_MAX, &sat);
      const int64_t hi = clamp(shift_round(im, 15, 1), INT16_MIN, INT16_MAX, &sat);
      r = ((uint32_t)hi << 16) | ((uint32_t)lo & 0xffffu);
    }
    write_x(rd, r, c);
    set_x_v(rd, sat);
    return;
  }
  // funct3 000, 001, 100..111 with xop 0: the term of the xop 0 table, wrapped to 40 bits;
  // the saturating forms (odd funct3) clamp the wrapped value.
  const MacTerm t = mac_term(insn, false);
  if (!pred_true(pred, freg)) return;
  int64_t& acc_r = acc[rd & 3];
  int64_t r = wrap40(t.apply(acc_r));
  bool sat = false;
  if (funct3 & 1u) r = clamp(r, INT32_MIN, INT32_MAX, &sat);
  acc_r = r;
  set_acc_flags(rd, r, sat);
}

// The term T of a custom-0 accumulate form of funct3 000, 001, 100..111 (sub-table of the
// xop 0 custom-0 table), and how it meets the accumulator. exact_q31 selects the Q31 x Q31
// term of the exact-rule forms, floor(rs1 * rs2 / 2^31) of the full product, in place of the
// xop 0 sum of separately floored partial products.
Model::MacTerm Model::mac_term(uint32_t insn, bool exact_q31) const {
  const uint32_t sub = field(insn, 27, 25);
  const uint32_t funct3 = field(insn, 14, 12);
  const uint32_t a = x[field(insn, 19, 15)];
  const uint32_t b = x[field(insn, 24, 20)];
  MacTerm t;
  if (funct3 <= 1) {
    if (sub <= 5) {
      int64_t p0 = (int64_t)lane_h(a, 0) * lane_h(b, 0);
      int64_t p1 = (int64_t)lane_h(a, 1) * lane_h(b, 1);
      if (sub >= 3) {
        p0 <<= 1;
        p1 <<= 1;
      }
      t.t = p0 + p1;
      t.op = (MacOp)(sub % 3);
    } else {  // DOT4.B, DOT4.BSU accumulate
      for (int i = 0; i < 4; ++i) {
        int64_t x8 = (sub == 6) ? (int64_t)lane_b(a, i) : (int64_t)lane_bu(a, i);
        t.t += x8 * lane_b(b, i);
      }
    }
    return t;
  }
  if (funct3 <= 5) {  // Q31 x Q15: rnd(x, 15, mode) of the exact 48-bit product
    int64_t xq = (int64_t)(int32_t)a * lane_h(b, sub & 1u);
    uint32_t mode = 0;
    if (sub >= 4) mode = (sub >= 6) ? 2u : 1u;
    t.t = shift_round(xq, 15, mode);
    if (field(sub, 2, 1) == 1) t.op = kMacSub;
    return t;
  }
  if (sub == 7) illegal(insn);
  if (sub <= 3) {  // DOT4.BUU, DOT2.HBL, DOT2.HBH, SADA.BU accumulate
    for (int i = 0; i < 4; ++i) {
      int64_t ua = lane_bu(a, i);
      int64_t ub = lane_bu(b, i);
      if (sub == 0) t.t += ua * ub;
      if (sub == 3) t.t += (ua > ub) ? ua - ub : ub - ua;
    }
    if (sub == 1 || sub == 2) {
      int base = (sub == 1) ? 0 : 2;
      t.t = (int64_t)lane_h(a, 0) * lane_b(b, base) + (int64_t)lane_h(a, 1) * lane_b(b, base + 1);
    }
    return t;
  }
  if (exact_q31) {
    t.t = ((int64_t)(int32_t)a * (int64_t)(int32_t)b) >> 31;  // floor (arithmetic shift)
  } else {  // each partial product floored on its own: 0 to 2 below the floor above
    int64_t a0 = a & 0xffffu;
    int64_t a1 = lane_h(a, 1);
    int64_t b0 = b & 0xffffu;
    int64_t b1 = lane_h(b, 1);
    t.t = 2 * (a1 * b1) + ((a1 * b0) >> 15) + ((a0 * b1) >> 15) + ((a0 * b0) >> 31);
  }
  t.op = (MacOp)(sub - 4);
  return t;
}

// Exact rule of the xop 1..5 forms on the exact sum e (at most 41 significant bits): the
// wrapping forms keep e wrapped to 40 bits and set V when e lies outside the 40-bit range
// (the guard bits overflowed); the saturating forms clamp e itself to 32 bits, V on a clamp.
int64_t Model::exact_rule(int64_t e, bool saturating, bool* v) {
  if (saturating) return clamp(e, INT32_MIN, INT32_MAX, v);
  if (e < -((int64_t)1 << 39) || e > ((int64_t)1 << 39) - 1) *v = true;
  return wrap40(e);
}

// custom-0 accumulate forms with xop = rd[4:2] != 0: complex Q15 MAC (xop 1), Q31 x Q31
// rounded (xop 2), exact-rule forms (xop 3), dual-lane, exchanged and difference MACs
// (xop 4), ETSI L_mac, L_msu, L_mult (xop 5). Combinations not listed are reserved.
void Model::exec_custom0_xop(uint32_t insn, Commit* c) {
  (void)c;
  const uint32_t pred = field(insn, 31, 28);
  const uint32_t sub = field(insn, 27, 25);
  const uint32_t funct3 = field(insn, 14, 12);
  const uint32_t rd = field(insn, 11, 7);
  const uint32_t xop = field(rd, 4, 2);
  const uint32_t k = rd & 3u;
  const uint32_t a = x[field(insn, 19, 15)];
  const uint32_t b = x[field(insn, 24, 20)];
  const bool saturating = (funct3 & 1u) != 0;
  const int64_t a0 = lane_h(a, 0), a1 = lane_h(a, 1), b0 = lane_h(b, 0), b1 = lane_h(b, 1);
  MacTerm t;      // the term of a[k] (of a[k] and a[k + 1] for the pair forms)
  MacTerm t_im;   // the term of a[k + 1] of a pair form
  bool pair = false;
  bool etsi_pclamp = false;
  switch (xop) {
    case kXopExact:
      t = mac_term(insn, true);
      break;
    case kXopRound: {
      if (funct3 < 6 || sub < 4 || sub > 6) illegal(insn);
      const int64_t p = (int64_t)(int32_t)a * (int64_t)(int32_t)b;
      t.t = shift_round(p, 31, 1);  // floor((P + 2^30) / 2^31)
      t.op = (MacOp)(sub - 4);
      break;
    }
    case kXopComplex: {
      if (funct3 > 1 || sub > 5 || (rd & 1u) != 0 || !dsp_planned_forms) illegal(insn);
      const int64_t rr = 2 * a0 * b0, ii = 2 * a1 * b1, ri = 2 * a0 * b1, ir = 2 * a1 * b0;
      const bool conj = sub >= 3;
      t.t = conj ? rr + ii : rr - ii;
      t_im.t = conj ? ir - ri : ri + ir;
      t.op = t_im.op = (MacOp)(sub % 3);
      pair = true;
      break;
    }
    case kXopDual: {
      if (funct3 == 2 || funct3 == 3 || funct3 > 5 || sub > 5 || !dsp_planned_forms) {
        illegal(insn);
      }
      const int64_t m = (funct3 >= 4) ? 2 : 1;  // fractional forms double the products
      const int64_t p0 = m * a0 * b0, p1 = m * a1 * b1, x0 = m * a0 * b1, x1 = m * a1 * b0;
      if (sub <= 2) {
        if ((rd & 1u) != 0) illegal(insn);
        t.t = p0;
        t_im.t = p1;
        t.op = t_im.op = (MacOp)sub;
        pair = true;
      } else {
        t.t = (sub == 3) ? x0 + x1 : (sub == 4) ? p0 - p1 : x0 - x1;
      }
      break;
    }
    case kXopEtsi: {
      if (funct3 != 1 || sub > 4) illegal(insn);
      // L_mult = sat_32(2 a b): only (-1) x (-1) clamps
      const bool hi = sub == 1 || sub == 3;
      int64_t lm = 2 * (hi ? a1 * b1 : a0 * b0);
      lm = clamp(lm, INT32_MIN, INT32_MAX, &etsi_pclamp);
      t.t = lm;
      t.op = (sub == 4) ? kMacSet : (sub >= 2) ? kMacSub : kMacAdd;
      break;
    }
    default:
      illegal(insn);
  }
  if (!pred_true(pred, kFlagRegAcc + k)) return;
  bool v = etsi_pclamp;
  const int64_t r = exact_rule(t.apply(acc[k]), saturating, &v);
  if (pair) {
    bool v_im = false;
    const int64_t r_im = exact_rule(t_im.apply(acc[k + 1]), saturating, &v_im);
    acc[k + 1] = r_im;
    set_acc_flags(k + 1, r_im, v_im);
  }
  acc[k] = r;
  set_acc_flags(k, r, v);
}

// funct3 010 sub 7: ACC.NORM (rs1-field 0) and ACC.EXTV of accumulator a[rs2-field[1:0]]
// into GPR rd.
void Model::exec_acc_norm_extv(uint32_t insn, Commit* c) {
  const uint32_t pred = field(insn, 31, 28);
  const uint32_t rs2 = field(insn, 24, 20);
  const uint32_t rs1 = field(insn, 19, 15);
  const uint32_t rd = field(insn, 11, 7);
  const uint32_t rnd = field(rs2, 4, 3);
  const uint32_t sat_en = field(rs2, 2, 2);
  if (!dsp_planned_forms) illegal(insn);
  if (rs1 == 0 && field(rs2, 4, 2) != 0) illegal(insn);
  if (rs1 != 0 && rnd == 3) illegal(insn);
  if (!pred_true(pred, rd)) return;
  const int64_t v40 = acc[rs2 & 3u];
  bool sat = false;
  uint32_t r = 0;
  if (rs1 == 0) {  // redundant sign bits below bit 39 (0..39)
    const uint64_t u = (uint64_t)v40;
    const uint64_t top = (u >> 39) & 1u;
    for (int i = 38; i >= 0 && ((u >> i) & 1u) == top; --i) ++r;
  } else {
    const int32_t s = (int32_t)(x[rs1] << 26) >> 26;  // sext(rs1[5:0])
    __int128 w = (s >= 0) ? (__int128)shift_round(v40, (uint32_t)s, rnd)
                          : (__int128)v40 * ((__int128)1 << -s);  // exact left shift
    if (sat_en) {
      if (w < INT32_MIN) {
        w = INT32_MIN;
        sat = true;
      } else if (w > INT32_MAX) {
        w = INT32_MAX;
        sat = true;
      }
    }
    r = (uint32_t)(uint64_t)w;  // the wrap to 32 bits
  }
  write_x(rd, r, c);
  set_x_v(rd, sat);
}

// ---------------------------------------------------------------------------------------------
// custom-1: packed SIMD and saturating ALU
// ---------------------------------------------------------------------------------------------
void Model::exec_custom1(uint32_t insn, Commit* c) {
  uint32_t pred = field(insn, 31, 28);
  uint32_t sub = field(insn, 27, 25);
  uint32_t rs2 = field(insn, 24, 20);
  uint32_t rs1 = field(insn, 19, 15);
  uint32_t funct3 = field(insn, 14, 12);
  uint32_t rd = field(insn, 11, 7);
  if (pred == 15) illegal(insn);
  // Legality
  switch (funct3) {
    case 0:
    case 1:
      if (sub == 4 && rs2 != 0) illegal(insn);
      break;
    case 2:
      if (sub >= 4 && field(rs2, 4, 4) != 0) illegal(insn);
      break;
    case 3:
      if (sub >= 4 && field(rs2, 4, 3) != 0) illegal(insn);
      break;
    case 4:
      if (sub == 2 && rs2 != 0) illegal(insn);
      if (sub == 4 && rs2 > 1) illegal(insn);
      if (sub == 5 && rs2 > 3) illegal(insn);
      break;
    case 5:
      if ((sub == 4 || sub == 5) && field(rs2, 4, 4) != 0) illegal(insn);
      break;
    case 6:
      if (sub == 7) illegal(insn);
      break;
    default: break;
  }
  if (!pred_true(pred, rd)) return;  // flag register: the destination
  uint32_t a = x[rs1];
  uint32_t b = x[rs2];
  uint32_t r = 0;
  bool sat = false;
  if (funct3 == 0 || funct3 == 1) {
    int lanes = (funct3 == 0) ? 2 : 4;
    int w = 32 / lanes;
    int64_t lo = -((int64_t)1 << (w - 1));
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    uint32_t lmask = (1u << w) - 1u;
    if (funct3 == 0 && sub == 7) {
      r = (b << 16) | (a & 0xffffu);
    } else if (funct3 == 1 && sub == 7) {  // SEL.B under the lane mask f4..f7
      for (int i = 0; i < 4; ++i) {
        uint32_t from = ((sflags >> (4 + i)) & 1u) ? a : b;
        r |= from & (0xffu << (8 * i));
      }
    } else {
      for (int i = 0; i < lanes; ++i) {
        int64_t xa = (w == 16) ? lane_h(a, i) : lane_b(a, i);
        int64_t xb = (w == 16) ? lane_h(b, i) : lane_b(b, i);
        int64_t v = 0;
        switch (sub) {
          case 0: v = xa + xb; break;
          case 1: v = xa - xb; break;
          case 2: v = clamp(xa + xb, lo, hi, &sat); break;
          case 3: v = clamp(xa - xb, lo, hi, &sat); break;
          case 4: v = clamp(xa < 0 ? -xa : xa, lo, hi, &sat); break;
          case 5: v = xa < xb ? xa : xb; break;
          case 6: v = xa > xb ? xa : xb; break;
        }
        r |= ((uint32_t)v & lmask) << (w * i);
      }
    }
  } else if (funct3 == 2 || funct3 == 3) {
    int w = (funct3 == 2) ? 16 : 8;
    int lanes = 32 / w;
    uint32_t amt = (sub >= 4) ? rs2 : b;
    amt &= (w == 16) ? 15u : 7u;
    int64_t lo = -((int64_t)1 << (w - 1));
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    uint32_t lmask = (1u << w) - 1u;
    for (int i = 0; i < lanes; ++i) {
      int64_t xs = (w == 16) ? lane_h(a, i) : lane_b(a, i);
      uint32_t xu = (a >> (w * i)) & lmask;
      uint32_t v = 0;
      switch (sub & 3) {
        case 0: v = xu << amt; break;
        case 1: v = xu >> amt; break;
        case 2: v = (uint32_t)(xs >> amt); break;
        case 3: v = (uint32_t)clamp(xs * ((int64_t)1 << amt), lo, hi, &sat); break;
      }
      r |= (v & lmask) << (w * i);
    }
  } else if (funct3 == 4) {
    int64_t sa = (int32_t)a;
    int64_t sb = (int32_t)b;
    switch (sub) {
      case 0: r = (uint32_t)clamp(sa + sb, INT32_MIN, INT32_MAX, &sat); break;
      case 1: r = (uint32_t)clamp(sa - sb, INT32_MIN, INT32_MAX, &sat); break;
      case 2: r = (uint32_t)clamp(sa < 0 ? -sa : sa, INT32_MIN, INT32_MAX, &sat); break;
      case 3: r = (uint32_t)clamp(sa * ((int64_t)1 << (b & 31)), INT32_MIN, INT32_MAX, &sat); break;
      case 4:  // CLS.W, CLS.H
        if (rs2 == 0) {
          r = count_sign(a, 32);
        } else {
          r = (count_sign(a >> 16, 16) << 16) | count_sign(a & 0xffffu, 16);
        }
        break;
      case 5: {  // UNPK.BL, UNPK.BH, UNPKU.BL, UNPKU.BH
        int base = (rs2 & 1u) ? 2 : 0;
        for (int i = 0; i < 2; ++i) {
          uint32_t v = (rs2 >= 2) ? lane_bu(a, base + i) : (uint32_t)lane_b(a, base + i);
          r |= (v & 0xffffu) << (16 * i);
        }
        break;
      }
      case 6:  // NARS.WH
      case 7: {  // NARSU.WH
        int64_t lo = (sub == 6) ? INT16_MIN : 0;
        int64_t hi = (sub == 6) ? INT16_MAX : UINT16_MAX;
        uint32_t l0 = (uint32_t)clamp(sa, lo, hi, &sat) & 0xffffu;
        uint32_t l1 = (uint32_t)clamp(sb, lo, hi, &sat) & 0xffffu;
        r = (l1 << 16) | l0;
        break;
      }
    }
  } else if (funct3 == 5) {
    int64_t sa = (int32_t)a;
    uint32_t n = rs2;
    switch (sub) {
      case 0: r = (uint32_t)clamp(sa, -((int64_t)1 << n), ((int64_t)1 << n) - 1, &sat); break;
      case 1: r = (uint32_t)clamp(sa, 0, ((int64_t)1 << n) - 1, &sat); break;
      case 2: r = (uint32_t)shift_round(sa, n, 1); break;
      case 3: r = (uint32_t)shift_round(sa, n, 2); break;
      case 4:  // SRARI.H
      case 5:  // SRARCI.H
        for (int i = 0; i < 2; ++i) {
          uint32_t v = (uint32_t)shift_round(lane_h(a, i), n & 15u, sub == 4 ? 1u : 2u);
          r |= (v & 0xffffu) << (16 * i);
        }
        break;
      case 6:  // NARS.HB
      case 7:  // NARSU.HB
        for (int i = 0; i < 4; ++i) {
          int64_t lo = (sub == 6) ? INT8_MIN : 0;
          int64_t hi = (sub == 6) ? INT8_MAX : UINT8_MAX;
          uint32_t v = (uint32_t)clamp(lane_h(i < 2 ? a : b, i & 1), lo, hi, &sat);
          r |= (v & 0xffu) << (8 * i);
        }
        break;
    }
  } else if (funct3 == 6) {
    for (int i = 0; i < 2; ++i) {
      int64_t xa = lane_h(a, i);
      int64_t xb = lane_h(b, i);
      int64_t xc = lane_h(b, 1 - i);  // the exchanged lane of rs2
      int64_t v = 0;
      switch (sub) {
        case 0: v = (i == 1) ? xa + xc : xa - xc; break;
        case 1: v = (i == 1) ? xa - xc : xa + xc; break;
        case 2: v = clamp((i == 1) ? xa + xc : xa - xc, INT16_MIN, INT16_MAX, &sat); break;
        case 3: v = clamp((i == 1) ? xa - xc : xa + xc, INT16_MIN, INT16_MAX, &sat); break;
        case 4: v = (xa + xb) >> 1; break;
        case 5: v = (xa - xb) >> 1; break;
        case 6: v = (xa > xb) ? xa - xb : xb - xa; break;
      }
      r |= ((uint32_t)v & 0xffffu) << (16 * i);
    }
  } else {  // funct3 7
    switch (sub) {
      case 5: r = (b & 0xffff0000u) | (a >> 16); break;
      case 6: r = (b << 16) | (a >> 16); break;
      case 7: r = (b & 0xffff0000u) | (a & 0xffffu); break;
      default:
        for (int i = 0; i < 4; ++i) {
          int64_t ua = lane_bu(a, i);
          int64_t ub = lane_bu(b, i);
          int64_t v = 0;
          switch (sub) {
            case 0: v = clamp(ua + ub, 0, UINT8_MAX, &sat); break;
            case 1: v = clamp(ua - ub, 0, UINT8_MAX, &sat); break;
            case 2: v = (ua < ub) ? ua : ub; break;
            case 3: v = (ua > ub) ? ua : ub; break;
            case 4: v = (ua > ub) ? ua - ub : ub - ua; break;
          }
          r |= ((uint32_t)v & 0xffu) << (8 * i);
        }
        break;
    }
  }
  write_x(rd, r, c);
  set_x_v(rd, sat);
}

// ---------------------------------------------------------------------------------------------
// custom-2: branch file
// ---------------------------------------------------------------------------------------------
void Model::exec_custom2(uint32_t insn, Commit* c) {
  (void)c;
  uint32_t pred = field(insn, 31, 28);
  uint32_t sub = field(insn, 27, 25);
  uint32_t rs2 = field(insn, 24, 20);
  uint32_t rs1 = field(insn, 19, 15);
  uint32_t funct3 = field(insn, 14, 12);
  uint32_t rd = field(insn, 11, 7);
  if (pred == 15) illegal(insn);
  if (field(rd, 4, 3) != 0) illegal(insn);
  uint32_t fd = rd & 7;
  // flag register: x[rs1-field] (FGET: the register it reads)
  if (funct3 == 0 || funct3 == 1) {
    if (sub == 7) illegal(insn);
    if (!pred_true(pred, rs1)) return;
    uint32_t a = x[rs1];
    uint32_t b = 0;
    if (funct3 == 0) {
      b = x[rs2];
    } else {
      b = (sub == 6) ? rs2 : (uint32_t)(((int32_t)(rs2 << 27)) >> 27);
    }
    bool t = false;
    switch (sub) {
      case 0: t = a == b; break;
      case 1: t = a != b; break;
      case 2: t = (int32_t)a < (int32_t)b; break;
      case 3: t = (int32_t)a >= (int32_t)b; break;
      case 4: t = a < b; break;
      case 5: t = a >= b; break;
      case 6: t = (a & b) != 0; break;
    }
    sflags = (sflags & ~(1u << fd)) | ((t ? 1u : 0u) << fd);
    return;
  }
  if (funct3 == 2) {
    if (sub >= 6) illegal(insn);
    if (field(rs1, 4, 3) != 0 || field(rs2, 4, 3) != 0) illegal(insn);
    if (sub == 3 && rs2 != 0) illegal(insn);
    if (sub >= 4 && (rs1 != 0 || rs2 != 0)) illegal(insn);
    if (!pred_true(pred, rs1)) return;
    uint32_t fa = (sflags >> (rs1 & 7)) & 1u;
    uint32_t fb = (sflags >> (rs2 & 7)) & 1u;
    uint32_t t = 0;
    switch (sub) {
      case 0: t = fa & fb; break;
      case 1: t = fa | fb; break;
      case 2: t = fa ^ fb; break;
      case 3: t = fa ^ 1u; break;
      case 4: t = 1; break;
      case 5: t = 0; break;
    }
    sflags = (sflags & ~(1u << fd)) | (t << fd);
    return;
  }
  if (funct3 == 4 || funct3 == 5) {  // CMPL.cond.B, CMPL.cond.H into the lane mask f4..f7
    if (sub == 7 || rd != 4) illegal(insn);
    if (!pred_true(pred, rs1)) return;
    const uint32_t a = x[rs1];
    const uint32_t b = x[rs2];
    const int w = (funct3 == 4) ? 8 : 16;
    uint32_t mask = 0;
    for (int i = 0; i < 32 / w; ++i) {
      const uint32_t ua = (a >> (w * i)) & ((1u << w) - 1u);
      const uint32_t ub = (b >> (w * i)) & ((1u << w) - 1u);
      const int32_t sa = (w == 8) ? lane_b(a, i) : lane_h(a, i);
      const int32_t sb = (w == 8) ? lane_b(b, i) : lane_h(b, i);
      bool t = false;
      switch (sub) {
        case 0: t = ua == ub; break;
        case 1: t = ua != ub; break;
        case 2: t = sa < sb; break;
        case 3: t = sa >= sb; break;
        case 4: t = ua < ub; break;
        case 5: t = ua >= ub; break;
        case 6: t = (ua & ub) != 0; break;
      }
      if (t) mask |= ((w == 8) ? 1u : 3u) << (i * w / 8);
    }
    sflags = (sflags & 0x0fu) | (mask << 4);
    return;
  }
  if (funct3 == 3) {  // FGET.Z, FGET.N, FGET.V of x[rs1-field] (sub 0..2) or a[rs1-field]
    if (sub >= 6 || rs2 != 0) illegal(insn);
    if (sub >= 3 && field(rs1, 4, 2) != 0) illegal(insn);
    const uint32_t freg = (sub >= 3) ? kFlagRegAcc + (rs1 & 3u) : rs1;
    if (!pred_true(pred, freg)) return;
    const uint32_t t = (reg_flags(freg) >> (sub % 3)) & 1u;
    sflags = (sflags & ~(1u << fd)) | (t << fd);
    return;
  }
  illegal(insn);
}

// ---------------------------------------------------------------------------------------------
// custom-3: address generation, hardware loops, loop buffer
// ---------------------------------------------------------------------------------------------
// Pointer p after one modify by its modifier, in the pointer's addressing mode, for an access
// of esz bytes (2 or 4: the element of a bit-reversed buffer).
uint32_t Model::ptr_update(int p, uint32_t esz) const {
  uint32_t ptr = ptr_p[p];
  uint32_t m = ptr_m[p];
  uint32_t b = ptr_b[p];
  uint32_t l = ptr_l[p];
  uint32_t mode = ptr_mode[p];
  if (mode == 1 && l != 0) {
    uint32_t t = ptr + m;
    if (t >= b + l) t -= l;
    if (t < b) t += l;
    return t;
  }
  if (mode == 2 && l != 0) {
    // Reversed-carry addition of bits [k-1:e] of p and m, k = log2(l) rounded down, e =
    // log2(esz); the carry out of bit e is discarded and every other bit of p is kept (the
    // buffer starts at a multiple of 2^k, so b is not read).
    int k = 31 - __builtin_clz(l);
    int e = (esz == 2) ? 1 : 2;
    if (k <= e) return ptr;
    int w = k - e;
    uint32_t fmask = ((1u << w) - 1u) << e;
    auto rev = [w](uint32_t v) {
      uint32_t r = 0;
      for (int i = 0; i < w; ++i) r |= ((v >> i) & 1u) << (w - 1 - i);
      return r;
    };
    uint32_t field = rev((rev((ptr & fmask) >> e) + rev((m & fmask) >> e)) & ((1u << w) - 1u));
    return (ptr & ~fmask) | (field << e);
  }
  return ptr + m;
}

// A 32-bit instruction at pc is cut by a loop end when an active loop's end mark falls on its
// first halfword: the front end takes the length of the body's last instruction from the
// halfword at LPENDk, so with LPENDk in the middle of a 32-bit instruction whose upper half
// reads as a 32-bit start, the mark lands on the halfword after it (align-unit page, cut
// instructions). The cut instruction consumes one halfword and raises the hardware-loop set-up
// exception with mtval = its pc (decode and issue page).
bool Model::loop_end_cuts(uint32_t at) const {
  for (int k = 0; k < 2; ++k) {
    if (lp_count[k] == 0 || lp_end[k] + 2 != at) continue;
    bool ok = false;
    const uint32_t h = fetch16(lp_end[k], &ok);
    if (ok && (h & 3u) == 3u) return true;
  }
  return false;
}

// A 32-bit instruction at pc whose second halfword is LPENDk of an active loop raises the
// hardware-loop set-up exception at its own pc, with mtval its pc (programmer's model, trap
// causes, cause 25; DSP-extension chapter, "LPENDk inside an instruction"), in every
// iteration including the last: nothing of the instruction is done and no loop steps.
bool Model::loop_end_inside(uint32_t at) const {
  for (int k = 0; k < 2; ++k) {
    if (lp_count[k] != 0 && lp_end[k] == at + 2) return true;
  }
  return false;
}

void Model::exec_custom3(uint32_t insn, Commit* c) {
  uint32_t pred = field(insn, 31, 28);
  uint32_t sub = field(insn, 27, 25);
  uint32_t rs2 = field(insn, 24, 20);
  uint32_t rs1 = field(insn, 19, 15);
  uint32_t funct3 = field(insn, 14, 12);
  uint32_t rd = field(insn, 11, 7);
  if (pred == 15) illegal(insn);
  switch (funct3) {
    case 0:
    case 1: {  // PLW, PLH
      if (sub >= 4 || field(rs1, 4, 3) != 0) illegal(insn);
      if (sub != 3 && rs2 != 0) illegal(insn);
      if (!pred_true(pred, rd)) return;
      int p = rs1 & 7;
      uint32_t upd = ptr_update(p, funct3 == 0 ? 4 : 2);
      uint32_t addr = ptr_p[p];
      if (sub == 2) addr = upd;
      if (sub == 3) addr = ptr_p[p] + x[rs2];
      uint32_t v = 0;
      exec_load(addr, funct3 == 0 ? 4 : 2, false, c, &v);
      if (sub == 1 || sub == 2) ptr_p[p] = upd;
      write_x(rd, v, c);
      return;
    }
    case 2:
    case 3: {  // PSW, PSH
      if (sub >= 3 || field(rd, 4, 3) != 0 || rs1 != 0) illegal(insn);
      if (!pred_true(pred, 0)) return;
      int p = rd & 7;
      uint32_t upd = ptr_update(p, funct3 == 2 ? 4 : 2);
      uint32_t addr = (sub == 2) ? upd : ptr_p[p];
      exec_store(addr, funct3 == 2 ? 4 : 2, x[rs2], c);
      if (sub != 0) ptr_p[p] = upd;
      return;
    }
    case 4: {  // PLXY
      if (field(rs1, 4, 4) != 0 || field(sub, 2, 2) != 0 || rd == rs2) illegal(insn);
      if (!pred_true(pred, rd)) return;
      int px = rs1 & 3;
      int py = 4 + ((rs1 >> 2) & 3);
      uint32_t ax = ptr_p[px];
      uint32_t ay = ptr_p[py];
      // Either half at any alignment inside its own DTCM; a misaligned half not wholly inside
      // it (past the end, or in another region) is misaligned, an aligned one outside it an
      // access fault.
      const bool x_in = xdtcm_.contains(ax, 4);
      const bool y_in = ydtcm_.contains(ay, 4);
      if ((ax & 3u) && !x_in) throw TrapException{kExcLoadMisaligned, ax};
      if (!x_in) throw TrapException{kExcLoadAccess, ax};
      if ((ay & 3u) && !y_in) throw TrapException{kExcLoadMisaligned, ay};
      if (!y_in) throw TrapException{kExcLoadAccess, ay};
      uint32_t vy = 0;
      Commit scratch;
      exec_load(ay, 4, false, &scratch, &vy);
      uint32_t vx = 0;
      exec_load(ax, 4, false, c, &vx);
      uint32_t ux = ptr_update(px, 4);
      uint32_t uy = ptr_update(py, 4);
      if (sub & 1u) ptr_p[px] = ux;
      if (sub & 2u) ptr_p[py] = uy;
      write_x(rd, vx, c);
      write_x2(rs2, vy, c);
      return;
    }
    case 5: {  // PSET, MSET, BSET, LSET, PMODE, PGET
      if (sub >= 6 || (sub <= 4 && rs2 != 0) || (sub == 5 && rs2 > 4)) illegal(insn);
      if (sub <= 4 && field(rd, 4, 3) != 0) illegal(insn);
      if (sub == 5 && field(rs1, 4, 3) != 0) illegal(insn);
      if (!pred_true(pred, sub == 5 ? rd : rs1)) return;
      uint32_t v = x[rs1];
      int p = rd & 7;
      switch (sub) {
        case 0: ptr_p[p] = v; break;
        case 1: ptr_m[p] = v; break;
        case 2: ptr_b[p] = v; break;
        case 3: ptr_l[p] = v; break;
        case 4: ptr_mode[p] = ((v & 3u) == 3u) ? 0u : (v & 3u); break;
        case 5: {  // PGET of field rs2-field: 0 p, 1 m, 2 b, 3 l, 4 mode
          const int q = rs1 & 7;
          const uint32_t fields[5] = {ptr_p[q], ptr_m[q], ptr_b[q], ptr_l[q], ptr_mode[q]};
          write_x(rd, fields[rs2], c);
          break;
        }
      }
      return;
    }
    case 6: {  // LP.SETUP
      if (field(rd, 4, 1) != 0) illegal(insn);
      if (!pred_true(pred, rs1)) return;
      uint32_t n = field(insn, 27, 20);
      uint32_t idx = rd & 1u;
      uint32_t count = x[rs1];
      uint32_t start = c->pc + 4;
      uint32_t end = c->pc + 2 * n;
      bool bad = (count == 0) || (n < 2);
      if (idx == 0 && lp_count[1] != 0 && !(start >= lp_start[1] && end <= lp_end[1])) bad = true;
      if (bad) throw TrapException{kExcHwloopSetup, 0};
      lp_start[idx] = start;
      lp_end[idx] = end;
      lp_count[idx] = count;
      return;
    }
    case 7: {  // LB.LOCK, LB.UNLOCK
      if (sub >= 2 || rd != 0 || rs1 != 0 || rs2 != 0) illegal(insn);
      if (!pred_true(pred, 0)) return;
      // LB.LOCK sets LBCTL.LOCK, LB.UNLOCK clears it (and every line's lock bit, which the
      // model does not hold); NOFILL is left as it is.
      if (sub == 0) lbctl |= kLbctlLock;
      else lbctl &= ~kLbctlLock;
      return;
    }
  }
}

}  // namespace od
