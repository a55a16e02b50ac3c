#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Block accumulator stimulus and expected results
# ============================================================================
"""Writes one line per cycle for tb_block_acc:

    kind ctl a_data b_data a_scale b_scale expect restore

kind 0 is an operand beat, 1 a reset and 2 the end of the file. ctl holds
valid (bit 0), span_start (1), boundary (2), restore (3), check (4) and the
element format (7:5). On a boundary beat, expect is the final value of the
block that the boundary ends (checked when check is set), and restore is the
value loaded into the new block's accumulator when restore is set."""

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
CTL_FMT_SHIFT = 5

E2M1_PER_BEAT = 4
MIN_BOUNDARY_GAP = 12

SPECIAL_F32 = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00001,
    0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000,
]


# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
class Block:
    def __init__(self, fmt, a_codes, b_codes, a_scales, b_scales, restore, restore_bits):
        self.fmt = fmt
        self.a_codes = a_codes
        self.b_codes = b_codes
        self.a_scales = a_scales
        self.b_scales = b_scales
        self.restore = restore
        self.restore_bits = restore_bits
        if fmt == nm.FMT_E2M1:
            self.expect = nm.gemm_element(a_codes, b_codes, nm.FMT_E2M1, nm.FMT_E2M1,
                                          nm.SCALE_E8M0_32, a_scales, b_scales,
                                          acc_bits=restore_bits)
        else:
            start = restore_bits - (1 << 32) if restore_bits & 0x80000000 else restore_bits
            self.expect = nm.int8_dot(a_codes, b_codes, start) & 0xFFFFFFFF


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
    return Block(nm.FMT_E2M1, a_codes, b_codes, a_scales, b_scales, restore, restore_bits)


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
    return Block(nm.FMT_INT8, a_codes, b_codes, [], [], restore, restore_bits)


def random_block(rng, formats):
    fmt = rng.choice(formats)
    if fmt == nm.FMT_INT8:
        return int8_block(rng, rng.choice(["random", "random", "wrap"]))
    kind = rng.choice(["normal", "normal", "nan", "overflow", "underflow", "wide",
                       "cancel", "long", "subnormal"])
    restore = rng.random() < 0.3
    restore_bits = 0
    if restore:
        restore_bits = rng.choice(SPECIAL_F32) if rng.random() < 0.5 else rng.getrandbits(32)
    if kind == "subnormal":
        kind = "underflow"
        if restore:
            restore_bits = rng.choice([0x00000001, 0x80000003, 0x007FFFFF, 0x00800000])
    block = e2m1_block(rng, kind, restore, restore_bits)
    if kind == "cancel" and restore and rng.random() < 0.5:
        block = e2m1_block(rng, kind, True, 0x80000000)
    return block


# ----------------------------------------------------------------------------
# Beat stream
# ----------------------------------------------------------------------------
def block_beats(block):
    """(ctl, a_data, b_data, a_scale, b_scale) for every beat of one block."""
    fmt_bits = block.fmt << CTL_FMT_SHIFT
    beats = []
    if block.fmt == nm.FMT_E2M1:
        for index in range(0, len(block.a_codes), E2M1_PER_BEAT):
            a_data = b_data = 0
            for lane in range(E2M1_PER_BEAT):
                a_data |= block.a_codes[index + lane] << (4 * lane)
                b_data |= block.b_codes[index + lane] << (4 * lane)
            span = index // 32
            start = index % 32 == 0
            ctl = CTL_VALID | fmt_bits | (CTL_SPAN_START if start else 0)
            beats.append((ctl, a_data, b_data, block.a_scales[span] if start else 0,
                          block.b_scales[span] if start else 0))
    else:
        for index, (a_code, b_code) in enumerate(zip(block.a_codes, block.b_codes)):
            ctl = CTL_VALID | fmt_bits | (CTL_SPAN_START if index % 32 == 0 else 0)
            beats.append((ctl, a_code, b_code, 0, 0))
    return beats


def describe(block):
    text = f"fmt {block.fmt} restore {block.restore} {block.restore_bits:08x} expect {block.expect:08x}"
    if block.fmt == nm.FMT_E2M1:
        acc = block.restore_bits
        for value in nm.span_values(block.a_codes, block.b_codes, nm.FMT_E2M1, nm.FMT_E2M1,
                                    nm.SCALE_E8M0_32, block.a_scales, block.b_scales):
            after = nm.accumulate(acc, value)
            text += f"\n  {value} {acc:08x} -> {after:08x}"
            acc = after
    return text


def write_segment(rng, out, blocks, cut, log):
    """Beats of a segment. A cut segment stops in the middle of its last
    block, where the reset then lands."""
    previous = None
    lines = []
    for block_index, block in enumerate(blocks):
        beats = block_beats(block)
        if cut and block_index == len(blocks) - 1:
            beats = beats[:max(1, len(beats) // 2)]
        ctl, a_data, b_data, a_scale, b_scale = beats[0]
        ctl |= CTL_BOUNDARY
        if block.restore:
            ctl |= CTL_RESTORE
        expect = 0
        if previous is not None:
            ctl |= CTL_CHECK
            expect = previous.expect
            if log:
                log.write(describe(previous) + "\n")
        lines.append((KIND_BEAT, ctl, a_data, b_data, a_scale, b_scale, expect, block.restore_bits))
        cycles = 1
        for beat in beats[1:]:
            while rng.random() < 0.15:
                lines.append((KIND_BEAT, 0, 0, 0, 0, 0, 0, 0))
                cycles += 1
            lines.append((KIND_BEAT, *beat, 0, 0))
            cycles += 1
        while cycles < MIN_BOUNDARY_GAP:
            lines.append((KIND_BEAT, 0, 0, 0, 0, 0, 0, 0))
            cycles += 1
        previous = block
    if not cut and previous is not None:
        # Flush wavefront, then idle until the exchange is done
        lines.append((KIND_BEAT, CTL_BOUNDARY | CTL_CHECK, 0, 0, 0, 0, previous.expect, 0))
        if log:
            log.write(describe(previous) + "\n")
        lines += [(KIND_BEAT, 0, 0, 0, 0, 0, 0, 0)] * 20
    for line in lines:
        out.write(" ".join(f"{value:x}" for value in line) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=300)
    parser.add_argument("--formats", default="e2m1,int8")
    parser.add_argument("--out", required=True)
    parser.add_argument("--log", help="block listing in check order, for debugging")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    names = {"e2m1": nm.FMT_E2M1, "int8": nm.FMT_INT8}
    formats = [names[name] for name in args.formats.split(",")]
    log = open(args.log, "w", encoding="ascii") if args.log else None
    with open(args.out, "w", encoding="ascii") as out:
        remaining = args.blocks
        while remaining > 0:
            count = min(remaining, rng.randint(5, 40))
            blocks = [random_block(rng, formats) for _ in range(count)]
            cut = remaining > count and rng.random() < 0.5
            write_segment(rng, out, blocks, cut, log)
            remaining -= count
            if remaining > 0:
                out.write(f"{KIND_RESET:x} 0 0 0 0 0 0 0\n")
        out.write(f"{KIND_END:x} 0 0 0 0 0 0 0\n")
    if log:
        log.close()


if __name__ == "__main__":
    main()
