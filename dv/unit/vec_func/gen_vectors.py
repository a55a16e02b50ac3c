#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Function unit operands, model results and float64 references
# ============================================================================
"""Writes the line file read by tb_vec_func. Line kinds, numbers in hex:

    X <unit> <x> <expected> <checked> <reference>
        one operand of unit 0 (exp), 1 (recip) or 2 (rsqrt). <expected> is
        the model's result. When <checked> is 1, <reference> is the float64
        bit pattern of the exact function, and the result must lie within the
        bound of the numerics specification (+Inf where the exact value
        rounds past the FP32 range).
    Q   end of file"""

import argparse
import math
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from scn_model import numerics as nm  # noqa: E402

UNIT_EXP = 0
UNIT_RECIP = 1
UNIT_RSQRT = 2

NANS = [0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFA00001, 0x7FFFFFFF]
INFS = [0x7F800000, 0xFF800000]
ZEROS = [0x00000000, 0x80000000]
SUBNORMALS = [0x00000001, 0x00000002, 0x00000003, 0x00200000, 0x00200001, 0x00400000,
              0x00400001, 0x007FFFFF, 0x00012345]

# Operands whose value Y lands exactly halfway between two FP32 results in the
# last step of sections 7.6.3 to 7.6.5, with the kept bit even and odd. They
# were found by evaluating those steps on random operands and keeping the
# ones whose dropped bits are exactly one half (normal and subnormal results).
EXP_TIES = [0x42A59E50, 0xC245E63C, 0xC2AF3C4E, 0xC2AEEBB8]
RECIP_TIES = [0x18466090, 0xB11F17DB, 0x7EDD468C, 0xFECF6BB1]
RSQRT_TIES = [0x0C090E4B, 0x127376DC]


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def to_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def f64_bits(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def neighbours(bits, count=2):
    """The value and its nearest FP32 neighbours of the same sign."""
    sign = bits & 0x80000000
    magnitude = bits & 0x7FFFFFFF
    return [sign | min(0x7F800000, max(0, magnitude + step)) for step in range(-count, count + 1)]


def random_normal(rng, low=1, high=254):
    return (rng.randrange(2) << 31) | (rng.randrange(low, high + 1) << 23) | rng.getrandbits(23)


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------
def exp_operands(rng):
    values = NANS + INFS + ZEROS + SUBNORMALS + [bits | 0x80000000 for bits in SUBNORMALS]
    values += [0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000]
    # Shortcut to +Inf and +0.0 from |x| >= 128
    values += neighbours(0x43000000) + neighbours(0xC3000000)
    # Overflow and underflow thresholds, smallest normal result
    values += neighbours(0x42B17217, 3) + neighbours(0xC2CFF1B4, 3)
    values += neighbours(f32(-87.33654475), 3) + neighbours(0xC2CE8ED0, 2)
    # Results next to 1.0
    for exponent in (-27, -26, -25, -24, -23, -22):
        values += neighbours(f32(2.0**exponent), 1) + neighbours(f32(-(2.0**exponent)), 1)
    values += [f32(value) for value in (1.0, -1.0, 0.5, -0.5, 0.6931471805599453, 2.0, 10.0,
                                         -10.0, 64.0, -64.0, 88.0, -100.0)]
    values += EXP_TIES
    values += [f32(rng.uniform(-104.0, 89.0)) for _ in range(3000)]
    values += [f32(rng.uniform(-104.0, -87.0)) for _ in range(500)]
    values += [f32(rng.uniform(-1.0, 1.0)) for _ in range(500)]
    values += [rng.getrandbits(32) for _ in range(500)]
    return values


def recip_operands(rng):
    values = NANS + INFS + ZEROS + SUBNORMALS + [bits | 0x80000000 for bits in SUBNORMALS]
    # Largest inputs give subnormal results, the smallest overflow
    values += neighbours(0x7F7FFFFF) + neighbours(0xFF7FFFFF)
    values += neighbours(0x7E800000) + neighbours(0x7F000000) + neighbours(0xFF000000)
    values += neighbours(0x00800000) + neighbours(0x80800000)
    values += [f32(value) for value in (1.0, -1.0, 2.0, 3.0, -3.0, 7.0, 10.0, 1.5, 1.9999999)]
    values += [f32(2.0**exponent) for exponent in range(-126, 128, 9)]
    values += RECIP_TIES
    values += [random_normal(rng) for _ in range(3000)]
    values += [random_normal(rng, 250, 254) for _ in range(500)]
    values += [(rng.randrange(2) << 31) | rng.randrange(1, 1 << 23) for _ in range(500)]
    values += [rng.getrandbits(32) for _ in range(300)]
    return values


def rsqrt_operands(rng):
    values = NANS + INFS + ZEROS + SUBNORMALS
    # Every other negative operand gives NaN
    values += [bits | 0x80000000 for bits in SUBNORMALS] + [0xBF800000, 0x80800000, 0xFF7FFFFF]
    values += neighbours(0x7F7FFFFF) + neighbours(0x00800000)
    values += [f32(value) for value in (1.0, 2.0, 3.0, 4.0, 0.25, 0.5, 8.0, 1.9999999, 3.9999998)]
    values += [f32(2.0**exponent) for exponent in range(-126, 128, 7)]
    values += RSQRT_TIES
    values += [random_normal(rng) & 0x7FFFFFFF for _ in range(3000)]
    values += [rng.randrange(1, 1 << 23) for _ in range(500)]
    values += [rng.getrandbits(32) for _ in range(300)]
    return values


# ----------------------------------------------------------------------------
# float64 references
# ----------------------------------------------------------------------------
def reference(unit, bits):
    """float64 value of the exact function, or None where it is not a finite
    number to compare with."""
    value = to_float(bits)
    if math.isnan(value) or math.isinf(value) or value == 0.0:
        return None
    if unit == UNIT_EXP:
        try:
            return math.exp(value)
        except OverflowError:
            return math.inf
    if unit == UNIT_RECIP:
        return 1.0 / value
    if value < 0.0:
        return None
    return 1.0 / math.sqrt(value)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)

    units = [
        (UNIT_EXP, exp_operands(rng), nm.exp_f32),
        (UNIT_RECIP, recip_operands(rng), nm.recip_f32),
        (UNIT_RSQRT, rsqrt_operands(rng), nm.rsqrt_f32),
    ]
    with open(args.out, "w", encoding="ascii") as handle:
        for unit, operands, function in units:
            for bits in operands:
                expected = int(function(bits)) & 0xFFFFFFFF
                exact = reference(unit, bits)
                checked = 0 if exact is None else 1
                ref_bits = 0 if exact is None else f64_bits(exact)
                handle.write(f"X {unit} {bits:08x} {expected:08x} {checked} {ref_bits:016x}\n")
        handle.write("Q\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
