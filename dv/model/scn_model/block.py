# ============================================================================
# block.py
# Transaction-level model of the whole NPU
# ============================================================================
"""Each context runs its descriptors in ring order. A program that orders its
work with events and fences as the interface requires gives the same result
in this order as in any order the block may choose."""

import numpy as np

from . import descriptors as desc
from . import jobs
from . import numerics as nm
from . import registers as reg
from .memory import Scratchpad

NUM_CONTEXTS = 8
NUM_EVENTS = 16
EVENT_MAX = 15
BURST_BYTES = 1024


# Scale classes of a GEMM
SCALE_NOTE_NAN = 1
SCALE_NOTE_OVER = 2
SCALE_NOTE_UNDER = 4


def scale_classes(d, a_scales, b_scales):
    """SCALE_NOTE bits of a scaled GEMM: a NaN block or tensor scale, and a
    product of the scales of one block at or above 2^128 or, not zero, below
    2^-149."""
    if d["scale_mode"] == nm.SCALE_E8M0_32:
        nan = bool((a_scales == nm.E8M0_NAN).any() or (b_scales == nm.E8M0_NAN).any())
        a_exp = a_scales[a_scales != nm.E8M0_NAN] - 127
        b_exp = b_scales[b_scales != nm.E8M0_NAN] - 127
        if a_exp.size == 0 or b_exp.size == 0:
            return SCALE_NOTE_NAN
        highest = int(a_exp.max()) + int(b_exp.max())
        lowest = int(a_exp.min()) + int(b_exp.min())
    else:
        def magnitudes(codes):
            values = np.abs(np.array([nm.decode_element_float(int(code), nm.FMT_E4M3)
                                      for code in np.unique(codes)]))
            return values
        tensor = abs(float(nm.as_f32(np.array([d["tensor_scale_a"]], dtype=np.uint32))[0])
                     * float(nm.as_f32(np.array([d["tensor_scale_b"]], dtype=np.uint32))[0]))
        a_values = magnitudes(a_scales)
        b_values = magnitudes(b_scales)
        nan = bool(np.isnan(a_values).any() or np.isnan(b_values).any()
                   or not np.isfinite(tensor))
        a_values = a_values[np.isfinite(a_values) & (a_values > 0)]
        b_values = b_values[np.isfinite(b_values) & (b_values > 0)]
        if a_values.size == 0 or b_values.size == 0 or not np.isfinite(tensor) or tensor == 0:
            return SCALE_NOTE_NAN if nan else 0
        highest = np.log2(a_values.max()) + np.log2(b_values.max()) + np.log2(tensor)
        lowest = np.log2(a_values.min()) + np.log2(b_values.min()) + np.log2(tensor)
    notes = SCALE_NOTE_NAN if nan else 0
    if highest >= 128:
        notes |= SCALE_NOTE_OVER
    if lowest < -149:
        notes |= SCALE_NOTE_UNDER
    return notes


class ModelError(Exception):
    """A case that the model cannot run, for example a wait that never ends."""


class Fault(Exception):
    def __init__(self, cause, unit, addr):
        super().__init__(f"fault cause {cause} unit {unit} addr {addr:#x}")
        self.cause = cause
        self.unit = unit
        self.addr = addr


class Window:
    def __init__(self, base=0, limit=0, read=False, write=False):
        self.base = base & ~0xFFF
        self.limit = limit | 0xFFF
        self.read = read
        self.write = write

    def covers(self, first, last, write):
        allowed = self.write if write else self.read
        return allowed and self.base <= first and last <= self.limit


class Context:
    def __init__(self, index):
        self.index = index
        self.granule_mask = 0
        self.stream_id = 0
        self.windows = [Window() for _ in range(4)]
        self.ring_base = 0
        self.ring_log2 = 4
        self.enabled = False
        self.state = reg.STATE_DISABLED
        self.events = [0] * NUM_EVENTS
        self.tail = 0
        self.head = 0
        # Lowest HEAD that the block may hold, below head only once FAULTED
        self.head_low = 0
        self.retire = 0
        self.irq_status = 0
        self.fault_cause = 0
        self.fault_addr = 0
        self.store_ranges = []
        self.output_ranges = []

    @property
    def entries(self):
        return 1 << self.ring_log2

    @property
    def pointer_mask(self):
        return 2 * self.entries - 1

    def record_fault(self, cause, unit, index, addr, pointer=None):
        """`pointer` is the ring pointer of the descriptor that the fault is
        tied to, by default RETIRE while descriptors are still outstanding."""
        if self.state == reg.STATE_FAULTED:
            self.fault_cause |= 1 << 8
            return
        # The fetch stops at the fault. The range rung so far may still have
        # been fetched only up to the faulting descriptor, so HEAD then lies
        # anywhere from just past it to the tail of the last doorbell taken
        # while ACTIVE.
        if pointer is None and self.retire != self.head:
            pointer = self.retire
        if pointer is not None:
            self.head_low = (pointer + 1) & self.pointer_mask
        self.state = reg.STATE_FAULTED
        self.fault_cause = reg.fault_cause_word(cause, unit, index)
        self.fault_addr = addr
        self.irq_status |= reg.IRQ_FAULT


class Npu:
    def __init__(self, memory):
        self.memory = memory
        self.spad = Scratchpad()
        self.contexts = [Context(index) for index in range(NUM_CONTEXTS)]
        self.error_ranges = []
        # Scale classes of every GEMM run, by descriptor words, for the
        # testbench's cover points
        self.scale_notes = {}

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    def enable(self, ctx):
        context = self.contexts[ctx]
        for other in self.contexts:
            if other is not context and other.enabled and other.granule_mask & context.granule_mask:
                raise ModelError(f"context {ctx} granules overlap context {other.index}")
        context.enabled = True
        context.state = reg.STATE_ACTIVE
        self.spad.clear_granules(context.granule_mask)

    def add_memory_error(self, low, high, resp):
        self.error_ranges.append((low, high, resp))

    # ------------------------------------------------------------------------
    # Doorbell and ring
    # ------------------------------------------------------------------------
    def doorbell(self, ctx, value):
        """The model fetches a whole accepted range at once, so HEAD is the
        tail of the last doorbell taken while ACTIVE. A FAULTED context takes
        the tail under the same checks and fetches nothing, and its overrun
        only sets OVERFLOW. Its HEAD is known only between head_low and head,
        so a tail between the two has no single outcome and is refused."""
        context = self.contexts[ctx]
        if not context.enabled or context.state not in (reg.STATE_ACTIVE, reg.STATE_FAULTED):
            return
        new_tail = value & context.pointer_mask
        if new_tail == context.tail:
            return
        ahead = (new_tail - context.retire) & context.pointer_mask
        fetched = (context.head - context.retire) & context.pointer_mask
        fetched_low = (context.head_low - context.retire) & context.pointer_mask
        if fetched_low <= ahead < fetched:
            raise ModelError(f"doorbell {new_tail:#x} of context {ctx} lies between the lowest "
                             f"HEAD {context.head_low:#x} and the highest {context.head:#x}")
        if ahead > context.entries or ahead < fetched:
            context.record_fault(reg.CAUSE_MALFORMED, reg.UNIT_CMD,
                                 context.retire & (context.entries - 1), reg.DETAIL_OVERRUN)
            return
        context.tail = new_tail
        if context.state != reg.STATE_ACTIVE:
            return
        context.head = new_tail
        context.head_low = new_tail
        while context.retire != context.tail and context.state == reg.STATE_ACTIVE:
            index = context.retire & (context.entries - 1)
            addr = context.ring_base + index * desc.DESC_BYTES
            if self._fetch_error(context, index, addr):
                break
            raw = self.memory.read(addr, desc.DESC_BYTES)
            words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(16)]
            self.run_descriptor(context, index, desc.decode(words))
            if context.state != reg.STATE_ACTIVE:
                break
            context.retire = (context.retire + 1) & context.pointer_mask

    def _fetch_error(self, context, index, addr):
        """A descriptor read that meets an error range is a bus-error fault of
        that descriptor, reported by the DMA engine. The address is taken as
        the descriptor's own, which is the burst address when the descriptor
        starts its fetch burst."""
        for low, high, resp in self.error_ranges:
            if low // 64 * 64 <= addr <= high // 64 * 64 + 63:
                cause = reg.CAUSE_SLVERR if resp == 2 else reg.CAUSE_DECERR
                context.record_fault(cause, reg.UNIT_DMA, index, addr)
                return True
        return False

    def run_descriptor(self, context, index, d):
        detail = desc.check(d, context.granule_mask)
        if d["opcode"] == desc.OP_DMA_STORE:
            context.store_ranges.append(self._store_extent(d))
        if detail:
            context.record_fault(reg.CAUSE_MALFORMED, reg.UNIT_CMD, index, detail)
            return
        if d["wait_en"]:
            if context.events[d["wait_event"]] == 0:
                raise ModelError(f"descriptor {index} waits on event {d['wait_event']}, "
                                 "which no earlier descriptor signals")
            context.events[d["wait_event"]] -= 1
        try:
            if d["opcode"] == desc.OP_DMA_LOAD:
                self.dma_load(context, d)
            elif d["opcode"] == desc.OP_DMA_STORE:
                self.dma_store(context, d)
            elif d["opcode"] == desc.OP_GEMM:
                self.gemm(d)
            elif d["opcode"] == desc.OP_CONV:
                jobs.conv(self.spad, d)
            elif d["opcode"] == desc.OP_ATTN:
                jobs.attn(self.spad, d)
            elif d["opcode"] == desc.OP_VECTOR:
                jobs.vector(self.spad, d)
        except Fault as fault:
            context.record_fault(fault.cause, fault.unit, index, fault.addr)
            return
        if d["signal_en"]:
            if context.events[d["signal_event"]] == EVENT_MAX:
                context.record_fault(reg.CAUSE_MALFORMED, reg.UNIT_CMD, index, reg.DETAIL_EVENT_OVF)
                return
            context.events[d["signal_event"]] += 1
        if d["irq"]:
            context.irq_status |= reg.IRQ_DONE

    # ------------------------------------------------------------------------
    # DMA
    # ------------------------------------------------------------------------
    @staticmethod
    def _rows(d):
        for plane in range(d["planes"]):
            for row in range(d["rows"]):
                mem = d["mem_addr"] + plane * d["mem_plane_stride"] + row * d["mem_row_stride"]
                spad = d["spad_addr"] + plane * d["spad_plane_stride"] + row * d["spad_row_stride"]
                yield mem & 0xFFFF_FFFF_FFFF, spad

    def _store_extent(self, d):
        if not (d.get("rows") and d.get("planes")):
            return (0, -1)
        ends = [mem for mem, _ in self._rows(d)]
        return (min(ends), max(ends) + d["row_bytes"] - 1)

    @staticmethod
    def _bursts(first, length):
        """Burst cuts of one row, assumed at 1 KiB boundaries."""
        addr = first
        end = first + length
        while addr < end:
            cut = min(end, (addr // BURST_BYTES + 1) * BURST_BYTES)
            yield addr, cut - addr
            addr = cut

    def _check_window(self, context, first, length, write):
        last = first + length - 1
        if not any(window.covers(first, last, write) for window in context.windows):
            raise Fault(reg.CAUSE_WINDOW, reg.UNIT_DMA, first)

    def _check_error(self, first, length):
        last = first + length - 1
        for low, high, resp in self.error_ranges:
            line_low = low // 64 * 64
            line_high = high // 64 * 64 + 63
            if first <= line_high and last >= line_low:
                cause = reg.CAUSE_SLVERR if resp == 2 else reg.CAUSE_DECERR
                raise Fault(cause, reg.UNIT_DMA, first)

    def dma_load(self, context, d):
        for mem, spad in self._rows(d):
            for first, length in self._bursts(mem, d["row_bytes"]):
                self._check_window(context, first, length, False)
                self._check_error(first, length)
            data = self.memory.read(mem, d["row_bytes"])
            padded = data + bytes(desc.ceil16(len(data)) - len(data))
            self.spad.write(spad, padded)

    def dma_store(self, context, d):
        for mem, spad in self._rows(d):
            for first, length in self._bursts(mem, d["row_bytes"]):
                self._check_window(context, first, length, True)
                self._check_error(first, length)
            self.memory.write(mem, self.spad.read(spad, d["row_bytes"]))
            context.output_ranges.append((mem, mem + d["row_bytes"] - 1))

    # ------------------------------------------------------------------------
    # GEMM
    # ------------------------------------------------------------------------
    def _element_rows(self, addr, pitch, rows, count, fmt):
        nbytes = desc.element_bytes(count, fmt)
        out = np.zeros((rows, count), dtype=np.int64)
        for row in range(rows):
            raw = np.frombuffer(self.spad.read(addr + row * pitch * 16, nbytes), dtype=np.uint8)
            if fmt == nm.FMT_E2M1:
                nibbles = np.empty(2 * nbytes, dtype=np.int64)
                nibbles[0::2] = raw & 0xF
                nibbles[1::2] = raw >> 4
                out[row] = nibbles[:count]
            else:
                out[row] = raw[:count]
        return out

    def _scales(self, addr, pitch, rows, blocks):
        out = np.zeros((rows, blocks), dtype=np.int64)
        for block in range(blocks):
            raw = self.spad.read(addr + block * pitch * 16, rows)
            out[:, block] = np.frombuffer(raw, dtype=np.uint8)
        return out

    def _f32_vector(self, addr, count):
        return np.frombuffer(self.spad.read(addr, 4 * count), dtype="<u4").astype(np.uint32)

    def gemm_result(self, d):
        """FP32 bits [M][N] after accumulation, or INT32 values on the INT8 path."""
        m, n, k = d["m"], d["n"], d["k"]
        a = self._element_rows(d["a_addr"], d["a_pitch"], m, k, d["a_fmt"])
        if d["b_kn"]:
            b = self._element_rows(d["b_addr"], d["b_pitch"], k, n, d["b_fmt"]).T.copy()
        else:
            b = self._element_rows(d["b_addr"], d["b_pitch"], n, k, d["b_fmt"])
        if d["scale_mode"] == nm.SCALE_NONE:
            return nm.int8_gemm(a, b)
        blocks = desc.ceil_div(k, desc.block_size(d["scale_mode"]))
        a_scales = self._scales(d["a_scale_addr"], d["a_scale_pitch"], m, blocks)
        b_scales = self._scales(d["b_scale_addr"], d["b_scale_pitch"], n, blocks)
        key = tuple(d["words"])
        self.scale_notes[key] = self.scale_notes.get(key, 0) | scale_classes(d, a_scales, b_scales)
        return nm.gemm_matrix(a, b, d["a_fmt"], d["b_fmt"], d["scale_mode"], a_scales, b_scales,
                              d["tensor_scale_a"], d["tensor_scale_b"])

    def gemm(self, d):
        m, n = d["m"], d["n"]
        int8_path = d["scale_mode"] == nm.SCALE_NONE
        result = self.gemm_result(d)
        tiles_n = desc.ceil_div(n, 32)
        padded_n = tiles_n * 32
        acc = np.zeros((m, padded_n), dtype=np.int64)
        acc[:, :n] = np.asarray(result, dtype=np.int64) & (0xFFFFFFFF if not int8_path else -1)
        bias = self._f32_vector(d["bias_addr"], padded_n) if d["bias_en"] else None
        col_scale = None
        if int8_path and d["col_scale_en"]:
            col_scale = self._f32_vector(d["col_scale_addr"], padded_n)
        activation = nm.ACT_GELU if d["gelu"] else (nm.ACT_RELU if d["relu"] else nm.ACT_NONE)
        lane_bytes, scaled = desc.out_lane_bytes(d["out_fmt"])
        pitch = d["out_pitch"] * 16
        scale_pitch = d["a_scale_pitch"] * 16
        for tile_i in range(desc.ceil_div(m, 32)):
            scale_words = {}
            for tile_j in range(tiles_n):
                lanes = slice(32 * tile_j, 32 * tile_j + 32)
                for row in range(32 * tile_i, 32 * tile_i + 32):
                    if row >= m:
                        break
                    values = nm.epilogue(
                        acc[row, lanes], int8_path,
                        None if col_scale is None else col_scale[lanes],
                        None if bias is None else bias[lanes], activation)
                    values = np.asarray(values, dtype=np.uint32).copy()
                    valid = max(0, min(32, n - 32 * tile_j))
                    values[valid:] = 0
                    codes, scales = nm.quantize_row([int(v) for v in values], d["out_fmt"])
                    self.spad.write(d["out_addr"] + row * pitch + tile_j * lane_bytes,
                                    nm.pack_elements(codes, d["out_fmt"]))
                    for half, scale in enumerate(scales):
                        block = tile_j * len(scales) + half
                        scale_words.setdefault(block, bytearray(32))[row - 32 * tile_i] = scale
                if scaled:
                    for half in range(2 if d["out_fmt"] == nm.OUT_E2M1_E4M3 else 1):
                        block = tile_j * (2 if d["out_fmt"] == nm.OUT_E2M1_E4M3 else 1) + half
                        run = scale_words.get(block, bytearray(32))
                        self.spad.write(d["out_scale_addr"] + block * scale_pitch + 32 * tile_i,
                                        bytes(run))
