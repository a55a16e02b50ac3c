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
    return d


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
    masks = {1: 0xFFFE0000, 3: 0xFFFF0000, 4: 0xFFF00000, 5: 0xFFF00000, 6: 0xFFF00000,
             8: 0xFFFF0000, 9: 0xFFF00000, 10: 0xFFF00000, 11: 0xFFF00000, 13: 0xFFF00000}
    if any(words[index] & mask for index, mask in masks.items()):
        return False
    return d["scale_mode"] == nm.SCALE_E4M3_16 or words[15] == 0


def check(d, granule_mask):
    """Detail code of the first failing check, or 0."""
    opcode = d["opcode"]
    if opcode not in (OP_NOP, OP_DMA_LOAD, OP_DMA_STORE, OP_GEMM):
        return reg.DETAIL_OPCODE
    if not reserved_ok(d):
        return reg.DETAIL_RESERVED
    if opcode == OP_NOP:
        return 0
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
