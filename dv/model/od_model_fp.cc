// od_model: F extension. IEEE 754 binary32 arithmetic by exact integer methods: every
// operation forms its exact result (or the exact result with a sticky bit below all rounding
// positions) as sign, integer significand and exponent, and one routine rounds it in any of
// the five rounding modes, with tininess detected after rounding as the F extension requires.
// FLEN is 32, so there is no NaN boxing: f registers hold the 32-bit value.
#include <cstring>

#include "od_model.h"

namespace od {
namespace fp {

namespace {

__extension__ typedef unsigned __int128 u128;

constexpr uint32_t kCanonicalNaN = 0x7fc00000u;
constexpr int kRNE = 0;
constexpr int kRTZ = 1;
constexpr int kRDN = 2;
constexpr int kRUP = 3;
constexpr int kRMM = 4;

inline uint32_t sign_of(uint32_t a) { return a >> 31; }
inline uint32_t exp_of(uint32_t a) { return (a >> 23) & 0xff; }
inline uint32_t frac_of(uint32_t a) { return a & 0x7fffff; }
inline bool is_nan(uint32_t a) { return exp_of(a) == 0xff && frac_of(a) != 0; }
inline bool is_snan(uint32_t a) { return is_nan(a) && !(a & 0x00400000u); }
inline bool is_inf(uint32_t a) { return exp_of(a) == 0xff && frac_of(a) == 0; }
inline bool is_zero(uint32_t a) { return (a & 0x7fffffffu) == 0; }

// Finite nonzero value as sig * 2^e with sig normalized to 24 bits (bit 23 set).
inline void unpack(uint32_t a, uint64_t* sig, int* e) {
  uint32_t ex = exp_of(a);
  uint64_t m = frac_of(a);
  if (ex == 0) {
    int ee = -149;
    while (!(m & 0x800000u)) {
      m <<= 1;
      --ee;
    }
    *sig = m;
    *e = ee;
  } else {
    *sig = m | 0x800000u;
    *e = (int)ex - 150;
  }
}

inline int msb128(u128 v) {
  uint64_t hi = (uint64_t)(v >> 64);
  uint64_t lo = (uint64_t)v;
  if (hi != 0) return 127 - __builtin_clzll(hi);
  return 63 - __builtin_clzll(lo);
}

// Rounds sig (nonzero) to drop `shift` low bits (shift >= 1); returns the kept part, rounded.
inline u128 round_bits(u128 sig, int shift, uint32_t sign, int rm, bool* inexact) {
  u128 kept;
  u128 rem;
  u128 half;
  if (shift >= 128) {
    kept = 0;
    rem = sig;
    half = 0;  // marker: rem is below half
  } else {
    kept = sig >> shift;
    rem = sig & (((u128)1 << shift) - 1);
    half = (u128)1 << (shift - 1);
  }
  *inexact = rem != 0;
  bool above = (shift >= 128) ? false : rem > half;
  bool tie = (shift >= 128) ? false : rem == half;
  bool up = false;
  switch (rm) {
    case kRNE: up = above || (tie && (kept & 1)); break;
    case kRTZ: up = false; break;
    case kRDN: up = sign && rem != 0; break;
    case kRUP: up = !sign && rem != 0; break;
    case kRMM: up = above || tie; break;
  }
  return kept + (up ? 1 : 0);
}

// Rounds the exact value (-1)^sign * sig * 2^e (sig != 0) to binary32 in mode rm.
uint32_t round_pack(uint32_t sign, u128 sig, int e, int rm, uint32_t* flags) {
  int p = msb128(sig);
  int big_e = p + e;  // value in [2^big_e, 2^(big_e+1))
  int w = big_e - 23;
  if (w < -149) w = -149;
  int shift = w - e;
  uint64_t mant;
  bool inexact = false;
  if (shift <= 0) {
    mant = (uint64_t)(sig << -shift);
  } else {
    mant = (uint64_t)round_bits(sig, shift, sign, rm, &inexact);
  }
  if (mant == (1ull << 24)) {
    mant >>= 1;
    ++w;
  }
  // Tininess after rounding: round to 24 bits with an unbounded exponent and compare with
  // the smallest normal magnitude 2^-126.
  bool tiny = false;
  if (big_e < -126) {
    tiny = true;
    if (big_e == -127) {
      int s24 = (big_e - 23) - e;
      bool ix = false;
      u128 m24 = (s24 <= 0) ? (sig << -s24) : round_bits(sig, s24, sign, rm, &ix);
      if (m24 == ((u128)1 << 24)) tiny = false;
    }
  }
  if (inexact) *flags |= kFlagNX;
  if (tiny && inexact) *flags |= kFlagUF;
  uint32_t s = sign << 31;
  if (mant >= (1ull << 23)) {
    int biased = w + 150;
    if (biased >= 255) {
      *flags |= kFlagOF | kFlagNX;
      bool to_inf = (rm == kRNE) || (rm == kRMM) || (rm == kRDN && sign) || (rm == kRUP && !sign);
      return to_inf ? (s | 0x7f800000u) : (s | 0x7f7fffffu);
    }
    return s | ((uint32_t)biased << 23) | (uint32_t)(mant - (1ull << 23));
  }
  return s | (uint32_t)mant;
}

// Exact sum of two signed values sa*2^ea and sb*2^eb (significands below 2^50), rounded.
// Aligns on the larger exponent after shifting both to the top of a 128-bit word; bits
// shifted out of the smaller one are kept as a sticky bit, which lies far below every rounding
// position whenever cancellation cannot bring it near one.
uint32_t add_exact(uint32_t sign_a, uint64_t ma, int ea, uint32_t sign_b, uint64_t mb, int eb,
                   int rm, uint32_t* flags) {
  // Normalize so that the msb of both is at bit 120.
  u128 a = (u128)ma;
  u128 b = (u128)mb;
  int sa = 120 - msb128(a);
  int sb = 120 - msb128(b);
  a <<= sa;
  ea -= sa;
  b <<= sb;
  eb -= sb;
  if (ea < eb) {
    std::swap(a, b);
    std::swap(ea, eb);
    std::swap(sign_a, sign_b);
  }
  int d = ea - eb;
  if (d > 0) {
    if (d >= 127) {
      b = (b != 0) ? 1 : 0;
    } else {
      bool sticky = (b & (((u128)1 << d) - 1)) != 0;
      b = (b >> d) | (sticky ? 1 : 0);
    }
  }
  u128 r;
  uint32_t sign;
  if (sign_a == sign_b) {
    r = a + b;  // below 2^122
    sign = sign_a;
  } else if (a >= b) {
    r = a - b;
    sign = sign_a;
  } else {
    r = b - a;
    sign = sign_b;
  }
  if (r == 0) return (rm == kRDN) ? 0x80000000u : 0u;
  return round_pack(sign, r, ea, rm, flags);
}

uint32_t nan_result(bool invalid, uint32_t* flags) {
  if (invalid) *flags |= kFlagNV;
  return kCanonicalNaN;
}

}  // namespace

uint32_t add(uint32_t a, uint32_t b, int rm, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) return nan_result(is_snan(a) || is_snan(b), flags);
  if (is_inf(a) || is_inf(b)) {
    if (is_inf(a) && is_inf(b) && sign_of(a) != sign_of(b)) return nan_result(true, flags);
    return is_inf(a) ? a : b;
  }
  if (is_zero(a) && is_zero(b)) {
    if (sign_of(a) == sign_of(b)) return a;
    return (rm == kRDN) ? 0x80000000u : 0u;
  }
  if (is_zero(a)) return b;
  if (is_zero(b)) return a;
  uint64_t ma;
  uint64_t mb;
  int ea;
  int eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  return add_exact(sign_of(a), ma, ea, sign_of(b), mb, eb, rm, flags);
}

uint32_t sub(uint32_t a, uint32_t b, int rm, uint32_t* flags) {
  if (is_nan(b)) return nan_result(is_snan(a) || is_snan(b), flags);
  return add(a, b ^ 0x80000000u, rm, flags);
}

uint32_t mul(uint32_t a, uint32_t b, int rm, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) return nan_result(is_snan(a) || is_snan(b), flags);
  uint32_t sign = sign_of(a) ^ sign_of(b);
  if (is_inf(a) || is_inf(b)) {
    if (is_zero(a) || is_zero(b)) return nan_result(true, flags);
    return (sign << 31) | 0x7f800000u;
  }
  if (is_zero(a) || is_zero(b)) return sign << 31;
  uint64_t ma;
  uint64_t mb;
  int ea;
  int eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  return round_pack(sign, (u128)(ma * mb), ea + eb, rm, flags);
}

uint32_t div(uint32_t a, uint32_t b, int rm, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) return nan_result(is_snan(a) || is_snan(b), flags);
  uint32_t sign = sign_of(a) ^ sign_of(b);
  if (is_inf(a)) {
    if (is_inf(b)) return nan_result(true, flags);
    return (sign << 31) | 0x7f800000u;
  }
  if (is_inf(b)) return sign << 31;
  if (is_zero(b)) {
    if (is_zero(a)) return nan_result(true, flags);
    *flags |= kFlagDZ;
    return (sign << 31) | 0x7f800000u;
  }
  if (is_zero(a)) return sign << 31;
  uint64_t ma;
  uint64_t mb;
  int ea;
  int eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  uint64_t num = ma << 40;
  uint64_t q = num / mb;
  uint64_t r = num % mb;
  // q has at least 40 significant bits; the sticky bit sits below all of them.
  u128 sig = ((u128)q << 1) | (r != 0 ? 1 : 0);
  return round_pack(sign, sig, ea - eb - 41, rm, flags);
}

uint32_t sqrt(uint32_t a, int rm, uint32_t* flags) {
  if (is_nan(a)) return nan_result(is_snan(a), flags);
  if (is_zero(a)) return a;
  if (sign_of(a)) return nan_result(true, flags);
  if (is_inf(a)) return a;
  uint64_t ma;
  int ea;
  unpack(a, &ma, &ea);
  // ma * 2^ea with ma in [2^23, 2^24): scale to an even exponent and 61 or 62 bits.
  int k = 38;
  if ((ea - k) & 1) ++k;
  uint64_t m = ma << k;
  // Integer square root by the bit-by-bit method.
  uint64_t root = 0;
  uint64_t rem = m;
  uint64_t bit = 1ull << 62;
  while (bit > rem) bit >>= 2;
  while (bit != 0) {
    if (rem >= root + bit) {
      rem -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  u128 sig = ((u128)root << 1) | (rem != 0 ? 1 : 0);
  return round_pack(0, sig, (ea - k) / 2 - 1, rm, flags);
}

uint32_t fma(uint32_t a, uint32_t b, uint32_t c, bool neg_prod, bool neg_add, int rm,
             uint32_t* flags) {
  bool a_nan = is_nan(a);
  bool b_nan = is_nan(b);
  bool c_nan = is_nan(c);
  bool inf_zero = (is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b));
  if (a_nan || b_nan || c_nan) {
    // The invalid flag is raised for infinity times zero even when the addend is a quiet NaN.
    bool inv = is_snan(a) || is_snan(b) || is_snan(c) || (inf_zero && !a_nan && !b_nan);
    return nan_result(inv, flags);
  }
  if (inf_zero) return nan_result(true, flags);
  uint32_t sp = sign_of(a) ^ sign_of(b) ^ (neg_prod ? 1u : 0u);
  uint32_t cc = c ^ (neg_add ? 0x80000000u : 0u);
  uint32_t sc = sign_of(cc);
  if (is_inf(a) || is_inf(b)) {
    if (is_inf(cc) && sc != sp) return nan_result(true, flags);
    return (sp << 31) | 0x7f800000u;
  }
  if (is_inf(cc)) return cc;
  bool prod_zero = is_zero(a) || is_zero(b);
  if (prod_zero) {
    if (is_zero(cc)) {
      if (sp == sc) return sp << 31;
      return (rm == kRDN) ? 0x80000000u : 0u;
    }
    return cc;
  }
  uint64_t ma;
  uint64_t mb;
  int ea;
  int eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  uint64_t mp = ma * mb;
  int ep = ea + eb;
  if (is_zero(cc)) return round_pack(sp, (u128)mp, ep, rm, flags);
  uint64_t mc;
  int ec;
  unpack(cc, &mc, &ec);
  return add_exact(sp, mp, ep, sc, mc, ec, rm, flags);
}

// minimumNumber / maximumNumber of the F extension (version 2.2): a NaN operand is ignored,
// two NaNs give the canonical NaN, -0 is below +0; a signaling NaN raises invalid.
uint32_t min(uint32_t a, uint32_t b, uint32_t* flags) {
  if (is_snan(a) || is_snan(b)) *flags |= kFlagNV;
  if (is_nan(a) && is_nan(b)) return kCanonicalNaN;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  uint32_t lt_flags = 0;
  if (lt(a, b, &lt_flags)) return a;
  if (lt(b, a, &lt_flags)) return b;
  return (sign_of(a) ? a : b);  // equal: prefer -0
}

uint32_t max(uint32_t a, uint32_t b, uint32_t* flags) {
  if (is_snan(a) || is_snan(b)) *flags |= kFlagNV;
  if (is_nan(a) && is_nan(b)) return kCanonicalNaN;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  uint32_t lt_flags = 0;
  if (lt(a, b, &lt_flags)) return b;
  if (lt(b, a, &lt_flags)) return a;
  return (sign_of(a) ? b : a);  // equal: prefer +0
}

namespace {
// Total order key of a non-NaN value, with -0 == +0.
inline int64_t order_key(uint32_t a) {
  if (is_zero(a)) return 0;
  int64_t mag = a & 0x7fffffffu;
  return sign_of(a) ? -mag : mag;
}
}  // namespace

uint32_t eq(uint32_t a, uint32_t b, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) {
    if (is_snan(a) || is_snan(b)) *flags |= kFlagNV;
    return 0;
  }
  return order_key(a) == order_key(b);
}

uint32_t lt(uint32_t a, uint32_t b, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) {
    *flags |= kFlagNV;
    return 0;
  }
  return order_key(a) < order_key(b);
}

uint32_t le(uint32_t a, uint32_t b, uint32_t* flags) {
  if (is_nan(a) || is_nan(b)) {
    *flags |= kFlagNV;
    return 0;
  }
  return order_key(a) <= order_key(b);
}

uint32_t classify(uint32_t a) {
  uint32_t s = sign_of(a);
  if (is_inf(a)) return s ? (1u << 0) : (1u << 7);
  if (is_nan(a)) return is_snan(a) ? (1u << 8) : (1u << 9);
  if (is_zero(a)) return s ? (1u << 3) : (1u << 4);
  if (exp_of(a) == 0) return s ? (1u << 2) : (1u << 5);
  return s ? (1u << 1) : (1u << 6);
}

namespace {
// Rounds a finite value to an integer magnitude; returns false when it exceeds 2^40.
bool round_to_int(uint32_t a, int rm, uint64_t* mag, bool* inexact) {
  *inexact = false;
  if (is_zero(a)) {
    *mag = 0;
    return true;
  }
  uint64_t m;
  int e;
  unpack(a, &m, &e);
  if (e >= 0) {
    if (e > 16) return false;  // at least 2^40
    *mag = m << e;
    return true;
  }
  *mag = (uint64_t)round_bits((u128)m, -e, sign_of(a), rm, inexact);
  return true;
}
}  // namespace

uint32_t to_i32(uint32_t a, int rm, uint32_t* flags) {
  if (is_nan(a)) {
    *flags |= kFlagNV;
    return 0x7fffffffu;
  }
  uint32_t s = sign_of(a);
  uint64_t mag = 0;
  bool ix = false;
  if (is_inf(a) || !round_to_int(a, rm, &mag, &ix) || (!s && mag > 0x7fffffffull) ||
      (s && mag > 0x80000000ull)) {
    *flags |= kFlagNV;
    return s ? 0x80000000u : 0x7fffffffu;
  }
  if (ix) *flags |= kFlagNX;
  return s ? (uint32_t)(0 - (uint32_t)mag) : (uint32_t)mag;
}

uint32_t to_u32(uint32_t a, int rm, uint32_t* flags) {
  if (is_nan(a)) {
    *flags |= kFlagNV;
    return 0xffffffffu;
  }
  uint32_t s = sign_of(a);
  uint64_t mag = 0;
  bool ix = false;
  if (is_inf(a) || !round_to_int(a, rm, &mag, &ix) || (!s && mag > 0xffffffffull) ||
      (s && mag != 0)) {
    *flags |= kFlagNV;
    return s ? 0u : 0xffffffffu;
  }
  if (ix) *flags |= kFlagNX;
  return (uint32_t)mag;
}

uint32_t from_i32(uint32_t v, int rm, uint32_t* flags) {
  if (v == 0) return 0;
  uint32_t s = v >> 31;
  uint64_t mag = s ? (uint64_t)(0 - (uint64_t)(int64_t)(int32_t)v) : v;
  return round_pack(s, (u128)mag, 0, rm, flags);
}

uint32_t from_u32(uint32_t v, int rm, uint32_t* flags) {
  if (v == 0) return 0;
  return round_pack(0, (u128)v, 0, rm, flags);
}

}  // namespace fp

// ---------------------------------------------------------------------------------------------
// F instructions
// ---------------------------------------------------------------------------------------------
void Model::exec_fp(uint32_t insn, Commit* c) {
  uint32_t opcode = insn & 0x7f;
  uint32_t rd = (insn >> 7) & 31;
  uint32_t funct3 = (insn >> 12) & 7;
  uint32_t rs1 = (insn >> 15) & 31;
  uint32_t rs2 = (insn >> 20) & 31;
  uint32_t rs3 = (insn >> 27) & 31;
  uint32_t fmt = (insn >> 25) & 3;
  uint32_t funct7 = insn >> 25;
  if (opcode == 0x07) {  // FLW
    if (funct3 != 2) illegal(insn);
    uint32_t addr = x[rs1] + (uint32_t)((int32_t)insn >> 20);
    uint32_t v = 0;
    exec_load(addr, 4, true, c, &v);
    write_f(rd, v, c);
    return;
  }
  if (opcode == 0x27) {  // FSW
    if (funct3 != 2) illegal(insn);
    int32_t imm = (int32_t)(((insn >> 25) << 5) | ((insn >> 7) & 31));
    imm = (imm << 20) >> 20;
    exec_store(x[rs1] + (uint32_t)imm, 4, f[rs2], c);
    return;
  }
  // Rounding mode: 5 and 6 are reserved; 7 selects frm, which must hold a valid mode.
  auto rounding = [&]() -> int {
    uint32_t rm = funct3;
    if (rm == 7) rm = frm;
    if (rm >= 5) illegal(insn);
    return (int)rm;
  };
  uint32_t fl = 0;
  uint32_t a = f[rs1];
  uint32_t b = f[rs2];
  if (opcode != 0x53) {  // fused multiply-add
    if (fmt != 0) illegal(insn);
    int rm = rounding();
    bool neg_prod = (opcode == 0x4B) || (opcode == 0x4F);
    bool neg_add = (opcode == 0x47) || (opcode == 0x4F);
    uint32_t r = fp::fma(a, b, f[rs3], neg_prod, neg_add, rm, &fl);
    accrue_fflags(fl);
    write_f(rd, r, c);
    return;
  }
  switch (funct7) {
    case 0x00:
    case 0x04:
    case 0x08:
    case 0x0C: {
      int rm = rounding();
      uint32_t r = 0;
      if (funct7 == 0x00) r = fp::add(a, b, rm, &fl);
      if (funct7 == 0x04) r = fp::sub(a, b, rm, &fl);
      if (funct7 == 0x08) r = fp::mul(a, b, rm, &fl);
      if (funct7 == 0x0C) r = fp::div(a, b, rm, &fl);
      accrue_fflags(fl);
      write_f(rd, r, c);
      return;
    }
    case 0x2C: {
      if (rs2 != 0) illegal(insn);
      int rm = rounding();
      uint32_t r = fp::sqrt(a, rm, &fl);
      accrue_fflags(fl);
      write_f(rd, r, c);
      return;
    }
    case 0x10: {
      uint32_t r = 0;
      if (funct3 == 0) r = (a & 0x7fffffffu) | (b & 0x80000000u);
      else if (funct3 == 1) r = (a & 0x7fffffffu) | (~b & 0x80000000u);
      else if (funct3 == 2) r = a ^ (b & 0x80000000u);
      else illegal(insn);
      write_f(rd, r, c);
      return;
    }
    case 0x14: {
      uint32_t r = 0;
      if (funct3 == 0) r = fp::min(a, b, &fl);
      else if (funct3 == 1) r = fp::max(a, b, &fl);
      else illegal(insn);
      accrue_fflags(fl);
      write_f(rd, r, c);
      return;
    }
    case 0x60: {
      int rm = rounding();
      uint32_t r = 0;
      if (rs2 == 0) r = fp::to_i32(a, rm, &fl);
      else if (rs2 == 1) r = fp::to_u32(a, rm, &fl);
      else illegal(insn);
      accrue_fflags(fl);
      write_x(rd, r, c);
      return;
    }
    case 0x68: {
      int rm = rounding();
      uint32_t r = 0;
      if (rs2 == 0) r = fp::from_i32(x[rs1], rm, &fl);
      else if (rs2 == 1) r = fp::from_u32(x[rs1], rm, &fl);
      else illegal(insn);
      accrue_fflags(fl);
      write_f(rd, r, c);
      return;
    }
    case 0x70: {
      if (rs2 != 0) illegal(insn);
      uint32_t r = 0;
      if (funct3 == 0) r = a;
      else if (funct3 == 1) r = fp::classify(a);
      else illegal(insn);
      write_x(rd, r, c);
      return;
    }
    case 0x50: {
      uint32_t r = 0;
      if (funct3 == 2) r = fp::eq(a, b, &fl);
      else if (funct3 == 1) r = fp::lt(a, b, &fl);
      else if (funct3 == 0) r = fp::le(a, b, &fl);
      else illegal(insn);
      accrue_fflags(fl);
      write_x(rd, r, c);
      return;
    }
    case 0x78: {
      if (rs2 != 0 || funct3 != 0) illegal(insn);
      write_f(rd, x[rs1], c);
      return;
    }
    default: illegal(insn);
  }
}

}  // namespace od
