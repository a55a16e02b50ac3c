#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Vector epilogue stimulus and expected rows
# ============================================================================
"""Writes the line file read by tb_vector. Line kinds, numbers in hex:

    F <function> <x> <expected>             function lane check, 0 exp,
                                            1 recip, 2 GELU
    P <ready_percent> <out_ready_percent>   phase start
    M <word_addr> <data>                    scratchpad word
    R <ctx> <int> <col_scale> <bias> <relu> <scale_addr> <bias_addr> <row>
      <last_row> <32 lane words>            input row
    O <32 lane words>                       expected output row, in order
    Z                                       phase end
    Q                                       end of file"""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from scn_model import numerics as nm  # noqa: E402

LANES = 32
ROWS = 32
SPECIAL_F32 = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00001,
               0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000]
SPECIAL_INT = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x1000001, -0x1000003, 0xFFFFFF, 0x2000001]


def random_f32(rng, spread):
    pick = rng.randrange(20)
    if pick == 0:
        return rng.choice(SPECIAL_F32)
    if pick == 1:
        return rng.getrandbits(32)
    if pick == 2:
        return (rng.randrange(2) << 31) | rng.randrange(1 << 23)
    biased = max(1, min(254, 127 + rng.randrange(-spread, spread + 1)))
    return (rng.randrange(2) << 31) | (biased << 23) | rng.randrange(1 << 23)


def random_int(rng):
    pick = rng.randrange(8)
    if pick == 0:
        return rng.choice(SPECIAL_INT)
    if pick == 1:
        return rng.randrange(-(1 << 31), 1 << 31)
    return rng.randrange(-(1 << rng.randrange(1, 31)), 1 << rng.randrange(1, 31))


# ----------------------------------------------------------------------------
# Function lanes
# ----------------------------------------------------------------------------
FUNC_EXP = 0
FUNC_RECIP = 1
FUNC_GELU = 2


def f32(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def neighbours(bits):
    """The value and its two FP32 neighbours of the same sign."""
    sign = bits & 0x80000000
    magnitude = bits & 0x7FFFFFFF
    return [sign | max(0, magnitude - 1), bits, sign | min(0x7F800000, magnitude + 1)]


def exp_inputs(rng):
    edges = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x7F800000, 0xFF800000,
             0x7FC00000, 0xFFA00001, 0x7F7FFFFF, 0xFF7FFFFF]
    for value in (89.0, -104.0, 88.72283, -87.33654, -103.27893, -100.0, -149.0 * 0.6931472,
                  1.0, -1.0, 0.5, 0.010830424, -0.010830424, 0.02165222168):
        edges += neighbours(f32(value))
    edges += [f32(rng.uniform(-104.0, 89.0)) for _ in range(400)]
    edges += [f32(rng.uniform(-1.0, 1.0)) for _ in range(100)]
    edges += [rng.getrandbits(32) for _ in range(100)]
    return edges


def recip_inputs(rng):
    edges = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
             0x00000001, 0x80000001, 0x007FFFFF, 0x00400000, 0x00200001, 0x7F7FFFFF, 0xFF7FFFFF,
             0x7E800000, 0x7E800001, 0x7F000000, 0x00800000, 0x3F800000, 0xBF800000, 0x3FFFFFFF]
    edges += [(rng.randrange(2) << 31) | (rng.randrange(1, 255) << 23) | rng.randrange(1 << 23)
              for _ in range(400)]
    edges += [(rng.randrange(2) << 31) | rng.randrange(1 << 23) for _ in range(50)]
    edges += [(rng.randrange(2) << 31) | (rng.randrange(250, 255) << 23) | rng.randrange(1 << 23)
              for _ in range(50)]
    return edges


def gelu_inputs(rng):
    edges = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00001,
             0x00000001, 0x80000001, 0x7F7FFFFF, 0xFF7FFFFF]
    for value in (-10.06, -10.0, -3.0, -1.0, 1.0, 3.0, 10.0, 20.0, -20.0):
        edges += neighbours(f32(value))
    edges += [f32(rng.uniform(-12.0, 12.0)) for _ in range(400)]
    edges += [f32(rng.uniform(-3.0, -1.0)) for _ in range(100)]
    edges += [rng.getrandbits(32) for _ in range(100)]
    return edges


def function_lines(rng):
    lines = []
    models = ((FUNC_EXP, exp_inputs, nm.exp_f32), (FUNC_RECIP, recip_inputs, nm.recip_f32),
              (FUNC_GELU, gelu_inputs, nm.gelu_f32))
    for function, inputs, model in models:
        values = inputs(rng)
        expect = model(np.array(values, dtype=np.uint32))
        for value, result in zip(values, expect):
            lines.append(f"F {function:x} {value:x} {int(result):x}")
    return lines


def vector_words(values):
    data = b"".join(int(v).to_bytes(4, "little") for v in values)
    return [int.from_bytes(data[16 * w:16 * w + 16], "little") for w in range(8)]


def block(rng, out, region):
    int_acc = rng.randrange(2)
    col_scale = int_acc and rng.randrange(3) != 0
    bias = rng.randrange(3) != 0
    relu = rng.randrange(2)
    ctx = rng.randrange(8)
    scale_addr = region
    bias_addr = region + 128
    scales = [random_f32(rng, 40) for _ in range(LANES)]
    if rng.randrange(4) == 0:
        # Scales that push products past the range or into subnormals
        scales = [random_f32(rng, 140) for _ in range(LANES)]
    biases = [random_f32(rng, 30) for _ in range(LANES)]
    for word, data in enumerate(vector_words(scales)):
        out.append(f"M {scale_addr // 16 + word:x} {data:032x}")
    for word, data in enumerate(vector_words(biases)):
        out.append(f"M {bias_addr // 16 + word:x} {data:032x}")
    expect = []
    # The array drains a block from its last row up; both orders are sent
    order = list(range(ROWS)) if rng.random() < 0.5 else list(range(ROWS - 1, -1, -1))
    for row in order:
        if int_acc:
            acc = [random_int(rng) for _ in range(LANES)]
            raw = [value & 0xFFFFFFFF for value in acc]
        else:
            raw = [random_f32(rng, 30) for _ in range(LANES)]
            acc = raw
        result = nm.epilogue(acc, bool(int_acc),
                             col_scale_bits=scales if col_scale else None,
                             bias_bits=biases if bias else None,
                             activation=nm.ACT_RELU if relu else nm.ACT_NONE)
        out.append(f"R {ctx:x} {int_acc:x} {int(bool(col_scale)):x} {bias:x} {relu:x} "
                   f"{scale_addr:x} {bias_addr:x} {row:x} {int(row == order[-1]):x} "
                   + " ".join(f"{v:x}" for v in raw))
        expect.append("O " + " ".join(f"{int(v):x}" for v in result))
    return region + 256, expect


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = function_lines(rng)
    region = 0
    for ready, out_ready, blocks in ((100, 100, 6), (60, 80, 8), (30, 50, 6), (90, 100, 8)):
        lines.append(f"P {ready:x} {out_ready:x}")
        expect = []
        for _ in range(blocks):
            region, block_expect = block(rng, lines, region)
            expect += block_expect
        lines += expect
        lines.append("Z")
    lines.append("Q")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    with np.errstate(all="ignore"):
        main()
