#!/usr/bin/env python3
"""Floating-point test vectors for the FPU pipe.

Writes one text file per operation, named after the operation in lower case
with the suffix ``.vec`` (for example ``ffma.vec``), into the output folder.
Every line holds one vector as five hexadecimal fields::

    OPNAME A B C RESULT

A, B and C are sources 0, 1 and 2 as the pipe sees them after the source
modifiers, and RESULT is the expected destination value. FP32, FP16x2 and
integer fields have 8 digits, FP64 fields 16. A field that the operation does
not read is zero, with two exceptions: for FCMP, C holds the condition code of
``func`` (0 EQ, 1 NE, 2 LT, 3 LE, 4 GT, 5 GE) and RESULT is 0 or 1, and for
H2F, C holds ``func`` (bit 0 selects the high half of A). The FP16x2
operations carry two independent FP16 operations per line, in the low and
high halves. F2D reads FP32 in A and returns FP64, D2F the reverse.

Expected values come from Berkeley SoftFloat (the softfloatpy package), with
round to nearest even. Rules that the instruction set defines itself, and that
SoftFloat leaves to its specialisation, are applied here: every NaN result is
the canonical NaN of its format, FMIN and FMAX return the other operand when
exactly one operand is a NaN and order -0 below +0, F2I and F2U give 0 for a
NaN, and F2U gives 0 for a negative value.

Operands combine every special class (signed zeros, subnormals, the smallest
and largest normals, infinities, quiet and signalling NaNs) in all
combinations, and add values that round at halfway, FMA cancellation,
overflow to infinity, underflow to subnormals, and random values. The random
stream is fixed by a named seed. FFMA, HFMA2 and DFMA end with FMA results
far below the smallest subnormal, drawn from a second stream named after the
seed with ``-deep-subnormal`` appended, so that the earlier vectors do not
change with them.
"""

import argparse
import hashlib
import os
import random
import sys

import softfloatpy as sf

RNE = sf.RoundingMode.NEAR_EVEN


class Format:
    """Bit layout of one IEEE binary format."""

    def __init__(self, name, exp_w, frac_w, cls):
        self.name = name
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = exp_w + frac_w + 1
        self.bias = (1 << (exp_w - 1)) - 1
        self.exp_max = (1 << exp_w) - 1
        self.cls = cls
        self.canon_nan = (self.exp_max << frac_w) | (1 << (frac_w - 1))

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def to_sf(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def from_sf(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def is_nan(self, bits):
        exp = (bits >> self.frac_w) & self.exp_max
        return exp == self.exp_max and (bits & ((1 << self.frac_w) - 1)) != 0

    def canon(self, bits):
        return self.canon_nan if self.is_nan(bits) else bits

    def specials(self):
        """Special classes, each with both signs."""
        frac_ones = (1 << self.frac_w) - 1
        half = 1 << (self.frac_w - 1)
        magnitudes = [
            0,
            1,
            frac_ones,
            half | 3,
            self.pack(0, 1, 0),
            self.pack(0, 1, frac_ones),
            self.pack(0, self.bias, 0),
            self.pack(0, self.bias, 1),
            self.pack(0, self.bias + 1, frac_ones),
            self.pack(0, self.exp_max - 1, frac_ones),
            self.pack(0, self.exp_max, 0),
            self.pack(0, self.exp_max, half),
            self.pack(0, self.exp_max, half | 5),
            self.pack(0, self.exp_max, 1),
        ]
        values = []
        for magnitude in magnitudes:
            values.append(magnitude)
            values.append(magnitude | (1 << (self.width - 1)))
        return values

    def random_value(self, rng):
        """Random sign, exponent and fraction, weighted to finite values."""
        pick = rng.random()
        sign = rng.getrandbits(1)
        frac = rng.getrandbits(self.frac_w)
        if pick < 0.1:
            return rng.getrandbits(self.width)
        if pick < 0.2:
            return self.pack(sign, 0, frac)
        if pick < 0.3:
            exp = rng.choice([1, 2, self.exp_max - 1, self.exp_max - 2])
            return self.pack(sign, exp, frac)
        if pick < 0.5:
            exp = self.bias + rng.randint(-self.frac_w - 2, self.frac_w + 2)
            return self.pack(sign, exp, frac)
        return self.pack(sign, rng.randint(1, self.exp_max - 1), frac)

    def scaled(self, rng, mantissa, sign, exp):
        """mantissa * 2^(exp - bias - frac_w) for a mantissa below 2^(frac_w+1)."""
        while mantissa >= (1 << (self.frac_w + 1)):
            mantissa >>= 1
            exp += 1
        while mantissa and mantissa < (1 << self.frac_w) and exp > 1:
            mantissa <<= 1
            exp -= 1
        if exp < 1 or exp >= self.exp_max:
            exp = rng.randint(1, self.exp_max - 1)
        if mantissa < (1 << self.frac_w):
            return self.pack(sign, 0, mantissa)
        return self.pack(sign, exp, mantissa & ((1 << self.frac_w) - 1))


FP16 = Format("fp16", 5, 10, sf.Float16)
FP32 = Format("fp32", 8, 23, sf.Float32)
FP64 = Format("fp64", 11, 52, sf.Float64)


def seed_from_name(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "big")


# Reference operations on raw bit patterns


def fma_ref(fmt, kind):
    add = {16: sf.f16_add, 32: sf.f32_add, 64: sf.f64_add}[fmt.width]
    mul = {16: sf.f16_mul, 32: sf.f32_mul, 64: sf.f64_mul}[fmt.width]
    mul_add = {16: sf.f16_mul_add, 32: sf.f32_mul_add, 64: sf.f64_mul_add}[fmt.width]

    def run(a, b, c):
        x, y, z = fmt.to_sf(a), fmt.to_sf(b), fmt.to_sf(c)
        if kind == "add":
            value = add(x, y)
        elif kind == "mul":
            value = mul(x, y)
        else:
            value = mul_add(x, y, z)
        return fmt.canon(fmt.from_sf(value))

    return run


def minmax_ref(fmt, want_max):
    lt_quiet = {16: sf.f16_lt_quiet, 32: sf.f32_lt_quiet}[fmt.width]
    sign_bit = 1 << (fmt.width - 1)

    def run(a, b, _c):
        nan_a, nan_b = fmt.is_nan(a), fmt.is_nan(b)
        if nan_a and nan_b:
            return fmt.canon_nan
        if nan_a:
            return b
        if nan_b:
            return a
        x, y = fmt.to_sf(a), fmt.to_sf(b)
        if lt_quiet(x, y):
            low, high = a, b
        elif lt_quiet(y, x):
            low, high = b, a
        elif a & sign_bit:
            low, high = a, b
        else:
            low, high = b, a
        return high if want_max else low

    return run


def fcmp_ref(a, b, cond):
    x, y = FP32.to_sf(a), FP32.to_sf(b)
    if cond == 0:
        return int(sf.f32_eq(x, y))
    if cond == 1:
        return int(not sf.f32_eq(x, y))
    if cond == 2:
        return int(sf.f32_lt_quiet(x, y))
    if cond == 3:
        return int(sf.f32_le_quiet(x, y))
    if cond == 4:
        return int(sf.f32_lt_quiet(y, x))
    return int(sf.f32_le_quiet(y, x))


def i2f_ref(a, _b, _c):
    value = a - (1 << 32) if a & 0x80000000 else a
    return FP32.from_sf(sf.i32_to_f32(sf.Int32.from_int(value)))


def u2f_ref(a, _b, _c):
    return FP32.from_sf(sf.ui32_to_f32(sf.UInt32.from_int(a)))


def f2i_ref(a, _b, _c):
    if FP32.is_nan(a):
        return 0
    value = sf.f32_to_i32(FP32.to_sf(a), RNE, False)
    return int.from_bytes(value.to_bytes(), "big")


def f2u_ref(a, _b, _c):
    if FP32.is_nan(a) or a & 0x80000000:
        return 0
    value = sf.f32_to_ui32(FP32.to_sf(a), RNE, False)
    return int.from_bytes(value.to_bytes(), "big")


def f2h2_ref(a, b, _c):
    low = FP16.canon(FP16.from_sf(sf.f32_to_f16(FP32.to_sf(a))))
    high = FP16.canon(FP16.from_sf(sf.f32_to_f16(FP32.to_sf(b))))
    return (high << 16) | low


def h2f_ref(a, _b, func):
    half = (a >> 16) if func & 1 else (a & 0xFFFF)
    return FP32.canon(FP32.from_sf(sf.f16_to_f32(FP16.to_sf(half))))


def f2d_ref(a, _b, _c):
    return FP64.canon(FP64.from_sf(sf.f32_to_f64(FP32.to_sf(a))))


def d2f_ref(a, _b, _c):
    return FP32.canon(FP32.from_sf(sf.f64_to_f32(FP64.to_sf(a))))


# Operand sets


def halfway_add(fmt, rng):
    """A normal value plus exactly half of its ulp, or one and a half."""
    exp = rng.randint(fmt.frac_w + 3, fmt.exp_max - 2)
    a = fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    tail_exp = exp - fmt.frac_w - 1
    tail = fmt.pack(a >> (fmt.width - 1), tail_exp, rng.choice([0, 1 << (fmt.frac_w - 1)]))
    if rng.random() < 0.5:
        tail ^= 1 << (fmt.width - 1)
    return a, tail


def halfway_mul(fmt, rng):
    """Two odd mantissas whose product has one bit more than the format."""
    man_w = fmt.frac_w + 1
    while True:
        left_w = rng.randint(2, man_w)
        x = rng.getrandbits(left_w) | (1 << (left_w - 1)) | 1
        right_w = man_w + 2 - left_w
        y = rng.getrandbits(right_w) | (1 << (right_w - 1)) | 1
        if (x * y).bit_length() == man_w + 1:
            break
    span = fmt.exp_max - 2
    low = max(1, fmt.bias - span // 4)
    high = min(fmt.exp_max - 2, fmt.bias + span // 4)
    a = fmt.scaled(rng, x, rng.getrandbits(1), rng.randint(low, high))
    b = fmt.scaled(rng, y, rng.getrandbits(1), rng.randint(low, high))
    return a, b


def underflow_pair(fmt, rng):
    """Factors whose product lands near or below the smallest normal."""
    target = rng.randint(-fmt.frac_w - 4, 3)
    exp_a = rng.randint(1, fmt.bias)
    exp_b = target - exp_a + fmt.bias + 1
    exp_b = min(max(exp_b, 1), fmt.exp_max - 1)
    a = fmt.pack(rng.getrandbits(1), exp_a, rng.getrandbits(fmt.frac_w))
    b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.frac_w))
    return a, b


def overflow_pair(fmt, rng):
    exp_a = rng.randint(fmt.bias + 1, fmt.exp_max - 1)
    exp_b = min(fmt.exp_max - 1, fmt.exp_max - 1 - exp_a + fmt.bias + rng.randint(-1, 2))
    a = fmt.pack(rng.getrandbits(1), exp_a, rng.getrandbits(fmt.frac_w))
    b = fmt.pack(rng.getrandbits(1), max(1, exp_b), rng.getrandbits(fmt.frac_w))
    return a, b


def two_operand_sets(fmt, rng, count, kind):
    specials = fmt.specials()
    pairs = [(a, b) for a in specials for b in specials]
    for _ in range(count):
        pairs.append((fmt.random_value(rng), fmt.random_value(rng)))
    for _ in range(count // 4):
        if kind == "mul":
            pairs.append(halfway_mul(fmt, rng))
            pairs.append(underflow_pair(fmt, rng))
        else:
            pairs.append(halfway_add(fmt, rng))
            a = fmt.random_value(rng)
            pairs.append((a, a ^ (1 << (fmt.width - 1)) ^ rng.getrandbits(3)))
        pairs.append(overflow_pair(fmt, rng))
    for a in specials:
        for _ in range(4):
            pairs.append((a, fmt.random_value(rng)))
            pairs.append((fmt.random_value(rng), a))
    return [(a, b, 0) for a, b in pairs]


def three_operand_sets(fmt, rng, count, mul_ref):
    specials = fmt.specials()
    triples = [(a, b, c) for a in specials for b in specials for c in specials]
    for _ in range(count):
        triples.append((fmt.random_value(rng), fmt.random_value(rng), fmt.random_value(rng)))
    sign_bit = 1 << (fmt.width - 1)
    for _ in range(count // 4):
        # Cancel the rounded product, or nearly so
        a, b = fmt.random_value(rng), fmt.random_value(rng)
        product = mul_ref(a, b, 0)
        triples.append((a, b, product ^ sign_bit))
        triples.append((a, b, (product ^ sign_bit) + rng.choice([-2, -1, 1, 2]) & ((1 << fmt.width) - 1)))
        a, b = halfway_mul(fmt, rng)
        triples.append((a, b, fmt.random_value(rng)))
        a, b = underflow_pair(fmt, rng)
        triples.append((a, b, rng.choice(specials)))
        a, b = underflow_pair(fmt, rng)
        triples.append((a, b, fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(fmt.frac_w))))
        a, b = overflow_pair(fmt, rng)
        triples.append((a, b, fmt.random_value(rng)))
        # Addend far above or far below the product
        a, b = fmt.random_value(rng), fmt.random_value(rng)
        triples.append((a, b, fmt.pack(rng.getrandbits(1), rng.randint(1, fmt.exp_max - 1),
                                       rng.getrandbits(fmt.frac_w))))
    for value in specials:
        for _ in range(4):
            triples.append((value, fmt.random_value(rng), fmt.random_value(rng)))
            triples.append((fmt.random_value(rng), value, fmt.random_value(rng)))
            triples.append((fmt.random_value(rng), fmt.random_value(rng), value))
    return triples


def deep_subnormal_sets(fmt, rng, mul_ref):
    """FMA results far below the smallest subnormal.

    The exact product lies between an eighth and a quarter of the smallest
    subnormal, or lower by up to three mantissa widths, so that no alignment
    window anchored on the product reaches the smallest exponent. The addend
    is zero or a subnormal of a few low bits, with the product's sign or
    against it, so that the result is the addend rounded by the product's
    sticky bits.
    """
    man_w = fmt.frac_w + 1
    emin = 1 - fmt.bias
    sign_bit = 1 << (fmt.width - 1)
    small = [1, 2, 3, 5, 6, 7, 0x0B, 0x15]
    top = emin - man_w - 2
    triples = []

    def add_product(a, b):
        if mul_ref(a, b, 0) & ~sign_bit:
            raise ValueError(f"{fmt.name} product {a:x} * {b:x} does not round to zero")
        product_sign = (a ^ b) & sign_bit

        # Zero addends of both signs
        triples.append((a, b, 0))
        triples.append((a, b, sign_bit))

        # Small subnormal addends with the product's sign and against it
        for frac in rng.sample(small, 3):
            triples.append((a, b, product_sign | frac))
            triples.append((a, b, (product_sign ^ sign_bit) | frac))

        # A subnormal addend of random length
        width = rng.randint(1, fmt.frac_w)
        frac = rng.getrandbits(width) | (1 << (width - 1)) | 1
        triples.append((a, b, (rng.getrandbits(1) * sign_bit) | frac))

    for target in range(top, top - 3 * man_w - 1, -1):
        # Two normal factors whose exponents add up to the target
        low = max(1, target + 2 * fmt.bias - (fmt.exp_max - 1))
        high = min(fmt.exp_max - 1, target + 2 * fmt.bias - 1)
        for _ in range(2 if low <= high else 0):
            exp_a = rng.randint(low, high)
            exp_b = target + 2 * fmt.bias - exp_a
            add_product(fmt.pack(rng.getrandbits(1), exp_a, rng.getrandbits(fmt.frac_w)),
                        fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.frac_w)))

        # A subnormal factor times a normal one, in either order
        frac_a = rng.getrandbits(fmt.frac_w) | 1
        exp_b = target - emin + fmt.bias + fmt.frac_w - (frac_a.bit_length() - 1)
        if 1 <= exp_b <= fmt.exp_max - 1:
            a = fmt.pack(rng.getrandbits(1), 0, frac_a)
            b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.frac_w))
            if rng.getrandbits(1):
                a, b = b, a
            add_product(a, b)
    return triples


def pack_halves(triples, rng):
    """Pair FP16 operand sets into FP16x2 lines."""
    if len(triples) % 2:
        triples = triples + [rng.choice(triples)]
    lines = []
    for index in range(0, len(triples), 2):
        low, high = triples[index], triples[index + 1]
        lines.append(tuple((high[k] << 16) | low[k] for k in range(3)))
    return lines, triples


def int_operands(rng, count):
    values = [0, 1, 2, 3, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFF, 0xFFFFFFFE,
              0x00FFFFFF, 0x01000000, 0x01000001, 0x01000003, 0x02000002, 0x02000006]
    for shift in range(32):
        for offset in (-1, 0, 1):
            values.append(((1 << shift) + offset) & 0xFFFFFFFF)
            values.append((-(1 << shift) + offset) & 0xFFFFFFFF)
    for _ in range(count // 4):
        # Values of 25 to 32 bits whose dropped bits are exactly one half
        width = rng.randint(25, 32)
        head = rng.getrandbits(24) | (1 << 23)
        values.append((head << (width - 24)) | (1 << (width - 25)))
    for _ in range(count):
        values.append(rng.getrandbits(rng.randint(1, 32)))
    return [(v & 0xFFFFFFFF, 0, 0) for v in values]


def float_to_int_operands(rng, count):
    values = list(FP32.specials())
    for exp in range(FP32.bias - 2, FP32.bias + 34):
        for frac in (0, 1, 0x400000, 0x7FFFFF, 0x200000, 0x600000):
            for sign in (0, 1):
                values.append(FP32.pack(sign, exp, frac))
    for _ in range(count):
        exp = rng.randint(FP32.bias - 3, FP32.bias + 33)
        values.append(FP32.pack(rng.getrandbits(1), exp, rng.getrandbits(23)))
        values.append(FP32.random_value(rng))
    return [(v, 0, 0) for v in values]


def narrow_operands(rng, count, src, dst):
    """Wide values spread over the narrow format's range and its edges."""
    values = list(src.specials())
    shift = src.frac_w - dst.frac_w
    low = src.bias - dst.bias - dst.frac_w - 3
    high = src.bias + dst.bias + 2
    for _ in range(count):
        exp = rng.randint(low, high)
        frac = rng.getrandbits(src.frac_w)
        pick = rng.random()
        if pick < 0.25:
            # Exactly halfway between two narrow values
            frac = (frac >> shift << shift) | (1 << (shift - 1))
        elif pick < 0.35:
            frac = (frac >> shift << shift) | ((1 << (shift - 1)) - 1)
        values.append(src.pack(rng.getrandbits(1), exp, frac))
        values.append(src.random_value(rng))
    for offset in range(-4, 5):
        largest = dst.pack(0, dst.exp_max - 1, (1 << dst.frac_w) - 1)
        wide = src.from_sf({32: sf.f16_to_f32, 64: sf.f32_to_f64}[src.width](dst.to_sf(largest)))
        values.append(wide + (offset << (shift - 2)))
    return values


def build(out_dir, seed_name, count, with_fp64):
    rng = random.Random(seed_from_name(seed_name))
    deep_rng = random.Random(seed_from_name(seed_name + "-deep-subnormal"))
    sf.set_rounding_mode(RNE)
    files = {}

    def emit(name, fmt_in, fmt_out, rows, ref):
        digits_in = fmt_in.width // 4
        digits_out = fmt_out.width // 4
        lines = []
        for a, b, c in rows:
            result = ref(a, b, c)
            lines.append(f"{name} {a:0{digits_in}x} {b:0{digits_in}x} {c:0{digits_in}x} "
                         f"{result:0{digits_out}x}\n")
        files[name] = lines

    # FP32 arithmetic
    fadd = fma_ref(FP32, "add")
    fmul = fma_ref(FP32, "mul")
    emit("FADD", FP32, FP32, two_operand_sets(FP32, rng, count, "add"), fadd)
    emit("FMUL", FP32, FP32, two_operand_sets(FP32, rng, count, "mul"), fmul)
    ffma_rows = three_operand_sets(FP32, rng, count, fmul)
    ffma_rows += deep_subnormal_sets(FP32, deep_rng, fmul)
    emit("FFMA", FP32, FP32, ffma_rows, fma_ref(FP32, "fma"))
    minmax_rows = two_operand_sets(FP32, rng, count // 2, "add")
    emit("FMIN", FP32, FP32, minmax_rows, minmax_ref(FP32, False))
    emit("FMAX", FP32, FP32, minmax_rows, minmax_ref(FP32, True))
    compare_rows = [(a, b, cond) for a, b, _ in two_operand_sets(FP32, rng, count // 2, "add")
                    for cond in range(6)]
    emit("FCMP", FP32, FP32, compare_rows, fcmp_ref)

    # FP16x2 arithmetic, two independent operations per line
    def half_rows(triples):
        lines, padded = pack_halves(triples, rng)
        return lines, padded

    def packed_ref(ref):
        def run(a, b, c):
            low = ref(a & 0xFFFF, b & 0xFFFF, c & 0xFFFF)
            high = ref(a >> 16, b >> 16, c >> 16)
            return (high << 16) | low
        return run

    hmul = fma_ref(FP16, "mul")
    rows, _ = half_rows(two_operand_sets(FP16, rng, count, "add"))
    emit("HADD2", FP32, FP32, rows, packed_ref(fma_ref(FP16, "add")))
    rows, _ = half_rows(two_operand_sets(FP16, rng, count, "mul"))
    emit("HMUL2", FP32, FP32, rows, packed_ref(hmul))
    rows, _ = half_rows(three_operand_sets(FP16, rng, count, hmul))
    deep_rows, _ = pack_halves(deep_subnormal_sets(FP16, deep_rng, hmul), deep_rng)
    rows += deep_rows
    emit("HFMA2", FP32, FP32, rows, packed_ref(fma_ref(FP16, "fma")))
    rows, _ = half_rows(two_operand_sets(FP16, rng, count // 2, "add"))
    emit("HMIN2", FP32, FP32, rows, packed_ref(minmax_ref(FP16, False)))
    emit("HMAX2", FP32, FP32, rows, packed_ref(minmax_ref(FP16, True)))

    # Conversions
    int_rows = int_operands(rng, count)
    emit("I2F", FP32, FP32, int_rows, i2f_ref)
    emit("U2F", FP32, FP32, int_rows, u2f_ref)
    f2i_rows = float_to_int_operands(rng, count)
    emit("F2I", FP32, FP32, f2i_rows, f2i_ref)
    emit("F2U", FP32, FP32, f2i_rows, f2u_ref)
    narrow = narrow_operands(rng, count, FP32, FP16)
    rng.shuffle(narrow)
    f2h2_rows = [(narrow[i], narrow[(i * 7 + 3) % len(narrow)], 0) for i in range(len(narrow))]
    emit("F2H2", FP32, FP32, f2h2_rows, f2h2_ref)
    every_half = list(range(1 << 16))
    rng.shuffle(every_half)
    h2f_rows = []
    for index, half in enumerate(every_half):
        other = every_half[(index * 5 + 1) % len(every_half)]
        func = index & 1
        a = (half << 16) | other if func else (other << 16) | half
        h2f_rows.append((a, 0, func))
    emit("H2F", FP32, FP32, h2f_rows, h2f_ref)

    # FP64 operations of the C variant
    if with_fp64:
        dmul = fma_ref(FP64, "mul")
        emit("DADD", FP64, FP64, two_operand_sets(FP64, rng, count, "add"), fma_ref(FP64, "add"))
        emit("DMUL", FP64, FP64, two_operand_sets(FP64, rng, count, "mul"), dmul)
        dfma_rows = three_operand_sets(FP64, rng, count, dmul)
        dfma_rows += deep_subnormal_sets(FP64, deep_rng, dmul)
        emit("DFMA", FP64, FP64, dfma_rows, fma_ref(FP64, "fma"))
        f2d_rows = [(v, 0, 0) for v in FP32.specials()]
        f2d_rows += [(FP32.random_value(rng), 0, 0) for _ in range(count)]
        f2d_rows += [(FP32.pack(rng.getrandbits(1), 0, rng.getrandbits(23)), 0, 0)
                     for _ in range(count // 4)]
        emit("F2D", FP32, FP64, f2d_rows, f2d_ref)
        d2f_rows = [(v, 0, 0) for v in narrow_operands(rng, count, FP64, FP32)]
        emit("D2F", FP64, FP32, d2f_rows, d2f_ref)

    os.makedirs(out_dir, exist_ok=True)
    total = 0
    for name, lines in files.items():
        path = os.path.join(out_dir, name.lower() + ".vec")
        with open(path, "w", encoding="ascii") as handle:
            handle.writelines(lines)
        total += len(lines)
        print(f"gen_fp_vectors: {name:6s} {len(lines):7d} vectors -> {path}")
    print(f"gen_fp_vectors: {total} vectors in {len(files)} files, seed '{seed_name}'")


def main():
    parser = argparse.ArgumentParser(
        description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("out_dir", help="folder that receives the .vec files")
    parser.add_argument("--seed", default="fpu-corners",
                        help="name of the random stream (default: fpu-corners)")
    parser.add_argument("--count", type=int, default=2000,
                        help="random operand sets per operation (default: 2000)")
    parser.add_argument("--no-fp64", action="store_true",
                        help="skip the FP64 operations of the C variant")
    args = parser.parse_args()
    build(args.out_dir, args.seed, args.count, not args.no_fp64)
    return 0


if __name__ == "__main__":
    sys.exit(main())
