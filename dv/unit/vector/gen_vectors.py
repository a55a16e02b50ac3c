#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Vector epilogue stimulus and expected rows
# ============================================================================
"""Writes the line file read by tb_vector. Line kinds, numbers in hex:

    L <lanes>                               lane count of the unit, first
    F <function> <x> <expected>             function lane check, 0 exp,
                                            1 recip, 2 GELU, 3 rsqrt
    P <ready_percent> <out_ready_percent>   phase start
    M <word_addr> <data>                    scratchpad word
    R <ctx> <int> <col_scale> <bias> <relu> <gelu> <scale_addr> <bias_addr>
      <row> <last_row> <32 lane words>      input row
    O <32 lane words>                       expected output row, in order
    J <ctx> <in_fmt> <in_addr> <in_pitch16> <in_scale_addr> <cols>
      <m_valid> <scale_en> <param_a> <param_b> <bias_en> <relu> <gelu>
      <job_id> <op> <eps>                   VECTOR tile, op 1 ELEMENTWISE,
                                            2 SOFTMAX, 3 LAYERNORM
    V <row> <32 lane words>                 expected row of the last tile
    A <ctx> <op> <first_key> <keys> <m_valid> <softmax_scale> <scratch>
      <o_addr> <o_pitch16> <row> <last_row> <32 lane words>
                                            attention row, op 1 S, 2 PV,
                                            3 LAST
    B <checked> <values> <32 lane words>    expected attention row, in order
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
FUNC_RSQRT = 3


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


def rsqrt_inputs(rng):
    edges = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
             0x00000001, 0x00000002, 0x00000003, 0x80000001, 0x007FFFFF, 0x00400000, 0x00200001,
             0x7F7FFFFF, 0xBF800000, 0x00800000, 0x00800001, 0x3F800000, 0x40000000, 0x40800000,
             0x3FFFFFFF, 0x407FFFFF, 0x3E800000]
    for value in (1.0, 2.0, 3.0, 4.0, 1e-5, 1.00001, 0.25):
        edges += neighbours(f32(value))
    edges += [(rng.randrange(1, 255) << 23) | rng.randrange(1 << 23) for _ in range(400)]
    edges += [(rng.randrange(120, 135) << 23) | rng.randrange(1 << 23) for _ in range(100)]
    edges += [rng.randrange(1 << 23) for _ in range(50)]
    edges += [rng.getrandbits(32) for _ in range(50)]
    return edges


def function_lines(rng):
    lines = []
    models = ((FUNC_EXP, exp_inputs, nm.exp_f32), (FUNC_RECIP, recip_inputs, nm.recip_f32),
              (FUNC_GELU, gelu_inputs, nm.gelu_f32),
              (FUNC_RSQRT, rsqrt_inputs, nm.rsqrt_f32))
    for function, inputs, model in models:
        values = inputs(rng)
        expect = model(np.array(values, dtype=np.uint32))
        for value, result in zip(values, expect):
            lines.append(f"F {function:x} {value:x} {int(result):x}")
    return lines


def reduced(result, lanes, gelu):
    """Columns past the unit's lane count leave its column-scale and bias
    lanes as +0.0, and only the GELU stage, which takes whole rows, still
    acts on them."""
    past = int(nm.gelu_f32(np.zeros(1, dtype=np.uint32))[0]) if gelu else 0
    return [int(value) if lane < lanes else past for lane, value in enumerate(result)]


def vector_words(values):
    data = b"".join(int(v).to_bytes(4, "little") for v in values)
    return [int.from_bytes(data[16 * w:16 * w + 16], "little") for w in range(8)]


def block(rng, out, region, lanes, unread_activation=None):
    """One array block. With unread_activation set, the block has that
    activation and neither column scale nor bias, so it reads nothing."""
    int_acc = rng.randrange(2)
    col_scale = int_acc and rng.randrange(3) != 0
    bias = rng.randrange(3) != 0
    activation = rng.choice((nm.ACT_NONE, nm.ACT_RELU, nm.ACT_GELU))
    if unread_activation is not None:
        col_scale = False
        bias = 0
        activation = unread_activation
    relu = int(activation == nm.ACT_RELU)
    gelu = int(activation == nm.ACT_GELU)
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
                             activation=activation)
        result = reduced(result, lanes, gelu)
        out.append(f"R {ctx:x} {int_acc:x} {int(bool(col_scale)):x} {bias:x} {relu:x} {gelu:x} "
                   f"{scale_addr:x} {bias_addr:x} {row:x} {int(row == order[-1]):x} "
                   + " ".join(f"{v:x}" for v in raw))
        expect.append("O " + " ".join(f"{int(v):x}" for v in result))
    return region + 256, expect


# ----------------------------------------------------------------------------
# VECTOR tiles
# ----------------------------------------------------------------------------
IN_FP32 = 0
OP_ELEMENTWISE = 1
OP_SOFTMAX = 2
OP_LAYERNORM = 3
IN_FORMATS = {2: nm.FMT_E4M3, 3: nm.FMT_E5M2, 4: nm.FMT_E2M1}
VECTOR_JOB_FLAG = 0x800


def mx_input(code, fmt, scale):
    """RNE_f32(element * 2^(scale - 127)), NaN for a NaN scale or element."""
    kind, value = nm.decode_element(code, fmt)
    sign = (code >> nm.MINIFLOAT[fmt].sign_shift) & 1
    if scale == nm.E8M0_NAN or kind == nm.KIND_NAN:
        return nm.F32_CANONICAL_NAN
    if kind == nm.KIND_POS_INF:
        return nm.F32_POS_INF
    if kind == nm.KIND_NEG_INF:
        return nm.F32_NEG_INF
    return nm.round_to_f32(sign, abs(value), nm.ELEMENT_LSB_EXP[fmt] + scale - 127)


def random_scale(rng):
    pick = rng.randrange(12)
    if pick == 0:
        return rng.choice((0x00, 0x01, 0xFE, 0xFD, 0xFF))
    if pick == 1:
        return rng.randrange(256)
    return rng.randrange(110, 145)


def norm_input(rng):
    """Mostly moderate values, so that rows do not all saturate."""
    pick = rng.randrange(40)
    if pick == 0:
        return rng.choice(SPECIAL_F32)
    if pick == 1:
        return random_f32(rng, 30)
    return f32(rng.uniform(-1.0, 1.0) * 2.0 ** rng.randrange(-6, 6))


def random_eps(rng):
    pick = rng.randrange(6)
    if pick == 0:
        return 0
    if pick == 1:
        return random_f32(rng, 20) & 0x7FFFFFFF
    return f32(rng.choice((1e-5, 1e-6, 1e-12, 0.25)))


def vector_tile(rng, out, region, job, lanes, op=OP_ELEMENTWISE):
    in_fmt = rng.choice((IN_FP32, IN_FP32, 2, 3, 4))
    if op != OP_ELEMENTWISE:
        in_fmt = rng.choice((IN_FP32, IN_FP32, IN_FP32, 2, 3, 4))
    m_valid = rng.choice((32, rng.randrange(1, 33)))
    cols = rng.choice((32, rng.randrange(1, 33)))
    words = {IN_FP32: 8, 2: 2, 3: 2, 4: 1}[in_fmt]
    pitch16 = words + rng.randrange(3)
    in_addr = region
    scale_addr = in_addr + 32 * pitch16 * 16
    param_a = scale_addr + 32
    param_b = param_a + 128
    scale_en = rng.randrange(2)
    bias_en = rng.randrange(2)
    activation = rng.choice((nm.ACT_NONE, nm.ACT_RELU, nm.ACT_GELU))
    ctx = rng.randrange(8)
    eps = random_eps(rng)
    scales = [random_f32(rng, 20) for _ in range(LANES)]
    biases = [random_f32(rng, 20) for _ in range(LANES)]
    for word, data in enumerate(vector_words(scales)):
        out.append(f"M {param_a // 16 + word:x} {data:032x}")
    for word, data in enumerate(vector_words(biases)):
        out.append(f"M {param_b // 16 + word:x} {data:032x}")
    row_scales = [random_scale(rng) for _ in range(32)]
    if op != OP_ELEMENTWISE:
        # Scales near one, so that few rows are all NaN or one-hot
        row_scales = [rng.randrange(118, 129) if rng.randrange(8) else scale
                      for scale in row_scales]
    if in_fmt != IN_FP32:
        run = bytes(row_scales)
        out.append(f"M {scale_addr // 16:x} {int.from_bytes(run[:16], 'little'):032x}")
        out.append(f"M {scale_addr // 16 + 1:x} {int.from_bytes(run[16:], 'little'):032x}")
    expect = []
    for row in range(32):
        if in_fmt == IN_FP32:
            draw = random_f32 if op == OP_ELEMENTWISE else lambda rng, _: norm_input(rng)
            raw = [draw(rng, 30) for _ in range(LANES)]
            data = b"".join(v.to_bytes(4, "little") for v in raw)
            values = raw
        else:
            fmt = IN_FORMATS[in_fmt]
            bits = 8 if fmt != nm.FMT_E2M1 else 4
            codes = [rng.getrandbits(bits) for _ in range(LANES)]
            if fmt == nm.FMT_E2M1:
                data = bytes((codes[2 * i] | (codes[2 * i + 1] << 4)) for i in range(16))
            else:
                data = bytes(codes)
            values = [mx_input(code, fmt, row_scales[row]) for code in codes]
        if row < m_valid:
            for word in range(words):
                out.append(f"M {in_addr // 16 + row * pitch16 + word:x} "
                           f"{int.from_bytes(data[16 * word:16 * word + 16], 'little'):032x}")
        # The tile reader passes the columns past the lane count on as +0.0,
        # so SOFTMAX and LAYERNORM still run over COLS columns
        x = [value if (lane < cols and lane < lanes and row < m_valid) else 0
             for lane, value in enumerate(values)]
        x = np.array(x, dtype=np.uint32)
        if op == OP_SOFTMAX:
            result = nm.softmax_row(x, cols)
        elif op == OP_LAYERNORM:
            # Lanes past COLS are dropped by the write-back. The epilogue
            # still applies the full gamma and beta words to their +0.0.
            result = nm.layernorm_row(x, cols, np.array(scales, dtype=np.uint32),
                                      np.array(biases, dtype=np.uint32), np.uint32(eps))
            padded = nm.add_f32(nm.mul_f32(np.zeros(LANES, dtype=np.uint32),
                                           np.array(scales, dtype=np.uint32)),
                                np.array(biases, dtype=np.uint32))
            result = np.where(np.arange(LANES) < cols, result, padded)
        else:
            if scale_en:
                x = nm.mul_f32(x, np.array(scales, dtype=np.uint32))
            result = nm.epilogue(x, False, bias_bits=biases if bias_en else None,
                                 activation=activation)
        result = reduced(result, lanes, op == OP_ELEMENTWISE and activation == nm.ACT_GELU)
        expect.append(f"V {row:x} " + " ".join(f"{int(v):x}" for v in result))
    out.append(f"J {ctx:x} {in_fmt:x} {in_addr:x} {pitch16:x} {scale_addr:x} {cols:x} {m_valid:x} "
               f"{scale_en:x} {param_a:x} {param_b:x} {bias_en:x} "
               f"{int(activation == nm.ACT_RELU):x} {int(activation == nm.ACT_GELU):x} "
               f"{VECTOR_JOB_FLAG | job:x} {op:x} {eps:x}")
    out += expect
    return param_b + 128


# ----------------------------------------------------------------------------
# Attention epilogues
# ----------------------------------------------------------------------------
EPI_ATTN_S = 1
EPI_ATTN_PV = 2
EPI_ATTN_LAST = 3


def score_value(rng, spread):
    """Scores near a common level, with some infinities and NaNs."""
    pick = rng.randrange(60)
    if pick == 0:
        return rng.choice((nm.F32_NEG_INF, nm.F32_POS_INF, nm.F32_CANONICAL_NAN, 0x80000000,
                           0x00000001))
    if pick == 1:
        return random_f32(rng, 30)
    return f32(rng.gauss(0.0, spread))


def running_values(rng):
    """A running maximum, sum and rescale factor as an earlier tile leaves them."""
    pick = rng.randrange(24)
    if pick == 0:
        return nm.F32_NEG_INF, 0, 0
    if pick == 1:
        return random_f32(rng, 20), random_f32(rng, 20) & 0x7FFFFFFF, random_f32(rng, 20)
    level = f32(rng.gauss(0.0, 4.0))
    total = f32(rng.uniform(1.0, 200.0))
    rescale = f32(rng.uniform(0.0, 1.0))
    return level, total, rescale


def values_word(values):
    data = b"".join(int(v).to_bytes(4, "little") for v in list(values) + [0])
    return int.from_bytes(data, "little")


def attention_block(rng, out, region, op, first_key, unread_lead=False):
    """One S, PV or LAST block. Returns the next free region and its lines.
    With unread_lead set, the block is sent from its last row up and its
    first 24 rows lie past m_valid, so they read nothing."""
    ctx = rng.randrange(8)
    keys = rng.choice((32, rng.randrange(1, 33)))
    m_valid = rng.choice((32, rng.randrange(1, 33)))
    if unread_lead:
        m_valid = rng.randrange(1, 9)
    scale = f32(rng.choice((0.125, 0.08838835, 1.0, rng.uniform(0.01, 2.0))))
    if rng.randrange(12) == 0:
        scale = random_f32(rng, 10)
    spread = rng.choice((0.5, 4.0, 20.0))
    scratch = region
    o_pitch16 = rng.choice((8, 16, 32))
    o_addr = scratch + 0x800 + 128 * rng.randrange(o_pitch16 // 8)
    expect = []
    order = list(range(ROWS)) if rng.random() < 0.5 else list(range(ROWS - 1, -1, -1))
    if unread_lead:
        order = list(range(ROWS - 1, -1, -1))
    for row in order:
        kept = row < m_valid
        if op == EPI_ATTN_S:
            scores = [score_value(rng, spread) if lane < keys else rng.getrandbits(32)
                      for lane in range(LANES)]
            m_old, s_old, c_old = running_values(rng)
            if first_key:
                m_old, s_old = nm.F32_NEG_INF, 0
            elif kept:
                out.append(f"M {(scratch + 0x600) // 16 + row:x} "
                           f"{values_word((m_old, s_old, c_old)):032x}")
            m_new, s_new, e, c = nm.softmax_online_step(
                np.uint32(m_old), np.uint32(s_old), np.array(scores, dtype=np.uint32), keys,
                np.uint32(scale))
            raw = scores
            result = [int(v) for v in e]
            values = values_word((int(m_new), int(s_new), int(c)))
        else:
            raw = [f32(rng.gauss(0.0, 3.0)) if rng.randrange(40) else random_f32(rng, 30)
                   for _ in range(LANES)]
            m_old, s_old, c_old = running_values(rng)
            o_row = [f32(rng.gauss(0.0, 3.0)) if rng.randrange(40) else random_f32(rng, 30)
                     for _ in range(LANES)]
            if first_key:
                o_row = [0] * LANES
            if kept:
                out.append(f"M {(scratch + 0x600) // 16 + row:x} "
                           f"{values_word((m_old, s_old, c_old)):032x}")
                if not first_key:
                    for word, data in enumerate(vector_words(o_row)):
                        out.append(f"M {o_addr // 16 + row * o_pitch16 + word:x} {data:032x}")
            o_new = nm.attention_rescale(np.array(o_row, dtype=np.uint32), np.uint32(c_old),
                                         np.array(raw, dtype=np.uint32))
            if op == EPI_ATTN_LAST:
                o_new = nm.attention_finalize(o_new, np.uint32(s_old))
            result = [int(v) for v in o_new]
            values = 0
        out.append(f"A {ctx:x} {op:x} {int(first_key):x} {keys:x} {m_valid:x} {scale:x} "
                   f"{scratch:x} {o_addr:x} {o_pitch16:x} {row:x} {int(row == order[-1]):x} "
                   + " ".join(f"{v:x}" for v in raw))
        expect.append(f"B {int(kept):x} {values:x} " + " ".join(f"{v:x}" for v in result))
    return scratch + 0x800 + 128 * 32 * 4, expect


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=LANES)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = [f"L {args.lanes:x}"] + function_lines(rng)
    region = 0
    job = 0
    phases = ((100, 100, 6, 0, (OP_ELEMENTWISE,)), (60, 80, 8, 0, (OP_ELEMENTWISE,)),
              (30, 50, 6, 0, (OP_ELEMENTWISE,)), (90, 100, 8, 0, (OP_ELEMENTWISE,)),
              (100, 100, 0, 6, (OP_ELEMENTWISE,)), (100, 100, 6, 6, (OP_ELEMENTWISE,)),
              (50, 70, 6, 8, (OP_ELEMENTWISE,)), (100, 100, 0, 6, (OP_SOFTMAX, OP_LAYERNORM)),
              (100, 100, 4, 8, (OP_SOFTMAX, OP_LAYERNORM, OP_ELEMENTWISE)),
              (40, 60, 4, 8, (OP_SOFTMAX, OP_LAYERNORM, OP_ELEMENTWISE)))
    # Attention phases, alone and mixed with epilogue blocks and tiles
    phases += ((100, 100, 0, 0, (), 6), (100, 100, 3, 0, (OP_ELEMENTWISE,), 6),
               (50, 70, 3, 3, (OP_SOFTMAX, OP_ELEMENTWISE), 8), (30, 40, 2, 2, (OP_LAYERNORM,), 6))
    for ready, out_ready, blocks, tiles, ops, *attention in phases:
        lines.append(f"P {ready:x} {out_ready:x}")
        expect = []
        kinds = ["block"] * blocks + ["attention"] * (attention[0] if attention else 0)
        rng.shuffle(kinds)
        for kind in kinds:
            if kind == "block":
                region, block_expect = block(rng, lines, region, args.lanes)
            else:
                op = rng.choice((EPI_ATTN_S, EPI_ATTN_S, EPI_ATTN_PV, EPI_ATTN_LAST))
                region, block_expect = attention_block(rng, lines, region, op,
                                                       rng.randrange(3) == 0)
            expect += block_expect
        for _ in range(tiles):
            job += 1
            region = vector_tile(rng, lines, region, job, args.lanes, rng.choice(ops))
        lines += expect
        lines.append("Z")

    # Blocks that each enter an idle unit, with every lane ready and no read,
    # whose first row has the latency of the interface specification. Each
    # kind follows a block of the other path and one of its own.
    unread = [("block", nm.ACT_RELU), ("block", nm.ACT_GELU), ("attention", EPI_ATTN_S),
              ("attention", EPI_ATTN_PV), ("attention", EPI_ATTN_LAST), ("block", nm.ACT_NONE),
              ("attention", EPI_ATTN_PV), ("block", nm.ACT_GELU), ("block", nm.ACT_RELU),
              ("attention", EPI_ATTN_LAST), ("attention", EPI_ATTN_S)]
    for kind, choice in unread:
        lines.append("P 64 64")
        if kind == "block":
            region, block_expect = block(rng, lines, region, args.lanes, choice)
        else:
            # An S row of the first key tile reads no running values
            region, block_expect = attention_block(rng, lines, region, choice,
                                                   choice == EPI_ATTN_S, choice != EPI_ATTN_S)
        lines += block_expect
        lines.append("Z")
    lines.append("Q")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    with np.errstate(all="ignore"):
        main()
