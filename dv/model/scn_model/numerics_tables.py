# ============================================================================
# numerics_tables.py
# Constants and lookup tables of the vector unit
# ============================================================================
"""The FP32 constants are the binary32 values nearest (ties to even) to exact
real numbers. The integer constants and tables of the exp, recip and rsqrt
units are the integers nearest to exact real numbers. Both are computed here
with integer and Fraction arithmetic only, irrational values inside intervals
of width 2^-300 or less."""

import argparse
import decimal
import math
import sys
from fractions import Fraction

F32_MANT_BITS = 23
EXTRA_BITS = 96

INTERVAL_BITS = 300

EXP_SEGMENT_BITS = 6
RECIP_SEGMENT_BITS = 7
RSQRT_SEGMENT_BITS = 6


# ----------------------------------------------------------------------------
# Exact rounding of positive reals to binary32
# ----------------------------------------------------------------------------
def _round_scaled_floor(floor_value, scale_exp, exact):
    """Bits of the binary32 nearest to x, given floor(x * 2^scale_exp) and
    whether that floor is exact. x must lie in the normal range."""
    length = floor_value.bit_length()
    shift = length - (F32_MANT_BITS + 1)
    if shift <= 0:
        raise ValueError("not enough precision for rounding")
    quotient = floor_value >> shift
    remainder = floor_value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and not exact):
        quotient += 1
    elif remainder == half and (quotient & 1):
        quotient += 1
    lsb_exp = shift - scale_exp
    if quotient >> (F32_MANT_BITS + 1):
        quotient >>= 1
        lsb_exp += 1
    biased = lsb_exp + F32_MANT_BITS + 127
    if not 1 <= biased <= 254:
        raise ValueError("value outside the binary32 normal range")
    return (biased << F32_MANT_BITS) | (quotient - (1 << F32_MANT_BITS))


def round_fraction(value):
    """Bits of RNE_f32(value) for a nonzero rational value in normal range."""
    value = Fraction(value)
    sign = 0
    if value < 0:
        sign = 1
        value = -value
    scaled = value * (1 << EXTRA_BITS)
    floor_value = scaled.numerator // scaled.denominator
    exact = scaled.numerator % scaled.denominator == 0
    bits = _round_scaled_floor(floor_value, EXTRA_BITS, exact)
    return bits | (sign << 31)


# ----------------------------------------------------------------------------
# Transcendental reference values
# ----------------------------------------------------------------------------
def _decimal_context():
    context = decimal.Context(prec=80)
    return context


def _pi():
    # Machin formula, pi = 16 atan(1/5) - 4 atan(1/239)
    context = _decimal_context()

    def arctan_inverse(n):
        total = decimal.Decimal(0)
        term = context.divide(decimal.Decimal(1), decimal.Decimal(n))
        n_squared = decimal.Decimal(n * n)
        k = 0
        while True:
            contribution = context.divide(term, decimal.Decimal(2 * k + 1))
            if contribution == 0:
                break
            total = context.add(total, contribution if k % 2 == 0 else -contribution)
            term = context.divide(term, n_squared)
            k += 1
        return total

    pi_value = context.subtract(
        context.multiply(decimal.Decimal(16), arctan_inverse(5)),
        context.multiply(decimal.Decimal(4), arctan_inverse(239)),
    )
    return Fraction(pi_value)


def _sqrt_fraction(value):
    scaled = value * (1 << (2 * EXTRA_BITS))
    root = math.isqrt(scaled.numerator // scaled.denominator)
    return Fraction(root, 1 << EXTRA_BITS)


# ----------------------------------------------------------------------------
# FP32 constants
# ----------------------------------------------------------------------------
def build_constants():
    pi_value = _pi()
    constants = {
        "GELU_A": round_fraction(Fraction(44715, 1000000)),
        "GELU_B": round_fraction(-2 * _sqrt_fraction(2 / pi_value)),
        "ONE": round_fraction(1),
        "QUANT_INV_SIX": round_fraction(Fraction(1, 6)),
    }
    return constants


def _bits_to_fraction(bits):
    sign = -1 if bits >> 31 else 1
    biased = (bits >> F32_MANT_BITS) & 0xFF
    mantissa = bits & ((1 << F32_MANT_BITS) - 1)
    if biased == 0:
        return sign * Fraction(mantissa, 1 << 149)
    significand = mantissa | (1 << F32_MANT_BITS)
    exponent = biased - 127 - F32_MANT_BITS
    if exponent >= 0:
        return sign * Fraction(significand << exponent)
    return sign * Fraction(significand, 1 << -exponent)


# ----------------------------------------------------------------------------
# Nearest integers of real values
# ----------------------------------------------------------------------------
def _integer_root(value, degree):
    """floor(value^(1/degree)) for a power-of-two degree."""
    root = value
    while degree > 1:
        root = math.isqrt(root)
        degree //= 2
    return root


def _nearest(low, high):
    """The integer nearest to every real in [low, high], which must not
    straddle a half-integer."""
    first = math.floor(Fraction(low) + Fraction(1, 2))
    second = math.floor(Fraction(high) + Fraction(1, 2))
    if first != second:
        raise ValueError("interval too wide or value at a tie")
    return first


def _nearest_exact(value):
    value = Fraction(value)
    doubled = 2 * value
    if doubled.denominator == 1 and doubled.numerator % 2:
        raise ValueError("value at a tie")
    return math.floor(value + Fraction(1, 2))


def ln2_interval():
    """ln 2 = sum over k >= 1 of 1 / (k 2^k). The tail past term N is below
    2^-N."""
    terms = INTERVAL_BITS + 8
    scale = 1 << (terms + 16)
    total = sum(scale // (k << k) for k in range(1, terms + 1))
    low = Fraction(total - terms, scale)
    high = Fraction(total, scale) + Fraction(1, 1 << terms)
    return low, high


def power_of_two_interval(numerator, denominator):
    """2^(numerator/denominator) for a power-of-two denominator."""
    root = _integer_root(1 << (numerator + denominator * INTERVAL_BITS), denominator)
    return Fraction(root, 1 << INTERVAL_BITS), Fraction(root + 1, 1 << INTERVAL_BITS)


def nearest_inverse_sqrt_power(value, power, scale_exp):
    """RNE(2^scale_exp / value^(power/2)) for a positive rational value and
    power 1 or 3, from floor(2 v) = isqrt(floor(4 v^2))."""
    square = Fraction(1 << (2 * scale_exp + 2)) / Fraction(value) ** power
    floor_square = square.numerator // square.denominator
    doubled = math.isqrt(floor_square)
    if doubled * doubled == square and doubled % 2:
        raise ValueError("value at a tie")
    return (doubled + 1) >> 1


# ----------------------------------------------------------------------------
# Integer constants and tables
# ----------------------------------------------------------------------------
def build_integer_constants():
    low, high = ln2_interval()
    return {
        "EXP_LOG2E": _nearest(Fraction(1 << 39) / high, Fraction(1 << 39) / low),
        "EXP_SQUARE_COEF": _nearest((1 << 18) * low * low / 2, (1 << 18) * high * high / 2),
        "EXP_CUBE_COEF": _nearest((1 << 16) * low ** 3 / 6, (1 << 16) * high ** 3 / 6),
    }


def build_exp_tables():
    ln2_low, ln2_high = ln2_interval()
    size = 1 << EXP_SEGMENT_BITS
    t_table = []
    u_table = []
    for index in range(size):
        low, high = power_of_two_interval(2 * index + 1, 2 * size)
        t_table.append(_nearest((1 << 32) * low, (1 << 32) * high))
        u_table.append(_nearest((1 << 28) * ln2_low * low, (1 << 28) * ln2_high * high))
    return t_table, u_table


def build_recip_tables():
    size = 1 << RECIP_SEGMENT_BITS
    a_table = []
    b_table = []
    for index in range(size):
        centre = 1 + Fraction(2 * index + 1, 2 * size)
        a_table.append(_nearest_exact(Fraction(1 << 20) / centre))
        b_table.append(_nearest_exact(Fraction(1 << 13) / (centre * centre)))
    return a_table, b_table


def build_rsqrt_tables():
    size = 1 << RSQRT_SEGMENT_BITS
    a_table = []
    b_table = []
    for parity in range(2):
        for offset in range(size):
            centre = (1 << parity) * (1 + Fraction(2 * offset + 1, 2 * size))
            a_table.append(nearest_inverse_sqrt_power(centre, 1, 19))
            b_table.append(nearest_inverse_sqrt_power(centre, 3, 13 + parity))
    return a_table, b_table


def e4m3_value(code):
    """Exact value of a positive E4M3 code that is not NaN."""
    exponent = (code >> 3) & 0xF
    mantissa = code & 0x7
    if exponent == 0:
        return Fraction(mantissa, 1 << 9)
    return Fraction(8 + mantissa, 8) * Fraction(2) ** (exponent - 7)


def build_e4m3_recip_table():
    table = [0]
    for code in range(1, 0x7F):
        table.append(round_fraction(1 / e4m3_value(code)))
    return table


CONSTANTS = build_constants()
INTEGER_CONSTANTS = build_integer_constants()
EXP_T_TABLE, EXP_U_TABLE = build_exp_tables()
RECIP_A_TABLE, RECIP_B_TABLE = build_recip_tables()
RSQRT_A_TABLE, RSQRT_B_TABLE = build_rsqrt_tables()
E4M3_RECIP_TABLE = build_e4m3_recip_table()

INTEGER_TABLES = {
    "EXP_T_TABLE": EXP_T_TABLE,
    "EXP_U_TABLE": EXP_U_TABLE,
    "RECIP_A_TABLE": RECIP_A_TABLE,
    "RECIP_B_TABLE": RECIP_B_TABLE,
    "RSQRT_A_TABLE": RSQRT_A_TABLE,
    "RSQRT_B_TABLE": RSQRT_B_TABLE,
}
TABLES = {"E4M3_RECIP_TABLE": E4M3_RECIP_TABLE}


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def format_listing():
    lines = []
    for name, bits in CONSTANTS.items():
        value = float(_bits_to_fraction(bits))
        lines.append(f"{name:<18} 0x{bits:08X}  {value!r}")
    for name, value in INTEGER_CONSTANTS.items():
        lines.append(f"{name:<18} 0x{value:X}")
    for name, table in INTEGER_TABLES.items():
        lines.append("")
        lines.append(name)
        for index, value in enumerate(table):
            lines.append(f"  {index:3d}  0x{value:X}")
    for name, table in TABLES.items():
        lines.append("")
        lines.append(name)
        for index, bits in enumerate(table):
            value = float(_bits_to_fraction(bits))
            lines.append(f"  {index:3d}  0x{bits:08X}  {value!r}")
    return "\n".join(lines) + "\n"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Print the vector unit constants and tables")
    parser.parse_args(argv)
    sys.stdout.write(format_listing())
    return 0


if __name__ == "__main__":
    sys.exit(main())
