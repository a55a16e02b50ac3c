#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Depthwise convolution tiles and expected rows
# ============================================================================
"""Writes the line file read by tb_vector_dwconv. Line kinds, numbers in hex:

    L <lanes>                               lane count of the unit, first
    P <ready_percent> <out_ready_percent>   phase start
    X <cycles>                              reset that many cycles into the
                                            next phase, dropping its rows
    M <word_addr> <data>                    scratchpad word
    J <31 fields, see tile_line>            DWCONV tile
    V <row> <lanes_valid> <row_valid> <32 lane words>
                                            expected row of the last tile
    Z                                       phase end
    Q                                       end of file

Expected rows are the reference model's DWCONV sums after the elementwise
steps, as they leave the vector unit ahead of the quantizer. Every NaN is
written as the canonical NaN, and only the lanes and rows that the quantizer
keeps are compared. A unit built with fewer lanes than 32 leaves the lanes
past its count as +0.0 through its DWCONV, scale and bias lanes, and only
its GELU stage, which takes whole rows, still acts on them."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from scn_model import descriptors as desc  # noqa: E402
from scn_model import jobs  # noqa: E402
from scn_model import memory  # noqa: E402
from scn_model import numerics as nm  # noqa: E402

LANES = 32
ROWS = 32
CANONICAL_NAN = 0x7FC00000
REGION_BYTES = 0x20000
SPECIAL_F32 = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00001,
               0x00000001, 0x807FFFFF, 0x7F7FFFFF]

# Formats of the input, as VECTOR IN_FMT codes
IN_FP32 = 0
IN_MXFP8_E4M3 = 2
IN_MXFP8_E5M2 = 3
IN_MXFP4 = 4

# Jobs: input size, channels, kernel, strides, dilations, padding (top,
# bottom, left, right), format and elementwise steps
JOBS = [
    dict(name="fp32_3x3_same", ih=5, iw=7, channels=40, kh=3, kw=3, stride=(1, 1), dilation=(1, 1),
         pad=(1, 1, 1, 1), in_fmt=IN_FP32, scale=1, bias=1, relu=1, gelu=0),
    dict(name="e4m3_stride2_dilation2", ih=9, iw=8, channels=33, kh=3, kw=2, stride=(2, 2),
         dilation=(2, 2), pad=(2, 1, 1, 0), in_fmt=IN_MXFP8_E4M3, scale=0, bias=1, relu=0, gelu=1),
    dict(name="mxfp4_mixed", ih=6, iw=11, channels=20, kh=2, kw=3, stride=(1, 2), dilation=(2, 1),
         pad=(0, 2, 2, 1), in_fmt=IN_MXFP4, scale=1, bias=0, relu=0, gelu=0),
    dict(name="e5m2_stride2_wide", ih=10, iw=13, channels=64, kh=3, kw=3, stride=(2, 2),
         dilation=(1, 1), pad=(1, 0, 0, 2), in_fmt=IN_MXFP8_E5M2, scale=0, bias=0, relu=1, gelu=0),
    dict(name="fp32_specials", ih=4, iw=9, channels=7, kh=2, kw=2, stride=(1, 1), dilation=(1, 1),
         pad=(1, 0, 1, 0), in_fmt=IN_FP32, scale=0, bias=0, relu=0, gelu=0, specials=True),
    dict(name="fp32_one_by_one", ih=3, iw=3, channels=32, kh=1, kw=1, stride=(2, 1), dilation=(1, 1),
         pad=(0, 0, 0, 0), in_fmt=IN_FP32, scale=1, bias=1, relu=0, gelu=0),
    dict(name="e4m3_tall_kernel", ih=12, iw=5, channels=96, kh=5, kw=1, stride=(1, 1),
         dilation=(2, 1), pad=(4, 3, 0, 0), in_fmt=IN_MXFP8_E4M3, scale=1, bias=1, relu=1, gelu=0),
    # One kernel position and slow GELU rows, so later groups wait for their bank
    dict(name="fp32_pointwise_gelu", ih=6, iw=7, channels=32, kh=1, kw=1, stride=(1, 1),
         dilation=(1, 1), pad=(0, 0, 0, 0), in_fmt=IN_FP32, scale=0, bias=1, relu=0, gelu=1),
]


def random_f32(rng, spread, specials):
    if specials and rng.randrange(6) == 0:
        return rng.choice(SPECIAL_F32)
    biased = max(1, min(254, 127 + rng.randrange(-spread, spread + 1)))
    return (rng.randrange(2) << 31) | (biased << 23) | rng.randrange(1 << 23)


def random_code(rng, in_fmt):
    if in_fmt == IN_MXFP4:
        return rng.randrange(16)
    return rng.randrange(256)


def random_scale(rng):
    pick = rng.randrange(64)
    if pick == 0:
        return 0xFF
    if pick < 4:
        return rng.choice([0x00, 0xFE, 0x01, 0xFD])
    return 127 + rng.randrange(-6, 7)


def f32_bytes(values):
    return np.asarray(values, dtype="<u4").tobytes()


def canonical(bits):
    bits = int(bits)
    if (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF:
        return CANONICAL_NAN
    return bits


def layout(rng, job, base):
    """Byte addresses and pitches of one job's tensors inside its region."""
    cp = desc.ceil32(job["channels"])
    lane_bytes, _ = desc.out_lane_bytes(job["in_fmt"])
    pixel_bytes = cp // 32 * lane_bytes
    pixel_pitch16 = pixel_bytes // 16 + rng.randrange(2)
    row_pitch16 = job["iw"] * pixel_pitch16 + rng.randrange(3)
    image_bytes = job["ih"] * row_pitch16 * 16
    pixels = job["ih"] * job["iw"]
    scale_pitch16 = desc.ceil_div(pixels, 16) + rng.randrange(2)
    addr = base
    d = dict(opcode=desc.OP_VECTOR, subop=desc.SUBOP_DWCONV, rows=job["ih"], cols=job["iw"],
             channels=job["channels"], kh=job["kh"], kw=job["kw"], stride_h=job["stride"][0],
             stride_w=job["stride"][1], dilation_h=job["dilation"][0], dilation_w=job["dilation"][1],
             pad_top=job["pad"][0], pad_bottom=job["pad"][1], pad_left=job["pad"][2],
             pad_right=job["pad"][3], in_fmt=job["in_fmt"], out_fmt=nm.OUT_FP32,
             scale_en=job["scale"], bias_en=job["bias"], relu=job["relu"], gelu=job["gelu"])
    d["in_addr"] = addr
    d["in_pitch"] = row_pitch16 * 16
    d["in_pixel_pitch"] = pixel_pitch16 * 16
    addr += image_bytes + 16 * rng.randrange(1, 4)
    d["in_scale_addr"] = addr
    d["in_scale_pitch"] = scale_pitch16 * 16
    addr += (cp // 32) * scale_pitch16 * 16 + 16
    d["w_addr"] = addr
    addr += job["kh"] * job["kw"] * cp * 4 + 16
    d["param_a_addr"] = addr
    addr += cp * 4 + 16
    d["param_b_addr"] = addr
    addr += cp * 4 + 16
    assert addr < base + REGION_BYTES
    return d, addr


def fill(rng, spad, job, d, end):
    """Random contents of every word of the job's region."""
    specials = job.get("specials", False)
    words = (end - d["in_addr"]) // 16 + 1
    for word in range(words):
        addr = d["in_addr"] + 16 * word
        if addr < d["in_scale_addr"] and job["in_fmt"] != IN_FP32:
            data = bytes(random_code(rng, job["in_fmt"]) | random_code(rng, job["in_fmt"]) << 4
                         if job["in_fmt"] == IN_MXFP4 else random_code(rng, job["in_fmt"])
                         for _ in range(16))
        elif addr < d["in_scale_addr"]:
            data = f32_bytes([random_f32(rng, 6, specials) for _ in range(4)])
        elif addr < d["w_addr"]:
            data = bytes(random_scale(rng) for _ in range(16))
        else:
            data = f32_bytes([random_f32(rng, 3, specials) for _ in range(4)])
        spad.write(addr, data)


def expected_rows(spad, d):
    """FP32 rows [OH*OW][CP] leaving the vector unit."""
    sums = jobs.dwconv(spad, d)
    lanes = sums.shape[1]
    valid = d["channels"]
    scale = jobs.vector_params(spad, d["param_a_addr"], valid, lanes) if d["scale_en"] else None
    bias = jobs.vector_params(spad, d["param_b_addr"], valid, lanes) if d["bias_en"] else None
    return jobs.elementwise(sums, d, scale, bias)


def tile_line(d, job_id, m0, n0, m_valid, n_valid, ow):
    lane_bytes, _ = desc.out_lane_bytes(d["in_fmt"])
    run = n0 // 32
    fields = [
        0,                                         # ctx
        d["in_fmt"],
        d["in_addr"] + run * lane_bytes,           # in_addr at lane n0 of pixel (0, 0)
        d["in_pitch"] // 16,
        d["in_scale_addr"] + run * d["in_scale_pitch"],
        d["in_scale_pitch"] // 16,
        n_valid,
        m_valid,
        d["scale_en"],
        d["param_a_addr"] + 4 * n0,
        d["param_b_addr"] + 4 * n0,
        d["bias_en"],
        d["relu"],
        d["gelu"],
        job_id,
        d["rows"],
        d["cols"],
        ow,
        d["kh"],
        d["kw"],
        d["stride_h"],
        d["stride_w"],
        d["dilation_h"],
        d["dilation_w"],
        d["pad_top"],
        d["pad_left"],
        d["in_pixel_pitch"] // 16,
        m0 // ow,
        m0 % ow,
        d["w_addr"] + 4 * n0,
        desc.ceil32(d["channels"]),
    ]
    return "J " + " ".join(f"{value:x}" for value in fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=LANES)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    spad = memory.Scratchpad()
    out = [f"L {args.lanes:x}"]
    phases = [(100, 100), (60, 100), (100, 40), (35, 70), (80, 80)]
    job_id = 0x800
    for phase, (ready, out_ready) in enumerate(phases):
        out.append(f"P {ready:x} {out_ready:x}")
        for index, job in enumerate(JOBS):
            # Later phases take every other job, on fresh data
            if phase > 0 and (index + phase) % 2:
                continue
            base = REGION_BYTES * index
            # The last phase resets in the middle of every job
            if phase == len(phases) - 1:
                out.append(f"X {rng.randrange(20, 200):x}")
            d, end = layout(rng, job, base)
            fill(rng, spad, job, d, end)
            for word in range((end - base) // 16 + 1):
                data = spad.read(base + 16 * word, 16)
                out.append(f"M {(base >> 4) + word:x} {int.from_bytes(data, 'little'):032x}")
            oh, ow = desc.conv_output_size(d)
            rows = expected_rows(spad, d)
            past = int(nm.gelu_f32(np.zeros(1, dtype=np.uint32))[0]) if d["gelu"] else 0
            m_total = oh * ow
            for m0 in range(0, m_total, ROWS):
                for n0 in range(0, desc.ceil32(d["channels"]), LANES):
                    m_valid = min(ROWS, m_total - m0)
                    n_valid = min(LANES, d["channels"] - n0)
                    out.append(tile_line(d, job_id, m0, n0, m_valid, n_valid, ow))
                    job_id += 1
                    for row in range(ROWS):
                        lanes = [0] * LANES
                        if row < m_valid:
                            lanes = [canonical(bits) if lane < args.lanes else past
                                     for lane, bits in enumerate(rows[m0 + row, n0:n0 + LANES])]
                        words = " ".join(f"{bits:08x}" for bits in lanes)
                        out.append(f"V {row:x} {n_valid:x} {int(row < m_valid):x} {words}")
            # Regions are reused, so every job is a phase of its own
            out.append("Z")
    out.append("Q")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
