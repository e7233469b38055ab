#!/usr/bin/env python3
"""Test vectors of the FPU unit test, with expected values from Berkeley SoftFloat.

Writes one line per vector, every field in hexadecimal:

    op rm a b c result fflags

op is the od_fpu_op_e encoding of the shared package, rm the static rounding mode (0 RNE,
1 RTZ, 2 RDN, 3 RUP, 4 RMM), a, b, c the operands (an integer for FCVT.S.W[U] and FMV.W.X),
result the expected result bits (an integer for FCVT.W[U].S, FMV.X.W, FEQ, FLT, FLE, FCLASS)
and fflags the expected exception flags (NV DZ OF UF NX, as in the fflags CSR). Every
operation gets the same number of vectors for each of the five rounding modes; operands are
random with a bias to the classes where the F extension's corner cases sit, and a directed
set adds every pair of special values (zeros, extreme subnormals and normals, one,
infinities, quiet and signalling NaNs) for the two-operand operations, every special value
for the one-operand ones, integer limits for FCVT.S.W[U] and special-value triples for the
fused multiply-adds.

Expected values: the arithmetic, compares and conversions come from SoftFloat (package
softfloatpy), which must be built with the RISC-V specialization (canonical NaN 0x7fc00000,
no NaN payload propagation, RISC-V integer results for invalid conversions) and run with
tininess detected after rounding; the script checks both before it writes a vector. Sign
injection, FMIN/FMAX, FCLASS and the moves are written here from the "F" Standard Extension
chapter of the RISC-V Unprivileged ISA Specification (version 20191213: FMIN/FMAX return the
canonical NaN only when both inputs are NaNs, and -0.0 is less than +0.0).

A pattern cross product adds, for every operation and rounding mode, every pair (FMA: every
triple of a smaller set) of operands built from a sign, an exponent and a fraction pattern,
and the conversion limits (+-2^31, 2^32, +-0.5, the largest subnormal, each with its
neighbours one unit in the last place away) for FCVT.W[U].S in every rounding mode.

With several seeds, one file is written per seed (--out holds {seed}): the random vectors of
each file come from its own seed, and the directed and pattern vectors are dealt out over
the files in turn, so every one of them is in exactly one file.

Usage: gen_vectors.py --out FILE [--seeds N,M,...] [--per-op N]
"""

import argparse
import random
import sys

import softfloatpy as sf

# od_fpu_op_e of the shared package
FPU_ADD = 0
FPU_SUB = 1
FPU_MUL = 2
FPU_DIV = 3
FPU_SQRT = 4
FPU_MADD = 5
FPU_MSUB = 6
FPU_NMSUB = 7
FPU_NMADD = 8
FPU_SGNJ = 9
FPU_SGNJN = 10
FPU_SGNJX = 11
FPU_MIN = 12
FPU_MAX = 13
FPU_CVT_W_S = 14
FPU_CVT_WU_S = 15
FPU_CVT_S_W = 16
FPU_CVT_S_WU = 17
FPU_MV_X_W = 18
FPU_MV_W_X = 19
FPU_EQ = 20
FPU_LT = 21
FPU_LE = 22
FPU_CLASS = 23
NUM_OPS = 24

NUM_RM = 5
RM_SF = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

CANONICAL_NAN = 0x7FC00000
POS_INF = 0x7F800000
SIGN = 0x80000000
MASK32 = 0xFFFFFFFF
FLAG_NV = 0x10

FMA_OPS = (FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD)


# ------------------------------------------------------------------------------------------
# Bit-pattern helpers
# ------------------------------------------------------------------------------------------
def f32(bits):
    return sf.Float32.from_bytes((bits & MASK32).to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def i32(bits):
    return sf.Int32.from_bytes((bits & MASK32).to_bytes(4, "big"))


def u32(bits):
    return sf.UInt32.from_bytes((bits & MASK32).to_bytes(4, "big"))


def pack(sign, exp, frac):
    return ((sign & 1) << 31) | ((exp & 0xFF) << 23) | (frac & 0x7FFFFF)


def exp_of(bits):
    return (bits >> 23) & 0xFF


def frac_of(bits):
    return bits & 0x7FFFFF


def is_nan(bits):
    return exp_of(bits) == 0xFF and frac_of(bits) != 0


def is_snan(bits):
    return is_nan(bits) and not bits & 0x00400000


def neg(bits):
    return bits ^ SIGN


# ------------------------------------------------------------------------------------------
# Expected values
# ------------------------------------------------------------------------------------------
def softfloat(rm, fn):
    """Runs fn with SoftFloat in rounding mode rm; returns (result bits, flags)."""
    sf.set_rounding_mode(RM_SF[rm])
    sf.set_exception_flags(0)
    result = fn()
    return result, sf.get_exception_flags() & 0x1F


def fclass(a):
    sign = a >> 31
    exp = exp_of(a)
    frac = frac_of(a)
    if exp == 0xFF:
        if frac == 0:
            return 1 << (0 if sign else 7)
        return 1 << (8 if is_snan(a) else 9)
    if exp == 0:
        if frac == 0:
            return 1 << (3 if sign else 4)
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def fminmax(a, b, is_max):
    """FMIN.S/FMAX.S: NV for a signalling NaN input; one NaN returns the other operand."""
    flags = FLAG_NV if (is_snan(a) or is_snan(b)) else 0
    if is_nan(a) and is_nan(b):
        return CANONICAL_NAN, flags
    if is_nan(a):
        return b, flags
    if is_nan(b):
        return a, flags
    # order by value with -0.0 < +0.0: compare sign-magnitude keys
    def key(x):
        return -(x & 0x7FFFFFFF) - 1 if x & SIGN else x
    a_lt_b = key(a) < key(b)
    if is_max:
        return (b if a_lt_b else a), flags
    return (a if a_lt_b else b), flags


def expected(op, rm, a, b, c):
    """Expected (result, fflags) of one vector."""
    if op == FPU_ADD:
        r, fl = softfloat(rm, lambda: sf.f32_add(f32(a), f32(b)))
        return bits_of(r), fl
    if op == FPU_SUB:
        r, fl = softfloat(rm, lambda: sf.f32_sub(f32(a), f32(b)))
        return bits_of(r), fl
    if op == FPU_MUL:
        r, fl = softfloat(rm, lambda: sf.f32_mul(f32(a), f32(b)))
        return bits_of(r), fl
    if op == FPU_DIV:
        r, fl = softfloat(rm, lambda: sf.f32_div(f32(a), f32(b)))
        return bits_of(r), fl
    if op == FPU_SQRT:
        r, fl = softfloat(rm, lambda: sf.f32_sqrt(f32(a)))
        return bits_of(r), fl
    if op in FMA_OPS:
        # FMSUB: a*b - c; FNMSUB: -(a*b) + c; FNMADD: -(a*b) - c. Negating an operand is
        # exact and raises nothing, so the fused operation of the negated operands is the
        # instruction's result, signs of exact zeros included.
        ma = neg(a) if op in (FPU_NMSUB, FPU_NMADD) else a
        mc = neg(c) if op in (FPU_MSUB, FPU_NMADD) else c
        r, fl = softfloat(rm, lambda: sf.f32_mul_add(f32(ma), f32(b), f32(mc)))
        return bits_of(r), fl
    if op == FPU_SGNJ:
        return (b & SIGN) | (a & 0x7FFFFFFF), 0
    if op == FPU_SGNJN:
        return (~b & SIGN) | (a & 0x7FFFFFFF), 0
    if op == FPU_SGNJX:
        return ((a ^ b) & SIGN) | (a & 0x7FFFFFFF), 0
    if op == FPU_MIN:
        return fminmax(a, b, False)
    if op == FPU_MAX:
        return fminmax(a, b, True)
    if op == FPU_CVT_W_S:
        r, fl = softfloat(rm, lambda: sf.f32_to_i32(f32(a), RM_SF[rm], True))
        return bits_of(r), fl
    if op == FPU_CVT_WU_S:
        r, fl = softfloat(rm, lambda: sf.f32_to_ui32(f32(a), RM_SF[rm], True))
        return bits_of(r), fl
    if op == FPU_CVT_S_W:
        r, fl = softfloat(rm, lambda: sf.i32_to_f32(i32(a)))
        return bits_of(r), fl
    if op == FPU_CVT_S_WU:
        r, fl = softfloat(rm, lambda: sf.ui32_to_f32(u32(a)))
        return bits_of(r), fl
    if op in (FPU_MV_X_W, FPU_MV_W_X):
        return a, 0
    if op == FPU_EQ:
        r, fl = softfloat(rm, lambda: sf.f32_eq(f32(a), f32(b)))
        return int(r), fl
    if op == FPU_LT:
        r, fl = softfloat(rm, lambda: sf.f32_lt(f32(a), f32(b)))
        return int(r), fl
    if op == FPU_LE:
        r, fl = softfloat(rm, lambda: sf.f32_le(f32(a), f32(b)))
        return int(r), fl
    if op == FPU_CLASS:
        return fclass(a), 0
    raise ValueError(f"unknown operation {op}")


def check_specialization():
    """Fails unless SoftFloat behaves as the F extension requires for NaNs and tininess."""
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rne = 0
    checks = [
        # (description, got, expected)
        ("inf - inf", expected(FPU_SUB, rne, POS_INF, POS_INF, 0), (CANONICAL_NAN, 0x10)),
        ("qNaN payload + 1", expected(FPU_ADD, rne, 0xFFC12345, 0x3F800000, 0),
         (CANONICAL_NAN, 0)),
        ("sNaN * 1", expected(FPU_MUL, rne, 0x7F812345, 0x3F800000, 0), (CANONICAL_NAN, 0x10)),
        ("sqrt(-1)", expected(FPU_SQRT, rne, 0xBF800000, 0, 0), (CANONICAL_NAN, 0x10)),
        ("0 * inf + qNaN", expected(FPU_MADD, rne, 0, POS_INF, 0x7FC00001),
         (CANONICAL_NAN, 0x10)),
        ("FCVT.W.S NaN", expected(FPU_CVT_W_S, rne, 0xFFC00000, 0, 0), (0x7FFFFFFF, 0x10)),
        ("FCVT.W.S -inf", expected(FPU_CVT_W_S, rne, 0xFF800000, 0, 0), (0x80000000, 0x10)),
        ("FCVT.WU.S NaN", expected(FPU_CVT_WU_S, rne, 0x7FC00000, 0, 0), (0xFFFFFFFF, 0x10)),
        ("FCVT.WU.S -inf", expected(FPU_CVT_WU_S, rne, 0xFF800000, 0, 0), (0, 0x10)),
        ("FCVT.WU.S -1.0", expected(FPU_CVT_WU_S, rne, 0xBF800000, 0, 0), (0, 0x10)),
        # (2 - 2^-23) * 2^-127 * (1 + 2^-23): rounds to 2^-126 with an unbounded exponent,
        # so it is not tiny after rounding: no underflow
        ("tininess after rounding", expected(FPU_MUL, rne, 0x007FFFFF, 0x3F800001, 0),
         (0x00800000, 0x01)),
    ]
    bad = [(d, g, e) for d, g, e in checks if g != e]
    for d, g, e in bad:
        print(f"gen_vectors: SoftFloat is not RISC-V specialized: {d}: got "
              f"({g[0]:#010x}, {g[1]:#04x}), expected ({e[0]:#010x}, {e[1]:#04x})",
              file=sys.stderr)
    return not bad


# ------------------------------------------------------------------------------------------
# Operand generation
# ------------------------------------------------------------------------------------------
class OperandGen:
    """Random operands biased to the interesting classes of binary32."""

    def __init__(self, rng):
        self.rng = rng

    def bit(self):
        return self.rng.getrandbits(1)

    def frac(self):
        r = self.rng.random()
        if r < 0.1:
            return 0
        if r < 0.2:
            return 0x7FFFFF
        if r < 0.3:
            return 1 << self.rng.randrange(23)
        if r < 0.4:
            return 0x7FFFFF ^ (1 << self.rng.randrange(23))
        return self.rng.getrandbits(23)

    def subnormal(self):
        r = self.rng.random()
        if r < 0.15:
            frac = 1
        elif r < 0.3:
            frac = 0x7FFFFF
        elif r < 0.5:
            frac = self.rng.getrandbits(self.rng.randrange(1, 24)) | 1
        else:
            frac = self.rng.getrandbits(23) | 1
        return pack(self.bit(), 0, frac)

    def qnan(self):
        return pack(self.bit(), 0xFF, 0x400000 | self.rng.getrandbits(22))

    def snan(self):
        return pack(self.bit(), 0xFF, self.rng.getrandbits(22) | 1 << self.rng.randrange(22))

    def normal(self, lo=1, hi=254):
        return pack(self.bit(), self.rng.randint(lo, hi), self.frac())

    def any(self):
        """One operand from the weighted class mix."""
        r = self.rng.random()
        if r < 0.06:
            return pack(self.bit(), 0, 0)
        if r < 0.16:
            return self.subnormal()
        if r < 0.21:
            return pack(self.bit(), 0xFF, 0)
        if r < 0.25:
            return self.qnan()
        if r < 0.29:
            return self.snan()
        if r < 0.37:
            return self.normal(1, 3)
        if r < 0.43:
            return self.normal(252, 254)
        if r < 0.58:
            return self.normal(120, 134)
        if r < 0.88:
            return self.normal()
        return self.rng.getrandbits(32)

    def finite(self, lo=1, hi=254):
        """A finite operand: mostly normal in [lo, hi] exponents, sometimes subnormal."""
        if lo <= 1 and self.rng.random() < 0.15:
            return self.subnormal()
        return self.normal(max(lo, 1), min(hi, 254))

    def ulp_offset(self, bits, max_ulps=3):
        """bits moved by a few units in the last place (within the same sign)."""
        d = self.rng.randint(-max_ulps, max_ulps)
        mag = min(max((bits & 0x7FFFFFFF) + d, 0), 0x7F7FFFFF)
        return (bits & SIGN) | mag


def scaled(exp_target, sig_frac, sign):
    """A value with significand 1.sig_frac and biased exponent exp_target, clamped to the
    finite range (the exponent floor gives subnormals with the same fraction)."""
    if exp_target <= 0:
        shift = 1 - exp_target
        full = (1 << 23) | sig_frac
        if shift > 24:
            return pack(sign, 0, 1)
        return pack(sign, 0, (full >> shift) or 1)
    if exp_target >= 255:
        return pack(sign, 254, sig_frac)
    return pack(sign, exp_target, sig_frac)


class VectorGen:
    """Operands per operation: half from the class mix, half from constructions that reach
    the corner cases of that operation."""

    def __init__(self, rng):
        self.rng = rng
        self.og = OperandGen(rng)

    def rand32(self):
        return self.rng.getrandbits(32)

    def addsub(self, op):
        g = self.og
        r = self.rng.random()
        if r < 0.4:
            return g.any(), g.any()
        a = g.finite(1, 254)
        ea = exp_of(a)
        if r < 0.55:
            # exponent difference 0..30: alignment, sticky bits, halfway cases
            eb = max(ea - self.rng.randrange(31), 0)
            b = pack(g.bit(), eb, g.frac()) if eb else g.subnormal()
        elif r < 0.7:
            # halfway: b is half an ulp of a (or a quarter, or three quarters)
            sig = self.rng.choice([0, 0, 0x400000, 0x7FFFFF, g.frac()])
            b = scaled(ea - 24 + self.rng.choice([0, 0, -1, 1]), sig, g.bit())
        elif r < 0.85:
            # cancellation: b close to -a (addition) or a (subtraction)
            b = g.ulp_offset(a, 4)
            if (op == FPU_ADD) != bool(self.rng.random() < 0.1):
                b = neg(b)
        elif r < 0.93:
            # tiny: both around the smallest normal with opposite signs
            a = g.finite(1, 2)
            b = neg(g.ulp_offset(a, 1 << self.rng.randrange(24))) if g.bit() else g.finite(1, 2)
        else:
            # overflow: both near the largest normal
            a = g.normal(253, 254)
            b = g.normal(253, 254)
        return a, b

    def mul(self):
        g = self.og
        r = self.rng.random()
        if r < 0.4:
            return g.any(), g.any()
        if r < 0.6:
            # (1 + k 2^-12)(1 + j 2^-12) = 1 + (k + j) 2^-12 + kj 2^-24: exact ties for odd kj
            k = self.rng.randrange(1, 1 << 11)
            j = self.rng.randrange(1, 1 << 11)
            ea = self.rng.randint(1, 254)
            eb = max(1, min(254, 254 - ea + self.rng.randint(-30, 30)
                            if g.bit() else self.rng.randint(1, 254)))
            return pack(g.bit(), ea, k << 11), pack(g.bit(), eb, j << 11)
        a = g.finite(1, 254)
        ea = exp_of(a) if exp_of(a) else -(23 - frac_of(a).bit_length())
        if r < 0.85:
            # tiny: the product's exponent around 2^-126 (subnormal or smallest normal)
            target = 1 + self.rng.randint(-26, 3)
        else:
            # overflow: the product's exponent around 2^127
            target = 254 + self.rng.randint(-2, 2)
        eb = target - ea + 127
        b = scaled(eb, g.frac(), g.bit())
        return a, b

    def fma(self, op):
        g = self.og
        r = self.rng.random()
        if r < 0.3:
            return g.any(), g.any(), g.any()
        if r < 0.35:
            # 0 * inf with any addend (invalid even with a quiet NaN addend)
            a = pack(g.bit(), 0, 0)
            b = pack(g.bit(), 0xFF, 0)
            if g.bit():
                a, b = b, a
            return a, b, g.any()
        a = g.finite(100, 154)
        b = g.finite(100, 154)
        if r < 0.7:
            # cancellation: c is minus the rounded product (a few ulps off), so the exact
            # result is the rounding error of the product or an exact zero
            p, _ = softfloat(self.rng.randrange(NUM_RM), lambda: sf.f32_mul(f32(a), f32(b)))
            p = bits_of(p)
            if self.rng.random() < 0.7:
                p = g.ulp_offset(p, 2)
            c = neg(p) if op in (FPU_MADD, FPU_NMADD) else p
            return a, b, c
        if r < 0.85:
            # tiny: the product and the addend around 2^-126
            a = g.finite(1, 254)
            ea = exp_of(a) if exp_of(a) else 1
            b = scaled(1 + self.rng.randint(-10, 3) - ea + 127, g.frac(), g.bit())
            c = g.finite(1, 3) if g.bit() else g.subnormal()
            return a, b, c
        # halfway: the addend sits half an ulp below the product, or the product half an ulp
        # below the addend
        c = g.finite(60, 200)
        shift = self.rng.choice([-24, -25, 24, 25, 0, -1])
        ec = exp_of(c)
        a = pack(g.bit(), max(1, min(254, ec + shift)), g.frac())
        b = pack(g.bit(), 127, self.rng.choice([0, 0x400000, g.frac()]))
        return a, b, c

    def div(self):
        g = self.og
        r = self.rng.random()
        if r < 0.4:
            return g.any(), g.any()
        if r < 0.55:
            # exact quotients: a = b * q for a small integer q
            b = g.finite(60, 190)
            q = self.rng.randrange(1, 1 << self.rng.randrange(1, 12))
            qa, _ = softfloat(0, lambda: sf.f32_mul(f32(b), sf.i32_to_f32(i32(q))))
            return bits_of(qa), b
        if r < 0.65:
            # zero, infinite and NaN operands
            pick = [pack(g.bit(), 0, 0), pack(g.bit(), 0xFF, 0), g.qnan(), g.snan(),
                    g.finite(), g.subnormal()]
            return self.rng.choice(pick), self.rng.choice(pick)
        a = g.finite(1, 254)
        ea = exp_of(a) if exp_of(a) else 1
        if r < 0.85:
            # tiny quotient around 2^-126
            target = 1 + self.rng.randint(-26, 3)
        else:
            # overflow around 2^127
            target = 254 + self.rng.randint(-2, 2)
        eb = ea - target + 127
        return a, scaled(eb, g.frac(), g.bit())

    def sqrt(self):
        g = self.og
        r = self.rng.random()
        if r < 0.4:
            return g.any()
        if r < 0.6:
            # exact squares of 12-bit integers, scaled by an even power of two
            m = self.rng.randrange(1, 1 << 12)
            sq = m * m
            e = sq.bit_length() - 1
            frac = (sq << (23 - e)) & 0x7FFFFF
            return pack(0, max(1, min(254, 127 + e + 2 * self.rng.randint(-50, 50))), frac)
        if r < 0.8:
            return pack(0, self.rng.randint(1, 254), g.frac())
        if r < 0.9:
            return g.subnormal() & 0x7FFFFFFF
        return g.any() | SIGN

    def cvt_f2i(self, op):
        g = self.og
        r = self.rng.random()
        if r < 0.25:
            return g.any()
        if r < 0.5:
            # around the integer range limits: 2^31 for FCVT.W.S, 2^32 for FCVT.WU.S, and
            # -2^31, -1 below zero
            limits = [157, 158] if op == FPU_CVT_W_S else [158, 159]
            e = self.rng.choice(limits + [156, 127, 126])
            v = pack(g.bit(), e, g.frac())
            return g.ulp_offset(v, 3)
        if r < 0.75:
            # halfway and near-halfway fractions: (k + 0.5) 2^0 for small k
            k = self.rng.randrange(0, 1 << self.rng.randrange(1, 23))
            val2 = 2 * k + 1  # (k + 0.5) * 2
            e = val2.bit_length() - 1
            frac = (val2 << (23 - e)) & 0x7FFFFF if e <= 23 else 0
            v = pack(g.bit(), 126 + e, frac)
            return g.ulp_offset(v, 1) if g.bit() else v
        if r < 0.9:
            # fractions between -1 and 1 (FCVT.WU.S: -0.x rounds to 0 or to -1)
            return pack(g.bit(), self.rng.randint(100, 126), g.frac())
        return pack(g.bit(), self.rng.randint(127, 160), g.frac())

    def cvt_i2f(self):
        r = self.rng.random()
        if r < 0.3:
            return self.rand32()
        if r < 0.45:
            return self.rng.choice([0, 1, MASK32, 0x7FFFFFFF, 0x80000000, 0x80000001,
                                    0xFFFFFF, 0x1000000, 0x1000001, 0x1000003, 0xFFFFFFFE])
        if r < 0.75:
            # 25 to 32 significant bits with the bit below the 24-bit precision set: ties
            # and near-ties
            n = self.rng.randint(25, 32)
            top = 1 << (n - 1)
            low = n - 24
            v = top | self.rng.getrandbits(n - 1)
            mask = (1 << low) - 1
            half = 1 << (low - 1)
            v = (v & ~mask) | self.rng.choice([half, half, half - 1, half + 1 if low > 1 else 0,
                                               0])
            v &= MASK32
            return v if self.og.bit() else (-v) & MASK32
        return self.rng.getrandbits(self.rng.randrange(1, 33))

    def compare(self):
        g = self.og
        r = self.rng.random()
        if r < 0.35:
            return g.any(), g.any()
        a = g.any()
        if r < 0.55:
            return a, a
        if r < 0.7:
            return a, g.ulp_offset(a, 2)
        if r < 0.8:
            return pack(g.bit(), 0, 0), pack(g.bit(), 0, 0)
        if r < 0.9:
            return a, neg(a)
        nan = g.qnan() if g.bit() else g.snan()
        return (nan, a) if g.bit() else (a, nan)

    def fclass_operand(self):
        g = self.og
        pick = self.rng.randrange(10)
        sign = pick < 5
        kind = pick % 5
        if kind == 0:
            v = pack(0, 0xFF, 0)
        elif kind == 1:
            v = pack(0, self.rng.randint(1, 254), g.frac())
        elif kind == 2:
            v = g.subnormal() & 0x7FFFFFFF
        elif kind == 3:
            v = 0
        else:
            v = g.qnan() if g.bit() else g.snan()
        return v | SIGN if sign else v & 0x7FFFFFFF

    def operands(self, op):
        """(a, b, c) of one vector of operation op; unused operands are random bits."""
        a, b, c = self.rand32(), self.rand32(), self.rand32()
        if op in (FPU_ADD, FPU_SUB):
            a, b = self.addsub(op)
        elif op == FPU_MUL:
            a, b = self.mul()
        elif op == FPU_DIV:
            a, b = self.div()
        elif op == FPU_SQRT:
            a = self.sqrt()
        elif op in FMA_OPS:
            a, b, c = self.fma(op)
        elif op in (FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_MIN, FPU_MAX, FPU_EQ, FPU_LT, FPU_LE):
            a, b = self.compare()
        elif op in (FPU_CVT_W_S, FPU_CVT_WU_S):
            a = self.cvt_f2i(op)
        elif op in (FPU_CVT_S_W, FPU_CVT_S_WU):
            a = self.cvt_i2f()
        elif op == FPU_CLASS:
            a = self.fclass_operand()
        elif op in (FPU_MV_X_W, FPU_MV_W_X):
            a = self.og.any() if self.og.bit() else self.rand32()
        return a & MASK32, b & MASK32, c & MASK32


# Special values for the directed vectors: zeros, the extreme subnormals and normals, one,
# infinities and both kinds of NaN, of both signs where the sign matters.
SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000,
            0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
            0x7FC00000, 0x7F800001]
FMA_SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x00800000, 0x3F800000, 0xBF800000,
                0x7F7FFFFF, 0xFF800000, 0x7FC00000, 0x7F800001]
FMA_ADDENDS = [0x80000000, 0x00800000, 0x7F800000, 0x7FC00000, 0x7F800001]
INT_SPECIALS = [0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001,
                0x00FFFFFF, 0x01000001, 0xFF000001, 0x7FFFFFC0, 0x7FFFFF80, 0xFFFFFF7F]
BINARY_OPS = (FPU_ADD, FPU_SUB, FPU_MUL, FPU_DIV, FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_MIN,
              FPU_MAX, FPU_EQ, FPU_LT, FPU_LE)
UNARY_OPS = (FPU_SQRT, FPU_CVT_W_S, FPU_CVT_WU_S, FPU_MV_X_W, FPU_MV_W_X, FPU_CLASS)


def operand_cross(rng, rm, values, fma_a, fma_b, fma_c):
    """Every pair of values for the two-operand operations, every value for the one-operand
    ones and every FMA triple of the three sets, in rounding mode rm; unused operands are
    random bits."""
    for op in BINARY_OPS:
        for a in values:
            for b in values:
                yield op, rm, a, b, rng.getrandbits(32)
    for op in UNARY_OPS:
        for a in values:
            yield op, rm, a, rng.getrandbits(32), rng.getrandbits(32)
    for op in FMA_OPS:
        for a in fma_a:
            for b in fma_b:
                for c in fma_c:
                    yield op, rm, a, b, c


def unary_values(rng, rm, ops, values):
    """Every value for the one-operand operations ops, in rounding mode rm."""
    for op in ops:
        for a in values:
            yield op, rm, a, rng.getrandbits(32), rng.getrandbits(32)


def directed(rng):
    """The special values crossed (FMA: with a smaller set of addends) in every rounding
    mode, and the integer limits of FCVT.S.W[U]."""
    for rm in range(NUM_RM):
        yield from operand_cross(rng, rm, SPECIALS, FMA_SPECIALS, FMA_SPECIALS, FMA_ADDENDS)
        yield from unary_values(rng, rm, (FPU_CVT_S_W, FPU_CVT_S_WU), INT_SPECIALS)


# Operand patterns of the cross product: a sign, an exponent (zero or subnormal, the smallest
# normals, around one, the top of the range where the product of two reaches 2^24, the
# largest, infinity or NaN) and a fraction (zero, the lowest bit, the quiet bit alone, all
# ones, alternating bits).
PATTERN_EXPS = [0, 1, 126, 127, 150, 254, 255]
PATTERN_FRACS = [0x000000, 0x000001, 0x400000, 0x7FFFFF, 0x2AAAAA]
FMA_PATTERN_EXPS = [0, 1, 127, 151, 254]
FMA_PATTERN_FRACS = [0x000000, 0x7FFFFF]
# Conversion limits of FCVT.W[U].S: +-2^31, 2^32, +-0.5, the largest subnormal.
CVT_LIMITS = [0x4F000000, 0xCF000000, 0x4F800000, 0x3F000000, 0xBF000000, 0x007FFFFF,
              0x807FFFFF]


def patterns(exps, fracs):
    return [pack(sign, e, f) for sign in (0, 1) for e in exps for f in fracs]


def pattern_cross(rng):
    """The operand patterns crossed (FMA: every triple of a smaller set) for every operation
    and rounding mode, and the conversion limits with their neighbours."""
    values = patterns(PATTERN_EXPS, PATTERN_FRACS)
    fma_values = patterns(FMA_PATTERN_EXPS, FMA_PATTERN_FRACS)
    limits = []
    for v in CVT_LIMITS:
        limits += [v, (v + 1) & MASK32, (v - 1) & MASK32]
    for rm in range(NUM_RM):
        yield from operand_cross(rng, rm, values, fma_values, fma_values, fma_values)
        yield from unary_values(rng, rm, (FPU_CVT_W_S, FPU_CVT_WU_S), limits)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True,
                        help="vector file to write ({seed} is replaced by the seed)")
    parser.add_argument("--seeds", default="1",
                        help="comma-separated random seeds, one file each (default 1)")
    parser.add_argument("--per-op", type=int, default=2500,
                        help="random vectors per operation and file, split evenly over the "
                             "five rounding modes (default 2500)")
    args = parser.parse_args()

    seeds = [int(x) for x in args.seeds.split(",")]
    if len(seeds) > 1 and "{seed}" not in args.out:
        sys.exit("gen_vectors: --out needs {seed} when there are several seeds")
    if not check_specialization():
        return 1
    per_rm = max(1, (args.per_op + NUM_RM - 1) // NUM_RM)
    files = {seed: [] for seed in seeds}
    # directed and pattern vectors: dealt out over the files in turn
    fixed_rng = random.Random(seeds[0])
    fixed = list(directed(fixed_rng)) + list(pattern_cross(fixed_rng))
    for i, (op, rm, a, b, c) in enumerate(fixed):
        result, flags = expected(op, rm, a, b, c)
        files[seeds[i % len(seeds)]].append((op, rm, a, b, c, result & MASK32, flags))
    for seed in seeds:
        rng = random.Random(seed)
        gen = VectorGen(rng)
        vectors = files[seed]
        for op in range(NUM_OPS):
            for rm in range(NUM_RM):
                for _ in range(per_rm):
                    a, b, c = gen.operands(op)
                    result, flags = expected(op, rm, a, b, c)
                    vectors.append((op, rm, a, b, c, result & MASK32, flags))
        # interleave the operations so that every kind meets every other in the pipeline
        rng.shuffle(vectors)
        path = args.out.replace("{seed}", str(seed))
        with open(path, "w", encoding="ascii") as out:
            for v in vectors:
                out.write("%02x %x %08x %08x %08x %08x %02x\n" % v)
        print(f"gen_vectors: {len(vectors)} vectors ({per_rm * NUM_RM} random per operation "
              f"from seed {seed}, and a share of the directed and pattern vectors) in {path}")
    return 0

if __name__ == "__main__":
    sys.exit(main())
