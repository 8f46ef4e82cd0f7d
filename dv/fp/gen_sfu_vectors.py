#!/usr/bin/env python3
"""Write special-function test vectors with NumPy float64 references.

Usage: gen_sfu_vectors.py OUTPUT_FILE [--seed NAME] [--count N]

Each line holds: opcode, FP32 input, check kind, float64 reference, float64
bound (all hex). Kinds: 0 within the bound, 1 exact FP32 result (in the low
32 bits of the reference field), 2 any value in [-1, 1], 3 zero of the
reference's sign or within the bound.
"""

import argparse
import zlib

import numpy as np

OPCODES = {"RCP": 0x38, "RSQ": 0x39, "LG2": 0x3A, "EX2": 0x3B, "SIN": 0x3C, "COS": 0x3D}
KIND_BOUND = 0
KIND_EXACT = 1
KIND_RANGE = 2
KIND_ZERO_OR_BOUND = 3
NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
MIN_NORMAL = 2.0 ** -126


def bits_of(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def float_of(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def double_bits(value):
    return int(np.array(value, dtype=np.float64).view(np.uint64))


def flush_input(bits):
    """Subnormal inputs count as zero of the same sign."""
    if (bits >> 23) & 0xFF == 0:
        return bits & 0x80000000
    return bits


def special_result(name, bits):
    """Required result for a special input, or None."""
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    is_zero = exponent == 0 and fraction == 0
    is_inf = exponent == 0xFF and fraction == 0
    if exponent == 0xFF and fraction != 0:
        return NAN
    value = float_of(bits)
    if name == "RCP":
        if is_zero:
            return NEG_INF if sign else POS_INF
        if is_inf:
            return sign << 31
    elif name == "RSQ":
        if is_zero:
            return NEG_INF if sign else POS_INF
        if sign:
            return NAN
        if is_inf:
            return 0
    elif name == "LG2":
        if is_zero:
            return NEG_INF
        if sign:
            return NAN
        if is_inf:
            return POS_INF
    elif name == "EX2":
        if value >= 128.0:
            return POS_INF
        if value < -126.0:
            return 0
    else:
        if is_inf:
            return NAN
    return None


def reference(name, value):
    x = np.float64(value)
    with np.errstate(all="ignore"):
        if name == "RCP":
            return float(1.0 / x)
        if name == "RSQ":
            return float(1.0 / np.sqrt(x))
        if name == "LG2":
            return float(np.log2(x))
        if name == "EX2":
            return float(np.exp2(x))
        if name == "SIN":
            return float(np.sin(x))
        return float(np.cos(x))


def ulp(value32):
    """Unit in the last place of an FP32 value."""
    exponent = max((bits_of(value32) >> 23) & 0xFF, 1)
    return 2.0 ** (exponent - 127 - 23)


def vector(name, bits):
    flushed = flush_input(bits)
    required = special_result(name, flushed)
    if required is not None:
        return (OPCODES[name], bits, KIND_EXACT, required, 0.0)
    value = float_of(flushed)
    exact = reference(name, value)
    nearest = np.float32(exact)
    if name in ("SIN", "COS"):
        magnitude = abs(value)
        if magnitude > 1024.0:
            return (OPCODES[name], bits, KIND_RANGE, double_bits(exact), 1.0)
        bound = 2.0 ** -20 if magnitude <= np.pi else 2.0 ** -14
        return (OPCODES[name], bits, KIND_BOUND, double_bits(exact), bound)
    if name == "LG2" and 0.5 <= value <= 2.0:
        # An absolute bound also covers results near zero
        return (OPCODES[name], bits, KIND_BOUND, double_bits(exact), 2.0 ** -21)
    if name == "RCP":
        bound = ulp(nearest)
    else:
        bound = 2.0 * ulp(nearest)
    if abs(exact) < MIN_NORMAL:
        if name == "EX2" or abs(float(nearest)) < MIN_NORMAL:
            required = 0 if name == "EX2" else (bits_of(nearest) & 0x80000000)
            return (OPCODES[name], bits, KIND_EXACT, required, 0.0)
        return (OPCODES[name], bits, KIND_ZERO_OR_BOUND, double_bits(exact), bound)
    return (OPCODES[name], bits, KIND_BOUND, double_bits(exact), bound)


def directed(name):
    """Special and boundary inputs of one function."""
    values = [0.0, -0.0, 1.0, -1.0, 2.0, 0.5, 0.25, 4.0, 3.0, 1.5, 0.75,
              np.inf, -np.inf, 1e-30, -1e-30, 1e30, -1e30]
    patterns = [0x7FC00000, 0xFFC00000, 0x7F800001, 0x00000001, 0x80000001, 0x007FFFFF,
                0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F7FFFFF,
                0x3F800001, 0x3FFFFFFF, 0x7E800000, 0x7EFFFFFF, 0x7F000000, 0x7F000001]
    if name == "EX2":
        values += [128.0, -126.0, -127.0, -125.999, 127.99999, 127.0, -128.0, -149.0, 1e-8,
                   -1e-8, 126.5, -126.5, 100.25, -100.25]
        patterns += [bits_of(np.nextafter(np.float32(128.0), np.float32(0))),
                     bits_of(np.nextafter(np.float32(-126.0), np.float32(0))),
                     bits_of(np.nextafter(np.float32(-126.0), np.float32(-200)))]
    if name in ("SIN", "COS"):
        for k in range(-8, 9):
            values.append(k * np.pi / 2)
            values.append(k * np.pi / 4)
        values += [np.pi, -np.pi, 1024.0, -1024.0, 1023.9, 1025.0, 3e5, -7e20, 1e-6, 2.0 ** -30]
        patterns += [bits_of(np.nextafter(np.float32(np.pi), np.float32(0)))]
    if name == "LG2":
        values += [0.5, 2.0, 0.9999999, 1.0000001, 1.9999999, 0.50000006, 2.0 ** -126, 2.0 ** 127]
    if name in ("RCP", "RSQ"):
        values += [2.0 ** -126, 2.0 ** 126, 2.0 ** 127, 2.0 ** -125, 1.9999999, 1.0000001]
    return [bits_of(np.float32(v)) for v in values] + patterns


def random_inputs(name, rng, count):
    """Inputs spread over the interesting range of one function."""
    def logspread(low, high, size, signed):
        exponents = rng.uniform(low, high, size)
        values = np.exp2(exponents)
        if signed:
            values *= rng.choice([-1.0, 1.0], size)
        return values

    quarter = count // 4
    if name == "EX2":
        parts = [rng.uniform(-130.0, 130.0, quarter), rng.uniform(-2.0, 2.0, quarter),
                 logspread(-40, 7, quarter, True)]
    elif name in ("SIN", "COS"):
        parts = [rng.uniform(-np.pi, np.pi, quarter), rng.uniform(-1024.0, 1024.0, quarter),
                 logspread(-30, 60, quarter, True)]
    elif name == "LG2":
        parts = [rng.uniform(0.5, 2.0, quarter), logspread(-126, 128, quarter, False),
                 rng.uniform(0.99, 1.01, quarter)]
    else:
        parts = [rng.uniform(1.0, 2.0, quarter), logspread(-127, 128, quarter, name == "RCP"),
                 logspread(-127, 128, quarter, True)]
    values = np.concatenate(parts).astype(np.float32)
    raw = rng.integers(0, 1 << 32, count - values.size, dtype=np.uint64).astype(np.uint32)
    return [int(b) for b in values.view(np.uint32)] + [int(b) for b in raw]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", default="sfu-sweep")
    parser.add_argument("--count", type=int, default=20000)
    args = parser.parse_args()
    rng = np.random.default_rng(zlib.crc32(args.seed.encode()))
    lines = []
    for name in OPCODES:
        inputs = directed(name) + random_inputs(name, rng, args.count)
        for bits in inputs:
            op, x, kind, ref, bound = vector(name, bits)
            lines.append(f"{op:02x} {x:08x} {kind} {ref:016x} {double_bits(bound):016x}")
        print(f"gen_sfu_vectors: {name}: {len(inputs)} vectors")
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_sfu_vectors: wrote {len(lines)} vectors to {args.output} (seed {args.seed})")


if __name__ == "__main__":
    main()
