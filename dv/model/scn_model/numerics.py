# ============================================================================
# numerics.py
# Bit-exact reference numerics of the NPU datapath
# ============================================================================
"""Exact block sums use Python integers. Vector unit operations use NumPy
float32 arithmetic, which rounds every operation to nearest even and keeps
subnormals. Values cross function boundaries as binary32 bit patterns
(int or uint32 arrays) unless a name says otherwise."""

import numpy as np

from . import numerics_tables as tables

# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------
FMT_INT8 = 0
FMT_E4M3 = 1
FMT_E5M2 = 2
FMT_E2M1 = 3

SCALE_NONE = 0
SCALE_E8M0_32 = 1
SCALE_E4M3_16 = 2

OUT_FP32 = 0
OUT_INT8 = 1
OUT_MXFP8_E4M3 = 2
OUT_MXFP8_E5M2 = 3
OUT_MXFP4 = 4
OUT_E2M1_E4M3 = 5

BLOCK_E8M0 = 32
BLOCK_E4M3 = 16
SPAN = 32
LANES = 32

F32_CANONICAL_NAN = 0x7FC00000
F32_POS_INF = 0x7F800000
F32_NEG_INF = 0xFF800000
F32_ONE = 0x3F800000
F32_MANT_BITS = 23
F32_MIN_LSB_EXP = -149
F32_EMIN = -126

E8M0_NAN = 0xFF
E4M3_NAN = 0x7F

# Element kinds in decoded form
KIND_FINITE = 0
KIND_POS_INF = 1
KIND_NEG_INF = 2
KIND_NAN = 3

# Value of the least significant bit of each element format
ELEMENT_LSB_EXP = {
    FMT_INT8: 0,
    FMT_E4M3: -9,
    FMT_E5M2: -16,
    FMT_E2M1: -1,
}


class MinifloatFormat:
    """Sign, exponent and mantissa layout of a small float format."""

    def __init__(self, exponent_bits, mantissa_bits, bias, max_magnitude_code, emax):
        self.exponent_bits = exponent_bits
        self.mantissa_bits = mantissa_bits
        self.bias = bias
        self.max_magnitude_code = max_magnitude_code
        self.emax = emax
        self.sign_shift = exponent_bits + mantissa_bits


MINIFLOAT = {
    FMT_E4M3: MinifloatFormat(4, 3, 7, 0x7E, 8),
    FMT_E5M2: MinifloatFormat(5, 2, 15, 0x7B, 15),
    FMT_E2M1: MinifloatFormat(2, 1, 1, 0x7, 2),
}

OUT_ELEMENT_FORMAT = {
    OUT_MXFP8_E4M3: FMT_E4M3,
    OUT_MXFP8_E5M2: FMT_E5M2,
    OUT_MXFP4: FMT_E2M1,
    OUT_E2M1_E4M3: FMT_E2M1,
}


def f32_constant(name):
    return np.uint32(tables.CONSTANTS[name]).view(np.float32)


def _table_f32(table):
    return np.array(table, dtype=np.uint32).view(np.float32)


E4M3_RECIP_TABLE_F32 = _table_f32(tables.E4M3_RECIP_TABLE)

EXP_T_TABLE = np.array(tables.EXP_T_TABLE, dtype=np.int64)
EXP_U_TABLE = np.array(tables.EXP_U_TABLE, dtype=np.int64)
RECIP_A_TABLE = np.array(tables.RECIP_A_TABLE, dtype=np.int64)
RECIP_B_TABLE = np.array(tables.RECIP_B_TABLE, dtype=np.int64)
RSQRT_A_TABLE = np.array(tables.RSQRT_A_TABLE, dtype=np.int64)
RSQRT_B_TABLE = np.array(tables.RSQRT_B_TABLE, dtype=np.int64)
EXP_LOG2E = tables.INTEGER_CONSTANTS["EXP_LOG2E"]
EXP_SQUARE_COEF = tables.INTEGER_CONSTANTS["EXP_SQUARE_COEF"]
EXP_CUBE_COEF = tables.INTEGER_CONSTANTS["EXP_CUBE_COEF"]


# ----------------------------------------------------------------------------
# Format pairs
# ----------------------------------------------------------------------------
def is_supported(a_fmt, b_fmt, scale_mode):
    fp8 = (FMT_E4M3, FMT_E5M2)
    if scale_mode == SCALE_NONE:
        return a_fmt == FMT_INT8 and b_fmt == FMT_INT8
    if scale_mode == SCALE_E8M0_32:
        if a_fmt in fp8 and b_fmt in fp8:
            return True
        return a_fmt == FMT_E2M1 and b_fmt == FMT_E2M1
    if scale_mode == SCALE_E4M3_16:
        return a_fmt == FMT_E2M1 and b_fmt == FMT_E2M1
    return False


# ----------------------------------------------------------------------------
# Binary32 bits
# ----------------------------------------------------------------------------
def f32_to_bits(value):
    return int(np.float32(value).view(np.uint32))


def bits_to_f32(bits):
    return np.uint32(bits).view(np.float32)


def decode_f32(bits):
    """(kind, signed integer, exponent) with value = integer * 2^exponent."""
    bits = int(bits) & 0xFFFFFFFF
    sign = bits >> 31
    biased = (bits >> F32_MANT_BITS) & 0xFF
    mantissa = bits & ((1 << F32_MANT_BITS) - 1)
    if biased == 0xFF:
        if mantissa:
            return KIND_NAN, 0, 0
        return (KIND_NEG_INF if sign else KIND_POS_INF), 0, 0
    if biased == 0:
        magnitude = mantissa
        exponent = F32_MIN_LSB_EXP
    else:
        magnitude = mantissa | (1 << F32_MANT_BITS)
        exponent = biased - 127 - F32_MANT_BITS
    return KIND_FINITE, (-magnitude if sign else magnitude), exponent


def round_to_f32(sign, magnitude, exponent):
    """RNE_f32 of (-1)^sign * magnitude * 2^exponent, with subnormals and
    overflow to infinity. A zero magnitude gives the zero of the given sign."""
    sign = int(sign)
    magnitude = int(magnitude)
    exponent = int(exponent)
    if magnitude == 0:
        return sign << 31
    top_exp = magnitude.bit_length() - 1 + exponent
    lsb_exp = max(top_exp, F32_EMIN) - F32_MANT_BITS
    shift = lsb_exp - exponent
    if shift > 0:
        quotient = magnitude >> shift
        remainder = magnitude - (quotient << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and (quotient & 1)):
            quotient += 1
    else:
        quotient = magnitude << -shift
    if quotient >> (F32_MANT_BITS + 1):
        quotient >>= 1
        lsb_exp += 1
    if quotient < (1 << F32_MANT_BITS):
        bits = quotient
    else:
        biased = lsb_exp + F32_MANT_BITS + 127
        if biased >= 0xFF:
            bits = F32_POS_INF
        else:
            bits = (biased << F32_MANT_BITS) | (quotient - (1 << F32_MANT_BITS))
    return bits | (sign << 31)


def round_signed_to_f32(value, exponent):
    """RNE_f32 of value * 2^exponent for a signed integer value (zero is +0)."""
    if value < 0:
        return round_to_f32(1, -value, exponent)
    return round_to_f32(0, value, exponent)


def canonical(bits):
    """Replace any NaN pattern by the canonical NaN."""
    if (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF):
        return F32_CANONICAL_NAN
    return bits


# ----------------------------------------------------------------------------
# Element and scale decode
# ----------------------------------------------------------------------------
def decode_element(code, fmt):
    """(kind, signed integer in units of 2^ELEMENT_LSB_EXP[fmt])."""
    code = int(code)
    if fmt == FMT_INT8:
        code &= 0xFF
        return KIND_FINITE, code - 256 if code & 0x80 else code
    layout = MINIFLOAT[fmt]
    code &= (1 << (layout.sign_shift + 1)) - 1
    sign = code >> layout.sign_shift
    exponent = (code >> layout.mantissa_bits) & ((1 << layout.exponent_bits) - 1)
    mantissa = code & ((1 << layout.mantissa_bits) - 1)
    exponent_all_ones = (1 << layout.exponent_bits) - 1
    if fmt == FMT_E4M3 and exponent == exponent_all_ones and mantissa == 0x7:
        return KIND_NAN, 0
    if fmt == FMT_E5M2 and exponent == exponent_all_ones:
        if mantissa:
            return KIND_NAN, 0
        return (KIND_NEG_INF if sign else KIND_POS_INF), 0
    if exponent == 0:
        magnitude = mantissa
    else:
        magnitude = (mantissa | (1 << layout.mantissa_bits)) << (exponent - 1)
    return KIND_FINITE, -magnitude if sign else magnitude


def decode_element_float(code, fmt):
    """Element value as a Python float (exact)."""
    kind, value = decode_element(code, fmt)
    if kind == KIND_NAN:
        return float("nan")
    if kind == KIND_POS_INF:
        return float("inf")
    if kind == KIND_NEG_INF:
        return float("-inf")
    magnitude = float(abs(value)) * 2.0 ** ELEMENT_LSB_EXP[fmt]
    if fmt != FMT_INT8 and (code >> MINIFLOAT[fmt].sign_shift) & 1:
        return -magnitude
    return magnitude


def decode_e8m0(code):
    """Scale exponent of an E8M0 code, or None for NaN."""
    code = int(code) & 0xFF
    if code == E8M0_NAN:
        return None
    return code - 127


def decode_e8m0_float(code):
    exponent = decode_e8m0(code)
    if exponent is None:
        return float("nan")
    return 2.0**exponent


# ----------------------------------------------------------------------------
# Exact span sums
# ----------------------------------------------------------------------------
class ExactValue:
    """An exact extended real: kind plus signed integer times 2^exponent."""

    __slots__ = ("kind", "value", "exponent")

    def __init__(self, kind, value=0, exponent=0):
        self.kind = kind
        self.value = value
        self.exponent = exponent

    def __repr__(self):
        return f"ExactValue({self.kind}, {self.value}, {self.exponent})"


def _multiply_kinds(kind_a, value_a, kind_b, value_b):
    """Kind of a product when at least one factor is not finite."""
    if KIND_NAN in (kind_a, kind_b):
        return KIND_NAN
    negative = False
    for kind, value in ((kind_a, value_a), (kind_b, value_b)):
        if kind == KIND_FINITE:
            if value == 0:
                return KIND_NAN
            negative ^= value < 0
        else:
            negative ^= kind == KIND_NEG_INF
    return KIND_NEG_INF if negative else KIND_POS_INF


def _combine_kinds(has_nan, has_pos_inf, has_neg_inf):
    if has_nan or (has_pos_inf and has_neg_inf):
        return KIND_NAN
    if has_pos_inf:
        return KIND_POS_INF
    if has_neg_inf:
        return KIND_NEG_INF
    return KIND_FINITE


def span_sum(a_codes, b_codes, a_fmt, b_fmt):
    """Exact sum of the products of one span (or half span)."""
    total = 0
    has_nan = has_pos_inf = has_neg_inf = False
    for a_code, b_code in zip(a_codes, b_codes):
        kind_a, value_a = decode_element(a_code, a_fmt)
        kind_b, value_b = decode_element(b_code, b_fmt)
        if kind_a == KIND_FINITE and kind_b == KIND_FINITE:
            total += value_a * value_b
            continue
        kind = _multiply_kinds(kind_a, value_a, kind_b, value_b)
        has_nan |= kind == KIND_NAN
        has_pos_inf |= kind == KIND_POS_INF
        has_neg_inf |= kind == KIND_NEG_INF
    kind = _combine_kinds(has_nan, has_pos_inf, has_neg_inf)
    exponent = ELEMENT_LSB_EXP[a_fmt] + ELEMENT_LSB_EXP[b_fmt]
    return ExactValue(kind, total if kind == KIND_FINITE else 0, exponent)


def scale_exact(value, factor):
    """Exact product of two ExactValue numbers (IEEE rules for specials)."""
    if value.kind == KIND_FINITE and factor.kind == KIND_FINITE:
        return ExactValue(KIND_FINITE, value.value * factor.value, value.exponent + factor.exponent)
    kind = _multiply_kinds(value.kind, value.value, factor.kind, factor.value)
    return ExactValue(kind)


def add_exact(first, second):
    if first.kind == KIND_FINITE and second.kind == KIND_FINITE:
        exponent = min(first.exponent, second.exponent)
        total = (first.value << (first.exponent - exponent)) + (
            second.value << (second.exponent - exponent)
        )
        return ExactValue(KIND_FINITE, total, exponent)
    kinds = (first.kind, second.kind)
    return ExactValue(
        _combine_kinds(KIND_NAN in kinds, KIND_POS_INF in kinds, KIND_NEG_INF in kinds)
    )


def exact_from_f32(bits):
    kind, value, exponent = decode_f32(bits)
    return ExactValue(kind, value, exponent)


def exact_from_e4m3(code):
    kind, value = decode_element(code, FMT_E4M3)
    return ExactValue(kind, value, ELEMENT_LSB_EXP[FMT_E4M3])


# ----------------------------------------------------------------------------
# One-rounding accumulation
# ----------------------------------------------------------------------------
def accumulate(acc_bits, addend):
    """RNE_f32(acc + addend) with one rounding. An exact zero sum is +0."""
    acc_kind, acc_value, acc_exponent = decode_f32(acc_bits)
    if acc_kind == KIND_NAN or addend.kind == KIND_NAN:
        return F32_CANONICAL_NAN
    if acc_kind != KIND_FINITE or addend.kind != KIND_FINITE:
        kinds = (acc_kind, addend.kind)
        kind = _combine_kinds(False, KIND_POS_INF in kinds, KIND_NEG_INF in kinds)
        return {KIND_NAN: F32_CANONICAL_NAN, KIND_POS_INF: F32_POS_INF, KIND_NEG_INF: F32_NEG_INF}[kind]
    exponent = min(acc_exponent, addend.exponent)
    total = (acc_value << (acc_exponent - exponent)) + (addend.value << (addend.exponent - exponent))
    return round_signed_to_f32(total, exponent)


def _pad(codes, length):
    codes = list(codes)
    return codes + [0] * (length - len(codes))


def _tensor_scale(tensor_scale_a, tensor_scale_b):
    """Exact TA * TB. A NaN or infinite tensor scale makes every span NaN."""
    first = exact_from_f32(tensor_scale_a)
    second = exact_from_f32(tensor_scale_b)
    if first.kind != KIND_FINITE or second.kind != KIND_FINITE:
        return ExactValue(KIND_NAN)
    return scale_exact(first, second)


def span_values(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                tensor_scale_a=F32_ONE, tensor_scale_b=F32_ONE):
    """Exact scaled value of every span, in increasing K order."""
    if not is_supported(a_fmt, b_fmt, scale_mode) or scale_mode == SCALE_NONE:
        raise ValueError("unsupported format pair for a scaled GEMM")
    length = len(a_codes)
    if len(b_codes) != length:
        raise ValueError("operand lengths differ")
    block = BLOCK_E8M0 if scale_mode == SCALE_E8M0_32 else BLOCK_E4M3
    blocks = -(-length // block)
    if len(a_scales) < blocks or len(b_scales) < blocks:
        raise ValueError("too few block scales")
    a_padded = _pad(a_codes, blocks * block)
    b_padded = _pad(b_codes, blocks * block)
    tensor_scale = _tensor_scale(tensor_scale_a, tensor_scale_b)
    spans = []
    for start in range(0, blocks * block, SPAN):
        if scale_mode == SCALE_E8M0_32:
            index = start // BLOCK_E8M0
            total = span_sum(a_padded[start:start + SPAN], b_padded[start:start + SPAN], a_fmt, b_fmt)
            exponent_a = decode_e8m0(a_scales[index])
            exponent_b = decode_e8m0(b_scales[index])
            if exponent_a is None or exponent_b is None:
                spans.append(ExactValue(KIND_NAN))
                continue
            total.exponent += exponent_a + exponent_b
            spans.append(total)
            continue
        total = ExactValue(KIND_FINITE, 0, 0)
        for half_start in range(start, min(start + SPAN, blocks * block), BLOCK_E4M3):
            index = half_start // BLOCK_E4M3
            half = span_sum(
                a_padded[half_start:half_start + BLOCK_E4M3],
                b_padded[half_start:half_start + BLOCK_E4M3],
                a_fmt,
                b_fmt,
            )
            scale = scale_exact(exact_from_e4m3(a_scales[index]), exact_from_e4m3(b_scales[index]))
            total = add_exact(total, scale_exact(half, scale))
        spans.append(scale_exact(total, tensor_scale))
    return spans


def gemm_element(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                 tensor_scale_a=F32_ONE, tensor_scale_b=F32_ONE, acc_bits=0):
    """FP32 bits of one output of a block-scaled GEMM (scale modes 1 and 2)."""
    acc = acc_bits
    for value in span_values(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                             tensor_scale_a, tensor_scale_b):
        acc = accumulate(acc, value)
    return canonical(acc)


# ----------------------------------------------------------------------------
# Matrix form
# ----------------------------------------------------------------------------
def _decode_arrays(codes, fmt):
    """Kind and integer value arrays of an array of element codes."""
    count = 256 if fmt != FMT_E2M1 else 16
    table = [decode_element(code, fmt) for code in range(count)]
    kinds = np.array([kind for kind, _ in table], dtype=np.int8)
    values = np.array([value for _, value in table], dtype=np.int64)
    codes = np.asarray(codes, dtype=np.int64) & (count - 1)
    return kinds[codes], values[codes]


def _group_dot(a_values, b_values, group):
    """Exact integer dot products per group of K, as Python ints [M][N][G]."""
    rows, length = a_values.shape
    columns = b_values.shape[0]
    groups = length // group
    a_grouped = a_values.reshape(rows, groups, group)
    b_grouped = b_values.reshape(columns, groups, group)
    limit = max(int(np.abs(a_values).max(initial=0)), 1) * max(int(np.abs(b_values).max(initial=0)), 1) * group
    if limit < (1 << 62):
        return np.einsum("mgk,ngk->mng", a_grouped, b_grouped).astype(object)

    # Split B so that every partial sum fits in 64 bits
    low = b_grouped & 0xFFFF
    high = b_grouped >> 16
    low_sum = np.einsum("mgk,ngk->mng", a_grouped, low).astype(object)
    high_sum = np.einsum("mgk,ngk->mng", a_grouped, high).astype(object)
    return high_sum * (1 << 16) + low_sum


def _count(a_flags, b_flags, group):
    rows, length = a_flags.shape
    groups = length // group
    a_grouped = a_flags.reshape(rows, groups, group).astype(np.int64)
    b_grouped = b_flags.reshape(b_flags.shape[0], groups, group).astype(np.int64)
    return np.einsum("mgk,ngk->mng", a_grouped, b_grouped)


def _group_kinds(a_kinds, a_values, b_kinds, b_values, group):
    """Kind of the exact sum of every group, [M][N][G]."""
    rows, length = a_kinds.shape
    columns = b_kinds.shape[0]
    groups = length // group
    a_nan = (a_kinds == KIND_NAN).reshape(rows, groups, group).any(axis=2)
    b_nan = (b_kinds == KIND_NAN).reshape(columns, groups, group).any(axis=2)
    nan = a_nan[:, None, :] | b_nan[None, :, :]
    a_inf = (a_kinds == KIND_POS_INF) | (a_kinds == KIND_NEG_INF)
    b_inf = (b_kinds == KIND_POS_INF) | (b_kinds == KIND_NEG_INF)
    if not a_inf.any() and not b_inf.any():
        kinds = np.where(nan, KIND_NAN, KIND_FINITE)
        return kinds.astype(np.int8)

    # Infinite products: Inf * 0 is NaN, otherwise signs multiply
    a_zero = (a_kinds == KIND_FINITE) & (a_values == 0)
    b_zero = (b_kinds == KIND_FINITE) & (b_values == 0)
    nan |= (_count(a_inf, b_zero, group) + _count(a_zero, b_inf, group)) > 0
    a_negative = (a_kinds == KIND_NEG_INF) | ((a_kinds == KIND_FINITE) & (a_values < 0))
    b_negative = (b_kinds == KIND_NEG_INF) | ((b_kinds == KIND_FINITE) & (b_values < 0))
    a_nonzero = (a_kinds != KIND_NAN) & ~a_zero
    b_nonzero = (b_kinds != KIND_NAN) & ~b_zero
    signed = {}
    for a_sign in (False, True):
        for b_sign in (False, True):
            a_mask = a_negative == a_sign
            b_mask = b_negative == b_sign
            signed[a_sign ^ b_sign] = signed.get(a_sign ^ b_sign, 0) + (
                _count(a_inf & a_mask, b_nonzero & b_mask, group)
                + _count(a_nonzero & a_mask, b_inf & b_mask, group)
                - _count(a_inf & a_mask, b_inf & b_mask, group)
            )
    positive = signed[False] > 0
    negative = signed[True] > 0
    kinds = np.full(nan.shape, KIND_FINITE, dtype=np.int8)
    kinds[positive] = KIND_POS_INF
    kinds[negative] = KIND_NEG_INF
    kinds[positive & negative] = KIND_NAN
    kinds[nan] = KIND_NAN
    return kinds


def gemm_matrix(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                tensor_scale_a=F32_ONE, tensor_scale_b=F32_ONE, acc_bits=None):
    """FP32 bits [M][N] of a block-scaled GEMM, C = A * B^T.

    a_codes is M x K, b_codes is N x K, and the scales are M x blocks and
    N x blocks. The results equal gemm_element output by output."""
    if not is_supported(a_fmt, b_fmt, scale_mode) or scale_mode == SCALE_NONE:
        raise ValueError("unsupported format pair for a scaled GEMM")
    a_codes = np.atleast_2d(np.asarray(a_codes, dtype=np.int64))
    b_codes = np.atleast_2d(np.asarray(b_codes, dtype=np.int64))
    rows, length = a_codes.shape
    columns = b_codes.shape[0]
    block = BLOCK_E8M0 if scale_mode == SCALE_E8M0_32 else BLOCK_E4M3
    blocks = -(-length // block)
    padded = blocks * block
    a_codes = np.pad(a_codes, ((0, 0), (0, padded - length)))
    b_codes = np.pad(b_codes, ((0, 0), (0, padded - length)))
    a_scales = np.asarray(a_scales, dtype=np.int64).reshape(rows, -1)[:, :blocks]
    b_scales = np.asarray(b_scales, dtype=np.int64).reshape(columns, -1)[:, :blocks]
    a_kinds, a_values = _decode_arrays(a_codes, a_fmt)
    b_kinds, b_values = _decode_arrays(b_codes, b_fmt)
    a_values = np.where(a_kinds == KIND_FINITE, a_values, 0)
    b_values = np.where(b_kinds == KIND_FINITE, b_values, 0)
    sums = _group_dot(a_values, b_values, block)
    kinds = _group_kinds(a_kinds, a_values, b_kinds, b_values, block)
    lsb = ELEMENT_LSB_EXP[a_fmt] + ELEMENT_LSB_EXP[b_fmt]

    if scale_mode == SCALE_E8M0_32:
        scale_nan = (a_scales == E8M0_NAN)[:, None, :] | (b_scales == E8M0_NAN)[None, :, :]
        exponents = (a_scales[:, None, :] + b_scales[None, :, :] - 254 + lsb).tolist()
        span_kinds = np.where(scale_nan, KIND_NAN, kinds).tolist()
        span_sums = sums.tolist()
        tensor_scale = None
    else:
        a_scale_kinds, a_scale_values = _decode_arrays(a_scales, FMT_E4M3)
        b_scale_kinds, b_scale_values = _decode_arrays(b_scales, FMT_E4M3)
        half_scales = (a_scale_values[:, None, :] * b_scale_values[None, :, :]).astype(object)
        half_values = sums * half_scales
        half_nan = (a_scale_kinds == KIND_NAN)[:, None, :] | (b_scale_kinds == KIND_NAN)[None, :, :]
        half_kinds = np.where(half_nan, KIND_NAN, kinds)
        spans = -(-blocks // 2)
        if blocks % 2:
            empty_values = np.zeros((rows, columns, 1), dtype=object)
            empty_kinds = np.full((rows, columns, 1), KIND_FINITE, dtype=np.int8)
            half_values = np.concatenate([half_values, empty_values], axis=2)
            half_kinds = np.concatenate([half_kinds, empty_kinds], axis=2)
        half_values = half_values.reshape(rows, columns, spans, 2)
        half_kinds = half_kinds.reshape(rows, columns, spans, 2)
        span_sums = (half_values[..., 0] + half_values[..., 1]).tolist()
        low, high = half_kinds[..., 0], half_kinds[..., 1]
        combined = np.where((low == KIND_NAN) | (high == KIND_NAN), KIND_NAN, KIND_FINITE)
        span_kinds = combined.tolist()
        exponents = None
        tensor_scale = _tensor_scale(tensor_scale_a, tensor_scale_b)
        scale_lsb = lsb + 2 * ELEMENT_LSB_EXP[FMT_E4M3]

    result = np.zeros((rows, columns), dtype=np.uint32)
    for row in range(rows):
        for column in range(columns):
            acc = 0 if acc_bits is None else int(np.asarray(acc_bits)[row, column])
            for span, kind in enumerate(span_kinds[row][column]):
                total = span_sums[row][column][span] if kind == KIND_FINITE else 0
                if tensor_scale is None:
                    value = ExactValue(kind, total, exponents[row][column][span])
                else:
                    value = scale_exact(ExactValue(kind, total, scale_lsb), tensor_scale)
                acc = accumulate(acc, value)
            result[row, column] = canonical(acc)
    return result


def int8_gemm(a_codes, b_codes, acc=None):
    """INT32 accumulators [M][N] of an INT8 GEMM, C = A * B^T, wrapping."""
    a_values = np.asarray(a_codes, dtype=np.int64).astype(np.uint8).view(np.int8).astype(np.int64)
    b_values = np.asarray(b_codes, dtype=np.int64).astype(np.uint8).view(np.int8).astype(np.int64)
    total = np.atleast_2d(a_values) @ np.atleast_2d(b_values).T
    if acc is not None:
        total = total + np.asarray(acc, dtype=np.int64)
    return (total & 0xFFFFFFFF).astype(np.uint32).view(np.int32)


# ----------------------------------------------------------------------------
# INT8 path
# ----------------------------------------------------------------------------
def wrap_int32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def int8_dot(a_codes, b_codes, acc=0):
    total = int(acc)
    for a_code, b_code in zip(a_codes, b_codes):
        total = wrap_int32(total + decode_element(a_code, FMT_INT8)[1] * decode_element(b_code, FMT_INT8)[1])
    return total


def int32_to_f32(acc, col_scale_bits=None):
    """Epilogue conversion of an INT32 accumulator with one rounding."""
    acc = int(acc)
    if col_scale_bits is None:
        return round_signed_to_f32(acc, 0)
    col_scale_bits = int(col_scale_bits)
    value = scale_exact(ExactValue(KIND_FINITE, acc, 0), exact_from_f32(col_scale_bits))
    if value.kind == KIND_FINITE:
        if value.value == 0:
            # Exact zero keeps the IEEE product sign
            scale_negative = (col_scale_bits >> 31) & 1
            return (scale_negative ^ (acc < 0)) << 31
        return round_signed_to_f32(value.value, value.exponent)
    return {KIND_NAN: F32_CANONICAL_NAN, KIND_POS_INF: F32_POS_INF, KIND_NEG_INF: F32_NEG_INF}[value.kind]


# ----------------------------------------------------------------------------
# Vector unit primitives
# ----------------------------------------------------------------------------
def as_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def as_bits(values):
    """uint32 bits with every NaN replaced by the canonical NaN."""
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = F32_CANONICAL_NAN
    return bits


def round_integer_f32(magnitude, exponent):
    """Bits of RNE_f32(magnitude * 2^exponent) for positive int64 magnitudes
    below 2^62, with subnormal results and overflow to +Inf."""
    magnitude = np.asarray(magnitude, dtype=np.int64)
    exponent = np.asarray(exponent, dtype=np.int64)
    magnitude, exponent = np.broadcast_arrays(magnitude, exponent)

    # Bit length, corrected where the float64 estimate rounded up
    length = np.frexp(magnitude.astype(np.float64))[1].astype(np.int64)
    length = np.where((magnitude >> np.clip(length - 1, 0, 62)) == 0, length - 1, length)
    top = length - 1 + exponent
    lsb = np.maximum(top, F32_EMIN) - F32_MANT_BITS
    shift = lsb - exponent

    # Round to nearest even at the binary32 least significant bit
    down = np.clip(shift, 0, 63)
    quotient = np.where(down >= 63, 0, magnitude >> np.minimum(down, 62))
    remainder = magnitude - (quotient << np.minimum(down, 62))
    half = np.where(down > 0, np.int64(1) << np.clip(down - 1, 0, 62), 0)
    up = (down > 0) & ((remainder > half) | ((remainder == half) & ((quotient & 1) == 1)))
    up &= down < 63
    quotient = quotient + up
    quotient = np.where(shift < 0, magnitude << np.clip(-shift, 0, 62), quotient)

    # A carry out of the significand moves the exponent
    carry = (quotient >> (F32_MANT_BITS + 1)) != 0
    quotient = np.where(carry, quotient >> 1, quotient)
    lsb = lsb + carry
    biased = lsb + F32_MANT_BITS + 127
    normal = quotient >= (1 << F32_MANT_BITS)
    bits = np.where(normal, (biased << F32_MANT_BITS) | (quotient - (1 << F32_MANT_BITS)), quotient)
    bits = np.where(normal & (biased >= 0xFF), F32_POS_INF, bits)
    return bits.astype(np.uint32)


def f32_fields(x_bits):
    """Sign, biased exponent and fraction fields as int64 arrays."""
    bits = np.asarray(x_bits, dtype=np.uint32).astype(np.int64)
    return bits >> 31, (bits >> F32_MANT_BITS) & 0xFF, bits & ((1 << F32_MANT_BITS) - 1)


def normalize_f32(biased, fraction):
    """M in [2^23, 2^24) and E with |x| = M * 2^(E - 23), subnormals
    normalized (section 7.6.4, step 2). Zero gives M = 0."""
    significant = np.frexp(fraction.astype(np.float64))[1].astype(np.int64)
    subnormal_m = fraction << np.clip(24 - significant, 0, 24)
    subnormal_e = significant - 150
    m = np.where(biased > 0, fraction + (1 << F32_MANT_BITS), subnormal_m)
    e = np.where(biased > 0, biased - 127, subnormal_e)
    return m, e


def exp_core(x_bits):
    """Y and k of steps 2 to 6 of the exponential, for inputs below 128 in
    magnitude."""
    sign, biased, fraction = f32_fields(x_bits)
    m = np.where(biased > 0, fraction + (1 << F32_MANT_BITS), fraction).astype(np.uint64)

    # t = x log2(e) in fixed point with 32 fraction bits, rounded down
    product = m * np.uint64(EXP_LOG2E)
    shift = 157 - np.maximum(biased, 1)
    a = np.where(shift >= 64, np.uint64(0),
                 product >> np.minimum(shift, 63).astype(np.uint64)).astype(np.int64)
    t = np.where(sign == 0, a, -a - 1)
    k = t >> 32
    u = t - (k << 32)
    j = u >> 26
    g = u - (j << 26) - (1 << 25)

    # Table value at the segment centre times a cubic in the offset
    linear = (EXP_U_TABLE[j] * g) >> 28
    h = np.where(g >= 0, g, -g - 1)
    q = ((h >> 9) * (h >> 9)) >> 16
    c = EXP_SQUARE_COEF + ((EXP_CUBE_COEF * (g >> 12)) >> 18)
    w = (q * c) >> 16
    quadratic = ((EXP_T_TABLE[j] >> 17) * w) >> 15
    y = EXP_T_TABLE[j] + linear + quadratic
    return y, k


def exp_f32(x_bits):
    x_bits = np.asarray(x_bits, dtype=np.uint32)
    sign, biased, fraction = f32_fields(x_bits)
    large = biased >= 134
    inputs = np.where(large, np.uint32(0), x_bits)
    y, k = exp_core(inputs)
    result = round_integer_f32(y, k - 32)

    # Special cases
    result = np.where(large & (sign == 0), np.uint32(F32_POS_INF), result)
    result = np.where(large & (sign == 1), np.uint32(0), result)
    result = np.where((biased == 0xFF) & (fraction != 0), np.uint32(F32_CANONICAL_NAN), result)
    return result.astype(np.uint32)


def recip_core(m):
    """Y of steps 3 to 6 of the reciprocal for M in [2^23, 2^24)."""
    i = (m >> 16) - 128
    v = (m & 0xFFFF) - (1 << 15)
    y0 = RECIP_A_TABLE[i] - ((RECIP_B_TABLE[i] * v) >> 16)
    e = ((1 << 43) - 1 - m * y0) >> 11
    return (y0 << 12) + (((y0 >> 4) * e) >> 16), y0, e


def recip_f32(x_bits):
    x_bits = np.asarray(x_bits, dtype=np.uint32)
    sign, biased, fraction = f32_fields(x_bits)
    m, e = normalize_f32(biased, fraction)
    zero = (biased == 0) & (fraction == 0)
    special = zero | (biased == 0xFF)
    m = np.where(special, 1 << F32_MANT_BITS, m)
    y, _, _ = recip_core(m)
    result = round_integer_f32(y, -32 - e).astype(np.int64)

    # Special cases
    result = np.where(zero, F32_POS_INF, result)
    result = np.where(biased == 0xFF, 0, result)
    result = result | (sign << 31)
    result = np.where((biased == 0xFF) & (fraction != 0), F32_CANONICAL_NAN, result)
    return result.astype(np.uint32)


def rsqrt_core(m, e):
    """Y and r of steps 2 to 6 of the reciprocal square root."""
    p = e % 2
    r = (e - p) // 2
    i = 64 * p + (m >> 17) - 64
    v = (m & 0x1FFFF) - (1 << 16)
    y0 = RSQRT_A_TABLE[i] - ((RSQRT_B_TABLE[i] * v) >> 18)
    square = (y0 * y0) >> 6
    z = (m * square) << p
    error = ((1 << 55) - 1 - z) >> 23
    return (y0 << 13) + (((y0 >> 3) * error) >> 17), r, y0, error


def rsqrt_f32(x_bits):
    x_bits = np.asarray(x_bits, dtype=np.uint32)
    sign, biased, fraction = f32_fields(x_bits)
    m, e = normalize_f32(biased, fraction)
    zero = (biased == 0) & (fraction == 0)
    nan = (biased == 0xFF) & (fraction != 0)
    special = zero | (biased == 0xFF) | (sign == 1)
    m = np.where(special, 1 << F32_MANT_BITS, m)
    e = np.where(special, 0, e)
    y, r, _, _ = rsqrt_core(m, e)
    result = round_integer_f32(y, -32 - r).astype(np.int64)

    # Special cases
    result = np.where((sign == 1) & ~zero, F32_CANONICAL_NAN, result)
    result = np.where(zero, F32_POS_INF | (sign << 31), result)
    result = np.where((biased == 0xFF) & (fraction == 0) & (sign == 0), 0, result)
    result = np.where(nan, F32_CANONICAL_NAN, result)
    return result.astype(np.uint32)


def gelu_f32(x_bits):
    x = as_f32(x_bits)
    gelu_a = f32_constant("GELU_A")
    gelu_b = f32_constant("GELU_B")
    one = f32_constant("ONE")
    with np.errstate(all="ignore"):
        x2 = x * x
        x3 = x2 * x
        t = x3 * gelu_a
        u = x + t
        z = u * gelu_b
        e = as_f32(exp_f32(as_bits(z)))
        d = one + e
        r = as_f32(recip_f32(as_bits(d)))
        y = x * r
        y = np.where(np.isneginf(x), np.float32(-0.0), y)
    return as_bits(y)


def relu_f32(x_bits):
    x = as_f32(x_bits)
    y = np.where(x > 0, x, np.float32(0.0))
    y = np.where(np.isnan(x), np.float32(np.nan), y)
    return as_bits(y)


def add_f32(a_bits, b_bits):
    with np.errstate(all="ignore"):
        return as_bits(as_f32(a_bits) + as_f32(b_bits))


def mul_f32(a_bits, b_bits):
    with np.errstate(all="ignore"):
        return as_bits(as_f32(a_bits) * as_f32(b_bits))


ACT_NONE = 0
ACT_RELU = 1
ACT_GELU = 2


def epilogue(acc, int8_path, col_scale_bits=None, bias_bits=None, activation=ACT_NONE):
    """One row of accumulators through the epilogue, FP32 bits out.

    acc holds INT32 values on the INT8 path and FP32 bits otherwise."""
    if int8_path:
        if col_scale_bits is None:
            row = np.array([int32_to_f32(int(value)) for value in acc], dtype=np.uint32)
        else:
            row = np.array(
                [int32_to_f32(int(value), int(scale)) for value, scale in zip(acc, col_scale_bits)],
                dtype=np.uint32,
            )
    else:
        row = as_bits(as_f32(np.asarray(acc, dtype=np.uint32)))
    if bias_bits is not None:
        row = add_f32(row, bias_bits)
    if activation == ACT_RELU:
        row = relu_f32(row)
    elif activation == ACT_GELU:
        row = gelu_f32(row)
    return row


# ----------------------------------------------------------------------------
# Lane reductions
# ----------------------------------------------------------------------------
def _lane_mask(count, shape):
    lanes = np.arange(shape[-1])
    count = np.asarray(count)
    if count.ndim:
        return lanes < count[..., None]
    return lanes < count


def tree_sum(values_bits, count=LANES):
    """Pairwise sum over 32 lanes, (0,1),(2,3),... then pairs of pairs.
    Lanes at or past count enter as +0.0."""
    values = as_f32(values_bits)
    if values.shape[-1] != LANES:
        raise ValueError("tree_sum needs 32 lanes")
    values = np.where(_lane_mask(count, values.shape), values, np.float32(0.0))
    with np.errstate(all="ignore"):
        while values.shape[-1] > 1:
            values = values[..., 0::2] + values[..., 1::2]
    return as_bits(values[..., 0])


def max_f32(first, second):
    """Pair maximum: the second operand wins only when strictly greater."""
    result = np.where(second > first, second, first)
    return np.where(np.isnan(first) | np.isnan(second), np.float32(np.nan), result)


def tree_max(values_bits, count=LANES):
    """Pairwise maximum in the tree order of tree_sum. Lanes at or past count
    enter as -Inf."""
    values = as_f32(values_bits)
    if values.shape[-1] != LANES:
        raise ValueError("tree_max needs 32 lanes")
    values = np.where(_lane_mask(count, values.shape), values, np.float32(-np.inf))
    while values.shape[-1] > 1:
        values = max_f32(values[..., 0::2], values[..., 1::2])
    return as_bits(values[..., 0])


# ----------------------------------------------------------------------------
# Softmax
# ----------------------------------------------------------------------------
def softmax_row(x_bits, length=LANES):
    """Softmax over the first length lanes of a 32-lane row."""
    x = as_f32(x_bits)
    valid = _lane_mask(length, x.shape)
    row_max = as_f32(tree_max(x_bits, length))
    with np.errstate(all="ignore"):
        shifted = x - row_max[..., None]
        e = as_f32(exp_f32(as_bits(shifted)))
        e = np.where(valid, e, np.float32(0.0))
        total = tree_sum(as_bits(e))
        inverse = as_f32(recip_f32(total))
        y = e * inverse[..., None]
        y = np.where(valid, y, np.float32(0.0))
    return as_bits(y)


def softmax_online_step(m_old_bits, s_old_bits, scores_bits, length=LANES, score_scale_bits=F32_ONE):
    """One key tile of the online softmax. Returns m_new, s_new, P and the
    rescale factor c = exp(m_old - m_new)."""
    scores = as_f32(scores_bits)
    m_old = as_f32(m_old_bits)
    s_old = as_f32(s_old_bits)
    valid = _lane_mask(length, scores.shape)
    with np.errstate(all="ignore"):
        x = scores * as_f32(score_scale_bits)
        m_tile = as_f32(tree_max(as_bits(x), length))
        m_new = max_f32(m_old, m_tile)
        e = as_f32(exp_f32(as_bits(x - m_new[..., None])))
        e = np.where(valid, e, np.float32(0.0))
        c = as_f32(exp_f32(as_bits(m_old - m_new)))
        carried = s_old * c
        s_new = carried + as_f32(tree_sum(as_bits(e)))
    return as_bits(m_new), as_bits(s_new), as_bits(e), as_bits(c)


def attention_rescale(o_bits, c_bits, pv_bits):
    """O = O * c + PV, with c broadcast over the row."""
    with np.errstate(all="ignore"):
        o = as_f32(o_bits) * as_f32(c_bits)[..., None]
        return as_bits(o + as_f32(pv_bits))


def attention_finalize(o_bits, s_bits):
    inverse = as_f32(recip_f32(s_bits))
    with np.errstate(all="ignore"):
        return as_bits(as_f32(o_bits) * inverse[..., None])


# ----------------------------------------------------------------------------
# Layer normalization
# ----------------------------------------------------------------------------
def layernorm_row(x_bits, count, gamma_bits, beta_bits, eps_bits):
    x = as_f32(x_bits)
    valid = _lane_mask(count, x.shape)
    count_f32 = np.asarray(count, dtype=np.float32)
    with np.errstate(all="ignore"):
        inverse_count = as_f32(recip_f32(as_bits(count_f32)))
        mean = as_f32(tree_sum(x_bits, count)) * inverse_count
        d = x - mean[..., None]
        d = np.where(valid, d, np.float32(0.0))
        q = d * d
        variance = as_f32(tree_sum(as_bits(q), count)) * inverse_count
        shifted = variance + as_f32(eps_bits)
        inverse_std = as_f32(rsqrt_f32(as_bits(shifted)))
        y = d * inverse_std[..., None]
        y = y * as_f32(gamma_bits)
        y = y + as_f32(beta_bits)
        y = np.where(valid, y, np.float32(0.0))
    return as_bits(y)


# ----------------------------------------------------------------------------
# Quantizer
# ----------------------------------------------------------------------------
def round_to_element(sign, magnitude, exponent, fmt):
    """Element code nearest to (-1)^sign * magnitude * 2^exponent, ties to
    even, saturating to the largest normal."""
    layout = MINIFLOAT[fmt]
    sign_bit = sign << layout.sign_shift
    if magnitude == 0:
        return sign_bit
    emin = 1 - layout.bias
    top_exp = magnitude.bit_length() - 1 + exponent
    lsb_exp = max(top_exp, emin) - layout.mantissa_bits
    shift = lsb_exp - exponent
    if shift > 0:
        quotient = magnitude >> shift
        remainder = magnitude - (quotient << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and (quotient & 1)):
            quotient += 1
    else:
        quotient = magnitude << -shift
    if quotient >> (layout.mantissa_bits + 1):
        quotient >>= 1
        lsb_exp += 1
    if quotient < (1 << layout.mantissa_bits):
        code = quotient
    else:
        biased = lsb_exp + layout.mantissa_bits + layout.bias
        code = (biased << layout.mantissa_bits) | (quotient - (1 << layout.mantissa_bits))
    return sign_bit | min(code, layout.max_magnitude_code)


def f32_to_element(bits, fmt, scale_exponent=0):
    """Code of RNE_sat(x / 2^scale_exponent) for a finite FP32 x."""
    kind, value, exponent = decode_f32(bits)
    if kind != KIND_FINITE:
        raise ValueError("finite input expected")
    sign = (bits >> 31) & 1
    return round_to_element(sign, abs(value), exponent - scale_exponent, fmt)


def _f32_floor_log2(magnitude, exponent):
    return magnitude.bit_length() - 1 + exponent


def mx_quantize_block(values_bits, fmt):
    """E8M0 scale code and element codes of one MX block."""
    decoded = [decode_f32(int(bits)) for bits in values_bits]
    if any(kind != KIND_FINITE for kind, _, _ in decoded):
        return E8M0_NAN, [0] * len(decoded)
    largest = max(decoded, key=lambda item: abs(item[1]) << (item[2] - F32_MIN_LSB_EXP))
    if largest[1] == 0:
        shared = -127
    else:
        shared = _f32_floor_log2(abs(largest[1]), largest[2]) - MINIFLOAT[fmt].emax
        shared = max(-127, min(127, shared))
    codes = [f32_to_element(int(bits), fmt, shared) for bits in values_bits]
    return shared + 127, codes


def nv_quantize_half(values_bits):
    """E4M3 scale code and E2M1 codes of one 16-element half block."""
    decoded = [decode_f32(int(bits)) for bits in values_bits]
    if any(kind != KIND_FINITE for kind, _, _ in decoded):
        return E4M3_NAN, [0] * len(decoded)
    magnitudes = np.abs(as_f32(np.asarray(values_bits, dtype=np.uint32)))
    amax = np.max(magnitudes)
    with np.errstate(all="ignore"):
        scale_f32 = amax * f32_constant("QUANT_INV_SIX")
    scale_code = f32_to_element(f32_to_bits(scale_f32), FMT_E4M3)
    inverse = E4M3_RECIP_TABLE_F32[scale_code]
    codes = []
    for bits in values_bits:
        with np.errstate(all="ignore"):
            scaled = as_f32(np.uint32(bits)) * inverse
        codes.append(f32_to_element(f32_to_bits(scaled), FMT_E2M1))
    return scale_code, codes


def f32_to_int8(bits):
    kind, value, exponent = decode_f32(bits)
    if kind == KIND_NAN:
        return 0
    if kind == KIND_POS_INF:
        return 127
    if kind == KIND_NEG_INF:
        return -127
    if exponent >= 0:
        integer = value << exponent
    else:
        magnitude = abs(value)
        shift = -exponent
        quotient = magnitude >> shift
        remainder = magnitude - (quotient << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and (quotient & 1)):
            quotient += 1
        integer = -quotient if value < 0 else quotient
    return max(-127, min(127, integer))


def quantize_row(values_bits, out_fmt):
    """Element codes and scale codes of one 32-lane row."""
    values_bits = [int(bits) & 0xFFFFFFFF for bits in values_bits]
    if len(values_bits) != LANES:
        raise ValueError("quantize_row needs 32 lanes")
    if out_fmt == OUT_FP32:
        return [canonical(bits) for bits in values_bits], []
    if out_fmt == OUT_INT8:
        return [f32_to_int8(bits) & 0xFF for bits in values_bits], []
    if out_fmt in (OUT_MXFP8_E4M3, OUT_MXFP8_E5M2, OUT_MXFP4):
        scale, codes = mx_quantize_block(values_bits, OUT_ELEMENT_FORMAT[out_fmt])
        return codes, [scale]
    if out_fmt == OUT_E2M1_E4M3:
        scale_low, codes_low = nv_quantize_half(values_bits[:BLOCK_E4M3])
        scale_high, codes_high = nv_quantize_half(values_bits[BLOCK_E4M3:])
        return codes_low + codes_high, [scale_low, scale_high]
    raise ValueError(f"unknown output format {out_fmt}")


def pack_elements(codes, out_fmt):
    """Little-endian byte image of one row of element codes."""
    if out_fmt == OUT_FP32:
        return b"".join(int(bits).to_bytes(4, "little") for bits in codes)
    if out_fmt in (OUT_MXFP4, OUT_E2M1_E4M3):
        packed = bytearray((len(codes) + 1) // 2)
        for index, code in enumerate(codes):
            packed[index // 2] |= (code & 0xF) << (4 * (index & 1))
        return bytes(packed)
    return bytes(code & 0xFF for code in codes)


def unpack_elements(data, out_fmt, count=LANES):
    if out_fmt == OUT_FP32:
        return [int.from_bytes(data[4 * index:4 * index + 4], "little") for index in range(count)]
    if out_fmt in (OUT_MXFP4, OUT_E2M1_E4M3):
        return [(data[index // 2] >> (4 * (index & 1))) & 0xF for index in range(count)]
    return list(data[:count])


def dequantize_row(codes, scales, out_fmt):
    """Float64 values of a quantized row (for checking only)."""
    if out_fmt == OUT_FP32:
        return [float(bits_to_f32(bits)) for bits in codes]
    if out_fmt == OUT_INT8:
        return [float(decode_element(code, FMT_INT8)[1]) for code in codes]
    fmt = OUT_ELEMENT_FORMAT[out_fmt]
    values = []
    for index, code in enumerate(codes):
        if out_fmt == OUT_E2M1_E4M3:
            scale = decode_element_float(scales[index // BLOCK_E4M3], FMT_E4M3)
        else:
            scale = decode_e8m0_float(scales[0])
        values.append(decode_element_float(code, fmt) * scale)
    return values
