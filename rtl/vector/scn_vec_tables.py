#!/usr/bin/env python3
# ============================================================================
# scn_vec_tables.py
# Writes the vector unit constant and table package
# ============================================================================
"""Every entry is computed with integer and Fraction arithmetic. Irrational
values are enclosed in an interval of width 2^-GUARD_BITS or less, and an
entry is accepted only when both ends of its interval round alike."""

import argparse
import math
import sys
from fractions import Fraction

GUARD_BITS = 200
PACKAGE = "scn_vec_table_pkg"


# ----------------------------------------------------------------------------
# Enclosures of irrational values
# ----------------------------------------------------------------------------
def ln2_interval():
    """ln 2 = 2 atanh(1/3) = sum of 2 / ((2k + 1) 3^(2k + 1))."""
    total = Fraction(0)
    k = 0
    while True:
        term = Fraction(2, (2 * k + 1) * 3 ** (2 * k + 1))
        total += term
        k += 1
        if term < Fraction(1, 1 << GUARD_BITS):
            break
    # The remaining terms sum to less than the last one
    return total, total + term


def pi_interval():
    """Machin, pi = 16 atan(1/5) - 4 atan(1/239), each series bounded by
    consecutive partial sums."""

    def atan_inverse(n):
        total = Fraction(0)
        k = 0
        while True:
            term = Fraction(1, (2 * k + 1) * n ** (2 * k + 1))
            total += term if k % 2 == 0 else -term
            k += 1
            if term < Fraction(1, 1 << GUARD_BITS):
                return total - term, total + term

    low5, high5 = atan_inverse(5)
    low239, high239 = atan_inverse(239)
    return 16 * low5 - 4 * high239, 16 * high5 - 4 * low239


def sqrt_interval(value):
    """Enclosure of sqrt(value) for a positive rational value."""
    scaled = Fraction(value) * (1 << (2 * GUARD_BITS))
    root = math.isqrt(scaled.numerator // scaled.denominator)
    return Fraction(root, 1 << GUARD_BITS), Fraction(root + 1, 1 << GUARD_BITS)


def power_of_two_interval(numerator, denominator):
    """Enclosure of 2^(numerator / denominator), denominator a power of two."""
    target = 1 << (numerator + denominator * GUARD_BITS)
    root = target
    degree = denominator
    while degree > 1:
        root = math.isqrt(root)
        degree //= 2
    return Fraction(root, 1 << GUARD_BITS), Fraction(root + 1, 1 << GUARD_BITS)


# ----------------------------------------------------------------------------
# Rounding
# ----------------------------------------------------------------------------
def round_integer(value):
    """Nearest integer to a nonnegative rational, ties to even."""
    value = Fraction(value)
    quotient, remainder = divmod(value.numerator, value.denominator)
    if 2 * remainder > value.denominator or (2 * remainder == value.denominator and quotient & 1):
        quotient += 1
    return quotient


def round_integer_interval(low, high):
    result = round_integer(low)
    if round_integer(high) != result:
        raise ValueError("interval too wide to round")
    return result


def round_f32(value):
    """Bits of the binary32 nearest to a rational value, ties to even."""
    value = Fraction(value)
    sign = 0
    if value < 0:
        sign = 1
        value = -value
    if value == 0:
        return sign << 31
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    exponent = max(exponent, -126)
    significand = round_integer(value / Fraction(2) ** (exponent - 23))
    if significand >> 24:
        significand >>= 1
        exponent += 1
    if exponent > 127:
        return (sign << 31) | 0x7F800000
    if significand >> 23 == 0:
        return (sign << 31) | significand
    return (sign << 31) | ((exponent + 127) << 23) | (significand & 0x7FFFFF)


def round_f32_interval(low, high):
    result = round_f32(low)
    if round_f32(high) != result:
        raise ValueError("interval too wide to round")
    return result


# ----------------------------------------------------------------------------
# Exponential
# ----------------------------------------------------------------------------
LN2 = ln2_interval()

EXP_INDEX_BITS = 6
EXP_LOG2E_FRAC = 39
EXP_T_FRAC = 32
EXP_U_FRAC = 28
EXP_SQUARE_FRAC = 18
EXP_CUBE_FRAC = 16


def exp_constants():
    return {
        "EXP_LOG2E": round_integer_interval(
            Fraction(1 << EXP_LOG2E_FRAC) / LN2[1], Fraction(1 << EXP_LOG2E_FRAC) / LN2[0]
        ),
        "EXP_SQUARE_COEF": round_integer_interval(
            Fraction(1 << EXP_SQUARE_FRAC) * LN2[0] ** 2 / 2,
            Fraction(1 << EXP_SQUARE_FRAC) * LN2[1] ** 2 / 2,
        ),
        "EXP_CUBE_COEF": round_integer_interval(
            Fraction(1 << EXP_CUBE_FRAC) * LN2[0] ** 3 / 6,
            Fraction(1 << EXP_CUBE_FRAC) * LN2[1] ** 3 / 6,
        ),
    }


def exp_tables():
    size = 1 << EXP_INDEX_BITS
    t_table = []
    u_table = []
    for index in range(size):
        low, high = power_of_two_interval(2 * index + 1, 2 * size)
        t_table.append(round_integer_interval(low * (1 << EXP_T_FRAC), high * (1 << EXP_T_FRAC)))
        u_table.append(
            round_integer_interval(
                low * LN2[0] * (1 << EXP_U_FRAC), high * LN2[1] * (1 << EXP_U_FRAC)
            )
        )
    return t_table, u_table


# ----------------------------------------------------------------------------
# Reciprocal and reciprocal square root seeds
# ----------------------------------------------------------------------------
RECIP_INDEX_BITS = 7
RECIP_A_FRAC = 20
RECIP_B_FRAC = 13
RSQRT_INDEX_BITS = 6
RSQRT_A_FRAC = 19
RSQRT_B_FRAC = 14


def recip_tables():
    size = 1 << RECIP_INDEX_BITS
    a_table = []
    b_table = []
    for index in range(size):
        center = 1 + Fraction(2 * index + 1, 2 * size)
        a_table.append(round_integer(Fraction(1 << RECIP_A_FRAC) / center))
        b_table.append(round_integer(Fraction(1 << RECIP_B_FRAC) / center**2))
    return a_table, b_table


def rsqrt_tables():
    size = 1 << RSQRT_INDEX_BITS
    a_table = []
    b_table = []
    for parity in range(2):
        for index in range(size):
            point = (1 + Fraction(2 * index + 1, 2 * size)) * (1 << parity)
            low, high = sqrt_interval(1 / point)
            a_table.append(
                round_integer_interval(low * (1 << RSQRT_A_FRAC), high * (1 << RSQRT_A_FRAC))
            )
            # Slope against the significand, so the parity scale is applied
            slope = Fraction(1 << parity, 2) / point
            b_table.append(
                round_integer_interval(
                    low * slope * (1 << RSQRT_B_FRAC), high * slope * (1 << RSQRT_B_FRAC)
                )
            )
    return a_table, b_table


RECIP_A_TABLE, RECIP_B_TABLE = recip_tables()


def recip_f32(bits):
    """The reciprocal unit's algorithm, for the lane count table."""
    sign = bits >> 31
    biased = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if biased == 0xFF:
        return 0x7FC00000 if fraction else sign << 31
    if biased == 0 and fraction == 0:
        return (sign << 31) | 0x7F800000
    if biased:
        significand = (1 << 23) | fraction
        exponent = biased - 127
    else:
        length = fraction.bit_length()
        significand = fraction << (24 - length)
        exponent = -126 - (24 - length)
    index = (significand >> 16) & 0x7F
    offset = (significand & 0xFFFF) - (1 << 15)
    seed = RECIP_A_TABLE[index] - ((RECIP_B_TABLE[index] * offset) >> 16)
    error = ((1 << 43) - 1 - significand * seed) >> 11
    result = (seed << 12) + (((seed >> 4) * error) >> 16)
    return round_f32(Fraction(result) / Fraction(2) ** (32 + exponent)) | (sign << 31)


# ----------------------------------------------------------------------------
# FP32 constants and tables of other users
# ----------------------------------------------------------------------------
def e4m3_value(code):
    exponent = (code >> 3) & 0xF
    mantissa = code & 0x7
    if exponent == 0:
        return Fraction(mantissa, 1 << 9)
    return Fraction(8 + mantissa, 8) * Fraction(2) ** (exponent - 7)


def f32_constants():
    pi_low, pi_high = pi_interval()
    gelu_low = sqrt_interval(2 / pi_high)[0]
    gelu_high = sqrt_interval(2 / pi_low)[1]
    return {
        "GELU_A": round_f32(Fraction(44715, 1000000)),
        "GELU_B": round_f32_interval(-2 * gelu_high, -2 * gelu_low),
        "ONE": round_f32(1),
        "QUANT_INV_SIX": round_f32(Fraction(1, 6)),
    }


def f32_tables():
    e4m3 = [0] + [round_f32(1 / e4m3_value(code)) for code in range(1, 0x7F)]
    counts = []
    for count in range(64):
        counts.append(recip_f32(round_f32(count)))
    return {"E4M3_RECIP_TABLE": e4m3, "RECIP_COUNT_TABLE": counts}


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def fixed_tables():
    exp_t, exp_u = exp_tables()
    rsqrt_a, rsqrt_b = rsqrt_tables()
    return {
        "EXP_T_TABLE": exp_t,
        "EXP_U_TABLE": exp_u,
        "RECIP_A_TABLE": RECIP_A_TABLE,
        "RECIP_B_TABLE": RECIP_B_TABLE,
        "RSQRT_A_TABLE": rsqrt_a,
        "RSQRT_B_TABLE": rsqrt_b,
    }


def width(values):
    return max(value.bit_length() for value in values)


def format_package():
    rule = "// " + "=" * 76
    lines = [
        rule,
        f"// {PACKAGE}.sv",
        "// Generated by scn_vec_tables.py, do not edit",
        rule,
        "",
        f"package {PACKAGE};",
        "",
        "  // FP32 constants",
    ]
    for name, bits in f32_constants().items():
        lines.append(f"  localparam logic [31:0] {name} = 32'h{bits:08X};")
    constants = exp_constants()
    lines.append("")
    lines.append("  // Exponential constants")
    for name, value in constants.items():
        bits = value.bit_length()
        lines.append(f"  localparam int unsigned {name}_W = {bits};")
        lines.append(f"  localparam logic [{name}_W-1:0] {name} = {bits}'h{value:X};")
    for name, table in list(fixed_tables().items()) + list(f32_tables().items()):
        bits = 32 if name in ("E4M3_RECIP_TABLE", "RECIP_COUNT_TABLE") else width(table)
        digits = (bits + 3) // 4
        lines.append("")
        lines.append(f"  localparam int unsigned {name}_SIZE = {len(table)};")
        lines.append(f"  localparam int unsigned {name}_W = {bits};")
        lines.append(f"  localparam logic [{name}_W-1:0] {name}[{name}_SIZE] = '{{")
        for index, value in enumerate(table):
            separator = "," if index + 1 < len(table) else ""
            lines.append(f"      {bits}'h{value:0{digits}X}{separator}")
        lines.append("  };")
    lines.append("")
    lines.append(f"endpackage : {PACKAGE}")
    return "\n".join(lines) + "\n"


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", metavar="FILE", help="package file (default: standard output)")
    args = parser.parse_args(argv)
    text = format_package()
    if args.out:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
