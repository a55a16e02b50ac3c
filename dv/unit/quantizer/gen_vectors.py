#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Quantizer and write-back stimulus and expected writes
# ============================================================================
"""Writes the line file read by tb_quantizer. Line kinds:

    P <abort> <ready_percent> <abort_cycles>   phase start
    E <ctx> <epoch>                            current epoch of a context
    R <stream> <ctx> <epoch> <hp> <job> <last_block> <out_fmt> <m_valid>
      <n_valid> <out_addr> <out_pitch16> <out_scale_addr>
      <out_scale_pitch16> <row> <last_row> <attn_op> <scratch_addr>
      <row values word> <32 lane words>
                                               one input row, with the word
                                               driven on vec_quant_values
    W <word_addr> <data>                       expected 16-byte write
    D <ctx> <job>                              expected block completion
    S <ctx>                                    expected save acknowledge
    X <lo> <hi>                                word range an aborted phase may write
    C <ctx> <epoch> <writes>                   new epoch of a context, set once that
                                               many of its words are written and
                                               one of its requests waits
    O <word_addr> <data>                       write that may be missing, of the
                                               context whose epoch changes
    d <ctx> <job>, s <ctx>                     completion or acknowledge that may
                                               be missing, of that context
    Z                                          phase end
    Q                                          end of file

Every number is hexadecimal."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from scn_model import numerics as nm  # noqa: E402

LANES = 32
ROWS = 32
MX_FORMATS = (nm.OUT_MXFP8_E4M3, nm.OUT_MXFP8_E5M2, nm.OUT_MXFP4)
SCALED_FORMATS = MX_FORMATS + (nm.OUT_E2M1_E4M3,)
TESTED_FORMATS = (nm.OUT_FP32, nm.OUT_INT8) + SCALED_FORMATS
ELEMENT_BYTES_X2 = {nm.OUT_FP32: 8, nm.OUT_INT8: 2, nm.OUT_MXFP8_E4M3: 2,
                    nm.OUT_MXFP8_E5M2: 2, nm.OUT_MXFP4: 1, nm.OUT_E2M1_E4M3: 1}
ABORT_BASE = 0xC0000

# Attention S rows: epilogue op code, and the scratch area layout of the
# ATTN descriptor (P rows of 32 bytes, P scales, row values words)
EPI_GEMM = 0
EPI_ATTN_S = 1
SCRATCH_P_SCALES = 0x400
SCRATCH_VALUES = 0x600
SCRATCH_BYTES = 0x800
F32_NEG_INF = 0xFF800000


# ----------------------------------------------------------------------------
# Row values
# ----------------------------------------------------------------------------
def f32_bits(sign, biased, mantissa):
    return (sign << 31) | (biased << 23) | mantissa


def row_values(rng, style):
    if style == "zero":
        return [rng.choice((0, 0x80000000)) for _ in range(LANES)]
    if style == "nan":
        values = row_values(rng, "normal")
        values[rng.randrange(LANES)] = rng.choice((0x7FC00000, 0xFFA00001, 0x7F800001))
        return values
    if style == "inf":
        values = row_values(rng, "normal")
        values[rng.randrange(LANES)] = rng.choice((0x7F800000, 0xFF800000))
        return values
    if style == "subnormal":
        return [f32_bits(rng.randrange(2), 0, rng.randrange(1 << rng.randrange(1, 24)))
                for _ in range(LANES)]
    if style == "tie":
        # Few significant bits put many lanes on rounding midpoints
        base = rng.randrange(100, 150)
        return [f32_bits(rng.randrange(2), base - rng.randrange(6),
                         rng.randrange(16) << 19) for _ in range(LANES)]
    if style == "saturate":
        base = rng.randrange(60, 190)
        values = [f32_bits(rng.randrange(2), base - rng.randrange(4), rng.randrange(1 << 23))
                  for _ in range(LANES)]
        values[rng.randrange(LANES)] = f32_bits(rng.randrange(2), base, 0x7F0000 | rng.randrange(1 << 16))
        return values
    if style == "tiny":
        # Half blocks near the smallest nonzero E4M3 scale, amax/6 about 2^-10
        base = rng.randrange(112, 121)
        return [f32_bits(rng.randrange(2), base - rng.randrange(3), rng.randrange(1 << 23))
                for _ in range(LANES)]
    if style == "halves":
        # Halves of very different magnitude, one of them possibly special
        low = rng.randrange(60, 190)
        high = rng.randrange(60, 190)
        values = [f32_bits(rng.randrange(2), (low if lane < 16 else high) - rng.randrange(8),
                           rng.randrange(1 << 23)) for lane in range(LANES)]
        if rng.randrange(3) == 0:
            values[rng.randrange(16) + 16 * rng.randrange(2)] = rng.choice(
                (0x7F800000, 0xFF800000, 0x7FC00000))
        return values
    if style == "wide":
        return [f32_bits(rng.randrange(2), rng.randrange(0, 255), rng.randrange(1 << 23))
                for _ in range(LANES)]
    if style == "int":
        return [nm.f32_to_bits(np.float32(rng.randrange(-300, 300) / rng.choice((1, 2, 4, 8))))
                for _ in range(LANES)]
    base = rng.randrange(90, 165)
    return [f32_bits(rng.randrange(2), base - rng.randrange(12), rng.randrange(1 << 23))
            for _ in range(LANES)]


STYLES = ["normal"] * 6 + ["zero", "nan", "inf", "subnormal", "tie", "tie", "saturate",
                           "wide", "int", "int", "tiny", "halves", "halves"]


# ----------------------------------------------------------------------------
# Independent check of the reference with ml-dtypes
# ----------------------------------------------------------------------------
def e4m3_recip_check():
    """The reciprocal table against float64 division of ml-dtypes decodes."""
    import ml_dtypes

    for code in range(1, 0x7F):
        value = float(np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)[0])
        expect = np.float32(1.0 / value)
        assert nm.E4M3_RECIP_TABLE_F32[code] == expect, code
    assert nm.E4M3_RECIP_TABLE_F32[0] == 0


def check_half_with_ml_dtypes(values, codes, scale):
    """Format 5 half block: scale by float32 NumPy and ml-dtypes rounding."""
    import ml_dtypes

    x = nm.as_f32(np.array(values, dtype=np.uint32))
    if not np.all(np.isfinite(x)):
        assert scale == 0x7F and all(code == 0 for code in codes)
        return
    with np.errstate(all="ignore"):
        f = np.max(np.abs(x)) * np.float32(1.0 / 6.0)
    expect_scale = int(np.array([min(f, np.float32(448.0))], dtype=ml_dtypes.float8_e4m3fn)
                       .view(np.uint8)[0])
    assert expect_scale == scale, (scale, expect_scale)
    inverse = nm.E4M3_RECIP_TABLE_F32[scale]
    with np.errstate(all="ignore"):
        scaled = np.clip(x * inverse, np.float32(-6.0), np.float32(6.0))
    reference = np.array(scaled, dtype=ml_dtypes.float4_e2m1fn).view(np.uint8) & 0xF
    for lane, code in enumerate(codes):
        assert int(reference[lane]) == code, (lane, hex(values[lane]), code, int(reference[lane]))


def check_with_ml_dtypes(values, out_fmt, codes, scales):
    import ml_dtypes

    if out_fmt == nm.OUT_E2M1_E4M3:
        check_half_with_ml_dtypes(values[:16], codes[:16], scales[0])
        check_half_with_ml_dtypes(values[16:], codes[16:], scales[1])
        return
    if out_fmt not in MX_FORMATS:
        return
    x = nm.as_f32(np.array(values, dtype=np.uint32)).astype(np.float64)
    if not np.all(np.isfinite(x)):
        assert scales[0] == 0xFF and all(code == 0 for code in codes)
        return
    amax = np.max(np.abs(x))
    emax = {nm.OUT_MXFP8_E4M3: 8, nm.OUT_MXFP8_E5M2: 15, nm.OUT_MXFP4: 2}[out_fmt]
    shared = -127 if amax == 0 else max(-127, min(127, int(np.frexp(amax)[1]) - 1 - emax))
    assert scales[0] == shared + 127
    dtype, largest = {
        nm.OUT_MXFP8_E4M3: (ml_dtypes.float8_e4m3fn, 448.0),
        nm.OUT_MXFP8_E5M2: (ml_dtypes.float8_e5m2, 57344.0),
        nm.OUT_MXFP4: (ml_dtypes.float4_e2m1fn, 6.0),
    }[out_fmt]
    scaled = np.clip(np.ldexp(x, -shared), -largest, largest)
    reference = np.array(scaled, dtype=dtype)
    bits = reference.view(np.uint8)
    for lane, code in enumerate(codes):
        expect = int(bits[lane])
        if out_fmt == nm.OUT_MXFP4:
            expect &= 0xF
        assert expect == code, (lane, hex(values[lane]), out_fmt, code, expect)


# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
class Writer:
    def __init__(self, handle):
        self.handle = handle
        self.expect_lines = []
        self.optional = False

    def line(self, text):
        if self.optional and text[:2] in ("D ", "S "):
            text = text[0].lower() + text[1:]
        self.handle.write(text + "\n")

    def word(self, word_addr, data):
        kind = "O" if self.optional else "W"
        self.expect_lines.append(f"{kind} {word_addr:x} {int.from_bytes(data, 'little'):032x}")

    def flush_expect(self):
        for text in self.expect_lines:
            self.line(text)
        self.expect_lines = []


def epilogue_block(rng, writer, region, ctx, epoch, stale, job, out_fmt, checked):
    m_valid = rng.choice((32, 32, rng.randrange(1, 33)))
    n_valid = rng.choice((32, 32, rng.randrange(1, 33)))
    row_bytes = 16 * ELEMENT_BYTES_X2[out_fmt]
    pitch16 = row_bytes // 16 + rng.randrange(3)
    out_addr = region
    out_scale_addr = region + ROWS * pitch16 * 16
    scale_pitch16 = 2 + rng.randrange(3)
    last_block = rng.randrange(2)
    scales = []
    scales_high = []
    for row in range(ROWS):
        style = rng.choice(STYLES)
        if out_fmt == nm.OUT_INT8 and rng.randrange(2):
            style = "int"
        values = row_values(rng, style)
        masked = [value if lane < n_valid else 0 for lane, value in enumerate(values)]
        codes, row_scales = nm.quantize_row(masked, out_fmt)
        check_with_ml_dtypes(masked, out_fmt, codes, row_scales)
        data = nm.pack_elements(codes, out_fmt)
        scales.append(row_scales[0] if (row_scales and row < m_valid) else 0)
        scales_high.append(row_scales[1] if (len(row_scales) > 1 and row < m_valid) else 0)
        if checked and not stale and row < m_valid:
            for word in range(len(data) // 16):
                writer.word(out_addr // 16 + row * pitch16 + word, data[16 * word:16 * word + 16])
        writer.line(f"R 0 {ctx:x} {epoch:x} {rng.randrange(2):x} {job:x} {last_block:x} {out_fmt:x} "
                    f"{m_valid:x} {n_valid:x} {out_addr:x} {pitch16:x} {out_scale_addr:x} "
                    f"{scale_pitch16:x} {row:x} {int(row == ROWS - 1):x} "
                    f"{other_attn_fields(rng)} " + " ".join(f"{v:x}" for v in values))
    if checked and not stale and out_fmt in SCALED_FORMATS:
        run = bytes(scales)
        writer.word(out_scale_addr // 16, run[:16])
        writer.word(out_scale_addr // 16 + 1, run[16:])
    if checked and not stale and out_fmt == nm.OUT_E2M1_E4M3:
        run = bytes(scales_high)
        writer.word(out_scale_addr // 16 + scale_pitch16, run[:16])
        writer.word(out_scale_addr // 16 + scale_pitch16 + 1, run[16:])
    if checked and not stale:
        writer.line(f"D {ctx:x} {job:x}")
    return out_scale_addr + 16 * (scale_pitch16 + 2) + 16 * rng.randrange(4)


def save_block(rng, writer, region, ctx, epoch, stale, checked):
    """A save row is written as raw bits at 128 bytes per row from out_addr.
    Its format, shape, pitch, scale and attention fields are random, because
    the write-back must ignore every one of them."""
    out_fmt = rng.choice(TESTED_FORMATS)
    m_valid = rng.choice((32, rng.randrange(1, 33)))
    n_valid = rng.choice((32, rng.randrange(1, 33)))
    pitch16 = rng.randrange(1, 12)
    scale_addr = rng.randrange(1 << 16) << 4
    scale_pitch16 = rng.randrange(1, 4)
    for row in range(ROWS):
        values = [rng.getrandbits(32) for _ in range(LANES)]
        if rng.randrange(4) == 0:
            values[rng.randrange(LANES)] = 0x7FA00001
        data = b"".join(v.to_bytes(4, "little") for v in values)
        if checked and not stale:
            for word in range(8):
                writer.word(region // 16 + row * 8 + word, data[16 * word:16 * word + 16])
        writer.line(f"R 1 {ctx:x} {epoch:x} {rng.randrange(2):x} 0 0 {out_fmt:x} {m_valid:x} "
                    f"{n_valid:x} {region:x} {pitch16:x} {scale_addr:x} {scale_pitch16:x} "
                    f"{row:x} {int(row == ROWS - 1):x} {save_attn_fields(rng)} "
                    + " ".join(f"{v:x}" for v in values))
    if checked and not stale:
        writer.line(f"S {ctx:x}")
    return region + ROWS * 128


def save_attn_fields(rng):
    """Attention fields of a save row, an S row op at times, whose row values
    word must not be written."""
    return f"{rng.choice((EPI_GEMM, EPI_ATTN_S)):x} {rng.randrange(1 << 16) << 4:x} " \
           f"{rng.getrandbits(128):x}"


def other_attn_fields(rng):
    """Op, scratch address and a row values word of a row that is not an
    attention S row. The word is random, so a write of it would be caught."""
    return f"{EPI_GEMM:x} {rng.randrange(1 << 16) << 4:x} {rng.getrandbits(128):x}"


def attention_scores(rng, rows):
    """Raw S tile, mostly moderate scores with some far apart or special."""
    scores = np.zeros((rows, LANES), dtype=np.uint32)
    for row in range(rows):
        spread = rng.choice((3, 3, 6, 12))
        base = rng.randrange(118, 136)
        for lane in range(LANES):
            scores[row, lane] = f32_bits(rng.randrange(2), base - rng.randrange(spread),
                                         rng.randrange(1 << 23))
        if rng.randrange(8) == 0:
            scores[row, rng.randrange(LANES)] = rng.choice((0x7F800000, F32_NEG_INF, 0x7FC00000))
    return scores


def attention_block(rng, writer, region, ctx, epoch, stale, job, checked):
    """One S block of an ATTN job. Its rows carry P = exp(S - m_new) and the
    row values word (running maximum, running sum and rescale factor) from
    the reference model's online softmax step. The write-back stores P in
    MXFP8 E4M3 at the head of the scratch area, its scales at 0x400 and the
    row values word of each row below m_valid at 0x600 + 16 * row."""
    m_valid = rng.choice((32, 32, rng.randrange(1, 33)))
    keys = rng.choice((32, rng.randrange(1, 33)))
    scratch = region
    first_key = rng.randrange(3) == 0
    if first_key:
        m_old = np.full(ROWS, F32_NEG_INF, dtype=np.uint32)
        s_old = np.zeros(ROWS, dtype=np.uint32)
    else:
        m_old = np.array([f32_bits(rng.randrange(2), rng.randrange(120, 134), rng.randrange(1 << 23))
                          for _ in range(ROWS)], dtype=np.uint32)
        s_old = np.array([f32_bits(0, rng.randrange(127, 133), rng.randrange(1 << 23))
                          for _ in range(ROWS)], dtype=np.uint32)
    score_scale = nm.f32_to_bits(np.float32(rng.choice((0.125, 0.0883883, 1.0, 0.25))))
    m_new, s_new, p, rescale = nm.softmax_online_step(m_old, s_old, attention_scores(rng, ROWS),
                                                      keys, score_scale)
    scales = []
    last_block = rng.randrange(2)
    for row in range(ROWS):
        values = [int(bits) for bits in p[row]]
        masked = [value if lane < keys else 0 for lane, value in enumerate(values)]
        codes, row_scales = nm.quantize_row(masked, nm.OUT_MXFP8_E4M3)
        check_with_ml_dtypes(masked, nm.OUT_MXFP8_E4M3, codes, row_scales)
        data = nm.pack_elements(codes, nm.OUT_MXFP8_E4M3)
        scales.append(row_scales[0] if row < m_valid else 0)
        word = int(m_new[row]) | int(s_new[row]) << 32 | int(rescale[row]) << 64
        if checked and not stale and row < m_valid:
            writer.word(scratch // 16 + 2 * row, data[:16])
            writer.word(scratch // 16 + 2 * row + 1, data[16:])
            writer.word((scratch + SCRATCH_VALUES) // 16 + row, word.to_bytes(16, "little"))
        if row >= m_valid:
            # Rows past m_valid write nothing, whatever their word holds
            word = rng.getrandbits(128)
        writer.line(f"R 0 {ctx:x} {epoch:x} {rng.randrange(2):x} {job:x} {last_block:x} "
                    f"{nm.OUT_MXFP8_E4M3:x} {m_valid:x} {keys:x} {scratch:x} 2 "
                    f"{scratch + SCRATCH_P_SCALES:x} {rng.randrange(1, 4):x} {row:x} "
                    f"{int(row == ROWS - 1):x} {EPI_ATTN_S:x} {scratch:x} {word:x} "
                    + " ".join(f"{v:x}" for v in values))
    if checked and not stale:
        run = bytes(scales)
        writer.word((scratch + SCRATCH_P_SCALES) // 16, run[:16])
        writer.word((scratch + SCRATCH_P_SCALES) // 16 + 1, run[16:])
        writer.line(f"D {ctx:x} {job:x}")
    return scratch + SCRATCH_BYTES + 16 * rng.randrange(4)


def phase(rng, writer, region, blocks, abort, ready_percent, formats, attn_share=4,
          reset_ctx=None):
    epochs = [rng.randrange(16) for _ in range(8)]
    abort_cycles = rng.randrange(40, 400) if abort else 0
    writer.line(f"P {int(abort)} {ready_percent:x} {abort_cycles:x}")
    for ctx, epoch in enumerate(epochs):
        writer.line(f"E {ctx:x} {epoch:x}")
    # The context whose epoch changes opens the phase with a save block, so
    # the change finds it with words left to write
    if reset_ctx is not None:
        writer.line(f"C {reset_ctx:x} {(epochs[reset_ctx] + 1) % 16:x} {rng.randrange(8, 200):x}")
        others = [ctx for ctx in range(8) if ctx != reset_ctx]
        contexts = [reset_ctx] + [rng.choice((reset_ctx, rng.choice(others)))
                                  for _ in range(blocks - 1)]
    start = region
    job = rng.randrange(1 << 12)
    for index in range(blocks):
        ctx = rng.randrange(8) if reset_ctx is None else contexts[index]
        writer.optional = ctx == reset_ctx
        stale = rng.randrange(6) == 0 and not writer.optional
        epoch = (epochs[ctx] + 1) % 16 if stale else epochs[ctx]
        job = (job + 1) % (1 << 12)
        pick = 0 if (writer.optional and index == 0) else rng.randrange(12)
        if pick < 4:
            region = save_block(rng, writer, region, ctx, epoch, stale, not abort)
        elif pick < 4 + attn_share:
            region = attention_block(rng, writer, region, ctx, epoch, stale, job, not abort)
        else:
            region = epilogue_block(rng, writer, region, ctx, epoch, stale, job,
                                    rng.choice(formats), not abort)
    writer.optional = False
    if abort:
        writer.line(f"X {start // 16:x} {region // 16:x}")
    writer.flush_expect()
    writer.line("Z")
    return region


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    e4m3_recip_check()
    with open(args.out, "w") as handle:
        writer = Writer(handle)
        region = 0
        # Every format alone at full lane rate, then attention S blocks beside
        # save rows, then all mixed with stalls
        for out_fmt in TESTED_FORMATS:
            region = phase(rng, writer, region, 3, False, 100, (out_fmt,), attn_share=0)
        region = phase(rng, writer, region, 4, False, 100, (), attn_share=8)
        region = phase(rng, writer, region, 12, False, 60, TESTED_FORMATS)
        region = phase(rng, writer, region, 10, False, 25, TESTED_FORMATS)
        phase(rng, writer, ABORT_BASE, 6, True, 70, TESTED_FORMATS)
        region = phase(rng, writer, region, 10, False, 80, TESTED_FORMATS)
        # A context reset while its rows wait for their banks
        for ready_percent in (20, 45, 70):
            region = phase(rng, writer, region, 10, False, ready_percent, TESTED_FORMATS,
                           reset_ctx=rng.randrange(8))
        assert region < ABORT_BASE
        writer.line("Q")


if __name__ == "__main__":
    main()
