#!/usr/bin/env python3
# ============================================================================
# test_block.py
# Self-checks of the block reference model
# ============================================================================
"""Checks the descriptor checks, the DMA copies and the GEMM layouts of the
block model, and checks its MatMul semantics against NumPy float64 and
onnxruntime. Ends with TEST model_block PASS."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from scn_model import descriptors as desc  # noqa: E402
from scn_model import numerics as nm  # noqa: E402
from scn_model import registers as reg  # noqa: E402
from scn_model.block import Context, ModelError, Npu, Window  # noqa: E402
from scn_model.memory import SparseMemory  # noqa: E402
from scn_model.scenario import fresh_context  # noqa: E402

FAILURES = []


def expect(condition, message):
    if not condition:
        FAILURES.append(message)
        print(f"CHECK FAILED: {message}")


# ----------------------------------------------------------------------------
# Descriptor checks
# ----------------------------------------------------------------------------
def base_gemm(**fields):
    g = {"a_fmt": nm.FMT_E2M1, "b_fmt": nm.FMT_E2M1, "scale_mode": 1, "out_fmt": nm.OUT_MXFP8_E4M3,
         "m": 197, "n": 64, "k": 64, "a_addr": 0, "b_addr": 0x8000, "out_addr": 0x10000,
         "a_pitch": 2, "b_pitch": 2, "out_pitch": 4, "a_scale_addr": 0x20000,
         "b_scale_addr": 0x21000, "out_scale_addr": 0x22000, "a_scale_pitch": 14, "b_scale_pitch": 4}
    g.update(fields)
    return desc.decode(desc.gemm(g))


def test_checks():
    mask = 0xFF
    expect(desc.check(base_gemm(), mask) == 0, "legal M=197 GEMM rejected")
    expect(desc.check(base_gemm(a_scale_pitch=13), mask) == reg.DETAIL_SCALE_PITCH,
           "pitch 208 for M=197 accepted")
    expect(desc.check(base_gemm(m=40, a_scale_pitch=4), mask) == 0, "legal M=40 GEMM rejected")
    expect(desc.check(base_gemm(m=40, a_scale_pitch=3), mask) == reg.DETAIL_SCALE_PITCH,
           "pitch 48 for M=40 accepted")
    expect(desc.check(base_gemm(a_fmt=nm.FMT_INT8), mask) == reg.DETAIL_FORMAT, "bad pair accepted")
    expect(desc.check(base_gemm(k=0), mask) == reg.DETAIL_DIMENSION, "K=0 accepted")
    expect(desc.check(base_gemm(out_addr=0x10008), mask) == reg.DETAIL_ALIGN, "misaligned C accepted")
    expect(desc.check(base_gemm(out_scale_addr=0x3FFF0), mask) == reg.DETAIL_PARTITION,
           "C scales past the partition accepted")
    words = desc.dma(desc.OP_DMA_LOAD, 0x1000, 0, 64)
    expect(desc.check(desc.decode(words), 1) == 0, "legal load rejected")
    words[10] = 1
    expect(desc.check(desc.decode(words), 1) == reg.DETAIL_RESERVED, "reserved bit accepted")
    words = desc.dma(desc.OP_DMA_LOAD, 0x1000, 0x7FF0, 32)
    expect(desc.check(desc.decode(words), 1) == reg.DETAIL_PARTITION, "load past granule accepted")
    expect(desc.check(desc.decode([7] + [0] * 15), 1) == reg.DETAIL_OPCODE, "opcode 7 accepted")


# ----------------------------------------------------------------------------
# DMA copies
# ----------------------------------------------------------------------------
def npu_with_context(mask=0xFFFFFFFF):
    memory = SparseMemory()
    npu = Npu(memory)
    context = npu.contexts[0]
    context.granule_mask = mask
    context.windows[0] = Window(0, 0xFFFF_FFFF, True, True)
    npu.enable(0)
    return npu, context


def test_dma():
    rng = np.random.default_rng(3)
    for offset in range(16):
        npu, context = npu_with_context()
        data = rng.integers(0, 256, 2 * 4100, dtype=np.uint8).tobytes()
        npu.memory.write(0x4000 + offset, data)
        npu.spad.write(0, bytes([0xAA]) * 0x4000)
        load = desc.decode(desc.dma(desc.OP_DMA_LOAD, 0x4000 + offset, 0, 3001, 2, 1, 4100, 0, 3008, 0))
        npu.dma_load(context, load)
        expect(npu.spad.read(0, 3001) == data[:3001], f"load offset {offset} row 0")
        expect(npu.spad.read(3001, 7) == bytes(7), f"load offset {offset} zero fill")
        expect(npu.spad.read(3008, 3001) == data[4100:7101], f"load offset {offset} row 1")
        expect(npu.spad.read(6009, 7) == bytes(7), f"load offset {offset} row 1 zero fill")
        store = desc.decode(desc.dma(desc.OP_DMA_STORE, 0x20000 + offset, 0, 3001, 1))
        npu.dma_store(context, store)
        expect(npu.memory.read(0x20000 + offset, 3001) == data[:3001], f"store offset {offset}")
        expect(npu.memory.read(0x20000 + offset + 3001, 8) == bytes(8), f"store offset {offset} overrun")


# ----------------------------------------------------------------------------
# GEMM layout and MatMul semantics
# ----------------------------------------------------------------------------
def run_onnx(a, b):
    """MatMul of float64 matrices in onnxruntime, built without the onnx package."""
    import onnxruntime as ort
    model = build_matmul_model(a.shape, b.shape)
    session = ort.InferenceSession(model, providers=["CPUExecutionProvider"])
    return session.run(None, {"A": a, "B": b})[0]


def build_matmul_model(a_shape, b_shape):
    """Serialized ONNX ModelProto of Y = MatMul(A, B) in double precision."""
    def varint(value):
        out = bytearray()
        while True:
            byte = value & 0x7F
            value >>= 7
            out.append(byte | (0x80 if value else 0))
            if not value:
                return bytes(out)

    def field(number, wire, payload):
        key = varint(number << 3 | wire)
        if wire == 0:
            return key + varint(payload)
        return key + varint(len(payload)) + payload

    def value_info(name, shape):
        dims = b"".join(field(1, 2, field(1, 0, dim)) for dim in shape)
        tensor_type = field(1, 0, 11) + field(2, 2, dims)
        return field(1, 2, name.encode()) + field(2, 2, field(1, 2, tensor_type))

    node = (field(1, 2, b"A") + field(1, 2, b"B") + field(2, 2, b"Y")
            + field(4, 2, b"MatMul"))
    graph = (field(1, 2, node) + field(2, 2, b"matmul")
             + field(11, 2, value_info("A", a_shape)) + field(11, 2, value_info("B", b_shape))
             + field(12, 2, value_info("Y", (a_shape[0], b_shape[1]))))
    opset = field(2, 0, 13)
    return field(1, 0, 8) + field(7, 2, graph) + field(8, 2, opset)


def dequantize(codes, scales, fmt, block):
    values = np.vectorize(lambda code: nm.decode_element_float(int(code), fmt))(codes).astype(np.float64)
    scale_values = np.vectorize(lambda code: nm.decode_e8m0_float(int(code)))(scales).astype(np.float64)
    return values * np.repeat(scale_values, block, axis=1)[:, :codes.shape[1]]


def test_gemm_semantics():
    rng = np.random.default_rng(5)
    for m, n, k, out_fmt in ((40, 50, 200, nm.OUT_FP32), (64, 64, 256, nm.OUT_MXFP8_E4M3),
                             (33, 31, 1000, nm.OUT_MXFP4)):
        npu, _ = npu_with_context()
        blocks = desc.ceil_div(k, 32)
        a_codes = rng.integers(0, 16, (m, k))
        b_codes = rng.integers(0, 16, (n, k))
        a_scales = rng.integers(120, 135, (m, blocks))
        b_scales = rng.integers(120, 135, (n, blocks))
        pitch = desc.ceil16(desc.ceil_div(blocks * 32, 2)) // 16
        tiles_n = desc.ceil_div(n, 32)
        rows_padded = desc.ceil_div(m, 32) * 32
        lane_bytes, scaled = desc.out_lane_bytes(out_fmt)
        g = {"a_fmt": nm.FMT_E2M1, "b_fmt": nm.FMT_E2M1, "scale_mode": 1, "out_fmt": out_fmt,
             "m": m, "n": n, "k": k, "a_addr": 0, "b_addr": 0x20000, "out_addr": 0x40000,
             "a_pitch": pitch, "b_pitch": pitch, "out_pitch": tiles_n * lane_bytes // 16,
             "a_scale_addr": 0x60000, "b_scale_addr": 0x70000, "out_scale_addr": 0x80000,
             "a_scale_pitch": rows_padded // 16, "b_scale_pitch": tiles_n * 2}
        for row in range(m):
            packed = bytearray(pitch * 16)
            for index, code in enumerate(a_codes[row]):
                packed[index // 2] |= int(code) << (4 * (index & 1))
            npu.spad.write(row * pitch * 16, bytes(packed))
        for row in range(n):
            packed = bytearray(pitch * 16)
            for index, code in enumerate(b_codes[row]):
                packed[index // 2] |= int(code) << (4 * (index & 1))
            npu.spad.write(0x20000 + row * pitch * 16, bytes(packed))
        for block in range(blocks):
            npu.spad.write(0x60000 + block * rows_padded, bytes(a_scales[:, block].astype(np.uint8)))
            npu.spad.write(0x70000 + block * tiles_n * 32, bytes(b_scales[:, block].astype(np.uint8)))
        d = desc.decode(desc.gemm(g))
        expect(desc.check(d, 0xFFFFFFFF) == 0, f"GEMM {m}x{n}x{k} rejected")
        result = nm.as_f32(npu.gemm_result(d)).astype(np.float64)

        a_values = dequantize(a_codes, a_scales, nm.FMT_E2M1, 32)
        b_values = dequantize(b_codes, b_scales, nm.FMT_E2M1, 32)
        reference = a_values @ b_values.T
        onnx = run_onnx(a_values, b_values.T.copy())
        expect(np.array_equal(reference, onnx) or np.allclose(reference, onnx, rtol=1e-15, atol=0),
               f"onnxruntime MatMul differs from NumPy for {m}x{n}x{k}")
        magnitude = np.abs(a_values) @ np.abs(b_values).T
        bound = desc.ceil_div(k, 32) * 2.0 ** -24 * magnitude
        error = np.abs(result - onnx)
        expect(np.all(error <= bound), f"GEMM {m}x{n}x{k} outside the accuracy bound "
               f"(worst {np.max(error - bound):.3e} over)")

        # Output layout, read back through the output format
        npu.gemm(d)
        for row in (0, m - 1):
            for tile in range(tiles_n):
                raw = npu.spad.read(0x40000 + row * g["out_pitch"] * 16 + tile * lane_bytes, lane_bytes)
                codes = nm.unpack_elements(raw, out_fmt)
                valid = min(32, n - 32 * tile)
                scales = []
                if scaled:
                    scales = [npu.spad.read(0x80000 + tile * rows_padded + row, 1)[0]]
                values = nm.dequantize_row(codes, scales, out_fmt)
                expect(all(value == 0 for value in values[valid:]), f"lanes past N not zero, row {row}")
                exact = result[row, 32 * tile:32 * tile + valid]
                if out_fmt == nm.OUT_FP32:
                    expect(np.array_equal(np.array(values[:valid]), exact), f"FP32 output row {row}")
                else:
                    scale = nm.decode_e8m0_float(scales[0])
                    step = scale * (2.0 ** -3 if out_fmt == nm.OUT_MXFP8_E4M3 else 2.0 ** -1)
                    worst = np.max(np.abs(np.array(values[:valid]) - exact) / np.maximum(np.abs(exact), scale))
                    expect(worst <= step / scale, f"quantized output row {row} tile {tile} far off")
        for tile in range(tiles_n if scaled else 0):
            run = npu.spad.read(0x80000 + tile * rows_padded + m, rows_padded - m)
            expect(run == bytes(rows_padded - m), "scales past M not zero")


def test_faults():
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    context.ring_log2 = 4
    npu.memory.write(0x100000, desc.to_bytes(desc.dma(desc.OP_DMA_LOAD, 0x9000_0000, 0, 64,
                                                       signal=1)))
    context.windows[0] = Window(0, 0xFFFF, True, True)
    npu.doorbell(0, 1)
    expect(context.state == reg.STATE_FAULTED, "window violation did not fault")
    expect(context.fault_cause == reg.fault_cause_word(reg.CAUSE_WINDOW, reg.UNIT_DMA, 0),
           "window syndrome")
    expect(context.fault_addr == 0x9000_0000, "window fault address")
    other = Context(1)
    expect(other.irq_status == 0, "fresh context has no interrupt")
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    npu.doorbell(0, 20)
    expect(context.fault_cause & 0xF == reg.CAUSE_MALFORMED and context.fault_addr == reg.DETAIL_OVERRUN,
           "doorbell overrun")

    # Fetch error on the second descriptor, after the first one ran
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(2):
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(desc.nop()))
    npu.add_memory_error(0x100050, 0x100050, 3)
    npu.doorbell(0, 2)
    expect(context.retire == 1 and context.state == reg.STATE_FAULTED, "fetch error did not stop at its descriptor")
    expect(context.fault_cause == reg.fault_cause_word(reg.CAUSE_DECERR, reg.UNIT_DMA, 1)
           and context.fault_addr == 0x100040, "fetch error syndrome")

    # Doorbells of a faulted context: the tail is taken and nothing runs, an
    # overrun either way only sets OVERFLOW
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(16):
        words = desc.nop(irq=True)
        if index == 2:
            words[0] |= 1 << 16
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(words))
    npu.doorbell(0, 3)
    first = reg.fault_cause_word(reg.CAUSE_MALFORMED, reg.UNIT_CMD, 2)
    expect(context.state == reg.STATE_FAULTED and context.fault_cause == first
           and context.fault_addr == reg.DETAIL_RESERVED, "reserved bit syndrome")
    expect((context.tail, context.head, context.retire) == (3, 3, 2), "pointers at the fault")
    expect(context.head_low == 3, "HEAD bound where the faulting descriptor ends the range")
    context.irq_status = 0
    npu.doorbell(0, 9)
    expect((context.tail, context.head, context.retire) == (9, 3, 2),
           "faulted doorbell in range did not set only TAIL")
    expect(context.fault_cause == first and context.irq_status == 0,
           "faulted doorbell in range changed the syndrome")
    npu.doorbell(0, 2 + 16 + 1)
    expect(context.tail == 9 and context.fault_cause == first | reg.FAULT_OVERFLOW
           and context.fault_addr == reg.DETAIL_RESERVED and context.irq_status == 0,
           "faulted overrun ahead of the ring")
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(4):
        words = desc.nop()
        if index == 3:
            words[0] = 9
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(words))
    npu.doorbell(0, 4)
    npu.doorbell(0, 3)
    expect(context.tail == 4 and context.fault_cause & reg.FAULT_OVERFLOW,
           "faulted doorbell behind HEAD is not an overrun")
    npu.doorbell(0, 4)
    expect(context.fault_cause == reg.fault_cause_word(reg.CAUSE_MALFORMED, reg.UNIT_CMD, 3,
                                                       overflow=True),
           "doorbell equal to TAIL changed the syndrome")


def test_faulted_doorbells():
    """HEAD of a context whose faulting descriptor is followed by more rung
    descriptors, and doorbells to it inside, across the end of, behind and
    ahead of its ring."""
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(16):
        words = desc.nop()
        if index == 2:
            words[0] |= 1 << 16
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(words))
    npu.doorbell(0, 8)
    first = reg.fault_cause_word(reg.CAUSE_MALFORMED, reg.UNIT_CMD, 2)
    expect(context.fault_cause == first and context.retire == 2, "fault in mid-range")
    expect((context.head_low, context.head, context.tail) == (3, 8, 8),
           "HEAD bounds of a fault in mid-range")

    # A tail between the bounds has no single outcome
    try:
        npu.doorbell(0, 5)
        expect(False, "doorbell between the HEAD bounds was taken")
    except ModelError:
        pass

    # Two doorbells of several descriptors, the second across the ring end
    npu.doorbell(0, 12)
    npu.doorbell(0, 18)
    expect((context.head_low, context.head, context.tail, context.retire) == (3, 8, 18, 2),
           "faulted doorbells across the ring end moved more than TAIL")
    expect(context.fault_cause == first and context.state == reg.STATE_FAULTED,
           "faulted doorbells changed the syndrome")

    # Back to the highest HEAD is taken, behind the lowest is an overrun
    npu.doorbell(0, 8)
    expect(context.tail == 8 and context.fault_cause == first, "tail at the highest HEAD refused")
    npu.doorbell(0, 2)
    expect(context.tail == 8 and context.fault_cause == first | reg.FAULT_OVERFLOW,
           "tail at RETIRE is not an overrun")
    npu.doorbell(0, 2 + 16 + 1)
    expect(context.tail == 8 and context.fault_cause == first | reg.FAULT_OVERFLOW,
           "tail past the ring changed TAIL")

    # A fetch error ties HEAD to the burst of the failing descriptor
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(6):
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(desc.nop()))
    npu.add_memory_error(0x100080, 0x100080, 2)
    npu.doorbell(0, 6)
    expect((context.head_low, context.head, context.retire) == (3, 6, 2),
           "HEAD bounds of a fetch error")

    # A context reset clears the pointers and bounds, and the ring runs again
    npu, context = npu_with_context(0x3)
    context.ring_base = 0x100000
    for index in range(16):
        words = desc.nop(irq=True)
        if index == 1:
            words[0] |= 1 << 16
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(words))
    npu.doorbell(0, 4)
    npu.doorbell(0, 20)
    context = npu.contexts[0] = fresh_context(context)
    for index in range(16):
        npu.memory.write(0x100000 + 64 * index, desc.to_bytes(desc.nop(irq=True)))
    expect((context.tail, context.head, context.head_low, context.retire, context.fault_cause)
           == (0, 0, 0, 0, 0) and context.state == reg.STATE_ACTIVE, "context reset")
    npu.doorbell(0, 5)
    expect((context.tail, context.head, context.head_low, context.retire) == (5, 5, 5, 5)
           and context.irq_status == reg.IRQ_DONE, "work after a context reset")


def main():
    test_checks()
    test_dma()
    test_gemm_semantics()
    test_faults()
    test_faulted_doorbells()
    if FAILURES:
        print(f"TEST model_block FAIL: {len(FAILURES)} checks failed")
        return 1
    print("TEST model_block PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
