# ============================================================================
# case_jobs.py
# Format, CONV, ATTN and VECTOR jobs of the case generator
# ============================================================================
"""Job kinds mm, conv, attn, vector and chain for gen_cases.py. Every scratchpad
tensor is laid out in memory exactly as in the scratchpad and moved by one
DMA_LOAD, and every output region is stored whole, gaps included."""

import numpy as np

from scn_model import descriptors as desc
from scn_model import numerics as nm

KINDS = ("mm", "conv", "attn", "vector", "chain")

SUBOP_NAMES = {"elementwise": desc.SUBOP_ELEMENTWISE, "softmax": desc.SUBOP_SOFTMAX,
               "layernorm": desc.SUBOP_LAYERNORM, "dwconv": desc.SUBOP_DWCONV}


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def f32_field(value):
    """An FP32 field given as a number or as a bit pattern string."""
    if isinstance(value, str):
        return int(value, 0) & 0xFFFFFFFF
    return nm.f32_to_bits(value)


# ----------------------------------------------------------------------------
# Operand data
# ----------------------------------------------------------------------------
def random_codes(rng, shape, fmt):
    """Uniform codes without NaN or infinity."""
    if fmt == nm.FMT_E2M1:
        return rng.integers(0, 16, shape)
    codes = rng.integers(0, 256, shape)
    if fmt == nm.FMT_INT8:
        return codes
    nan_code = 0x7F if fmt == nm.FMT_E4M3 else 0x7C
    special = (codes & 0x7F) >= nan_code
    codes[special] &= 0xB7
    return codes


def gaussian_mx(rng, rows, count, fmt, scale_mode, spread=1.0):
    """Normal values quantized by the quantizer rules: codes [rows][count]
    and scales [rows][blocks]."""
    bs = desc.block_size(scale_mode)
    blocks = desc.ceil_div(count, bs)
    values = (rng.standard_normal((rows, blocks * bs)) * spread).astype(np.float32)
    values[:, count:] = 0
    bits = values.view(np.uint32)
    codes = np.zeros((rows, blocks * bs), dtype=np.int64)
    scales = np.zeros((rows, blocks), dtype=np.int64)
    for row in range(rows):
        for block in range(blocks):
            lanes = [int(b) for b in bits[row, block * bs:(block + 1) * bs]]
            if scale_mode == nm.SCALE_E4M3_16:
                scale, block_codes = nm.nv_quantize_half(lanes)
            else:
                scale, block_codes = nm.mx_quantize_block(lanes, fmt)
            codes[row, block * bs:(block + 1) * bs] = block_codes
            scales[row, block] = scale
    return codes[:, :count], scales


def apply_sets(array, sets):
    for entry in sets or []:
        *index, value = entry
        array[tuple(index)] = number(value)


def pack_row(codes, fmt, length):
    """One row of element codes as bytes, zero-padded to length."""
    if fmt == nm.FMT_E2M1:
        data = bytearray(desc.ceil_div(len(codes), 2))
        for index, code in enumerate(codes):
            data[index // 2] |= (int(code) & 0xF) << (4 * (index & 1))
    else:
        data = bytearray(int(code) & 0xFF for code in codes)
    return bytes(data) + bytes(length - len(data))


def element_image(codes, fmt, pitch):
    return b"".join(pack_row(row, fmt, pitch) for row in codes)


def scale_image(scales, pitch):
    """Block-major scale tensor: scales[row][block] at block * pitch + row."""
    rows, blocks = scales.shape
    image = bytearray(blocks * pitch)
    for block in range(blocks):
        image[block * pitch:block * pitch + rows] = bytes(int(v) & 0xFF for v in scales[:, block])
    return bytes(image)


def f32_image(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32).astype("<u4").tobytes()


# ----------------------------------------------------------------------------
# Scratchpad placement
# ----------------------------------------------------------------------------
class Loader:
    """Places tensors in the scratchpad, one DMA_LOAD each. The loads carry
    no events, so their bursts overlap, and the compute job that follows
    them is fenced."""

    def __init__(self, build):
        self.build = build

    def place(self, image, size=None):
        size = desc.ceil16(max(size or 0, len(image), 16))
        spad = self.build.spad.take(size)
        if any(image):
            mem = self.build.put(bytes(image))
            self.build.emit(desc.dma(desc.OP_DMA_LOAD, mem, spad, len(image)))
        return spad

    def reserve(self, size):
        return self.build.spad.take(desc.ceil16(size))


def run_job(build, loader, words, outputs, irq):
    """words is the compute descriptor without header flags. It is fenced
    behind the loads and signals the first store. outputs lists (spad,
    bytes) regions, stored in order, the last with the interrupt bit."""
    event = build.new_event()
    header = words[0] | 1 << 4 | 1 << 7 | (event & 0xF) << 12
    build.emit([header] + words[1:])
    for index, (spad, size) in enumerate(outputs):
        last = index == len(outputs) - 1
        event = build.store(spad, size, 1, size, event, irq=last and irq, signal=not last)


# ----------------------------------------------------------------------------
# Format matrix GEMM
# ----------------------------------------------------------------------------
def default_scale_mode(a_fmt):
    return nm.SCALE_NONE if a_fmt == nm.FMT_INT8 else nm.SCALE_E8M0_32


def mm_operands(build, job, a_fmt, b_fmt, scale_mode):
    rng = build.rng
    m, n, k = job["m"], job["n"], job["k"]
    bs = desc.block_size(scale_mode)
    blocks = desc.ceil_div(k, bs)
    data = job.get("data", "uniform")
    if data == "gaussian" and scale_mode != nm.SCALE_NONE:
        a_codes, a_scales = gaussian_mx(rng, m, k, a_fmt, scale_mode)
        b_codes, b_scales = gaussian_mx(rng, n, k, b_fmt, scale_mode)
    else:
        a_codes = random_codes(rng, (m, k), a_fmt)
        b_codes = random_codes(rng, (n, k), b_fmt)
        if scale_mode == nm.SCALE_E4M3_16:
            low, high = job.get("e4m3_scale_range", [0x28, 0x48])
        else:
            low, high = job.get("scale_range", [122, 132])
        a_low, a_high = job.get("a_scale_range", [low, high])
        b_low, b_high = job.get("b_scale_range", [low, high])
        a_scales = rng.integers(a_low, a_high + 1, (m, blocks))
        b_scales = rng.integers(b_low, b_high + 1, (n, blocks))
    if job.get("pattern"):
        PATTERNS[job["pattern"]](job, a_fmt, b_fmt, scale_mode, a_codes, b_codes, a_scales, b_scales)
    apply_sets(a_codes, job.get("a_set"))
    apply_sets(b_codes, job.get("b_set"))
    apply_sets(a_scales, job.get("a_scale_set"))
    apply_sets(b_scales, job.get("b_scale_set"))
    return a_codes, b_codes, a_scales, b_scales


def mm_job(build, job):
    m, n, k = job["m"], job["n"], job["k"]
    a_fmt = desc.FORMAT_NAMES[job["a_fmt"]]
    b_fmt = desc.FORMAT_NAMES[job.get("b_fmt", job["a_fmt"])]
    scale_mode = job.get("scale_mode", default_scale_mode(a_fmt))
    out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
    bs = desc.block_size(scale_mode)
    blocks = desc.ceil_div(k, bs)
    padded_k = blocks * bs
    tiles_n = desc.ceil_div(n, 32)
    rows_padded = desc.ceil32(m)
    lane_bytes, out_scaled = desc.out_lane_bytes(out_fmt)
    a_codes, b_codes, a_scales, b_scales = mm_operands(build, job, a_fmt, b_fmt, scale_mode)
    loader = Loader(build)

    # Operands, with one spare word of pitch where asked
    extra = 16 * job.get("pitch_extra", 0)
    a_pitch = desc.ceil16(desc.element_bytes(padded_k, a_fmt)) + extra
    g = {"a_fmt": a_fmt, "b_fmt": b_fmt, "scale_mode": scale_mode, "out_fmt": out_fmt,
         "m": m, "n": n, "k": k, "b_kn": int(job.get("b_kn", 0)),
         "relu": job.get("relu", 0), "gelu": job.get("gelu", 0)}
    g["a_addr"] = loader.place(element_image(a_codes, a_fmt, a_pitch))
    g["a_pitch"] = a_pitch // 16
    if g["b_kn"]:
        b_pitch = desc.ceil16(desc.element_bytes(tiles_n * 32, b_fmt)) + extra
        b_kn = np.zeros((padded_k, n), dtype=np.int64)
        b_kn[:k] = b_codes.T
        g["b_addr"] = loader.place(element_image(b_kn, b_fmt, b_pitch))
    else:
        b_pitch = desc.ceil16(desc.element_bytes(padded_k, b_fmt)) + extra
        g["b_addr"] = loader.place(element_image(b_codes, b_fmt, b_pitch))
    g["b_pitch"] = b_pitch // 16
    scale_pitch = job.get("a_scale_pitch", rows_padded // 16) * 16
    b_scale_pitch = job.get("b_scale_pitch", tiles_n * 2) * 16
    g["a_scale_pitch"] = scale_pitch // 16
    g["b_scale_pitch"] = b_scale_pitch // 16
    if scale_mode != nm.SCALE_NONE:
        g["a_scale_addr"] = loader.place(scale_image(a_scales, scale_pitch))
        g["b_scale_addr"] = loader.place(scale_image(b_scales, b_scale_pitch))
    if scale_mode == nm.SCALE_E4M3_16:
        g["tensor_scale_a"] = f32_field(job.get("tensor_scale_a", 1.0))
        g["tensor_scale_b"] = f32_field(job.get("tensor_scale_b", 1.0))
    if job.get("bias"):
        bias = (build.rng.standard_normal(tiles_n * 32) * job.get("bias_spread", 4.0)).astype(np.float32)
        g["bias_en"] = 1
        g["bias_addr"] = loader.place(f32_image(bias))
    if job.get("col_scale"):
        col = col_scales(build.rng, job, tiles_n * 32)
        g["col_scale_en"] = 1
        g["col_scale_addr"] = loader.place(col.astype("<u4").tobytes())

    # Outputs
    out_pitch = job.get("out_pitch", tiles_n * lane_bytes // 16) * 16
    g["out_pitch"] = out_pitch // 16
    out_bytes = rows_padded * out_pitch
    g["out_addr"] = loader.reserve(out_bytes)
    outputs = [(g["out_addr"], m * out_pitch)]
    if out_scaled:
        out_blocks = tiles_n * (2 if out_fmt == nm.OUT_E2M1_E4M3 else 1)
        g["out_scale_addr"] = loader.reserve(out_blocks * scale_pitch)
        outputs.append((g["out_scale_addr"], out_blocks * scale_pitch))
    run_job(build, loader, desc.gemm(g), outputs, job.get("irq", True))


def chain_job(build, job):
    """Three GEMMs without fences between them: A writes X as MXFP8 E4M3
    behind a GELU epilogue, B is one short unrelated tile, and C reads X as
    its A operand. Only the overlap rule of the dispatch keeps C behind A."""
    rng = build.rng
    loader = Loader(build)
    e4m3 = nm.FMT_E4M3
    mode = nm.SCALE_E8M0_32
    m, n, k = job.get("m", 64), job.get("n", 32), job.get("k", 64)
    rows_padded = desc.ceil32(m)
    scale_pitch = rows_padded // 16

    # A: X = GELU(A_in x W), MXFP8 E4M3 out
    a_codes, w_codes, a_scales, w_scales = mm_operands(
        build, {"m": m, "n": n, "k": k, "data": "gaussian"}, e4m3, e4m3, mode)
    a_pitch = desc.ceil16(k) // 16
    first = {"a_fmt": e4m3, "b_fmt": e4m3, "scale_mode": mode, "out_fmt": nm.OUT_MXFP8_E4M3,
             "m": m, "n": n, "k": k, "gelu": 1, "a_pitch": a_pitch, "b_pitch": a_pitch,
             "a_scale_pitch": scale_pitch, "b_scale_pitch": 2}
    first["a_addr"] = loader.place(element_image(a_codes, e4m3, a_pitch * 16))
    first["b_addr"] = loader.place(element_image(w_codes, e4m3, a_pitch * 16))
    first["a_scale_addr"] = loader.place(scale_image(a_scales, scale_pitch * 16))
    first["b_scale_addr"] = loader.place(scale_image(w_scales, 32))
    first["out_pitch"] = desc.ceil16(n) // 16
    first["out_addr"] = loader.reserve(rows_padded * first["out_pitch"] * 16)
    first["out_scale_addr"] = loader.reserve(desc.ceil_div(n, 32) * scale_pitch * 16)

    # B: one INT8 tile of 32 cycles on its own operands
    short_a = random_codes(rng, (32, 32), nm.FMT_INT8)
    short_b = random_codes(rng, (32, 32), nm.FMT_INT8)
    second = {"a_fmt": nm.FMT_INT8, "b_fmt": nm.FMT_INT8, "scale_mode": nm.SCALE_NONE,
              "out_fmt": nm.OUT_FP32, "m": 32, "n": 32, "k": 32, "a_pitch": 2, "b_pitch": 2,
              "out_pitch": 8}
    second["a_addr"] = loader.place(element_image(short_a, nm.FMT_INT8, 32))
    second["b_addr"] = loader.place(element_image(short_b, nm.FMT_INT8, 32))
    second["out_addr"] = loader.reserve(32 * 128)

    # C: X x V, with X and its scales read where A writes them
    v_codes, v_scales = gaussian_mx(rng, 32, n, e4m3, mode)
    third = {"a_fmt": e4m3, "b_fmt": e4m3, "scale_mode": mode, "out_fmt": nm.OUT_FP32,
             "m": m, "n": 32, "k": n, "a_pitch": first["out_pitch"], "b_pitch": desc.ceil16(n) // 16,
             "a_addr": first["out_addr"], "a_scale_addr": first["out_scale_addr"],
             "a_scale_pitch": scale_pitch, "b_scale_pitch": 2, "out_pitch": 8}
    third["b_addr"] = loader.place(element_image(v_codes, e4m3, third["b_pitch"] * 16))
    third["b_scale_addr"] = loader.place(scale_image(v_scales, 32))
    third["out_addr"] = loader.reserve(rows_padded * 128)

    # A waits for the loads, B and C follow it with no fence or event
    build.emit(desc.gemm(first, fence=True))
    build.emit(desc.gemm(second))
    build.emit(desc.gemm(third))
    outputs = [(first["out_addr"], m * first["out_pitch"] * 16),
               (first["out_scale_addr"], desc.ceil_div(n, 32) * scale_pitch * 16),
               (second["out_addr"], 32 * 128), (third["out_addr"], m * 128)]
    for index, (spad, size) in enumerate(outputs):
        mem = build.out.take(size)
        build.outputs.append((mem, size))
        last = index == len(outputs) - 1
        build.emit(desc.dma(desc.OP_DMA_STORE, mem, spad, size, 1, 1, size, 0, size, 0, fence=True,
                            irq=last and job.get("irq", True)))


def col_scales(rng, job, count):
    """FP32 column scales as bits, with directed entries from col_scale_set."""
    values = (rng.uniform(0.5, 2.0, count) * 2.0 ** rng.integers(-12, -4, count)).astype(np.float32)
    bits = values.view(np.uint32).copy()
    for index, value in job.get("col_scale_set", []):
        bits[index] = f32_field(value)
    return bits


# ----------------------------------------------------------------------------
# Directed patterns
# ----------------------------------------------------------------------------
ONE = {nm.FMT_E4M3: 0x38, nm.FMT_E5M2: 0x3C, nm.FMT_E2M1: 0x2}


def power_code(fmt, exponent):
    """Code of 2^exponent in an FP8 or E2M1 format."""
    return nm.f32_to_element(nm.f32_to_bits(2.0 ** exponent), fmt)


def pattern_large_then_small(job, a_fmt, b_fmt, scale_mode, a_codes, b_codes, a_scales, b_scales):
    """One span that sets the accumulator, then spans just below half an ulp
    of it, all products of one sign."""
    m, k = a_codes.shape
    n = b_codes.shape[0]
    a_codes[:] = 0
    b_codes[:] = 0
    if scale_mode == nm.SCALE_NONE:
        # acc = 2^24 + 1 + 127c + 2r, just past the exact integers, for the column scale rounding
        a_codes[:, :1040] = 127
        b_codes[:, :1040] = 127
        a_codes[:, 1040] = 127
        b_codes[:, 1041] = 1
        for row in range(m):
            a_codes[row, 1041] = 9 + 2 * row
        for column in range(n):
            b_codes[column, 1040] = 24 + column
        return
    spans = desc.ceil_div(k, 32)
    if scale_mode == nm.SCALE_E8M0_32:
        a_codes[:, 0] = ONE[a_fmt]
        b_codes[:, 0] = ONE[b_fmt]
        for row in range(m):
            a_scales[row, 0] = 127 + 12 + row % 4
            a_scales[row, 1:] = 127 + row % 4
        for column in range(n):
            b_scales[column, 0] = 127 + 12 + column % 3
            b_scales[column, 1:] = 127 + column % 3
        if a_fmt == nm.FMT_E2M1:
            small_a, small_b = [ONE[a_fmt], power_code(a_fmt, -1)], [power_code(b_fmt, -1)] * 2
        else:
            small_a = [ONE[a_fmt]] * 6
            small_b = [power_code(b_fmt, -shift) for shift in range(1, 7)]
        for span in range(1, spans):
            for offset, (code_a, code_b) in enumerate(zip(small_a, small_b)):
                index = 32 * span + offset
                if index < k:
                    a_codes[:, index] = code_a
                    b_codes[:, index] = code_b
        return

    # E2M1 with E4M3 scales: the first half block is 448 x 448, later spans
    # hold 0.5 and 0.25 in their two halves at scales 2^-3 and 2^-4
    a_codes[:, 0] = ONE[nm.FMT_E2M1]
    b_codes[:, 0] = ONE[nm.FMT_E2M1]
    a_scales[:] = 0x20
    b_scales[:] = 0x18
    a_scales[:, 0] = 0x7E
    b_scales[:, 0] = 0x7E
    half = power_code(nm.FMT_E2M1, -1)
    for span in range(1, spans):
        for index, code_a, code_b in ((32 * span, ONE[nm.FMT_E2M1], half), (32 * span + 16, half, half)):
            if index < k:
                a_codes[:, index] = code_a
                b_codes[:, index] = code_b


def pattern_int8_extremes(job, a_fmt, b_fmt, scale_mode, a_codes, b_codes, a_scales, b_scales):
    """Elements of -128, -127 and 127 with row and column sign biases, so
    that sums pass 2^24 and their low bits are random."""
    rng = np.random.default_rng(job.get("pattern_seed", 7))
    m, k = a_codes.shape
    n = b_codes.shape[0]
    for codes, count in ((a_codes, m), (b_codes, n)):
        for row in range(count):
            negative = rng.random(k) < (row % 5) / 4.0
            codes[row] = np.where(negative, rng.choice([0x80, 0x81], k), 0x7F)


PATTERNS = {"large_then_small": pattern_large_then_small, "int8_extremes": pattern_int8_extremes}


# ----------------------------------------------------------------------------
# CONV
# ----------------------------------------------------------------------------
def conv_job(build, job):
    rng = build.rng
    in_fmt = desc.FORMAT_NAMES[job["in_fmt"]]
    w_fmt = desc.FORMAT_NAMES[job.get("w_fmt", job["in_fmt"])]
    scale_mode = job.get("scale_mode", default_scale_mode(in_fmt))
    out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
    groups, channels, oc = job.get("groups", 1), job["channels"], job["oc"]
    ih, iw, kh, kw = job["ih"], job["iw"], job["kh"], job["kw"]
    ch_pitch = desc.ceil32(channels)
    ocp = desc.ceil32(oc)
    bs = desc.block_size(scale_mode)
    k = kh * kw * ch_pitch
    c = {"in_fmt": in_fmt, "w_fmt": w_fmt, "scale_mode": scale_mode, "out_fmt": out_fmt,
         "ih": ih, "iw": iw, "oc": oc, "groups": groups, "kh": kh, "kw": kw, "ch_pitch": ch_pitch,
         "relu": job.get("relu", 0), "gelu": job.get("gelu", 0)}
    for field in ("stride_h", "stride_w", "dilation_h", "dilation_w"):
        c[field] = job.get(field, 1)
    for field in ("pad_top", "pad_bottom", "pad_left", "pad_right"):
        c[field] = job.get(field, 0)
    oh, ow = desc.conv_output_size(dict(c, opcode=desc.OP_CONV))
    m = oh * ow
    loader = Loader(build)

    # Input pixels: GROUPS runs of CH_PITCH channels, unused channels finite
    pixel_count = ih * iw
    total_channels = groups * ch_pitch
    if scale_mode == nm.SCALE_NONE:
        pixels = random_codes(rng, (pixel_count, total_channels), in_fmt)
        in_scales = None
    else:
        pixels, in_scales = gaussian_mx(rng, pixel_count, total_channels, in_fmt, scale_mode)
    pixel_pitch = desc.ceil16(desc.element_bytes(total_channels, in_fmt)) + 16 * job.get("pixel_extra", 0)
    row_pitch = iw * pixel_pitch + 16 * job.get("row_extra", 0)
    image = bytearray(ih * row_pitch)
    for iy in range(ih):
        for ix in range(iw):
            start = iy * row_pitch + ix * pixel_pitch
            image[start:start + pixel_pitch] = pack_row(pixels[iy * iw + ix], in_fmt, pixel_pitch)
    c["in_addr"] = loader.place(image)
    c["in_pixel_pitch"] = pixel_pitch
    c["in_row_pitch"] = row_pitch
    if in_scales is not None:
        # Scale planes per channel block, one byte per pixel
        plane_pitch = desc.ceil16(pixel_count)
        c["in_scale_pitch"] = plane_pitch
        c["in_scale_addr"] = loader.place(scale_image(in_scales, plane_pitch))

    # Weights: rows g * OCP + n of K elements, channels past the used ones zero
    w_rows = groups * ocp
    if scale_mode == nm.SCALE_NONE:
        weights = random_codes(rng, (w_rows, k), w_fmt)
        w_scales = None
    else:
        weights, w_scales = gaussian_mx(rng, w_rows, k, w_fmt, scale_mode, job.get("weight_spread", 0.5))
    weights = weights.reshape(w_rows, kh * kw, ch_pitch)
    weights[:, :, channels:] = 0
    weights = weights.reshape(w_rows, k)
    w_pitch = desc.ceil16(desc.element_bytes(k, w_fmt))
    c["w_addr"] = loader.place(element_image(weights, w_fmt, w_pitch))
    c["w_pitch"] = w_pitch
    if w_scales is not None:
        w_scale_pitch = desc.ceil16(w_rows)
        c["w_scale_pitch"] = w_scale_pitch
        c["w_scale_addr"] = loader.place(scale_image(w_scales, w_scale_pitch))
    if scale_mode == nm.SCALE_E4M3_16:
        c["tensor_scale_in"] = f32_field(job.get("tensor_scale_in", 1.0))
        c["tensor_scale_w"] = f32_field(job.get("tensor_scale_w", 1.0))
    if job.get("bias"):
        c["bias_en"] = 1
        c["bias_addr"] = loader.place(f32_image(rng.standard_normal(w_rows) * 2.0))
    if job.get("col_scale"):
        c["col_scale_en"] = 1
        c["col_scale_addr"] = loader.place(col_scales(rng, job, w_rows).astype("<u4").tobytes())

    # Output pixels of GROUPS x OCP lanes, and scale planes per column block
    lane_bytes, out_scaled = desc.out_lane_bytes(out_fmt)
    out_pitch = w_rows // 32 * lane_bytes
    c["out_pitch"] = out_pitch
    c["out_addr"] = loader.reserve(desc.ceil32(m) * out_pitch)
    outputs = [(c["out_addr"], m * out_pitch)]
    if out_scaled:
        out_scale_pitch = desc.ceil32(m)
        blocks = w_rows // desc.out_block_size(out_fmt)
        c["out_scale_pitch"] = out_scale_pitch
        c["out_scale_addr"] = loader.reserve(blocks * out_scale_pitch)
        outputs.append((c["out_scale_addr"], blocks * out_scale_pitch))
    run_job(build, loader, desc.conv(c), outputs, job.get("irq", True))


# ----------------------------------------------------------------------------
# ATTN
# ----------------------------------------------------------------------------
def attn_job(build, job):
    rng = build.rng
    lq, lk, depth = job["lq"], job["lk"], job["d"]
    q_fmt = desc.FORMAT_NAMES[job["q_fmt"]]
    k_fmt = desc.FORMAT_NAMES[job.get("k_fmt", job["q_fmt"])]
    v_fmt = desc.FORMAT_NAMES[job.get("v_fmt", "e4m3")]
    out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
    blocks = depth // 32
    key_blocks = desc.ceil_div(lk, 32)
    loader = Loader(build)
    a = {"q_fmt": q_fmt, "k_fmt": k_fmt, "v_fmt": v_fmt, "out_fmt": out_fmt,
         "lq": lq, "lk": lk, "d": depth,
         "softmax_scale": f32_field(job.get("softmax_scale", 1.0 / np.sqrt(depth)))}

    q_codes, q_scales = gaussian_mx(rng, lq, depth, q_fmt, nm.SCALE_E8M0_32)
    k_codes, k_scales = gaussian_mx(rng, lk, depth, k_fmt, nm.SCALE_E8M0_32, job.get("key_spread", 1.0))
    v_values, v_scales_rows = gaussian_mx(rng, depth, desc.ceil32(lk), v_fmt, nm.SCALE_E8M0_32)
    v_codes = v_values.T[:lk]
    for name, codes, fmt, rows in (("q", q_codes, q_fmt, lq), ("k", k_codes, k_fmt, lk),
                                   ("v", v_codes, v_fmt, lk)):
        pitch = desc.ceil16(desc.element_bytes(depth, fmt))
        a[f"{name}_pitch"] = pitch
        a[f"{name}_addr"] = loader.place(element_image(codes, fmt, pitch))
    a["q_scale_pitch"] = desc.ceil32(lq)
    a["q_scale_addr"] = loader.place(scale_image(q_scales, a["q_scale_pitch"]))
    a["k_scale_pitch"] = desc.ceil32(lk)
    a["k_scale_addr"] = loader.place(scale_image(k_scales, a["k_scale_pitch"]))
    a["v_scale_pitch"] = depth
    v_scale_image = bytearray(key_blocks * depth)
    for tile in range(key_blocks):
        v_scale_image[tile * depth:(tile + 1) * depth] = bytes(int(s) for s in v_scales_rows[:, tile])
    a["v_scale_addr"] = loader.place(v_scale_image)
    a["scratch_addr"] = loader.reserve(desc.attn_scratch_bytes(depth))

    lane_bytes, out_scaled = desc.out_lane_bytes(out_fmt)
    out_pitch = depth // 32 * lane_bytes
    a["out_pitch"] = out_pitch
    a["out_addr"] = loader.reserve(desc.ceil32(lq) * out_pitch)
    outputs = [(a["out_addr"], lq * out_pitch)]
    if out_scaled:
        out_blocks = depth // desc.out_block_size(out_fmt)
        a["out_scale_pitch"] = desc.ceil32(lq)
        a["out_scale_addr"] = loader.reserve(out_blocks * a["out_scale_pitch"])
        outputs.append((a["out_scale_addr"], out_blocks * a["out_scale_pitch"]))
    run_job(build, loader, desc.attn(a), outputs, job.get("irq", True))


# ----------------------------------------------------------------------------
# VECTOR
# ----------------------------------------------------------------------------
def vector_input_image(rng, rows, lanes, in_fmt, spread, pitch_extra):
    """Rows of lanes values in the input format, with their scale planes."""
    lane_bytes, scaled = desc.out_lane_bytes(in_fmt)
    pitch = lanes // 32 * lane_bytes + pitch_extra
    if not scaled:
        values = (rng.standard_normal((rows, lanes)) * spread).astype(np.float32)
        image = b"".join(f32_image(row) + bytes(pitch_extra) for row in values)
        return image, pitch, None
    fmt = nm.OUT_ELEMENT_FORMAT[in_fmt]
    codes, scales = gaussian_mx(rng, rows, lanes, fmt, nm.SCALE_E8M0_32, spread)
    return element_image(codes, fmt, pitch), pitch, scales


def vector_job(build, job):
    rng = build.rng
    subop = SUBOP_NAMES[job["subop"]]
    in_fmt = desc.OUT_NAMES[job.get("in_fmt", "fp32")]
    out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
    loader = Loader(build)
    v = {"subop": subop, "in_fmt": in_fmt, "out_fmt": out_fmt,
         "bias_en": job.get("bias", 0), "scale_en": job.get("scale", 0),
         "relu": job.get("relu", 0), "gelu": job.get("gelu", 0)}
    spread = job.get("spread", 3.0)
    extra = 16 * job.get("pitch_extra", 0)
    if subop == desc.SUBOP_DWCONV:
        ih, iw, channels = job["ih"], job["iw"], job["channels"]
        lanes = desc.ceil32(channels)
        v.update({"rows": ih, "cols": iw, "channels": channels, "kh": job["kh"], "kw": job["kw"]})
        for field in ("stride_h", "stride_w", "dilation_h", "dilation_w"):
            v[field] = job.get(field, 1)
        for field in ("pad_top", "pad_bottom", "pad_left", "pad_right"):
            v[field] = job.get(field, 0)
        pixels, pixel_pitch, scales = vector_input_image(rng, ih * iw, lanes, in_fmt, spread, extra)
        v["in_pixel_pitch"] = pixel_pitch
        v["in_pitch"] = iw * pixel_pitch
        v["in_addr"] = loader.place(pixels)
        scale_rows = ih * iw
        kernels = (rng.standard_normal(job["kh"] * job["kw"] * lanes) * 0.5).astype(np.float32)
        v["w_addr"] = loader.place(f32_image(kernels))
        oh, ow = desc.conv_output_size(dict(v, opcode=desc.OP_VECTOR))
        out_rows = oh * ow
        valid = channels
    else:
        rows, cols = job["rows"], job["cols"]
        lanes = desc.ceil32(cols)
        v.update({"rows": rows, "cols": cols})
        image, pitch, scales = vector_input_image(rng, rows, lanes, in_fmt, spread, extra)
        v["in_pitch"] = pitch
        v["in_addr"] = loader.place(image)
        scale_rows = desc.ceil32(rows)
        out_rows = rows
        valid = cols
    if scales is not None:
        v["in_scale_pitch"] = desc.ceil16(scale_rows)
        v["in_scale_addr"] = loader.place(scale_image(scales, v["in_scale_pitch"]))
    if subop == desc.SUBOP_LAYERNORM:
        v["eps"] = f32_field(job.get("eps", 1e-5))
    uses_a = subop == desc.SUBOP_LAYERNORM or v["scale_en"]
    uses_b = subop == desc.SUBOP_LAYERNORM or v["bias_en"]
    if uses_a:
        params = rng.uniform(0.25, 2.0, lanes).astype(np.float32)
        params[valid:] = 0
        v["param_a_addr"] = loader.place(f32_image(params))
    if uses_b:
        params = (rng.standard_normal(lanes) * 2.0).astype(np.float32)
        params[valid:] = 0
        v["param_b_addr"] = loader.place(f32_image(params))

    lane_bytes, out_scaled = desc.out_lane_bytes(out_fmt)
    out_pitch = lanes // 32 * lane_bytes
    v["out_pitch"] = out_pitch
    v["out_addr"] = loader.reserve(desc.ceil32(out_rows) * out_pitch)
    outputs = [(v["out_addr"], out_rows * out_pitch)]
    if out_scaled:
        blocks = lanes // desc.out_block_size(out_fmt)
        v["out_scale_pitch"] = desc.ceil32(out_rows)
        v["out_scale_addr"] = loader.reserve(blocks * v["out_scale_pitch"])
        outputs.append((v["out_scale_addr"], blocks * v["out_scale_pitch"]))
    run_job(build, loader, desc.vector(v), outputs, job.get("irq", True))


def add_job(build, job):
    {"mm": mm_job, "conv": conv_job, "attn": attn_job, "vector": vector_job,
     "chain": chain_job}[job["kind"]](build, job)
