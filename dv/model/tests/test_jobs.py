#!/usr/bin/env python3
# ============================================================================
# test_jobs.py
# Self-checks of the GEMM formats, CONV, ATTN and VECTOR models
# ============================================================================
"""Checks the model against ml-dtypes decodes, float64 on the dequantized
inputs and onnxruntime graphs built with the onnx helper. Ends with
TEST model_jobs PASS."""

import pathlib
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np
import onnxruntime as ort
from onnx import TensorProto, helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import case_jobs  # noqa: E402
from scn_model import descriptors as desc  # noqa: E402
from scn_model import jobs  # noqa: E402
from scn_model import numerics as nm  # noqa: E402
from scn_model import registers as reg  # noqa: E402
from scn_model.memory import Scratchpad  # noqa: E402

FAILURES = []

ML_TYPES = {nm.FMT_E4M3: ml_dtypes.float8_e4m3fn, nm.FMT_E5M2: ml_dtypes.float8_e5m2,
            nm.FMT_E2M1: ml_dtypes.float4_e2m1fn}


def expect(condition, message):
    if not condition:
        FAILURES.append(message)
        print(f"CHECK FAILED: {message}")


# ----------------------------------------------------------------------------
# Independent decodes and onnxruntime
# ----------------------------------------------------------------------------
def ml_elements(codes, fmt):
    codes = np.asarray(codes, dtype=np.int64)
    if fmt == nm.FMT_INT8:
        return codes.astype(np.uint8).view(np.int8).astype(np.float64)
    if fmt == nm.FMT_E2M1:
        table = np.arange(16, dtype=np.uint8).view(ml_dtypes.float4_e2m1fn).astype(np.float64)
        return table[codes & 0xF]
    return (codes & 0xFF).astype(np.uint8).view(ML_TYPES[fmt]).astype(np.float64)


def ml_scales(codes, scale_mode):
    codes = np.asarray(codes, dtype=np.int64).astype(np.uint8)
    if scale_mode == nm.SCALE_E4M3_16:
        return codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return codes.view(ml_dtypes.float8_e8m0fnu).astype(np.float64)


def dequantize(codes, scales, fmt, scale_mode, tensor_scale=1.0):
    values = ml_elements(codes, fmt)
    if scale_mode == nm.SCALE_NONE:
        return values
    block = desc.block_size(scale_mode)
    expanded = np.repeat(ml_scales(scales, scale_mode), block, axis=1)[:, :codes.shape[1]]
    return values * expanded * tensor_scale


def session(nodes, inputs, outputs):
    graph = helper.make_graph(nodes, "check", inputs, outputs)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    return ort.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def ort_matmul(a, b):
    run = session([helper.make_node("MatMul", ["A", "B"], ["Y"])],
                  [helper.make_tensor_value_info("A", TensorProto.DOUBLE, list(a.shape)),
                   helper.make_tensor_value_info("B", TensorProto.DOUBLE, list(b.shape))],
                  [helper.make_tensor_value_info("Y", TensorProto.DOUBLE, None)])
    return run.run(None, {"A": a, "B": b})[0]


def ort_softmax(x):
    run = session([helper.make_node("Softmax", ["X"], ["Y"], axis=-1)],
                  [helper.make_tensor_value_info("X", TensorProto.DOUBLE, list(x.shape))],
                  [helper.make_tensor_value_info("Y", TensorProto.DOUBLE, None)])
    return run.run(None, {"X": x})[0]


def ort_conv(x, w, strides, dilations, pads, group):
    """Conv in float32, the only type that the CPU provider runs."""
    run = session([helper.make_node("Conv", ["X", "W"], ["Y"], strides=strides, dilations=dilations,
                                    pads=pads, group=group)],
                  [helper.make_tensor_value_info("X", TensorProto.FLOAT, list(x.shape)),
                   helper.make_tensor_value_info("W", TensorProto.FLOAT, list(w.shape))],
                  [helper.make_tensor_value_info("Y", TensorProto.FLOAT, None)])
    return run.run(None, {"X": x.astype(np.float32), "W": w.astype(np.float32)})[0].astype(np.float64)


def accuracy_ok(result_bits, exact, magnitude, k, label):
    """Section 7.5.6 bound, plus float64 rounding of the reference itself."""
    result = nm.as_f32(np.asarray(result_bits, dtype=np.uint32)).astype(np.float64)
    bound = desc.ceil_div(k, 32) * (2.0 ** -24 * magnitude + 2.0 ** -150) + k * 2.0 ** -52 * magnitude
    finite = np.isfinite(exact)
    error = np.abs(result - exact)
    over = finite & ~(error <= bound)
    expect(not over.any(), f"{label}: {int(over.sum())} outputs outside the accuracy bound")
    expect(np.array_equal(np.isnan(result), np.isnan(exact)), f"{label}: NaN positions differ")


# ----------------------------------------------------------------------------
# GEMM in every format pairing
# ----------------------------------------------------------------------------
PAIRS = [
    (nm.FMT_INT8, nm.FMT_INT8, nm.SCALE_NONE),
    (nm.FMT_E4M3, nm.FMT_E4M3, nm.SCALE_E8M0_32),
    (nm.FMT_E4M3, nm.FMT_E5M2, nm.SCALE_E8M0_32),
    (nm.FMT_E5M2, nm.FMT_E4M3, nm.SCALE_E8M0_32),
    (nm.FMT_E5M2, nm.FMT_E5M2, nm.SCALE_E8M0_32),
    (nm.FMT_E2M1, nm.FMT_E2M1, nm.SCALE_E8M0_32),
    (nm.FMT_E2M1, nm.FMT_E2M1, nm.SCALE_E4M3_16),
]


def random_scales(rng, rows, blocks, scale_mode):
    if scale_mode == nm.SCALE_E4M3_16:
        return rng.integers(0x08, 0x50, (rows, blocks))
    return rng.integers(118, 137, (rows, blocks))


def test_gemm_formats():
    rng = np.random.default_rng(11)
    for a_fmt, b_fmt, scale_mode in PAIRS:
        for m, n, k in ((9, 7, 200), (5, 6, 1000), (3, 4, 17)):
            a_codes = case_jobs.random_codes(rng, (m, k), a_fmt)
            b_codes = case_jobs.random_codes(rng, (n, k), b_fmt)
            label = f"GEMM {a_fmt}x{b_fmt} mode {scale_mode} {m}x{n}x{k}"
            if scale_mode == nm.SCALE_NONE:
                acc = nm.int8_gemm(a_codes, b_codes)
                exact = ml_elements(a_codes, a_fmt) @ ml_elements(b_codes, b_fmt).T
                expect(np.array_equal(acc.astype(np.float64), exact), f"{label}: INT32 sums")
                onnx = ort_matmul(ml_elements(a_codes, a_fmt), ml_elements(b_codes, b_fmt).T.copy())
                expect(np.array_equal(onnx, exact), f"{label}: onnxruntime MatMul")
                scales = rng.uniform(2.0 ** -10, 2.0 ** -3, n).astype(np.float32).view(np.uint32)
                row = nm.epilogue(acc[0], True, scales, None, nm.ACT_NONE)
                want = (exact[0] * scales.view(np.float32).astype(np.float64)).astype(np.float32)
                expect(np.array_equal(row, want.view(np.uint32)), f"{label}: column scale rounding")
                continue
            bs = desc.block_size(scale_mode)
            blocks = desc.ceil_div(k, bs)
            a_scales = random_scales(rng, m, blocks, scale_mode)
            b_scales = random_scales(rng, n, blocks, scale_mode)
            ta, tb = (0.75, 2.5) if scale_mode == nm.SCALE_E4M3_16 else (1.0, 1.0)
            result = nm.gemm_matrix(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                                    nm.f32_to_bits(ta), nm.f32_to_bits(tb))
            a_values = dequantize(a_codes, a_scales, a_fmt, scale_mode, ta)
            b_values = dequantize(b_codes, b_scales, b_fmt, scale_mode, tb)
            exact = a_values @ b_values.T
            onnx = ort_matmul(a_values, b_values.T.copy())
            expect(np.allclose(onnx, exact, rtol=1e-12, atol=0), f"{label}: onnxruntime MatMul")
            accuracy_ok(result, onnx, np.abs(a_values) @ np.abs(b_values).T, k, label)


def test_large_then_small():
    """The adversarial patterns of the cases stay within the bound, and the
    FP formats round away from the once-rounded exact sum."""
    for a_fmt, b_fmt, scale_mode in PAIRS:
        m, n = 5, 7
        k = 1042 if scale_mode == nm.SCALE_NONE else 500
        bs = desc.block_size(scale_mode)
        a_codes = np.zeros((m, k), dtype=np.int64)
        b_codes = np.zeros((n, k), dtype=np.int64)
        a_scales = np.zeros((m, desc.ceil_div(k, bs)), dtype=np.int64)
        b_scales = np.zeros((n, desc.ceil_div(k, bs)), dtype=np.int64)
        case_jobs.pattern_large_then_small({}, a_fmt, b_fmt, scale_mode, a_codes, b_codes, a_scales, b_scales)
        label = f"large then small {a_fmt}x{b_fmt} mode {scale_mode}"
        if scale_mode == nm.SCALE_NONE:
            acc = nm.int8_gemm(a_codes, b_codes)
            differs = 0
            for column in range(n):
                scale_bits = 0x3F800001 + column
                scale = Fraction(float(nm.bits_to_f32(scale_bits)))
                for row in range(m):
                    value = int(acc[row, column])
                    once = nm.int32_to_f32(value, scale_bits)
                    exact = Fraction(value) * scale
                    want = nm.round_to_f32(exact < 0, abs(exact.numerator), 0) if exact.denominator == 1 else None
                    twice = nm.f32_to_bits(np.float32(nm.bits_to_f32(nm.round_signed_to_f32(value, 0)))
                                           * nm.bits_to_f32(scale_bits))
                    if want is None:
                        want = nm.f32_to_bits(np.float32(float(exact)))
                    expect(once == want, f"{label}: column scale rounding at {row},{column}")
                    differs += once != twice
            expect(differs > 0, f"{label}: no output separates one rounding from two")
            continue
        ta, tb = (1.5, 0.5) if scale_mode == nm.SCALE_E4M3_16 else (1.0, 1.0)
        result = nm.gemm_matrix(a_codes, b_codes, a_fmt, b_fmt, scale_mode, a_scales, b_scales,
                                nm.f32_to_bits(ta), nm.f32_to_bits(tb))
        a_values = dequantize(a_codes, a_scales, a_fmt, scale_mode, ta)
        b_values = dequantize(b_codes, b_scales, b_fmt, scale_mode, tb)
        exact = a_values @ b_values.T
        accuracy_ok(result, exact, np.abs(a_values) @ np.abs(b_values).T, k, label)
        once = exact.astype(np.float32).view(np.uint32)
        expect(np.any(once != result), f"{label}: the pattern never rounds away from the exact sum")


# ----------------------------------------------------------------------------
# CONV against onnxruntime
# ----------------------------------------------------------------------------
CONV_SHAPES = [
    # ih, iw, channels, groups, oc, kh, kw, strides, dilations, pads (top, left, bottom, right)
    (7, 8, 40, 1, 9, 3, 3, (2, 2), (1, 1), (1, 2, 0, 1)),
    (9, 7, 20, 2, 5, 3, 2, (1, 2), (2, 1), (2, 0, 1, 1)),
    (6, 6, 1, 5, 3, 2, 3, (1, 1), (1, 2), (1, 3, 0, 2)),
]


def conv_descriptor(shape, in_fmt, w_fmt, scale_mode, spad, rng):
    """Places random operands in spad and returns the decoded CONV with the
    dequantized input [C][IH][IW] and weights [G*OC][C][KH][KW]."""
    ih, iw, channels, groups, oc, kh, kw, strides, dilations, pads = shape
    ch_pitch = desc.ceil32(channels)
    ocp = desc.ceil32(oc)
    bs = desc.block_size(scale_mode)
    k = kh * kw * ch_pitch
    c = {"in_fmt": in_fmt, "w_fmt": w_fmt, "scale_mode": scale_mode, "out_fmt": nm.OUT_FP32,
         "ih": ih, "iw": iw, "oc": oc, "groups": groups, "kh": kh, "kw": kw, "ch_pitch": ch_pitch,
         "stride_h": strides[0], "stride_w": strides[1], "dilation_h": dilations[0],
         "dilation_w": dilations[1], "pad_top": pads[0], "pad_left": pads[1], "pad_bottom": pads[2],
         "pad_right": pads[3], "tensor_scale_in": nm.f32_to_bits(0.5), "tensor_scale_w": nm.f32_to_bits(3.0)}
    total = groups * ch_pitch
    pixels = case_jobs.random_codes(rng, (ih * iw, total), in_fmt)
    pixel_pitch = desc.ceil16(desc.element_bytes(total, in_fmt)) + 16
    c.update({"in_addr": 0, "in_pixel_pitch": pixel_pitch, "in_row_pitch": iw * pixel_pitch + 32})
    for iy in range(ih):
        for ix in range(iw):
            spad.write(iy * c["in_row_pitch"] + ix * pixel_pitch,
                       case_jobs.pack_row(pixels[iy * iw + ix], in_fmt, pixel_pitch))
    weights = case_jobs.random_codes(rng, (groups * ocp, kh * kw, ch_pitch), w_fmt)
    weights[:, :, channels:] = 0
    weights = weights.reshape(groups * ocp, k)
    c.update({"w_addr": 0x40000, "w_pitch": desc.ceil16(desc.element_bytes(k, w_fmt))})
    spad.write(0x40000, case_jobs.element_image(weights, w_fmt, c["w_pitch"]))
    in_scales = np.zeros((ih * iw, total // bs), dtype=np.int64)
    w_scales = np.zeros((groups * ocp, k // bs), dtype=np.int64)
    if scale_mode != nm.SCALE_NONE:
        in_scales = random_scales(rng, ih * iw, total // bs, scale_mode)
        w_scales = random_scales(rng, groups * ocp, k // bs, scale_mode)
        c.update({"in_scale_addr": 0x80000, "in_scale_pitch": desc.ceil16(ih * iw) + 16,
                  "w_scale_addr": 0xA0000, "w_scale_pitch": desc.ceil16(groups * ocp)})
        spad.write(0x80000, case_jobs.scale_image(in_scales, c["in_scale_pitch"]))
        spad.write(0xA0000, case_jobs.scale_image(w_scales, c["w_scale_pitch"]))
    oh, ow = desc.conv_output_size(dict(c, opcode=desc.OP_CONV))
    c.update({"out_addr": 0xC0000, "out_pitch": groups * ocp * 4})
    d = desc.decode(desc.conv(c))
    expect(desc.check(d, 0xFFFFFFFF) == 0, f"legal CONV {shape} rejected")

    # Dequantized NCHW tensors of the used channels
    ta, tw = (0.5, 3.0) if scale_mode == nm.SCALE_E4M3_16 else (1.0, 1.0)
    x_values = dequantize(pixels, in_scales, in_fmt, scale_mode, ta).reshape(ih, iw, groups, ch_pitch)
    x = x_values[:, :, :, :channels].transpose(2, 3, 0, 1).reshape(groups * channels, ih, iw)
    w_values = dequantize(weights, w_scales, w_fmt, scale_mode, tw).reshape(groups, ocp, kh, kw, ch_pitch)
    w = w_values[:, :oc, :, :, :channels].transpose(0, 1, 4, 2, 3).reshape(groups * oc, channels, kh, kw)
    return d, x, w, (oh, ow)


def direct_conv(x, w, d, groups, out_size):
    """Float64 convolution by its definition, without im2col."""
    channels = x.shape[0] // groups
    oc = w.shape[0] // groups
    oh, ow = out_size
    out = np.zeros((groups * oc, oh, ow))
    magnitude = np.zeros_like(out)
    for oy in range(oh):
        for ox in range(ow):
            for ky in range(d["kh"]):
                for kx in range(d["kw"]):
                    iy = oy * d["stride_h"] + ky * d["dilation_h"] - d["pad_top"]
                    ix = ox * d["stride_w"] + kx * d["dilation_w"] - d["pad_left"]
                    if not (0 <= iy < x.shape[1] and 0 <= ix < x.shape[2]):
                        continue
                    for group in range(groups):
                        pixel = x[group * channels:(group + 1) * channels, iy, ix]
                        kernel = w[group * oc:(group + 1) * oc, :, ky, kx]
                        out[group * oc:(group + 1) * oc, oy, ox] += kernel @ pixel
                        magnitude[group * oc:(group + 1) * oc, oy, ox] += np.abs(kernel) @ np.abs(pixel)
    return out, magnitude


def test_conv():
    rng = np.random.default_rng(12)
    for index, shape in enumerate(CONV_SHAPES):
        for a_fmt, b_fmt, scale_mode in PAIRS[index::2]:
            spad = Scratchpad()
            d, x, w, out_size = conv_descriptor(shape, a_fmt, b_fmt, scale_mode, spad, rng)
            groups = d["groups"]
            label = f"CONV {shape[:5]} formats {a_fmt}x{b_fmt} mode {scale_mode}"
            reference, magnitude = direct_conv(x, w, d, groups, out_size)
            pads = [d["pad_top"], d["pad_left"], d["pad_bottom"], d["pad_right"]]
            onnx = ort_conv(x[None], w, [d["stride_h"], d["stride_w"]], [d["dilation_h"], d["dilation_w"]],
                            pads, groups)[0]
            expect(onnx.shape == reference.shape, f"{label}: output shape {onnx.shape}")
            expect(np.all(np.abs(onnx - reference) <= 2.0 ** -20 * (magnitude + 2.0 ** -100)),
                   f"{label}: direct convolution differs from onnxruntime Conv")
            oc = d["oc"]
            k = d["kh"] * d["kw"] * d["ch_pitch"]
            for group in range(groups):
                result = jobs.conv_group_result(spad, d, group)
                exact = reference[group * oc:(group + 1) * oc].reshape(oc, -1).T
                bound = magnitude[group * oc:(group + 1) * oc].reshape(oc, -1).T
                if scale_mode == nm.SCALE_NONE:
                    expect(np.array_equal(np.asarray(result, dtype=np.float64), exact), f"{label}: INT32 sums")
                else:
                    accuracy_ok(result, exact, bound, k, f"{label} group {group}")

            # Output layout through the job, FP32 out
            jobs.conv(spad, d)
            rows = out_size[0] * out_size[1]
            ocp = desc.ceil32(oc)
            for group in range(groups):
                raw = spad.read(d["out_addr"] + (rows - 1) * d["out_pitch"] + group * ocp * 4, ocp * 4)
                lanes = np.frombuffer(raw, dtype="<u4")
                expect(np.all(lanes[oc:] == 0), f"{label}: lanes past OC of group {group} not zero")
                result = np.asarray(jobs.conv_group_result(spad, d, group))[rows - 1]
                if scale_mode == nm.SCALE_NONE:
                    result = [nm.round_signed_to_f32(int(value), 0) for value in result]
                expect(np.array_equal(lanes[:oc], np.asarray(result, dtype=np.uint32)),
                       f"{label}: last output row of group {group}")


# ----------------------------------------------------------------------------
# Softmax, ATTN and VECTOR
# ----------------------------------------------------------------------------
def test_softmax():
    rng = np.random.default_rng(13)
    rows = (rng.standard_normal((200, 32)) * 8).astype(np.float32)
    for length in (1, 5, 29, 32):
        result = nm.as_f32(nm.softmax_row(rows.view(np.uint32), length)).astype(np.float64)
        onnx = ort_softmax(rows[:, :length].astype(np.float64))
        error = np.abs(result[:, :length] - onnx)
        expect(np.all(error <= softmax_tolerance(rows[:, :length], onnx)),
               f"softmax over {length} lanes differs from onnxruntime by {np.max(error / np.maximum(onnx, 1e-38)):.2e}")
        expect(np.all(result[:, length:] == 0), f"softmax lanes past {length} not zero")


def test_online_softmax():
    """The key-tile recurrence of the attention epilogue (m, s, e and the
    rescale c) against onnxruntime Softmax over the whole row. The weight of
    key i is e_i times the later tiles' c over the final s."""
    rng = np.random.default_rng(16)
    for keys in (32, 77, 256):
        scores = (rng.standard_normal((64, desc.ceil32(keys))) * 6).astype(np.float32)
        scores[:, keys:] = 0
        scale = nm.f32_to_bits(0.7)
        m = np.full(64, 0xFF800000, dtype=np.uint32)
        s = np.zeros(64, dtype=np.uint32)
        weights = np.zeros((64, desc.ceil32(keys)))
        tiles = desc.ceil_div(keys, 32)
        for tile in range(tiles):
            length = min(32, keys - 32 * tile)
            lanes = slice(32 * tile, 32 * tile + 32)
            m, s, e, c = nm.softmax_online_step(m, s, scores[:, lanes].view(np.uint32), length, scale)
            weights[:, :32 * tile] *= nm.as_f32(c).astype(np.float64)[:, None]
            weights[:, lanes] = nm.as_f32(e).astype(np.float64)
            expect(np.all(weights[:, 32 * tile + length:32 * tile + 32] == 0),
                   f"online softmax over {keys} keys: masked lanes of tile {tile} not zero")
        weights /= nm.as_f32(s).astype(np.float64)[:, None]
        x = scores[:, :keys].astype(np.float64) * float(nm.bits_to_f32(scale))
        onnx = ort_softmax(x)
        # Each tile adds the rounding of its rescale factor and of the sum
        tolerance = softmax_tolerance(x, onnx) + 2.0 ** -22 * tiles * onnx
        error = np.abs(weights[:, :keys] - onnx)
        expect(np.all(error <= tolerance),
               f"online softmax over {keys} keys differs from onnxruntime by {np.max(error / tolerance):.2f} "
               "of the tolerance")


def softmax_tolerance(x, reference):
    """The rounding of x - m moves exp by |x - m| * 2^-24 of itself, and exp,
    the tree sum, recip and the product add a few ulps."""
    x = np.asarray(x, dtype=np.float64)
    spread = np.abs(x - x.max(axis=1, keepdims=True))
    return 2.0 ** -23 * (spread + 8) * reference + 2.0 ** -140


def attention_reference(q, k, v, score_scale):
    scores = q @ k.T * score_scale
    weights = ort_softmax(scores)
    return weights @ v


def test_attn():
    rng = np.random.default_rng(14)
    for lq, lk, depth, q_fmt, k_fmt, v_fmt in ((40, 77, 64, nm.FMT_E4M3, nm.FMT_E5M2, nm.FMT_E4M3),
                                               (33, 64, 128, nm.FMT_E2M1, nm.FMT_E2M1, nm.FMT_E5M2)):
        spad = Scratchpad()
        q_codes, q_scales = case_jobs.gaussian_mx(rng, lq, depth, q_fmt, nm.SCALE_E8M0_32)
        k_codes, k_scales = case_jobs.gaussian_mx(rng, lk, depth, k_fmt, nm.SCALE_E8M0_32)
        v_rows, v_block_scales = case_jobs.gaussian_mx(rng, depth, desc.ceil32(lk), v_fmt, nm.SCALE_E8M0_32)
        v_codes = v_rows.T[:lk]
        a = {"q_fmt": q_fmt, "k_fmt": k_fmt, "v_fmt": v_fmt, "out_fmt": nm.OUT_FP32, "lq": lq, "lk": lk,
             "d": depth, "softmax_scale": nm.f32_to_bits(1 / np.sqrt(depth))}
        for name, codes, fmt, base in (("q", q_codes, q_fmt, 0), ("k", k_codes, k_fmt, 0x20000),
                                       ("v", v_codes, v_fmt, 0x40000)):
            a[f"{name}_pitch"] = desc.ceil16(desc.element_bytes(depth, fmt)) + 16
            a[f"{name}_addr"] = base
            spad.write(base, case_jobs.element_image(codes, fmt, a[f"{name}_pitch"]))
        a.update({"q_scale_addr": 0x60000, "q_scale_pitch": desc.ceil32(lq),
                  "k_scale_addr": 0x62000, "k_scale_pitch": desc.ceil32(lk),
                  "v_scale_addr": 0x64000, "v_scale_pitch": depth + 16,
                  "scratch_addr": 0x70000, "out_addr": 0x90000, "out_pitch": depth * 4})
        spad.write(0x60000, case_jobs.scale_image(q_scales, a["q_scale_pitch"]))
        spad.write(0x62000, case_jobs.scale_image(k_scales, a["k_scale_pitch"]))
        for tile in range(desc.ceil_div(lk, 32)):
            spad.write(0x64000 + tile * a["v_scale_pitch"], bytes(int(s) for s in v_block_scales[:, tile]))
        d = desc.decode(desc.attn(a))
        expect(desc.check(d, 0xFFFFFFFF) == 0, f"legal ATTN {lq}x{lk}x{depth} rejected")
        jobs.attn(spad, d)
        out = np.array([np.frombuffer(spad.read(0x90000 + row * depth * 4, depth * 4), dtype="<u4")
                        for row in range(lq)], dtype=np.uint32)
        result = nm.as_f32(out).astype(np.float64)
        q = dequantize(q_codes, q_scales, q_fmt, nm.SCALE_E8M0_32)
        k = dequantize(k_codes, k_scales, k_fmt, nm.SCALE_E8M0_32)
        v = dequantize(v_rows, v_block_scales, v_fmt, nm.SCALE_E8M0_32).T[:lk]
        reference = attention_reference(q, k, v, float(nm.bits_to_f32(a["softmax_scale"])))
        # P carries three mantissa bits, so each weight is off by at most 2^-4 of itself
        limit = 2.0 ** -3 * np.max(np.abs(v), axis=0)
        expect(np.all(np.abs(result - reference) <= limit),
               f"ATTN {lq}x{lk}x{depth} far from float64 attention")
        expect(spad.read(0x90000 + lq * depth * 4, depth * 4) == bytes(depth * 4), "ATTN row past LQ written")


def vector_descriptor(subop, rows, cols, in_fmt, spad, rng, **fields):
    lanes = desc.ceil32(cols)
    lane_bytes, scaled = desc.out_lane_bytes(in_fmt)
    image, pitch, scales = case_jobs.vector_input_image(rng, rows, lanes, in_fmt, 3.0, 16)
    spad.write(0, image)
    v = {"subop": subop, "in_fmt": in_fmt, "out_fmt": nm.OUT_FP32, "rows": rows, "cols": cols,
         "in_addr": 0, "in_pitch": pitch, "out_addr": 0x40000, "out_pitch": lanes * 4,
         "param_a_addr": 0x60000, "param_b_addr": 0x61000}
    v.update(fields)
    if scaled:
        v.update({"in_scale_addr": 0x20000, "in_scale_pitch": desc.ceil32(rows)})
        spad.write(0x20000, case_jobs.scale_image(scales, v["in_scale_pitch"]))
    d = desc.decode(desc.vector(v))
    expect(desc.check(d, 0xFFFFFFFF) == 0, f"legal VECTOR subop {subop} rejected")
    return d, image, pitch, scales


def vector_output(spad, d, rows, lanes):
    return np.array([np.frombuffer(spad.read(d["out_addr"] + row * d["out_pitch"], lanes * 4), dtype="<u4")
                     for row in range(rows)], dtype=np.uint32)


def test_vector_input_decode():
    """RNE_f32(element x 2^(scale - 127)) against ml-dtypes and float64."""
    for fmt in (nm.FMT_E4M3, nm.FMT_E5M2, nm.FMT_E2M1):
        count = 16 if fmt == nm.FMT_E2M1 else 256
        values = ml_elements(np.arange(count), fmt)
        for scale in (0, 1, 20, 127, 140, 250, 254):
            for code in range(count):
                got = jobs.mx_to_f32(code, fmt, scale)
                with np.errstate(over="ignore"):
                    want = np.float32(values[code] * 2.0 ** (scale - 127)).view(np.uint32)
                if np.isnan(values[code]):
                    want = nm.F32_CANONICAL_NAN
                expect(got == int(want), f"MX input decode fmt {fmt} code {code:#x} scale {scale}")
        expect(jobs.mx_to_f32(1, fmt, 0xFF) == nm.F32_CANONICAL_NAN, f"scale 0xFF not NaN, fmt {fmt}")


def test_vector():
    rng = np.random.default_rng(15)

    # ELEMENTWISE against NumPy float32 operations
    spad = Scratchpad()
    d, image, pitch, _ = vector_descriptor(desc.SUBOP_ELEMENTWISE, 37, 45, nm.OUT_FP32, spad, rng,
                                           scale_en=1, bias_en=1, relu=1)
    scale = rng.uniform(0.5, 2, 64).astype(np.float32)
    bias = rng.standard_normal(64).astype(np.float32)
    spad.write(0x60000, scale.tobytes())
    spad.write(0x61000, bias.tobytes())
    jobs.vector(spad, d)
    x = np.array([np.frombuffer(image[row * pitch:row * pitch + 256], dtype=np.float32) for row in range(37)])
    want = np.maximum(x * scale + bias, 0).astype(np.float32)
    want[:, 45:] = 0
    expect(np.array_equal(vector_output(spad, d, 37, 64), want.view(np.uint32)), "ELEMENTWISE rows")

    # SOFTMAX of MX rows against onnxruntime on the decoded values
    spad = Scratchpad()
    d, _, _, _ = vector_descriptor(desc.SUBOP_SOFTMAX, 33, 30, nm.OUT_MXFP8_E4M3, spad, rng)
    x = jobs.vector_rows(spad, d)
    jobs.vector(spad, d)
    result = nm.as_f32(vector_output(spad, d, 33, 32)).astype(np.float64)
    onnx = ort_softmax(nm.as_f32(x[:, :30]).astype(np.float64))
    tolerance = softmax_tolerance(nm.as_f32(x[:, :30]), onnx)
    expect(np.all(np.abs(result[:, :30] - onnx) <= tolerance), "SOFTMAX of MXFP8 rows")

    # LAYERNORM against float64
    spad = Scratchpad()
    d, _, _, _ = vector_descriptor(desc.SUBOP_LAYERNORM, 20, 24, nm.OUT_FP32, spad, rng,
                                   eps=nm.f32_to_bits(1e-3))
    gamma = rng.uniform(0.5, 2, 32).astype(np.float32)
    beta = rng.standard_normal(32).astype(np.float32)
    spad.write(0x60000, gamma.tobytes())
    spad.write(0x61000, beta.tobytes())
    x = nm.as_f32(jobs.vector_rows(spad, d)).astype(np.float64)[:, :24]
    jobs.vector(spad, d)
    result = nm.as_f32(vector_output(spad, d, 20, 32)).astype(np.float64)
    mean = x.mean(axis=1, keepdims=True)
    reference = (x - mean) / np.sqrt(((x - mean) ** 2).mean(axis=1, keepdims=True) + 1e-3) * gamma[:24] + beta[:24]
    expect(np.all(np.abs(result[:, :24] - reference) <= 2.0 ** -18 * (np.abs(reference) + 8)), "LAYERNORM rows")
    expect(np.all(result[:, 24:] == 0), "LAYERNORM lanes past COLS not zero")

    # DWCONV against onnxruntime Conv with one group per channel
    spad = Scratchpad()
    ih, iw, channels = 7, 9, 40
    image, pitch, _ = case_jobs.vector_input_image(rng, ih * iw, 64, nm.OUT_FP32, 2.0, 0)
    spad.write(0, image)
    kernels = rng.standard_normal((3, 3, 64)).astype(np.float32)
    spad.write(0x30000, kernels.tobytes())
    v = {"subop": desc.SUBOP_DWCONV, "in_fmt": nm.OUT_FP32, "out_fmt": nm.OUT_FP32, "rows": ih, "cols": iw,
         "channels": channels, "kh": 3, "kw": 3, "stride_h": 2, "stride_w": 1, "dilation_h": 1,
         "dilation_w": 2, "pad_top": 1, "pad_bottom": 2, "pad_left": 0, "pad_right": 1,
         "in_addr": 0, "in_pitch": iw * pitch, "in_pixel_pitch": pitch, "w_addr": 0x30000,
         "out_addr": 0x40000, "out_pitch": 256}
    d = desc.decode(desc.vector(v))
    expect(desc.check(d, 0xFFFFFFFF) == 0, "legal DWCONV rejected")
    jobs.vector(spad, d)
    oh, ow = desc.conv_output_size(d)
    result = nm.as_f32(vector_output(spad, d, oh * ow, 64)).astype(np.float64)
    x = np.frombuffer(image, dtype=np.float32).reshape(ih, iw, 64)[:, :, :channels].transpose(2, 0, 1)
    w = kernels[:, :, :channels].transpose(2, 0, 1)[:, None]
    onnx = ort_conv(x[None], w, [2, 1], [1, 2], [1, 0, 2, 1], channels)[0]
    onnx = onnx.reshape(channels, -1).T
    magnitude = ort_conv(np.abs(x)[None], np.abs(w), [2, 1], [1, 2], [1, 0, 2, 1], channels)[0].reshape(channels, -1).T
    expect(onnx.shape == (oh * ow, channels), "DWCONV output shape")
    expect(np.all(np.abs(result[:, :channels] - onnx) <= 2.0 ** -20 * magnitude + 2.0 ** -140),
           "DWCONV differs from onnxruntime Conv")
    expect(np.all(result[:, channels:] == 0), "DWCONV lanes past CHANNELS not zero")


# ----------------------------------------------------------------------------
# Descriptor checks of CONV, ATTN and VECTOR
# ----------------------------------------------------------------------------
def test_checks():
    conv = {"in_fmt": nm.FMT_E4M3, "w_fmt": nm.FMT_E4M3, "scale_mode": 1, "out_fmt": nm.OUT_MXFP8_E4M3,
            "ih": 10, "iw": 10, "oc": 40, "groups": 2, "kh": 3, "kw": 3, "pad_top": 2, "pad_bottom": 2,
            "ch_pitch": 64, "in_pixel_pitch": 128, "in_addr": 0, "in_row_pitch": 1280,
            "w_addr": 0x4000, "w_pitch": 576, "out_addr": 0xC000, "out_pitch": 64,
            "in_scale_addr": 0x10000, "in_scale_pitch": 112, "w_scale_addr": 0x11000, "w_scale_pitch": 128,
            "out_scale_addr": 0x12000, "out_scale_pitch": 96}
    mask = 0x7
    cases = [({}, 0), ({"ch_pitch": 48}, reg.DETAIL_ALIGN), ({"groups": 0}, reg.DETAIL_DIMENSION),
             ({"pad_top": 3}, reg.DETAIL_DIMENSION), ({"ih": 1, "pad_top": 0, "pad_bottom": 1}, reg.DETAIL_DIMENSION),
             ({"w_fmt": nm.FMT_E2M1}, reg.DETAIL_FORMAT), ({"relu": 1, "gelu": 1}, reg.DETAIL_FORMAT),
             ({"out_fmt": 6}, reg.DETAIL_FORMAT), ({"in_scale_pitch": 96}, reg.DETAIL_SCALE_PITCH),
             ({"w_scale_pitch": 112}, reg.DETAIL_SCALE_PITCH), ({"out_scale_pitch": 80}, reg.DETAIL_SCALE_PITCH),
             ({"out_addr": 0x17FF0}, reg.DETAIL_PARTITION), ({"kh": 0}, reg.DETAIL_DIMENSION)]
    for change, detail in cases:
        d = desc.decode(desc.conv(dict(conv, **change)))
        expect(desc.check(d, mask) == detail, f"CONV check {change}: {desc.check(d, mask)} not {detail}")
    words = desc.conv(conv)
    words[1] |= 1 << 12
    expect(desc.check(desc.decode(words), mask) == reg.DETAIL_RESERVED, "CONV reserved bit 12 accepted")
    words = desc.conv(conv)
    words[14] = 1
    expect(desc.check(desc.decode(words), mask) == reg.DETAIL_RESERVED, "CONV word 14 accepted in mode 1")

    attn = {"q_fmt": nm.FMT_E2M1, "k_fmt": nm.FMT_E2M1, "v_fmt": nm.FMT_E4M3, "out_fmt": nm.OUT_FP32,
            "lq": 77, "lk": 77, "d": 64, "q_addr": 0, "q_pitch": 32, "k_addr": 0x1000, "k_pitch": 32,
            "v_addr": 0x2000, "v_pitch": 64, "out_addr": 0x4000, "out_pitch": 256,
            "q_scale_addr": 0xA000, "q_scale_pitch": 96, "k_scale_addr": 0xA100, "k_scale_pitch": 96,
            "v_scale_addr": 0xA200, "v_scale_pitch": 64, "scratch_addr": 0xB000}
    cases = [({}, 0), ({"d": 48}, reg.DETAIL_DIMENSION), ({"lk": 0}, reg.DETAIL_DIMENSION),
             ({"scale_mode": 2}, reg.DETAIL_FORMAT), ({"v_fmt": nm.FMT_E2M1}, reg.DETAIL_FORMAT),
             ({"k_fmt": nm.FMT_E4M3}, reg.DETAIL_FORMAT), ({"q_scale_pitch": 80}, reg.DETAIL_SCALE_PITCH),
             ({"v_scale_pitch": 48}, reg.DETAIL_SCALE_PITCH), ({"scratch_addr": 0xF000}, reg.DETAIL_PARTITION)]
    for change, detail in cases:
        d = desc.decode(desc.attn(dict(attn, **change)))
        expect(desc.check(d, 0x3) == detail, f"ATTN check {change}: {desc.check(d, 0x3)} not {detail}")

    vector = {"subop": desc.SUBOP_SOFTMAX, "in_fmt": nm.OUT_MXFP8_E4M3, "out_fmt": nm.OUT_FP32,
              "rows": 40, "cols": 30, "in_addr": 0, "in_pitch": 32, "out_addr": 0x1000, "out_pitch": 128,
              "in_scale_addr": 0x3000, "in_scale_pitch": 64}
    cases = [({}, 0), ({"subop": 5}, reg.DETAIL_OPCODE), ({"cols": 33}, reg.DETAIL_DIMENSION),
             ({"in_fmt": 1}, reg.DETAIL_FORMAT), ({"in_scale_pitch": 32}, reg.DETAIL_SCALE_PITCH),
             ({"relu": 1, "gelu": 1}, 0), ({"subop": desc.SUBOP_ELEMENTWISE, "relu": 1, "gelu": 1},
                                           reg.DETAIL_FORMAT),
             ({"out_addr": 0x7FF0}, reg.DETAIL_PARTITION)]
    for change, detail in cases:
        d = desc.decode(desc.vector(dict(vector, **change)))
        expect(desc.check(d, 0x1) == detail, f"VECTOR check {change}: {desc.check(d, 0x1)} not {detail}")


def main():
    test_checks()
    test_vector_input_decode()
    test_gemm_formats()
    test_large_then_small()
    test_conv()
    test_softmax()
    test_online_softmax()
    test_attn()
    test_vector()
    if FAILURES:
        print(f"TEST model_jobs FAIL: {len(FAILURES)} checks failed")
        return 1
    print("TEST model_jobs PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
