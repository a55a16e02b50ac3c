# ============================================================================
# jobs.py
# CONV, ATTN and VECTOR jobs of the block model
# ============================================================================
"""Each function reads its operands from the scratchpad model, computes the
job with the numerics of numerics.py and writes the outputs as the write-back
would. Decoded descriptors carry scratchpad addresses and pitches in bytes."""

import numpy as np

from . import descriptors as desc
from . import numerics as nm

E8M0_ONE = 0x7F
E4M3_ONE = 0x38


# ----------------------------------------------------------------------------
# Scratchpad reads
# ----------------------------------------------------------------------------
def element_codes(spad, addr, count, fmt):
    """count element codes of one row starting at addr."""
    raw = np.frombuffer(spad.read(addr, desc.element_bytes(count, fmt)), dtype=np.uint8).astype(np.int64)
    if fmt != nm.FMT_E2M1:
        return raw[:count]
    nibbles = np.empty(2 * len(raw), dtype=np.int64)
    nibbles[0::2] = raw & 0xF
    nibbles[1::2] = raw >> 4
    return nibbles[:count]


def f32_vector(spad, addr, count):
    return np.frombuffer(spad.read(addr, 4 * count), dtype="<u4").astype(np.uint32)


def scale_bytes(spad, addr, count):
    return np.frombuffer(spad.read(addr, count), dtype=np.uint8).astype(np.int64)


# ----------------------------------------------------------------------------
# Output write-back
# ----------------------------------------------------------------------------
def write_output(spad, values, valid_lanes, out_fmt, out_addr, out_pitch, scale_addr, scale_pitch,
                 first_tile=0):
    """Quantize and write rows of FP32 bits, values[rows][32 * tiles].

    Lanes at or past valid_lanes enter the quantizer as +0.0. Tile t of the
    row is written as run first_tile + t, and each tile row of 32 output rows
    writes its scale runs whole, with zero scales for rows past the last."""
    rows, lanes = values.shape
    tiles = lanes // nm.LANES
    lane_bytes, scaled = desc.out_lane_bytes(out_fmt)
    halves = 2 if out_fmt == nm.OUT_E2M1_E4M3 else 1
    values = np.array(values, dtype=np.uint32)
    values[:, valid_lanes:] = 0
    for tile_i in range(desc.ceil_div(rows, 32)):
        for tile in range(tiles):
            run = first_tile + tile
            scale_runs = [bytearray(32) for _ in range(halves)]
            for row in range(32 * tile_i, min(rows, 32 * tile_i + 32)):
                lanes_bits = [int(bits) for bits in values[row, 32 * tile:32 * tile + 32]]
                codes, scales = nm.quantize_row(lanes_bits, out_fmt)
                spad.write(out_addr + row * out_pitch + run * lane_bytes, nm.pack_elements(codes, out_fmt))
                for half, scale in enumerate(scales):
                    scale_runs[half][row - 32 * tile_i] = scale
            if scaled:
                for half in range(halves):
                    block = run * halves + half
                    spad.write(scale_addr + block * scale_pitch + 32 * tile_i, bytes(scale_runs[half]))


def activation_of(d):
    if d["gelu"]:
        return nm.ACT_GELU
    return nm.ACT_RELU if d["relu"] else nm.ACT_NONE


def epilogue_rows(acc, int8_path, col_scale, bias, activation):
    """The epilogue of section 7.6.1 on every row of acc[rows][lanes]."""
    return np.array([nm.epilogue(row, int8_path, col_scale, bias, activation) for row in acc],
                    dtype=np.uint32).reshape(acc.shape)


# ----------------------------------------------------------------------------
# CONV
# ----------------------------------------------------------------------------
def conv_input_position(d, oy, ox, ky, kx):
    iy = oy * d["stride_h"] + ky * d["dilation_h"] - d["pad_top"]
    ix = ox * d["stride_w"] + kx * d["dilation_w"] - d["pad_left"]
    inside = 0 <= iy < d["ih"] and 0 <= ix < d["iw"]
    return iy, ix, inside


def conv_group_operands(spad, d, group):
    """im2col A codes and scales, and B codes and scales, of one group."""
    oh, ow = desc.conv_output_size(d)
    ch_pitch, oc = d["ch_pitch"], d["oc"]
    ocp = desc.ceil32(oc)
    kernel = d["kh"] * d["kw"]
    k = kernel * ch_pitch
    scaled = d["scale_mode"] != nm.SCALE_NONE
    bs = desc.block_size(d["scale_mode"])
    blocks_per_position = ch_pitch // bs
    unit = E4M3_ONE if d["scale_mode"] == nm.SCALE_E4M3_16 else E8M0_ONE
    size_fmt = d["in_fmt"]

    a_codes = np.zeros((oh * ow, k), dtype=np.int64)
    a_scales = np.full((oh * ow, k // bs), unit, dtype=np.int64)
    first_channel = group * ch_pitch
    for oy in range(oh):
        for ox in range(ow):
            m = oy * ow + ox
            for ky in range(d["kh"]):
                for kx in range(d["kw"]):
                    iy, ix, inside = conv_input_position(d, oy, ox, ky, kx)
                    if not inside:
                        continue
                    position = ky * d["kw"] + kx
                    pixel = d["in_addr"] + iy * d["in_row_pitch"] + ix * d["in_pixel_pitch"]
                    codes = element_codes(spad, pixel, first_channel + ch_pitch, size_fmt)
                    a_codes[m, position * ch_pitch:(position + 1) * ch_pitch] = codes[first_channel:]
                    if scaled:
                        for q in range(blocks_per_position):
                            plane = group * blocks_per_position + q
                            addr = d["in_scale_addr"] + plane * d["in_scale_pitch"] + iy * d["iw"] + ix
                            a_scales[m, position * blocks_per_position + q] = spad.read(addr, 1)[0]

    b_codes = np.zeros((oc, k), dtype=np.int64)
    b_scales = np.zeros((oc, k // bs), dtype=np.int64)
    for n in range(oc):
        row = group * ocp + n
        b_codes[n] = element_codes(spad, d["w_addr"] + row * d["w_pitch"], k, d["w_fmt"])
        if scaled:
            for block in range(k // bs):
                b_scales[n, block] = spad.read(d["w_scale_addr"] + block * d["w_scale_pitch"] + row, 1)[0]
    return a_codes, a_scales, b_codes, b_scales


def conv_group_result(spad, d, group):
    """FP32 bits (or INT32 values on the INT8 path) [M][OC] of one group."""
    a_codes, a_scales, b_codes, b_scales = conv_group_operands(spad, d, group)
    if d["scale_mode"] == nm.SCALE_NONE:
        return nm.int8_gemm(a_codes, b_codes)
    return nm.gemm_matrix(a_codes, b_codes, d["in_fmt"], d["w_fmt"], d["scale_mode"], a_scales, b_scales,
                          d["tensor_scale_in"], d["tensor_scale_w"])


def conv(spad, d):
    oh, ow = desc.conv_output_size(d)
    m, oc = oh * ow, d["oc"]
    ocp = desc.ceil32(oc)
    int8_path = d["scale_mode"] == nm.SCALE_NONE
    activation = activation_of(d)
    for group in range(d["groups"]):
        result = conv_group_result(spad, d, group)
        acc = np.zeros((m, ocp), dtype=np.int64)
        acc[:, :oc] = np.asarray(result, dtype=np.int64) & (-1 if int8_path else 0xFFFFFFFF)
        channels = slice(group * ocp, group * ocp + ocp)
        bias = f32_vector(spad, d["bias_addr"], d["groups"] * ocp)[channels] if d["bias_en"] else None
        col_scale = None
        if int8_path and d["col_scale_en"]:
            col_scale = f32_vector(spad, d["col_scale_addr"], d["groups"] * ocp)[channels]
        values = epilogue_rows(acc, int8_path, col_scale, bias, activation)
        first_tile = group * ocp // 32
        write_output(spad, values, oc, d["out_fmt"], d["out_addr"], d["out_pitch"], d["out_scale_addr"],
                     d["out_scale_pitch"], first_tile)


# ----------------------------------------------------------------------------
# ATTN
# ----------------------------------------------------------------------------
def attn_operand(spad, addr, pitch, rows, count, fmt):
    return np.array([element_codes(spad, addr + row * pitch, count, fmt) for row in range(rows)],
                    dtype=np.int64).reshape(rows, count)


def attn_scales(spad, addr, pitch, rows, blocks):
    out = np.zeros((rows, blocks), dtype=np.int64)
    for block in range(blocks):
        out[:, block] = scale_bytes(spad, addr + block * pitch, rows)
    return out


def attn_query_block(d, q, q_scales, k, k_scales, v, v_scales):
    """Output rows y (FP32 bits) of one query block, with its per-tile trace."""
    rows = q.shape[0]
    lk, depth = d["lk"], d["d"]
    m = np.full(rows, 0xFF800000, dtype=np.uint32)
    s = np.zeros(rows, dtype=np.uint32)
    o = np.zeros((rows, depth), dtype=np.uint32)
    for tile in range(desc.ceil_div(lk, 32)):
        keys = slice(32 * tile, min(lk, 32 * tile + 32))
        length = keys.stop - keys.start

        # S tile and its epilogue
        scores = nm.gemm_matrix(q, k[keys], d["q_fmt"], d["k_fmt"], nm.SCALE_E8M0_32, q_scales, k_scales[keys])
        padded = np.zeros((rows, 32), dtype=np.uint32)
        padded[:, :length] = scores
        m, s, e, c = nm.softmax_online_step(m, s, padded, length, d["softmax_scale"])
        p_codes = np.zeros((rows, 32), dtype=np.int64)
        p_scales = np.zeros((rows, 1), dtype=np.int64)
        for row in range(rows):
            scale, codes = nm.mx_quantize_block([int(bits) for bits in e[row]], nm.FMT_E4M3)
            p_codes[row] = codes
            p_scales[row, 0] = scale

        # PV tiles and the rescale of the resident output
        pv = nm.gemm_matrix(p_codes[:, :length], v[keys].T.copy(), nm.FMT_E4M3, d["v_fmt"],
                            nm.SCALE_E8M0_32, p_scales, v_scales[:, tile:tile + 1])
        o = nm.attention_rescale(o, c, pv)
    return nm.attention_finalize(o, s)


def attn(spad, d):
    lq, lk, depth = d["lq"], d["lk"], d["d"]
    blocks = depth // 32
    q = attn_operand(spad, d["q_addr"], d["q_pitch"], lq, depth, d["q_fmt"])
    k = attn_operand(spad, d["k_addr"], d["k_pitch"], lk, depth, d["k_fmt"])
    v = attn_operand(spad, d["v_addr"], d["v_pitch"], lk, depth, d["v_fmt"])
    q_scales = attn_scales(spad, d["q_scale_addr"], d["q_scale_pitch"], lq, blocks)
    k_scales = attn_scales(spad, d["k_scale_addr"], d["k_scale_pitch"], lk, blocks)
    key_blocks = desc.ceil_div(lk, 32)
    v_scales = np.zeros((depth, key_blocks), dtype=np.int64)
    for tile in range(key_blocks):
        v_scales[:, tile] = scale_bytes(spad, d["v_scale_addr"] + tile * d["v_scale_pitch"], depth)
    y = np.zeros((lq, depth), dtype=np.uint32)
    for block in range(desc.ceil_div(lq, 32)):
        rows = slice(32 * block, min(lq, 32 * block + 32))
        y[rows] = attn_query_block(d, q[rows], q_scales[rows], k, k_scales, v, v_scales)
    write_output(spad, y, depth, d["out_fmt"], d["out_addr"], d["out_pitch"], d["out_scale_addr"],
                 d["out_scale_pitch"])


# ----------------------------------------------------------------------------
# VECTOR
# ----------------------------------------------------------------------------
def mx_to_f32(code, fmt, scale):
    """RNE_f32(element * 2^(scale - 127)), NaN for a 0xFF scale or NaN element."""
    kind, value = nm.decode_element(code, fmt)
    if scale == nm.E8M0_NAN or kind == nm.KIND_NAN:
        return nm.F32_CANONICAL_NAN
    if kind == nm.KIND_POS_INF:
        return nm.F32_POS_INF
    if kind == nm.KIND_NEG_INF:
        return nm.F32_NEG_INF
    sign = int(code) >> nm.MINIFLOAT[fmt].sign_shift & 1
    return nm.round_to_f32(sign, abs(value), nm.ELEMENT_LSB_EXP[fmt] + scale - 127)


def vector_input_run(spad, d, addr, count, scale):
    """FP32 bits of count lanes at addr in the input format."""
    if d["in_fmt"] == nm.OUT_FP32:
        return f32_vector(spad, addr, count)
    fmt = nm.OUT_ELEMENT_FORMAT[d["in_fmt"]]
    codes = element_codes(spad, addr, count, fmt)
    return np.array([mx_to_f32(code, fmt, scale) for code in codes], dtype=np.uint32)


def vector_rows(spad, d):
    """Input rows [ROWS][32 * runs] as FP32 bits, lanes past COLS as +0.0."""
    rows, cols = d["rows"], d["cols"]
    lanes = desc.ceil32(cols)
    lane_bytes, scaled = desc.out_lane_bytes(d["in_fmt"])
    values = np.zeros((rows, lanes), dtype=np.uint32)
    for run in range(lanes // 32):
        scales = scale_bytes(spad, d["in_scale_addr"] + run * d["in_scale_pitch"], rows) if scaled else None
        for row in range(rows):
            addr = d["in_addr"] + row * d["in_pitch"] + run * lane_bytes
            scale = int(scales[row]) if scaled else 0
            values[row, 32 * run:32 * run + 32] = vector_input_run(spad, d, addr, 32, scale)
    values[:, cols:] = 0
    return values


def vector_params(spad, addr, count, lanes):
    values = np.zeros(lanes, dtype=np.uint32)
    values[:count] = f32_vector(spad, addr, count)
    return values


def elementwise(values, d, scale, bias):
    """The vector form of the epilogue: scale multiply, bias add, activation."""
    if scale is not None:
        values = nm.mul_f32(values, scale)
    if bias is not None:
        values = nm.add_f32(values, bias)
    activation = activation_of(d)
    if activation == nm.ACT_RELU:
        values = nm.relu_f32(values)
    elif activation == nm.ACT_GELU:
        values = nm.gelu_f32(values)
    return np.asarray(values, dtype=np.uint32)


def dwconv_input(spad, d):
    """Input image [IH][IW][CP] as FP32 bits."""
    ih, iw = d["rows"], d["cols"]
    cp = desc.ceil32(d["channels"])
    lane_bytes, scaled = desc.out_lane_bytes(d["in_fmt"])
    image = np.zeros((ih, iw, cp), dtype=np.uint32)
    for iy in range(ih):
        for ix in range(iw):
            pixel = d["in_addr"] + iy * d["in_pitch"] + ix * d["in_pixel_pitch"]
            for run in range(cp // 32):
                scale = 0
                if scaled:
                    scale = spad.read(d["in_scale_addr"] + run * d["in_scale_pitch"] + iy * iw + ix, 1)[0]
                image[iy, ix, 32 * run:32 * run + 32] = vector_input_run(
                    spad, d, pixel + run * lane_bytes, 32, scale)
    return image


def dwconv(spad, d):
    """Depthwise convolution sums [OH*OW][CP] as FP32 bits."""
    oh, ow = desc.conv_output_size(d)
    cp = desc.ceil32(d["channels"])
    image = nm.as_f32(dwconv_input(spad, d))
    acc = np.zeros((oh, ow, cp), dtype=np.float32)
    first = True
    with np.errstate(all="ignore"):
        for ky in range(d["kh"]):
            for kx in range(d["kw"]):
                weights = nm.as_f32(f32_vector(spad, d["w_addr"] + (ky * d["kw"] + kx) * cp * 4, cp))
                x = np.zeros((oh, ow, cp), dtype=np.float32)
                for oy in range(oh):
                    for ox in range(ow):
                        iy = oy * d["stride_h"] + ky * d["dilation_h"] - d["pad_top"]
                        ix = ox * d["stride_w"] + kx * d["dilation_w"] - d["pad_left"]
                        if 0 <= iy < d["rows"] and 0 <= ix < d["cols"]:
                            x[oy, ox] = image[iy, ix]
                product = x * weights
                acc = product if first else acc + product
                first = False
    return nm.as_bits(acc.reshape(oh * ow, cp))


def vector(spad, d):
    subop = d["subop"]
    if subop == desc.SUBOP_DWCONV:
        values = dwconv(spad, d)
        valid = d["channels"]
    else:
        values = vector_rows(spad, d)
        valid = d["cols"]
    lanes = values.shape[1]
    if subop in (desc.SUBOP_ELEMENTWISE, desc.SUBOP_DWCONV):
        scale = vector_params(spad, d["param_a_addr"], valid, lanes) if d["scale_en"] else None
        bias = vector_params(spad, d["param_b_addr"], valid, lanes) if d["bias_en"] else None
        values = elementwise(values, d, scale, bias)
    elif subop == desc.SUBOP_SOFTMAX:
        values = nm.softmax_row(values, valid)
    else:
        gamma = vector_params(spad, d["param_a_addr"], valid, lanes)
        beta = vector_params(spad, d["param_b_addr"], valid, lanes)
        values = nm.layernorm_row(values, valid, gamma, beta, d["eps"])
    write_output(spad, values, valid, d["out_fmt"], d["out_addr"], d["out_pitch"], d["out_scale_addr"],
                 d["out_scale_pitch"])
