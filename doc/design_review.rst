=====================================
Scioto-NPU Design Review Record
=====================================

1. Method
=========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported faults that they could show with a failing case. A second review of
the plan added the cases R2-1 to R2-6. Each finding below gives the failing
case, its severity, the fix now in the design, and the test or run that covers
it. A test described here as planned is in the test plan but does not run
yet, and the known-issues list carries it.

2. Findings
===========

The following table lists every finding.

.. list-table::
   :header-rows: 1
   :widths: 8 34 8 34 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - One 32×32×256 GEMM then a store that waits on it. The accumulator exchange fires only on the next block's first wavefront, so the last block never drains. An exchange can also fire while the previous block's last span is still being added.
     - high
     - The stager sends a flush wavefront when a block's final K tile has entered and no next tile is committed. The boundary reaches the accumulator behind the block accumulator's pipeline.
     - Unit tests ``mac_array`` (back-to-back blocks of minimum K, flush) and ``operand_stager`` (flush placement). Top-level case ``gemm_single_tile_store``.
   * - DR-2
     - A long MXFP4 tile preempted by an 8-cycle tile resumes at once and restores from a save area that is not yet written.
     - high
     - A context with save words not yet acknowledged by the write-back is not eligible for a restore. Restore data goes through a 4 KiB restore buffer.
     - Unit test ``operand_stager`` checks that no restore read precedes its save acknowledge. The two-context top-level case is planned.
   * - DR-3
     - A DMA_LOAD whose memory and scratchpad addresses differ mod 16 splits a scratchpad word across two bursts that return in either order, and each whole-word write wipes the other.
     - high
     - Seam-merge table in the DMA engine. A split word is written once after both parts arrive, and a tag is freed when its seams resolve.
     - Unit test ``dma`` (every memory offset mod 64 across 1 KiB and 4 KiB cuts, each word written once). Top-level cases ``dma_unaligned_8k`` and ``dma_offset_sweep``.
   * - DR-4
     - An MXFP8 output with M=197 and scale pitch 208 writes its last tile row's 32 scales as two words and overwrites the next column block's first scales.
     - high
     - The descriptor check requires a scale pitch of at least M rounded up to 32 and range-checks the padded run.
     - Top-level cases ``gemm_scale_pitch_m197_mxfp4`` (MXFP4 inputs) and ``gemm_scale_pitch_m197`` (MXFP8 inputs, M=197 and M=40 at the smallest legal pitch, and a descriptor with pitch 208 rejected as malformed).
   * - DR-5
     - A high-priority job's store waits behind 12 low-priority write bursts, giving 131% of its standalone latency.
     - high
     - Low-priority contexts hold at most 14 read and 4 write tags while a high-priority context is enabled. An AW issues only when at most one earlier burst has W beats unsent.
     - Unit test ``dma`` scenario ``lpcap`` (low-priority tag caps). The isolation target test is planned.
   * - DR-6
     - A context reset with a tile in flight completes at once, and the old tile's write-back lands in a new tenant's data.
     - high
     - In-flight work carries a per-context epoch that a fault or reset advances, and stale work is dropped. A reset completes only when nothing of the context is in flight.
     - Unit tests ``fault_ctr`` (reset waits for every busy bit) and ``quantizer`` (stale blocks write nothing). The top-level reset-mid-tile case is planned.
   * - DR-7
     - A starved weight-1 context whose store waits on its own GEMM's event trips a 20,000-cycle watchdog.
     - high
     - The watchdog pauses while work waits for a grant, and an event wait counts only when nothing else of the context is in flight.
     - Unit test ``ctx_sched`` (a starved weight-1 context never faults, a real stall does).
   * - DR-8
     - E2M1 with E4M3 scales and K=64 rounds after each 16-element half and after a separate tensor-scale multiply, so the error exceeds the (K/32)·2^-24 bound.
     - high
     - Exactly one rounding per 32 K-elements in every format, with the halves summed exactly and the tensor scales inside the exact combined scale.
     - Unit test ``block_acc`` (one large span then many sub-ulp spans, MXFP4) and ``model_numerics`` (accuracy bound). The E4M3-per-16 path is not built.
   * - DR-9
     - Low-priority fetches across ring ends fill 14 read tags, or a slow softmax epilogue holds the chain, pushing the high-priority start past 1,000 cycles.
     - high
     - Low-priority fetches count against the low-priority cap, two read tags are reserved for high priority, a 32-row drain buffer follows the chain, and every epilogue takes at most eight cycles per row.
     - Unit test ``dma`` scenario ``lpcap``. The isolation target test with low-priority ATTN is planned.
   * - DR-10
     - Restore bandwidth was missing from the scratchpad budget.
     - medium
     - Restore is prefetched at about two words per cycle on its own lanes, and restore waits are charged to the incoming context.
     - Unit test ``operand_stager`` (restore over its own lanes). The fair-sharing target test is planned.
   * - DR-11
     - Eight panel jobs lose about 150 cycles at each job boundary and give 82% utilization, or 79.9% with a 4-cycle tile gap.
     - medium
     - A compute job whose inputs do not overlap earlier outputs starts once the previous job's last tile has entered. Tiles issue back to back. One GEMM per output block behind panel events.
     - Unit test ``cmd_proc`` (overlap rule and back-to-back tiles). Top-level case ``utilization_mxfp4_256``.
   * - R2-1
     - J3 reads J1's output while a slow epilogue still writes it, because J3 was compared only with J2's outputs.
     - high
     - A compute job waits for every earlier incomplete compute job of its context whose outputs overlap its inputs.
     - Unit test ``cmd_proc`` (three-job case).
   * - R2-2
     - Masks written to two disabled contexts overlap, and both contexts are then enabled, so both own granule 0.
     - high
     - The overlap check is repeated when a context is enabled, and an overlapping enable gets SLVERR and leaves it disabled.
     - Unit test ``host_if`` (overlapping mask write and overlapping enable get SLVERR).
   * - R2-3
     - A granule moved from one tenant to another still holds the old tenant's weights, which the new tenant can store out.
     - high
     - Enabling a context zeroes every granule in its mask before it becomes ACTIVE. A context can be disabled only when idle.
     - Unit tests ``fault_ctr`` (scrub on enable) and ``spad`` (scrub zeroes the granules).
   * - R2-4
     - A reset during an unaligned load leaves a seam whose second burst is never issued, so the reset and a shared tag hang.
     - high
     - A stopped context's seam entries are discarded and its read tags are freed on their last beat regardless of seams.
     - Unit test ``dma`` scenario ``stop`` (stop and clear in the middle of unaligned loads, no hang).
   * - R2-5
     - A backlogged high-priority context starves every low-priority context, and no bound exists.
     - high
     - Each high-priority context has an array-cycle budget per window and competes at the low level once it is spent.
     - Unit test ``ctx_sched`` (high-priority budget, no low-priority context starves).
   * - R2-6
     - Both operands carry their own tensor scale, and rounding their product before the job breaks the accuracy bound.
     - high
     - The job carries one FP32 tensor scale per operand, and their product enters the exact combined scale.
     - Specified in the numerics chapter and modelled, and the stager forms the combined B scale (unit test ``operand_stager``). The PE path for this mode is not built.
