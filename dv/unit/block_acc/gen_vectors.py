#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Block accumulator stimulus and expected results
# ============================================================================
"""Writes one line per cycle for tb_block_acc:

    kind ctl {a_data b_data a_scale b_scale b_sig b_exp expect restore} x columns

after a first line that gives the number of columns. kind 0 is an operand beat, 1 a reset and 2 the end of the file. Every
column of a group sees the same wavefront, so a line holds the shared
control and then one set of fields per column. The columns of a block share
its structure (formats, length, scales and restore flag) and differ in the
signs of their A elements and in their restore values. ctl holds
valid (bit 0), span_start (1), boundary (2), restore (3), check (4), the A
element format (7:5), the B element format (10:8), the scale mode (12:11),
half_start (13) and the sign (14) and NaN flag (15) of the combined B scale.
b_sig and b_exp are the combined B scale of the E4M3 mode as the stager forms
it, (-1)^sign * b_sig * 2^(b_exp - 310). On a boundary beat, expect is the
final value of the block that the boundary ends (checked when check is set),
and restore is the value loaded into the new block's accumulator when restore
is set. Expected values come from the reference model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from scn_model import numerics as nm  # noqa: E402

KIND_BEAT = 0
KIND_RESET = 1
KIND_END = 2

CTL_VALID = 1 << 0
CTL_SPAN_START = 1 << 1
CTL_BOUNDARY = 1 << 2
CTL_RESTORE = 1 << 3
CTL_CHECK = 1 << 4
CTL_A_FMT_SHIFT = 5
CTL_B_FMT_SHIFT = 8
CTL_MODE_SHIFT = 11
CTL_HALF_START = 1 << 13
CTL_B_SIGN = 1 << 14
CTL_B_NAN = 1 << 15

E2M1_PER_BEAT = 4
# One more than the cycles from a boundary to its exchange
MIN_BOUNDARY_GAP = 17
B_EXP_INF = 0x7FF
FIELDS = 8

SPECIAL_F32 = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00001,
    0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000,
]

# Tensor scales: ordinary, with 24 significant bits, extreme, and special
TENSOR_F32 = [
    0x3F800000, 0x3F800001, 0x3FFFFFFF, 0x40490FDB, 0xBF800001, 0x00000001,
    0x00800000, 0x7F7FFFFF, 0x3E000000, 0x4B7FFFFF, 0x33800000, 0x00000000,
]
TENSOR_SPECIAL_F32 = [0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00000]


# ----------------------------------------------------------------------------
# Combined B scale of the E4M3 mode
# ----------------------------------------------------------------------------
def f32_fields(bits):
    biased = (bits >> 23) & 0xFF
    significand = (bits & 0x7FFFFF) | (0x800000 if biased else 0)
    return biased, max(biased, 1), significand


def combined_b_scale(code, tensor_a, tensor_b):
    """(sig, exp, sign, nan) of SB * TA * TB, as sent on the B lane."""
    biased_a, exp_a, sig_a = f32_fields(tensor_a)
    biased_b, exp_b, sig_b = f32_fields(tensor_b)
    inf_a = biased_a == 0xFF and sig_a == 0x800000
    inf_b = biased_b == 0xFF and sig_b == 0x800000
    nan_a = biased_a == 0xFF and not inf_a
    nan_b = biased_b == 0xFF and not inf_b
    zero_a = (tensor_a & 0x7FFFFFFF) == 0
    zero_b = (tensor_b & 0x7FFFFFFF) == 0
    table_nan = nan_a or nan_b or (inf_a and zero_b) or (inf_b and zero_a)
    exponent = (code >> 3) & 0xF
    m4 = (code & 0x7) | (0x8 if exponent else 0)
    sign = ((tensor_a >> 31) ^ (tensor_b >> 31) ^ (code >> 7)) & 1
    nan = table_nan or (code & 0x7F) == 0x7F
    if inf_a or inf_b:
        return m4, B_EXP_INF, sign, nan
    return m4 * sig_a * sig_b, exp_a + exp_b + max(exponent, 1), sign, nan


# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
class Block:
    def __init__(self, mode, a_fmt, b_fmt, a_codes, b_codes, a_scales, b_scales, restore,
                 restore_bits, tensor=(nm.F32_ONE, nm.F32_ONE)):
        self.mode = mode
        self.a_fmt = a_fmt
        self.b_fmt = b_fmt
        self.a_codes = a_codes
        self.b_codes = b_codes
        self.a_scales = a_scales
        self.b_scales = b_scales
        self.restore = restore
        self.restore_bits = restore_bits
        self.tensor = tensor
        if mode == nm.SCALE_NONE:
            start = restore_bits - (1 << 32) if restore_bits & 0x80000000 else restore_bits
            self.expect = nm.int8_dot(a_codes, b_codes, start) & 0xFFFFFFFF
        else:
            self.expect = nm.gemm_element(a_codes, b_codes, a_fmt, b_fmt, mode, a_scales, b_scales,
                                          tensor[0], tensor[1], acc_bits=restore_bits)


def random_scale(rng, low, high):
    return max(0, min(254, 127 + rng.randint(low, high)))


def scale_pair(rng, kind):
    """A and B scale codes for one span of the given kind."""
    if kind == "nan":
        nan_a = rng.random() < 0.5
        other = random_scale(rng, -20, 20)
        return (0xFF, other) if nan_a else (other, 0xFF)
    if kind == "overflow":
        total = rng.randint(118, 140)
    elif kind == "underflow":
        total = rng.randint(-170, -125)
    elif kind == "wide":
        total = rng.randint(-254, 254)
    else:
        total = rng.randint(-12, 12)
    sa = max(0, min(254, 127 + total // 2 + rng.randint(-3, 3)))
    sb = max(0, min(254, total + 254 - sa))
    return sa, sb


def restore_value(rng, kind):
    restore = rng.random() < 0.3
    restore_bits = 0
    if restore:
        restore_bits = rng.choice(SPECIAL_F32) if rng.random() < 0.5 else rng.getrandbits(32)
        if kind == "subnormal":
            restore_bits = rng.choice([0x00000001, 0x80000003, 0x007FFFFF, 0x00800000])
    return restore, restore_bits


def e2m1_block(rng, kind, restore, restore_bits):
    spans = {"long": rng.randint(32, 64), "cancel": 2 * rng.randint(1, 3)}.get(kind, rng.randint(1, 6))
    a_codes, b_codes, a_scales, b_scales = [], [], [], []
    for span in range(spans):
        if kind == "cancel" and span % 2 == 1:
            a_codes += [code ^ 0x8 for code in a_codes[-32:]]
            b_codes += b_codes[-32:]
            a_scales.append(a_scales[-1])
            b_scales.append(b_scales[-1])
            continue
        if kind == "long":
            span_kind = "big" if span == 0 else "tiny"
        else:
            span_kind = kind if rng.random() < 0.7 else "normal"
        if span_kind == "big":
            sa, sb = 127 + 20, 127 + 10
        elif span_kind == "tiny":
            sa, sb = 127 - rng.randint(0, 12), 127 - rng.randint(0, 12)
        else:
            sa, sb = scale_pair(rng, span_kind)
        sparse = rng.random() < 0.2
        for _ in range(32):
            a_codes.append(0 if sparse and rng.random() < 0.8 else rng.randrange(16))
            b_codes.append(rng.randrange(16))
        if kind == "long" and span_kind == "tiny" and rng.random() < 0.5:
            a_codes[-32:] = [0x1 if i == 0 else 0 for i in range(32)]
        a_scales.append(sa)
        b_scales.append(sb)
    return Block(nm.SCALE_E8M0_32, nm.FMT_E2M1, nm.FMT_E2M1, a_codes, b_codes, a_scales,
                 b_scales, restore, restore_bits)


def fp8_code(rng, fmt, special, spread):
    """A random FP8 code. Without special, NaN and infinity are avoided."""
    if fmt == nm.FMT_E4M3:
        if special and rng.random() < 0.5:
            return rng.choice([0x7F, 0xFF, 0x00, 0x80])
        exponent = max(0, min(15, 7 + rng.randint(-spread, spread)))
        mantissa = rng.randrange(8)
        if exponent == 15 and mantissa == 7:
            mantissa = 6
        return (rng.randrange(2) << 7) | (exponent << 3) | mantissa
    if special and rng.random() < 0.5:
        return rng.choice([0x7C, 0xFC, 0x7D, 0xFE, 0x7F, 0x00, 0x80])
    exponent = max(0, min(30, 15 + rng.randint(-spread, spread)))
    return (rng.randrange(2) << 7) | (exponent << 2) | rng.randrange(4)


def fp8_block(rng, kind, restore, restore_bits):
    a_fmt = rng.choice([nm.FMT_E4M3, nm.FMT_E5M2])
    b_fmt = rng.choice([nm.FMT_E4M3, nm.FMT_E5M2])
    spans = {"long": rng.randint(20, 40), "cancel": 2 * rng.randint(1, 2)}.get(kind, rng.randint(1, 4))
    a_codes, b_codes, a_scales, b_scales = [], [], [], []
    for span in range(spans):
        if kind == "cancel" and span % 2 == 1:
            a_codes += [code ^ 0x80 for code in a_codes[-32:]]
            b_codes += b_codes[-32:]
            a_scales.append(a_scales[-1])
            b_scales.append(b_scales[-1])
            continue
        span_kind = kind if rng.random() < 0.7 else "normal"
        if kind == "long":
            span_kind = "big" if span == 0 else "tiny"
        spread = rng.choice([2, 6, 30])
        special = span_kind == "special"
        if span_kind == "big":
            sa, sb = 127 + 20, 127 + 10
        elif span_kind == "tiny":
            sa, sb = 127 - rng.randint(0, 12), 127 - rng.randint(0, 12)
        else:
            sa, sb = scale_pair(rng, span_kind if span_kind != "special" else "normal")
        count = 32 if rng.random() < 0.8 or span != spans - 1 else rng.randint(1, 31)
        for index in range(32):
            if index >= count or (rng.random() < 0.1):
                a_codes.append(0)
                b_codes.append(rng.randrange(256) & 0x83)
                continue
            a_codes.append(fp8_code(rng, a_fmt, special and rng.random() < 0.1, spread))
            b_codes.append(fp8_code(rng, b_fmt, special and rng.random() < 0.1, spread))
        if span_kind == "inf_pair":
            infinity = 0x7C if a_fmt == nm.FMT_E5M2 else None
            if infinity is not None:
                a_codes[-32] = infinity
                a_codes[-31] = infinity | 0x80
                b_codes[-32] = b_codes[-31] = 0x3C if b_fmt == nm.FMT_E5M2 else 0x38
        if kind == "long" and span_kind == "tiny" and rng.random() < 0.5:
            a_codes[-32:] = [0x01 if i == 0 else 0 for i in range(32)]
        a_scales.append(sa)
        b_scales.append(sb)
    return Block(nm.SCALE_E8M0_32, a_fmt, b_fmt, a_codes, b_codes, a_scales, b_scales,
                 restore, restore_bits)


# Every FP8 pairing with an E4M3 side, and the side that holds the NaN
E4M3_NAN_CASES = [
    (nm.FMT_E4M3, nm.FMT_E4M3, "a"), (nm.FMT_E4M3, nm.FMT_E4M3, "b"),
    (nm.FMT_E4M3, nm.FMT_E5M2, "a"), (nm.FMT_E5M2, nm.FMT_E4M3, "b"),
]


def e4m3_nan_block(rng, restore, restore_bits, case=None):
    """E4M3 NaN elements (S.1111.111) in A or B of one span."""
    a_fmt, b_fmt, side = case if case else rng.choice(E4M3_NAN_CASES)
    spans = rng.randint(1, 3)
    nan_span = rng.randrange(spans)
    a_codes, b_codes, a_scales, b_scales = [], [], [], []
    for span in range(spans):
        for _ in range(32):
            a_codes.append(fp8_code(rng, a_fmt, False, 6))
            b_codes.append(fp8_code(rng, b_fmt, False, 6))
        if span == nan_span:
            index = span * 32 + rng.randrange(32)
            codes = a_codes if side == "a" else b_codes
            codes[index] = rng.choice([0x7F, 0xFF])
            if rng.random() < 0.3:
                # Against a zero partner the NaN must still win
                (b_codes if side == "a" else a_codes)[index] = 0x00
        sa, sb = scale_pair(rng, "normal")
        a_scales.append(sa)
        b_scales.append(sb)
    return Block(nm.SCALE_E8M0_32, a_fmt, b_fmt, a_codes, b_codes, a_scales, b_scales,
                 restore, restore_bits)


def e4m3_scale(rng, kind):
    if kind == "nan" and rng.random() < 0.3:
        return rng.choice([0x7F, 0xFF])
    if kind == "zero" and rng.random() < 0.3:
        return rng.choice([0x00, 0x80])
    if kind == "wide":
        code = rng.randrange(256)
        return code ^ 1 if (code & 0x7F) == 0x7F else code
    return (rng.randrange(2) << 7) | (rng.randint(4, 11) << 3) | rng.randrange(8)


def half_block(rng, kind, restore, restore_bits):
    halves = {"long": rng.randint(20, 40), "cancel": 2 * rng.randint(1, 3)}.get(kind, rng.randint(1, 9))
    if kind == "special_tensor":
        tensor = (rng.choice(TENSOR_F32 + TENSOR_SPECIAL_F32), rng.choice(TENSOR_F32))
    else:
        tensor = (rng.choice(TENSOR_F32), rng.choice(TENSOR_F32))
    if kind == "shared":
        # Both tensor scales need 24 significant bits, so their product is
        # exact only with 48, and the first half is near 2^24
        tensor = (0x3F800001, 0x3F800001)
        halves = 4
    if rng.random() < 0.5:
        tensor = tensor[::-1]
    a_codes, b_codes, a_scales, b_scales = [], [], [], []
    for half in range(halves):
        if kind == "cancel" and half % 2 == 1:
            a_codes += [code ^ 0x8 for code in a_codes[-16:]]
            b_codes += b_codes[-16:]
            a_scales.append(a_scales[-1])
            b_scales.append(b_scales[-1])
            continue
        for _ in range(16):
            a_codes.append(rng.randrange(16))
            b_codes.append(rng.randrange(16))
        if kind == "shared" and half == 0:
            a_codes[-16:] = [0x7] * 16
            b_codes[-16:] = [0x7] * 16
            a_scales.append(0x5E)
            b_scales.append(0x60)
        elif kind == "shared" or (kind == "long" and half > 0):
            a_codes[-16:] = [0x2 if i == 0 else 0 for i in range(16)]
            a_scales.append(0x38 - rng.randint(0, 3))
            b_scales.append(0x38 - rng.randint(0, 3))
        else:
            a_scales.append(e4m3_scale(rng, kind))
            b_scales.append(e4m3_scale(rng, kind))
    return Block(nm.SCALE_E4M3_16, nm.FMT_E2M1, nm.FMT_E2M1, a_codes, b_codes, a_scales,
                 b_scales, restore, restore_bits, tensor)


def int8_block(rng, kind):
    length = rng.choice([rng.randint(1, 40), rng.randint(32, 300)])
    if kind == "wrap":
        length = rng.randint(200, 400)
        a_codes = [0x80] * length
        b_codes = [0x80 if rng.random() < 0.9 else 0x7F for _ in range(length)]
    else:
        a_codes = [rng.randrange(256) for _ in range(length)]
        b_codes = [rng.randrange(256) for _ in range(length)]
    restore = rng.random() < 0.3
    restore_bits = rng.getrandbits(32) if restore else 0
    if restore and kind == "wrap":
        restore_bits = 0x7FFFFF00
    return Block(nm.SCALE_NONE, nm.FMT_INT8, nm.FMT_INT8, a_codes, b_codes, [], [], restore,
                 restore_bits)


def random_block(rng, formats):
    name = rng.choice(formats)
    if name == "int8":
        return int8_block(rng, rng.choice(["random", "random", "wrap"]))
    if name == "e2m1":
        kind = rng.choice(["normal", "normal", "nan", "overflow", "underflow", "wide",
                           "cancel", "long", "subnormal"])
        restore, restore_bits = restore_value(rng, kind)
        block = e2m1_block(rng, "underflow" if kind == "subnormal" else kind, restore,
                           restore_bits)
        if kind == "cancel" and restore and rng.random() < 0.5:
            block = e2m1_block(rng, kind, True, 0x80000000)
        return block
    if name == "fp8":
        kind = rng.choice(["normal", "normal", "nan", "overflow", "underflow", "wide",
                           "cancel", "long", "subnormal", "special", "special", "inf_pair",
                           "e4m3_nan"])
        restore, restore_bits = restore_value(rng, kind)
        if kind == "e4m3_nan":
            return e4m3_nan_block(rng, restore, restore_bits)
        return fp8_block(rng, "underflow" if kind == "subnormal" else kind, restore,
                         restore_bits)
    kind = rng.choice(["normal", "normal", "nan", "zero", "wide", "cancel", "long",
                       "special_tensor", "shared", "subnormal"])
    restore, restore_bits = restore_value(rng, kind)
    return half_block(rng, kind, restore, restore_bits)


# ----------------------------------------------------------------------------
# Beat stream
# ----------------------------------------------------------------------------
def block_beats(block):
    """(ctl, a_data, b_data, a_scale, b_scale, b_sig, b_exp) for every beat."""
    fmt_bits = ((block.a_fmt << CTL_A_FMT_SHIFT) | (block.b_fmt << CTL_B_FMT_SHIFT)
                | (block.mode << CTL_MODE_SHIFT))
    beats = []
    if block.mode == nm.SCALE_E4M3_16:
        length = -(-len(block.a_codes) // 32) * 32
        a_codes = block.a_codes + [0] * (length - len(block.a_codes))
        b_codes = block.b_codes + [0] * (length - len(block.b_codes))
        halves = len(block.a_scales)
        for index in range(0, length, E2M1_PER_BEAT):
            a_data = b_data = 0
            for lane in range(E2M1_PER_BEAT):
                a_data |= a_codes[index + lane] << (4 * lane)
                b_data |= b_codes[index + lane] << (4 * lane)
            ctl = CTL_VALID | fmt_bits
            a_scale = b_scale = b_sig = b_exp = 0
            if index % 16 == 0:
                half = index // 16
                ctl |= CTL_HALF_START | (CTL_SPAN_START if index % 32 == 0 else 0)
                a_scale = block.a_scales[half] if half < halves else 0
                b_scale = block.b_scales[half] if half < halves else 0
                b_sig, b_exp, sign, nan = combined_b_scale(b_scale, *block.tensor)
                ctl |= (CTL_B_SIGN if sign else 0) | (CTL_B_NAN if nan else 0)
            beats.append((ctl, a_data, b_data, a_scale, b_scale, b_sig, b_exp))
    elif block.mode == nm.SCALE_E8M0_32 and block.a_fmt == nm.FMT_E2M1:
        for index in range(0, len(block.a_codes), E2M1_PER_BEAT):
            a_data = b_data = 0
            for lane in range(E2M1_PER_BEAT):
                a_data |= block.a_codes[index + lane] << (4 * lane)
                b_data |= block.b_codes[index + lane] << (4 * lane)
            span = index // 32
            start = index % 32 == 0
            ctl = CTL_VALID | fmt_bits | (CTL_SPAN_START if start else 0)
            beats.append((ctl, a_data, b_data, block.a_scales[span] if start else 0,
                          block.b_scales[span] if start else 0, 0, 0))
    else:
        for index, (a_code, b_code) in enumerate(zip(block.a_codes, block.b_codes)):
            start = index % 32 == 0
            ctl = CTL_VALID | fmt_bits | (CTL_SPAN_START if start else 0)
            scales = (0, 0)
            if start and block.mode == nm.SCALE_E8M0_32:
                scales = (block.a_scales[index // 32], block.b_scales[index // 32])
            beats.append((ctl, a_code, b_code, *scales, 0, 0))
    return beats


def describe(block):
    text = (f"mode {block.mode} fmt {block.a_fmt}x{block.b_fmt} restore {block.restore} "
            f"{block.restore_bits:08x} expect {block.expect:08x}")
    if block.mode != nm.SCALE_NONE:
        acc = block.restore_bits
        for value in nm.span_values(block.a_codes, block.b_codes, block.a_fmt, block.b_fmt,
                                    block.mode, block.a_scales, block.b_scales, *block.tensor):
            after = nm.accumulate(acc, value)
            text += f"\n  {value} {acc:08x} -> {after:08x}"
            acc = after
    return text


def column_variant(rng, block):
    """The block with the same structure and other values: random A signs and,
    when it restores, another restore value."""
    flip = 0x8 if block.a_fmt == nm.FMT_E2M1 else 0x80
    a_codes = [code ^ flip if rng.random() < 0.5 else code for code in block.a_codes]
    restore_bits = block.restore_bits
    if block.restore and rng.random() < 0.5:
        restore_bits = rng.getrandbits(32)
    return Block(block.mode, block.a_fmt, block.b_fmt, a_codes, block.b_codes, block.a_scales,
                 block.b_scales, block.restore, restore_bits, block.tensor)


def column_blocks(rng, block, index, columns):
    """One block per column. The original goes to a column that moves with
    the block index, so every block kind lands in every column phase."""
    home = index % columns
    return [block if column == home else column_variant(rng, block) for column in range(columns)]


def write_line(out, kind, ctl, fields):
    out.write(" ".join(f"{value:x}" for value in (kind, ctl, *fields)) + "\n")


def write_segment(rng, out, groups, cut, log, columns, bubble):
    """Beats of a segment. A cut segment stops in the middle of its last
    block, where the reset then lands."""
    idle = [0] * (FIELDS * columns)
    previous = None
    lines = []
    for block_index, blocks in enumerate(groups):
        beats = [block_beats(block) for block in blocks]
        if cut and block_index == len(groups) - 1:
            beats = [column[:max(1, len(column) // 2)] for column in beats]
        for beat in range(len(beats[0])):
            if len({column[beat][0] for column in beats}) != 1:
                raise ValueError("columns of a block differ in structure")
        cycles = 0
        for beat in range(len(beats[0])):
            ctl = beats[0][beat][0]
            fields = []
            for column, block in enumerate(blocks):
                payload = list(beats[column][beat][1:])
                expect = restore = 0
                if beat == 0:
                    restore = block.restore_bits
                    if previous is not None:
                        expect = previous[column].expect
                fields += payload + [expect, restore]
            if beat == 0:
                ctl |= CTL_BOUNDARY
                if blocks[0].restore:
                    ctl |= CTL_RESTORE
                if previous is not None:
                    ctl |= CTL_CHECK
                    if log:
                        log.write(describe(previous[0]) + "\n")
            else:
                while rng.random() < bubble:
                    lines.append((KIND_BEAT, 0, idle))
                    cycles += 1
            lines.append((KIND_BEAT, ctl, fields))
            cycles += 1
        while cycles < MIN_BOUNDARY_GAP:
            lines.append((KIND_BEAT, 0, idle))
            cycles += 1
        previous = blocks
    if not cut and previous is not None:
        # Flush wavefront, then idle until the exchange is done
        fields = []
        for block in previous:
            fields += [0] * (FIELDS - 2) + [block.expect, 0]
        lines.append((KIND_BEAT, CTL_BOUNDARY | CTL_CHECK, fields))
        if log:
            log.write(describe(previous[0]) + "\n")
        lines += [(KIND_BEAT, 0, idle)] * (MIN_BOUNDARY_GAP + columns)
    for kind, ctl, fields in lines:
        write_line(out, kind, ctl, fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=300)
    parser.add_argument("--formats", default="e2m1,int8,fp8,half")
    parser.add_argument("--columns", type=int, default=8)
    parser.add_argument("--out", required=True)
    parser.add_argument("--log", help="block listing in check order, for debugging")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    formats = args.formats.split(",")
    log = open(args.log, "w", encoding="ascii") if args.log else None
    idle = [0] * (FIELDS * args.columns)
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{args.columns}\n")
        remaining = args.blocks
        index = 0
        if "fp8" in formats:
            # Each E4M3 NaN case once in every column phase, back to back
            groups = []
            for case in E4M3_NAN_CASES:
                for _ in range(args.columns):
                    restore, restore_bits = restore_value(rng, "normal")
                    block = e4m3_nan_block(rng, restore, restore_bits, case)
                    groups.append(column_blocks(rng, block, index, args.columns))
                    index += 1
            write_segment(rng, out, groups, False, log, args.columns, 0.0)
            write_line(out, KIND_RESET, 0, idle)
        while remaining > 0:
            count = min(remaining, rng.randint(5, 40))
            groups = []
            for _ in range(count):
                groups.append(column_blocks(rng, random_block(rng, formats), index, args.columns))
                index += 1
            cut = remaining > count and rng.random() < 0.5
            # Some segments run without bubbles, so spans close back to back
            bubble = rng.choice([0.0, 0.15, 0.15, 0.4])
            write_segment(rng, out, groups, cut, log, args.columns, bubble)
            remaining -= count
            if remaining > 0:
                write_line(out, KIND_RESET, 0, idle)
        write_line(out, KIND_END, 0, idle)
    if log:
        log.close()


if __name__ == "__main__":
    main()
