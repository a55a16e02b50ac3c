#!/usr/bin/env python3
# ============================================================================
# test_numerics.py
# Self-checking tests of the reference numerics
# ============================================================================
import math
import os
import random
import sys
import unittest
from fractions import Fraction

FULL_SWEEP = "--full" in sys.argv
if FULL_SWEEP:
    sys.argv.remove("--full")

try:
    import ml_dtypes
    import numpy as np

    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    from scn_model import numerics as nm
    from scn_model import numerics_tables as nt
except ImportError as error:
    print(f"TEST model_numerics FAIL: cannot import ({error})")
    sys.exit(1)

SEED = 20240611

# Bounds in ulp checked by the sweeps (section 7.6.11 of the specification)
EXP_BOUND = 1.05
RECIP_BOUND = 1.05
RSQRT_BOUND = 1.05
GELU_NEAR_BOUND = 3.5
GELU_MID_BOUND = 16.0
GELU_TAIL_ABS_BOUND = 4e-9

ML_TYPE = {
    nm.FMT_E4M3: ml_dtypes.float8_e4m3fn,
    nm.FMT_E5M2: ml_dtypes.float8_e5m2,
    nm.FMT_E2M1: ml_dtypes.float4_e2m1fn,
}
CODE_COUNT = {nm.FMT_E4M3: 256, nm.FMT_E5M2: 256, nm.FMT_E2M1: 16}
MAX_NORMAL = {nm.FMT_E4M3: 448.0, nm.FMT_E5M2: 57344.0, nm.FMT_E2M1: 6.0}

F32_MAX = Fraction((1 << 24) - 1) * Fraction(2) ** 104
F32_OVERFLOW = Fraction(2) ** 128 - Fraction(2) ** 103

MEASURED = {}


# ----------------------------------------------------------------------------
# Independent helpers
# ----------------------------------------------------------------------------
def _ml_decode_table(fmt):
    codes = np.arange(CODE_COUNT[fmt], dtype=np.uint8)
    return [float(value) for value in codes.view(ML_TYPE[fmt]).astype(np.float64)]


ML_DECODE = {fmt: _ml_decode_table(fmt) for fmt in ML_TYPE}


def ml_decode(code, fmt):
    """Element value through ml-dtypes, as a float64."""
    return ML_DECODE[fmt][code]


def ml_encode(value, fmt):
    """Code of RNE_sat(value) through ml-dtypes."""
    clipped = np.clip(np.float32(value), -MAX_NORMAL[fmt], MAX_NORMAL[fmt])
    code = int(np.array([clipped], dtype=np.float32).astype(ML_TYPE[fmt]).view(np.uint8)[0])
    return code & (0xF if fmt == nm.FMT_E2M1 else 0xFF)


def ml_e8m0(code):
    raw = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e8m0fnu)
    return float(raw.astype(np.float64)[0])


def fraction_of_f32(bits):
    value = float(np.uint32(bits).view(np.float32))
    return Fraction(value)


def reference_round(value):
    """Binary32 bits nearest to an exact Fraction, found by comparing the
    neighbours of a float64 estimate (independent of the model)."""
    if value == 0:
        return 0
    if abs(value) >= F32_OVERFLOW:
        return 0xFF800000 if value < 0 else 0x7F800000
    estimate = np.float32(np.clip(float(value), -3.4028234663852886e38, 3.4028234663852886e38))
    candidates = {
        estimate,
        np.nextafter(estimate, np.float32(np.inf)),
        np.nextafter(estimate, np.float32(-np.inf)),
    }
    best = None
    for candidate in candidates:
        if not np.isfinite(candidate):
            continue
        distance = abs(Fraction(float(candidate)) - value)
        bits = int(np.float32(candidate).view(np.uint32))
        key = (distance, bits & 1)
        if best is None or key < best[0]:
            best = (key, bits)
    bits = best[1]
    if (bits & 0x7FFFFFFF) == 0:
        bits = 0x80000000 if value < 0 else 0
    return bits


def ulp_of(reference):
    magnitude = np.abs(reference)
    exponent = np.floor(np.log2(np.where(magnitude > 0, magnitude, 1.0)))
    return np.exp2(np.maximum(exponent, -126) - 23)


def error_ulp(bits, reference):
    value = nm.as_f32(bits).astype(np.float64)
    return np.abs(value - reference) / ulp_of(reference)


def pattern_sweep(low, high, step):
    return np.arange(low, high, step, dtype=np.uint64).astype(np.uint32)


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


def is_nan_bits(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


# ----------------------------------------------------------------------------
# Element and scale formats
# ----------------------------------------------------------------------------
class FormatTest(unittest.TestCase):
    def test_decode_against_ml_dtypes(self):
        for fmt in ML_TYPE:
            for code in range(CODE_COUNT[fmt]):
                expected = ml_decode(code, fmt)
                actual = nm.decode_element_float(code, fmt)
                if math.isnan(expected):
                    self.assertTrue(math.isnan(actual), (fmt, code))
                else:
                    self.assertEqual(actual, expected, (fmt, code))
                    self.assertEqual(math.copysign(1, actual), math.copysign(1, expected))

    def test_decode_int8(self):
        for code in range(256):
            self.assertEqual(nm.decode_element(code, nm.FMT_INT8)[1], int(np.uint8(code).view(np.int8)))

    def test_e8m0_against_ml_dtypes(self):
        for code in range(256):
            expected = ml_e8m0(code)
            actual = nm.decode_e8m0_float(code)
            if math.isnan(expected):
                self.assertTrue(math.isnan(actual))
                self.assertEqual(code, 0xFF)
            else:
                self.assertEqual(actual, expected, code)

    def test_format_limits(self):
        self.assertEqual(nm.decode_element_float(0x7E, nm.FMT_E4M3), 448.0)
        self.assertEqual(nm.decode_element_float(0x7B, nm.FMT_E5M2), 57344.0)
        self.assertEqual(nm.decode_element_float(0x7, nm.FMT_E2M1), 6.0)
        e2m1 = sorted({abs(nm.decode_element_float(code, nm.FMT_E2M1)) for code in range(16)})
        self.assertEqual(e2m1, [0, 0.5, 1, 1.5, 2, 3, 4, 6])
        self.assertEqual(nm.decode_e8m0_float(0), 2.0**-127)

    def test_encode_against_ml_dtypes(self):
        rng = np.random.default_rng(SEED)
        for fmt in ML_TYPE:
            positive = [abs(ml_decode(code, fmt)) for code in range(CODE_COUNT[fmt])]
            grid = sorted({value for value in positive if math.isfinite(value)})
            values = []
            for low, high in zip(grid, grid[1:]):
                middle = np.float32((low + high) / 2)
                values += [low, high, middle]
                values += [np.nextafter(middle, np.float32(np.inf)), np.nextafter(middle, np.float32(-np.inf))]
            top = grid[-1]
            values += [top * 1.03, top * 1.2, top * 4, 3.0e38, grid[1] / 2, grid[1] / 3, 1e-30, 1e-45]
            values += list(rng.uniform(-1, 1, 20000) * top * 1.2)
            values += list(np.exp2(rng.uniform(-24, math.log2(top) + 1, 20000)))
            values = np.array(values, dtype=np.float32)
            values = np.concatenate([values, -values])
            clipped = np.clip(values, -MAX_NORMAL[fmt], MAX_NORMAL[fmt])
            expected = clipped.astype(ML_TYPE[fmt]).view(np.uint8) & (0xF if fmt == nm.FMT_E2M1 else 0xFF)
            actual = [nm.f32_to_element(int(bits), fmt) for bits in values.view(np.uint32)]
            mismatches = [float(v) for v, a, e in zip(values, actual, expected) if a != e]
            self.assertEqual(mismatches, [], fmt)


# ----------------------------------------------------------------------------
# Rounding to binary32
# ----------------------------------------------------------------------------
class RoundingTest(unittest.TestCase):
    def check(self, sign, magnitude, exponent):
        value = Fraction(magnitude) * Fraction(2) ** exponent * (-1 if sign else 1)
        expected = reference_round(value)
        if magnitude == 0:
            expected = sign << 31
        self.assertEqual(nm.round_to_f32(sign, magnitude, exponent), expected, (sign, magnitude, exponent))

    def test_against_numpy_cast(self):
        rng = random.Random(SEED)
        for _ in range(20000):
            magnitude = rng.getrandbits(rng.randint(1, 53))
            exponent = rng.randint(-220, 140)
            sign = rng.randint(0, 1)
            wide = math.ldexp(float(magnitude), exponent) * (-1 if sign else 1)
            with np.errstate(over="ignore", under="ignore"):
                expected = int(np.array([wide]).astype(np.float32).view(np.uint32)[0])
            if magnitude == 0:
                expected = sign << 31
            self.assertEqual(nm.round_to_f32(sign, magnitude, exponent), expected, (sign, magnitude, exponent))

    def test_long_significands(self):
        rng = random.Random(SEED + 1)
        for _ in range(5000):
            self.check(rng.randint(0, 1), rng.getrandbits(rng.randint(54, 140)), rng.randint(-330, 60))

    def test_corner_cases(self):
        # Ties to even in the normal range
        self.check(0, (1 << 24) + 1, 0)
        self.check(0, (1 << 24) + 3, 0)
        self.check(1, (1 << 25) + 2, 0)
        # Subnormal ties and the smallest subnormal
        self.check(0, 1, -150)
        self.check(0, 3, -151)
        self.check(0, 3, -150)
        self.check(0, 1, -149)
        self.check(1, 1, -150)
        self.check(0, (1 << 40) + 1, -190)
        # Round up into the smallest normal
        self.check(0, (1 << 24) - 1, -150)
        # Underflow to zero keeps the sign
        self.assertEqual(nm.round_to_f32(1, 1, -400), 0x80000000)
        self.assertEqual(nm.round_to_f32(0, 1, -151), 0)
        # Overflow threshold
        self.assertEqual(nm.round_to_f32(0, (1 << 25) - 1, 103), 0x7F800000)
        self.assertEqual(nm.round_to_f32(0, (1 << 26) - 3, 102), 0x7F7FFFFF)
        self.assertEqual(nm.round_to_f32(1, 1, 128), 0xFF800000)
        self.assertEqual(nm.round_to_f32(0, (1 << 24) - 1, 104), 0x7F7FFFFF)


# ----------------------------------------------------------------------------
# Accumulation
# ----------------------------------------------------------------------------
def random_codes(rng, fmt, count, specials=False):
    codes = []
    for _ in range(count):
        while True:
            code = rng.randrange(CODE_COUNT[fmt]) if fmt != nm.FMT_INT8 else rng.randrange(256)
            if fmt == nm.FMT_INT8 or specials or math.isfinite(nm.decode_element_float(code, fmt)):
                break
        codes.append(code)
    return codes


def exact_span_references(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales, ta, tb):
    """Exact span values and products from ml-dtypes decodes (finite cases)."""
    block = 32 if scale_mode == nm.SCALE_E8M0_32 else 16
    length = len(a_codes)
    padded = -(-length // block) * block
    products = []
    for k in range(padded):
        if k < length:
            a_value = Fraction(ml_decode(a_codes[k], a_fmt))
            b_value = Fraction(ml_decode(b_codes[k], b_fmt))
        else:
            a_value = b_value = Fraction(0)
        if scale_mode == nm.SCALE_E8M0_32:
            scale = Fraction(ml_e8m0(a_scales[k // 32])) * Fraction(ml_e8m0(b_scales[k // 32]))
        else:
            scale = (
                Fraction(ml_decode(a_scales[k // 16], nm.FMT_E4M3))
                * Fraction(ml_decode(b_scales[k // 16], nm.FMT_E4M3))
                * fraction_of_f32(ta)
                * fraction_of_f32(tb)
            )
        products.append(a_value * b_value * scale)
    spans = [sum(products[start:start + 32], Fraction(0)) for start in range(0, padded, 32)]
    return spans, products


class GemmTest(unittest.TestCase):
    pairs = [
        (nm.FMT_E4M3, nm.FMT_E4M3, nm.SCALE_E8M0_32),
        (nm.FMT_E4M3, nm.FMT_E5M2, nm.SCALE_E8M0_32),
        (nm.FMT_E5M2, nm.FMT_E4M3, nm.SCALE_E8M0_32),
        (nm.FMT_E5M2, nm.FMT_E5M2, nm.SCALE_E8M0_32),
        (nm.FMT_E2M1, nm.FMT_E2M1, nm.SCALE_E8M0_32),
        (nm.FMT_E2M1, nm.FMT_E2M1, nm.SCALE_E4M3_16),
    ]

    def random_case(self, rng, pair, length, scale_range=(110, 144)):
        a_fmt, b_fmt, mode = pair
        a_codes = random_codes(rng, a_fmt, length)
        b_codes = random_codes(rng, b_fmt, length)
        block = 32 if mode == nm.SCALE_E8M0_32 else 16
        blocks = -(-length // block)
        if mode == nm.SCALE_E8M0_32:
            a_scales = [rng.randint(*scale_range) for _ in range(blocks)]
            b_scales = [rng.randint(*scale_range) for _ in range(blocks)]
            ta = tb = nm.F32_ONE
        else:
            a_scales = [rng.choice([c for c in range(256) if (c & 0x7F) != 0x7F]) for _ in range(blocks)]
            b_scales = [rng.choice([c for c in range(256) if (c & 0x7F) != 0x7F]) for _ in range(blocks)]
            ta = f32_bits(np.float32(rng.uniform(-4, 4)) * np.float32(2.0 ** rng.randint(-20, 20)))
            tb = f32_bits(np.float32(rng.uniform(-4, 4)))
        return a_codes, b_codes, a_scales, b_scales, ta, tb

    def test_bit_exact_against_fraction_model(self):
        rng = random.Random(SEED + 2)
        for pair in self.pairs:
            for trial in range(60):
                length = rng.choice([1, 15, 16, 17, 31, 32, 33, 48, 64, 100, 256, 300])
                scale_range = (0, 254) if trial % 3 == 0 else (110, 144)
                case = self.random_case(rng, pair, length, scale_range)
                a_codes, b_codes, a_scales, b_scales, ta, tb = case
                spans, _ = exact_span_references(a_codes, b_codes, *pair, a_scales, b_scales, ta, tb)
                acc = 0
                for span in spans:
                    if math.isinf(float(np.uint32(acc).view(np.float32))):
                        break
                    acc = reference_round(fraction_of_f32(acc) + span)
                actual = nm.gemm_element(a_codes, b_codes, *pair, a_scales, b_scales, ta, tb)
                self.assertEqual(actual, acc, (pair, length, case))

    def test_accuracy_bound(self):
        rng = random.Random(SEED + 3)
        for pair in self.pairs:
            for _ in range(36):
                length = rng.randint(1, 520)
                case = self.random_case(rng, pair, length)
                a_codes, b_codes, a_scales, b_scales, ta, tb = case
                _, products = exact_span_references(a_codes, b_codes, *pair, a_scales, b_scales, ta, tb)
                result = nm.gemm_element(a_codes, b_codes, *pair, a_scales, b_scales, ta, tb)
                exact = sum(products, Fraction(0))
                spans = -(-length // 32)
                bound = spans * Fraction(1, 1 << 24) * sum(abs(p) for p in products) + spans * Fraction(1, 1 << 150)
                error = abs(fraction_of_f32(result) - exact)
                self.assertLessEqual(error, bound, (pair, length))
                # float64 dequantized dot, as the requirement states it
                dot64 = math.fsum(float(p) for p in products)
                self.assertLessEqual(abs(float(fraction_of_f32(result)) - dot64), float(bound) * (1 + 1e-9) + 1e-300)

    def test_dr8_half_blocks(self):
        # Span 0 is 2^24 + 63/64 exactly, span 1 is 2 * 63/64
        four = nm.f32_to_element(f32_bits(4.0), nm.FMT_E2M1)
        a_codes = [four] * 16 + [0] * 16 + [0] * 32
        b_codes = [four] * 16 + [0] * 16 + [0] * 32
        small = [nm.f32_to_element(f32_bits(v), nm.FMT_E2M1) for v in (6.0, 4.0, 1.5)]
        partner = [nm.f32_to_element(f32_bits(v), nm.FMT_E2M1) for v in (6.0, 6.0, 2.0)]
        for block in (1, 2, 3):
            a_codes[16 * block:16 * block + 3] = small
            b_codes[16 * block:16 * block + 3] = partner
        big_scale = nm.f32_to_element(f32_bits(256.0), nm.FMT_E4M3)
        small_scale = nm.f32_to_element(f32_bits(0.125), nm.FMT_E4M3)
        scales = [big_scale, small_scale, small_scale, small_scale]
        result = nm.gemm_element(a_codes, b_codes, nm.FMT_E2M1, nm.FMT_E2M1, nm.SCALE_E4M3_16, scales, scales)
        self.assertEqual(float(nm.bits_to_f32(result)), 2.0**24 + 2)
        exact = 2.0**24 + 3 * 63 / 64
        bound = 2 * 2.0**-24 * exact
        self.assertLessEqual(abs(float(nm.bits_to_f32(result)) - exact), bound)

    def test_large_block_then_sub_ulp_blocks(self):
        # One span of 2^24 followed by fifteen spans of 0.875 each
        one = nm.f32_to_element(f32_bits(1.0), nm.FMT_E4M3)
        seven_eighths = nm.f32_to_element(f32_bits(0.875), nm.FMT_E4M3)
        a_codes = [one] * 32 + ([seven_eighths] + [0] * 31) * 15
        b_codes = [one] * 32 + ([one] + [0] * 31) * 15
        a_scales = [127 + 19] + [127] * 15
        b_scales = [127] * 16
        result = nm.gemm_element(a_codes, b_codes, nm.FMT_E4M3, nm.FMT_E4M3, nm.SCALE_E8M0_32, a_scales, b_scales)
        self.assertEqual(float(nm.bits_to_f32(result)), 2.0**24)
        exact = 2.0**24 + 15 * 0.875
        self.assertLessEqual(abs(2.0**24 - exact), 16 * 2.0**-24 * exact)

    def test_special_values(self):
        e5 = nm.FMT_E5M2
        e4 = nm.FMT_E4M3
        mode = nm.SCALE_E8M0_32
        one5 = nm.f32_to_element(f32_bits(1.0), e5)
        one4 = nm.f32_to_element(f32_bits(1.0), e4)
        pos_inf, neg_inf, nan5 = 0x7C, 0xFC, 0x7D
        scales = [127, 127]
        nan = nm.F32_CANONICAL_NAN

        def run(a_codes, b_codes, a_fmt=e5, b_fmt=e5, a_scales=scales, b_scales=scales):
            return nm.gemm_element(a_codes, b_codes, a_fmt, b_fmt, mode, a_scales, b_scales)

        self.assertEqual(run([pos_inf, one5], [one5, one5]), nm.F32_POS_INF)
        self.assertEqual(run([pos_inf, one5], [0x80 | one5, one5]), nm.F32_NEG_INF)
        self.assertEqual(run([pos_inf], [0]), nan)
        self.assertEqual(run([pos_inf, neg_inf], [one5, one5]), nan)
        self.assertEqual(run([pos_inf] + [0] * 31 + [neg_inf], [one5] * 33), nan)
        self.assertEqual(run([pos_inf] + [0] * 31 + [one5], [one5] * 33), nm.F32_POS_INF)
        self.assertEqual(run([nan5], [one5]), nan)
        self.assertEqual(run([0x7F], [one4], e4, e4), nan)
        self.assertEqual(run([0xFF], [one4], e4, e4), nan)
        self.assertEqual(run([0], [0], e4, e4, [0xFF], [127]), nan)
        self.assertEqual(run([one4] * 40, [one4] * 40, e4, e4, [127, 0xFF], [127, 127]), nan)

        # Overflow, underflow and the sign of zero
        big = nm.f32_to_element(f32_bits(448.0), e4)
        self.assertEqual(run([big] * 32, [big] * 32, e4, e4, [254], [254]), nm.F32_POS_INF)
        self.assertEqual(run([big], [0x80 | big], e4, e4, [254], [254]), nm.F32_NEG_INF)
        tiny = run([one4], [0x80 | one4], e4, e4, [0], [0])
        self.assertEqual(tiny, 0x80000000)
        zero_after_negative = run([one4] + [0] * 32, [0x80 | one4] + [0] * 32, e4, e4, [0, 127], [0, 127])
        self.assertEqual(zero_after_negative, 0)
        subnormal = run([one4], [one4], e4, e4, [127 - 70], [127 - 70])
        self.assertEqual(subnormal, reference_round(Fraction(2) ** -140))

    def test_special_values_e4m3_scales(self):
        e2 = nm.FMT_E2M1
        mode = nm.SCALE_E4M3_16
        one2 = nm.f32_to_element(f32_bits(1.0), e2)
        one_scale = nm.f32_to_element(f32_bits(1.0), nm.FMT_E4M3)
        nan = nm.F32_CANONICAL_NAN
        codes = [one2] * 32

        def run(a_scales, b_scales, ta=nm.F32_ONE, tb=nm.F32_ONE, a_codes=codes):
            return nm.gemm_element(a_codes, codes[:len(a_codes)], e2, e2, mode, a_scales, b_scales, ta, tb)

        self.assertEqual(nm.bits_to_f32(run([one_scale] * 2, [one_scale] * 2)), 32.0)
        self.assertEqual(nm.bits_to_f32(run([one_scale, 0x80 | one_scale], [one_scale] * 2)), 0.0)
        self.assertEqual(nm.bits_to_f32(run([0x80 | one_scale] * 2, [one_scale] * 2)), -32.0)
        self.assertEqual(nm.bits_to_f32(run([0, one_scale], [one_scale] * 2)), 16.0)
        self.assertEqual(run([0x7F, one_scale], [one_scale] * 2), nan)
        self.assertEqual(run([one_scale] * 2, [one_scale, 0xFF]), nan)
        self.assertEqual(run([one_scale] * 2, [one_scale] * 2, ta=0x7FC00001), nan)
        self.assertEqual(run([one_scale] * 2, [one_scale] * 2, ta=nm.F32_POS_INF, tb=0), nan)
        self.assertEqual(run([one_scale] * 2, [one_scale] * 2, ta=nm.F32_POS_INF), nan)
        self.assertEqual(run([one_scale] * 2, [one_scale] * 2, tb=nm.F32_NEG_INF), nan)
        self.assertEqual(run([0] * 2, [one_scale] * 2, ta=nm.F32_POS_INF), nan)
        self.assertEqual(run([0] * 2, [one_scale] * 2, ta=0), 0)
        self.assertEqual(nm.bits_to_f32(run([one_scale], [one_scale], a_codes=[one2] * 16)), 16.0)
        # Tensor scales whose FP32 product would round are applied exactly
        ta = f32_bits(np.float32(1 + 2**-23))
        result = run([one_scale] * 2, [one_scale] * 2, ta=ta, tb=ta)
        self.assertEqual(result, reference_round(32 * fraction_of_f32(ta) ** 2))

    def test_supported_pairs(self):
        supported = set()
        for a_fmt in range(4):
            for b_fmt in range(4):
                for mode in range(3):
                    if nm.is_supported(a_fmt, b_fmt, mode):
                        supported.add((a_fmt, b_fmt, mode))
        expected = {(0, 0, 0), (3, 3, 1), (3, 3, 2)}
        expected |= {(a, b, 1) for a in (1, 2) for b in (1, 2)}
        self.assertEqual(supported, expected)
        with self.assertRaises(ValueError):
            nm.gemm_element([0], [0], nm.FMT_E4M3, nm.FMT_E2M1, nm.SCALE_E8M0_32, [127], [127])


class MatrixTest(unittest.TestCase):
    def test_matrix_equals_elements(self):
        rng = random.Random(SEED + 5)
        for pair in GemmTest.pairs:
            a_fmt, b_fmt, mode = pair
            for trial in range(4):
                rows, columns = rng.randint(1, 5), rng.randint(1, 5)
                length = rng.choice([1, 16, 33, 48, 95, 130])
                specials = trial >= 2
                a = [random_codes(rng, a_fmt, length, specials) for _ in range(rows)]
                b = [random_codes(rng, b_fmt, length, specials) for _ in range(columns)]
                block = 32 if mode == nm.SCALE_E8M0_32 else 16
                blocks = -(-length // block)
                if mode == nm.SCALE_E8M0_32:
                    choices = list(range(0, 256)) if specials else list(range(100, 150))
                else:
                    choices = list(range(256)) if specials else [c for c in range(256) if (c & 0x7F) != 0x7F]
                a_scales = [[rng.choice(choices) for _ in range(blocks)] for _ in range(rows)]
                b_scales = [[rng.choice(choices) for _ in range(blocks)] for _ in range(columns)]
                ta = f32_bits(rng.uniform(-3, 3))
                tb = rng.choice([f32_bits(rng.uniform(-3, 3)), nm.F32_POS_INF, 0]) if specials else nm.F32_ONE
                matrix = nm.gemm_matrix(a, b, *pair, a_scales, b_scales, ta, tb)
                for row in range(rows):
                    for column in range(columns):
                        expected = nm.gemm_element(a[row], b[column], *pair, a_scales[row], b_scales[column], ta, tb)
                        self.assertEqual(int(matrix[row, column]), expected, (pair, row, column))
                        as_arrays = nm.gemm_element(
                            np.array(a[row]), np.array(b[column]), *pair,
                            np.array(a_scales[row]), np.array(b_scales[column]), np.uint32(ta), np.uint32(tb),
                        )
                        self.assertEqual(as_arrays, expected)

    def test_matrix_infinities(self):
        # Every pairing of special E5M2 codes against every code
        codes = list(range(256))
        a = [[code] for code in codes]
        b = [[code] for code in (0x7C, 0xFC, 0x7D, 0x00, 0x80, 0x3C, 0xBC)]
        matrix = nm.gemm_matrix(a, b, nm.FMT_E5M2, nm.FMT_E5M2, nm.SCALE_E8M0_32, [[127]] * 256, [[127]] * 7)
        for row in range(256):
            for column in range(7):
                expected = nm.gemm_element(a[row], b[column], nm.FMT_E5M2, nm.FMT_E5M2, nm.SCALE_E8M0_32, [127], [127])
                self.assertEqual(int(matrix[row, column]), expected)

    def test_int8_matrix(self):
        rng = np.random.default_rng(SEED + 6)
        a = rng.integers(0, 256, (5, 300))
        b = rng.integers(0, 256, (4, 300))
        matrix = nm.int8_gemm(a, b)
        for row in range(5):
            for column in range(4):
                self.assertEqual(int(matrix[row, column]), nm.int8_dot(list(a[row]), list(b[column])))


class Int8Test(unittest.TestCase):
    def test_dot_wraps(self):
        rng = np.random.default_rng(SEED)
        for length in (1, 7, 32, 511, 4096):
            a = rng.integers(-128, 128, length)
            b = rng.integers(-128, 128, length)
            expected = int(np.sum(a.astype(np.int64) * b)) & 0xFFFFFFFF
            expected = expected - (1 << 32) if expected >> 31 else expected
            actual = nm.int8_dot([int(x) & 0xFF for x in a], [int(x) & 0xFF for x in b])
            self.assertEqual(actual, expected)
        length = 1 << 17
        self.assertEqual(nm.int8_dot([0x80] * length, [0x80] * length), -(1 << 31))
        self.assertEqual(nm.int8_dot([0x80] * (length + 1), [0x80] * (length + 1)), -(1 << 31) + 16384)

    def test_conversion(self):
        rng = random.Random(SEED + 4)
        for _ in range(5000):
            acc = rng.randint(-(1 << 31), (1 << 31) - 1)
            self.assertEqual(nm.int32_to_f32(acc), reference_round(Fraction(acc)) if acc else 0)
            scale = f32_bits(np.float32(rng.uniform(-2, 2)) * np.float32(2.0 ** rng.randint(-140, 100)))
            expected = reference_round(Fraction(acc) * fraction_of_f32(scale))
            if acc == 0 or (scale & 0x7FFFFFFF) == 0:
                expected = ((scale >> 31) ^ (acc < 0)) << 31
            self.assertEqual(nm.int32_to_f32(acc, scale), expected, (acc, hex(scale)))
        self.assertEqual(nm.int32_to_f32(5, 0x7FC12345), nm.F32_CANONICAL_NAN)
        self.assertEqual(nm.int32_to_f32(0, nm.F32_POS_INF), nm.F32_CANONICAL_NAN)
        self.assertEqual(nm.int32_to_f32(-3, nm.F32_POS_INF), nm.F32_NEG_INF)
        self.assertEqual(nm.int32_to_f32((1 << 24) + 1), 0x4B800000)

    def test_epilogue_chain(self):
        acc = [100, -100, 0, 7] + [1] * 28
        scale = [f32_bits(0.5)] * 32
        bias = [f32_bits(-60.0)] * 32
        row = nm.epilogue(acc, True, scale, bias, nm.ACT_RELU)
        self.assertEqual([float(v) for v in nm.as_f32(row[:4])], [0.0, 0.0, 0.0, 0.0])
        row = nm.epilogue(acc, True, scale, None, nm.ACT_NONE)
        self.assertEqual([float(v) for v in nm.as_f32(row[:4])], [50.0, -50.0, 0.0, 3.5])
        floats = [f32_bits(v) for v in (1.5, -2.0, float("nan"), -0.0)] + [0] * 28
        row = nm.epilogue(floats, False, None, [f32_bits(1.0)] * 32, nm.ACT_RELU)
        self.assertEqual([int(v) for v in row[:4]], [f32_bits(2.5), 0, nm.F32_CANONICAL_NAN, f32_bits(1.0)])


# ----------------------------------------------------------------------------
# Vector unit functions
# ----------------------------------------------------------------------------
class TableTest(unittest.TestCase):
    def check_table(self, table, exact_values):
        values = nm.as_f32(np.array(table, dtype=np.uint32)).astype(np.float64)
        reference = np.array(exact_values, dtype=np.float64)
        self.assertTrue(np.all(np.abs(values - reference) <= 0.5 * ulp_of(reference) * (1 + 1e-6)))

    def check_integers(self, name, table, exact_values, width):
        """Each entry within half a unit of a float64 evaluation, and the
        width that of the largest entry."""
        table = [int(value) for value in table]
        reference = np.array(exact_values, dtype=np.float64)
        distance = np.abs(np.array(table, dtype=np.float64) - reference)
        self.assertTrue(np.all(distance <= 0.5 + 1e-6 * np.maximum(reference, 1) * 2.0**-30), name)
        self.assertEqual(max(value.bit_length() for value in table), width, name)

    def test_integer_tables(self):
        ln2 = math.log(2)
        exp_centres = [2 ** ((2 * i + 1) / 128) for i in range(64)]
        self.check_integers("EXP_T_TABLE", nt.EXP_T_TABLE, [2.0**32 * c for c in exp_centres], 33)
        self.check_integers("EXP_U_TABLE", nt.EXP_U_TABLE, [2.0**28 * ln2 * c for c in exp_centres], 29)
        recip_centres = [1 + (2 * i + 1) / 256 for i in range(128)]
        self.check_integers("RECIP_A_TABLE", nt.RECIP_A_TABLE, [2.0**20 / c for c in recip_centres], 20)
        self.check_integers("RECIP_B_TABLE", nt.RECIP_B_TABLE, [2.0**13 / c**2 for c in recip_centres], 13)
        rsqrt_centres = [2 ** (i // 64) * (1 + (2 * (i % 64) + 1) / 128) for i in range(128)]
        self.check_integers("RSQRT_A_TABLE", nt.RSQRT_A_TABLE, [2.0**19 / math.sqrt(c) for c in rsqrt_centres], 19)
        self.check_integers("RSQRT_B_TABLE", nt.RSQRT_B_TABLE,
                            [2.0**14 * 2.0 ** (i // 64 - 1) / c**1.5 for i, c in enumerate(rsqrt_centres)], 13)

    def test_integer_constants(self):
        ln2 = math.log(2)
        constants = nt.INTEGER_CONSTANTS
        self.assertEqual(constants["EXP_LOG2E"], 0xB8AA3B295C)
        self.assertEqual(constants["EXP_SQUARE_COEF"], 0xF5FE)
        self.assertEqual(constants["EXP_CUBE_COEF"], 0xE36)
        self.assertLessEqual(abs(constants["EXP_LOG2E"] - 2.0**39 / ln2), 0.5)
        self.assertLessEqual(abs(constants["EXP_SQUARE_COEF"] - 2.0**18 * ln2**2 / 2), 0.5)
        self.assertLessEqual(abs(constants["EXP_CUBE_COEF"] - 2.0**16 * ln2**3 / 6), 0.5)

    def test_e4m3_recip_table(self):
        e4m3 = [1 / nm.decode_element_float(code, nm.FMT_E4M3) for code in range(1, 127)]
        self.check_table(nt.E4M3_RECIP_TABLE[1:], e4m3)
        self.assertEqual(nt.E4M3_RECIP_TABLE[0], 0)
        self.assertEqual(len(nt.E4M3_RECIP_TABLE), 127)

    def test_constants(self):
        constants = {name: float(nm.f32_constant(name)) for name in nt.CONSTANTS}
        self.assertEqual(constants["GELU_B"], float(np.float32(-2 * math.sqrt(2 / math.pi))))
        self.assertEqual(constants["GELU_A"], float(np.float32(0.044715)))
        self.assertEqual(constants["ONE"], 1.0)
        self.assertEqual(constants["QUANT_INV_SIX"], float(np.float32(1 / 6)))
        self.assertEqual(nt.CONSTANTS["GELU_A"], 0x3D372713)
        self.assertEqual(nt.CONSTANTS["GELU_B"], 0xBFCC422A)

    def test_rounding_of_integers(self):
        rng = random.Random(SEED + 7)
        magnitudes = [rng.getrandbits(rng.randint(1, 61)) | 1 for _ in range(4000)]
        exponents = [rng.randint(-220, 120) for _ in magnitudes]
        results = nm.round_integer_f32(np.array(magnitudes, dtype=np.int64), np.array(exponents))
        for magnitude, exponent, bits in zip(magnitudes, exponents, results):
            self.assertEqual(int(bits), reference_round(Fraction(magnitude) * Fraction(2) ** exponent),
                             (magnitude, exponent))


# ----------------------------------------------------------------------------
# Fixed-point units, step by step on Python integers
# ----------------------------------------------------------------------------
def scalar_normalize(biased, fraction):
    if biased > 0:
        return fraction + (1 << 23), biased - 127
    length = fraction.bit_length()
    return fraction << (24 - length), length - 150


def scalar_exp(x):
    sign, biased, fraction = x >> 31, (x >> 23) & 0xFF, x & 0x7FFFFF
    if biased == 0xFF and fraction:
        return nm.F32_CANONICAL_NAN
    if biased >= 134:
        return 0 if sign else nm.F32_POS_INF
    m = fraction + (1 << 23) if biased else fraction
    a = (m * nt.INTEGER_CONSTANTS["EXP_LOG2E"]) >> (157 - max(biased, 1))
    t = -a - 1 if sign else a
    k = t >> 32
    u = t - k * 2**32
    j = u >> 26
    g = u - j * 2**26 - 2**25
    linear = (nt.EXP_U_TABLE[j] * g) >> 28
    h = g if g >= 0 else -g - 1
    q = ((h >> 9) * (h >> 9)) >> 16
    c = nt.INTEGER_CONSTANTS["EXP_SQUARE_COEF"] + ((nt.INTEGER_CONSTANTS["EXP_CUBE_COEF"] * (g >> 12)) >> 18)
    w = (q * c) >> 16
    y = nt.EXP_T_TABLE[j] + linear + (((nt.EXP_T_TABLE[j] >> 17) * w) >> 15)
    return reference_round(Fraction(y) * Fraction(2) ** (k - 32))


def scalar_recip(x):
    sign, biased, fraction = x >> 31, (x >> 23) & 0xFF, x & 0x7FFFFF
    if biased == 0xFF:
        return nm.F32_CANONICAL_NAN if fraction else sign << 31
    if biased == 0 and fraction == 0:
        return nm.F32_POS_INF | sign << 31
    m, e = scalar_normalize(biased, fraction)
    index = (m >> 16) - 128
    offset = m % 2**16 - 2**15
    y0 = nt.RECIP_A_TABLE[index] - ((nt.RECIP_B_TABLE[index] * offset) >> 16)
    error = (2**43 - 1 - m * y0) >> 11
    y = y0 * 2**12 + (((y0 >> 4) * error) >> 16)
    return reference_round(Fraction(y) * Fraction(2) ** (-32 - e)) | sign << 31


def scalar_rsqrt(x):
    sign, biased, fraction = x >> 31, (x >> 23) & 0xFF, x & 0x7FFFFF
    if biased == 0xFF and fraction:
        return nm.F32_CANONICAL_NAN
    if biased == 0 and fraction == 0:
        return nm.F32_POS_INF | sign << 31
    if sign:
        return nm.F32_CANONICAL_NAN
    if biased == 0xFF:
        return 0
    m, e = scalar_normalize(biased, fraction)
    parity = e % 2
    index = 64 * parity + (m >> 17) - 64
    offset = m % 2**17 - 2**16
    y0 = nt.RSQRT_A_TABLE[index] - ((nt.RSQRT_B_TABLE[index] * offset) >> 18)
    error = (2**55 - 1 - m * ((y0 * y0) >> 6) * 2**parity) >> 23
    y = y0 * 2**13 + (((y0 >> 3) * error) >> 17)
    return reference_round(Fraction(y) * Fraction(2) ** (-32 - (e - parity) // 2))


class FixedPointTest(unittest.TestCase):
    """The array code of the model against a step-by-step transcription of
    the integer algorithms, rounded by the independent reference_round."""

    def inputs(self):
        rng = random.Random(SEED + 8)
        count = 20000 if FULL_SWEEP else 3000
        values = [rng.getrandbits(32) for _ in range(count)]
        values += [rng.randint(0, 1) << 31 | rng.randint(88, 140) << 23 | rng.getrandbits(23) for _ in range(count)]
        values += [rng.randint(0, 1) << 31 | rng.getrandbits(rng.randint(1, 23)) for _ in range(count // 4)]
        values += [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00800000, 0x7F7FFFFF, 0x42B17217,
                   0x42B17218, 0xC2CFF1B4, 0xC2CFF1B5, 0x3F800000, 0x3FFFFFFF, 0x407FFFFF, 0x00000001]
        return values

    def check(self, model, transcription):
        values = self.inputs()
        results = model(np.array(values, dtype=np.uint32))
        mismatches = [(hex(x), hex(int(y))) for x, y in zip(values, results) if int(y) != transcription(x)]
        self.assertEqual(mismatches[:5], [])

    def test_exp(self):
        self.check(nm.exp_f32, scalar_exp)

    def test_recip(self):
        self.check(nm.recip_f32, scalar_recip)

    def test_rsqrt(self):
        self.check(nm.rsqrt_f32, scalar_rsqrt)


def sweep_step(coarse, fine):
    return fine if FULL_SWEEP else coarse


class FunctionTest(unittest.TestCase):
    def test_exp_sweep(self):
        step = sweep_step(9973, 97)
        bits = np.concatenate([pattern_sweep(0, 0x42B20001, step), pattern_sweep(0x80000000, 0xC2D00001, step)])
        rng = np.random.default_rng(SEED)
        bits = np.concatenate([bits, nm.as_bits(rng.uniform(-104, 89, 200000).astype(np.float32))])
        x = nm.as_f32(bits).astype(np.float64)
        reference = np.exp(x)
        finite = reference < 3.4028234663852886e38
        errors = error_ulp(nm.exp_f32(bits), reference)[finite]
        MEASURED["exp"] = (len(bits), float(errors.max()))
        self.assertLessEqual(errors.max(), EXP_BOUND)
        overflow = nm.as_f32(nm.exp_f32(bits[~finite]))
        self.assertTrue(np.all(np.isposinf(overflow)))

    def test_exp_ranges(self):
        # Every table index and every offset within a segment at both ends,
        # and the swept inputs, keep Y in [2^32 - 5, 2^33)
        step = sweep_step(9973, 97)
        bits = np.concatenate([pattern_sweep(0, 0x43000000, step), pattern_sweep(0x80000000, 0xC3000000, step)])
        y, k = nm.exp_core(bits)
        self.assertGreaterEqual(int(y.min()), 2**32 - 5)
        self.assertLess(int(y.max()), 2**33)
        self.assertGreaterEqual(int(k.min()), -185)
        self.assertLessEqual(int(k.max()), 184)

    def test_exp_thresholds(self):
        # Overflow and underflow thresholds of the exactly rounded exponential
        cases = {0x42B17217: 0x7F7FFF84, 0x42B17218: nm.F32_POS_INF, 0xC2CFF1B4: 0x00000001,
                 0xC2CFF1B5: 0x00000000, 0x42FFFFFF: nm.F32_POS_INF, 0x43000000: nm.F32_POS_INF,
                 0xC2FFFFFF: 0, 0xC3000000: 0}
        for x, expected in cases.items():
            self.assertEqual(int(nm.exp_f32(np.array([x], dtype=np.uint32))[0]), expected, hex(x))

    def test_exp_specials(self):
        cases = [
            (0.0, 1.0), (-0.0, 1.0), (1e-45, 1.0), (-1e-45, 1.0), (float("inf"), float("inf")),
            (float("-inf"), 0.0), (89.5, float("inf")), (-104.5, 0.0), (200.0, float("inf")), (-1e30, 0.0),
        ]
        for x, expected in cases:
            self.assertEqual(float(nm.as_f32(nm.exp_f32(np.array([f32_bits(x)])))[0]), expected, x)
        self.assertEqual(int(nm.exp_f32(np.array([0xFFC00001]))[0]), nm.F32_CANONICAL_NAN)
        self.assertEqual(float(nm.as_f32(nm.exp_f32(np.array([f32_bits(1.0)])))[0]), float(np.float32(math.e)))

    def test_recip_significands(self):
        significands = pattern_sweep(0x3F800000, 0x40000000, sweep_step(7, 1))
        reference = 1.0 / nm.as_f32(significands).astype(np.float64)
        errors = error_ulp(nm.recip_f32(significands), reference)
        MEASURED["recip"] = (len(significands), float(errors.max()))
        self.assertLessEqual(errors.max(), RECIP_BOUND)
        m = (significands.astype(np.int64) & 0x7FFFFF) | (1 << 23)
        y, _, e = nm.recip_core(m)
        self.assertGreaterEqual(int(e.min()), -(2**17))
        self.assertLess(int(e.max()), 2**17)
        self.assertGreaterEqual(int(y.min()), 2**31)
        self.assertLess(int(y.max()), 2**32)
        # Subnormal results, subnormal inputs and overflow
        step = sweep_step(997, 31)
        bits = np.concatenate([pattern_sweep(0x7E800000, 0x7F800000, step), pattern_sweep(0x00000001, 0x00800000, step)])
        x = nm.as_f32(bits).astype(np.float64)
        reference = 1.0 / x
        results = nm.recip_f32(bits)
        finite = reference < 3.4028234663852886e38
        errors = error_ulp(results[finite], reference[finite])
        MEASURED["recip_edge"] = (len(bits), float(errors.max()))
        self.assertLessEqual(errors.max(), RECIP_BOUND)
        self.assertTrue(np.all(np.isposinf(nm.as_f32(results[~finite]))))

    def test_recip_exact_points(self):
        powers = np.array([f32_bits(2.0**k) for k in range(-149, 128)], dtype=np.uint32)
        results = nm.as_f32(nm.recip_f32(powers)).astype(np.float64)
        reference = 1.0 / nm.as_f32(powers).astype(np.float64)
        with np.errstate(over="ignore"):
            reference = reference.astype(np.float32).astype(np.float64)
        self.assertTrue(np.array_equal(results, reference))
        cases = [(0.0, float("inf")), (-0.0, float("-inf")), (float("inf"), 0.0), (-2.0, -0.5), (float("-inf"), -0.0)]
        for x, expected in cases:
            result = float(nm.as_f32(nm.recip_f32(np.array([f32_bits(x)])))[0])
            self.assertEqual(result, expected)
            self.assertEqual(math.copysign(1, result), math.copysign(1, expected))
        self.assertEqual(int(nm.recip_f32(np.array([0x7F800001]))[0]), nm.F32_CANONICAL_NAN)

    def test_rsqrt_all_significands(self):
        step = sweep_step(5, 1)
        bits = pattern_sweep(0x3F800000, 0x40800000, step)
        reference = 1.0 / np.sqrt(nm.as_f32(bits).astype(np.float64))
        errors = error_ulp(nm.rsqrt_f32(bits), reference)
        MEASURED["rsqrt"] = (len(bits), float(errors.max()))
        self.assertLessEqual(errors.max(), RSQRT_BOUND)
        _, biased, fraction = nm.f32_fields(bits)
        m, e = nm.normalize_f32(biased, fraction)
        y, _, y0, error = nm.rsqrt_core(m, e)
        self.assertGreaterEqual(int(y0.min()), 2**18)
        self.assertLess(int(y0.max()), 2**19)
        self.assertGreaterEqual(int(error.min()), -(2**18))
        self.assertLess(int(error.max()), 2**18)
        self.assertGreaterEqual(int(y.min()), 2**31)
        self.assertLess(int(y.max()), 2**32)
        rng = np.random.default_rng(SEED)
        bits = rng.integers(1, 0x7F800000, 200000, dtype=np.uint32)
        reference = 1.0 / np.sqrt(nm.as_f32(bits).astype(np.float64))
        self.assertLessEqual(error_ulp(nm.rsqrt_f32(bits), reference).max(), RSQRT_BOUND)

    def test_rsqrt_specials(self):
        cases = [(0.0, float("inf")), (-0.0, float("-inf")), (float("inf"), 0.0), (4.0, 0.5), (0.25, 2.0), (2.0**-148, 2.0**74)]
        for x, expected in cases:
            result = float(nm.as_f32(nm.rsqrt_f32(np.array([f32_bits(x)])))[0])
            self.assertEqual(result, expected, x)
            self.assertEqual(math.copysign(1, result), math.copysign(1, expected))
        for x in (-1.0, -1e-45, float("-inf")):
            self.assertEqual(int(nm.rsqrt_f32(np.array([f32_bits(x)]))[0]), nm.F32_CANONICAL_NAN)

    def test_gelu_sweep(self):
        step = sweep_step(9973, 97)
        bits = np.concatenate([pattern_sweep(0, 0x7F800000, step), pattern_sweep(0x80000000, 0xFF800000, step)])
        x = nm.as_f32(bits).astype(np.float64)
        with np.errstate(all="ignore"):
            u = math.sqrt(2 / math.pi) * (x + 0.044715 * x**3)
            reference = 0.5 * x * (1 + np.tanh(u))
            tail = x / (1 + np.exp(-2 * u))
        reference = np.where(np.isfinite(tail), tail, reference)
        results = nm.gelu_f32(bits)
        errors = error_ulp(results, reference)
        usable = np.isfinite(reference)
        near = usable & (x >= -1)
        middle = usable & (x < -1) & (x >= -3)
        tail_range = usable & (x < -3)
        absolute = np.abs(nm.as_f32(results).astype(np.float64) - reference)
        MEASURED["gelu"] = (
            len(bits),
            float(errors[near].max()),
            float(errors[middle].max()),
            float(absolute[tail_range].max()),
        )
        self.assertLessEqual(errors[near].max(), GELU_NEAR_BOUND)
        self.assertLessEqual(errors[middle].max(), GELU_MID_BOUND)
        self.assertLessEqual(absolute[tail_range].max(), GELU_TAIL_ABS_BOUND)
        # Underflow region gives -0.0
        deep = usable & (x < -10.07)
        self.assertTrue(np.all(nm.as_f32(results[deep]) == 0))

    def test_gelu_specials(self):
        cases = [(0.0, 0.0), (-0.0, -0.0), (float("inf"), float("inf")), (float("-inf"), -0.0), (1e30, 1e30)]
        for x, expected in cases:
            result = float(nm.as_f32(nm.gelu_f32(np.array([f32_bits(x)])))[0])
            self.assertEqual(result, float(np.float32(expected)), x)
            self.assertEqual(math.copysign(1, result), math.copysign(1, expected))
        self.assertEqual(int(nm.gelu_f32(np.array([0xFFFFFFFF]))[0]), nm.F32_CANONICAL_NAN)

    def test_relu(self):
        values = [1.5, -1.5, 0.0, -0.0, float("inf"), float("-inf"), 1e-45, -1e-45]
        expected = [1.5, 0.0, 0.0, 0.0, float("inf"), 0.0, 1e-45, 0.0]
        results = nm.relu_f32(np.array([f32_bits(v) for v in values], dtype=np.uint32))
        self.assertEqual([int(r) for r in results], [f32_bits(v) for v in expected])
        self.assertEqual(int(nm.relu_f32(np.array([0xFF800001]))[0]), nm.F32_CANONICAL_NAN)


def f32_tree(values):
    """Recursive halves, the same tree as the lane pairs, written separately."""
    if len(values) == 1:
        return np.float32(values[0])
    half = len(values) // 2
    return np.float32(f32_tree(values[:half]) + f32_tree(values[half:]))


class ReductionTest(unittest.TestCase):
    def test_tree_order(self):
        values = [1.0, 2.0**24, 1.0, -(2.0**24)] + [0.0] * 28
        bits = np.array([f32_bits(v) for v in values], dtype=np.uint32)
        self.assertEqual(float(nm.as_f32(nm.tree_sum(bits))), 1.0)
        sequential = np.float32(0)
        for value in values:
            sequential = np.float32(sequential + np.float32(value))
        self.assertNotEqual(float(sequential), 1.0)
        rng = np.random.default_rng(SEED)
        for _ in range(200):
            row = (rng.standard_normal(32) * np.exp2(rng.integers(-30, 30, 32))).astype(np.float32)
            count = int(rng.integers(1, 33))
            masked = [row[i] if i < count else np.float32(0) for i in range(32)]
            expected = f32_tree(masked)
            self.assertEqual(int(nm.tree_sum(nm.as_bits(row), count)), f32_bits(expected))

    def test_tree_max(self):
        values = np.array([f32_bits(v) for v in [-0.0, 0.0] + [-1.0] * 30], dtype=np.uint32)
        self.assertEqual(int(nm.tree_max(values)), 0x80000000)
        values[5] = nm.F32_CANONICAL_NAN
        self.assertEqual(int(nm.tree_max(values)), nm.F32_CANONICAL_NAN)
        self.assertEqual(int(nm.tree_max(values, 4)), 0x80000000)
        self.assertEqual(int(nm.tree_max(values, 0)), nm.F32_NEG_INF)


def softmax64(x):
    shifted = np.exp(x - np.max(x))
    return shifted / np.sum(shifted)


class SoftmaxTest(unittest.TestCase):
    def test_row_softmax(self):
        rng = np.random.default_rng(SEED)
        for _ in range(500):
            length = int(rng.integers(1, 33))
            row = (rng.standard_normal(32) * rng.uniform(0.1, 8)).astype(np.float32)
            result = nm.as_f32(nm.softmax_row(nm.as_bits(row), length)).astype(np.float64)
            reference = softmax64(row[:length].astype(np.float64))
            spread = np.max(row[:length]) - row[:length].astype(np.float64)
            tolerance = (10 + spread) * 2.0**-24 * reference + 2.0**-149
            self.assertTrue(np.all(np.abs(result[:length] - reference) <= tolerance))
            self.assertTrue(np.all(nm.as_bits(result[length:].astype(np.float32)) == 0))

    def test_online_softmax(self):
        rng = np.random.default_rng(SEED + 1)
        for _ in range(100):
            tiles = int(rng.integers(1, 5))
            last = int(rng.integers(1, 33))
            scale = np.float32(0.125)
            scores = (rng.standard_normal((tiles, 32)) * 6).astype(np.float32)
            values = rng.standard_normal((tiles, 32)).astype(np.float32)
            m = np.array(nm.F32_NEG_INF, dtype=np.uint32)
            s = np.array(0, dtype=np.uint32)
            output = np.zeros(1, dtype=np.uint32)
            for tile in range(tiles):
                length = last if tile == tiles - 1 else 32
                m_old = m
                m, s, p, c = nm.softmax_online_step(m, s, nm.as_bits(scores[tile]), length, f32_bits(scale))
                if tile == 0:
                    self.assertEqual(int(c), 0)
                    self.assertEqual(int(m_old), nm.F32_NEG_INF)
                pv = np.float32(np.sum(nm.as_f32(p).astype(np.float64) * values[tile]))
                output = nm.attention_rescale(output[None, :], c[None], nm.as_bits(np.array([[pv]], dtype=np.float32)))[0]
            result = float(nm.as_f32(nm.attention_finalize(output[None, :], s[None]))[0, 0])
            keys = np.concatenate([scores[t, :32 if t < tiles - 1 else last] for t in range(tiles)])
            vals = np.concatenate([values[t, :32 if t < tiles - 1 else last] for t in range(tiles)])
            weights = softmax64(keys.astype(np.float64) * 0.125)
            expected = float(np.dot(weights, vals))
            self.assertLess(abs(result - expected), 1e-5 * (1 + np.sum(np.abs(weights * vals))))
            total = float(nm.as_f32(s)) * math.exp(float(nm.as_f32(m)))
            self.assertLess(abs(total / np.sum(np.exp(keys.astype(np.float64) * 0.125)) - 1), 1e-5)


class LayerNormTest(unittest.TestCase):
    def test_layernorm(self):
        rng = np.random.default_rng(SEED)
        for _ in range(300):
            count = int(rng.integers(2, 33))
            row = (rng.standard_normal(32) * rng.uniform(0.01, 100) + rng.uniform(-5, 5)).astype(np.float32)
            gamma = rng.uniform(0.5, 2, 32).astype(np.float32)
            beta = rng.uniform(-1, 1, 32).astype(np.float32)
            eps = np.float32(1e-5)
            result = nm.as_f32(
                nm.layernorm_row(nm.as_bits(row), count, nm.as_bits(gamma), nm.as_bits(beta), f32_bits(eps))
            ).astype(np.float64)
            x = row[:count].astype(np.float64)
            reference = (x - x.mean()) / np.sqrt(x.var() + float(eps)) * gamma[:count] + beta[:count]
            scale = np.abs((x - x.mean()) / np.sqrt(x.var() + float(eps)) * gamma[:count]) + np.abs(beta[:count])
            self.assertTrue(np.all(np.abs(result[:count] - reference) <= 1e-5 * (1 + scale)))
            self.assertTrue(np.all(result[count:] == 0))

    def test_power_of_two_count(self):
        row = np.arange(32, dtype=np.float32)
        mean = nm.as_f32(nm.tree_sum(nm.as_bits(row))) * nm.as_f32(nm.recip_f32(nm.as_bits(np.float32(32))))
        self.assertEqual(float(mean), 15.5)


# ----------------------------------------------------------------------------
# Quantizer
# ----------------------------------------------------------------------------
def random_row(rng):
    magnitudes = np.exp2(rng.uniform(-30, 30)) * np.exp2(rng.uniform(-12, 0, 32))
    row = (magnitudes * rng.choice([-1, 1], 32)).astype(np.float32)
    row[rng.random(32) < 0.1] = 0
    return row


class QuantizerTest(unittest.TestCase):
    def check_mx_row(self, row, out_fmt):
        fmt = nm.OUT_ELEMENT_FORMAT[out_fmt]
        codes, scales = nm.quantize_row(nm.as_bits(row), out_fmt)
        amax = float(np.max(np.abs(row.astype(np.float64))))
        if amax == 0:
            shared = -127
        else:
            shared = math.frexp(amax)[1] - 1 - {nm.FMT_E4M3: 8, nm.FMT_E5M2: 15, nm.FMT_E2M1: 2}[fmt]
            shared = max(-127, min(127, shared))
        self.assertEqual(scales, [shared + 127])
        scaled = (row.astype(np.float64) * 2.0**-shared).astype(np.float32)
        expected = [ml_encode(value, fmt) for value in scaled]
        self.assertEqual(codes, expected)
        decoded = nm.dequantize_row(codes, scales, out_fmt)
        self.assertLessEqual(max(abs(v) for v in decoded), MAX_NORMAL[fmt] * ml_e8m0(scales[0]))

    def test_mx_rows(self):
        rng = np.random.default_rng(SEED)
        for out_fmt in (nm.OUT_MXFP8_E4M3, nm.OUT_MXFP8_E5M2, nm.OUT_MXFP4):
            for _ in range(400):
                self.check_mx_row(random_row(rng), out_fmt)
            self.check_mx_row(np.zeros(32, dtype=np.float32), out_fmt)
            self.check_mx_row(np.full(32, 1e-45, dtype=np.float32), out_fmt)
            self.check_mx_row(np.full(32, 3.0e38, dtype=np.float32), out_fmt)
            self.check_mx_row(np.array([500.0, -511.0, 1.0] + [0.0] * 29, dtype=np.float32), out_fmt)

    def test_mx_special_rows(self):
        for out_fmt in (nm.OUT_MXFP8_E4M3, nm.OUT_MXFP8_E5M2, nm.OUT_MXFP4):
            negative_zeros = np.full(32, -0.0, dtype=np.float32)
            codes, scales = nm.quantize_row(nm.as_bits(negative_zeros), out_fmt)
            sign = 0x8 if out_fmt == nm.OUT_MXFP4 else 0x80
            self.assertEqual((codes, scales), ([sign] * 32, [0]))
            for special in (np.nan, np.inf, -np.inf):
                row = np.ones(32, dtype=np.float32)
                row[7] = special
                self.assertEqual(nm.quantize_row(nm.as_bits(row), out_fmt), ([0] * 32, [0xFF]))

    def test_e2m1_e4m3_rows(self):
        rng = np.random.default_rng(SEED + 1)
        inverse_six = np.float32(1 / 6)
        rows = [random_row(rng) for _ in range(400)]
        rows += [np.zeros(32, np.float32), np.full(32, 5e-3, np.float32), np.full(32, 6e3, np.float32)]
        for row in rows:
            codes, scales = nm.quantize_row(nm.as_bits(row), nm.OUT_E2M1_E4M3)
            for half in range(2):
                values = row[16 * half:16 * half + 16]
                amax = np.max(np.abs(values))
                f = np.float32(amax * inverse_six)
                scale_code = ml_encode(f, nm.FMT_E4M3)
                self.assertEqual(scales[half], scale_code)
                scale_value = Fraction(ml_decode(scale_code, nm.FMT_E4M3))
                inverse = np.uint32(reference_round(1 / scale_value) if scale_value else 0).view(np.float32)
                expected = [ml_encode(np.float32(v * inverse), nm.FMT_E2M1) for v in values]
                self.assertEqual(codes[16 * half:16 * half + 16], expected)
        row = np.ones(32, dtype=np.float32)
        row[20] = np.nan
        codes, scales = nm.quantize_row(nm.as_bits(row), nm.OUT_E2M1_E4M3)
        self.assertEqual(scales[1], 0x7F)
        self.assertEqual(codes[16:], [0] * 16)
        self.assertNotEqual(scales[0], 0x7F)

    def test_int8_and_fp32(self):
        rng = np.random.default_rng(SEED + 2)
        row = np.concatenate(
            [
                np.array([0.5, 1.5, 2.5, -0.5, -2.5, 126.5, 127.5, -127.5, -200, 1e30, np.inf, -np.inf, np.nan, -0.0]),
                rng.uniform(-140, 140, 18),
            ]
        ).astype(np.float32)
        codes, scales = nm.quantize_row(nm.as_bits(row), nm.OUT_INT8)
        expected = np.clip(np.rint(np.nan_to_num(row.astype(np.float64), nan=0.0, posinf=1e9, neginf=-1e9)), -127, 127)
        self.assertEqual(scales, [])
        self.assertEqual([c - 256 if c > 127 else c for c in codes], [int(v) for v in expected])
        bits = nm.as_bits(row).copy()
        bits[12] = 0xFFC00123
        codes, _ = nm.quantize_row(bits, nm.OUT_FP32)
        self.assertEqual(codes[12], nm.F32_CANONICAL_NAN)
        self.assertEqual(codes[:12], [int(b) for b in bits[:12]])

    def test_packing(self):
        codes = list(range(16)) * 2
        packed = nm.pack_elements(codes, nm.OUT_MXFP4)
        self.assertEqual(packed[:2], bytes([0x10, 0x32]))
        self.assertEqual(len(packed), 16)
        self.assertEqual(nm.unpack_elements(packed, nm.OUT_MXFP4), codes)
        fp32 = [0x3F800000, 0x7FC00000] + [0] * 30
        packed = nm.pack_elements(fp32, nm.OUT_FP32)
        self.assertEqual(packed[:8], bytes([0x00, 0x00, 0x80, 0x3F, 0x00, 0x00, 0xC0, 0x7F]))
        self.assertEqual(nm.unpack_elements(packed, nm.OUT_FP32), fp32)
        bytes_codes = list(range(0, 256, 8))
        self.assertEqual(nm.pack_elements(bytes_codes, nm.OUT_MXFP8_E4M3), bytes(bytes_codes))


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
def main():
    suite = unittest.defaultTestLoader.loadTestsFromModule(sys.modules[__name__])
    result = unittest.TextTestRunner(verbosity=1).run(suite)
    failed = len(result.failures) + len(result.errors) + len(result.skipped) + len(result.unexpectedSuccesses)
    passed = result.testsRun - failed
    for name, values in MEASURED.items():
        print(f"measured {name}: " + " ".join(f"{value:.6g}" for value in values))
    print(f"{passed} passed, {failed} failed")
    if failed or result.testsRun == 0:
        print(f"TEST model_numerics FAIL: {failed} of {result.testsRun} tests failed")
        return 1
    print("TEST model_numerics PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
