# ============================================================================
# scenario.py
# Tile lists and scripted multi-context top-level cases
# ============================================================================
"""A scripted case lists its contexts with batches of jobs and a script of
steps: doorbells, waits on tiles seen by the testbench, resets, and the
target measurements. The model runs each batch when its doorbell is rung."""

import numpy as np

from . import descriptors as desc
from . import numerics as nm
from . import registers as reg
from .block import Context, Npu
from .memory import LINE_BYTES

COUNTER_PAGE = 0x800
NEVER_EVENT = 15
SAVE_BYTES = 4096


# ----------------------------------------------------------------------------
# Tiles
# ----------------------------------------------------------------------------
def k_range_cycles(padded_k, e2m1):
    """Array cycles of each K range of one output block.

    Every K range but the last of a block holds 512 elements (E2M1) or 256
    (INT8, FP8). E2M1 takes four elements per cycle, the others one."""
    span = 512 if e2m1 else 256
    ranges = []
    start = 0
    while start < padded_k:
        length = min(span, padded_k - start)
        ranges.append(length // 4 if e2m1 else length)
        start += length
    return ranges


def block_tiles(ranges, blocks):
    """(cycles, final K) of the tiles of `blocks` output blocks in a row."""
    tiles = []
    for _ in range(blocks):
        for index, cycles in enumerate(ranges):
            tiles.append((cycles, index == len(ranges) - 1))
    return tiles


def gemm_tiles(d):
    """(cycles, final K) of every tile of a GEMM, in issue order: output
    blocks M-outer and N-inner, K ranges innermost."""
    if d["scale_mode"] == nm.SCALE_NONE:
        padded_k = d["k"]
    else:
        padded_k = desc.ceil_div(d["k"], desc.block_size(d["scale_mode"])) * desc.block_size(d["scale_mode"])
    blocks = desc.ceil_div(d["m"], 32) * desc.ceil_div(d["n"], 32)
    return block_tiles(k_range_cycles(padded_k, d["a_fmt"] == nm.FMT_E2M1), blocks)


def conv_tiles(d):
    """Tiles of a CONV: one GEMM per group in increasing group order, each
    with M = OH x OW, N = OC and K = KH x KW x CH_PITCH. The channel pitch is
    a multiple of 32, so K needs no padding."""
    oh, ow = desc.conv_output_size(d)
    k = d["kh"] * d["kw"] * d["ch_pitch"]
    blocks = desc.ceil_div(oh * ow, 32) * desc.ceil_div(d["oc"], 32)
    return block_tiles(k_range_cycles(k, d["in_fmt"] == nm.FMT_E2M1), blocks * d["groups"])


def attn_tiles(d):
    """Tiles of an ATTN: per query block, per key tile, the S tile in K
    ranges over D, then one PV tile per 32 columns of D. A PV tile streams
    the E4M3 P of the key tile, L keys padded to one block of 32, in one K
    range."""
    s_tile = block_tiles(k_range_cycles(d["d"], d["q_fmt"] == nm.FMT_E2M1), 1)
    pv_tiles = block_tiles([32], d["d"] // 32)
    key_tiles = desc.ceil_div(d["lk"], 32)
    return (s_tile + pv_tiles) * key_tiles * desc.ceil_div(d["lq"], 32)


ARRAY_TILES = {desc.OP_GEMM: gemm_tiles, desc.OP_CONV: conv_tiles, desc.OP_ATTN: attn_tiles}
JOB_OPCODES = {"gemm": desc.OP_GEMM, "conv": desc.OP_CONV, "attn": desc.OP_ATTN}


def context_tiles(build):
    """Array tiles of every GEMM, CONV and ATTN in a context's ring list,
    with its ring position. VECTOR jobs do not use the array and have none."""
    out = []
    for position, words in enumerate(build.ring):
        d = desc.decode(words)
        if d["opcode"] not in ARRAY_TILES or desc.check(d, build.granules):
            continue
        tiles = ARRAY_TILES[d["opcode"]](d)
        for index, (cycles, final_k) in enumerate(tiles):
            out.append((position, cycles, final_k, index == len(tiles) - 1))
    return out


# Job classes of a tile line, for the testbench's cover points
NOTE_K_RAGGED = 8
NOTE_CONV_K_CUT = 16
NOTE_CONV_ROW_CUT = 32
NOTE_CONV_PADDED = 64


def pairing_code(a_fmt, b_fmt, scale_mode):
    """0 INT8, 1 to 4 the FP8 pairs E4M3xE4M3, E4M3xE5M2, E5M2xE4M3 and
    E5M2xE5M2, 5 MXFP4, 6 E2M1 with E4M3 scales per 16."""
    if scale_mode == nm.SCALE_NONE:
        return 0
    if scale_mode == nm.SCALE_E4M3_16:
        return 6
    if a_fmt == nm.FMT_E2M1:
        return 5
    return 1 + 2 * (a_fmt - nm.FMT_E4M3) + (b_fmt - nm.FMT_E4M3)


def job_classes(d, scale_notes):
    """Pairing, output format and NOTE bits of a GEMM, CONV or ATTN."""
    notes = scale_notes.get(tuple(d["words"]), 0)
    if d["opcode"] == desc.OP_GEMM:
        if d["k"] % 32:
            notes |= NOTE_K_RAGGED
        return pairing_code(d["a_fmt"], d["b_fmt"], d["scale_mode"]), d["out_fmt"], notes
    if d["opcode"] == desc.OP_CONV:
        window = d["kh"] * d["kw"] * d["ch_pitch"]
        span = 512 if d["in_fmt"] == nm.FMT_E2M1 else 256
        if window > span:
            notes |= NOTE_CONV_K_CUT
        oh, ow = desc.conv_output_size(d)
        if any((32 * tile) % ow for tile in range(1, desc.ceil_div(oh * ow, 32))):
            notes |= NOTE_CONV_ROW_CUT
        if d["pad_top"] or d["pad_bottom"] or d["pad_left"] or d["pad_right"]:
            notes |= NOTE_CONV_PADDED
        return pairing_code(d["in_fmt"], d["w_fmt"], d["scale_mode"]), d["out_fmt"], notes
    return pairing_code(d["q_fmt"], d["k_fmt"], d["scale_mode"]), d["out_fmt"], notes


def tile_lines(builds, scale_notes=None):
    """One line per tile: context, ring position, array cycles, final K,
    last of job, opcode, pairing, output format and NOTE bits."""
    lines = []
    for ctx, build in sorted(builds.items()):
        for job, cycles, final_k, last in context_tiles(build):
            d = desc.decode(build.ring[job])
            pairing, out_fmt, notes = job_classes(d, scale_notes or {})
            lines.append(f"{ctx} {job} {cycles} {int(final_k)} {int(last)} "
                         f"{d['opcode']} {pairing} {out_fmt} {notes}")
    return lines


def descriptor_ranges(d):
    """Scratchpad ranges (first, last) that a descriptor may touch."""
    if d["opcode"] in (desc.OP_DMA_LOAD, desc.OP_DMA_STORE):
        return [desc.dma_range(d)]
    ranges = {desc.OP_GEMM: desc.gemm_ranges, desc.OP_CONV: desc.conv_ranges,
              desc.OP_ATTN: desc.attn_ranges, desc.OP_VECTOR: desc.vector_ranges}
    return ranges[d["opcode"]](d) if d["opcode"] in ranges else []


def check_save_areas(name, builds):
    """Where another context can take the array, a context with a tile that
    does not end its output block is saved into its save area. Without one
    the save is a partition fault, so the case would test the wrong thing."""
    if len(builds) < 2:
        return
    for ctx, build in sorted(builds.items()):
        if all(final_k for _, _, final_k, _ in context_tiles(build)):
            continue
        save = getattr(build, "save_addr", None)
        if save is None:
            raise ValueError(f"{name}: context {ctx} can be saved in mid-block but has no save area")
        last = save + SAVE_BYTES - 1
        # A save area set outside the partition on purpose must lie wholly
        # outside, so that its save is a partition fault and writes nothing
        if getattr(build, "save_outside", False):
            if any(build.granules >> granule & 1
                   for granule in range(save >> desc.GRANULE_SHIFT, (last >> desc.GRANULE_SHIFT) + 1)):
                raise ValueError(f"{name}: save_base of context {ctx} is not outside its partition")
            continue
        if not desc.range_in_partition(save, last, build.granules):
            raise ValueError(f"{name}: save area of context {ctx} leaves its partition")
        for words in build.ring:
            d = desc.decode(words)
            if desc.check(d, build.granules):
                continue
            for first, end in descriptor_ranges(d):
                if first <= last and end >= save:
                    raise ValueError(f"{name}: save area of context {ctx} overlaps {first:#x} to {end:#x}")


# ----------------------------------------------------------------------------
# Model with watchdog faults
# ----------------------------------------------------------------------------
class ScenarioNpu(Npu):
    """A wait that nothing signals is a watchdog fault when the context's
    watchdog is on. Its index is the waiting descriptor, the oldest one not
    yet retired, and its address is zero."""

    def gemm_result(self, d):
        # Repeated GEMMs on unchanged operands give the same result, so it is
        # kept by descriptor and input bytes
        ranges = desc.gemm_ranges(d)
        inputs = [ranges[0], ranges[1]] + ranges[3:]
        key = (tuple(d["words"]), b"".join(self.spad.read(first, last - first + 1)
                                           for first, last in inputs))
        cache = self.__dict__.setdefault("results", {})
        if key not in cache:
            cache[key] = super().gemm_result(d)
        return cache[key]

    def run_descriptor(self, context, index, d):
        # Every descriptor that runs was fetched as one whole 64-byte beat
        context.read_bytes = getattr(context, "read_bytes", 0) + desc.DESC_BYTES
        waits = d["wait_en"] and context.events[d["wait_event"]] == 0
        if waits and getattr(context, "wdog_limit", 0) and not desc.check(d, context.granule_mask):
            context.record_fault(reg.CAUSE_WATCHDOG, reg.UNIT_SCHED, index, 0)
            return
        super().run_descriptor(context, index, d)

    # Byte counters (interface specification, section 6.11): the bytes that
    # a DMA_LOAD uses and the strobed bytes of a DMA_STORE, whatever the
    # alignment of its beats
    def dma_load(self, context, d):
        super().dma_load(context, d)
        context.read_bytes = getattr(context, "read_bytes", 0) + d["row_bytes"] * d["rows"] * d["planes"]

    def dma_store(self, context, d):
        super().dma_store(context, d)
        context.write_bytes = getattr(context, "write_bytes", 0) + d["row_bytes"] * d["rows"] * d["planes"]


def fresh_context(old):
    """The context after a context reset: configuration kept, the rest cleared."""
    context = Context(old.index)
    for field in ("granule_mask", "stream_id", "windows", "ring_base", "ring_log2", "enabled"):
        setattr(context, field, getattr(old, field))
    context.wdog_limit = getattr(old, "wdog_limit", 0)
    # Counters are cleared only by rst_n
    context.read_bytes = getattr(old, "read_bytes", 0)
    context.write_bytes = getattr(old, "write_bytes", 0)
    context.state = reg.STATE_ACTIVE if old.enabled else reg.STATE_DISABLED
    return context


# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
def gemm_job(g_mod, build, job):
    """GEMM on operands loaded here or by an earlier job named in reuse.

    repeat runs the GEMM that many times on the same operands and output, and
    only the last one signals the store."""
    rng = build.rng
    operands = getattr(build, "operands", {})
    build.operands = operands
    if "reuse" in job:
        g = dict(operands[job["reuse"]]["g"])
        # The first user of operands loaded in the same batch waits on the load
        event = operands[job["reuse"]].pop("event", None)
    else:
        m, n, k = job["m"], job["n"], job["k"]
        a_fmt = desc.FORMAT_NAMES[job.get("a_fmt", "e2m1")]
        b_fmt = desc.FORMAT_NAMES[job.get("b_fmt", job.get("a_fmt", "e2m1"))]
        scale_mode = job.get("scale_mode", 0 if a_fmt == nm.FMT_INT8 else 1)
        out_fmt = desc.OUT_NAMES[job.get("out_fmt", "fp32")]
        bs = desc.block_size(scale_mode) if scale_mode else 1
        k_blocks = desc.ceil_div(k, bs)
        padded_k = k_blocks * bs
        rows_padded = desc.ceil_div(m, 32) * 32
        tiles_n = desc.ceil_div(n, 32)
        lane_bytes, _ = desc.out_lane_bytes(out_fmt)
        a_row = desc.element_bytes(padded_k, a_fmt)
        b_row = desc.element_bytes(padded_k, b_fmt)
        a_pitch = desc.ceil16(a_row) // 16
        b_pitch = desc.ceil16(b_row) // 16
        g = {"a_fmt": a_fmt, "b_fmt": b_fmt, "scale_mode": scale_mode, "out_fmt": out_fmt,
             "m": m, "n": n, "k": k, "a_pitch": a_pitch, "b_pitch": b_pitch,
             "out_pitch": tiles_n * lane_bytes // 16, "a_scale_pitch": rows_padded // 16,
             "b_scale_pitch": tiles_n * 2}
        a_codes = g_mod.random_codes(rng, (m, padded_k), a_fmt)
        b_codes = g_mod.random_codes(rng, (n, padded_k), b_fmt)
        a_codes[:, k:] = 0
        b_codes[:, k:] = 0
        a_mem = build.put(g_mod.pack_rows(a_codes, a_fmt, a_pitch * 16))
        b_mem = build.put(g_mod.pack_rows(b_codes, b_fmt, b_pitch * 16))
        g["a_addr"] = build.spad.take(m * a_pitch * 16)
        g["b_addr"] = build.spad.take(n * b_pitch * 16)
        event = build.load(a_mem, g["a_addr"], a_pitch * 16, m, a_pitch * 16, a_pitch * 16, None)
        event = build.load(b_mem, g["b_addr"], b_pitch * 16, n, b_pitch * 16, b_pitch * 16, event)
        if scale_mode != nm.SCALE_NONE:
            low, high = job.get("scale_range", [122, 132])
            a_scales = rng.integers(low, high + 1, (k_blocks, g["a_scale_pitch"] * 16))
            b_scales = rng.integers(low, high + 1, (k_blocks, g["b_scale_pitch"] * 16))
            g["a_scale_addr"] = build.spad.take(k_blocks * g["a_scale_pitch"] * 16)
            g["b_scale_addr"] = build.spad.take(k_blocks * g["b_scale_pitch"] * 16)
            a_scale_mem = build.put(g_mod.pack_rows(a_scales, nm.FMT_INT8, g["a_scale_pitch"] * 16))
            b_scale_mem = build.put(g_mod.pack_rows(b_scales, nm.FMT_INT8, g["b_scale_pitch"] * 16))
            event = build.load(a_scale_mem, g["a_scale_addr"], g["a_scale_pitch"] * 16, k_blocks,
                               g["a_scale_pitch"] * 16, g["a_scale_pitch"] * 16, event)
            event = build.load(b_scale_mem, g["b_scale_addr"], g["b_scale_pitch"] * 16, k_blocks,
                               g["b_scale_pitch"] * 16, g["b_scale_pitch"] * 16, event)
        if "name" in job:
            operands[job["name"]] = {"g": dict(g)}
    if not job.get("compute", True):
        operands[job["name"]]["event"] = event
        return

    rows_padded = desc.ceil_div(g["m"], 32) * 32
    lane_bytes, _ = desc.out_lane_bytes(g["out_fmt"])
    if "out" in job and job["out"] in operands:
        g["out_addr"] = operands[job["out"]]["out_addr"]
    else:
        g["out_addr"] = build.spad.take(rows_padded * g["out_pitch"] * 16)
        if "out" in job:
            operands[job["out"]] = {"out_addr": g["out_addr"], "g": dict(g)}
    if "signal" in job and job.get("store", True):
        raise ValueError("a GEMM with a named signal must not also signal its store")
    repeat = job.get("repeat", 1)
    for index in range(repeat):
        last = index == repeat - 1
        gemm_event = build.new_event() if last and (job.get("store", True) or "signal" in job) else None
        build.emit(desc.gemm(g, wait=event if index == 0 else None, signal=gemm_event))
    # A load queued ahead of the store keeps the context's bursts open while
    # the GEMM runs, since the store holds the DMA queue until the GEMM ends
    if "overlap_load" in job:
        load_job(build, {"row_bytes": job["overlap_load"], "spad_slot": "overlap"})
    # A named signal lets a later load of the DMA queue wait for the GEMMs
    if "signal" in job:
        build.__dict__.setdefault("named_events", {})[job["signal"]] = gemm_event
    if job.get("store", True):
        tiles_n = desc.ceil_div(g["n"], 32)
        build.store(g["out_addr"], tiles_n * lane_bytes, g["m"], g["out_pitch"] * 16, gemm_event,
                    irq=job.get("irq", True), signal=False)
    elif job.get("irq", False):
        build.emit(desc.nop(irq=True, fence=True))


def load_job(build, job):
    """A plain DMA_LOAD, optionally from an absolute address, that signals nothing."""
    row_bytes = job["row_bytes"]
    rows = job.get("rows", 1)
    size = row_bytes * rows
    if "src" in job:
        src = build.mem_base + int(str(job["src"]), 0) if job.get("src_relative") else int(str(job["src"]), 0)
        inside = job.get("fill_bytes", size)
        build.memory.write(src, build.rng.integers(0, 256, inside, dtype=np.uint8).tobytes())
    else:
        src = build.put(build.rng.integers(0, 256, size, dtype=np.uint8).tobytes())
    # Loads that share a slot write the same scratchpad bytes, which nothing reads
    slots = build.__dict__.setdefault("slots", {})
    slot = job.get("spad_slot")
    if slot is None or slot not in slots:
        spad = build.spad.take(rows * desc.ceil16(row_bytes))
        if slot is not None:
            slots[slot] = spad
    else:
        spad = slots[slot]
    wait = NEVER_EVENT if job.get("wait_never") else None
    if "wait_for" in job:
        wait = build.named_events[job["wait_for"]]
    build.emit(desc.dma(desc.OP_DMA_LOAD, src, spad, row_bytes, rows, 1, row_bytes, 0,
                        desc.ceil16(row_bytes), 0, wait=wait, irq=job.get("irq", False)))


def store_job(build, job):
    """A fenced DMA_STORE of a named GEMM output, so it follows every earlier
    descriptor of the batch without holding the DMA queue while they run."""
    g = build.operands[job["out"]]["g"]
    lane_bytes, _ = desc.out_lane_bytes(g["out_fmt"])
    row_bytes = desc.ceil_div(g["n"], 32) * lane_bytes
    size = row_bytes * g["m"]
    mem = build.out.take(size)
    build.outputs.append((mem, size))
    build.emit(desc.dma(desc.OP_DMA_STORE, mem, g["out_addr"], row_bytes, g["m"], 1, row_bytes, 0,
                        g["out_pitch"] * 16, 0, fence=True, irq=job.get("irq", False)))


def slot_store_job(build, job):
    """A DMA_STORE of one row from the scratchpad slot of an earlier load,
    optionally to an address past a 4 KiB boundary."""
    row_bytes = job["row_bytes"]
    offset = job.get("dst_offset", 0)
    mem = build.out.take(row_bytes + offset) + offset
    build.outputs.append((mem, row_bytes))
    spad = build.slots[job["spad_slot"]]
    build.emit(desc.dma(desc.OP_DMA_STORE, mem, spad, row_bytes, 1, 1, row_bytes, 0,
                        desc.ceil16(row_bytes), 0, irq=job.get("irq", False)))


def stuck_job(build, job):
    """A DMA_STORE that waits on an event that nothing signals."""
    build.has_stuck = True
    spad = build.spad.take(1024)
    mem = build.out.take(1024)
    build.outputs.append((mem, 1024))
    build.emit(desc.dma(desc.OP_DMA_STORE, mem, spad, 1024, 1, 1, 1024, 0, 1024, 0,
                        wait=NEVER_EVENT, irq=True))


def add_job(g_mod, build, job):
    kind = job["kind"]
    if kind == "gemm":
        gemm_job(g_mod, build, job)
    elif kind == "load":
        load_job(build, job)
    elif kind == "stuck":
        stuck_job(build, job)
    elif kind == "store":
        store_job(build, job)
    elif kind == "slot_store":
        slot_store_job(build, job)
    else:
        build.add_job(job)
    if getattr(build, "has_stuck", False) and build.event > NEVER_EVENT:
        raise ValueError(f"context {build.ctx} uses event {NEVER_EVENT}, kept for waits that never end")


# ----------------------------------------------------------------------------
# Expansion
# ----------------------------------------------------------------------------
class Scenario:
    def __init__(self, g_mod, name, spec):
        self.g = g_mod
        self.name = name
        self.spec = spec
        self.memory = g_mod.SparseMemory()
        self.npu = ScenarioNpu(self.memory)
        self.script = g_mod.Script()
        self.builds = {}
        self.rises = {}
        self.free = []
        self.ring_start = {}
        self.drained = {}
        self.batch_start = {}
        self.job_positions = {}
        self.head_kept = {}
        self.head_kept_names = []

    # ------------------------------------------------------------------------
    # Contexts
    # ------------------------------------------------------------------------
    def build_contexts(self):
        for ctx_spec in self.spec["contexts"]:
            build = self.g.ContextBuild(ctx_spec, self.memory)
            ctx = build.ctx
            self.builds[ctx] = build
            self.rises[ctx] = 0
            if "save_base" in ctx_spec:
                build.save_addr = int(str(ctx_spec["save_base"]), 0)
                build.save_outside = True
            elif ctx_spec.get("save_area", True):
                build.save_addr = build.spad.take(SAVE_BYTES, SAVE_BYTES)
            spad_start = build.spad.next
            build.batch_ends = []
            self.batch_start[ctx] = []
            for batch in ctx_spec["batches"]:
                jobs = batch["jobs"] if isinstance(batch, dict) else batch
                if isinstance(batch, dict) and batch.get("spad_reset"):
                    build.spad.next = spad_start
                self.batch_start[ctx].append(len(build.ring))
                for job in jobs:
                    add_job(self.g, build, job)
                build.batch_ends.append(len(build.ring))
                build.batch_outputs = getattr(build, "batch_outputs", []) + [len(build.outputs)]
            self.job_positions[ctx] = {}
            for position, words in enumerate(build.ring):
                opcode = desc.decode(words)["opcode"]
                self.job_positions[ctx].setdefault(opcode, []).append(position)
            self.ring_start[ctx] = 0
            self.drained[ctx] = 0
            build.batches_run = 0

    def setup(self, ctx_spec):
        s = self.script
        build = self.builds[ctx_spec["ctx"]]
        ctx = build.ctx
        block = reg.ctx_block(ctx)
        page = reg.ctx_page(ctx)
        context = self.npu.contexts[ctx]
        context.granule_mask = build.granules
        context.stream_id = 0x100 + ctx
        context.wdog_limit = ctx_spec.get("wdog_limit", 0)
        s.write(block + reg.GRANULE_MASK, build.granules)
        s.write(block + reg.STREAM_ID, context.stream_id)
        flags = reg.WIN_READ | reg.WIN_WRITE
        limit = build.mem_base + self.g.CTX_MEM_SPAN - 1
        s.write(block + reg.WIN_BASE_LO, (build.mem_base & 0xFFFFF000) | flags)
        s.write(block + reg.WIN_BASE_HI, build.mem_base >> 32)
        s.write(block + reg.WIN_LIMIT_LO, limit & 0xFFFFF000)
        s.write(block + reg.WIN_LIMIT_HI, limit >> 32)
        context.windows[0] = self.g.Window(build.mem_base, limit, True, True)
        context.ring_base = build.ring_base
        context.ring_log2 = build.ring_log2
        s.write(page + reg.RING_BASE_LO, build.ring_base & 0xFFFFFFC0)
        s.write(page + reg.RING_BASE_HI, build.ring_base >> 32)
        s.write(page + reg.RING_SIZE, build.ring_log2)
        if hasattr(build, "save_addr"):
            s.write(page + reg.SAVE_BASE, build.save_addr)
        s.write(page + reg.IRQ_ENABLE, reg.IRQ_DONE | reg.IRQ_FAULT)
        for key, offset in (("wdog_limit", reg.WDOG_LIMIT), ("tb_rate", reg.TB_RATE),
                            ("tb_depth", reg.TB_DEPTH), ("hp_budget", reg.HP_BUDGET)):
            if key in ctx_spec:
                s.write(block + offset, int(str(ctx_spec[key]), 0))
        s.write(block + reg.CTX_CTRL, self.ctrl_value(ctx_spec))

    @staticmethod
    def ctrl_value(ctx_spec, extra=0):
        value = reg.CTX_CTRL_ENABLE | ctx_spec.get("weight", 1) << reg.CTX_CTRL_WEIGHT_SHIFT
        if ctx_spec.get("high_prio"):
            value |= reg.CTX_CTRL_HIGH_PRIO
        return value | extra

    def ctx_spec(self, ctx):
        return next(item for item in self.spec["contexts"] if item["ctx"] == ctx)

    # ------------------------------------------------------------------------
    # Rings
    # ------------------------------------------------------------------------
    def batch_lines(self, ctx, batch):
        build = self.builds[ctx]
        entries = 1 << build.ring_log2
        start = self.batch_start[ctx][batch]
        for index in range(start, build.batch_ends[batch]):
            ring_index = (index - self.ring_start[ctx]) % entries
            yield build.ring_base + ring_index * desc.DESC_BYTES, desc.to_bytes(build.ring[index])

    def ring(self, ctx, opts):
        s = self.script
        build = self.builds[ctx]
        context = self.npu.contexts[ctx]
        batch = build.batches_run
        build.batches_run += 1
        if batch > 0 or self.ring_start[ctx]:
            for addr, data in self.batch_lines(ctx, batch):
                self.memory.write(addr, data)
                s.add("MEM_LINE", f"{addr:x}", self.g.line_hex(data))
        # The tail may lead the last point at which the script knew the ring
        # drained by at most the ring size. A longer lead would wrap the tail
        # and overwrite entries that are still to be fetched.
        entries = 1 << build.ring_log2
        pending = build.batch_ends[batch] - self.drained[ctx]
        if pending > entries:
            raise ValueError(f"{self.name}: context {ctx} rings {pending} descriptors "
                             f"into a ring of {entries} (batch {batch})")
        tail = (build.batch_ends[batch] - self.ring_start[ctx]) & context.pointer_mask
        page = reg.ctx_page(ctx)
        s.add("MARK", opts.get("mark", f"ring{ctx}_{batch}"))
        if opts.get("until_okay"):
            s.add("WRITE_UNTIL_OKAY", f"{page + reg.DOORBELL:04x}", f"{tail:08x}", 200_000)
        else:
            s.add("WN", f"{page + reg.DOORBELL:04x}", f"{tail:08x}")
        if opts.get("model", True):
            self.npu.doorbell(ctx, tail)
        elif opts.get("free_outputs"):
            # A batch cut by a context reset leaves its stores unfinished
            first = build.batch_outputs[batch - 1] if batch else 0
            self.free += build.outputs[first:build.batch_outputs[batch]]

    def reset(self, ctx, via):
        s = self.script
        build = self.builds[ctx]
        s.add("MARK", f"reset{ctx}")
        if via == "page":
            s.add("WN", f"{reg.ctx_page(ctx) + reg.CONTROL:04x}", "00000001")
        else:
            s.write(reg.ctx_block(ctx) + reg.CTX_CTRL,
                    self.ctrl_value(self.ctx_spec(ctx), reg.CTX_CTRL_RESET))
        self.npu.contexts[ctx] = fresh_context(self.npu.contexts[ctx])
        self.head_kept.pop(ctx, None)
        # The ring starts again at index 0 with the next batch
        next_batch = build.batches_run
        self.ring_start[ctx] = self.batch_start[ctx][next_batch] if next_batch < len(build.batch_ends) else len(build.ring)
        s.add("TILE_SKIP", ctx, self.ring_start[ctx])
        self.drained[ctx] = self.ring_start[ctx]

    def finish(self, ctx):
        s = self.script
        context = self.npu.contexts[ctx]
        page = reg.ctx_page(ctx)
        s.add("WAIT_IRQ", ctx, self.spec.get("irq_timeout", self.g.WAIT_CYCLES))
        s.read(page + reg.IRQ_STATUS, context.irq_status)
        if context.state == reg.STATE_FAULTED:
            s.read(page + reg.STATUS, reg.STATE_FAULTED, 0x7)
            s.read(page + reg.FAULT_CAUSE, context.fault_cause,
                   getattr(context, "fault_cause_mask", 0xFFFFFFFF))
            s.read(page + reg.FAULT_ADDR_LO, context.fault_addr & 0xFFFFFFFF,
                   getattr(context, "fault_addr_mask", 0xFFFFFFFF))
            s.read(page + reg.FAULT_ADDR_HI, context.fault_addr >> 32)
            s.add("DRAIN", f"{context.stream_id:x}", 20_000)
            s.add("TILE_FREE", ctx)
            build = self.builds[ctx]
            self.free += build.outputs[:build.batch_outputs[build.batches_run - 1]]
        else:
            s.read(page + reg.RETIRE, context.retire)
            s.read(page + reg.STATUS, reg.STATE_ACTIVE, 0x7)
        s.add("CLEAR_IRQ", ctx, f"{context.irq_status:x}")
        context.irq_status = 0
        self.rises[ctx] += 1
        if context.state != reg.STATE_FAULTED:
            self.drained[ctx] = self.builds[ctx].batch_ends[self.builds[ctx].batches_run - 1]

    def save_fault(self, ctx, job):
        """Partition fault of a save into a save area outside the partition.
        The save is tied to the open block of GEMM number `job`, which is
        then the oldest descriptor not retired. Which row is written first is
        free, so the address is compared to the 4 KiB of the save area, and
        whether later rows set OVERFLOW is free as well."""
        build = self.builds[ctx]
        context = self.npu.contexts[ctx]
        position = self.job_positions[ctx][desc.OP_GEMM][job]
        index = (position - self.ring_start[ctx]) % (1 << build.ring_log2)
        context.record_fault(reg.CAUSE_PARTITION, reg.UNIT_SPAD, index, build.save_addr,
                             pointer=position - self.ring_start[ctx])
        context.fault_cause_mask = ~reg.FAULT_OVERFLOW & 0xFFFFFFFF
        context.fault_addr_mask = ~(SAVE_BYTES - 1) & 0xFFFFFFFF

    def overrun(self, ctx, job):
        """A doorbell that overruns the ring while GEMM number `job` is still
        in flight. That GEMM is the oldest descriptor not retired, so the
        tail is taken two entries past a full ring from it, which overruns
        the ring whatever the model has retired."""
        s = self.script
        build = self.builds[ctx]
        context = self.npu.contexts[ctx]
        entries = 1 << build.ring_log2
        pointer = self.job_positions[ctx][desc.OP_GEMM][job] - self.ring_start[ctx]
        tail = (pointer + entries + 2) & context.pointer_mask
        s.add("MARK", f"overrun{ctx}")
        s.add("WN", f"{reg.ctx_page(ctx) + reg.DOORBELL:04x}", f"{tail:08x}")
        context.record_fault(reg.CAUSE_MALFORMED, reg.UNIT_CMD, pointer % entries, reg.DETAIL_OVERRUN,
                             pointer=pointer)

    def doorbell(self, ctx, opts):
        """A doorbell at a pointer of the model's context plus an offset, for a
        tail that no batch ends at, such as an overrun of a faulted context."""
        s = self.script
        context = self.npu.contexts[ctx]
        pointer = {"retire": context.retire, "head": context.head, "tail": context.tail}[opts["from"]]
        value = (pointer + opts.get("offset", 0)) & context.pointer_mask
        s.add("MARK", opts.get("mark", f"doorbell{ctx}"))
        s.add("WN", f"{reg.ctx_page(ctx) + reg.DOORBELL:04x}", f"{value:08x}")
        self.npu.doorbell(ctx, value)

    def faulted_state(self, ctx):
        """Ring, status, interrupt and syndrome registers of a faulted context.
        HEAD is checked against its bounds at the fault on the first read and
        against that read afterwards, because nothing is fetched while the
        context is FAULTED."""
        s = self.script
        context = self.npu.contexts[ctx]
        if context.state != reg.STATE_FAULTED:
            raise ValueError(f"{self.name}: context {ctx} has not faulted in the model")
        page = reg.ctx_page(ctx)
        busy = reg.STATUS_BUSY if context.tail != context.retire else 0
        s.read(page + reg.TAIL, context.tail)
        if ctx in self.head_kept:
            s.add("R_SAME", f"{page + reg.HEAD:04x}", self.head_kept[ctx])
        else:
            self.head_kept[ctx] = f"head{ctx}_{len(self.head_kept_names)}"
            self.head_kept_names.append(self.head_kept[ctx])
            s.add("R_RING", f"{page + reg.HEAD:04x}", f"{context.head_low:08x}", f"{context.head:08x}",
                  f"{context.pointer_mask:08x}", self.head_kept[ctx])
        s.read(page + reg.RETIRE, context.retire)
        s.read(page + reg.STATUS, context.state | busy, 0xF)
        s.read(page + reg.IRQ_STATUS, context.irq_status)
        s.read(page + reg.FAULT_CAUSE, context.fault_cause,
               getattr(context, "fault_cause_mask", 0xFFFFFFFF))
        s.read(page + reg.FAULT_ADDR_LO, context.fault_addr & 0xFFFFFFFF,
               getattr(context, "fault_addr_mask", 0xFFFFFFFF))
        s.read(page + reg.FAULT_ADDR_HI, context.fault_addr >> 32)

        # Busy bit and interrupt line of the context in the manager page,
        # with every interrupt enabled
        line = 1 if context.irq_status & (reg.IRQ_DONE | reg.IRQ_FAULT) else 0
        s.read(reg.CTX_STATUS, (1 if busy else 0) << ctx | line << (8 + ctx), 1 << ctx | 1 << (8 + ctx))

    def tile_index(self, ctx, job, tile, opcode=desc.OP_GEMM):
        """Index in the context's tile list of tile `tile` of its job number
        `job` among the jobs with this opcode."""
        position = self.job_positions[ctx][opcode][job]
        tiles = context_tiles(self.builds[ctx])
        indices = [i for i, item in enumerate(tiles) if item[0] == position]
        return indices[tile]

    def busy_gap_hp(self, trace, low_ctx, high_ctx, budget, settle=0):
        """Longest run without array cycles that a backlogged low-priority
        context may see beside one high-priority context (interface
        specification, section 6.11). A new window gives the high context
        HP_BUDGET assigned cycles and the tile that crosses the budget. What
        comes just before it is the larger of the high context's turn at the
        low level (two quanta and one tile of charged cycles) and a budget
        that ran out at the end of the window before, as when the context
        became ready late in that window. The restore base of 187 cycles, the
        32-cycle idle bound and 37 cycles for bank and fetch waits cover the
        uncharged cycles."""
        quantum = max(1, int(str(self.spec.get("quantum", 256)), 0))
        weight = max(1, self.ctx_spec(high_ctx).get("weight", 1))
        longest = max((cycles for _, cycles, _, _ in context_tiles(self.builds[high_ctx])), default=0)
        before = max(2 * weight * quantum + longest, budget + longest)
        limit = settle + before + budget + longest + 187 + 32 + 37
        self.script.add("BUSY_GAP", trace, low_ctx, limit)

    # ------------------------------------------------------------------------
    # Host port order
    # ------------------------------------------------------------------------
    @staticmethod
    def register_addr(name):
        """A manager register by name, a context's isolation register as
        [ctx, name], or a hex address."""
        if isinstance(name, list):
            return reg.ctx_block(name[0]) + getattr(reg, name[1].upper())
        if str(name).startswith("0x"):
            return int(name, 0)
        return getattr(reg, str(name).upper())

    def host_order(self, register, first, second, lead, lag):
        """A write that completes `lead` cycles before a read's address, a
        second write `lag` cycles after it, and a read well after both."""
        s = self.script
        addr = self.register_addr(register)
        address_cycle = 4
        s.add("TIMED_W", address_cycle - lead, f"{addr:04x}", f"{int(str(first), 0):08x}")
        s.add("TIMED_R", address_cycle, f"{addr:04x}")
        s.add("TIMED_W", address_cycle + lag, f"{addr:04x}", f"{int(str(second), 0):08x}")
        s.add("TIMED_R", address_cycle + lag + 40, f"{addr:04x}")
        s.add("TIMED_RUN", 2000)
        s.add("WAIT", 8)

    def host_stream(self, register, first, writes):
        """A write, a read, then writes back to back with rising data, and a
        read after the last of them is offered."""
        s = self.script
        addr = self.register_addr(register)
        value = int(str(first), 0)
        s.add("TIMED_W", 0, f"{addr:04x}", f"{value:08x}")
        s.add("TIMED_R", 1, f"{addr:04x}")
        s.add("TIMED_W", 2, f"{addr:04x}", f"{value + 1:08x}", writes)
        s.add("TIMED_R", writes + 42, f"{addr:04x}")
        s.add("TIMED_RUN", 20 * writes + 2000)
        s.add("WAIT", 8)

    # ------------------------------------------------------------------------
    # Steps
    # ------------------------------------------------------------------------
    def step(self, item):
        s = self.script
        op, args = item[0], item[1:]
        user = lambda ctx: f"{0x100 + ctx:x}"  # noqa: E731
        if op == "ring":
            self.ring(args[0], args[1] if len(args) > 1 else {})
        elif op == "wait":
            s.add("WAIT", args[0])
        elif op == "mark":
            s.add("MARK", args[0])
        elif op == "wait_tile":
            ctx, job, tile, delta = args[:4]
            opts = args[4] if len(args) > 4 else {}
            opcode = JOB_OPCODES[opts.get("job", "gemm")]
            s.add("WAIT_TILE", ctx, self.tile_index(ctx, job, tile, opcode), delta,
                  opts.get("timeout", 200_000), opts.get("lead", -1))
        elif op == "lead":
            s.add("LEAD", args[0], args[1])
        elif op == "finish":
            self.finish(args[0])
        elif op == "reset":
            self.reset(args[0], args[1] if len(args) > 1 else "manager")
        elif op == "overrun":
            self.overrun(args[0], args[1])
        elif op == "doorbell":
            self.doorbell(args[0], args[1])
        elif op == "faulted_state":
            self.faulted_state(args[0])
        elif op == "no_bursts":
            s.add("NO_BURSTS", user(args[0]), args[1])
        elif op == "save_fault":
            self.save_fault(args[0], args[1])
        elif op == "reset_done":
            s.add("RESET_DONE", args[0], f"reset{args[0]}")
        elif op == "check_saved":
            s.add("CHECK_SAVED", args[0])
        elif op == "expect":
            s.add("EXPECT", args[0], args[1], args[2])
        elif op == "inflight":
            s.add("INFLIGHT_AT_IRQ", args[0], user(args[0]), args[1])
        elif op == "start_delay":
            s.add("START_DELAY", args[0], args[1], args[2])
        elif op == "start_after":
            s.add("START_AFTER", args[0], args[1], args[2])
        elif op == "irq_after":
            s.add("IRQ_AFTER", args[0], args[1], args[2])
        elif op == "open_now":
            s.add("OPEN_NOW", user(args[0]), args[1])
        elif op == "latency":
            s.add("LATENCY_OF", args[0], args[1], args[2])
        elif op == "ratio":
            s.add("RATIO", *args)
        elif op == "share":
            mark, window, windows, tolerance, pairs = args
            s.add("SHARE", mark, window, windows, tolerance, *[v for pair in pairs for v in pair])
        elif op == "watch":
            s.add("WATCH", user(args[0]))
        elif op == "tbkt":
            ctx_spec = self.ctx_spec(args[0])
            s.add("TBKT", user(args[0]), f"{int(str(ctx_spec['tb_rate']), 0):x}",
                  int(str(ctx_spec.get("tb_depth", 0x4000)), 0), args[1])
        elif op == "prio_high":
            s.add("PRIO_HIGH", user(args[0]))
        elif op == "tag_cap":
            s.add("TAG_CAP", args[0], args[1])
        elif op == "tag_cap_reached":
            s.add("TAG_CAP_REACHED", args[0], args[1])
        elif op == "counters":
            s.add("COUNTERS", args[0], user(args[0]))
        elif op == "counters_span":
            s.add("COUNTERS_SPAN", args[0])
        elif op == "stall_at_least":
            s.add("STALL_AT_LEAST", args[0], args[1])
        elif op == "counter_sweep":
            # Reads every counter of the contexts while they count, bounded by
            # the model's byte totals of the batches rung so far
            ctxs, timeout = args[0], args[1] if len(args) > 1 else self.g.WAIT_CYCLES
            fields = []
            for ctx in ctxs:
                context = self.npu.contexts[ctx]
                fields += [ctx, user(ctx), getattr(context, "read_bytes", 0),
                           getattr(context, "write_bytes", 0)]
            s.add("COUNTER_SWEEP", timeout, *fields)
        elif op == "counters_exact":
            context = self.npu.contexts[args[0]]
            s.add("COUNTERS_EXACT", args[0], user(args[0]), getattr(context, "read_bytes", 0),
                  getattr(context, "write_bytes", 0))
        elif op == "idle_ready":
            s.add("IDLE_READY", args[0], args[1], args[2])
        elif op == "ready_wait":
            # A context that stays ready waits at most one turn of every other
            # context, two quanta and one tile of charged cycles each
            # (interface specification, section 6.11). The tile that streams
            # when the wait starts may belong to an earlier turn, so one more
            # tile is allowed.
            ctx, mark, later = args[:3]
            quantum = max(1, int(str(self.spec.get("quantum", 256)), 0))
            bound = 0
            for other in self.spec["contexts"]:
                if other["ctx"] == ctx:
                    continue
                longest = max((cycles for _, cycles, _, _ in context_tiles(self.builds[other["ctx"]])),
                              default=0)
                bound += 2 * max(1, other.get("weight", 1)) * quantum + 2 * longest
            s.add("READY_WAIT", ctx, mark, later, bound)
        elif op == "kept_credit":
            # A turn that starts with at most one quantum grants its last
            # tile while less than a quantum is charged, and every earlier
            # tile of the turn has been charged at least its array cycles by
            # then. Its tiles therefore hold fewer array cycles than one
            # quantum and one tile, whatever their overhead, and a turn above
            # that used credit kept from an earlier turn (interface
            # specification, section 6.11).
            ctx, mark, later, turns = args[:4]
            quantum = max(1, int(str(self.spec.get("quantum", 256)), 0))
            weight = max(1, self.ctx_spec(ctx).get("weight", 1))
            longest = max((cycles for _, cycles, _, _ in context_tiles(self.builds[ctx])), default=0)
            s.add("KEPT_CREDIT", ctx, mark, later, weight * quantum + longest - 1, turns)
        elif op == "tiles_done":
            s.add("TILES_DONE", args[0])
        elif op == "write":
            s.write(int(str(args[0]), 0), int(str(args[1]), 0), args[2] if len(args) > 2 else "OKAY")
        elif op == "read":
            s.read(int(str(args[0]), 0), int(str(args[1]), 0),
                   int(str(args[2]), 0) if len(args) > 2 else 0xFFFFFFFF)
        elif op == "write_mark":
            # Register write whose response cycle is kept as a mark; a context
            # register is named by context and register name
            name, ctx, register, value = args[:4]
            strobes = args[4] if len(args) > 4 else 0xF
            s.add("WM", name, f"{reg.ctx_block(ctx) + getattr(reg, register.upper()):04x}",
                  f"{int(str(value), 0) & 0xFFFFFFFF:08x}", f"{strobes:x}")
            if register.upper() == "WDOG_LIMIT":
                self.npu.contexts[ctx].wdog_limit = int(str(value), 0)
        elif op == "weight_mark":
            # WEIGHT alone, written through the strobe of its byte
            name, ctx, weight = args
            s.add("WM", name, f"{reg.ctx_block(ctx) + reg.CTX_CTRL:04x}",
                  f"{weight << reg.CTX_CTRL_WEIGHT_SHIFT:08x}", "2")
        elif op == "irq_by":
            s.add("IRQ_BY", args[0], args[1], args[2])
        elif op == "mark_within":
            s.add("MARK_WITHIN", args[0], args[1], args[2])
        elif op == "drain":
            s.add("DRAIN", user(args[0]), args[1] if len(args) > 1 else 20_000)
        elif op == "bucket":
            # Bucket setting of a context's stream from a write's mark on, "-"
            # for the value set before the stream starts
            ctx, mark, field, value = args
            s.add("BUCKET", user(ctx), mark, field, int(str(value), 0))
        elif op == "bucket_bound":
            s.add("BUCKET_BOUND", user(args[0]))
        elif op == "bucket_floor":
            s.add("BUCKET_FLOOR", user(args[0]), args[1], args[2], args[3])
        elif op == "share_from":
            mark, offset, window, windows, tolerance, pairs = args
            s.add("SHARE_FROM", mark, offset, window, windows, tolerance,
                  *[v for pair in pairs for v in pair])
        elif op == "epi_rate":
            s.add("EPI_RATE", args[0], args[1], args[2])
        elif op == "chain_wait":
            s.add("CHAIN_WAIT", args[0])
        elif op == "quant_stall":
            s.add("QUANT_STALL", args[0], args[1])
        elif op == "vec_busy":
            s.add("VEC_BUSY", args[0])
        elif op == "attn_order":
            s.add("ATTN_ORDER", args[0], args[1])
        elif op == "busy_sample":
            s.add("BUSY_SAMPLE", args[0], *args[1])
        elif op == "busy_trace":
            name, period, count, ctxs = args
            s.add("BUSY_TRACE", name, period, count, *ctxs)
        elif op == "busy_share":
            start, stop, tolerance, pairs = args
            s.add("BUSY_SHARE", start, stop, tolerance, *[v for pair in pairs for v in pair])
        elif op == "busy_delta":
            s.add("BUSY_DELTA", *args)
        elif op == "busy_gap_hp":
            self.busy_gap_hp(*args)
        elif op == "wb_wait":
            s.add("WB_WAIT", args[0], args[1], args[2] if len(args) > 2 else 100_000)
        elif op == "host_order":
            self.host_order(*args)
        elif op == "host_stream":
            self.host_stream(*args)
        elif op == "stream_done":
            s.add("STREAM_DONE", args[0], user(args[0]), args[1])
        elif op == "timed_checked":
            s.add("TIMED_CHECKED", args[0])
        elif op == "tbkt_every":
            ctx_spec = self.ctx_spec(args[0])
            s.add("TBKT_EVERY", user(args[0]), f"{int(str(ctx_spec['tb_rate']), 0):x}",
                  int(str(ctx_spec.get("tb_depth", 0x4000)), 0))
        elif op == "wait_aw":
            ctx, mark, count = args[:3]
            s.add("WAIT_AW", user(ctx), mark, count, args[3] if len(args) > 3 else 20_000)
        elif op == "wait_random":
            s.add("WAIT_RANDOM", args[0], args[1])
        elif op == "aw_passing":
            waiting, other, start, stop, least, longest = args
            s.add("AW_PASSING", user(waiting), user(other), start, stop, least, longest)
        elif op == "w_rate":
            ctx, mark, beats, percent = args
            s.add("W_RATE", user(ctx), mark, beats, percent)
        elif op == "wait_active":
            s.add("POLL", f"{reg.ctx_page(args[0]) + reg.STATUS:04x}", f"{reg.STATE_ACTIVE:08x}",
                  f"{0x7 | reg.STATUS_BUSY:08x}", args[1] if len(args) > 1 else 20_000)
        elif op == "raw":
            s.add(*str(args[0]).split())
        else:
            raise ValueError(f"{self.name}: unknown step {op}")

    def expand(self):
        s = self.script
        spec = self.spec
        s.add("TIMEOUT", spec.get("timeout", 2_000_000))
        s.add("LATENCY", spec.get("latency", "random"))
        for error in spec.get("memory_errors", []):
            low, high = int(str(error["low"]), 0), int(str(error["high"]), 0)
            resp = {"SLVERR": 2, "DECERR": 3}[error["resp"]]
            self.npu.add_memory_error(low, high, resp)
            s.add("MEM_ERR", f"{low:x}", f"{high:x}", error["resp"])
        s.read(reg.ID, reg.ID_VALUE)
        for key, offset in (("quantum", reg.QUANTUM), ("lp_tags", reg.LP_TAGS),
                            ("hp_window", reg.HP_WINDOW)):
            if key in spec:
                s.write(offset, int(str(spec[key]), 0))

        self.build_contexts()
        for build in self.builds.values():
            for addr, data in self.batch_lines(build.ctx, 0):
                self.memory.write(addr, data)
        for ctx_spec in spec["contexts"]:
            self.setup(ctx_spec)
        init_memory = self.memory.copy()
        for ctx_spec in spec["contexts"]:
            ctx = ctx_spec["ctx"]
            s.add("POLL", f"{reg.ctx_page(ctx) + reg.STATUS:04x}", f"{reg.STATE_ACTIVE:08x}",
                  "00000007", 100_000)
            self.npu.enable(ctx)
        for item in spec["script"]:
            self.step(item)
        s.add("END")
        check_save_areas(self.name, self.builds)
        s.tiles = tile_lines(self.builds, self.npu.scale_notes)
        return init_memory, s, self.expected(init_memory), self.irq_lines()

    def expected(self, init_memory):
        # Output regions of a faulted context are listed but not compared
        free = list(self.free)
        addresses = set(self.memory.line_addresses()) | set(init_memory.line_addresses())
        for first, size in free:
            addresses |= set(range(first // LINE_BYTES * LINE_BYTES, first + size, LINE_BYTES))
        out = []
        for addr in sorted(addresses):
            line = self.memory.read(addr, LINE_BYTES)
            mask = (1 << 64) - 1
            for first, size in free:
                for byte in range(LINE_BYTES):
                    if first <= addr + byte < first + size:
                        mask &= ~(1 << byte)
            out.append((addr, line, mask))
        return out

    def irq_lines(self):
        return [(ctx, self.rises[ctx], self.rises[ctx], 0) for ctx in self.builds]


def expand(g_mod, name, spec):
    return Scenario(g_mod, name, spec).expand()
