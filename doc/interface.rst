======================================
Scioto-NPU Interface Specification
======================================

1. Block
========

Scioto-NPU is an inference accelerator shared by up to eight contexts. Each
context is assigned to one virtual machine and owns a descriptor ring in
system memory, a set of scratchpad granules, four memory windows and one
interrupt line. A hypervisor configures the contexts through the manager page
and maps one context page into each virtual machine. Software in the virtual
machine writes descriptors into its ring and rings the doorbell. The block
fetches and checks the descriptors, moves tensors between memory and the
1 MiB scratchpad, and runs GEMM, convolution, attention and vector jobs on a
32×32 output-stationary array and a 32-lane FP32 vector unit. Each job selects
its own element and scale formats.

The main figures of the block are given in the following table.

================================ ==============================================
Parameter                        Value
================================ ==============================================
Contexts                         8, each with its own page and interrupt line
Matrix array                     32×32 PEs, per cycle 4,096 E2M1 or 1,024 FP8
                                 multiply-accumulates into FP32, or 1,024 INT8
                                 into INT32
Scratchpad                       1 MiB in 32 banks of 32 KiB, 128-bit words
Vector unit                      32 FP32 lanes
Host port                        AXI4-Lite slave, 32-bit data, 64 KiB window
Memory port                      AXI4 master, 512-bit data, 48-bit address,
                                 32 read and 16 write tags
Clock target                     400 MHz (ASAP7)
================================ ==============================================

2. Ports
========

2.1 Port list
-------------

The block has one clock, one reset, an AXI4-Lite slave for the host, an AXI4
master for memory and eight interrupt lines. The following table lists every
port.

======================= ===== ====== ================================================
Port                    Dir   Width  Meaning
======================= ===== ====== ================================================
``clk``                 in    1      clock
``rst_n``               in    1      asynchronous reset, active low
``s_axil_awvalid``      in    1      write address valid
``s_axil_awready``      out   1      write address ready
``s_axil_awaddr``       in    16     write byte address
``s_axil_awprot``       in    3      ignored
``s_axil_wvalid``       in    1      write data valid
``s_axil_wready``       out   1      write data ready
``s_axil_wdata``        in    32     write data
``s_axil_wstrb``        in    4      byte strobes
``s_axil_bvalid``       out   1      write response valid
``s_axil_bready``       in    1      write response ready
``s_axil_bresp``        out   2      OKAY, SLVERR or DECERR
``s_axil_arvalid``      in    1      read address valid
``s_axil_arready``      out   1      read address ready
``s_axil_araddr``       in    16     read byte address
``s_axil_arprot``       in    3      ignored
``s_axil_rvalid``       out   1      read data valid
``s_axil_rready``       in    1      read data ready
``s_axil_rdata``        out   32     read data
``s_axil_rresp``        out   2      OKAY or DECERR
``m_axi_awvalid``       out   1      write address valid
``m_axi_awready``       in    1      write address ready
``m_axi_awid``          out   5      write tag
``m_axi_awaddr``        out   48     byte address
``m_axi_awlen``         out   8      beats minus one, at most 15
``m_axi_awsize``        out   3      always 6 (64 bytes)
``m_axi_awburst``       out   2      always INCR
``m_axi_awlock``        out   1      always 0
``m_axi_awcache``       out   4      always 4'b0011
``m_axi_awprot``        out   3      always 3'b010
``m_axi_awuser``        out   16     stream ID of the owning context
``m_axi_wvalid``        out   1      write data valid
``m_axi_wready``        in    1      write data ready
``m_axi_wdata``         out   512    write data
``m_axi_wstrb``         out   64     byte strobes
``m_axi_wlast``         out   1      last beat
``m_axi_bvalid``        in    1      write response valid
``m_axi_bready``        out   1      write response ready
``m_axi_bid``           in    5      write tag
``m_axi_bresp``         in    2      response
``m_axi_arvalid``       out   1      read address valid
``m_axi_arready``       in    1      read address ready
``m_axi_arid``          out   5      read tag
``m_axi_araddr``        out   48     byte address
``m_axi_arlen``         out   8      beats minus one, at most 15
``m_axi_arsize``        out   3      always 6
``m_axi_arburst``       out   2      always INCR
``m_axi_arlock``        out   1      always 0
``m_axi_arcache``       out   4      always 4'b0011
``m_axi_arprot``        out   3      always 3'b010
``m_axi_aruser``        out   16     stream ID of the owning context
``m_axi_rvalid``        in    1      read data valid
``m_axi_rready``        out   1      read data ready
``m_axi_rid``           in    5      read tag
``m_axi_rdata``         in    512    read data
``m_axi_rresp``         in    2      response
``m_axi_rlast``         in    1      last beat
``irq``                 out   8      level interrupt per context
======================= ===== ====== ================================================

2.2 Host port
-------------

The host port is an AXI4-Lite slave with 32-bit data. Write address and
write data are accepted in either order, and every channel may be held off
by the host. One write and one read are handled at a time. A read and a write
that arrive in the same cycle are both accepted, and the write takes effect
before the read is sampled, so a read of the written register in that cycle
returns the new value. Every register is 32 bits wide and word aligned. The
low two address bits are ignored. Byte strobes are honoured on every
writable register. A write with all strobes low changes nothing and has no
side effect.

The syndrome registers (``FAULT_CAUSE``, ``FAULT_ADDR_LO`` and
``FAULT_ADDR_HI``) and the counters, in the context page and in the manager
page, are held by the fault and counter unit and take longer to read. The
read timing is given in the following table, in cycles after the cycle in
which ``s_axil_arvalid`` and ``s_axil_arready`` are both high. It holds when
no write is waiting to be applied, ``s_axil_bvalid`` of the last write rose
three or more cycles before that cycle, and the previous read response has
been taken. Otherwise the read is sampled later by the cycles it waits. The
value returned is the one that the register holds in the sampling cycle.

============================================= ======== ======================
Registers                                     Sampled  ``s_axil_rvalid`` high
============================================= ======== ======================
Syndrome registers and counters               3        6
Every other register and unnamed offsets      1        3
============================================= ======== ======================

A write whose address and data are complete while a read waits for its data
is applied after the read has been sampled.

2.3 Memory port
---------------

The memory port is an AXI4 master with 512-bit data. Every burst is INCR with
64-byte beats, at most 16 beats long, and never crosses a 4 KiB boundary. The
AXI ID is the tag of the burst (32 read tags and 16 write tags), so responses
of different bursts may return in any order and read beats of different
bursts may interleave. AxUSER carries the stream ID of the context that owns
the burst. Write data of a burst follows its address without gaps. A write
address is issued only while at most one earlier write burst has data beats
not yet sent.

2.4 Interrupts
--------------

Each context has one level-sensitive interrupt line. ``irq[c]`` is high while
``IRQ_STATUS & IRQ_ENABLE`` of context ``c`` is non-zero.

3. Resets
=========

3.1 Block reset
---------------

``rst_n`` is asserted asynchronously. Its release is synchronized inside the
block over two clock edges. While ``rst_n`` is low or its release is being
synchronized, every AXI valid and ready output is low and every interrupt line
is low, so no port accepts or offers a transfer. ``rst_n`` is asserted only
together with the reset of the AXI interfaces on both ports. Bursts in
flight are abandoned. After the release every
register holds its reset value, every context is disabled, and the first AXI
transfer in the first cycle after the synchronized release is accepted
normally. The scratchpad contents are not cleared by ``rst_n``. Enabling a
context clears its granules (section 5.4).

3.2 Context reset
-----------------

A context reset is requested by writing 1 to ``CTX_CTRL.RESET`` in the
manager page or to ``CONTROL.RESET`` in the context page. The context enters
RESETTING at once, and from then on it issues no new descriptor fetch, burst
or tile. Work already in flight (fetches, bursts, tiles and write-backs)
completes without effect on the context and writes nothing to the
scratchpad, and its read data is discarded.
Write bursts whose address was issued complete, so memory may receive their
data before the reset completes. The reset completes when nothing of the
context is in flight anywhere in the block. Then its queues, events, ring
pointers (``TAIL``, ``HEAD``, ``RETIRE``), job state, save flags, watchdog,
fault syndrome and interrupt status are cleared, and the context returns to
ACTIVE if it is enabled and DISABLED otherwise. Configuration registers, the
counters and the scratchpad contents are kept. Other contexts are not delayed
beyond the normal sharing of the array and the memory port.

While a context is RESETTING, writes to its context page other than
``IRQ_STATUS`` get SLVERR and change nothing, and reads return the current
values. Writes to the manager page are handled as in any other state. A
doorbell written in the first cycle after the reset completes is accepted
normally.

4. Address map
==============

The host window is 64 KiB. The following table gives its pages.

================== ================= ================================
Address            Page              Access
================== ================= ================================
0x0000 to 0x0FFF   manager page      hypervisor
0x1000 to 0x8FFF   context pages     page ``c`` at 0x1000 + c × 0x1000
0x9000 to 0xFFFF   none              DECERR, reads return 0
================== ================= ================================

An access to an offset inside a page that names no register reads 0 and
ignores writes with an OKAY response. Reserved fields read 0 and ignore
writes.

5. Registers
============

5.1 Access types
----------------

The register tables use the access types of the following table.

====== ===============================================
Access Meaning
====== ===============================================
RO     read only, writes ignored
RW     read and write
WO     write only, reads 0
W1C    write 1 to clear
W1S    write 1 to trigger, reads 0
====== ===============================================

5.2 Manager page
----------------

The manager page holds the global settings and the isolation registers of
every context. The following table lists the global registers.

======= ================ ====== ============ ================================================
Offset  Register         Access Reset        Fields
======= ================ ====== ============ ================================================
0x000   ``ID``           RO     0x5C10_0100  block identification
0x004   ``QUANTUM``      RW     0x0000_0100  [15:0] DRR quantum in array cycles per weight unit
0x008   ``LP_TAGS``      RW     0x0000_040E  [5:0] LP_READ_TAGS (0 to 30), [12:8] LP_WRITE_TAGS (0 to 16)
0x00C   ``HP_WINDOW``    RW     0x0001_86A0  [31:0] high-priority budget window in cycles
0x010   ``CTX_STATUS``   RO     0x0000_0000  [c] context ``c`` is busy, [8+c] interrupt line ``c``
======= ================ ====== ============ ================================================

A write of ``LP_READ_TAGS`` above 30 stores 30, and ``LP_WRITE_TAGS`` above 16
stores 16. A ``QUANTUM`` of zero is treated as one and reads back as zero.

Each context ``c`` has a block of isolation registers at 0x100 + c × 0x80. The
following table lists them, with offsets inside the block.

======= ================== ====== ============ ==============================================
Offset  Register           Access Reset        Fields
======= ================== ====== ============ ==============================================
0x00    ``CTX_CTRL``       RW     0x0000_0100  [0] ENABLE, [1] HIGH_PRIO, [11:8] WEIGHT, [16] RESET (W1S)
0x04    ``GRANULE_MASK``   RW     0x0000_0000  [31:0] one bit per 32 KiB granule
0x08    ``STREAM_ID``      RW     0x0000_0000  [15:0] AxUSER value
0x0C    ``WDOG_LIMIT``     RW     0x0000_0000  [31:0] watchdog limit in cycles, 0 disables
0x10    ``TB_RATE``        RW     0x0000_0000  [15:0] token rate in bytes per cycle, 8.8 fixed point, 0 is unlimited
0x14    ``TB_DEPTH``       RW     0x0000_4000  [23:0] bucket depth in bytes
0x18    ``HP_BUDGET``      RW     0x0000_C350  [31:0] array cycles per window at high priority
0x20    ``WIN0_BASE_LO``   RW     0x0000_0000  [0] READ, [1] WRITE, [31:12] base address [31:12]
0x24    ``WIN0_BASE_HI``   RW     0x0000_0000  [15:0] base address [47:32]
0x28    ``WIN0_LIMIT_LO``  RW     0x0000_0000  [31:12] limit address [31:12]
0x2C    ``WIN0_LIMIT_HI``  RW     0x0000_0000  [15:0] limit address [47:32]
0x30    ``WIN1_*``         RW     0            window 1, same layout
0x40    ``WIN2_*``         RW     0            window 2, same layout
0x50    ``WIN3_*``         RW     0            window 3, same layout
======= ================== ====== ============ ==============================================

A window covers the bytes from ``base`` (low 12 bits zero) to ``limit`` with
its low 12 bits set to 0xFFF, both included. A window whose limit is below
its base covers nothing. A WEIGHT of zero is treated as one and reads back as
zero.

``GRANULE_MASK``, ``STREAM_ID``, ``HIGH_PRIO`` and the window registers are
the isolation registers. A write to any of them while the context is enabled
gets SLVERR and changes nothing. A write that changes ``ENABLE`` from 1 to 0
is accepted only while the context is not busy (``CTX_STATUS`` bit ``c`` low),
and otherwise gets SLVERR and changes nothing. WEIGHT, ``WDOG_LIMIT``,
``TB_RATE``, ``TB_DEPTH`` and ``HP_BUDGET`` may be written at any time and take
effect as section 8.1 gives.

The granule masks of enabled contexts are always disjoint. A
``GRANULE_MASK`` write that overlaps the mask of an enabled context gets
SLVERR and changes nothing. A ``CTX_CTRL`` write that enables a context whose
mask overlaps the mask of another enabled context also gets SLVERR and leaves
the context disabled and the register unchanged. The check compares the new
mask (or the stored mask, for an enable) with the masks of all other
contexts whose ENABLE is set.

A ``CTX_CTRL`` write with RESET set requests a context reset (section 3.2).
The other fields of that write are applied first, under the rules above.

5.3 Context page
----------------

Each context page holds the ring, status, interrupt and syndrome registers of
one context. Software in a virtual machine sees only its own page. The
following table lists the registers.

======= ================== ====== ============ ==============================================
Offset  Register           Access Reset        Fields
======= ================== ====== ============ ==============================================
0x000   ``DOORBELL``       WO     --           [12:0] new tail pointer
                                               Bytes without their strobe keep the value of
                                               ``TAIL``.
0x004   ``TAIL``           RO     0x0000_0000  [12:0] tail pointer
0x008   ``HEAD``           RO     0x0000_0000  [12:0] fetch pointer
0x00C   ``RETIRE``         RO     0x0000_0000  [12:0] retire pointer
0x010   ``RING_BASE_LO``   RW     0x0000_0000  [31:6] ring base address [31:6]
0x014   ``RING_BASE_HI``   RW     0x0000_0000  [15:0] ring base address [47:32]
0x018   ``RING_SIZE``      RW     0x0000_0004  [3:0] log2 of the entry count, 4 to 12
0x01C   ``SAVE_BASE``      RW     0x0000_0000  [19:12] scratchpad save area address [19:12]
0x020   ``STATUS``         RO     0x0000_0000  [2:0] STATE, [3] BUSY
0x024   ``CONTROL``        W1S    --           [0] RESET
0x028   ``IRQ_STATUS``     W1C    0x0000_0000  [0] DONE, [1] FAULT
0x02C   ``IRQ_ENABLE``     RW     0x0000_0000  [0] DONE, [1] FAULT
0x030   ``FAULT_CAUSE``    RO     0x0000_0000  [3:0] cause, [7:4] unit, [8] OVERFLOW, [27:16] descriptor index
0x034   ``FAULT_ADDR_LO``  RO     0x0000_0000  [31:0] fault address [31:0]
0x038   ``FAULT_ADDR_HI``  RO     0x0000_0000  [15:0] fault address [47:32]
0x040   ``BUSY_LO``        RO     0            busy cycles [31:0]
0x044   ``BUSY_HI``        RO     0            busy cycles [47:32]
0x048   ``STALL_LO``       RO     0            stall cycles [31:0]
0x04C   ``STALL_HI``       RO     0            stall cycles [47:32]
0x050   ``RD_BYTES_LO``    RO     0            bytes read [31:0]
0x054   ``RD_BYTES_HI``    RO     0            bytes read [47:32]
0x058   ``WR_BYTES_LO``    RO     0            bytes written [31:0]
0x05C   ``WR_BYTES_HI``    RO     0            bytes written [47:32]
======= ================== ====== ============ ==============================================

The counters of every context can also be read from the manager page at
0x800 + c × 0x20, in the order of offsets 0x040 to 0x05C above. A counter
is read in two halves without a latch, so software that needs a consistent
value reads HI, LO and HI again and retries when the two HI values differ.
The counters are cleared only by ``rst_n``.

The STATE values are given in the following table.

===== ============ ===================================================================
Value State        Meaning
===== ============ ===================================================================
0     DISABLED     ENABLE is clear, nothing runs
1     SCRUBBING    the context was enabled and its granules are being cleared
2     ACTIVE       descriptors are fetched and run
3     FAULTED      a fault stopped the context, only a context reset leaves this state
4     RESETTING    a context reset waits for the context's work to drain
===== ============ ===================================================================

BUSY is set while anything of the context is in flight in the block, or
while ``TAIL`` differs from ``RETIRE``.

``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``SAVE_BASE`` are
writable only while the context is DISABLED, or ACTIVE with ``TAIL``,
``HEAD`` and ``RETIRE`` equal and BUSY clear. Otherwise a write gets SLVERR and
changes nothing. The ring registers are ``RING_BASE_LO``, ``RING_BASE_HI``
and ``RING_SIZE``. An accepted write to a ring register sets ``TAIL``,
``HEAD`` and ``RETIRE`` to zero. An accepted ``SAVE_BASE`` write leaves
``TAIL``, ``HEAD`` and ``RETIRE`` unchanged. A ``RING_SIZE`` outside 4 to 12 is stored clamped into
that range. ``SAVE_BASE`` must lie inside the context's partition when a
preemption saves accumulators. A save area outside the partition makes the
save a partition fault.

``IRQ_STATUS.DONE`` is set when a descriptor with its interrupt bit retires.
``IRQ_STATUS.FAULT`` is set when the context's first fault is recorded. A set
and a clear of the same bit in the same cycle leave it set.

5.4 Enabling a context
----------------------

When ``ENABLE`` changes from 0 to 1, the context enters SCRUBBING and every
word of every granule in its mask is written with zeros. A tenant therefore
never reads data that an earlier owner of a granule left behind. The scrub
takes 64 cycles per granule when the scratchpad is otherwise idle. Then the
context becomes ACTIVE. Section 5.5 gives the outcome of a doorbell in each
state.

5.5 Doorbell and ring
---------------------

The ring holds ``2^RING_SIZE`` descriptors of 64 bytes at ``RING_BASE``.
Pointers are 13 bits wide and count modulo ``2 × 2^RING_SIZE``, so the index
is the pointer modulo ``2^RING_SIZE`` and the bit above it is the wrap bit.
Bits of the doorbell value above the pointer width of the ring are ignored.
A doorbell write sets ``TAIL``. The ring is empty when ``TAIL`` equals
``RETIRE`` and full when they differ by exactly ``2^RING_SIZE``.

Descriptors are fetched in ring order from ``HEAD`` up to ``TAIL``, in bursts
of at most 16 descriptors. A range that crosses the end of the ring is
fetched as two bursts, the second starting at index 0. ``RETIRE`` advances
over completed descriptors in ring order. Software may overwrite a ring entry
once ``RETIRE`` has passed it.

The outcome of a doorbell write is given in the following table. Distances
are taken in pointer arithmetic modulo ``2 × 2^RING_SIZE``. An overrun is a
malformed-descriptor fault with detail code OVERRUN (section 6.9).

=========================================== ====================================================
Doorbell                                    Outcome
=========================================== ====================================================
Context ACTIVE, new tail from ``HEAD`` to   ``TAIL`` set, the new range is fetched
``2^RING_SIZE`` entries ahead of ``RETIRE``
New tail equal to ``TAIL``                  no effect
New tail more than ``2^RING_SIZE`` entries  overrun, ``TAIL`` unchanged
ahead of ``RETIRE``
New tail behind ``HEAD``, that is nearer    overrun, ``TAIL`` unchanged, because fetched
to ``RETIRE``                               descriptors cannot be taken back
Context DISABLED                            ignored, OKAY response
Context SCRUBBING                           kept and acted on when the context becomes ACTIVE
Context FAULTED                             ``TAIL`` set under the checks above and nothing is
                                            fetched, an overrun only sets OVERFLOW (section 6.10)
Context RESETTING                           SLVERR, no change (section 3.2)
=========================================== ====================================================

6. Descriptors
==============

6.1 Header
----------

A descriptor is 64 bytes, read as sixteen little-endian 32-bit words. Word 0
is the header, given in the following table.

======= ================= ====================================================
Bits    Field             Meaning
======= ================= ====================================================
[3:0]   ``OPCODE``        0 NOP, 1 DMA_LOAD, 2 DMA_STORE, 3 GEMM, 4 CONV, 5 ATTN, 6 VECTOR
[4]     ``FENCE``         dispatch only when every earlier descriptor has completed
[5]     ``IRQ``           set ``IRQ_STATUS.DONE`` when this descriptor retires
[6]     ``WAIT_EN``       wait for event ``WAIT_EVENT`` before starting
[7]     ``SIGNAL_EN``     signal event ``SIGNAL_EVENT`` at completion
[11:8]  ``WAIT_EVENT``    event index
[15:12] ``SIGNAL_EVENT``  event index
[23:16] reserved          must be zero
[31:24] ``SUBOP``         operation of a VECTOR descriptor, zero otherwise
======= ================= ====================================================

A non-zero ``SUBOP`` outside VECTOR is a RESERVED fault. Words 1 to 15 of a
NOP are ignored.

Each context has sixteen events, which are 4-bit counting semaphores cleared
by a context reset. A signal increments the event when its descriptor
completes. A wait blocks the descriptor at the head of its queue until the
count is non-zero and then decrements it. A signal that would take a count
past 15 is a malformed-descriptor fault with detail code EVENT_OVF.

6.2 Dispatch and completion
---------------------------

Descriptors are checked in ring order and dispatched in ring order into two
queues of four entries per context. DMA_LOAD and DMA_STORE go to the DMA
queue. GEMM, CONV, ATTN and VECTOR go to the compute queue. NOP goes to no
queue and completes at dispatch, after its wait. Each queue runs its entries
in order, and the wait is tested at the head of its queue, so a waiting
compute job does not hold back later DMA descriptors.

A descriptor with FENCE is dispatched only when every earlier descriptor of
its context has completed. A compute job whose input ranges overlap the
output range of any earlier compute job of its context that has not
completed waits until all such jobs have completed. Otherwise it may start
its tiles as soon as the last tile of the previous compute job has entered
the array, and tiles of one context issue back to back. DMA descriptors are
ordered only by their queue, events and fences. Software must use an event
or a fence to order a DMA descriptor after a compute job or another DMA
descriptor of the other queue.

The ranges of the overlap rule are those of the partition check (sections
6.5 to 6.7 and 6.9), each from its first to its last byte and rounded to
whole 16-byte words. The outputs of a GEMM, CONV or VECTOR job are its output
rows and output scales, and its inputs are every other range that the
partition check takes. An ATTN job has the output rows, the output scales and
the scratch area as outputs, and Q, K, V, their scales and the scratch area
as inputs, because the scratch area is both written and read by the job.

A DMA descriptor completes when its last write has been acknowledged by
memory (store) or its last scratchpad word has been written (load). A
compute job completes when its last output word has been written to the
scratchpad. A signal takes effect at completion, and ``RETIRE`` advances over
completed descriptors in ring order.

6.3 DMA_LOAD and DMA_STORE
--------------------------

A DMA descriptor copies a 3-D region. For plane ``p`` below PLANES and row
``r`` below ROWS, a row of ROW_BYTES bytes moves between memory address
``MEM_ADDR + p × MEM_PLANE_STRIDE + r × MEM_ROW_STRIDE`` and scratchpad address
``SPAD_ADDR + p × SPAD_PLANE_STRIDE + r × SPAD_ROW_STRIDE``. Memory addresses
and row lengths are byte granular. Scratchpad rows start on 16-byte
boundaries. A load writes whole 16-byte words, and the bytes of the last word
of each row past ROW_BYTES are written with zeros. A store writes exactly
ROW_BYTES bytes per row, using byte strobes. The following table gives the
fields.

====== ======== ======================= ========================================
Word   Bits     Field                   Meaning
====== ======== ======================= ========================================
1      [31:0]   ``MEM_ADDR``            memory address [31:0]
2      [15:0]   ``MEM_ADDR``            memory address [47:32]
3      [19:0]   ``SPAD_ADDR``           scratchpad byte address, multiple of 16
4      [19:0]   ``ROW_BYTES``           bytes per row, 1 or more
5      [15:0]   ``ROWS``                rows per plane, 1 or more
5      [31:16]  ``PLANES``              planes, 1 or more
6      [31:0]   ``MEM_ROW_STRIDE``      bytes between memory rows
7      [31:0]   ``MEM_PLANE_STRIDE``    bytes between memory planes
8      [19:0]   ``SPAD_ROW_STRIDE``     bytes between scratchpad rows, multiple of 16
9      [19:0]   ``SPAD_PLANE_STRIDE``   bytes between scratchpad planes, multiple of 16
====== ======== ======================= ========================================

Every other bit of words 2 to 15 is reserved. Rows may overlap in memory on a
load and in the scratchpad on a store. Where two rows of one load write the
same scratchpad word the order is free, and the same holds for a store
writing the same memory bytes twice.

Each burst is checked against the context's windows before it is issued. A
burst must lie inside one window that allows reads (load) or writes (store).
A burst that fails is not issued and is a window fault whose address is the
first byte of the burst. Memory errors (SLVERR, DECERR) on a read keep the
rest of that burst out of the scratchpad and are bus-error faults. Bytes that
earlier bursts of the same descriptor wrote remain written.

6.4 GEMM
--------

A GEMM computes ``C[m][n] = Σ_k A[m][k] × B[n][k]`` for M rows, N columns and
K products, with the block scales of section 7 and an optional epilogue. A is
stored row-major (M rows of K elements). B is stored N×K row-major, or K×N
when B_KN is set. C is stored row-major in whole rows of 32 elements per
output tile (section 6.8). The following table gives the fields of words 1 to
15.

====== ======== ======================= ========================================
Word   Bits     Field                   Meaning
====== ======== ======================= ========================================
1      [2:0]    ``A_FMT``               element format of A (section 7.1)
1      [5:3]    ``B_FMT``               element format of B
1      [7:6]    ``SCALE_MODE``          0 none (INT8), 1 E8M0 per 32, 2 E4M3 per 16
1      [11:8]   ``OUT_FMT``             output format (section 7.2)
1      [12]     ``B_KN``                B is stored K×N
1      [13]     ``BIAS_EN``             add the FP32 bias of each column
1      [14]     ``COL_SCALE_EN``        multiply by the FP32 scale of each column (INT8 only)
1      [15]     ``RELU``                apply ReLU
1      [16]     ``GELU``                apply GELU
2      [15:0]   ``M``                   rows of C, 1 or more
2      [31:16]  ``N``                   columns of C, 1 or more
3      [15:0]   ``K``                   products per output, 1 or more
4      [19:0]   ``A_ADDR``              address of A, multiple of 16
5      [19:0]   ``B_ADDR``              address of B, multiple of 16
6      [19:0]   ``OUT_ADDR``            address of C, multiple of 16
7      [15:0]   ``A_PITCH``             row pitch of A in 16-byte units
7      [31:16]  ``B_PITCH``             row pitch of B in 16-byte units
8      [15:0]   ``OUT_PITCH``           row pitch of C in 16-byte units
9      [19:0]   ``A_SCALE_ADDR``        address of A's scales, multiple of 16
10     [19:0]   ``B_SCALE_ADDR``        address of B's scales, multiple of 16
11     [19:0]   ``OUT_SCALE_ADDR``      address of C's scales, multiple of 16
12     [15:0]   ``A_SCALE_PITCH``       pitch of A's and C's scale blocks in 16-byte units
12     [31:16]  ``B_SCALE_PITCH``       pitch of B's scale blocks in 16-byte units
13     [19:0]   ``BIAS_ADDR``           address of the FP32 bias vector, multiple of 16
14     [19:0]   ``COL_SCALE_ADDR``      address of the FP32 column scales (INT8), multiple of 16
14     [31:0]   ``TENSOR_SCALE_A``      FP32 tensor scale of A (scale mode 2 only)
15     [31:0]   ``TENSOR_SCALE_B``      FP32 tensor scale of B (scale mode 2 only)
====== ======== ======================= ========================================

Word 14 holds ``COL_SCALE_ADDR`` for INT8 jobs and ``TENSOR_SCALE_A`` for
scale mode 2, and word 15 is reserved unless the scale mode is 2. Bits of
words 1 to 13 that the table does not name are reserved. Bits [31:20] of
word 14 are reserved when ``COL_SCALE_EN`` is set outside scale mode 2. Scale
and bias fields of a job that does not use them are ignored and not checked.

6.5 CONV
--------

A CONV descriptor computes a 2-D convolution over an HWC input as one GEMM
per group. The operand stager forms the A operand on the fly from the input
image (implicit im2col), so the image is stored once.

The input holds IH rows of IW pixels. Each pixel holds GROUPS runs of
CH_PITCH channels, and every channel of a run enters the product. The
channel pitch is a multiple of 32 elements, which is a whole number of
blocks in every scale mode and a whole number of 16-byte words in every
format, so a block never straddles two kernel positions. Channels that a
layer does not use must hold zero in the weights and a finite value in the
input. The output size is

* ``OH = floor((IH + PAD_TOP + PAD_BOTTOM − DILATION_H × (KH − 1) − 1) / STRIDE_H) + 1``
* ``OW = floor((IW + PAD_LEFT + PAD_RIGHT − DILATION_W × (KW − 1) − 1) / STRIDE_W) + 1``

Each group ``g`` is the GEMM of section 6.4 with M = OH × OW, N = OC and
K = KH × KW × CH_PITCH. Output row ``m = oy × OW + ox`` is the output pixel
``(oy, ox)``, and the K index of input channel ``c`` at kernel position
``(ky, kx)`` is ``k = (ky × KW + kx) × CH_PITCH + c``. With ``iy = oy ×
STRIDE_H + ky × DILATION_H − PAD_TOP`` and ``ix = ox × STRIDE_W + kx ×
DILATION_W − PAD_LEFT``, the element ``A[m][k]`` is channel ``g × CH_PITCH +
c`` of input pixel ``(iy, ix)``. A position with ``iy`` outside 0 to IH − 1
or ``ix`` outside 0 to IW − 1 is padding. It holds a zero element with a unit
scale (E8M0 0x7F or E4M3 0x38), and nothing is read for it. The result is
bit for bit the GEMM of section 7.5 on this im2col matrix, so a NaN weight
scale or an infinite weight still makes its span NaN at a padded position.

Scratchpad addresses in CONV, ATTN and VECTOR descriptors are 16-bit fields
in 16-byte units, and pitches are in 16-byte units as in GEMM. The
following table gives the fields of words 1 to 15.

====== ======== ======================= ================================================
Word   Bits     Field                   Meaning
====== ======== ======================= ================================================
1      [2:0]    ``IN_FMT``              element format of the input (section 7.1)
1      [5:3]    ``W_FMT``               element format of the weights
1      [7:6]    ``SCALE_MODE``          as GEMM
1      [11:8]   ``OUT_FMT``             output format (section 7.2)
1      [13]     ``BIAS_EN``             add the FP32 bias of each output channel
1      [14]     ``COL_SCALE_EN``        multiply by the FP32 scale of each output channel (INT8 only)
1      [15]     ``RELU``                apply ReLU
1      [16]     ``GELU``                apply GELU
2      [15:0]   ``IH``                  input rows
2      [31:16]  ``IW``                  input columns
3      [15:0]   ``OC``                  output channels per group (N)
3      [31:16]  ``GROUPS``              groups
4      [7:0]    ``KH``                  kernel rows
4      [15:8]   ``KW``                  kernel columns
4      [19:16]  ``STRIDE_H``            vertical stride
4      [23:20]  ``STRIDE_W``            horizontal stride
4      [27:24]  ``DILATION_H``          vertical dilation
4      [31:28]  ``DILATION_W``          horizontal dilation
5      [7:0]    ``PAD_TOP``             rows of padding above the image
5      [15:8]   ``PAD_BOTTOM``          rows of padding below the image
5      [23:16]  ``PAD_LEFT``            columns of padding left of the image
5      [31:24]  ``PAD_RIGHT``           columns of padding right of the image
6      [15:0]   ``CH_PITCH``            channels per group and pixel, in elements
6      [31:16]  ``IN_PIXEL_PITCH``      bytes between input pixels, 16-byte units
7      [15:0]   ``IN_ADDR``             input, 16-byte units
7      [31:16]  ``IN_ROW_PITCH``        bytes between input rows, 16-byte units
8      [15:0]   ``W_ADDR``              weights, 16-byte units
8      [31:16]  ``W_PITCH``             bytes between weight rows, 16-byte units
9      [15:0]   ``OUT_ADDR``            output, 16-byte units
9      [31:16]  ``OUT_PITCH``           bytes between output pixels, 16-byte units
10     [15:0]   ``IN_SCALE_ADDR``       input scales, 16-byte units
10     [31:16]  ``IN_SCALE_PITCH``      bytes between input scale planes, 16-byte units
11     [15:0]   ``W_SCALE_ADDR``        weight scales, 16-byte units
11     [31:16]  ``W_SCALE_PITCH``       bytes between weight scale blocks, 16-byte units
12     [15:0]   ``OUT_SCALE_ADDR``      output scales, 16-byte units
12     [31:16]  ``OUT_SCALE_PITCH``     bytes between output scale planes, 16-byte units
13     [15:0]   ``BIAS_ADDR``           FP32 bias vector, 16-byte units
13     [31:16]  ``COL_SCALE_ADDR``      FP32 output-channel scales (INT8), 16-byte units
14     [31:0]   ``TENSOR_SCALE_IN``     FP32 tensor scale of the input (scale mode 2 only)
15     [31:0]   ``TENSOR_SCALE_W``      FP32 tensor scale of the weights (scale mode 2 only)
====== ======== ======================= ================================================

Bit 12 and bits [31:17] of word 1 are reserved. Words 14 and 15 are reserved
unless the scale mode is 2. Scale, bias and column-scale fields of a job that
does not use them are ignored and not checked.

Group ``g`` owns the output channels ``g × OCP`` to ``g × OCP + OC − 1``,
where OCP is OC rounded up to 32, so every group starts a new run of 32
lanes. The layout of each tensor is given in the following table, with byte
addresses, ``size`` as in section 6.8, ``BS`` the block size (32, or 16 in
scale mode 2) and ``BSO`` the output block size (32, or 16 for output format
5).

=================== ==========================================================================
Tensor              Byte address
=================== ==========================================================================
input element       ``IN_ADDR×16 + iy × IN_ROW_PITCH×16 + ix × IN_PIXEL_PITCH×16 + (g × CH_PITCH + c) × size``
input scale         ``IN_SCALE_ADDR×16 + (g × CH_PITCH/BS + q) × IN_SCALE_PITCH×16 + iy × IW + ix`` for channel block ``q``
weight element      ``W_ADDR×16 + (g × OCP + n) × W_PITCH×16 + k × size``
weight scale        ``W_SCALE_ADDR×16 + b × W_SCALE_PITCH×16 + g × OCP + n`` for K block ``b``
output element      ``OUT_ADDR×16 + m × OUT_PITCH×16 + (g × OCP + n) × size``
output scale        ``OUT_SCALE_ADDR×16 + (g × OCP/BSO + j) × OUT_SCALE_PITCH×16 + m`` for column block ``j``
bias, column scale  ``BIAS_ADDR×16 + (g × OCP + n) × 4``, ``COL_SCALE_ADDR×16 + (g × OCP + n) × 4``
=================== ==========================================================================

The output and its scales therefore have the layout of a CONV input with
CH_PITCH = GROUPS × OCP and one group, so layers chain without a copy.
Groups run in increasing order. Within a group, tiles follow section 6.8,
with the output cut into tiles of 32 pixels by 32 channels. The epilogue is
that of section 7.6.1.

A CONV descriptor is malformed, with the detail code of section 6.9, when
any of the following holds:

* DIMENSION: IH, IW, OC, GROUPS, KH, KW, a stride, a dilation or CH_PITCH
  is zero, a padding is at least the kernel extent of its axis
  (``DILATION_H × (KH − 1) + 1`` for top and bottom, ``DILATION_W × (KW −
  1) + 1`` for left and right), the padded input is smaller than the kernel
  extent on either axis, or M = OH × OW or K = KH × KW × CH_PITCH exceeds
  65,535.
* FORMAT: the input and weight formats, the scale mode and the output format
  are not a supported combination of section 7.2, or RELU and GELU are both
  set.
* ALIGN: CH_PITCH is not a multiple of 32.
* SCALE_PITCH: with scales on the input, ``IN_SCALE_PITCH × 16`` is below IH
  × IW. With scales on the weights, ``W_SCALE_PITCH × 16`` is below GROUPS
  × OCP. With scales on the output, ``OUT_SCALE_PITCH × 16`` is below M
  rounded up to 32.
* PARTITION: a range of the following list leaves the partition.

The partition ranges of a CONV run from the first byte of each tensor to the
last byte that the table above gives, rounded up to a whole 16-byte word.
The input range ends with the last channel of pixel ``(IH − 1, IW − 1)`` in
group GROUPS − 1. The weight range ends with element K − 1 of row
``(GROUPS − 1) × OCP + OC − 1``. The output range ends with lane OCP − 1 of
group GROUPS − 1 in row M − 1. The scale ranges end in the last plane or
block, after IH × IW bytes (input), GROUPS × OCP bytes (weights) and M
rounded up to 32 bytes (output). The bias and column-scale ranges hold
GROUPS × OCP × 4 bytes.

6.6 ATTN
--------

An ATTN descriptor computes the attention of one head, ``O = softmax(score
scale × Q Kᵀ) V``, as flash attention over 32-query by 32-key tiles. Q holds
LQ rows, K and V hold LK rows, and every row holds D elements, with D a
multiple of 32. The output holds LQ rows of D elements in the output format.
The running softmax values and a resident FP32 copy of the output block are
kept in a scratch area in the scratchpad, so nothing is spilled to memory.

Query blocks of 32 rows run in increasing order. For query block ``i`` the
command processor issues, for every key tile ``t`` of 32 keys in increasing
order:

1. The S tile ``S = Q Kᵀ`` on the array, with M up to 32 queries, N up to 32
   keys and K = D, in K ranges of at most 512 elements and 256 array cycles
   as in GEMM. Its epilogue takes the key tile steps 1 to 6 of section 7.6.8,
   with ``score_scale`` = SOFTMAX_SCALE and L = min(32, LK − 32t). It writes
   P as MXFP8 E4M3 with one E8M0 scale per row (section 7.7.1), and the
   running maximum, sum and rescale factor of every row, into the scratch
   area.
2. One PV tile for every 32 columns ``j`` of D, with A = P (32 queries by
   the L keys of the tile, padded with zero elements to 32) and B = the V rows
   of the tile, read K×N. Its epilogue reads the resident output block and
   takes step 7 of section 7.6.8, ``O_i = O_i × c`` and ``O_i = O_i + PV_i``,
   and writes O back to the scratch area.

The first PV tile of a key tile is issued only after the write-back of its P
tile, its scales and the row values has completed. Blocks of one job are
written back in tile order, so the output block of the previous key tile has
then landed as well. Every other tile of the job issues as soon as the tile
before it has entered the array. For key tile 0 the running maximum is
-Inf, the sum is +0.0 and the output block is +0.0 in every lane, and none of
them is read from the scratch area. In the PV epilogue of the last key tile,
``r = recip(s)`` and ``y_i = O_i × r`` follow step 7, and ``y`` is quantized
to OUT_FMT (section 7.7) and written to the output instead of the scratch
area. Output rows past LQ are not written. For query rows past LQ no P row,
row values or output row is written to the scratch area and none is read.

The following table gives the fields of words 1 to 15.

====== ======== ======================= ================================================
Word   Bits     Field                   Meaning
====== ======== ======================= ================================================
1      [2:0]    ``Q_FMT``               element format of Q
1      [5:3]    ``K_FMT``               element format of K
1      [7:6]    ``SCALE_MODE``          must be 1 (E8M0 per 32)
1      [11:8]   ``OUT_FMT``             output format (section 7.2)
1      [14:12]  ``V_FMT``               element format of V, E4M3 or E5M2
2      [15:0]   ``LQ``                  query rows
2      [31:16]  ``LK``                  key rows (sequence length)
3      [15:0]   ``D``                   head dimension, a multiple of 32
4      [15:0]   ``Q_ADDR``              Q, 16-byte units
4      [31:16]  ``Q_PITCH``             bytes between Q rows, 16-byte units
5      [15:0]   ``K_ADDR``              K, 16-byte units
5      [31:16]  ``K_PITCH``             bytes between K rows, 16-byte units
6      [15:0]   ``V_ADDR``              V, 16-byte units
6      [31:16]  ``V_PITCH``             bytes between V rows, 16-byte units
7      [15:0]   ``OUT_ADDR``            output, 16-byte units
7      [31:16]  ``OUT_PITCH``           bytes between output rows, 16-byte units
8      [15:0]   ``Q_SCALE_ADDR``        Q scales, 16-byte units
8      [31:16]  ``Q_SCALE_PITCH``       bytes between Q scale blocks, 16-byte units
9      [15:0]   ``K_SCALE_ADDR``        K scales, 16-byte units
9      [31:16]  ``K_SCALE_PITCH``       bytes between K scale blocks, 16-byte units
10     [15:0]   ``V_SCALE_ADDR``        V scales, 16-byte units
10     [31:16]  ``V_SCALE_PITCH``       bytes between V scale blocks, 16-byte units
11     [15:0]   ``OUT_SCALE_ADDR``      output scales, 16-byte units
11     [31:16]  ``OUT_SCALE_PITCH``     bytes between output scale blocks, 16-byte units
12     [31:0]   ``SOFTMAX_SCALE``       FP32 factor applied to every score
13     [15:0]   ``SCRATCH_ADDR``        scratch area, 16-byte units
====== ======== ======================= ================================================

Bits of words 1 to 13 that the table does not name are reserved, and so are
words 14 and 15. The Q and K pair must be MXFP8 or MXFP4 (section 7.2).

Q, K, V and the output are row-major with the pitch of their field. The
scales of Q and K are block-major along D as in GEMM, so the scale of row ``r``
in block ``b`` is at ``Q_SCALE_ADDR×16 + b × Q_SCALE_PITCH×16 + r``, and
likewise for K. The V scales run along the keys, which are the K dimension of
PV, so the scale of column ``d`` in key block ``t`` is at ``V_SCALE_ADDR×16 +
t × V_SCALE_PITCH×16 + d``. Output scales follow section 6.8 with the pitch
OUT_SCALE_PITCH.

The scratch area holds ``0x800 + 128 × D`` bytes at ``SCRATCH_ADDR×16``, laid
out as given in the following table.

=========== ================== ==================================================
Offset      Size in bytes      Contents
=========== ================== ==================================================
0x000       1,024              P, row ``r`` at ``32 × r``, E4M3
0x400       32                 P scales, byte ``r``, E8M0
0x600       512                row values, row ``r`` at ``0x600 + 16 × r``: running maximum, running sum and rescale factor (FP32), then 4 bytes of zero
0x800       128 × D            output block, row ``r`` at ``0x800 + 4 × D × r``, FP32
=========== ================== ==================================================

The scratch area must not overlap Q, K, V or the output, and its contents
after the job are not specified.

An ATTN descriptor is malformed, with the detail code of section 6.9, when
any of the following holds:

* DIMENSION: LQ, LK or D is zero, or D is not a multiple of 32.
* FORMAT: the scale mode is not 1, Q and K are not a supported pair, V is
  not E4M3 or E5M2, or the output format is not supported.
* SCALE_PITCH: ``Q_SCALE_PITCH × 16`` is below LQ rounded up to 32,
  ``K_SCALE_PITCH × 16`` is below LK rounded up to 32, ``V_SCALE_PITCH × 16``
  is below D, or, with scales on the output, ``OUT_SCALE_PITCH × 16`` is
  below LQ rounded up to 32.
* PARTITION: a range leaves the partition. The ranges are the LQ rows of Q
  and of the output, the LK rows of K and of V, the scale runs of Q and K
  (D/32 blocks of LQ or LK rounded up to 32 bytes), the V scales
  (LK/32 rounded up, blocks of D bytes), the output scales as in GEMM, and
  the scratch area.

6.7 VECTOR
----------

A VECTOR descriptor runs the vector unit on a tensor in the scratchpad,
without the array. The operation is chosen by ``SUBOP`` in the header, as
given in the following table.

====== ================ ==================================================================
SUBOP  Operation        Result
====== ================ ==================================================================
1      ELEMENTWISE      the scale, bias, ReLU and GELU steps of section 7.6.1 that word 1 enables
2      SOFTMAX          the row softmax of section 7.6.8 over the COLS lanes of each row
3      LAYERNORM        the layer normalization of section 7.6.9 over the COLS lanes of each row
4      DWCONV           depthwise convolution of an HWC image, then the ELEMENTWISE steps
====== ================ ==================================================================

ELEMENTWISE, SOFTMAX and LAYERNORM read ROWS rows of COLS values and write
rows of the same shape. Each row is processed in runs of 32 lanes, and lanes
past COLS enter as +0.0 and are written as zero. A tile is 32 rows by one
run of 32 lanes, and tiles run with rows outer. SOFTMAX and LAYERNORM work on
one run, so COLS is at most 32. With SCALE_EN the per-column scale is read
from ``PARAM_A_ADDR``, and with BIAS_EN the per-column bias from
``PARAM_B_ADDR``, both as FP32 vectors of COLS values. LAYERNORM reads gamma
from ``PARAM_A_ADDR`` and beta from ``PARAM_B_ADDR`` in the same way, and
takes ``eps`` from word 12. BIAS_EN, SCALE_EN, RELU and GELU are used only by
ELEMENTWISE and DWCONV. SOFTMAX and LAYERNORM ignore them, and their output
is quantized directly.

DWCONV convolves every channel of an image of IH × IW pixels with its own
KH × KW FP32 kernel, with stride, dilation and padding as in CONV, and
produces an image of OH × OW pixels with the formulas of section 6.5. The
channels are processed in lane groups of 32, one lane per channel, and lanes
past CHANNELS are written as zero. Output pixel ``(oy, ox)`` of channel
``c`` is the sum over the kernel positions of the input value at ``(iy,
ix)`` of section 6.5 times the weight, in the order and with the roundings
of section 7.6.10. Nothing is read for a padded position. The ELEMENTWISE
steps that word 1 enables follow, with per-channel scale and bias. Lanes
past CHANNELS enter the quantizer as +0.0, as lanes past N do in GEMM. A
DWCONV tile is 32 output pixels by one run of 32 channels, and tiles run
with pixels outer.

The following table gives the fields of words 1 to 15.

====== ======== ======================= ================================================
Word   Bits     Field                   Meaning
====== ======== ======================= ================================================
1      [3:0]    ``IN_FMT``              input format, 0 FP32, 2, 3 or 4 (section 7.2 codes)
1      [11:8]   ``OUT_FMT``             output format (section 7.2)
1      [13]     ``BIAS_EN``             add the FP32 bias of each column or channel
1      [14]     ``SCALE_EN``            multiply by the FP32 scale of each column or channel
1      [15]     ``RELU``                apply ReLU
1      [16]     ``GELU``                apply GELU
2      [15:0]   ``ROWS``                rows, or input rows IH for DWCONV
2      [31:16]  ``COLS``                columns, or input columns IW for DWCONV
3      [15:0]   ``CHANNELS``            channels (DWCONV only)
4      [31:0]   kernel                  KH, KW, strides and dilations as CONV word 4 (DWCONV only)
5      [31:0]   padding                 as CONV word 5 (DWCONV only)
6      [15:0]   ``IN_ADDR``             input, 16-byte units
6      [31:16]  ``IN_PITCH``            bytes between input rows, 16-byte units
7      [15:0]   ``OUT_ADDR``            output, 16-byte units
7      [31:16]  ``OUT_PITCH``           bytes between output rows (DWCONV: pixels), 16-byte units
8      [15:0]   ``IN_SCALE_ADDR``       input scales, 16-byte units
8      [31:16]  ``IN_SCALE_PITCH``      bytes between input scale blocks, 16-byte units
9      [15:0]   ``OUT_SCALE_ADDR``      output scales, 16-byte units
9      [31:16]  ``OUT_SCALE_PITCH``     bytes between output scale blocks, 16-byte units
10     [15:0]   ``PARAM_A_ADDR``        column scale or gamma, FP32, 16-byte units
10     [31:16]  ``PARAM_B_ADDR``        bias or beta, FP32, 16-byte units
11     [15:0]   ``W_ADDR``              DWCONV kernels, FP32, 16-byte units
11     [31:16]  ``IN_PIXEL_PITCH``      bytes between input pixels (DWCONV), 16-byte units
12     [31:0]   ``EPS``                 FP32 epsilon (LAYERNORM only)
====== ======== ======================= ================================================

Bits of words 1 to 12 that the table does not name are reserved, and so are
words 13 to 15. Fields that the subop does not use are ignored and not
checked.

An MX input (formats 2 to 4) carries one E8M0 scale per 32 columns, or per
32 channels for DWCONV, and each value enters the vector unit as
``RNE_f32(element × 2^(scale − 127))`` (section 7.4). A scale of 0xFF, or a
NaN element, gives NaN, and an E5M2 infinity gives an infinity. The input and
output rows have the layout of section 6.8, with row ``r`` at ``IN_ADDR×16 +
r × IN_PITCH×16``. Input scales and output scales are block-major as GEMM
output scales, so the scale of row ``r`` in column block ``j`` is at
``IN_SCALE_ADDR×16 + j × IN_SCALE_PITCH×16 + r``.

The DWCONV tensors are laid out as given in the following table, where CP
is CHANNELS rounded up to 32. The output pixel ``m = oy × OW + ox`` is
output row ``m``.

=================== ==========================================================================
Tensor              Byte address
=================== ==========================================================================
input element       ``IN_ADDR×16 + iy × IN_PITCH×16 + ix × IN_PIXEL_PITCH×16 + c × size``
input scale         ``IN_SCALE_ADDR×16 + q × IN_SCALE_PITCH×16 + iy × IW + ix`` for channel block ``q``
weight              ``W_ADDR×16 + ((ky × KW + kx) × CP + c) × 4``, FP32
=================== ==========================================================================

A VECTOR descriptor is malformed, with the detail code of section 6.9, when
any of the following holds:

* OPCODE: SUBOP is not 1 to 4.
* DIMENSION: ROWS or COLS is zero, COLS exceeds 32 for SOFTMAX or
  LAYERNORM, or, for DWCONV, any check of section 6.5 on IH, IW, CHANNELS
  (as OC), the kernel, the strides, the dilations and the padding fails,
  or OH × OW exceeds 65,535.
* FORMAT: IN_FMT is not 0, 2, 3 or 4, the output format is not supported, or
  RELU and GELU are both set in an ELEMENTWISE or DWCONV descriptor.
* SCALE_PITCH: with scales on the input, ``IN_SCALE_PITCH × 16`` is below
  ROWS rounded up to 32 (IH × IW for DWCONV). With scales on the output,
  ``OUT_SCALE_PITCH × 16`` is below the output rows rounded up to 32.
* PARTITION: a range leaves the partition. The ranges are the input and
  output rows with their padded runs, their scale runs, the parameter
  vectors of COLS (or CP) FP32 values rounded up to 128 bytes, and for
  DWCONV the KH × KW × CP × 4 bytes of kernels.

The row ranges cover exactly ROWS input and output rows (OH × OW output
rows for DWCONV), each of ``ceil(COLS/32)`` whole runs of 32 lanes (CP/32
runs for DWCONV). The DWCONV input range ends with the last run of pixel
``(IH − 1, IW − 1)``. The scale ranges hold one block of ROWS rounded up to
32 bytes per run for the other subops, IH × IW bytes per channel block for
DWCONV input, and output rows rounded up to 32 bytes per output block. The
parameter vectors are checked only where the subop reads them.

6.8 Tensor layout and tiles
---------------------------

An element row occupies ``K × size`` bytes, where the size is one byte for
INT8, E4M3 and E5M2 and half a byte for E2M1, packed as section 7.3 gives.
Row ``m`` of A starts at ``A_ADDR + m × A_PITCH × 16``. Row ``n`` of B (N×K)
starts at ``B_ADDR + n × B_PITCH × 16``, and row ``k`` of B (K×N) starts at
``B_ADDR + k × B_PITCH × 16``.

Scale tensors are block-major. With blocks of ``BS`` elements along K (32 for
E8M0, 16 for E4M3), the scale of row ``m`` of A in block ``b`` is the byte at
``A_SCALE_ADDR + b × A_SCALE_PITCH × 16 + m``, and the scale of row ``n`` of B
is at ``B_SCALE_ADDR + b × B_SCALE_PITCH × 16 + n``. K is padded with zero
elements up to a multiple of ``BS``, and the scales of the padded block are
read as stored.

The output is cut into tiles of 32 rows by 32 columns. Tile ``(i, j)`` covers
rows ``32i`` to ``32i + 31`` and columns ``32j`` to ``32j + 31``. Tiles are
produced with i outer and j inner. Each output row of a tile is written as a
whole run of ``32 × size`` bytes at ``OUT_ADDR + m × OUT_PITCH × 16 + 32j ×
size``, where the size is 4 bytes for FP32, one byte for INT8 and FP8 and
half a byte for E2M1. Lanes past N in a row are written as zero, and rows
past M are not written. The output pitch must therefore cover ``ceil(N/32) ×
32 × size`` bytes.

Output scales are block-major along N. For MX outputs (blocks of 32), the
scale of row ``m`` in column block ``j`` is the byte at ``OUT_SCALE_ADDR + j ×
A_SCALE_PITCH × 16 + m``. For output format 5 (blocks of 16), the scale of row
``m`` in column block ``h`` (16 columns) is at ``OUT_SCALE_ADDR + h ×
A_SCALE_PITCH × 16 + m``. Each tile writes the 32 scales of one column block as
two whole 16-byte words, also for rows past M, whose scales are written as
zero. For output format 5, each tile writes both of its 16-column blocks,
the second as zeros where it lies past N. VECTOR and ATTN tiles write their
output scales in the same way, with zeros for rows past their row count. The
scale pitch must therefore be at least M rounded up to 32.

A K range of one tile holds at most 512 elements and at most 256 array
cycles, so E2M1 tiles take 512 elements and INT8 and FP8 tiles take 256.
Tiles of one output block run in increasing K order. Every K range of a
block except its last holds the full 512 or 256 elements, and the last holds
the rest of K after padding. A tile streams four E2M1 elements or one INT8
or FP8 element per array cycle, so its array cycles are the elements of its
K range divided by 4 (E2M1) or 1. For example, a tile with K = 2048 in
MXFP4 takes four K ranges of 128 cycles, and one with K = 200 takes one of
56 cycles. The numerical result does not depend on the tiling (section 7).

6.9 Descriptor checks
---------------------

Every descriptor is checked before dispatch. A descriptor that fails a check
is a malformed-descriptor fault. Its detail code is reported in
``FAULT_ADDR_LO[7:0]`` and the descriptor index in ``FAULT_CAUSE``. When
several checks fail, the lowest detail code is reported. The following table
lists the checks.

============ ======= ==================================================================
Detail       Code    Check
============ ======= ==================================================================
OPCODE       1       opcode is 0 to 6, and the SUBOP of a VECTOR descriptor is 1 to 4
RESERVED     2       every reserved bit is zero
DIMENSION    3       ROW_BYTES, ROWS, PLANES, M, N, K are non-zero
FORMAT       4       the format pair, scale mode and output format are supported (section 7.2),
                     and ``COL_SCALE_EN`` is set only on INT8 inputs
ALIGN        5       scratchpad addresses and strides are multiples of 16
EVENT        6       (not reachable, event indices are 4 bits)
PARTITION    7       every scratchpad byte that the descriptor may touch is in the partition
SCALE_PITCH  8       scale pitches cover the padded runs (below)
OVERRUN      9       a doorbell overran the ring (section 5.5)
EVENT_OVF    10      a signal took an event count past 15
============ ======= ==================================================================

The partition check takes, for each scratchpad tensor of the descriptor, the
range from its first byte to its last byte and requires every granule that
the range touches to be in the context's mask and the range to end below
1 MiB. For a DMA descriptor the range starts at SPAD_ADDR and ends at
``SPAD_ADDR + (PLANES−1) × SPAD_PLANE_STRIDE + (ROWS−1) × SPAD_ROW_STRIDE +
ceil16(ROW_BYTES) − 1``. For a GEMM the ranges are the rows of A, B and C with
their pitches (C from row 0 to row M − 1, each row padded to whole runs of 32
lanes), the
scale runs of A, B and C with their padded runs of 32 bytes per block, and
the bias and column-scale vectors of ``ceil(N/32) × 128`` bytes where they
are used.

The scale pitch check requires ``A_SCALE_PITCH × 16`` to be at least M
rounded up to 32 when A has scales or the output has scales, and
``B_SCALE_PITCH × 16`` to be at least N rounded up to 32 when B has scales.

6.10 Faults
-----------

A fault stops only its context. On its first fault a context enters
FAULTED, records the syndrome in ``FAULT_CAUSE``, ``FAULT_ADDR_LO`` and
``FAULT_ADDR_HI`` and sets ``IRQ_STATUS.FAULT``. The syndrome registers hold
the fault one cycle after the fault unit records it, and ``IRQ_STATUS.FAULT``
and ``irq[c]`` follow one cycle later. The latency of a watchdog fault from
its expiry is given in section 6.11. Later faults of the context only set
OVERFLOW. Only a context reset leaves FAULTED.

The syndrome of each cause is given in the following table, with the cause
code in ``FAULT_CAUSE[3:0]``, the code of the reporting unit in
``FAULT_CAUSE[7:4]`` and the value of ``FAULT_ADDR``.

===== ============ ==================================================== ==== ==========================
Code  Cause        Source                                               Unit ``FAULT_ADDR``
===== ============ ==================================================== ==== ==========================
1     WINDOW       a burst outside the context's windows (section 6.3)  4    first byte of the burst
2     PARTITION    a scratchpad access outside the context's granules   5    byte address
3     MALFORMED    a descriptor check failed or a doorbell overran the  2    detail code (section 6.9)
                   ring
4     WATCHDOG     the context's watchdog expired (section 6.11)        3    zero
5     SLVERR       a memory response SLVERR                             4    first byte of the burst
                                                                             that the descriptor uses
6     DECERR       a memory response DECERR                             4    first byte of the burst
                                                                             that the descriptor uses
===== ============ ==================================================== ==== ==========================

The unit codes are 2 for the command processor, 3 for the scheduler, 4 for
the DMA engine and 5 for the scratchpad. Bursts of descriptor fetches are
reported like those of DMA descriptors. The descriptor index in
``FAULT_CAUSE[27:16]`` is the ring index of the descriptor that faulted, or
of the oldest descriptor not yet retired when the fault is not tied to one
descriptor, as for a watchdog fault.

At a fault the descriptor fetch of the context stops and ``HEAD`` keeps its
value, which lies past the faulting descriptor and at most at ``TAIL``. How
many of the descriptors rung behind the faulting one were fetched is free.

The context's tile in flight completes without writing its output. The DMA
engine drains the context's bursts. Read data still arriving for the context
is discarded, and its write bursts whose address was issued complete, so
memory may receive their data after the fault.

6.11 Scheduling
---------------

The array is granted one tile at a time. A ready high-priority context wins
over low-priority ones. Within a priority level, contexts share array cycles
by deficit round-robin with a quantum of ``WEIGHT × QUANTUM`` cycles. The
scheduler is work-conserving, and the turn never waits for a context that has
no tile to offer while another context of its level has one.

A context is charged every cycle in which the array is assigned to it, the
cycles that ``BUSY`` counts, so the shares follow ``BUSY``. Restore waits,
shadow chain and operand waits and stream bubbles are charged like streaming
cycles. Part of the charge is taken in advance. Each tile is charged its array
cycles (section 6.8) when it enters the stager, and the cycles assigned to
the context after that pay off the advance before anything else. An assigned
cycle with no advance left is charged in that cycle. A tile that is dropped
before it starts is credited back with the advance that is left, at most its
own array cycles. The credit of a context is the quanta it has received less
the cycles charged, which are its assigned cycles plus its advance not yet
paid off. The overhead of a tile is the number of its assigned cycles beyond
its array cycles.

The scheduler decides from three conditions of each context, given in the
following table. A context is eligible while it is enabled, not stopped by a
fault and not being cleared by a context reset, and every condition requires
it.

=========== ===================================================================
Condition   Holds in a cycle in which the eligible context
=========== ===================================================================
ready       has a tile presented by the command processor
            (``cmd_sched_tile_ready``): its running GEMM, CONV or ATTN job
            has a tile left, no tile of it is granted and not yet committed
            or dropped, and no PV tile of it waits for its P tile
with work   has a job in its compute queue or runs a GEMM, CONV or ATTN job
            (``cmd_sched_work``)
active      is ready, or has a tile granted and not yet committed or
            dropped, or has work and had a tile committed or dropped in this
            cycle or in one of the four cycles before it
=========== ===================================================================

Each level has at most one context that holds its turn. The holder is
granted a tile in a cycle in which it is ready, its credit is above zero,
its level wins, the stager's slot is free and no granted tile is on its way
to the slot. The charges of one turn therefore exceed the credit at its start
by less than one tile and the overhead of its last two tiles. The holder keeps the turn while it is active, belongs
to the level and has credit above zero. The scheduler sees the credit of the
current cycle and the activity and level of the cycle before. At the end of
the cycle in which it sees one of the three fail, the turn passes to the next
active context of the level in round-robin order after the holder, which
holds the turn from the next cycle and can be granted in it. A holder whose
activity ends in cycle ``t`` thus hands on the turn at the end of ``t + 1``,
and the new holder's grant can be issued in ``t + 2``
(``sched_cmd_grant_valid`` high in ``t + 3``).

A context adds its quantum to its credit when it receives the turn, limited to
two quanta, so a turn starts with ``min(credit + quantum, 2 × quantum)``. A
holder whose turn ends while it has work keeps its credit, and the kept credit
counts toward its next turn. A context that hands on the turn at the end of
cycle ``t`` has at most one quantum of credit from cycle ``t + 2``, more being
cut off. A context that is neither active nor with work in cycle ``t`` has no
credit above zero from cycle ``t + 2``, and keeps its debt. When no other
context of the level is active, a holder that is not active but has work and
credit keeps the turn and is granted again, with no new quantum, when it is
ready, unless another context of the level becomes active first. A holder
without work or credit in that case leaves the level without a holder until a
context becomes active. The turn moves on by one context per cycle while the
contexts that receive it have no credit. When no active context of the level
has credit, the scheduler adds quanta to all of them at once, as many whole
rounds as leave each without credit, in place of those rounds. A context whose
tile costs more than its quantum therefore takes one tile per turn and passes
a turn only when its debt has reached a whole quantum. After ``rst_n`` every
credit is zero, and the first turn of each level goes to its lowest-numbered
active context with a full quantum, also when the work is offered in the first
cycle after reset.

The scheduler is idle in a cycle in which the stager's slot is free
(``stg_sched_slot_free`` high and ``stg_sched_pending_valid`` low) and no
granted tile is on its way to it. A context may be granted when it is ready
and either it is high-priority and at the high level or no high-priority
context at the high level is active. The following table gives the bounds
that follow from these rules at the shipped eight contexts.

================================================== ==========
Bound                                              Value
================================================== ==========
Cycles after a commit or drop in which a context   4
with work stays active without being ready
Credit at the start of a turn                      2 quanta
                                                   at most
Idle scheduler cycles while some context may be    32
granted, from the first of them to the cycle of
``sched_cmd_grant_valid``, at most
Turns that each other context of the level starts  1
while a context stays ready, at most
================================================== ==========

A context that stays ready therefore waits at most one turn of every other
context of its level while its level wins. A turn is assigned the array for
at most two quanta, one tile and the overhead of its last two tiles. The
formal proof states the wait in
cycles for its sizes (verification document, section 8.2).

The array is assigned to a context while its tile streams or, with no tile
streaming, while its tile waits in the stager to start. Budget windows follow
one another from the first cycle after ``rst_n``, and a window ends with its
``HP_WINDOW``-th cycle. A high-priority context that has been assigned the
array for ``HP_BUDGET`` cycles or more in the current window competes at the
low level, with its credit, until the next window starts, so a backlogged
low-priority context always receives array cycles. The context competes at
the low level from the cycle after the assigned cycle that reaches its
budget, and a context reset starts its count again at zero. A ``HP_WINDOW``
of 0 turns the budget off.

Both registers apply to the window that is running when they change. A window
that has already lasted the new ``HP_WINDOW`` cycles ends at once, and a
context whose count has already reached the new ``HP_BUDGET`` competes at the
low level at once. Both take effect within the settings rule (section 8.1).

A context's partial accumulators are saved to its 4 KiB save area at
``SAVE_BASE`` when another context takes the array in the middle of an output
block, and restored when it resumes (section 8.6). The save area must not
overlap any tensor of the context's jobs. It holds the 32 rows of the block,
row ``r`` at ``128 × r``, as the raw FP32 accumulator bits (INT32 on the INT8
path) of all 32 lanes. The layout is the same for every job kind and output
format, the S block of an ATTN included.

A switch to a context whose block is restored costs array cycles when the
outgoing tile is short. The incoming tile is granted at the earliest one
cycle after the outgoing tile starts and frees the stager's slot. It passes
the command processor's tile path in five cycles and enters the stager one
cycle later, where its restore starts. The stager reads the save area on two
scratchpad lanes, shifts its rows into the shadow chain and waits out the
chain guard before the incoming tile's first wavefront. The outgoing tile
ends ``T`` cycles after its first wavefront, and the incoming tile's first
wavefront follows its end by at most

``C = max(0, 15 + W / 2 + L + R + G + D + B + F + S − T)``

with the terms of the following table. At the shipped sizes and with no
waits, ``C = 187 − T`` for an outgoing tile of ``T`` < 187 array cycles, so a
tile of 187 cycles or more hides the restore.

====== ======================================================== ========
Term   Meaning                                                  Value
====== ======================================================== ========
``T``  array cycles of the outgoing tile (section 6.8)          --
``W``  save area in 16-byte scratchpad words (32 rows × 8)      256
``L``  scratchpad read latency                                  4
``R``  array rows, one shift each                               32
``G``  guard cycles after a chain pass                          8
15     grant, tile path and slot (8), restore start (1), walker 15
       start (1), buffer full and pass start (3), first row out
       (2)
``D``  cycles by which the incoming tile's grant is later than  measured
       one cycle after the outgoing tile's start
``B``  cycles in which a restore read waits for its bank        measured
``F``  cycles in which the tile path's descriptor read waits    measured
       for a landing descriptor fetch beat
``S``  cycles by which the restore start waits for the          measured
       write-back of the incoming context's own save, from the
       cycle in which the incoming tile enters the stager to the
       cycle after the save's acknowledge
====== ======================================================== ========

The grant is late when the incoming context receives the turn only after
the slot frees, for example when the holder stays active for the four cycles
after its commit and then has no tile ready. With the incoming context ready
when the slot frees, ``D`` is at most the idle bound of the table above.
``B`` and ``F`` are counted over the cycles from the outgoing tile's first
wavefront to the incoming tile's first wavefront.
A cycle in which both restore lanes wait counts once. Fetch beats have no
ready, so a landing beat always takes the descriptor RAM from the tile path.
Each counted cycle delays the first wavefront by at most one cycle. A restore
never starts before the save of its own context has been written back (section
8.6), and at the earliest in the cycle after the write-back has written the
whole save, so a context that is granted soon after its own save waits for it,
which ``S`` counts. The bound assumes that the chain meets no other traffic
and that the tile's operands are in the stager when its restore is loaded.

The watchdog of a context counts cycles in which the context has work
outstanding, none of it waits for a grant (array turn, DMA arbitration, tag
limit or token bucket), and none of it completes. A context whose only
outstanding work is an event wait counts only when nothing else of it is in
flight. When the count reaches ``WDOG_LIMIT`` the context takes a watchdog
fault. The count returns to zero when work of the context completes or a
tile of it commits, holds while the context waits for a grant, and runs also
while ``WDOG_LIMIT`` is zero.

The expiry is the first cycle in which the count is at or above a non-zero
``WDOG_LIMIT``. A limit lowered below the count therefore expires as soon as
the scheduler uses the new value. The report then follows the expiry at fixed
distances, given in the following table for a context that is ACTIVE and has
``IRQ_ENABLE.FAULT`` set.

=========================================================== ====================
Event                                                       Cycles after expiry
=========================================================== ====================
Fault reaches the fault unit and is recorded                2
``FAULT_CAUSE``, ``FAULT_ADDR_LO`` and ``FAULT_ADDR_HI``    3
hold the syndrome
``IRQ_STATUS.FAULT`` set and ``irq[c]`` high                4
=========================================================== ====================

When several contexts expire in the same cycle, their reports leave the
scheduler one per cycle in round-robin order, so the last of eight is
recorded seven cycles later than the table gives. After a ``WDOG_LIMIT``
write that puts the limit at or below the count, ``irq[c]`` rises at most
12 cycles after the write response, 8 for the settings rule (section 8.1)
and 4 from the expiry.

The counters of section 5.3 count as given in the following table. The busy
counts of all contexts together grow by at most one per cycle, and ``BUSY``
is at least the array cycles (section 6.8) of the tiles that the context has
started.

============== ==============================================================
Counter        Counts
============== ==============================================================
``BUSY``       cycles in which the array is assigned to the context, restore
               waits and bubbles included
``STALL``      cycles in which the context has a tile ready to issue and the
               array is not assigned to it, whether another context holds the
               array or the array is idle
``RD_BYTES``   for every read beat that the context accepts, the bytes of the
               beat that its descriptor fetch or DMA_LOAD uses
``WR_BYTES``   for every write beat that the context sends, the bytes with
               their strobe set
============== ==============================================================

6.12 Memory bandwidth
---------------------

Each context has a token bucket of ``TB_DEPTH`` bytes, which starts full and
gains ``TB_RATE`` / 256 bytes per cycle up to its depth. A ``TB_RATE`` of zero
leaves the context unlimited. Every burst of the context takes tokens, reads
and writes alike and descriptor fetches included. A burst may issue when the
bucket is not negative, and its length (beats × 64 bytes) is subtracted when
its address is issued. Over any interval of T cycles a limited context
therefore issues at most ``TB_DEPTH + T × TB_RATE / 256 + 1,024`` bytes, and
a context whose bursts wait for nothing but tokens issues at least
``T × TB_RATE / 256 − TB_DEPTH − 1,024`` bytes.

A burst that waits for tokens holds up only the later bursts of its own
context. Write addresses of other contexts pass it, and the write data
follows the order of the write addresses. A store enters one of the four
write buffers only while at most one buffer holds a store of its own context
whose write address has not issued. It enters beside such a store only while
no context has two buffered stores without a write address and, in the
cycle before, no buffered store without a write address belonged to a
limited context whose bucket was negative. A store of a limited context also enters only
while its bucket covers the stores of its context that hold a buffer without
a write address, and while at most two buffers hold such stores of limited
contexts, so one buffer is always left to the stores of unlimited contexts.

While any high-priority context is enabled, the bursts of all low-priority
contexts together, descriptor fetches included, have at most
``LP_READ_TAGS`` reads and ``LP_WRITE_TAGS`` writes open. A read counts from
its address until its last beat or later, and a write from its address until
its response or later, so the low-priority reads and writes open on the
memory port never exceed these numbers. A read whose last scratchpad word
is completed by the next burst of its row keeps its tag until that burst's
first beat, but no longer counts against ``LP_READ_TAGS``. Two read tags are
kept for high-priority contexts alone. A write burst takes its tag when it
enters one of the four write buffers, before its data is read, and the
limit is applied when its write address is issued. A low-priority write
address waits until fewer than ``LP_WRITE_TAGS`` low-priority writes are
open, and the write addresses of high-priority contexts pass it. Every write
address issued after a new ``LP_WRITE_TAGS`` takes effect follows the new
value, so after the value is lowered no low-priority write address issues
until enough open writes have had their responses.

A low-priority store enters a write buffer only while the low-priority
stores that hold a tag, less those in a buffer whose context's bucket is
negative, are fewer than ``LP_WRITE_TAGS``, so a store that waits for tokens
never keeps the store of another context out. It also enters only while at
most two buffers hold low-priority stores without a write address, and a
store of a limited low-priority context only while at most one of them is
limited. One buffer is therefore always left to high-priority stores, also
when ``LP_WRITE_TAGS`` is lowered to zero with low-priority stores buffered.
After ``HIGH_PRIO`` of a context changes, its stores of the new class may
issue their write addresses before its older stores of the old class.

6.13 Epilogue timing
--------------------

The vector unit takes one row per cycle for the column scale, bias and ReLU.
A row with GELU, a SOFTMAX or LAYERNORM row and an attention row take eight
cycles each, so an epilogue takes at most 256 cycles per block of 32 rows.
The following table gives the latency of a row from the array, from the
cycle in which the vector unit takes it to the cycle in which it presents
the row to the quantizer. A row has this latency when it is taken while the
vector unit holds no other row or tile, no stage waits for a scratchpad read
or for the quantizer, and the row before it took the same path (the array
epilogue for GEMM and CONV rows, the attention epilogue for ATTN rows). A
row that follows a row of the other path may take up to two cycles more,
while the output of the unit turns from one path to the other. No row takes
less than its latency.

=================================== ========
Row                                 Cycles
=================================== ========
GEMM or CONV, scale, bias and ReLU  22
GEMM or CONV with GELU              95
ATTN, S tile                        85
ATTN, PV tile and last PV tile      85
=================================== ========

A PV or LAST row passes as many pipeline stages as an S row, so an attention
row of any tile and context may enter right after any other, and rows leave
in the order they were taken. No attention row waits for the rows ahead of it
to leave.

.. include:: numerics.rst


8. Ordering and concurrent requests
===================================

Requests of one context are ordered by the rules of section 6.2, and
requests of different contexts never share scratchpad bytes, because their
partitions are disjoint. This section gives the outcome wherever requests can
still meet on one register, address or resource. Where it says that the
order is free, either order can occur, and a test must accept both.

8.1 Host registers
------------------

A read and a write in the same cycle are handled as in section 2.2, so the
read returns the new value. The outcome of a register write that meets
activity of its context is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Request
     - Outcome
   * - Isolation register write while the context is enabled
     - SLVERR, no change (section 5.2)
   * - ``ENABLE`` cleared while BUSY
     - SLVERR, no change (section 5.2)
   * - Ring or ``SAVE_BASE`` write while the ring is not idle
     - SLVERR, no change (section 5.3)
   * - WEIGHT, ``WDOG_LIMIT``, ``TB_RATE``, ``TB_DEPTH``, ``HP_BUDGET`` or a global register
     - Accepted. Every decision from the eighth cycle after the write response on uses the new value. The order is free for decisions before that.
   * - Context-page write other than ``IRQ_STATUS`` while RESETTING
     - SLVERR, no change (section 3.2)
   * - ``IRQ_STATUS`` clear and a new set in the same cycle
     - The bit stays set (section 5.3)

8.2 Doorbells
-------------

A doorbell may be written at any time, also while a fetch of the same
context is outstanding or while the ring wraps. An accepted tail is never
behind ``HEAD`` (section 5.5), so a burst in flight is neither repeated nor
cut short, and the next burst starts at ``HEAD``. Two doorbells of one
context are handled in the order of their write responses, and the later
value is the tail. A doorbell in the first cycle after a context reset
completes is accepted normally (section 3.2). Section 5.5 gives the outcome
of each doorbell value and context state.

8.3 Events
----------

A wait tests the event count before the signal of the same cycle. A signal
and a wait of the same event in the same cycle leave the count unchanged,
and the signal is then never an EVENT_OVF fault, also at a count of 15.
Signals of one context are applied one per cycle.

8.4 Faults
----------

A fault changes nothing outside its own context. Bursts of other contexts
that are in flight when a context faults complete normally, each response
returns to the context that owns its tag, and no output bit of another
context changes. Faults of different contexts in the same cycle are recorded
each in its own context. Several first faults of one context in the same
cycle record the one with the lowest unit code and set OVERFLOW. A fault
while the context is RESETTING, DISABLED or SCRUBBING is not recorded.
Section 6.10 gives what happens to the faulting context's own work in
flight.

8.5 Context reset with work in flight
-------------------------------------

A context reset drains the work that the context has in flight as section
3.2 gives. A reset request in the same cycle as a fault of the context wins,
and the fault is not recorded. A further reset request while the context is
RESETTING restarts the wait for the drain and has no other effect.

8.6 Preemption
--------------

A context can lose the array at any tile boundary. The route of the outgoing
output block is decided only by whether its last tile carried the final K
range. A block whose last tile carried it goes to the epilogue, and a block
whose last tile did not is saved to the save area. The time of the
preemption request plays no part. A preemption that arrives in the cycle a
job's last tile ends therefore finds no partial block, saves nothing, and
the job completes normally.

The choice of the next tile commits one cycle before its first operand
wavefront leaves the stager. ``stg_all_commit_valid`` is high in the cycle
before that wavefront is on ``stg_arr_a[0]``. A high-priority request that arrives before that replaces the pending tile.
When that tile needed a restore, the restore is abandoned and the save area
is left intact. The replaced tile is not committed, so it is issued again at
the next grant of its context, and its restore starts again from the save
area. A context whose save has not yet been written back is not eligible for
a restore, so a restore never reads a save area ahead of its save.

8.7 Scratchpad and memory data
------------------------------

Where requests meet on the same bytes without a fence or an event between
them, the outcome is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests on the same bytes
     - Outcome
   * - Two DMA loads of one context writing the same scratchpad bytes, or two stores writing the same memory bytes
     - Free. Each byte holds the value of one of the writes. A descriptor of the DMA queue starts after the one before it, but their bursts overlap and return in any order.
   * - A DMA load and a later store of the same scratchpad bytes
     - Free. The store reads the old or the new bytes.
   * - A compute job and a DMA descriptor
     - Free. A fence or an event is required (section 6.2).
   * - Two compute jobs, the later one reading the output of the earlier one
     - Ordered. The later job waits (section 6.2).
   * - Stores of two contexts to the same memory bytes
     - Free. Windows of different contexts may overlap.
   * - Two rows of one DMA descriptor on the same bytes
     - Free (section 6.3).

A bank performs one whole-word access per cycle, so a read of a word that is
also being written returns either the whole old or the whole new word.

8.8 Scratchpad bank conflicts
-----------------------------

Each bank serves one word per cycle. When several lanes request one bank in
the same cycle, the bank grants in the following order:

1. requests that have waited 8 cycles or more (aged), in rotating order among
   themselves,
2. requests of high-priority contexts,
3. all other requests.

Within a class the lanes are taken in a fixed order, which is operand stager,
write-back, vector unit, DMA reads, DMA writes and, last, the scrub of a newly
enabled context. A request waits at most 8 + K − 1 cycles when K lanes
contend for one bank, because it ages after 8 cycles and then waits behind
at most K − 1 other aged requests. Arbitration changes timing only. A result
never depends on the grant order, except where the order is free under
section 8.7.

A request that fails its granule check is arbitrated like any other and
waits for its bank in the same order. When it is granted, the bank performs
no access, a read returns a zero word after the read latency, and the
partition fault of its context is raised (section 6.10).
