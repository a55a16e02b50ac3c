#!/usr/bin/env python3
# ============================================================================
# gen_cases.py
# Expands top-level case specs into testbench files
# ============================================================================
"""Usage: gen_cases.py [--out DIR] [--list] [case ...]

Each case dv/tests/cases/<case>.json is expanded into DIR/<case>/ with
mem_init.hex, host.cmd, expected.hex and expected_irq.txt. With no names every
case is expanded."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import case_jobs  # noqa: E402
from scn_model import descriptors as desc  # noqa: E402
from scn_model import numerics as nm  # noqa: E402
from scn_model import registers as reg  # noqa: E402
from scn_model import scenario  # noqa: E402
from scn_model.block import Context, Npu, Window  # noqa: E402
from scn_model.memory import LINE_BYTES, SparseMemory  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASE_DIR = ROOT / "dv" / "tests" / "cases"

CTX_MEM_BASE = 0x1000_0000
CTX_MEM_SPAN = 0x0100_0000
DATA_OFFSET = 0x10000
OUT_OFFSET = 0x80_0000
WAIT_CYCLES = 400_000

RESET_VALUES = [
    (0x000, reg.ID_VALUE), (0x004, 0x100), (0x008, 0x40E), (0x00C, 0x186A0),
    (0x010, 0), (0x100, 0x100), (0x104, 0), (0x1000 + reg.RING_SIZE, 4),
    (0x1000 + reg.TAIL, 0), (0x1000 + reg.STATUS, 0), (0x1000 + reg.IRQ_STATUS, 0),
]


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# ----------------------------------------------------------------------------
# Operand data
# ----------------------------------------------------------------------------
def random_codes(rng, shape, fmt):
    if fmt == nm.FMT_E2M1:
        return rng.integers(0, 16, shape)
    if fmt == nm.FMT_INT8:
        return rng.integers(0, 256, shape)
    codes = rng.integers(0, 256, shape)
    nan_code = 0x7F if fmt == nm.FMT_E4M3 else 0x7C
    special = (codes & 0x7F) >= nan_code
    codes[special] &= 0xB7
    return codes


def pack_rows(codes, fmt, pitch):
    """Rows of element codes as bytes, each row padded to pitch."""
    out = bytearray()
    for row in codes:
        if fmt == nm.FMT_E2M1:
            data = bytearray(desc.ceil_div(len(row), 2))
            for index, code in enumerate(row):
                data[index // 2] |= int(code) << (4 * (index & 1))
        else:
            data = bytearray(int(code) & 0xFF for code in row)
        out += data + bytes(pitch - len(data))
    return bytes(out)


class Allocator:
    def __init__(self, base, limit, align):
        self.next = base
        self.limit = limit
        self.align = align

    def take(self, size, align=None):
        align = align or self.align
        addr = -(-self.next // align) * align
        self.next = addr + size
        if self.next > self.limit:
            raise ValueError(f"allocation past {self.limit:#x}")
        return addr


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
class ContextBuild:
    def __init__(self, spec, memory):
        self.ctx = spec["ctx"]
        self.spec = spec
        self.memory = memory
        self.granules = number(spec["granules"])
        first = (self.granules & -self.granules).bit_length() - 1
        last = self.granules.bit_length()
        self.spad = Allocator(first << 15, last << 15, 256)
        base = CTX_MEM_BASE + self.ctx * CTX_MEM_SPAN
        self.mem_base = base
        self.ring_base = number(spec.get("ring_base", base))
        self.ring_log2 = spec.get("ring_log2", 6)
        self.data = Allocator(base + DATA_OFFSET, base + OUT_OFFSET, 4096)
        self.out = Allocator(base + OUT_OFFSET, base + CTX_MEM_SPAN, 4096)
        self.event = 0
        self.ring = []
        self.outputs = []
        self.rng = np.random.default_rng(spec.get("seed", 1) + 1000 * self.ctx)
        self.batch_ends = []
        self.batches_run = 0

    def add_batches(self):
        batches = self.spec.get("batches") or [self.spec.get("jobs", [])]
        for batch in batches:
            for job in batch:
                self.add_job(job)
            self.batch_ends.append(len(self.ring))

    def batch_lines(self, batch):
        start = self.batch_ends[batch - 1] if batch else 0
        entries = 1 << self.ring_log2
        for index in range(start, self.batch_ends[batch]):
            yield self.ring_base + (index % entries) * desc.DESC_BYTES, desc.to_bytes(self.ring[index])

    def new_event(self):
        event = self.event % 16
        self.event += 1
        return event

    def emit(self, words):
        self.ring.append(words)

    def put(self, data, offset=0):
        addr = self.data.take(len(data) + offset) + offset
        self.memory.write(addr, data)
        return addr

    # Load a 2-D tensor into the scratchpad, chained behind the previous event
    def load(self, mem, spad, row_bytes, rows, mem_stride, spad_stride, wait, signal=True):
        event = self.new_event() if signal else None
        self.emit(desc.dma(desc.OP_DMA_LOAD, mem, spad, row_bytes, rows, 1, mem_stride, 0,
                           spad_stride, 0, wait=wait, signal=event))
        return event

    def store(self, spad, row_bytes, rows, spad_stride, wait, irq=False, signal=True):
        mem = self.out.take(row_bytes * rows)
        self.outputs.append((mem, row_bytes * rows))
        event = self.new_event() if signal else None
        self.emit(desc.dma(desc.OP_DMA_STORE, mem, spad, row_bytes, rows, 1, row_bytes, 0,
                           spad_stride, 0, wait=wait, signal=event, irq=irq))
        return event

    def gemm_job(self, job):
        rng = self.rng
        m, n, k = job["m"], job["n"], job["k"]
        a_fmt = desc.FORMAT_NAMES[job.get("a_fmt", "e2m1")]
        b_fmt = desc.FORMAT_NAMES[job.get("b_fmt", "e2m1")]
        scale_mode = job.get("scale_mode", 0 if a_fmt == nm.FMT_INT8 else 1)
        out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
        bs = desc.block_size(scale_mode)
        blocks = desc.ceil_div(k, bs)
        rows_padded = desc.ceil_div(m, 32) * 32
        tiles_n = desc.ceil_div(n, 32)
        lane_bytes, out_scaled = desc.out_lane_bytes(out_fmt)

        a_row = desc.element_bytes(blocks * bs, a_fmt)
        b_row = desc.element_bytes(blocks * bs, b_fmt)
        a_pitch = desc.ceil16(a_row) // 16
        b_pitch = desc.ceil16(b_row) // 16
        out_pitch = job.get("out_pitch", tiles_n * lane_bytes // 16)
        scale_pitch = job.get("a_scale_pitch", rows_padded // 16)
        b_scale_pitch = job.get("b_scale_pitch", tiles_n * 2)

        a_codes = random_codes(rng, (m, k), a_fmt)
        b_codes = random_codes(rng, (n, k), b_fmt)
        a_mem = self.put(pack_rows(a_codes, a_fmt, a_pitch * 16), job.get("mem_offset", 0))
        b_mem = self.put(pack_rows(b_codes, b_fmt, b_pitch * 16), job.get("mem_offset", 0))

        g = {"a_fmt": a_fmt, "b_fmt": b_fmt, "scale_mode": scale_mode, "out_fmt": out_fmt,
             "m": m, "n": n, "k": k, "a_pitch": a_pitch, "b_pitch": b_pitch,
             "out_pitch": out_pitch, "relu": job.get("relu", 0), "gelu": job.get("gelu", 0),
             "a_scale_pitch": scale_pitch, "b_scale_pitch": b_scale_pitch}
        g["a_addr"] = self.spad.take(m * a_pitch * 16)
        g["b_addr"] = self.spad.take(n * b_pitch * 16)
        g["out_addr"] = self.spad.take(rows_padded * out_pitch * 16)
        event = self.load(a_mem, g["a_addr"], a_row, m, a_pitch * 16, a_pitch * 16, None)
        event = self.load(b_mem, g["b_addr"], b_row, n, b_pitch * 16, b_pitch * 16, event)

        if scale_mode != nm.SCALE_NONE:
            if scale_mode == nm.SCALE_E8M0_32:
                low, high = job.get("scale_range", [122, 132])
                a_scales = rng.integers(low, high + 1, (blocks, m))
                b_scales = rng.integers(low, high + 1, (blocks, n))
            else:
                a_scales = rng.integers(0x30, 0x48, (blocks, m))
                b_scales = rng.integers(0x30, 0x48, (blocks, n))
                g["tensor_scale_a"] = nm.f32_to_bits(job.get("tensor_scale_a", 1.0))
                g["tensor_scale_b"] = nm.f32_to_bits(job.get("tensor_scale_b", 1.0))
            a_scale_mem = self.put(pack_rows(a_scales, nm.FMT_INT8, m))
            b_scale_mem = self.put(pack_rows(b_scales, nm.FMT_INT8, n))
            g["a_scale_addr"] = self.spad.take(blocks * scale_pitch * 16)
            g["b_scale_addr"] = self.spad.take(blocks * b_scale_pitch * 16)
            event = self.load(a_scale_mem, g["a_scale_addr"], m, blocks, m, scale_pitch * 16, event)
            event = self.load(b_scale_mem, g["b_scale_addr"], n, blocks, n, b_scale_pitch * 16, event)
        if job.get("bias"):
            bias = (rng.standard_normal(tiles_n * 32) * 4).astype(np.float32)
            g["bias_en"] = 1
            g["bias_addr"] = self.spad.take(tiles_n * 128)
            bias_mem = self.put(bias.view(np.uint32).astype("<u4").tobytes())
            event = self.load(bias_mem, g["bias_addr"], tiles_n * 128, 1, 0, 0, event)
        out_blocks = tiles_n * (2 if out_fmt == nm.OUT_E2M1_E4M3 else 1)
        if out_scaled:
            g["out_scale_addr"] = self.spad.take(out_blocks * scale_pitch * 16)
        for field, value in job.get("override", {}).items():
            g[field] = number(value)

        gemm_event = self.new_event()
        self.emit(desc.gemm(g, wait=event, signal=gemm_event))
        last = not out_scaled
        event = self.store(g["out_addr"], tiles_n * lane_bytes, m, out_pitch * 16, gemm_event,
                           irq=last and job.get("irq", True), signal=not last)
        if out_scaled:
            self.store(g["out_scale_addr"], rows_padded, out_blocks, scale_pitch * 16, event,
                       irq=job.get("irq", True), signal=False)

    def copy_job(self, job):
        row_bytes = job["row_bytes"]
        rows = job.get("rows", 1)
        planes = job.get("planes", 1)
        offset = job.get("mem_offset", 0)
        mem_row_stride = job.get("mem_row_stride", row_bytes)
        mem_plane_stride = job.get("mem_plane_stride", rows * mem_row_stride)
        spad_row_stride = job.get("spad_row_stride", desc.ceil16(row_bytes))
        spad_plane_stride = job.get("spad_plane_stride", rows * spad_row_stride)
        size = (planes - 1) * mem_plane_stride + (rows - 1) * mem_row_stride + row_bytes
        src = number(job["src"]) if "src" in job else None
        if src is None:
            src = self.put(self.rng.integers(0, 256, size, dtype=np.uint8).tobytes(), offset)
        spad_size = (planes - 1) * spad_plane_stride + (rows - 1) * spad_row_stride + desc.ceil16(row_bytes)
        spad = self.spad.take(spad_size)
        event = self.new_event()
        words = desc.dma(desc.OP_DMA_LOAD, src, spad, row_bytes, rows, planes, mem_row_stride,
                         mem_plane_stride, spad_row_stride, spad_plane_stride, signal=event)
        for index, value in job.get("poke", {}).items():
            words[int(index)] = number(value)
        self.emit(words)
        dst = self.out.take(size + 64) + job.get("dst_offset", 0)
        self.outputs.append((dst, size))
        self.emit(desc.dma(desc.OP_DMA_STORE, dst, spad, row_bytes, rows, planes, mem_row_stride,
                           mem_plane_stride, spad_row_stride, spad_plane_stride, wait=event,
                           irq=job.get("irq", True)))

    def nop_job(self, job):
        for index in range(job.get("count", 1)):
            last = index == job.get("count", 1) - 1
            words = desc.nop(irq=last and job.get("irq", True))
            for word, value in job.get("poke", {}).items():
                words[int(word)] = number(value)
            self.emit(words)

    def add_job(self, job):
        kind = job["kind"]
        if kind == "gemm":
            self.gemm_job(job)
        elif kind == "copy":
            self.copy_job(job)
        elif kind == "nop":
            self.nop_job(job)
        elif kind == "utilization":
            build_utilization(self, job)
        elif kind in case_jobs.KINDS:
            case_jobs.add_job(self, job)
        else:
            raise ValueError(f"unknown job kind {kind}")


# ----------------------------------------------------------------------------
# Utilization submission: one GEMM per 32x32 output block behind panel loads
# ----------------------------------------------------------------------------
def build_utilization(build, job):
    rng = build.rng
    size, depth = job.get("size", 256), job.get("k", 2048)
    panels = size // 32
    blocks = depth // 32
    row_bytes = depth // 2
    panel_bytes = 32 * row_bytes
    scale_pitch = job.get("scale_pitch", 32)
    region = panels * panel_bytes

    # Memory and scratchpad share one layout: A, B, A scales, B scales
    a_mem = build.data.take(4 * region)
    spad_a = 0
    spad_b = region
    spad_scales = 2 * region
    scale_bytes = blocks * scale_pitch * 16
    a_codes = rng.integers(0, 16, (size, depth))
    b_codes = rng.integers(0, 16, (size, depth))
    build.memory.write(a_mem, pack_rows(a_codes, nm.FMT_E2M1, row_bytes))
    build.memory.write(a_mem + region, pack_rows(b_codes, nm.FMT_E2M1, row_bytes))
    for offset in (2 * region, 3 * region):
        scales = rng.integers(124, 131, (blocks, scale_pitch * 16))
        build.memory.write(a_mem + offset, pack_rows(scales, nm.FMT_INT8, scale_pitch * 16))
    c_bytes = 32 * size * 4
    c_spad = []
    for start, end in ((2 * region + scale_bytes, 3 * region), (3 * region + scale_bytes, 1 << 20)):
        while start + c_bytes <= end and len(c_spad) < panels:
            c_spad.append(start)
            start += c_bytes
    if len(c_spad) < panels:
        raise ValueError("utilization layout does not fit the scratchpad")
    # Scale tensors sit one region apart, so one row pair of a 2-plane copy moves a panel and its scales
    if scale_bytes > panel_bytes:
        raise ValueError("scale tensor larger than a panel")

    first_event = build.new_event()
    build.emit(desc.dma(desc.OP_DMA_LOAD, a_mem, spad_a, panel_bytes, 2, 2, 2 * region, region,
                        2 * region, region, signal=first_event))
    b_events = {0: first_event}
    a_events = {0: first_event}
    row_event = 15
    # The load of the next A panel is queued ahead of this row's store, which
    # waits for the row's last GEMM, so the panel arrives while the row runs
    for i in range(panels):
        if i + 1 < panels:
            a_events[i + 1] = build.new_event()
        for j in range(panels):
            if i == 0 and j > 0:
                b_events[j] = build.new_event()
                build.emit(desc.dma(desc.OP_DMA_LOAD, a_mem + region + j * panel_bytes,
                                    spad_b + j * panel_bytes, panel_bytes, signal=b_events[j]))
            wait = None
            if j == 0:
                wait = a_events[i]
            elif i == 0:
                wait = b_events[j]
            g = {"a_fmt": nm.FMT_E2M1, "b_fmt": nm.FMT_E2M1, "scale_mode": nm.SCALE_E8M0_32,
                 "out_fmt": nm.OUT_FP32, "m": 32, "n": 32, "k": depth,
                 "a_addr": spad_a + i * panel_bytes, "b_addr": spad_b + j * panel_bytes,
                 "out_addr": c_spad[i] + 128 * j, "a_pitch": row_bytes // 16,
                 "b_pitch": row_bytes // 16, "out_pitch": size * 4 // 16,
                 "a_scale_addr": spad_scales + 32 * i, "b_scale_addr": spad_scales + region + 32 * j,
                 "a_scale_pitch": scale_pitch, "b_scale_pitch": scale_pitch}
            build.emit(desc.gemm(g, wait=wait, signal=row_event if j == panels - 1 else None))
        if i + 1 < panels:
            build.emit(desc.dma(desc.OP_DMA_LOAD, a_mem + (i + 1) * panel_bytes,
                                spad_a + (i + 1) * panel_bytes, panel_bytes, signal=a_events[i + 1]))
        build.store(c_spad[i], size * 4, 32, size * 4, row_event, irq=i == panels - 1, signal=False)
    if build.event > 15:
        raise ValueError("utilization submission needs more than 15 events")


# ----------------------------------------------------------------------------
# Case expansion
# ----------------------------------------------------------------------------
class Script:
    def __init__(self):
        self.lines = []

    def add(self, *fields):
        self.lines.append(" ".join(str(field) for field in fields))

    def write(self, addr, value, resp="OKAY"):
        self.add("W", f"{addr:04x}", f"{value & 0xFFFFFFFF:08x}", resp)

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.add("R", f"{addr:04x}", f"{value & 0xFFFFFFFF:08x}", f"{mask:08x}")


def setup_context(script, npu, spec, build):
    ctx = build.ctx
    block = reg.ctx_block(ctx)
    page = reg.ctx_page(ctx)
    context = npu.contexts[ctx]
    context.granule_mask = build.granules
    context.stream_id = number(spec.get("stream_id", 0x100 + ctx))
    script.write(block + reg.GRANULE_MASK, build.granules)
    script.write(block + reg.STREAM_ID, context.stream_id)
    windows = spec.get("windows", [{"base": build.mem_base, "limit": build.mem_base + CTX_MEM_SPAN - 1,
                                    "read": True, "write": True}])
    for index, window in enumerate(windows):
        base, limit = number(window["base"]), number(window["limit"])
        flags = (reg.WIN_READ if window.get("read") else 0) | (reg.WIN_WRITE if window.get("write") else 0)
        offset = block + reg.WIN_BASE_LO + index * reg.WIN_STRIDE
        script.write(offset, (base & 0xFFFFF000) | flags)
        script.write(offset + 4, base >> 32)
        script.write(offset + 8, limit & 0xFFFFF000)
        script.write(offset + 12, limit >> 32)
        context.windows[index] = Window(base, limit, window.get("read", False), window.get("write", False))
    context.ring_base = build.ring_base
    context.ring_log2 = build.ring_log2
    script.write(page + reg.RING_BASE_LO, build.ring_base & 0xFFFFFFC0)
    script.write(page + reg.RING_BASE_HI, build.ring_base >> 32)
    script.write(page + reg.RING_SIZE, build.ring_log2)
    if hasattr(build, "save_addr"):
        script.write(page + reg.SAVE_BASE, build.save_addr)
    script.write(page + reg.IRQ_ENABLE, reg.IRQ_DONE | reg.IRQ_FAULT)
    script.write(block + reg.CTX_CTRL, reg.CTX_CTRL_ENABLE | spec.get("weight", 1) << 8)


def expand(name, spec):
    if "script" in spec:
        return scenario.expand(sys.modules[__name__], name, spec)
    memory = SparseMemory()
    npu = Npu(memory)
    script = Script()
    script.add("TIMEOUT", spec.get("timeout", 2_000_000))
    script.add("LATENCY", spec.get("latency", "random"))
    for error in spec.get("memory_errors", []):
        low, high = number(error["low"]), number(error["high"])
        resp = {"SLVERR": 2, "DECERR": 3}[error["resp"]]
        npu.add_memory_error(low, high, resp)
        script.add("MEM_ERR", f"{low:x}", f"{high:x}", error["resp"])
    script.read(reg.ID, reg.ID_VALUE)

    builds = {}
    for ctx_spec in spec["contexts"]:
        build = ContextBuild(ctx_spec, memory)
        builds[build.ctx] = build
        build.add_batches()
        # Every context gets a save area inside its own partition unless the
        # case says otherwise, because a save outside it is a fault
        if ctx_spec.get("save_area", True):
            build.save_addr = build.spad.take(scenario.SAVE_BYTES, scenario.SAVE_BYTES)
        # A batch longer than the ring would wrap its tail and overwrite
        # entries that are still to be fetched
        entries = 1 << build.ring_log2
        for batch, (first, end) in enumerate(zip([0] + build.batch_ends, build.batch_ends)):
            if end - first > entries:
                raise ValueError(f"{name}: context {build.ctx} rings {end - first} descriptors "
                                 f"into a ring of {entries} (batch {batch})")
    steps = spec.get("steps") or [[ctx_spec["ctx"] for ctx_spec in spec["contexts"]]]
    reset = spec.get("reset_mid_traffic")

    init_memory = None
    rises = {ctx: 0 for ctx in builds}
    for repeat in range(2 if reset else 1):
        # A block reset leaves every context disabled with cleared pointers
        npu.contexts = [Context(index) for index in range(len(npu.contexts))]
        for build in builds.values():
            build.batches_run = 0
            for addr, data in build.batch_lines(0):
                memory.write(addr, data)
        for ctx_spec in spec["contexts"]:
            setup_context(script, npu, ctx_spec, builds[ctx_spec["ctx"]])
        if init_memory is None:
            init_memory = memory.copy()
        for ctx_spec in spec["contexts"]:
            ctx = ctx_spec["ctx"]
            script.add("POLL", f"{reg.ctx_page(ctx) + reg.STATUS:04x}", f"{reg.STATE_ACTIVE:08x}",
                       "00000007", 100_000)
            npu.enable(ctx)
        for step in steps:
            tails = {}
            for ctx in step:
                build = builds[ctx]
                batch = build.batches_run
                build.batches_run += 1
                if batch > 0:
                    for addr, data in build.batch_lines(batch):
                        memory.write(addr, data)
                        script.add("MEM_LINE", f"{addr:x}", line_hex(data))
                context = npu.contexts[ctx]
                tails[ctx] = build.batch_ends[batch] & context.pointer_mask
            script.add("MARK", "doorbell")
            for ctx in step:
                page = reg.ctx_page(ctx)
                if spec.get("doorbell_split"):
                    before = builds[ctx].batch_ends[builds[ctx].batches_run - 2] if builds[ctx].batches_run > 1 else 0
                    middle = (before + builds[ctx].batch_ends[builds[ctx].batches_run - 1]) // 2
                    script.write(page + reg.DOORBELL, middle & npu.contexts[ctx].pointer_mask)
                script.write(page + reg.DOORBELL, tails[ctx])
            if repeat == 0 and reset:
                script.add("WAIT", reset["after"])
                script.add("RESET_PULSE", reset["cycles"],
                           f"{reg.ctx_block(0) + reg.GRANULE_MASK:04x}", "00000000")
                for addr, value in RESET_VALUES:
                    script.read(addr, value)
                for ctx in builds:
                    rises[ctx] += 1
                break
            for ctx in step:
                npu.doorbell(ctx, tails[ctx])
                context = npu.contexts[ctx]
                page = reg.ctx_page(ctx)
                script.add("WAIT_IRQ", ctx, spec.get("irq_timeout", WAIT_CYCLES))
                if spec.get("utilization"):
                    script.add("UTIL", ctx, "doorbell", spec["utilization"])
                script.read(page + reg.IRQ_STATUS, context.irq_status)
                if context.state == reg.STATE_FAULTED:
                    script.read(page + reg.STATUS, reg.STATE_FAULTED, 0x7)
                    script.read(page + reg.FAULT_CAUSE, context.fault_cause)
                    script.read(page + reg.FAULT_ADDR_LO, context.fault_addr & 0xFFFFFFFF)
                    script.read(page + reg.FAULT_ADDR_HI, context.fault_addr >> 32)
                else:
                    script.read(page + reg.RETIRE, context.retire)
                    script.read(page + reg.STATUS, reg.STATE_ACTIVE, 0xF)
                script.add("CLEAR_IRQ", ctx, f"{context.irq_status:x}")
                context.irq_status = 0
                rises[ctx] += 1
    # Every array tile that the model lists must have committed by now
    for ctx in builds:
        if npu.contexts[ctx].state != reg.STATE_FAULTED:
            script.add("TILES_DONE", ctx)
    # Measurements of the testbench's unit-port probes, checked at the end
    for line in spec.get("checks", []):
        script.add(*str(line).split())
    script.add("END")
    scenario.check_save_areas(name, builds)
    script.tiles = scenario.tile_lines(builds, npu.scale_notes)

    # Output regions of a faulted context are not compared
    free = []
    for ctx, build in builds.items():
        if npu.contexts[ctx].state == reg.STATE_FAULTED:
            free += build.outputs
    reset_runs = bool(spec.get("reset_mid_traffic"))
    expected = []
    for addr in sorted(set(memory.line_addresses()) | set(init_memory.line_addresses())):
        line = memory.read(addr, LINE_BYTES)
        mask = (1 << 64) - 1
        for first, size in free:
            for byte in range(LINE_BYTES):
                if first <= addr + byte < first + size:
                    mask &= ~(1 << byte)
        expected.append((addr, line, mask))
    irq_lines = []
    for ctx in builds:
        low = rises[ctx] - (1 if reset_runs else 0)
        irq_lines.append((ctx, low, rises[ctx], 0))
    return init_memory, script, expected, irq_lines


def line_hex(data):
    return data[::-1].hex()


def write_case(name, out_dir):
    spec = json.loads((CASE_DIR / f"{name}.json").read_text())
    init_memory, script, expected, irq_lines = expand(name, spec)
    case_dir = out_dir / name
    case_dir.mkdir(parents=True, exist_ok=True)
    with open(case_dir / "mem_init.hex", "w") as handle:
        for addr in init_memory.line_addresses():
            handle.write(f"{addr:x} {line_hex(init_memory.read(addr, LINE_BYTES))}\n")
    (case_dir / "host.cmd").write_text("\n".join(script.lines) + "\n")
    with open(case_dir / "expected.hex", "w") as handle:
        for addr, line, mask in expected:
            handle.write(f"{addr:x} {line_hex(line)} {mask:016x}\n")
    with open(case_dir / "expected_irq.txt", "w") as handle:
        for fields in irq_lines:
            handle.write(" ".join(str(field) for field in fields) + "\n")
    (case_dir / "tiles.txt").write_text("".join(line + "\n" for line in script.tiles))


def main():
    parser = argparse.ArgumentParser(description="Expand top-level cases")
    parser.add_argument("--out", default=str(ROOT / "build" / "top" / "cases"))
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    names = args.cases or sorted(path.stem for path in CASE_DIR.glob("*.json"))
    if args.list:
        print("\n".join(names))
        return 0
    out_dir = pathlib.Path(args.out)
    for name in names:
        write_case(name, out_dir)
        print(f"CASE {name} expanded")
    return 0


if __name__ == "__main__":
    sys.exit(main())
