# ============================================================================
# descriptors.py
# Descriptor encoding, decoding and checks
# ============================================================================

from . import numerics as nm
from . import registers as reg

OP_NOP = 0
OP_DMA_LOAD = 1
OP_DMA_STORE = 2
OP_GEMM = 3
OP_CONV = 4
OP_ATTN = 5
OP_VECTOR = 6

SUBOP_ELEMENTWISE = 1
SUBOP_SOFTMAX = 2
SUBOP_LAYERNORM = 3
SUBOP_DWCONV = 4

# Vector input formats use the output format codes
VECTOR_IN_FORMATS = (nm.OUT_FP32, nm.OUT_MXFP8_E4M3, nm.OUT_MXFP8_E5M2, nm.OUT_MXFP4)

DESC_BYTES = 64
SPAD_SIZE = 1 << 20
GRANULE_SHIFT = 15

FORMAT_NAMES = {"int8": nm.FMT_INT8, "e4m3": nm.FMT_E4M3, "e5m2": nm.FMT_E5M2, "e2m1": nm.FMT_E2M1}
OUT_NAMES = {
    "fp32": nm.OUT_FP32,
    "int8": nm.OUT_INT8,
    "mxfp8_e4m3": nm.OUT_MXFP8_E4M3,
    "mxfp8_e5m2": nm.OUT_MXFP8_E5M2,
    "mxfp4": nm.OUT_MXFP4,
    "e2m1_e4m3": nm.OUT_E2M1_E4M3,
}


def ceil_div(value, divisor):
    return -(-value // divisor)


def ceil16(value):
    return ceil_div(value, 16) * 16


# ----------------------------------------------------------------------------
# Encoding
# ----------------------------------------------------------------------------
def header(opcode, fence=False, irq=False, wait=None, signal=None, subop=0):
    word = opcode & 0xF
    word |= int(fence) << 4 | int(irq) << 5
    if wait is not None:
        word |= 1 << 6 | (wait & 0xF) << 8
    if signal is not None:
        word |= 1 << 7 | (signal & 0xF) << 12
    return word | (subop & 0xFF) << 24


def nop(**hdr):
    return [header(OP_NOP, **hdr)] + [0] * 15


def dma(opcode, mem_addr, spad_addr, row_bytes, rows=1, planes=1, mem_row_stride=0,
        mem_plane_stride=0, spad_row_stride=0, spad_plane_stride=0, **hdr):
    words = [0] * 16
    words[0] = header(opcode, **hdr)
    words[1] = mem_addr & 0xFFFFFFFF
    words[2] = mem_addr >> 32 & 0xFFFF
    words[3] = spad_addr & 0xFFFFF
    words[4] = row_bytes & 0xFFFFF
    words[5] = (rows & 0xFFFF) | (planes & 0xFFFF) << 16
    words[6] = mem_row_stride & 0xFFFFFFFF
    words[7] = mem_plane_stride & 0xFFFFFFFF
    words[8] = spad_row_stride & 0xFFFFF
    words[9] = spad_plane_stride & 0xFFFFF
    return words


def gemm(g, **hdr):
    """g is a dict of the GEMM fields named as in the interface tables."""
    words = [0] * 16
    words[0] = header(OP_GEMM, **hdr)
    words[1] = (g["a_fmt"] | g["b_fmt"] << 3 | g["scale_mode"] << 6 | g["out_fmt"] << 8
                | int(g.get("b_kn", 0)) << 12 | int(g.get("bias_en", 0)) << 13
                | int(g.get("col_scale_en", 0)) << 14 | int(g.get("relu", 0)) << 15
                | int(g.get("gelu", 0)) << 16)
    words[2] = g["m"] | g["n"] << 16
    words[3] = g["k"]
    words[4] = g["a_addr"]
    words[5] = g["b_addr"]
    words[6] = g["out_addr"]
    words[7] = g["a_pitch"] | g["b_pitch"] << 16
    words[8] = g["out_pitch"]
    words[9] = g.get("a_scale_addr", 0)
    words[10] = g.get("b_scale_addr", 0)
    words[11] = g.get("out_scale_addr", 0)
    words[12] = g.get("a_scale_pitch", 0) | g.get("b_scale_pitch", 0) << 16
    words[13] = g.get("bias_addr", 0)
    if g["scale_mode"] == nm.SCALE_E4M3_16:
        words[14] = g.get("tensor_scale_a", nm.F32_ONE)
        words[15] = g.get("tensor_scale_b", nm.F32_ONE)
    else:
        words[14] = g.get("col_scale_addr", 0)
    return words


def _unit(value):
    """A 16-byte-unit address or pitch field, from a byte value."""
    if value % 16:
        raise ValueError(f"{value:#x} is not a multiple of 16")
    return value // 16 & 0xFFFF


def _pair(low, high):
    return (low & 0xFFFF) | (high & 0xFFFF) << 16


def _kernel_words(c):
    kernel = (c["kh"] & 0xFF | (c["kw"] & 0xFF) << 8 | (c.get("stride_h", 1) & 0xF) << 16
              | (c.get("stride_w", 1) & 0xF) << 20 | (c.get("dilation_h", 1) & 0xF) << 24
              | (c.get("dilation_w", 1) & 0xF) << 28)
    padding = (c.get("pad_top", 0) & 0xFF | (c.get("pad_bottom", 0) & 0xFF) << 8
               | (c.get("pad_left", 0) & 0xFF) << 16 | (c.get("pad_right", 0) & 0xFF) << 24)
    return kernel, padding


def _epilogue_bits(c):
    return (int(c.get("bias_en", 0)) << 13 | int(c.get("col_scale_en", c.get("scale_en", 0))) << 14
            | int(c.get("relu", 0)) << 15 | int(c.get("gelu", 0)) << 16)


def conv(c, **hdr):
    """c holds the CONV fields, with scratchpad addresses and pitches in bytes."""
    words = [0] * 16
    words[0] = header(OP_CONV, **hdr)
    words[1] = c["in_fmt"] | c["w_fmt"] << 3 | c["scale_mode"] << 6 | c["out_fmt"] << 8 | _epilogue_bits(c)
    words[2] = _pair(c["ih"], c["iw"])
    words[3] = _pair(c["oc"], c.get("groups", 1))
    words[4], words[5] = _kernel_words(c)
    words[6] = _pair(c["ch_pitch"], _unit(c["in_pixel_pitch"]))
    words[7] = _pair(_unit(c["in_addr"]), _unit(c["in_row_pitch"]))
    words[8] = _pair(_unit(c["w_addr"]), _unit(c["w_pitch"]))
    words[9] = _pair(_unit(c["out_addr"]), _unit(c["out_pitch"]))
    words[10] = _pair(_unit(c.get("in_scale_addr", 0)), _unit(c.get("in_scale_pitch", 0)))
    words[11] = _pair(_unit(c.get("w_scale_addr", 0)), _unit(c.get("w_scale_pitch", 0)))
    words[12] = _pair(_unit(c.get("out_scale_addr", 0)), _unit(c.get("out_scale_pitch", 0)))
    words[13] = _pair(_unit(c.get("bias_addr", 0)), _unit(c.get("col_scale_addr", 0)))
    if c["scale_mode"] == nm.SCALE_E4M3_16:
        words[14] = c.get("tensor_scale_in", nm.F32_ONE)
        words[15] = c.get("tensor_scale_w", nm.F32_ONE)
    return words


def attn(a, **hdr):
    """a holds the ATTN fields, with scratchpad addresses and pitches in bytes."""
    words = [0] * 16
    words[0] = header(OP_ATTN, **hdr)
    words[1] = (a["q_fmt"] | a["k_fmt"] << 3 | a.get("scale_mode", nm.SCALE_E8M0_32) << 6
                | a["out_fmt"] << 8 | a["v_fmt"] << 12)
    words[2] = _pair(a["lq"], a["lk"])
    words[3] = a["d"] & 0xFFFF
    words[4] = _pair(_unit(a["q_addr"]), _unit(a["q_pitch"]))
    words[5] = _pair(_unit(a["k_addr"]), _unit(a["k_pitch"]))
    words[6] = _pair(_unit(a["v_addr"]), _unit(a["v_pitch"]))
    words[7] = _pair(_unit(a["out_addr"]), _unit(a["out_pitch"]))
    words[8] = _pair(_unit(a["q_scale_addr"]), _unit(a["q_scale_pitch"]))
    words[9] = _pair(_unit(a["k_scale_addr"]), _unit(a["k_scale_pitch"]))
    words[10] = _pair(_unit(a["v_scale_addr"]), _unit(a["v_scale_pitch"]))
    words[11] = _pair(_unit(a.get("out_scale_addr", 0)), _unit(a.get("out_scale_pitch", 0)))
    words[12] = a.get("softmax_scale", nm.F32_ONE)
    words[13] = _unit(a["scratch_addr"])
    return words


def vector(v, **hdr):
    """v holds the VECTOR fields, with scratchpad addresses and pitches in bytes."""
    words = [0] * 16
    words[0] = header(OP_VECTOR, subop=v["subop"], **hdr)
    words[1] = v["in_fmt"] | v["out_fmt"] << 8 | _epilogue_bits(v)
    words[2] = _pair(v["rows"], v["cols"])
    if v["subop"] == SUBOP_DWCONV:
        words[3] = v["channels"] & 0xFFFF
        words[4], words[5] = _kernel_words(v)
        words[11] = _pair(_unit(v["w_addr"]), _unit(v["in_pixel_pitch"]))
    words[6] = _pair(_unit(v["in_addr"]), _unit(v["in_pitch"]))
    words[7] = _pair(_unit(v["out_addr"]), _unit(v["out_pitch"]))
    words[8] = _pair(_unit(v.get("in_scale_addr", 0)), _unit(v.get("in_scale_pitch", 0)))
    words[9] = _pair(_unit(v.get("out_scale_addr", 0)), _unit(v.get("out_scale_pitch", 0)))
    words[10] = _pair(_unit(v.get("param_a_addr", 0)), _unit(v.get("param_b_addr", 0)))
    if v["subop"] == SUBOP_LAYERNORM:
        words[12] = v.get("eps", 0)
    return words


def to_bytes(words):
    return b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)


# ----------------------------------------------------------------------------
# Decoding
# ----------------------------------------------------------------------------
def bits(word, high, low):
    return word >> low & ((1 << (high - low + 1)) - 1)


def decode(words):
    hdr = words[0]
    d = {
        "opcode": bits(hdr, 3, 0),
        "fence": bits(hdr, 4, 4),
        "irq": bits(hdr, 5, 5),
        "wait_en": bits(hdr, 6, 6),
        "signal_en": bits(hdr, 7, 7),
        "wait_event": bits(hdr, 11, 8),
        "signal_event": bits(hdr, 15, 12),
        "subop": bits(hdr, 31, 24),
        "words": list(words),
    }
    if d["opcode"] in (OP_DMA_LOAD, OP_DMA_STORE):
        d.update({
            "mem_addr": words[1] | bits(words[2], 15, 0) << 32,
            "spad_addr": bits(words[3], 19, 0),
            "row_bytes": bits(words[4], 19, 0),
            "rows": bits(words[5], 15, 0),
            "planes": bits(words[5], 31, 16),
            "mem_row_stride": words[6],
            "mem_plane_stride": words[7],
            "spad_row_stride": bits(words[8], 19, 0),
            "spad_plane_stride": bits(words[9], 19, 0),
        })
    elif d["opcode"] == OP_GEMM:
        w1 = words[1]
        d.update({
            "a_fmt": bits(w1, 2, 0), "b_fmt": bits(w1, 5, 3), "scale_mode": bits(w1, 7, 6),
            "out_fmt": bits(w1, 11, 8), "b_kn": bits(w1, 12, 12), "bias_en": bits(w1, 13, 13),
            "col_scale_en": bits(w1, 14, 14), "relu": bits(w1, 15, 15), "gelu": bits(w1, 16, 16),
            "m": bits(words[2], 15, 0), "n": bits(words[2], 31, 16), "k": bits(words[3], 15, 0),
            "a_addr": bits(words[4], 19, 0), "b_addr": bits(words[5], 19, 0),
            "out_addr": bits(words[6], 19, 0),
            "a_pitch": bits(words[7], 15, 0), "b_pitch": bits(words[7], 31, 16),
            "out_pitch": bits(words[8], 15, 0),
            "a_scale_addr": bits(words[9], 19, 0), "b_scale_addr": bits(words[10], 19, 0),
            "out_scale_addr": bits(words[11], 19, 0),
            "a_scale_pitch": bits(words[12], 15, 0), "b_scale_pitch": bits(words[12], 31, 16),
            "bias_addr": bits(words[13], 19, 0),
            "col_scale_addr": bits(words[14], 19, 0),
            "tensor_scale_a": words[14], "tensor_scale_b": words[15],
        })
    elif d["opcode"] == OP_CONV:
        d.update(_decode_epilogue(words[1]))
        d.update(_decode_kernel(words[4], words[5]))
        d.update({
            "in_fmt": bits(words[1], 2, 0), "w_fmt": bits(words[1], 5, 3),
            "scale_mode": bits(words[1], 7, 6), "out_fmt": bits(words[1], 11, 8),
            "ih": bits(words[2], 15, 0), "iw": bits(words[2], 31, 16),
            "oc": bits(words[3], 15, 0), "groups": bits(words[3], 31, 16),
            "ch_pitch": bits(words[6], 15, 0), "in_pixel_pitch": 16 * bits(words[6], 31, 16),
            "in_addr": 16 * bits(words[7], 15, 0), "in_row_pitch": 16 * bits(words[7], 31, 16),
            "w_addr": 16 * bits(words[8], 15, 0), "w_pitch": 16 * bits(words[8], 31, 16),
            "out_addr": 16 * bits(words[9], 15, 0), "out_pitch": 16 * bits(words[9], 31, 16),
            "in_scale_addr": 16 * bits(words[10], 15, 0), "in_scale_pitch": 16 * bits(words[10], 31, 16),
            "w_scale_addr": 16 * bits(words[11], 15, 0), "w_scale_pitch": 16 * bits(words[11], 31, 16),
            "out_scale_addr": 16 * bits(words[12], 15, 0),
            "out_scale_pitch": 16 * bits(words[12], 31, 16),
            "bias_addr": 16 * bits(words[13], 15, 0), "col_scale_addr": 16 * bits(words[13], 31, 16),
            "tensor_scale_in": words[14], "tensor_scale_w": words[15],
        })
    elif d["opcode"] == OP_ATTN:
        d.update({
            "q_fmt": bits(words[1], 2, 0), "k_fmt": bits(words[1], 5, 3),
            "scale_mode": bits(words[1], 7, 6), "out_fmt": bits(words[1], 11, 8),
            "v_fmt": bits(words[1], 14, 12),
            "lq": bits(words[2], 15, 0), "lk": bits(words[2], 31, 16), "d": bits(words[3], 15, 0),
            "softmax_scale": words[12], "scratch_addr": 16 * bits(words[13], 15, 0),
        })
        for index, name in enumerate(("q", "k", "v", "out"), start=4):
            d[f"{name}_addr"] = 16 * bits(words[index], 15, 0)
            d[f"{name}_pitch"] = 16 * bits(words[index], 31, 16)
        for index, name in enumerate(("q", "k", "v", "out"), start=8):
            d[f"{name}_scale_addr"] = 16 * bits(words[index], 15, 0)
            d[f"{name}_scale_pitch"] = 16 * bits(words[index], 31, 16)
    elif d["opcode"] == OP_VECTOR:
        d.update(_decode_epilogue(words[1]))
        d.update(_decode_kernel(words[4], words[5]))
        d["scale_en"] = d.pop("col_scale_en")
        d.update({
            "in_fmt": bits(words[1], 3, 0), "out_fmt": bits(words[1], 11, 8),
            "rows": bits(words[2], 15, 0), "cols": bits(words[2], 31, 16),
            "channels": bits(words[3], 15, 0),
            "in_addr": 16 * bits(words[6], 15, 0), "in_pitch": 16 * bits(words[6], 31, 16),
            "out_addr": 16 * bits(words[7], 15, 0), "out_pitch": 16 * bits(words[7], 31, 16),
            "in_scale_addr": 16 * bits(words[8], 15, 0), "in_scale_pitch": 16 * bits(words[8], 31, 16),
            "out_scale_addr": 16 * bits(words[9], 15, 0),
            "out_scale_pitch": 16 * bits(words[9], 31, 16),
            "param_a_addr": 16 * bits(words[10], 15, 0), "param_b_addr": 16 * bits(words[10], 31, 16),
            "w_addr": 16 * bits(words[11], 15, 0), "in_pixel_pitch": 16 * bits(words[11], 31, 16),
            "eps": words[12],
        })
    return d


def _decode_epilogue(word):
    return {"bias_en": bits(word, 13, 13), "col_scale_en": bits(word, 14, 14),
            "relu": bits(word, 15, 15), "gelu": bits(word, 16, 16)}


def _decode_kernel(kernel, padding):
    return {"kh": bits(kernel, 7, 0), "kw": bits(kernel, 15, 8),
            "stride_h": bits(kernel, 19, 16), "stride_w": bits(kernel, 23, 20),
            "dilation_h": bits(kernel, 27, 24), "dilation_w": bits(kernel, 31, 28),
            "pad_top": bits(padding, 7, 0), "pad_bottom": bits(padding, 15, 8),
            "pad_left": bits(padding, 23, 16), "pad_right": bits(padding, 31, 24)}


# ----------------------------------------------------------------------------
# Sizes used by the checks and the GEMM model
# ----------------------------------------------------------------------------
def element_bytes(count, fmt):
    return ceil_div(count, 2) if fmt == nm.FMT_E2M1 else count


def out_lane_bytes(out_fmt):
    """Bytes of one 32-lane output row, and whether the format has scales."""
    if out_fmt == nm.OUT_FP32:
        return 128, False
    if out_fmt in (nm.OUT_INT8, nm.OUT_MXFP8_E4M3, nm.OUT_MXFP8_E5M2):
        return 32, out_fmt != nm.OUT_INT8
    return 16, True


def block_size(scale_mode):
    return nm.BLOCK_E4M3 if scale_mode == nm.SCALE_E4M3_16 else nm.BLOCK_E8M0


def gemm_ranges(d):
    """Inclusive scratchpad byte ranges that a GEMM may touch."""
    m, n, k = d["m"], d["n"], d["k"]
    scaled = d["scale_mode"] != nm.SCALE_NONE
    bs = block_size(d["scale_mode"])
    blocks = ceil_div(k, bs)
    padded_k = blocks * bs
    ranges = []
    a_row = element_bytes(padded_k, d["a_fmt"])
    ranges.append((d["a_addr"], d["a_addr"] + (m - 1) * d["a_pitch"] * 16 + ceil16(a_row) - 1))
    if d["b_kn"]:
        b_rows, b_row = padded_k, element_bytes(ceil_div(n, 32) * 32, d["b_fmt"])
    else:
        b_rows, b_row = n, element_bytes(padded_k, d["b_fmt"])
    ranges.append((d["b_addr"], d["b_addr"] + (b_rows - 1) * d["b_pitch"] * 16 + ceil16(b_row) - 1))
    lane_bytes, out_scaled = out_lane_bytes(d["out_fmt"])
    tiles_n = ceil_div(n, 32)
    rows_padded = ceil_div(m, 32) * 32
    ranges.append((d["out_addr"], d["out_addr"] + (rows_padded - 1) * d["out_pitch"] * 16
                   + tiles_n * lane_bytes - 1))
    if scaled:
        ranges.append((d["a_scale_addr"], d["a_scale_addr"] + (blocks - 1) * d["a_scale_pitch"] * 16
                       + rows_padded - 1))
        ranges.append((d["b_scale_addr"], d["b_scale_addr"] + (blocks - 1) * d["b_scale_pitch"] * 16
                       + ceil_div(n, 32) * 32 - 1))
    if out_scaled:
        out_blocks = tiles_n * (2 if d["out_fmt"] == nm.OUT_E2M1_E4M3 else 1)
        ranges.append((d["out_scale_addr"], d["out_scale_addr"]
                       + (out_blocks - 1) * d["a_scale_pitch"] * 16 + rows_padded - 1))
    if d["bias_en"]:
        ranges.append((d["bias_addr"], d["bias_addr"] + tiles_n * 128 - 1))
    if d["col_scale_en"] and d["scale_mode"] == nm.SCALE_NONE:
        ranges.append((d["col_scale_addr"], d["col_scale_addr"] + tiles_n * 128 - 1))
    return ranges


def dma_range(d):
    last = (d["spad_addr"] + (d["planes"] - 1) * d["spad_plane_stride"]
            + (d["rows"] - 1) * d["spad_row_stride"] + ceil16(d["row_bytes"]) - 1)
    return (d["spad_addr"], last)


def range_in_partition(first, last, mask):
    if last >= SPAD_SIZE or first > last:
        return False
    for granule in range(first >> GRANULE_SHIFT, (last >> GRANULE_SHIFT) + 1):
        if not mask >> granule & 1:
            return False
    return True


# ----------------------------------------------------------------------------
# Checks in the order of the interface table
# ----------------------------------------------------------------------------
def reserved_ok(d):
    words = d["words"]
    if bits(words[0], 23, 16):
        return False
    opcode = d["opcode"]
    if opcode != OP_VECTOR and d["subop"]:
        return False
    if opcode == OP_NOP:
        return all(word == 0 for word in words[1:])
    if opcode in (OP_DMA_LOAD, OP_DMA_STORE):
        masks = {2: 0xFFFF0000, 3: 0xFFF00000, 4: 0xFFF00000, 8: 0xFFF00000, 9: 0xFFF00000}
        if any(words[index] & mask for index, mask in masks.items()):
            return False
        return all(word == 0 for word in words[10:])
    if opcode == OP_CONV:
        if words[1] & 0xFFFE1000:
            return False
        return d["scale_mode"] == nm.SCALE_E4M3_16 or (words[14] == 0 and words[15] == 0)
    if opcode == OP_ATTN:
        masks = {1: 0xFFFF8000, 3: 0xFFFF0000, 13: 0xFFFF0000, 14: 0xFFFFFFFF, 15: 0xFFFFFFFF}
        return not any(words[index] & mask for index, mask in masks.items())
    if opcode == OP_VECTOR:
        masks = {1: 0xFFFE10F0, 3: 0xFFFF0000, 13: 0xFFFFFFFF, 14: 0xFFFFFFFF, 15: 0xFFFFFFFF}
        return not any(words[index] & mask for index, mask in masks.items())
    masks = {1: 0xFFFE0000, 3: 0xFFFF0000, 4: 0xFFF00000, 5: 0xFFF00000, 6: 0xFFF00000,
             8: 0xFFFF0000, 9: 0xFFF00000, 10: 0xFFF00000, 11: 0xFFF00000, 13: 0xFFF00000}
    if any(words[index] & mask for index, mask in masks.items()):
        return False
    return d["scale_mode"] == nm.SCALE_E4M3_16 or words[15] == 0


def check(d, granule_mask):
    """Detail code of the first failing check, or 0."""
    opcode = d["opcode"]
    if opcode > OP_VECTOR:
        return reg.DETAIL_OPCODE
    if opcode == OP_VECTOR and d["subop"] not in VECTOR_SUBOPS:
        return reg.DETAIL_OPCODE
    if not reserved_ok(d):
        return reg.DETAIL_RESERVED
    if opcode == OP_NOP:
        return 0
    if opcode == OP_CONV:
        return check_conv(d, granule_mask)
    if opcode == OP_ATTN:
        return check_attn(d, granule_mask)
    if opcode == OP_VECTOR:
        return check_vector(d, granule_mask)
    if opcode in (OP_DMA_LOAD, OP_DMA_STORE):
        if not (d["row_bytes"] and d["rows"] and d["planes"]):
            return reg.DETAIL_DIMENSION
        if d["spad_addr"] % 16 or d["spad_row_stride"] % 16 or d["spad_plane_stride"] % 16:
            return reg.DETAIL_ALIGN
        if not range_in_partition(*dma_range(d), granule_mask):
            return reg.DETAIL_PARTITION
        return 0
    if not (d["m"] and d["n"] and d["k"]):
        return reg.DETAIL_DIMENSION
    if not nm.is_supported(d["a_fmt"], d["b_fmt"], d["scale_mode"]) or d["out_fmt"] > nm.OUT_E2M1_E4M3:
        return reg.DETAIL_FORMAT
    addresses = [d["a_addr"], d["b_addr"], d["out_addr"]]
    if d["scale_mode"] != nm.SCALE_NONE:
        addresses += [d["a_scale_addr"], d["b_scale_addr"]]
    if out_lane_bytes(d["out_fmt"])[1]:
        addresses.append(d["out_scale_addr"])
    if d["bias_en"]:
        addresses.append(d["bias_addr"])
    if d["col_scale_en"] and d["scale_mode"] == nm.SCALE_NONE:
        addresses.append(d["col_scale_addr"])
    if any(address % 16 for address in addresses):
        return reg.DETAIL_ALIGN
    if not all(range_in_partition(first, last, granule_mask) for first, last in gemm_ranges(d)):
        return reg.DETAIL_PARTITION
    rows_padded = ceil_div(d["m"], 32) * 32
    scaled = d["scale_mode"] != nm.SCALE_NONE
    if (scaled or out_lane_bytes(d["out_fmt"])[1]) and d["a_scale_pitch"] * 16 < rows_padded:
        return reg.DETAIL_SCALE_PITCH
    if scaled and d["b_scale_pitch"] * 16 < ceil_div(d["n"], 32) * 32:
        return reg.DETAIL_SCALE_PITCH
    return 0


# ----------------------------------------------------------------------------
# CONV, ATTN and VECTOR shapes, ranges and checks
# ----------------------------------------------------------------------------
VECTOR_SUBOPS = (SUBOP_ELEMENTWISE, SUBOP_SOFTMAX, SUBOP_LAYERNORM, SUBOP_DWCONV)
DIMENSION_LIMIT = 65535


def ceil32(value):
    return ceil_div(value, 32) * 32


def kernel_extent(kernel, dilation):
    return dilation * (kernel - 1) + 1


def conv_output_size(d):
    """(OH, OW) of a CONV or DWCONV descriptor, or None when a size is not positive."""
    ih = d["rows"] if d["opcode"] == OP_VECTOR else d["ih"]
    iw = d["cols"] if d["opcode"] == OP_VECTOR else d["iw"]
    padded_h = ih + d["pad_top"] + d["pad_bottom"]
    padded_w = iw + d["pad_left"] + d["pad_right"]
    extent_h = kernel_extent(d["kh"], d["dilation_h"])
    extent_w = kernel_extent(d["kw"], d["dilation_w"])
    if padded_h < extent_h or padded_w < extent_w:
        return None
    return ((padded_h - extent_h) // d["stride_h"] + 1, (padded_w - extent_w) // d["stride_w"] + 1)


def kernel_ok(d):
    """The kernel, stride, dilation and padding checks shared by CONV and DWCONV."""
    if not all(d[field] for field in ("kh", "kw", "stride_h", "stride_w", "dilation_h", "dilation_w")):
        return False
    extent_h = kernel_extent(d["kh"], d["dilation_h"])
    extent_w = kernel_extent(d["kw"], d["dilation_w"])
    if d["pad_top"] >= extent_h or d["pad_bottom"] >= extent_h:
        return False
    if d["pad_left"] >= extent_w or d["pad_right"] >= extent_w:
        return False
    size = conv_output_size(d)
    return size is not None and size[0] * size[1] <= DIMENSION_LIMIT


def out_block_size(out_fmt):
    return nm.BLOCK_E4M3 if out_fmt == nm.OUT_E2M1_E4M3 else nm.BLOCK_E8M0


def out_element_bytes(lanes, out_fmt):
    """Bytes of a run of output lanes, a multiple of 32 lanes."""
    return lanes // 32 * out_lane_bytes(out_fmt)[0]


def conv_ranges(d):
    groups, oc, ch_pitch = d["groups"], d["oc"], d["ch_pitch"]
    ocp = ceil32(oc)
    k = d["kh"] * d["kw"] * ch_pitch
    oh, ow = conv_output_size(d)
    m = oh * ow
    bs = block_size(d["scale_mode"])
    ranges = [
        (d["in_addr"], d["in_addr"] + (d["ih"] - 1) * d["in_row_pitch"]
         + (d["iw"] - 1) * d["in_pixel_pitch"] + ceil16(element_bytes(groups * ch_pitch, d["in_fmt"])) - 1),
        (d["w_addr"], d["w_addr"] + ((groups - 1) * ocp + oc - 1) * d["w_pitch"]
         + ceil16(element_bytes(k, d["w_fmt"])) - 1),
        (d["out_addr"], d["out_addr"] + (m - 1) * d["out_pitch"]
         + out_element_bytes(groups * ocp, d["out_fmt"]) - 1),
    ]
    if d["scale_mode"] != nm.SCALE_NONE:
        planes = groups * ch_pitch // bs
        ranges.append((d["in_scale_addr"], d["in_scale_addr"] + (planes - 1) * d["in_scale_pitch"]
                       + ceil16(d["ih"] * d["iw"]) - 1))
        ranges.append((d["w_scale_addr"], d["w_scale_addr"] + (k // bs - 1) * d["w_scale_pitch"]
                       + groups * ocp - 1))
    if out_lane_bytes(d["out_fmt"])[1]:
        blocks = groups * ocp // out_block_size(d["out_fmt"])
        ranges.append((d["out_scale_addr"], d["out_scale_addr"] + (blocks - 1) * d["out_scale_pitch"]
                       + ceil32(m) - 1))
    if d["bias_en"]:
        ranges.append((d["bias_addr"], d["bias_addr"] + groups * ocp * 4 - 1))
    if d["col_scale_en"] and d["scale_mode"] == nm.SCALE_NONE:
        ranges.append((d["col_scale_addr"], d["col_scale_addr"] + groups * ocp * 4 - 1))
    return ranges


def check_conv(d, granule_mask):
    fields = ("ih", "iw", "oc", "groups", "ch_pitch")
    if not all(d[field] for field in fields) or not kernel_ok(d):
        return reg.DETAIL_DIMENSION
    if d["kh"] * d["kw"] * d["ch_pitch"] > DIMENSION_LIMIT:
        return reg.DETAIL_DIMENSION
    if (not nm.is_supported(d["in_fmt"], d["w_fmt"], d["scale_mode"]) or d["out_fmt"] > nm.OUT_E2M1_E4M3
            or (d["relu"] and d["gelu"])):
        return reg.DETAIL_FORMAT
    if d["ch_pitch"] % 32:
        return reg.DETAIL_ALIGN
    if not all(range_in_partition(first, last, granule_mask) for first, last in conv_ranges(d)):
        return reg.DETAIL_PARTITION
    oh, ow = conv_output_size(d)
    if d["scale_mode"] != nm.SCALE_NONE:
        if d["in_scale_pitch"] < d["ih"] * d["iw"]:
            return reg.DETAIL_SCALE_PITCH
        if d["w_scale_pitch"] < d["groups"] * ceil32(d["oc"]):
            return reg.DETAIL_SCALE_PITCH
    if out_lane_bytes(d["out_fmt"])[1] and d["out_scale_pitch"] < ceil32(oh * ow):
        return reg.DETAIL_SCALE_PITCH
    return 0


def attn_ranges(d):
    lq, lk, depth = d["lq"], d["lk"], d["d"]
    blocks = depth // 32
    key_blocks = ceil_div(lk, 32)
    ranges = [
        (d["q_addr"], d["q_addr"] + (lq - 1) * d["q_pitch"] + ceil16(element_bytes(depth, d["q_fmt"])) - 1),
        (d["k_addr"], d["k_addr"] + (lk - 1) * d["k_pitch"] + ceil16(element_bytes(depth, d["k_fmt"])) - 1),
        (d["v_addr"], d["v_addr"] + (lk - 1) * d["v_pitch"] + depth - 1),
        (d["out_addr"], d["out_addr"] + (lq - 1) * d["out_pitch"] + out_element_bytes(depth, d["out_fmt"]) - 1),
        (d["q_scale_addr"], d["q_scale_addr"] + (blocks - 1) * d["q_scale_pitch"] + ceil32(lq) - 1),
        (d["k_scale_addr"], d["k_scale_addr"] + (blocks - 1) * d["k_scale_pitch"] + ceil32(lk) - 1),
        (d["v_scale_addr"], d["v_scale_addr"] + (key_blocks - 1) * d["v_scale_pitch"] + depth - 1),
        (d["scratch_addr"], d["scratch_addr"] + attn_scratch_bytes(depth) - 1),
    ]
    if out_lane_bytes(d["out_fmt"])[1]:
        out_blocks = depth // out_block_size(d["out_fmt"])
        ranges.append((d["out_scale_addr"], d["out_scale_addr"] + (out_blocks - 1) * d["out_scale_pitch"]
                       + ceil32(lq) - 1))
    return ranges


def attn_scratch_bytes(depth):
    return 0x800 + 128 * depth


def check_attn(d, granule_mask):
    if not (d["lq"] and d["lk"] and d["d"]) or d["d"] % 32:
        return reg.DETAIL_DIMENSION
    if (d["scale_mode"] != nm.SCALE_E8M0_32 or not nm.is_supported(d["q_fmt"], d["k_fmt"], d["scale_mode"])
            or d["v_fmt"] not in (nm.FMT_E4M3, nm.FMT_E5M2) or d["out_fmt"] > nm.OUT_E2M1_E4M3):
        return reg.DETAIL_FORMAT
    if not all(range_in_partition(first, last, granule_mask) for first, last in attn_ranges(d)):
        return reg.DETAIL_PARTITION
    if d["q_scale_pitch"] < ceil32(d["lq"]) or d["k_scale_pitch"] < ceil32(d["lk"]):
        return reg.DETAIL_SCALE_PITCH
    if d["v_scale_pitch"] < d["d"]:
        return reg.DETAIL_SCALE_PITCH
    if out_lane_bytes(d["out_fmt"])[1] and d["out_scale_pitch"] < ceil32(d["lq"]):
        return reg.DETAIL_SCALE_PITCH
    return 0


def vector_shape(d):
    """(output rows, lanes per row) of a VECTOR descriptor."""
    if d["subop"] == SUBOP_DWCONV:
        oh, ow = conv_output_size(d)
        return oh * ow, ceil32(d["channels"])
    return d["rows"], ceil32(d["cols"])


def vector_uses_epilogue(d):
    return d["subop"] in (SUBOP_ELEMENTWISE, SUBOP_DWCONV)


def vector_ranges(d):
    in_lane_bytes, in_scaled = out_lane_bytes(d["in_fmt"])
    out_rows, lanes = vector_shape(d)
    runs = lanes // 32
    ranges = []
    if d["subop"] == SUBOP_DWCONV:
        ranges.append((d["in_addr"], d["in_addr"] + (d["rows"] - 1) * d["in_pitch"]
                       + (d["cols"] - 1) * d["in_pixel_pitch"] + runs * in_lane_bytes - 1))
        scale_bytes = ceil16(d["rows"] * d["cols"])
        ranges.append((d["w_addr"], d["w_addr"] + d["kh"] * d["kw"] * lanes * 4 - 1))
    else:
        ranges.append((d["in_addr"], d["in_addr"] + (d["rows"] - 1) * d["in_pitch"]
                       + runs * in_lane_bytes - 1))
        scale_bytes = ceil32(d["rows"])
    ranges.append((d["out_addr"], d["out_addr"] + (out_rows - 1) * d["out_pitch"]
                   + out_element_bytes(lanes, d["out_fmt"]) - 1))
    if in_scaled:
        ranges.append((d["in_scale_addr"], d["in_scale_addr"] + (runs - 1) * d["in_scale_pitch"]
                       + scale_bytes - 1))
    if out_lane_bytes(d["out_fmt"])[1]:
        out_blocks = lanes // out_block_size(d["out_fmt"])
        ranges.append((d["out_scale_addr"], d["out_scale_addr"] + (out_blocks - 1) * d["out_scale_pitch"]
                       + ceil32(out_rows) - 1))
    layernorm = d["subop"] == SUBOP_LAYERNORM
    if layernorm or (vector_uses_epilogue(d) and d["scale_en"]):
        ranges.append((d["param_a_addr"], d["param_a_addr"] + runs * 128 - 1))
    if layernorm or (vector_uses_epilogue(d) and d["bias_en"]):
        ranges.append((d["param_b_addr"], d["param_b_addr"] + runs * 128 - 1))
    return ranges


def check_vector(d, granule_mask):
    subop = d["subop"]
    if not (d["rows"] and d["cols"]):
        return reg.DETAIL_DIMENSION
    if subop in (SUBOP_SOFTMAX, SUBOP_LAYERNORM) and d["cols"] > 32:
        return reg.DETAIL_DIMENSION
    if subop == SUBOP_DWCONV and not (d["channels"] and kernel_ok(d)):
        return reg.DETAIL_DIMENSION
    if d["in_fmt"] not in VECTOR_IN_FORMATS or d["out_fmt"] > nm.OUT_E2M1_E4M3:
        return reg.DETAIL_FORMAT
    if vector_uses_epilogue(d) and d["relu"] and d["gelu"]:
        return reg.DETAIL_FORMAT
    if not all(range_in_partition(first, last, granule_mask) for first, last in vector_ranges(d)):
        return reg.DETAIL_PARTITION
    out_rows, _ = vector_shape(d)
    if out_lane_bytes(d["in_fmt"])[1]:
        need = d["rows"] * d["cols"] if subop == SUBOP_DWCONV else ceil32(d["rows"])
        if d["in_scale_pitch"] < need:
            return reg.DETAIL_SCALE_PITCH
    if out_lane_bytes(d["out_fmt"])[1] and d["out_scale_pitch"] < ceil32(out_rows):
        return reg.DETAIL_SCALE_PITCH
    return 0
