#!/usr/bin/env python3
# ============================================================================
# test_cases.py
# Top-level case outputs against onnxruntime and float64
# ============================================================================
"""Expands every top-level case that holds CONV, ATTN or VECTOR jobs, takes
each job's scratchpad as the model saw it, and checks the model's results on
those exact operands against onnxruntime and float64 on the dequantized
inputs. Operands and outputs are read by the layouts of the interface
specification, not by the model's readers. Ends with TEST model_cases PASS."""

import json
import pathlib
import sys

import ml_dtypes
import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
import test_jobs as tj  # noqa: E402
from scn_model import descriptors as desc  # noqa: E402
from scn_model import jobs  # noqa: E402
from scn_model import numerics as nm  # noqa: E402
from scn_model.memory import Scratchpad  # noqa: E402

# One failure list with the shared checks of test_jobs
FAILURES = tj.FAILURES
expect = tj.expect
KINDS = ("conv", "attn", "vector")

# Element layout of each output format: element format, block size, scale kind
OUT_LAYOUT = {
    nm.OUT_FP32: (None, 0, None),
    nm.OUT_INT8: (nm.FMT_INT8, 0, None),
    nm.OUT_MXFP8_E4M3: (nm.FMT_E4M3, 32, "e8m0"),
    nm.OUT_MXFP8_E5M2: (nm.FMT_E5M2, 32, "e8m0"),
    nm.OUT_MXFP4: (nm.FMT_E2M1, 32, "e8m0"),
    nm.OUT_E2M1_E4M3: (nm.FMT_E2M1, 16, "e4m3"),
}

# Smallest normal exponent, mantissa bits and largest normal of each element format
ELEMENT_GRID = {nm.FMT_E4M3: (-6, 3, 448.0), nm.FMT_E5M2: (-14, 2, 57344.0), nm.FMT_E2M1: (0, 1, 6.0)}

GELU_SLOPE = 1.13


# ----------------------------------------------------------------------------
# Capture of each job's scratchpad
# ----------------------------------------------------------------------------
class Capture:
    def __init__(self):
        self.records = []
        self.originals = {kind: getattr(jobs, kind) for kind in KINDS}

    def __enter__(self):
        for kind in KINDS:
            setattr(jobs, kind, self.wrap(kind))
        return self

    def __exit__(self, *args):
        for kind, function in self.originals.items():
            setattr(jobs, kind, function)

    def wrap(self, kind):
        def run(spad, d):
            before = Scratchpad()
            before.data[:] = spad.data
            self.originals[kind](spad, d)
            after = Scratchpad()
            after.data[:] = spad.data
            self.records.append((kind, d, before, after))
        return run


# ----------------------------------------------------------------------------
# Layout readers of the interface specification
# ----------------------------------------------------------------------------
def read_codes(spad, addr, count, fmt):
    raw = np.frombuffer(spad.read(addr, desc.element_bytes(count, fmt)), dtype=np.uint8).astype(np.int64)
    if fmt != nm.FMT_E2M1:
        return raw[:count]
    return np.stack([raw & 0xF, raw >> 4], axis=1).reshape(-1)[:count]


def scale_values(codes, kind):
    codes = np.asarray(codes, dtype=np.int64).astype(np.uint8)
    if kind == "e4m3":
        return codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return codes.view(ml_dtypes.float8_e8m0fnu).astype(np.float64)


def read_output(spad, d, rows, lanes, scale_pitch):
    """Dequantized output [rows][lanes] and the scale of every element."""
    fmt, block, kind = OUT_LAYOUT[d["out_fmt"]]
    values = np.zeros((rows, lanes))
    scales = np.ones((rows, lanes))
    for row in range(rows):
        addr = d["out_addr"] + row * d["out_pitch"]
        if fmt is None:
            values[row] = np.frombuffer(spad.read(addr, 4 * lanes), dtype="<f4")
            continue
        values[row] = tj.ml_elements(read_codes(spad, addr, lanes, fmt), fmt)
        if kind:
            codes = [spad.read(d["out_scale_addr"] + (lane // block) * scale_pitch + row, 1)[0]
                     for lane in range(lanes)]
            scales[row] = scale_values(codes, kind)
    return values * scales, scales


def quantization_error(reference, error, scales, out_fmt):
    """Largest distance of the written value from a reference that the model
    value lies within `error` of: half a step of the element grid at the
    written scale, plus saturation past the largest normal."""
    fmt, _, _ = OUT_LAYOUT[out_fmt]
    if fmt is None:
        return np.zeros_like(reference)
    magnitude = np.abs(reference) + error
    if fmt == nm.FMT_INT8:
        return 0.5 + np.maximum(magnitude - 127.0, 0)
    emin, mantissa, largest = ELEMENT_GRID[fmt]
    with np.errstate(divide="ignore", invalid="ignore"):
        scaled = np.where(scales > 0, magnitude / scales, 0.0)
        exponent = np.maximum(np.floor(np.log2(np.maximum(scaled, 2.0 ** -200))), emin)
    step = 2.0 ** (exponent - mantissa) * scales
    return 0.5 * step + np.maximum(scaled - largest, 0) * scales


def compare(label, written, reference, error, scales, out_fmt):
    """|written - reference| within the model's own error plus the quantization."""
    limit = error + quantization_error(reference, error, scales, out_fmt)
    distance = np.abs(written - reference)
    over = ~(distance <= limit)
    used = np.max(np.where(limit > 0, distance / np.where(limit > 0, limit, 1), 0), initial=0)
    print(f"BOUND {label}: largest distance {100 * used:.1f}% of its limit")
    if over.any():
        row, lane = np.argwhere(over)[0]
        expect(False, f"{label}: {int(over.sum())} outputs beyond the bound, first at row {row} lane {lane}: "
               f"written {written[row, lane]!r}, reference {reference[row, lane]!r}, limit {limit[row, lane]:.3g}")


def epilogue_reference(acc, acc_error, bias, activation):
    """Float64 epilogue and the error that the FP32 epilogue may add."""
    y = acc + bias
    error = acc_error + 2.0 ** -24 * np.abs(y)
    if activation == nm.ACT_RELU:
        return np.maximum(y, 0), error
    if activation == nm.ACT_GELU:
        gelu = 0.5 * y * (1 + np.tanh(np.sqrt(2 / np.pi) * (y + 0.044715 * y ** 3)))
        return gelu, GELU_SLOPE * error + 2.0 ** -19 * np.abs(gelu) + 4e-9
    return y, error


# ----------------------------------------------------------------------------
# CONV
# ----------------------------------------------------------------------------
def conv_operands(spad, d):
    """Dequantized input [G*CP][IH][IW] and weights [G*OC][CP][KH][KW]."""
    groups, cp, oc = d["groups"], d["ch_pitch"], d["oc"]
    ocp = desc.ceil32(oc)
    scale_mode = d["scale_mode"]
    bs = desc.block_size(scale_mode)
    size_fmt = d["in_fmt"]
    kernel = d["kh"] * d["kw"]
    k = kernel * cp
    ta, tw = 1.0, 1.0
    if scale_mode == nm.SCALE_E4M3_16:
        ta = float(nm.bits_to_f32(d["tensor_scale_in"]))
        tw = float(nm.bits_to_f32(d["tensor_scale_w"]))
    x = np.zeros((groups * cp, d["ih"], d["iw"]))
    for iy in range(d["ih"]):
        for ix in range(d["iw"]):
            pixel = d["in_addr"] + iy * d["in_row_pitch"] + ix * d["in_pixel_pitch"]
            values = tj.ml_elements(read_codes(spad, pixel, groups * cp, size_fmt), size_fmt)
            if scale_mode != nm.SCALE_NONE:
                codes = [spad.read(d["in_scale_addr"] + plane * d["in_scale_pitch"] + iy * d["iw"] + ix, 1)[0]
                         for plane in range(groups * cp // bs)]
                values = values * np.repeat(tj.ml_scales(np.array([codes]), scale_mode)[0], bs) * ta
            x[:, iy, ix] = values
    w = np.zeros((groups * oc, cp, d["kh"], d["kw"]))
    for group in range(groups):
        for n in range(oc):
            row = group * ocp + n
            values = tj.ml_elements(read_codes(spad, d["w_addr"] + row * d["w_pitch"], k, d["w_fmt"]), d["w_fmt"])
            if scale_mode != nm.SCALE_NONE:
                codes = [spad.read(d["w_scale_addr"] + block * d["w_scale_pitch"] + row, 1)[0]
                         for block in range(k // bs)]
                values = values * np.repeat(tj.ml_scales(np.array([codes]), scale_mode)[0], bs) * tw
            w[group * oc + n] = values.reshape(d["kh"], d["kw"], cp).transpose(2, 0, 1)
    return x, w


def direct_conv(x, w, d):
    """Float64 convolution and the sums of absolute products, by shifted
    windows of the padded input."""
    groups = d["groups"]
    cp = x.shape[0] // groups
    oc = w.shape[0] // groups
    oh, ow = desc.conv_output_size(d)
    padded = np.zeros((x.shape[0], d["ih"] + d["pad_top"] + d["pad_bottom"],
                       d["iw"] + d["pad_left"] + d["pad_right"]))
    padded[:, d["pad_top"]:d["pad_top"] + d["ih"], d["pad_left"]:d["pad_left"] + d["iw"]] = x
    out = np.zeros((groups * oc, oh, ow))
    magnitude = np.zeros_like(out)
    for ky in range(d["kh"]):
        for kx in range(d["kw"]):
            top, left = ky * d["dilation_h"], kx * d["dilation_w"]
            window = padded[:, top:top + (oh - 1) * d["stride_h"] + 1:d["stride_h"],
                            left:left + (ow - 1) * d["stride_w"] + 1:d["stride_w"]]
            for group in range(groups):
                lanes = slice(group * oc, group * oc + oc)
                channels = window[group * cp:group * cp + cp]
                kernel = w[lanes, :, ky, kx]
                out[lanes] += np.einsum("nc,chw->nhw", kernel, channels)
                magnitude[lanes] += np.einsum("nc,chw->nhw", np.abs(kernel), np.abs(channels))
    return out, magnitude


def check_conv(label, d, before, after):
    x, w = conv_operands(before, d)
    exact, magnitude = direct_conv(x, w, d)
    pads = [d["pad_top"], d["pad_left"], d["pad_bottom"], d["pad_right"]]
    onnx = tj.ort_conv(x[None], w, [d["stride_h"], d["stride_w"]], [d["dilation_h"], d["dilation_w"]],
                       pads, d["groups"])[0]
    expect(onnx.shape == exact.shape, f"{label}: onnxruntime Conv shape {onnx.shape}, float64 {exact.shape}")
    expect(np.all(np.abs(onnx - exact) <= 2.0 ** -20 * magnitude + 2.0 ** -126),
           f"{label}: float64 convolution differs from onnxruntime Conv")

    groups, oc = d["groups"], d["oc"]
    ocp = desc.ceil32(oc)
    oh, ow = desc.conv_output_size(d)
    m = oh * ow
    k = d["kh"] * d["kw"] * d["ch_pitch"]
    int8_path = d["scale_mode"] == nm.SCALE_NONE
    spans = desc.ceil_div(k, 32)
    lanes = groups * ocp
    reference = np.zeros((m, lanes))
    error = np.zeros((m, lanes))
    bias = np.zeros(lanes)
    col_scale = np.ones(lanes)
    if d["bias_en"]:
        bias = np.frombuffer(before.read(d["bias_addr"], 4 * lanes), dtype="<f4").astype(np.float64)
    if int8_path and d["col_scale_en"]:
        col_scale = np.frombuffer(before.read(d["col_scale_addr"], 4 * lanes), dtype="<f4").astype(np.float64)
    for group in range(groups):
        group_exact = exact[group * oc:group * oc + oc].reshape(oc, m).T
        group_magnitude = magnitude[group * oc:group * oc + oc].reshape(oc, m).T

        # Accumulators of the model within the bound of numerics section 7.5.6
        result = jobs.conv_group_result(before, d, group)
        if int8_path:
            expect(np.array_equal(np.asarray(result, dtype=np.float64), group_exact),
                   f"{label}: INT32 sums of group {group}")
            acc_error = np.zeros_like(group_exact)
        else:
            tj.accuracy_ok(result, group_exact, group_magnitude, k, f"{label} group {group}")
            acc_error = spans * (2.0 ** -24 * group_magnitude + 2.0 ** -150) + k * 2.0 ** -52 * group_magnitude
        columns = slice(group * ocp, group * ocp + oc)
        scaled = group_exact * col_scale[columns]
        scaled_error = acc_error * np.abs(col_scale[columns]) + (2.0 ** -24 * np.abs(scaled) if int8_path else 0)
        reference[:, columns], error[:, columns] = epilogue_reference(
            scaled, scaled_error, bias[columns], jobs.activation_of(d))

    # Written output, lanes past OC of every group zero
    written, scales = read_output(after, d, m, lanes, d["out_scale_pitch"])
    used = np.zeros(lanes, dtype=bool)
    for group in range(groups):
        used[group * ocp:group * ocp + oc] = True
    expect(np.all(written[:, ~used] == 0), f"{label}: lanes past OC not zero")
    compare(f"{label} output", written[:, used], reference[:, used], error[:, used], scales[:, used],
            d["out_fmt"])


# ----------------------------------------------------------------------------
# ATTN
# ----------------------------------------------------------------------------
def attn_rows(spad, addr, pitch, rows, count, fmt):
    return np.array([tj.ml_elements(read_codes(spad, addr + row * pitch, count, fmt), fmt)
                     for row in range(rows)]).reshape(rows, count)


def e4m3_round(values):
    """Round to E4M3 to nearest even, saturating at 448 (ml-dtypes)."""
    clipped = np.clip(values, -448.0, 448.0)
    return clipped.astype(ml_dtypes.float8_e4m3fn).astype(np.float64)


def flash_reference(q, k, v, score_scale, depth):
    """Float64 flash attention by the steps of numerics section 7.6.8, with P
    quantized to MXFP8 E4M3 by the OCP rule, and a bound on the distance of
    the unit's FP32 evaluation from it. Each P element whose FP32 value may
    round to another E4M3 code adds that code's difference to the bound. A
    row whose P scale may differ gets the loose bound of test_jobs."""
    rows = q.shape[0]
    lk = k.shape[0]
    m = np.full(rows, -np.inf)
    m_error = np.zeros(rows)
    s = np.zeros(rows)
    s_error = np.zeros(rows)
    o = np.zeros((rows, depth))
    o_error = np.zeros((rows, depth))
    loose = np.zeros(rows, dtype=bool)
    for tile in range(desc.ceil_div(lk, 32)):
        keys = slice(32 * tile, min(lk, 32 * tile + 32))
        scores = q @ k[keys].T
        magnitude = np.abs(q) @ np.abs(k[keys]).T
        x = scores * score_scale
        x_error = abs(score_scale) * (blocks_of(depth) * 2.0 ** -24 + depth * 2.0 ** -52) * magnitude \
            + 2.0 ** -24 * np.abs(x)
        tile_max = x.max(axis=1)
        m_new = np.maximum(m, tile_max)
        m_new_error = np.where(tile_max >= m, x_error[np.arange(rows), x.argmax(axis=1)], m_error)
        shifted = x - m_new[:, None]
        e = np.exp(shifted)
        e_relative = x_error + m_new_error[:, None] + 2.0 ** -24 * np.abs(shifted) + 2.0 ** -22
        # The element that sets the maximum gives exp(+0.0) = 1 exactly
        e_relative[shifted == 0] = 0

        # P in E4M3 under one E8M0 scale per row
        amax = e.max(axis=1)
        spread = e_relative[np.arange(rows), e.argmax(axis=1)]
        exponent = np.floor(np.log2(amax)) - 8
        loose |= np.floor(np.log2(amax * (1 - spread))) != np.floor(np.log2(amax * (1 + spread)))
        unit = 2.0 ** exponent[:, None]
        p = e4m3_round(e / unit) * unit
        p_change = (e4m3_round(e * (1 + e_relative) / unit) - e4m3_round(e * (1 - e_relative) / unit)) * unit
        p_error = np.abs(p_change) + 2.0 ** -40 * unit

        # Rescale factor, running sum and output
        if tile == 0:
            c, c_relative = np.zeros(rows), np.zeros(rows)
        else:
            c = np.exp(m - m_new)
            c_relative = m_error + m_new_error + 2.0 ** -24 * np.abs(m - m_new) + 2.0 ** -22
        pv = p @ v[keys]
        pv_magnitude = np.abs(p) @ np.abs(v[keys])
        o_error = o_error * c[:, None] + np.abs(o) * (c * c_relative)[:, None] + p_error @ np.abs(v[keys]) \
            + 2.0 ** -23 * (pv_magnitude + np.abs(o * c[:, None] + pv))
        o = o * c[:, None] + pv
        total = e.sum(axis=1)
        s_error = s_error * c + s * c * c_relative + (e * e_relative).sum(axis=1) \
            + 2.0 ** -23 * (32 * total + s * c)
        s = s * c + total
        m, m_error = m_new, m_new_error
    y = o / s[:, None]
    error = o_error / s[:, None] + np.abs(y) * (s_error / s + 2.0 ** -22)[:, None]
    return y, error, loose


def blocks_of(depth):
    return desc.ceil_div(depth, 32)


def check_attn(label, d, before, after):
    lq, lk, depth = d["lq"], d["lk"], d["d"]
    blocks = depth // 32
    q = attn_rows(before, d["q_addr"], d["q_pitch"], lq, depth, d["q_fmt"])
    k = attn_rows(before, d["k_addr"], d["k_pitch"], lk, depth, d["k_fmt"])
    v = attn_rows(before, d["v_addr"], d["v_pitch"], lk, depth, d["v_fmt"])
    for values, addr, pitch, rows in ((q, d["q_scale_addr"], d["q_scale_pitch"], lq),
                                      (k, d["k_scale_addr"], d["k_scale_pitch"], lk)):
        for block in range(blocks):
            codes = np.frombuffer(before.read(addr + block * pitch, rows), dtype=np.uint8)
            values[:, 32 * block:32 * block + 32] *= scale_values(codes, "e8m0")[:, None]
    for tile in range(desc.ceil_div(lk, 32)):
        codes = np.frombuffer(before.read(d["v_scale_addr"] + tile * d["v_scale_pitch"], depth), dtype=np.uint8)
        v[32 * tile:32 * tile + 32] *= scale_values(codes, "e8m0")[None, :]
    score_scale = float(nm.bits_to_f32(d["softmax_scale"]))

    # Semantics: the flash reference is softmax attention up to the E4M3
    # rounding of P, which moves each weight by at most 2^-4 of itself
    reference, error, loose = flash_reference(q, k, v, score_scale, depth)
    plain = tj.attention_reference(q, k, v, score_scale)
    expect(np.all(np.abs(reference - plain) <= 2.0 ** -4 * (np.abs(tj.ort_softmax(q @ k.T * score_scale))
                                                           @ np.abs(v)) + 1e-12),
           f"{label}: flash reference differs from onnxruntime Softmax attention")
    expect(np.mean(loose) < 0.25, f"{label}: {int(loose.sum())} of {lq} rows have an uncertain P scale")
    error = np.where(loose[:, None], 2.0 ** -3 * np.max(np.abs(v), axis=0)[None, :], error)
    written, scales = read_output(after, d, lq, depth, d["out_scale_pitch"])
    compare(f"{label} output", written, reference, error, scales, d["out_fmt"])


# ----------------------------------------------------------------------------
# VECTOR
# ----------------------------------------------------------------------------
def vector_values(spad, d, addr, count, row_scale):
    """Decoded input lanes at addr, as the unit takes them (RNE_f32 of the
    scaled element)."""
    if d["in_fmt"] == nm.OUT_FP32:
        return np.frombuffer(spad.read(addr, 4 * count), dtype="<f4").astype(np.float64)
    fmt = OUT_LAYOUT[d["in_fmt"]][0]
    values = tj.ml_elements(read_codes(spad, addr, count, fmt), fmt) * scale_values([row_scale], "e8m0")[0]
    return values.astype(np.float32).astype(np.float64)


def vector_input(spad, d):
    lane_bytes, scaled = desc.out_lane_bytes(d["in_fmt"])
    if d["subop"] == desc.SUBOP_DWCONV:
        cp = desc.ceil32(d["channels"])
        image = np.zeros((cp, d["rows"], d["cols"]))
        for iy in range(d["rows"]):
            for ix in range(d["cols"]):
                pixel = d["in_addr"] + iy * d["in_pitch"] + ix * d["in_pixel_pitch"]
                for run in range(cp // 32):
                    scale = 127
                    if scaled:
                        scale = spad.read(d["in_scale_addr"] + run * d["in_scale_pitch"] + iy * d["cols"] + ix, 1)[0]
                    image[32 * run:32 * run + 32, iy, ix] = vector_values(spad, d, pixel + run * lane_bytes, 32, scale)
        return image
    lanes = desc.ceil32(d["cols"])
    rows = np.zeros((d["rows"], lanes))
    for run in range(lanes // 32):
        for row in range(d["rows"]):
            scale = 127
            if scaled:
                scale = spad.read(d["in_scale_addr"] + run * d["in_scale_pitch"] + row, 1)[0]
            rows[row, 32 * run:32 * run + 32] = vector_values(
                spad, d, d["in_addr"] + row * d["in_pitch"] + run * lane_bytes, 32, scale)
    return rows


def vector_params(spad, addr, count):
    return np.frombuffer(spad.read(addr, 4 * count), dtype="<f4").astype(np.float64)


def check_vector(label, d, before, after):
    x = vector_input(before, d)
    subop = d["subop"]
    if subop == desc.SUBOP_DWCONV:
        valid = d["channels"]
        cp = x.shape[0]
        w = vector_params(before, d["w_addr"], d["kh"] * d["kw"] * cp).reshape(d["kh"], d["kw"], cp)
        w = w.transpose(2, 0, 1)[:valid, None]
        pads = [d["pad_top"], d["pad_left"], d["pad_bottom"], d["pad_right"]]
        strides, dilations = [d["stride_h"], d["stride_w"]], [d["dilation_h"], d["dilation_w"]]
        onnx = tj.ort_conv(x[None, :valid], w, strides, dilations, pads, valid)[0]
        magnitude = tj.ort_conv(np.abs(x[None, :valid]), np.abs(w), strides, dilations, pads, valid)[0]
        rows = onnx.shape[1] * onnx.shape[2]
        acc = onnx.reshape(valid, rows).T
        # Float32 evaluation inside onnxruntime and the unit's own sum, each
        # at most one rounding per kernel position
        acc_error = (2 * d["kh"] * d["kw"] + 2) * 2.0 ** -24 * magnitude.reshape(valid, rows).T + 2.0 ** -140
    else:
        valid = d["cols"]
        rows = d["rows"]
        acc = x[:, :valid]
        acc_error = np.zeros_like(acc)
    if subop in (desc.SUBOP_ELEMENTWISE, desc.SUBOP_DWCONV):
        if d["scale_en"]:
            scale = vector_params(before, d["param_a_addr"], valid)
            acc = acc * scale
            acc_error = acc_error * np.abs(scale) + 2.0 ** -24 * np.abs(acc)
        bias = vector_params(before, d["param_b_addr"], valid) if d["bias_en"] else np.zeros(valid)
        reference, error = epilogue_reference(acc, acc_error, bias, jobs.activation_of(d))
    elif subop == desc.SUBOP_SOFTMAX:
        reference = tj.ort_softmax(acc)
        error = tj.softmax_tolerance(acc, reference)
    else:
        eps = float(nm.bits_to_f32(d["eps"]))
        gamma = vector_params(before, d["param_a_addr"], valid)
        beta = vector_params(before, d["param_b_addr"], valid)
        mean = acc.mean(axis=1, keepdims=True)
        normal = (acc - mean) / np.sqrt(((acc - mean) ** 2).mean(axis=1, keepdims=True) + eps)
        reference = normal * gamma + beta
        error = 2.0 ** -18 * (np.abs(normal * gamma) + np.abs(beta) + 1)
    lanes = desc.ceil32(valid)
    written, scales = read_output(after, d, rows, lanes, d["out_scale_pitch"])
    expect(np.all(written[:, valid:] == 0), f"{label}: lanes past {valid} not zero")
    compare(f"{label} output", written[:, :valid], reference, error, scales[:, :valid], d["out_fmt"])


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
CHECKS = {"conv": check_conv, "attn": check_attn, "vector": check_vector}


def case_kinds(spec):
    kinds = set()
    for context in spec.get("contexts", []):
        batches = context.get("batches") or [context.get("jobs", [])]
        for batch in batches:
            for job in batch["jobs"] if isinstance(batch, dict) else batch:
                kinds.add(job["kind"])
    return kinds


def main():
    checked = 0
    for path in sorted(gen_cases.CASE_DIR.glob("*.json")):
        spec = json.loads(path.read_text())
        if not case_kinds(spec) & set(KINDS):
            continue
        with Capture() as capture:
            gen_cases.expand(path.stem, spec)
        expect(capture.records, f"{path.stem}: no CONV, ATTN or VECTOR job ran in the model")
        for index, (kind, d, before, after) in enumerate(capture.records):
            label = f"{path.stem} job {index} {kind}"
            if kind == "vector":
                label += f" subop {d['subop']}"
            CHECKS[kind](label, d, before, after)
            checked += 1
        print(f"CASE {path.stem}: {len(capture.records)} jobs checked")
    expect(checked > 0, "no job checked")
    if FAILURES:
        print(f"TEST model_cases FAIL: {len(FAILURES)} checks failed")
        return 1
    print("TEST model_cases PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
