# ============================================================================
# numerics_tables.py
# Constants and lookup tables of the vector unit
# ============================================================================
"""Every table entry and constant is the binary32 value nearest (ties to even)
to an exact real number, computed here with integer arithmetic only."""

import argparse
import decimal
import math
import struct
import sys
from fractions import Fraction

F32_MANT_BITS = 23
EXTRA_BITS = 96

EXP_TABLE_BITS = 5
RECIP_TABLE_BITS = 6
RSQRT_TABLE_BITS = 6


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


def _integer_root(value, degree):
    """floor(value^(1/degree)) for a power-of-two degree."""
    root = value
    while degree > 1:
        root = math.isqrt(root)
        degree //= 2
    return root


def round_power_of_two_fraction(numerator, denominator):
    """Bits of RNE_f32(2^(numerator/denominator)), denominator a power of 2."""
    scaled = 1 << (numerator + denominator * EXTRA_BITS)
    root = _integer_root(scaled, denominator)
    exact = root**denominator == scaled
    return _round_scaled_floor(root, EXTRA_BITS, exact)


def round_inverse_sqrt(value):
    """Bits of RNE_f32(1/sqrt(value)) for a positive rational value."""
    value = Fraction(value)
    scaled = Fraction(1 << (2 * EXTRA_BITS)) / value
    floor_scaled = scaled.numerator // scaled.denominator
    root = math.isqrt(floor_scaled)
    exact = scaled.denominator == 1 and root * root == floor_scaled
    return _round_scaled_floor(root, EXTRA_BITS, exact)


def truncate_fraction(value, significant_bits):
    """Bits of value truncated toward zero to the given significant bits."""
    value = Fraction(value)
    scaled = value * (1 << EXTRA_BITS)
    floor_value = scaled.numerator // scaled.denominator
    drop = floor_value.bit_length() - significant_bits
    floor_value = (floor_value >> drop) << drop
    return _round_scaled_floor(floor_value, EXTRA_BITS, True)


# ----------------------------------------------------------------------------
# Transcendental reference values
# ----------------------------------------------------------------------------
def _decimal_context():
    context = decimal.Context(prec=80)
    return context


def _ln2():
    context = _decimal_context()
    return Fraction(context.ln(decimal.Decimal(2)))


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
# Constants
# ----------------------------------------------------------------------------
def build_constants():
    ln2 = _ln2()
    pi_value = _pi()
    exp_step = ln2 / (1 << EXP_TABLE_BITS)
    step_high_bits = truncate_fraction(exp_step, 11)
    step_high = _bits_to_fraction(step_high_bits)
    constants = {
        "EXP_INV_STEP": round_fraction((1 << EXP_TABLE_BITS) / ln2),
        "EXP_STEP_HI": step_high_bits,
        "EXP_STEP_LO": round_fraction(exp_step - step_high),
        "EXP_ROUND_MAGIC": round_fraction(Fraction(3, 2) * (1 << 23)),
        "EXP_C2": round_fraction(Fraction(1, 2)),
        "EXP_C3": round_fraction(Fraction(1, 6)),
        "EXP_X_MAX": round_fraction(89),
        "EXP_X_MIN": round_fraction(-104),
        "GELU_A": round_fraction(Fraction(44715, 1000000)),
        "GELU_B": round_fraction(-2 * _sqrt_fraction(2 / pi_value)),
        "ONE": round_fraction(1),
        "MINUS_ONE": round_fraction(-1),
        "RSQRT_C1": round_fraction(Fraction(-1, 2)),
        "RSQRT_C2": round_fraction(Fraction(3, 8)),
        "RSQRT_C3": round_fraction(Fraction(-5, 16)),
        "RSQRT_C4": round_fraction(Fraction(35, 128)),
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
# Tables
# ----------------------------------------------------------------------------
def build_exp_table():
    size = 1 << EXP_TABLE_BITS
    return [round_power_of_two_fraction(index, size) for index in range(size)]


def build_recip_table():
    size = 1 << RECIP_TABLE_BITS
    return [round_fraction(Fraction(size, size + index)) for index in range(size)]


def build_rsqrt_table():
    size = 1 << RSQRT_TABLE_BITS
    table = []
    for parity in range(2):
        for index in range(size):
            point = Fraction(size + index, size) * (1 << parity)
            table.append(round_inverse_sqrt(point))
    return table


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
EXP_TABLE = build_exp_table()
RECIP_TABLE = build_recip_table()
RSQRT_TABLE = build_rsqrt_table()
E4M3_RECIP_TABLE = build_e4m3_recip_table()

TABLES = {
    "EXP_TABLE": EXP_TABLE,
    "RECIP_TABLE": RECIP_TABLE,
    "RSQRT_TABLE": RSQRT_TABLE,
    "E4M3_RECIP_TABLE": E4M3_RECIP_TABLE,
}


def build_recip_count_table():
    """recip_f32 of every lane count a 6-bit field can hold, as the layer
    normalization takes it. Imported here, because numerics reads this
    module when it loads."""
    from .numerics import recip_f32

    table = []
    for count in range(64):
        bits = struct.unpack("<I", struct.pack("<f", float(count)))[0]
        table.append(int(recip_f32(bits)))
    return table


def output_tables():
    tables = dict(TABLES)
    tables["RECIP_COUNT_TABLE"] = build_recip_count_table()
    return tables


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def format_sv_package(package_name):
    lines = [
        "// " + "=" * 76,
        f"// {package_name}.sv",
        "// Generated vector unit constants and tables",
        "// " + "=" * 76,
        f"package {package_name};",
        "",
    ]
    for name, bits in CONSTANTS.items():
        lines.append(f"  localparam logic [31:0] {name} = 32'h{bits:08X};")
    for name, table in output_tables().items():
        lines.append("")
        lines.append(f"  localparam int unsigned {name}_SIZE = {len(table)};")
        lines.append(f"  localparam logic [31:0] {name}[{name}_SIZE] = '{{")
        for index, bits in enumerate(table):
            separator = "," if index + 1 < len(table) else ""
            lines.append(f"      32'h{bits:08X}{separator}")
        lines.append("  };")
    lines.append("")
    lines.append(f"endpackage : {package_name}")
    return "\n".join(lines) + "\n"


def format_listing():
    lines = []
    for name, bits in CONSTANTS.items():
        value = float(_bits_to_fraction(bits))
        lines.append(f"{name:<18} 0x{bits:08X}  {value!r}")
    for name, table in output_tables().items():
        lines.append("")
        lines.append(name)
        for index, bits in enumerate(table):
            value = float(_bits_to_fraction(bits))
            lines.append(f"  {index:3d}  0x{bits:08X}  {value!r}")
    return "\n".join(lines) + "\n"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Vector unit constant tables")
    parser.add_argument("--sv", metavar="FILE", help="write a SystemVerilog package")
    parser.add_argument("--package", default="scn_vec_table_pkg")
    args = parser.parse_args(argv)
    if args.sv:
        with open(args.sv, "w", encoding="ascii") as handle:
            handle.write(format_sv_package(args.package))
    else:
        sys.stdout.write(format_listing())
    return 0


if __name__ == "__main__":
    sys.exit(main())
