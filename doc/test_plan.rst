=====================================
Scioto-NPU Top-Level Test Plan
=====================================

1. Testbench
============

The top-level testbench ``tb_top`` connects the block to behavioral models of
its surroundings and runs one case per simulation. Its components are listed
in the following table.

==================== ===============================================================
Component            Behavior
==================== ===============================================================
``tb_host``          AXI4-Lite master. Address and data phases start after
                     independent random delays, so either may come first, and
                     every ready it drives is delayed at random.
``tb_mem``           Sparse AXI4 memory. Responses of different IDs return in any
                     order and read beats of different bursts interleave, while
                     each ID keeps its own order. Error ranges return SLVERR or
                     DECERR on every beat that touches them, and a write beat in
                     an error range is not stored.
``tb_irq_mon``       Records every rising and falling edge of each interrupt
                     line with its cycle.
``tb_watchdog``      Fails the case when its cycle limit passes and names the
                     script line that was running.
``tb_axi_chk``       Memory port rules of section 2.3 of the interface
                     specification (below).
``tb_axil_chk``      Host port handshakes and the quiet ports of section 3.1.
==================== ===============================================================

The memory model has the latency profiles in the following table. A case
selects one with ``LATENCY``.

================ ========= ============== ============== =========== ============
Profile          Ready     Read latency   Write latency  Beat gaps   Interleave
================ ========= ============== ============== =========== ============
``fast``         always    2 to 6         2 to 6         none        yes
``random``       75 %      5 to 60        5 to 60        20 %        yes
``backpressure`` 30 %      20 to 150      20 to 150      50 %        yes
``fixed200``     always    200            200            none        no
================ ========= ============== ============== =========== ============

Latencies are in cycles from the address handshake to the first read beat, or
from the last write beat to the response. With ``fixed200`` a burst keeps the
read channel until its last beat, so 32 outstanding 16-beat reads return one
beat per cycle.

The protocol checks on the memory port are listed in the following table.
Every check fails the case with a ``TEST <case> FAIL`` line.

=================================== =============================================
Check                               Rule
=================================== =============================================
Quiet in reset                      Valid and ready outputs low while ``rst_n``
                                    is low and for two edges after its release
Handshake stability                 AW, W and AR held with stable payload until
                                    accepted
Burst shape                         len at most 15, size 6, INCR, lock 0, cache
                                    0011, prot 010, write ID below 16
4 KiB                               No burst crosses a 4 KiB boundary
WLAST                               Set on exactly the last beat of each burst
W without gaps                      A started burst offers its next beat at once
W after AW                          No W beat before its burst's address
Tags                                No AR or AW reuses an ID that is outstanding
Responses                           Every R and B matches an outstanding ID, and
                                    RLAST closes exactly the burst's beats
=================================== =============================================

2. Cases
========

2.1 Case files
--------------

A case is a JSON spec in ``dv/tests/cases/``. The generator
``dv/model/gen_cases.py`` runs the reference model of ``dv/model/scn_model/``
on it and writes four files to ``build/top/cases/<case>/``, which the
testbench reads at run time. One simulation binary therefore runs every case.

==================== ===============================================================
File                 Contents
==================== ===============================================================
``mem_init.hex``     Memory image before the run, one line per 64-byte line:
                     address and data, both in hex
``host.cmd``         Host script, one command per line (section 2.2)
``expected.hex``     Memory image after the run: address, data and a 64-bit byte
                     mask. Every line the block writes must be listed.
``expected_irq.txt`` Per interrupt line the least and most rising edges and the
                     final level
==================== ===============================================================

The model runs the descriptors of each context in ring order. Output bytes of
a context that faults are left out of the comparison, because its work in
flight may have been cut at any point. All other bytes, inputs included, must
match bit for bit. Window and bus-error addresses assume that a row is cut
into bursts at 1 KiB boundaries, and the cases place every such fault at the
first burst of a 1 KiB-aligned row so that the syndrome does not depend on the
cut.

2.2 Host script
---------------

The commands of ``host.cmd`` are listed in the following table. Addresses and
data are hex, counts are decimal, and an omitted response means OKAY.

=============================== ===================================================
Command                         Action
=============================== ===================================================
``W addr data [resp]``          Register write with all strobes
``WS addr data strb [resp]``    Register write with the given strobes
``R addr value mask [resp]``    Register read, compared under the mask
``WAIT_IRQ ctx cycles``         Wait for ``irq[ctx]``, fail after the cycles
``CLEAR_IRQ ctx bits``          Write the bits to the context's ``IRQ_STATUS``
``WAIT cycles``                 Idle
``POLL addr value mask cycles`` Read until the masked value matches
``MARK name``                   Record the current cycle
``RESET_PULSE cycles [addr v]`` Assert ``rst_n`` between edges for the cycles; with
                                an address, a read offered in reset must return v
``MEM_ERR low high resp``       Error range of the memory model
``MEM_LINE addr data``          Host write of one 64-byte memory line (ring refill)
``LATENCY profile``             Memory latency profile
``TIMEOUT cycles``              Cycle limit of the watchdog
``UTIL ctx mark percent``       Busy counter over the cycles from the mark to the
                                last rise of ``irq[ctx]``, printed as ``METRIC
                                utilization``, fails below the percentage
``END``                         Compare memory and interrupts, then pass
=============================== ===================================================

2.3 Case list
-------------

The cases of this round are listed in the following table. Each context sets
up its granules, stream ID, one read and write window over its own 16 MiB of
memory, its ring and its interrupt enables, waits for ACTIVE and rings its
doorbell. Each GEMM job is DMA_LOAD of A, of B and of both scale tensors, each
waiting on the previous load's event, then the GEMM waiting on the last load,
then DMA_STORE of C (and of C's scales) waiting on the GEMM with the interrupt
bit.

========================== ============================================== ========== ===========================
Case                       Shows                                          Finding    Cover points
========================== ============================================== ========== ===========================
``mxfp4_square_64``        64x64x256 MXFP4 to FP32 end to end             --         4 tiles, 2 K tiles, events
``mxfp4_square_out_mxfp8`` Same shape to MXFP8 E4M3 with output scales    --         MX quantizer, scale runs
``mxfp4_ragged_fp32``      M=40, N=50, K=200 under heavy backpressure     --         lanes past N, rows past M,
                                                                                     padded K block
``mxfp4_ragged_mxfp4``     Ragged shape to MXFP4 with scales              --         E2M1 packing of output
``mxfp4_ragged_mxfp8``     Ragged shape to MXFP8 E5M2 with bias and ReLU  --         epilogue, E5M2 output
``gemm_single_tile_store`` One 32x32x256 tile, then a store waiting on it DR-1       flush of the last block
``dma_unaligned_8k``       8 KiB row from offset 8, stored back           DR-3       seams at 1 KiB and 4 KiB
``dma_offset_sweep``       Rows at every memory offset mod 16             DR-3       all 16 seam offsets
``gemm_scale_pitch_m197``  M=197 and M=40 at the smallest scale pitch,    DR-4       scale pitch check,
                           then pitch 208 for M=197 is malformed                     padded scale runs
``fault_isolation``        Malformed and window faults stop only their    --         syndromes, FAULT interrupt
                           contexts while a GEMM completes
``slverr_isolation``       SLVERR on one context with another's bursts in --         bus-error drain
                           flight, the other's output unchanged
``ring_wrap_doorbell``     Ring refilled across its end, doorbell written --         fetch split at ring end
                           twice while the fetch wraps
``reset_mid_traffic``      ``rst_n`` during a job, a read offered in      DR-6       reset values, first access
                           reset, then the job runs again                            after reset
``utilization_mxfp4_256``  256x256x2048 MXFP4 as 64 block GEMMs at 200    DR-11      ``METRIC utilization``
                           cycles read latency, at least 80 % busy
========================== ============================================== ========== ===========================

The utilization case loads the first A panel, the first B panel and both scale
tensors with one 3-D DMA_LOAD, then each further B panel ahead of the first
row of GEMMs. The load of each further A panel is placed in the ring after
the GEMMs of the row before it and ahead of that row's store. The store waits
for the row's last GEMM at the head of the DMA queue, so an A panel placed
behind it would arrive only after the row had drained. Every GEMM waits only
on the load it needs first, because the compute queue runs in order. B panels
stay resident after their first use. The last GEMM of each output row signals
the store of that row. The store of a row is correct only if the compute jobs
of a context complete in ring order, which the in-order output path gives.

3. Model checks
===============

``dv/model/tests/test_block.py`` checks the block model on its own. It covers
the descriptor checks with their detail codes (the DR-4 pitches included),
DMA loads and stores at every memory offset mod 16 with the zero fill of each
row's last word, the window and overrun syndromes, and the GEMM layouts. It
also checks the MatMul semantics: every FP32 output of ragged and square MXFP4
GEMMs lies within ``ceil(K/32) * 2^-24`` of the sum of absolute products of the
dequantized inputs, against NumPy float64 and onnxruntime. It ends with
``TEST model_block PASS``.

The testbench models are checked by ``tb_top_models``, which runs the host
model against a small register slave and the memory model against a random
AXI4 master with a scoreboard. It fails unless both address-first and
data-first writes, reordered and interleaved reads, reordered write responses,
error responses and the exact 200-cycle latency were all seen.

4. Not yet covered
==================

INT8, FP8 input pairs at the top level other than the DR-4 case, E2M1 with
E4M3 scales, preemption, fair sharing, isolation latency, the token bucket,
the watchdog and context reset under traffic have no top-level case yet.
