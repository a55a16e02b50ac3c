=====================================
Scioto-NPU Microarchitecture
=====================================

1. Overview
===========

Scioto-NPU is one synchronous block, ``scn_npu_top``, on the clock ``clk``
with the active-low asynchronous reset ``rst_n``. The release of ``rst_n`` is
synchronized inside the top by ``scn_rst_sync``, and every unit sees the
synchronized reset. The target clock is 400 MHz on ASAP7 at the slow corner.
Every pipeline stage holds at most one 32-bit add or one 16×16 multiply.

Data moves in one loop. The DMA engine copies tensors between system memory
and the scratchpad. The operand stager streams operands from the scratchpad
into the 32×32 output-stationary array. Finished output blocks leave the array
one row of 32 values per cycle, pass the vector unit and the quantizer, and are
written back to the scratchpad by the write-back stage. A later DMA descriptor
stores them to memory. Every compute job reads and writes scratchpad tensors
only.

The block is built from eleven units and a common library. The following
table lists them with their top modules.

=== ===================== ====================== ==========================================
#   Unit                  Top module             Directory
=== ===================== ====================== ==========================================
1   Host interface        ``scn_host_if``        ``rtl/host_if``
2   Command processor     ``scn_cmd_proc``       ``rtl/cmd_proc``
3   Context scheduler     ``scn_ctx_sched``      ``rtl/ctx_sched``
4   DMA engine            ``scn_dma``            ``rtl/dma``
5   Scratchpad            ``scn_spad``           ``rtl/spad``
6   Operand stager        ``scn_operand_stager`` ``rtl/operand_stager``
7   Matrix array          ``scn_mac_array``      ``rtl/mac_array``
8   Block accumulator     ``scn_block_acc``      ``rtl/mac_array``
9   Vector unit           ``scn_vector``         ``rtl/vector``
10  Quantizer, write-back ``scn_quantizer``      ``rtl/quantizer``
11  Fault and counters    ``scn_fault_ctr``      ``rtl/fault_ctr``
--  Common library        ``scn_pkg`` and others ``rtl/common``
=== ===================== ====================== ==========================================

Shared widths, encodings and the structs that cross unit boundaries are
defined once in ``scn_pkg``. Array rows and columns, vector lanes, banks and
bank depth, and the contexts of the host interface and the fault unit, are
parameters of their units, fixed by ``scn_pkg`` for the shipped top and
reduced only for layout runs.

2. Unit boundaries
==================

2.1 Conventions
---------------

Signals between units are named ``source_destination_meaning``. A stream
uses ``_valid``, ``_ready`` and a payload, and the payload is held stable
while ``_valid`` is asserted and ``_ready`` is low. A signal without
``_ready`` is a pulse or a level that the destination takes every cycle.
Per-context vectors are indexed by context number. Every output of a unit is
driven from a flop unless the table says otherwise, so no combinational path
crosses two units.

Context state is controlled by the fault unit through the three per-context
signals of the following table, which every unit with per-context state
receives.

======================== ==========================================================
Signal                   Meaning
======================== ==========================================================
``fault_all_stop[c]``    asserted while context ``c`` is disabled, scrubbing,
                         faulted or resetting. A unit issues no new work for a
                         stopped context and drains what it has in flight.
``fault_all_epoch[c]``   the context's current epoch. Work is tagged with the
                         epoch at issue, and the write-back, the scheduler and
                         the DMA engine drop work whose epoch differs from the
                         current one.
``fault_all_clear[c]``   one-cycle pulse at the end of a context reset. A unit
                         returns its per-context state to the reset value.
======================== ==========================================================

Each unit reports ``<unit>_fault_busy[c]`` while it holds anything of
context ``c``. A context reset completes only when every busy bit of the
context is low.

Faults are reported on one port per source unit, ``<unit>_fault_valid`` and
``<unit>_fault`` of type ``scn_fault_t``. A port carries at most one fault per
cycle and is always accepted. A unit with several faults in one cycle queues
them itself.

2.2 Host interface
------------------

The host interface holds every configuration register and passes it to the
other units as structs. The following table lists its unit-side ports.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``host_all_ctx_cfg[c]``         out   ``scn_ctx_cfg_t``            context configuration (interface specification, section 5)
``host_all_glb_cfg``            out   ``scn_glb_cfg_t``            global configuration
``host_cmd_doorbell_valid``     out   1                            doorbell write accepted
``host_cmd_doorbell_ctx``       out   ``CtxW``                     context of the doorbell
``host_cmd_doorbell_tail``      out   ``RingPtrW``                 written tail pointer
``host_cmd_ring_reset[c]``      out   1                            pulse, ring base or size written
``host_fault_reset_req[c]``     out   1                            pulse, context reset requested
``cmd_host_tail[c]``            in    ``RingPtrW``                 tail pointer for readback
``cmd_host_head[c]``            in    ``RingPtrW``                 fetch pointer for readback
``cmd_host_retire[c]``          in    ``RingPtrW``                 retire pointer for readback
``cmd_host_done_irq[c]``        in    1                            pulse, a descriptor with the interrupt bit retired
``fault_host_state[c]``         in    ``scn_ctx_state_e``          context state
``fault_host_busy[c]``          in    1                            something of the context is in flight
``fault_host_irq[c]``           in    1                            pulse, first fault recorded
``host_fault_rd_valid``         out   1                            pulse, read of a syndrome or counter word
``host_fault_rd_ctx``           out   ``CtxW``                     context of the read
``host_fault_rd_word``          out   ``FaultWordW``               word of the read, its context-page offset over 4
``fault_host_rd_valid``         in    1                            pulse, answer of the read
``fault_host_rd_data``          in    32                           word read
=============================== ===== ============================ ==================================================

The syndrome and the four 48-bit counters of every context stay in the
fault unit and are read one 32-bit word at a time through an addressed port.
A request names the context and the word by its offset in the context page
(``FAULT_CAUSE`` 12, ``FAULT_ADDR_LO`` 13, ``FAULT_ADDR_HI`` 14, ``BUSY_LO``
16 to ``WR_BYTES_HI`` 23, constants of ``scn_host_if_pkg``). A read of the
manager-page counters at 0x800 + c × 0x20 sends the same words. The fault
unit registers the request, selects the word from the registers of the next
cycle and answers from a register ``FaultReadLatency`` (2) cycles after the
request. It takes a request in every cycle, and the host interface keeps at
most one open. Because no word is latched, the two halves of a counter are
read at different times, and software follows the HI, LO, HI rule of the
interface specification (section 5.3). The request and the answer take 42
pins, where parallel buses of the syndromes, overflow bits and counters of
eight contexts would take 2,112.

The per-context state, busy flag and fault interrupt pulse stay parallel.
The host interface reads them every cycle, for ``STATUS``, ``CTX_STATUS``,
the interrupt lines and the write checks, and together they are five bits
per context. The fault unit receives only the ``ENABLE`` bit and the
granule mask of each context (``host_fault_enable[c]`` and
``host_fault_granule_mask[c]``, taken from ``host_all_ctx_cfg`` in the top),
because it watches every enable for a rising edge and copies the mask of the
context whose scrub starts in the same cycle.

Both units take a context count ``NUM_CTX`` (default ``NumCtx``) that sets
the number of per-context ports and registers, so a layout build can shrink
them. Context numbers keep ``CtxW`` bits. A host interface built with fewer
contexts answers the pages and manager blocks of the missing contexts with
DECERR.

2.3 Command processor
---------------------

The command processor fetches descriptors through the DMA engine, checks
them, keeps the per-context queues and events, and generates tiles. The
following table lists its ports to the DMA engine, the scheduler, the stager
and the write-back.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``cmd_dma_fetch_valid/ready``   out   stream                       descriptor fetch burst request
``cmd_dma_fetch``               out   ``scn_fetch_req_t``          context, address, beats (1 to 16)
``dma_cmd_fetch_valid``         in    1                            one fetched descriptor (one 64-byte beat)
``dma_cmd_fetch``               in    ``scn_fetch_rsp_t``          context, data, last beat, error
``cmd_dma_job_valid/ready``     out   stream                       DMA_LOAD or DMA_STORE job
``cmd_dma_job``                 out   ``scn_dma_cmd_t``            job
``dma_cmd_slot_free[c]``        in    1                            the engine can take a job of context ``c``
``dma_cmd_done_valid``          in    1                            pulse, every burst of a job has completed
``dma_cmd_done``                in    ``scn_dma_done_t``           context and descriptor index
``cmd_sched_tile_ready[c]``     out   1                            a tile of context ``c`` can be issued
``cmd_sched_work[c]``           out   1                            context ``c`` has a GEMM, CONV or ATTN job running or a job queued
``sched_cmd_grant_valid``       in    1                            pulse, issue one tile
``sched_cmd_grant_ctx``         in    ``CtxW``                     context to issue
``cmd_stg_tile_valid/ready``    out   stream                       tile command
``cmd_stg_tile``                out   ``scn_tile_cmd_t``           tile
``stg_all_commit_valid``        in    1                            pulse, the pending tile committed
``stg_all_commit_ctx``          in    ``CtxW``                     its context
``stg_all_cancel_valid``        in    1                            pulse, the pending tile was dropped
``stg_all_cancel_ctx``          in    ``CtxW``                     its context
``quant_cmd_blk_done_valid``    in    1                            pulse, an output block is written back
``quant_cmd_blk_done``          in    ``scn_blk_info_t``           its description
``cmd_vec_job_valid/ready``     out   stream                       VECTOR tile for the vector unit
``cmd_vec_job``                 out   ``scn_vec_cmd_t``            tile
``cmd_sched_wd_count[c]``       out   1                            the watchdog of ``c`` may count this cycle
``cmd_sched_progress[c]``       out   1                            pulse, work of ``c`` completed or committed
``cmd_sched_retire_idx[c]``     out   ``RingIdxW``                 ring index of the oldest unretired descriptor
``cmd_sched_tile_valid``        out   1                            pulse, the stager took a tile one cycle before
``cmd_sched_tile_ctx``          out   ``CtxW``                     its context
``cmd_sched_tile_cycles``       out   ``TileCyclesW``              its array cycles (8 or 32 per 32-element span)
=============================== ===== ============================ ==================================================

Fetch responses have no ready. The command processor requests a burst only
when it has a free descriptor slot for every beat. The DMA engine delivers no
beat of a stopped context, the last beat included, so the command processor
stops waiting for an outstanding fetch when ``fault_all_stop`` of its context
rises. Until the burst has drained, the engine's own busy bit holds the
context reset, and a request still waiting for ``cmd_dma_fetch_ready`` keeps
the command processor busy.

A tile command does not change job state. The job state of a context
advances when the stager reports the commit of its tile. A cancelled tile is issued again at the next grant of
its context. The scheduler grants a tile only while the stager's pending slot
is empty, so each context has at most one uncommitted tile.

CONV, ATTN and VECTOR jobs reuse these ports. A CONV tile sets ``conv`` in
``scn_tile_cmd_t``, and the stager forms A from the HWC image with the
window geometry ``geom`` (``scn_conv_geom_t``) and the K start ``ky_first``,
``kx_first`` and ``c_first``. ``a_addr`` then points at channel 0 of the
group in pixel (0, 0), and ``a_scale_addr`` at the first scale plane of the
group. B is the weight block of the group as in GEMM. Every output block of
an ATTN job carries ``scn_attn_info_t`` in its description, and its epilogue
operation (``EPI_ATTN_S``, ``EPI_ATTN_PV`` or ``EPI_ATTN_LAST``) selects the
softmax step or the output update in the vector unit. The PV tile reads P
from the scratch area as an ordinary MXFP8 E4M3 A operand and V as a K×N B
operand. VECTOR tiles bypass the scheduler and the array. They go straight to
the vector unit, which takes rows from the drain buffer first, and complete
through ``quant_cmd_blk_done`` like array blocks.

The fields of a tile that the interface specification leaves to the design
are set as given in the following table. Addresses are byte addresses, and
``g``, ``m0``, ``n0``, ``k0``, ``t`` and ``j`` are the group, the first row,
column and K element of the tile, the key tile and the 32-column run of D.

=============================== ===================================================================
Tile                            Fields
=============================== ===================================================================
CONV                            ``a_pitch16`` = IN_PIXEL_PITCH, ``geom.row_pitch16`` = IN_ROW_PITCH,
                                ``b_addr`` = weight row ``g × OCP + n0`` at element ``k0``,
                                ``b_scale_addr`` at block ``k0 / BS`` and row ``g × OCP + n0``
ATTN S                          A = Q rows ``m0`` at ``k0``, B = K rows ``32t`` at ``k0`` (N×K),
                                P written as MXFP8 E4M3 at the scratch area with pitch 2 and its
                                scales at scratch + 0x400, ``n_valid`` = ``keys_valid`` = L
ATTN PV                         A = P at the scratch area (pitch 2, scales at + 0x400), B = V rows
                                ``32t`` at column ``32j`` (K×N), ``k_len`` = L in one K range.
                                ``EPI_ATTN_PV`` writes FP32 to ``o_addr`` with ``o_pitch16`` = D/4,
                                and ``EPI_ATTN_LAST`` writes OUT_FMT to the output
VECTOR                          ``in_addr`` at row ``m0`` and lane ``n0``. DWCONV has ``in_addr``
                                at lane ``n0`` of pixel (0, 0), ``geom`` for output pixel ``m0``,
                                ``w_addr`` = W_ADDR + 4 × ``n0`` and ``channel_pitch`` = CP, which
                                are zero for the other subops
=============================== ===================================================================

The dispatch compares the input ranges of a compute job with the output
ranges of the earlier compute jobs of its context that have not completed,
with the ranges of the interface specification (section 6.2). It takes them
from the records of the partition check.

2.4 Context scheduler
---------------------

The scheduler chooses the context of the next tile, charges array cycles and
runs the watchdogs. The following table lists its ports besides those above.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``stg_sched_slot_free``         in    1                            the stager's pending slot is empty
``stg_sched_pending_valid``     in    1                            an uncommitted tile is pending
``stg_sched_pending_ctx``       in    ``CtxW``                     its context
``stg_sched_owner_valid``       in    1                            the array is assigned this cycle
``stg_sched_owner_ctx``         in    ``CtxW``                     the context it is assigned to
``sched_stg_cancel``            out   1                            pulse, drop the pending tile if uncommitted
``dma_sched_wait[c]``           in    1                            DMA work of ``c`` waits for a grant
``sched_fault_busy_inc[c]``     out   1                            count one busy cycle
``sched_fault_stall_inc[c]``    out   1                            count one stall cycle
=============================== ===== ============================ ==================================================

2.5 DMA engine
--------------

The DMA engine owns the AXI4 master port. Besides the command processor
ports it has scratchpad lanes, byte counters and the wait flags for the
watchdog. The following table lists them.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``dma_spad_rd_*[DmaRdLanes]``   out   lane                         scratchpad read lanes (store data)
``dma_spad_wr_*[DmaWrLanes]``   out   lane                         scratchpad write lanes (load data)
``dma_fault_read_bytes_valid``  out   1                            bytes of a read beat accepted
``dma_fault_read_bytes_ctx``    out   ``CtxW``                     its context
``dma_fault_read_bytes``        out   7                            byte count (1 to 64)
``dma_fault_write_bytes_*``     out   as above                     bytes of a write beat sent
=============================== ===== ============================ ==================================================

2.6 Scratchpad lanes
--------------------

Every requester reaches the scratchpad through lanes. A lane carries one word
request per cycle. The following table lists the signals of one lane, where
``x`` is the requester.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``x_spad_req_valid``            out   1                            request
``x_spad_req``                  out   ``scn_spad_req_t``           context, class, write, word address, data
``spad_x_req_ready``            in    1                            request granted this cycle
``spad_x_rdata_valid``          in    1                            read data of the grant ``SpadRdLatency`` ago
``spad_x_rdata``                in    ``SpadWordBits``             read data, zero for a failed check
=============================== ===== ============================ ==================================================

A request is held until its ready, and the ready answers the request of the
same cycle. A requester must therefore never form its valid or request from
the ready. Read data returns exactly ``SpadRdLatency`` (4) cycles after the
grant, in grant order per lane, so requesters need no tags. The lane groups
are ``stg`` (``StgRdLanes`` read lanes), ``wb`` (``WbWrLanes`` write lanes),
``vec`` (``VecRdLanes`` read lanes), ``dma_rd`` and ``dma_wr``.

The scratchpad reports a failed granule check on ``spad_fault_valid`` and
``spad_fault``. A lane request carries no descriptor index, so the report
holds the ring index of the oldest unretired descriptor of its context,
taken from the input ``cmd_spad_retire_idx[c]`` (``RingIdxW``, driven by
``cmd_sched_retire_idx``) in the cycle the report is registered. The
scratchpad also takes a scrub request from the fault unit
(``fault_spad_scrub_valid``, ``fault_spad_scrub_ctx``,
``fault_spad_scrub_mask``) and answers with the pulse
``spad_fault_scrub_done``. A write of a context whose ``fault_all_stop`` is
asserted is granted but not performed, so work that a unit drains after a
reset or fault never changes the partition.

2.7 Compute path
----------------

The stager drives the array edge and the restore chain, and the array drives
the output path. The following table lists these ports.

=============================== ===== ============================ ==================================================
Signal                          Dir   Type                         Meaning
=============================== ===== ============================ ==================================================
``stg_arr_a[r]``                out   ``scn_a_lane_t``             operand A lane of array row ``r``
``stg_arr_b[n]``                out   ``scn_b_lane_t``             operand B lane of array column ``n``
``stg_arr_blk_valid``           out   1                            the outgoing block's description is valid
``stg_arr_blk``                 out   ``scn_blk_info_t``           description of the block that the boundary ends
``arr_stg_chain_ready``         in    1                            the shadow chain can take an exchange
``stg_arr_restore_valid``       out   1                            one restore row for the chain
``stg_arr_restore_row``         out   32 × ``Fp32W``               restore row
``arr_stg_restore_ready``       in    1                            the chain takes the restore row
``arr_vec_row_valid/ready``     out   stream                       finished row to the epilogue
``arr_vec_row``                 out   ``scn_acc_row_t``            row with its block description
``arr_quant_save_valid/ready``  out   stream                       partial row to the save path
``arr_quant_save``              out   ``scn_acc_row_t``            raw accumulator row
``vec_quant_row_valid/ready``   out   stream                       epilogue output row
``vec_quant_row``               out   ``scn_acc_row_t``            FP32 row
``vec_quant_values``            out   4 × ``Fp32W``                row values of an ``EPI_ATTN_S`` row, zero otherwise
``quant_stg_save_ack_valid``    out   1                            pulse, a save block is written
``quant_stg_save_ack_ctx``      out   ``CtxW``                     its context
=============================== ===== ============================ ==================================================

The first operand wavefront of every output block carries ``boundary``, and
so does a flush wavefront (``valid`` low) that the stager sends when a block's
final K tile has entered and no next tile is committed. ``stg_arr_blk`` is
presented with the boundary wavefront and describes the block that the
boundary ends, with ``save`` set when its last tile did not carry the final K
range. A save description names the context's save area, 32 rows of 32 lanes
and output format FP32, whatever the job's own output format, so the
write-back stores the raw accumulator bits. An ATTN S block would otherwise be
packed as E4M3 P values and could not be restored.

3. Pipelines and storage
========================

3.1 Control path
----------------

The host interface registers every AXI4-Lite channel and applies one write
or read at a time. A write is followed by four idle cycles before the next
access, so the reactions of other units (zeroed ring pointers, a new state)
are visible to the next read. A read of its own registers is sampled in one
cycle and answered in the next. A read of a syndrome or counter word sends a
request to the fault unit in the cycle after sampling and takes the answer
two cycles later, so it holds the read response three cycles longer, and a
write waits until the read data is in. The interface specification (section
2.2) gives the resulting read timing at the port.

The command processor fetches descriptors in bursts of at most eight beats
per context, one burst outstanding per
context, into a descriptor RAM of 64 entries of 512 bits. Checks run in a
pipeline of thirteen stages with the range multiplies split into 16×16
steps. The output size of a window is found there by long division over the
stride in nine and eight five-bit steps over two stages, so no stage divides.
The same pipeline, run again when a compute job reaches the head of its
queue, gives the job's shape and the quotients that step its tiles. The
output pixel of a row tile moves by 32 div OW and 32 mod OW, and the K start
of a CONV tile moves by one K range over the channel pitch and the kernel
width. The step itself is a compare with two adds side by side.

The tile generator is shared by the eight contexts. It takes a scheduler
grant in its own cycle, reads the descriptor and builds the tile in three
stages of one add or one 16×16 product, so a tile command follows its grant
after five cycles. An array tile and a VECTOR tile can be in its stages at
once, each with its output register reserved from selection on, so neither
waits for the other. The job state of a context advances at the commit of
its tile (array) or the handshake of its VECTOR tile. The first PV tile of
a key tile is held, with ``cmd_sched_tile_ready`` low, until
``quant_cmd_blk_done`` reports the ``EPI_ATTN_S`` block of the same job.

The scheduler keeps a credit per context, a reservation per context, a
budget counter per high-priority context and a watchdog counter per context.
The tile cost pulse arrives in the same cycle as the tile shows in the
stager's pending slot, which is before the slot can free for the next grant.
It takes the tile's array cycles off the credit and adds them to the
reservation. Every cycle in which the array is assigned to the context
takes one cycle off the reservation, or off the credit when the reservation
is zero, so assigned cycles past a tile's own (restore waits, bubbles) are
charged and the credit follows the busy cycles. Such a cycle that meets a
turn start or round skip of its context is owed in a four-bit count, and
all owed cycles are charged in the next cycle without either. A quantum or
skip of one cycle would otherwise be taken away in the cycle that adds it,
and a context whose last tile drains would never reach credit. A cancel
gives back what is left of the dropped tile's cycles, which is the newest
part of the reservation. The credit is a register of its own, so turns and
grants compare it without a subtract, and one three-input add per context
updates it from the cost, the refund and the quantum or round skip of its
turn. The reservation holds at most the streaming tile and the pending one,
512 cycles, in ten bits. The two levels take activity, work, level
membership and clear from registers, one cycle late, so that no unit input
starts a path through the round skip into the credits. The grant and the
high-priority replacement still use the current readiness and level. A
context with work stays active for four cycles after a commit or cancel,
because the command processor raises its tile-ready again only after its job
state has advanced. The command processor reports work
(``cmd_sched_work``) from its compute queue and running job, so a context
whose last job has ended stays active only in the cycle of its last commit.
The credit of a context off the turn is cut to one quantum, which bounds the
kept credit without a compare in the turn start.

3.2 Memory path
---------------

The DMA engine has one 3-D walker and burst queue per context. Bursts are
cut at 1 KiB memory boundaries. Read beats are steered by their ID to the
tag table, rotated to 16-byte words and written on four scratchpad lanes.
Words that span two bursts wait in a carry and seam table of 32 entries.
Store data is read into one of four 16-beat write buffers before the AW is
sent. The AW is taken from the oldest filled buffer whose context is not
held for tokens, and the W data follows the AW order.

A descriptor fetch burst reads one descriptor per beat and never crosses the
ring end. Its read tag holds the ring index of the first descriptor, which is
bits 17:6 of the fetch address minus those of the ring base, modulo 4096. A
bus error on a fetch beat reports that index plus the beat's offset in the
burst, and a window fault of a fetch reports the first index.

A read beat or write response with SLVERR or DECERR for a context that is not
stopped offers its fault record to one bus error register in ``scn_dma``,
which passes it to the fault port in the next cycle. A read beat is never
held for it. A write response with an error waits in its skid buffer while a
read beat with an error waits in the read path, so the read path reports
first when both meet.

The scratchpad grants each lane request in the cycle it is presented
(section 2.6). The ready is one pairwise order over all lanes, not an
arbiter per bank. A lane is ready when no other lane that goes ahead of it
requests the same bank and the bank's scrub has not aged ahead of it. Request
ages and rotation positions are registered, so only the bank bits, the valid
and the high-priority flag of the cycle pass through logic to the ready. An
aged request has been held for eight cycles, so its rotation position is
looked up one cycle ahead from the bank of its request. No requester
withdraws or changes a waiting request, also when its context is reset, so
these registers always describe the request on the lane. The granule check is
off this path, because a failing request is arbitrated like any other and
only its bank access is suppressed. The bank grants follow from the readies
and load each bank's request register, so the RAM is read or written in the
cycle after the grant.

3.3 Compute path
----------------

The compute path runs from the operand stager through the array and its block
accumulators to the vector unit, the quantizer and the write-back.

3.3.1 Operand stager
~~~~~~~~~~~~~~~~~~~~

The stager reads A rows on lanes 0 to 3, B columns (or K rows of a K×N
operand) on lanes 4 to 7, A and B scales on lanes 8 and 9, and restore data
on lanes 10 and 11. Per-row and per-column word buffers feed the wavefront
register, and a triangular register array applies the skew. For the E4M3
mode with tensor scales, a table of the tensor-scale product and its
multiples forms the combined B scale. Each lane walker queues its requests
in a two-entry skid buffer and starts the walk of the next tile in the cycle
of its last load, so back-to-back tiles reach the array without a bubble
when every read is granted. The rate runs of the stager unit test (``make
test TESTS=operand_stager``) measure this for MXFP4 GEMM and CONV tiles and
found no bubble in 160 tiles each.

A CONV tile is accepted like a GEMM tile. In the following 35 cycles a
window table records, for each of the 32 tile rows, the word address of
channel 0 at the window origin, the signed origin row and column and the
origin's index in the input scale plane. The rows step through the output
image in raster order from ``(oy_first, ox_first)`` by adding the stride,
and the products with the pitches are formed once per tile over two
pipeline stages. The A walkers then step the kernel position along K (the
next channel word, then the next kernel column, then the next kernel row)
by adding the dilated pitch offsets, and each request address is the row
origin plus the kernel offset. A position outside the image issues no read.
It leaves the request queue at once and returns a zero word through a
delay line of the read latency, in order with the reads of its lane.

The stager is laid out as five builds, and every signal between them leaves
its module from a register. The slots decide a wavefront in one cycle and the
wave sequencer forms it in the next, so the first wavefront of a tile reaches
the array edge two cycles after the decision. The wave sequencer registers
its readiness a cycle ahead, for the position that the slots hold and for
the one after it, and the emit of the cycle before selects the answer. The
positions are decoded a further cycle ahead, so a tile starts three cycles
after its accept at the earliest. This is never the limit, because its first
words return later. Buffer reservations leave the walkers from registers,
and while one is on its way a walker asks for room for two words. The scale
gather registers its reservation and its assembled block, and starts a tile
only on an idle generator. The window table registers its read addresses,
and its readers give the row they need in the next cycle. A cancel leaves the
slots from a register, so a walker may load one more word of the cancelled
tile, which is purged with the rest. A purge lasts at least two cycles.

The A scales of a CONV tile come from a different input pixel in every row,
so lane 8 is then driven by a scale gather instead of its walker. The gather
computes the scale addresses of eight rows per cycle and splits them into
runs whose scales share one word. A run reads that word once, or not at all
when it is the word read last, and a padded row takes the unit scale (E8M0
0x7F or E4M3 0x38). Two 16-byte words per block are assembled and written
to the A scale buffers like the words of a GEMM scale run. A block needs at
least four cycles, so the gather keeps up with MXFP4 blocks of eight cycles
whenever the 32 rows need at most eight runs, as they do for stride 1 and 2
over an output row of 32 or more pixels.

3.3.2 Matrix array and block accumulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each PE registers its operands and forms per beat four E2M1 products, one
INT8 product or one FP8 product. INT8 products are summed in a 32-bit
register that wraps. E2M1 products are summed per span, or per half span in
the E4M3 mode, in a 32-bit register. Every scaled format then feeds one exact
term sum of 100 bits, held as four 25-bit chunks whose carries wait one
cycle in flops, so each cycle holds a single chunk-wide add. An FP8 product
is one term per beat. An E2M1 span or half span is one token. In the E4M3
mode the half sum is multiplied by the signed A scale significand when the
half closes, and the result is multiplied by the combined B significand as
four 13-bit digits, one digit product per cycle. FP8 terms are delayed by
four cycles, so every format adds the last term of a span five cycles after
the span closes, and tokens of different formats never meet.

Eight adjacent PEs of an array row form a group (``scn_pe_group``) and share
one span path (``scn_block_acc_path``). A PE raises its span valid in the
cycle after the last term, holding the 100-bit sum with its pending carries,
the span exponent and the NaN and infinity flags for that cycle, and the path
registers the span of the one PE whose valid is set, with the PE's index. The
skew gives PE (r, c+j) every wavefront, bubbles and the flush wavefront
included, exactly j cycles after PE (r, c). The stager pads K to a multiple of
32 in every format, so a PE closes spans at least eight cycles apart (32 for
FP8), and the eight PEs of a group use the path in eight different cycles. A
lone last half of the E4M3 mode is followed by a zero half with A and B scale
codes 0x00, which adds exactly zero before the span's one rounding.

The path resolves the span sum, makes it a magnitude and normalizes it in
four stages. The scale-and-add loop then forms ``RNE_f32(acc + V)`` in a
104-bit frame. It reads the active accumulator of the PE named by the span's
index in its first stage and writes the result back to that PE after the
fifth, so a PE's next span, at least eight cycles later, never reads an
accumulator that is still being updated. The operand with the higher leading
position is placed exactly with three zero guard bits, and the other is
shifted right with every lost bit ORed into the frame's least significant
bit. Each 26-bit chunk is added with a carry in of zero and of one, a carry
select picks the sum and, for a subtraction that turns negative, the
complement of the sum without the +1.

A boundary reaches the path six cycles after it reaches the span stage, one
cycle after the last span of its block and six cycles ahead of the first span
of the next one, and it travels beside the spans in a lane of its own with
the PE's index. It returns as the exchange of that PE, and the ending
block's restore flag waits in the PE until then. INT8 never uses the span
path. The PE adds the 32-bit INT8 sum to the accumulator in the cycle in
which the ending boundary reaches the span stage. Boundaries come at least
17 cycles apart, so the block before was exchanged by then and the INT8
block has no span update of its own to meet. Every scaled format reaches
the path six cycles after its span closes, and every boundary reaches the
exchange 16 cycles after the span stage, so a change of format or context
at a tile boundary never puts two PEs of a group in one slot of the path. The
assertions of ``scn_block_acc_path_chk`` check that at most one PE of the group presents a
span, and at most one a boundary, in any cycle, that an accumulator is never
read while its update is in flight, and that each update and exchange
returns to the PE that sent it.

The span path holds the normalization and the add. They take most of the
cells of a PE that keeps them for itself (implementation document, section
4.1), and each is used at most once per span. The half-span scaling is a
digit-serial multiply that fits the four beats of a half, and it stays in the
PE. Sharing it would need all four digit products in one cycle and would
allow only four PEs per group, because halves close four beats apart. The
group is therefore eight PEs, and each PE keeps the products, span sums,
half-span scaling and the exact term sum, which takes one FP8 term per beat.
An add iterated inside each PE over the eight beats of a span would keep a
104-bit frame register and its control in every PE, where the shared path
has one frame for eight PEs.

The registers of the block accumulator are listed in the following table,
counted in cycles after the operand reaches the PE input.

====== ==============================================================
Cycle  Registered result
====== ==============================================================
1      operands of the PE
2      products of the beat
3      span or half-span token, B significand and span exponent
4 to 7 digit products in the term register, FP8 terms in the delay
8      span sum after its last term, in the PE
9      span and PE index in the shared path
10     chunks with their held carries added
11     carries between chunks resolved
12     magnitude and sign
13     normalized span value and its leading position
14     accumulator of the PE and span aligned in the frame
15     chunk sums with carry in zero and one
16     selected magnitude and normalization distance
17     24 result bits, round bit and sticky bit
18     rounded FP32 result written to its PE, or the exchange of its PE
19     exchanged value in the shadow register
====== ==============================================================

An operand at a PE input exchanges the accumulators 19 cycles later. After a
boundary has reached every PE, the shadow chain shifts its 32 rows into the
drain buffer (``scn_mac_drain``, section 3.4), from the last row up, and the
buffer feeds the epilogue or the save path. Restore rows enter the top of the
chain in the same order.

3.3.3 Vector unit
~~~~~~~~~~~~~~~~~

The vector unit is an 18-stage pipeline that converts INT32 accumulators with
their column scale, adds the bias and applies ReLU at one row per cycle. Bias
and column scales are fetched once per block into one of two 4,096-bit slots.
Array rows enter through a two-entry skid buffer and output rows leave
through another, so ``arr_vec_row_ready`` and ``vec_quant_row_valid`` come
from registers and no port reaches the stage enables of the pipelines. Each
buffer adds one cycle to the latency of a row.

Synthesis keeps every module, and no buffer is placed on a net across a
kept boundary, so the stage enables are distributed in the RTL. The GELU
stage, the SOFTMAX and LAYERNORM path and the attention epilogue each
advance on a registered enable and leave through a two-row buffer
(``scn_vec_out_buffer``). The enable of the next cycle is set while the
buffer keeps a free row after the current cycle, so a stall from
downstream stops the stages one cycle later and the row that leaves in
that cycle waits in the buffer. Every module of these pipelines registers
its own copy of the next-cycle enable, the multiply, add, maximum and
delay modules when built with ``AHEAD`` set, and hands the early enable on
to the modules inside it. Every copy is reset by ``rst_n``. The 18 stages of
the tile path keep an enable of the same cycle, which each of the 64 lane
modules takes from an ``scn_vec_advance`` instance of its own.

Rows of a block with GELU then pass four GELU lanes in eight chunks of four
lanes, so each such row takes eight cycles. Other rows pass this stage in one
cycle, but only while no GELU row is in flight, so rows leave in order. The
descriptions of the GELU rows in flight are kept once per block in a
four-entry ``scn_vec_desc_table``, which the SOFTMAX and LAYERNORM path and
the attention epilogue use as well. Its entries are written at the tail when
the first row of a block enters, read and freed at the head when the last row
leaves, and marked used so that a context with a block in flight reads busy.

ELEMENTWISE tiles of VECTOR jobs are read by a tile reader inside the vector
unit. Each read lane fetches its word of every row (eight words for FP32, two
for MXFP8, one for MXFP4) up to four rows ahead of the row being handed on,
into a row buffer of 4,096 bits. An MX tile first reads its 32-byte scale run
on the top two read lanes (lanes 6 and 7 at 32 lanes). Below 16 lanes one of
these lanes also carries row words, and it then issues its scale word before
its first row word. Each element enters as ``RNE_f32(element × 2^(scale −
127))``. The elementwise scale uses the column-scale multiplier of the
epilogue, and the scale and bias vectors are fetched like those of an array
block. The input takes array rows or tile rows for a whole block and switches
only at a block boundary, with array rows first. The bias prefetch has the
read lanes first, but a tile read that was presented keeps its lane until its
grant.

DWCONV tiles are read and summed by ``scn_vec_dwconv`` inside the tile
reader, which hands it every read lane for the tile. The 32 output pixels of
a tile are taken in groups of eight. For each group a sequencer walks the
kernel positions with ``ky`` outer and ``kx`` inner, and at each position
issues one item for the position's 32 weights and then one item per pixel of
the group. It steps the window origin of each pixel through the output image
in raster order, so nothing divides, and forms the pixel and scale addresses
in three stages of one 16×16 product or one add. A position outside the image,
or a pixel past ``m_valid``, is marked padded and reads nothing. An FP32 pixel
takes all eight lanes, an MXFP8 pixel lanes 0 and 1 and an MXFP4 pixel lane
0, and an MX pixel reads the word that holds its scale byte on lane 7. Each
lane walks an eight-entry item queue on its own, and an item leaves the queue
once its words have arrived. A pixel then passes the MX conversion of the
tile reader, one FP32 multiply and one FP32 add per lane. Its sum is kept in
one of two banks of eight rows, so the sum of a pixel is read for the next
kernel position at least nine items after it was written, which covers the
five add stages. The first position adds -0.0, which returns every product
unchanged. A group starts only when the rows of the group two before it have
left its bank. Groups wholly past ``m_valid`` are not read, and their rows
leave as zero. Rows past ``m_valid`` in a group that is read are issued as
padded items. Skipping them would save at most one cycle per kernel position,
because the sum of a row must be written before the same row is read for the
next position, which takes eight cycles from one item to the next of that row.

With every lane granted, a DWCONV tile issues one item per cycle, so a group
of eight output pixels takes ``9 × KH × KW`` cycles, 1.125 read slots per
kernel position and output row. The following table gives the stages of a
pixel from the head of the item queue.

==================== ====== ============================================
Step                 Stages Content
==================== ====== ============================================
Queue read           1      words of the item from the lane banks
Pixel register       1      converted pixel and the position's weights
``scn_vec_fmul``     7      product
``scn_vec_fadd``     5      sum with the bank row, or with -0.0
Bank write           1      row sum, marked final at the last position
==================== ====== ============================================

The words of the item queue and the sums of both banks are held in
``scn_sram_sp`` instances, listed in the following table. Each read lane
keeps its words in two banks of four words, which it fills in turn, and the
head reads them in the same turn. A landing that meets a read of its bank
waits one cycle in a held word of the lane, and the next landing and the next
read then both go to the other bank, so the held word always finds its bank
free. The sums are split by row parity into two RAMs, each holding four rows
of both banks. The addend of a pixel is read one cycle before its add, and
the addend reads and the sum writes both step through the rows in order, so a
sum that meets a read of its RAM is held one cycle under the same rule.
Rows leave in tile order through two output slots, one per row parity. A final
sum whose row is the next to leave goes straight into its free slot, and a row
that finds its slot taken is read back from the RAM in a cycle that neither the
addend read nor a sum write uses.

================== ========= ====== ======= ====================================
Instance           Words     Width  Count   Content
================== ========= ====== ======= ====================================
``u_words``        4         128    16      item words, two banks per read lane
``u_sums``         8         1,024  2       row sums, even and odd rows
================== ========= ====== ======= ====================================

The held words, the held sum and the two output slots are flops, 4,096 bits
in all, and the queue words and sum banks hold 24,576 bits.
Each ``u_sums`` instance holds 8,192 bits and maps to four
``fakeram7_64x256`` macros on ASAP7. Each ``u_words`` instance holds 512
bits, below the 4,096-bit threshold of the wrapper, so on ASAP7 the item
queue stays in flops inside the wrappers, with a 128-bit read register per
instance.

SOFTMAX and LAYERNORM rows pass through ``scn_vec_norm`` between the tile
reader and the epilogue input. It splits a row into eight chunks of four lanes
and sends one chunk per cycle into a fixed-latency pipeline, so a row is taken
every eight cycles, and a row starts in the cycle after the last chunk of the
row before it. Row sums and maxima use ``scn_vec_reduce``, which forms
the first two tree levels inside a chunk and the last three across chunks, in
the tree order of the interface specification (section 7.6.7). Each lane-rate function has four
instances, one per lane of a chunk (the exponentials of SOFTMAX). A result
that every lane of a row needs (the maximum, the reciprocal of the sum, the
mean and the reciprocal standard deviation) is held in one register from
chunk 0 to chunk 7 of its row. Rows of the other operation enter only when
the pipelines are empty, so the four subtract lanes and the four output
multiply lanes are one set of units, whose operands are chosen by the
operation of the rows in flight. The LAYERNORM row leaves as ``d ×
rsqrt(variance + eps)``, and the epilogue applies gamma and beta as its
elementwise scale and bias, read from ``param_a_addr`` and ``param_b_addr``.
SOFTMAX rows leave the epilogue unchanged. Rows of another operation wait
until the rows in flight have left, so rows stay in order.

The values formed once per row run on row-rate units of their own beside
the four lanes, each a plain pipelined instance that takes its input in the
stage where chunk 0 of the row arrives. Rows are at least eight stages
apart, so a row-rate unit takes at most one input every eight cycles, and
it advances with the stages around it. SOFTMAX has one ``scn_vec_recip``.
LAYERNORM has the mean and variance multiplies, the eps add and one
``scn_vec_rsqrt``. The reciprocal of the lane count comes from
``RECIP_COUNT_TABLE`` (interface specification, section 7.6.2). The eps of a row
waits in a queue of one entry per row, written by chunk 0 at the input and
read by chunk 0 at the eps add. The following table gives the stages from
chunk 0 to the last result chunk (``scn_vec_stage_pkg``).

===================== ====== ============================================
Pipeline              Stages Steps
===================== ====== ============================================
``scn_vec_softmax``   77     maximum (12), subtract, exp, sum (32),
                             recip, multiply
``scn_vec_layernorm`` 114    sum (32), mean, subtract, square, sum (32),
                             variance, eps add, rsqrt, multiply
===================== ====== ============================================

Array blocks with an attention epilogue leave the array stream at the input
of the vector unit and pass ``scn_vec_attn``. Its loader holds two rows. For
each row it reads the row values word from the scratch area and, for a PV or
LAST row after the first key tile, the eight words of the resident output
row, one word per read lane with lane 0 reading the row values first. Rows
past ``m_valid`` read nothing. A row then goes through the pipeline in eight
chunks of four lanes, straight from its loader entry, and the entry is
refilled in the cycle its last chunk leaves. With reads that are granted at
once a row is taken every eight cycles. On the read lanes the bias prefetch
comes first, then attention reads, then tile reads, and a request that was
presented keeps its lane until its grant. The epilogue is built from its
row entries (``scn_vec_attn_load``), four function lanes
(``scn_vec_attn_lane``) and a row-rate unit with the side buffer of S rows
(``scn_vec_attn_row``), and every signal between them starts at a flop
(implementation document, section 6.3).

An S row multiplies by ``softmax_scale``, takes the tile maximum and the new
running maximum, subtracts it, takes the exponential on four exponential
units and the tile sum, and forms the rescale factor and the new running sum
from the running values of its row. The 32 elements of a row fill the 32
slots of the four units over its eight cycles, so the rescale factor
``exp(m_old − m_new)`` runs on a row-rate ``scn_vec_exp`` of its own. These
values pass from stage to stage in a 16-entry side buffer indexed by the
row's sequence number, because at most 11 S rows are in the pipeline. A PV
row multiplies the output row by the rescale factor and adds the PV row on
the same multiplier and adder. A LAST row then multiplies by the reciprocal
of the running sum, and a PV row multiplies by one, which is exact. The
reciprocal runs on a row-rate ``scn_vec_recip``, which takes the running sum
of the row from a delay line, so that its result arrives one stage before
the final multiply and is held there for the eight chunks of its row. The PV
result is held three stages, until the exponential output of the S path,
and then takes the same 128-bit delay line as the exponentials of an S
row. Every row therefore leaves at stage 73 in the order it entered, and any
row can follow any other at once, because the two paths share no row-rate
unit. The following table gives the stages from chunk 0 to the last result
chunk.

===================== ====== ==============================================
Path                  Stages Steps
===================== ====== ==============================================
S                     73     scale, tile maximum (12), running maximum,
                             subtract, exp, tile sum (32), rescale and sum
                             update
PV and LAST           73     rescale, add, multiply by recip of the sum
                             or by one (33), delay line (40)
===================== ====== ==============================================

Finished attention rows rejoin the output at a block boundary, so attention
blocks and other blocks can leave in either order. An S row carries its new
running maximum, running sum and rescale factor on ``vec_quant_values``. The
write-back writes that word on its eighth lane at ``scratch_addr + 0x600 +
16 × row`` with the row's P codes, for rows below ``m_valid``, so the row
values land before the block completes.

The arithmetic blocks of the vector unit are built from two pipelines, an
FP32 multiply split into 16×16 partial products and an FP32 add, and from
three fixed-point function units. The following table gives their depths
and that of the GELU lane, which follows the steps of the interface
specification (section 7.6.6) with one rounding per FP32 operation.

================== ====== ==================================================
Block              Stages Built from
================== ====== ==================================================
``scn_vec_fmul``   7      partial products, three sum stages, normalize,
                          subnormal shift, round
``scn_vec_fadd``   5      order, align, add, normalize, round
``scn_vec_exp``    10     fixed-point exponential
``scn_vec_recip``  9      fixed-point reciprocal
``scn_vec_rsqrt``  10     fixed-point reciprocal square root
``scn_vec_gelu``   65     5 multiplies, 2 adds, one exp, one recip and the
                          -Inf select
================== ====== ==================================================

A multiply or add with a constant operand takes the constant as a
parameter (``B_CONSTANT`` and ``B_VALUE``), so synthesis folds it into the
partial products or the alignment. The depths of the function units are
set in ``scn_vec_func_pkg`` and those of the pipelines built from them in
``scn_vec_stage_pkg``, so every stage number of the pipelines follows from
the units.

3.3.4 Quantizer and write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quantizer first takes every row through a 20-stage prescale group that
output format 5 needs. The row and its description wait out these stages in
a RAM delay line, and the elements wait for their reciprocal in a second one
of 13 stages. It finds the magnitude maximum of each half of 16
lanes in four stages, forms ``amax × QUANT_INV_SIX`` with one FP32 multiply,
rounds it to E4M3, reads the reciprocal table and multiplies every element by
that reciprocal. Rows of other formats leave it unchanged. The quantizer then
finds the MX block maximum with a comparator tree over three stages and the
shared exponent, rounds each lane and packs the row. For output format 5 the
shared exponent is zero, because the elements are already divided by their
scale. The write-back issues the row's words on eight lanes together. With
the last row of a block it writes the 32-byte scale run on two lanes, and for
output format 5 the second run on two more, one output scale pitch
(``out_scale_pitch16`` of the block description) after the first.

The stages advance on a registered enable. The write-back decides it a
cycle ahead (``wb_quant_advance_ahead``), and the quantizer top, the
prescale stages and each lane load it into a flop of their own, so the
enable leaves a flop in every part of the unit (implementation document,
section 5).

A save row takes the same stages and leaves them unchanged. The write-back
stores its 32 lanes as raw accumulator bits in eight words, 128 bytes per
row from the save address, and ignores the format, shape, scale and
attention fields of its description. No scale run or row values word is
written for a save.

3.4 RAMs
--------

Every memory larger than 4,096 bits is an ``scn_sram_sp`` instance. The
following table lists them.

==================== ================= ============== ==============================
Unit                 Use               Shape          ASAP7 macros
==================== ================= ============== ==============================
Scratchpad           banks             32 × 2048×128  four ``fakeram7_2048x39`` each
Command processor    descriptor RAM    64×512         two ``fakeram7_64x256``
DMA engine           write buffers     4 × 16×512     two ``fakeram7_64x256`` each
Matrix array         drain buffer      16×2048        eight ``fakeram7_64x256``
Quantizer            row delay         2 × 10×1426    six ``fakeram7_64x256`` each
Quantizer            element delay     2 × 6×1024     four ``fakeram7_64x256`` each
==================== ================= ============== ==============================

Each delay line of the quantizer is two single-port banks that take
alternate rows. In every advance one bank is written and the other read,
so one row per cycle passes with one access per bank.

Each word of the drain buffer holds an even output row and the odd row
after it, so the shadow chain writes the RAM in every other cycle of a pass
and reads fit in between. The two pairs at the read position are copied
into two slots of flops, straight from the chain when the slot is free and
from the RAM otherwise, so a row leaves in the same cycle as from a flop
buffer.

The stager's restore buffer (eight banks of 32×128) and the DMA carry and
seam tables stay in flops, because each of their arrays holds at most 4,096
bits. The geometry check records of the command processor and the im2col
row table of the stager are over 4,096 bits and stay in flops for the
reasons given in the implementation document (section 8).

The vector unit's delay lines over 4,096 bits are ``scn_vec_delay_ram``
instances, one ``scn_sram_sp`` each. Every enabled cycle writes the new
value at a rotating address and reads the word it replaces, so a line of
depth D holds D − 1 words and the read register is its last stage. The
lines are listed in the following table. The DWCONV row sums are given in
section 3.3.3.

========================= ============== ========= =================================
Line                      Depth × width  Words     ASAP7 macro
========================= ============== ========= =================================
SOFTMAX ``e`` values      42 × 128       41        ``fakeram7_64x256``
LAYERNORM input           40 × 128       39        ``fakeram7_64x256``
LAYERNORM ``d`` values    62 × 128       61        ``fakeram7_64x256``
Attention ``e`` values    37 × 128       36        ``fakeram7_64x256``
========================= ============== ========= =================================

4. Budgets
==========

The following table gives the budgets that the design relies on, with the
measured figure where one exists. Each figure names the command that
measured it.

.. list-table::
   :header-rows: 1

   * - Budget
     - Plan
     - Measured
   * - Array cycles, 256×256×2048 MXFP4 at 200-cycle latency
     - 32,768 compute cycles of about 35,000
     - 33,150 busy of 37,749 (``make test``, case ``utilization_mxfp4_256``)
   * - Tile issue within a context
     - back to back
     - five cycles from grant to tile command by design, and no gap between
       tiles of 16 array cycles or more when each grant follows the commit
       of the tile before it (``make test``, unit test ``cmd_proc``)
   * - Scratchpad wait per request
     - 16 cycles
     - 8 + K − 1 cycles for K lanes on one bank by design, 15 cycles
       measured with 36 lanes (``make test``, unit test ``spad``)
   * - Logic per stage
     - one 32-bit add or one 16×16 product
     - the scratchpad's lane ready meets 2.5 ns as one pairwise order
       with 154.8 ps at 32 banks (``FULL_SIZE=1 scripts/flow.sh unit
       scn_spad``), and the units that miss are listed in the implementation
       document, sections 4 and 5

4.1 Port timing
---------------

Every unit is synthesized and laid out on its own, so each of its ports is
given the part of the 2,500 ps period that lies outside the unit. A unit
output is driven from a flop (section 2.1), so the driving side of a path
between two units holds one clock-to-output delay and the route, and the
receiving side holds its input logic and the setup time. The top's ports
face flops of the SoC on the same clock and take the same budget. The
budgets are listed in the following table, as the delay outside the port.

=========================== ======= ======= =====================================
Port                        Maximum Minimum Outside the port
=========================== ======= ======= =====================================
Data input                  750 ps  125 ps  driving flop and route
Output                      750 ps  125 ps  route, receiving logic and setup
``rst_n`` of a unit         750 ps  125 ps  ``scn_rst_sync`` flop and reset route
``rst_n`` of the top        750 ps  125 ps  not timed, asynchronous assertion
=========================== ======= ======= =====================================

An input-to-flop or flop-to-output path inside a unit is left 1,700 ps after
the 50 ps clock uncertainty, and an input-to-output path 950 ps. The minimum
delay of 125 ps stands for one clock-to-output delay and a short route at the
fast corner, against which hold is checked. The reset of a unit comes from
the synchronizer flop in the top, so its recovery and removal are timed like
a data input. Only the top's ``rst_n`` is a timing exception.

The scratchpad grant is combinational in the request cycle (section 3.2), so
a requester's flop, the bank arbitration and the requester's ready logic form
one path across two units. Each unit build checks only its own part of it
against the budgets above, and the whole path is timed only in a build of the
top.
