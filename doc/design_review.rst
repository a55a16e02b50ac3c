=====================================
Scioto-NPU Design Review Record
=====================================

1. Method
=========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported only faults that they could show with a failing case. The findings
R2-1 to R2-6 come from a second review of the plan, DR-12 to DR-14 from the
review of the span path that eight PEs of an array row share, DR-18 from
the review of the row order of the vector unit (section 3), DR-19 to DR-26
from a review of the behaviour at the host and memory ports, the scheduler
settings and the checkers against the interface specification, and DR-27
to DR-29 from a second review of the same ports. Each finding gives
the failing case, its severity, the fix in the design and the test or run
that covers it. Whether a named test passes is given by ``make test`` and
the known-issues list, not by this record.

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
     - Unit tests ``mac_array`` (back-to-back blocks of minimum K, flush) and ``operand_stager`` (flush placement). Top-level cases ``gemm_single_tile_store`` and, for single-context attention, ``attn_seq32_d64_mxfp8`` and ``attn_seq32_d128_mxfp4`` (one key tile, whose PV tiles wait for the write-back of the S block).
   * - DR-2
     - A long MXFP4 tile preempted by an 8-cycle tile resumes at once and restores from a save area that is not yet written.
     - high
     - A context with save words not yet acknowledged by the write-back is not eligible for a restore. Restore data goes through a 4 KiB restore buffer.
     - Unit test ``operand_stager`` checks that no restore read precedes its save acknowledge. Top-level cases ``preempt_long_mxfp4`` and ``preempt_alternate_short_dr2`` (two contexts alternating long and very short tiles with a small quantum).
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
     - While a high-priority context is enabled, the low-priority contexts together hold at most ``LP_READ_TAGS`` read and ``LP_WRITE_TAGS`` write tags, 14 and 4 after reset (interface specification, section 6.12). A write address issues only while at most one earlier write burst has data beats unsent (interface specification, section 2.3).
     - Unit test ``dma`` scenario ``lpcap`` (low-priority tag caps). Top-level cases ``iso_hp_mxfp8_64`` (isolation target) and ``tbkt_lp_tag_caps`` (tag caps counted at the memory port).
   * - DR-6
     - A context reset with a tile in flight completes at once, and the old tile's write-back lands in a new tenant's data.
     - high
     - In-flight work carries a per-context epoch that a fault or reset advances, and stale work is dropped. A reset completes only when nothing of the context is in flight.
     - Unit tests ``fault_ctr`` (reset waits for every busy bit) and ``quantizer`` (stale blocks write nothing). Top-level cases ``reset_ctx_tile_dma`` (reset with a tile in the array and bursts open, then a new job in the same partition), ``reset_ctx_mid_epilogue`` (reset while an output block is in the epilogue and write-back, then a new job in the same partition), ``preempt_reset_before_restore`` and ``preempt_fault_before_restore``.
   * - DR-7
     - A starved weight-1 context whose store waits on its own GEMM's event trips a 20,000-cycle watchdog.
     - high
     - The watchdog pauses while work waits for a grant, and an event wait counts only when nothing else of the context is in flight.
     - Unit test ``ctx_sched`` (a starved weight-1 context never faults, a real stall does). Top-level cases ``wdog_starved_weight1_dr7``, ``wdog_stuck_event`` and ``fault_watchdog_expiry``.
   * - DR-8
     - E2M1 with E4M3 scales and K=64 rounds after each 16-element half and after a separate tensor-scale multiply, so the error exceeds the (K/32)·2^-24 bound.
     - high
     - Exactly one rounding per 32 K-elements in every format, with the halves summed exactly and the tensor scales inside the exact combined scale.
     - Unit test ``block_acc`` (one large span then many sub-ulp spans in every format, and the shared tensor scale), ``model_numerics`` and ``model_jobs`` (accuracy bound), and top-level case ``fmt_large_then_small``.
   * - DR-9
     - Low-priority fetches across ring ends fill 14 read tags, or a slow softmax epilogue holds the chain, pushing the high-priority start past 1,000 cycles.
     - high
     - Low-priority fetches count against the low-priority cap, two read tags are reserved for high priority, a 32-row drain buffer follows the chain, and every epilogue takes at most eight cycles per row.
     - Unit test ``dma`` scenario ``lpcap``. Top-level cases ``iso_hp_mxfp8_64`` and ``iso_hp_mxfp4_64`` with low-priority contexts fetching across their ring ends, and ``iso_hp_mxfp8_64_lp_attn``, in which three of the seven low-priority contexts run ATTN and the high-priority job is rung at their S tiles.
   * - DR-10
     - Restore bandwidth was missing from the scratchpad budget.
     - medium
     - Restore is prefetched at about two words per cycle on its own lanes. A restore wait counts in the busy cycles of the incoming context but not against its deficit, which is charged the array cycles of each tile.
     - Unit test ``operand_stager`` (restore over its own lanes). Top-level cases ``share_weighted_1124`` (fair-sharing target) and ``preempt_alternate_short_dr2``.
   * - DR-11
     - Eight panel jobs lose about 150 cycles at each job boundary and give 82% utilization, or 79.9% with a 4-cycle tile gap.
     - medium
     - A compute job whose inputs do not overlap earlier outputs starts once the previous job's last tile has entered. Tiles issue back to back. One GEMM per output block behind panel events.
     - Unit tests ``cmd_proc`` (overlap rule, back-to-back tiles) and ``operand_stager`` (rate runs with no bubble between tiles). Top-level case ``utilization_mxfp4_256``, measured from the testbench's own count of array tiles.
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
     - Unit tests ``block_acc`` (shared tensor scale with 24 significant bits) and ``operand_stager`` (combined B scale). Top-level case ``fmt_nvfp4``.
   * - DR-12
     - E2M1 with E4M3 scales per 16 and K ≡ 16 (mod 32), as in a 3×3 convolution over 16 or 48 channels. A lone last half closes 4 beats after the previous span, so two PEs of a group meet in one slot of the shared path, or the half reads an accumulator that is still being written.
     - high
     - K is padded to a multiple of 32 in every format. A lone last half is followed by a zero half whose A and B scales are E4M3 0x00, which is finite and adds exactly zero before the span's one rounding. The CONV channel pitch is a multiple of 32, so a CONV over 16 or 48 channels ends every kernel position in a half of zero weights, and its K is a multiple of 32.
     - Unit tests ``block_acc`` (halves of odd count in every column phase of a group, back to back) and ``mac_array``. Top-level cases ``fmt_nvfp4_k16_contexts`` (K = 48 and 80 beside INT8, MXFP4 and MXFP8 tiles of two other contexts) and ``conv_nvfp4_k16_contexts`` (16 and 48 channels beside INT8 and MXFP8 tiles of another context).
   * - DR-13
     - An MXFP4 tile of one context followed at once by an INT8 tile of another. If INT8 reaches the accumulator at a shallower depth than the last span update of the MXFP4 block, no exchange point lies after that update and before the first INT8 update, and unequal FP8 and E2M1 depths put two PEs of a group in one slot.
     - high
     - Every scaled format reaches the shared path six cycles after its span closes, because FP8 terms wait four cycles to match the digit products of E2M1. INT8 does not use the span path. The PE adds its 32-bit sum to the accumulator when the ending boundary reaches the span stage, after the exchange of the block before it and 16 cycles ahead of its own exchange, which comes at that depth in every format.
     - Unit tests ``block_acc`` and ``mac_array`` (random format and context at every block boundary, with and without bubbles). Assertions ``a_one_span_per_cycle``, ``a_one_boundary_per_cycle``, ``a_read_after_write`` and ``a_write_matches_read`` of ``scn_block_acc_path_chk`` and ``a_int_write_alone`` of ``scn_block_acc_chk``.
   * - DR-14
     - An MXFP8 E4M3 element 0x7F with finite scales. Without a NaN flag for E4M3 the exact sum decodes it as a number and the output is finite.
     - medium
     - The element decode flags E4M3 S.1111.111 as NaN, and the flag travels with the span into the shared path.
     - Unit test ``block_acc`` (E4M3 NaN in A and in B of every FP8 pairing with an E4M3 side, in every column phase, also against a zero partner). Top-level case ``fmt_special_elements``.
   * - DR-15
     - An attention S tile with 32 valid keys needs 32 exponentials of ``x_i − m_new`` and the rescale factor ``exp(m_old − m_new)`` after the new maximum is known. Four exponential units over the eight cycles of a row give 32 slots, so every row slips one cycle, 9 cycles per row and 288 per block, past the bound of eight per row.
     - high
     - Values formed once per row (the rescale factor, the reciprocal of a row sum, the reciprocal square root of a variance) run on a row-rate unit of their own beside the four lanes.
     - Top-level case ``attn_epilogue_rate_dr15`` (LK=128, so all eight S tiles have 32 valid keys), which measures the cycles per row of every S, PV and LAST block at the epilogue input and fails above eight.
   * - DR-16
     - A busy counter at 0x0000_FFFF_FFF8 read through the narrow read port as LO, then HI a few cycles later after the low half wrapped, assembles a value 2^32 too high. A holding register per counter does not help, because the manager page and the context page read the same counter.
     - medium
     - The two halves are read at different times, and software reads HI, LO and HI again and retries when the two HI values differ (interface specification, section 5.3).
     - Top-level case ``counters_read_while_counting`` (every counter of two contexts read from both pages with the retry while they count, each value against the last one read and its bound, then the final values against the model and the definitions of the interface specification, section 6.11). The low half does not wrap within a simulation, so the retry itself is not taken.
   * - DR-17
     - Three compute jobs of one context: A writes X behind a GELU epilogue, B is one short unrelated tile, C reads X. Checked against B's outputs only, C could start about 8 cycles after A's last tile entered and read X about 400 cycles before A's last rows land.
     - high
     - A job's inputs are checked against every earlier compute job of its context that has not completed, as the interface specification states.
     - Top-level case ``gemm_gelu_chain_dr17`` (A, B and C with no fence or event between them, C's output compared with the model).
   * - DR-18
     - Two contexts run ATTN at ``QUANTUM`` 8, so their tiles alternate on the array. A PV or LAST block of one context reaches the attention epilogue right behind an S block of the other. A PV row may enter only when no S row is in flight, so the block waits up to the 73 stages of the S path before its first row enters. It takes 322 cycles at the epilogue input (10.06 per row) and holds the shadow chain for 328 cycles, past the 256 cycles per block of the interface specification (section 6.13) and the 288 of one tile and the chain shift.
     - medium
     - A PV result waits three stages and then shares the delay line of the S exponentials, so every attention row leaves at stage 73 and a PV row enters right behind an S row of any context (microarchitecture document, section 3.3.3). Rows cannot overtake one another. A PV row takes its rescale factor and running sum from the scratch area, where the write-back of its S rows put them before its PV tile could run, so it shares no epilogue state with the rows ahead of it and never waits. The interface specification (section 6.13) gives the PV latency. The fix holds a 128-bit PV result for three stages (384 flops) and adds a 128-bit multiplexer.
     - Top-level case ``attn_order_pv_behind_s_rate`` (``CHAIN_WAIT`` 288 and ``EPI_RATE`` of PV and LAST at 8). ``attn_order_two_contexts`` runs the same interleaving and compares every output with the model. The checker asserts that attention rows leave in the order they started.

   * - DR-19
     - A write of ``HP_WINDOW`` completes in the cycle of a read's AR, and a second write completes three cycles later while the read waits. The read returns the second value. A read behind 80 back-to-back writes is answered only after the last of them, 409 cycles after its AR.
     - medium
     - A read accepted with no complete write ahead of it, or whose write has just been applied, is marked first, and no later write is applied before it is sampled (interface specification, section 2.2).
     - Unit test ``host_if`` (16 spacings of a write before and after a read, a read behind 80 writes). Top-level cases ``host_order_overlap`` and ``host_order_write_stream``.
   * - DR-20
     - ``LP_READ_TAGS`` 1 and a low-priority load of 2,000 bytes from 5 bytes past a 64-byte boundary. The first burst keeps its tag until the next burst's first beat completes its last scratchpad word, and it is counted as open until then, so the next burst never issues and the load hangs.
     - high
     - A low-priority read counts against ``LP_READ_TAGS`` until its last beat, reported by ``scn_dma_rd`` from a register. A tag held for a seam still counts in the total, and elaboration requires more read tags than contexts plus one, so every context can hold one such tag (section 6.12).
     - Unit tests ``dma`` and ``dma_layout`` (``lpseam``). Top-level cases ``lp_tags_unaligned_load`` and ``lp_tags_unaligned_contexts``. Checker assertion ``a_rd_low_port``.
   * - DR-21
     - A limited context runs a 16,000-byte store and then a 16,000-byte load. Stores are charged when they take a write buffer, about 20 cycles before their AW, so the load's first read issues while the bucket is about 350 bytes below zero and an interval carries 345 bytes more than the bound of section 6.12.
     - medium
     - A store is charged when its AW issues, and the AW waits while the bucket is negative. A store takes a buffer only while the bucket less the beats already buffered is not negative, and a read of a limited context waits while a store of it holds a buffer without its AW.
     - Unit test ``dma`` (``tbkt_mix``). Top-level case ``tbkt_store_then_load``. Checker assertions ``a_ar_bucket`` and ``a_aw_bucket``.
   * - DR-22
     - ``HP_BUDGET`` 1,000 written after a high-priority context is enabled, ``HP_WINDOW`` 4,000. The budget is loaded only when a window starts, so the first window runs with the reset values and a low-priority context gets no array cycle for 8,000 cycles.
     - medium
     - The window position and each context's assigned cycles count up and are compared with the present ``HP_WINDOW`` and ``HP_BUDGET`` in every cycle, so a write applies to the running window and a lowered ``HP_WINDOW`` ends a longer window at once (section 6.11).
     - Unit test ``ctx_sched``. Top-level cases ``sched_hp_budget_window``, ``sched_hp_budget_cut`` and ``sched_hp_window_cut``.
   * - DR-23
     - ``QUANTUM`` lowered from 181 to 105 while a context off its turn keeps credit above the new quantum. The scheduler cuts the credit one cycle later, but ``a_kept_credit`` compares it with the quantum of the same cycle and stops the simulation.
     - low
     - The assertion allows the larger of the present and the previous quantum, which is exactly one quantum once the cut has had its cycle.
     - Unit test ``ctx_sched``. Top-level case ``sched_credit_cut_quantum``.
   * - DR-24
     - A context reset while a write-back row of that context waits for its bank. The write-back withdrew the row's requests and loaded the next row in the same cycle, against the lane rule of the scratchpad checker, and the arbiter's age of the withdrawn request passed to the next one.
     - medium
     - A lane request is never withdrawn. The write-back holds a stale row until its words are granted, and the scratchpad performs no access for a granted write of a stopped context, which also drops DMA load words of a reset context already queued.
     - Unit tests ``quantizer`` (epoch change while a request waits) and ``spad`` (contexts stopped under traffic). Top-level case ``reset_ctx_wb_wait``. Checker assertion ``a_aged_request_held``.
   * - DR-25
     - Every unit build takes 125 ps as the minimum delay of each input and output, so a flop-to-flop path between two units with no logic is checked against 250 ps that it does not have.
     - medium
     - None. Hold between units is listed as unchecked in the known issues, because port minima that add up to a real path would need every unit laid out again.
     - None.
   * - DR-26
     - Four backlogged contexts weighted 1:1:2:4 with mixed tiles. The scheduler charged only streaming cycles, while ``BUSY`` counts every assigned cycle, and each turn's restore wait was not charged, so the weight-4 context got up to 3.57 points less than its share of ``BUSY``.
     - medium
     - Every assigned cycle is charged to the deficit counter, and a restore that waits for its own context's save has the wait counted in the switch cost bound as the term ``S`` (section 6.11).
     - Unit test ``ctx_sched``. Top-level cases ``share_busy_1124``, ``share_weighted_1124`` and ``share_weight_change`` (shares of ``BUSY``), and ``preempt_restore_cost_dr2``.
   * - DR-27
     - ``QUANTUM`` 0 and two low-priority contexts at ``WEIGHT`` 0, so a quantum of one cycle, each with two GEMM programs. A context holds the turn with a tile ready and the stager slot free while its last tile still drains past its reservation. Every turn start adds one cycle of credit and the drain cycle takes it away in the same cycle, so the credit stays at zero and no grant is issued for 48 cycles, past the idle bound of 32 (section 6.11).
     - high
     - A drain cycle past the reservation that meets a turn start or a round skip of its context is owed, and all owed cycles are charged in the next cycle without either. Every assigned cycle is still charged.
     - Top-level case ``sched_quantum_one``. Checker assertions ``a_idle_bound`` and ``a_owed_bound``.
   * - DR-28
     - Context 0 at ``TB_RATE`` 64 bytes a cycle stores 16,000 bytes, and context 1, unlimited, starts a 16,000-byte store behind it. ``TB_DEPTH`` of context 0 is then written 64 and ``TB_RATE`` 4. Its next buffered store waits about 61,000 cycles for tokens, and because write addresses left the buffers in order, context 1 issues no address in that time and its store retires 64,081 cycles after the cut.
     - high
     - A write address is taken from the oldest filled buffer whose context is neither stopped nor held for tokens, so a held context keeps back only its own stores, and write data follows the order of the addresses. A context holds at most two buffers without an address, the second only while no other context holds two and no such buffer is held for tokens, so after a cut only a second buffered store waits for tokens, and while it waits every other context stores through one buffer at a time. Limited stores leave one buffer to unlimited ones. The low-priority write limit is applied at the write address, and admission does not count low-priority stores held for tokens, so a held store also keeps no other context's store out through ``LP_WRITE_TAGS`` (section 6.12).
     - Unit tests ``dma`` and ``dma_layout`` (``tbkt_cut``, ``lpcut``). Top-level case ``tbkt_depth_cut_other_store``. Checker assertions of ``scn_dma_wr_chk`` on address order, passing, the low-priority limit and the buffer rules, of which the pick, order and limit properties are also proved in ``scn_dma_wr_bresp``.
   * - DR-29
     - Context 0 alone at low priority, unlimited, stores 65,536 bytes of one row with every ready high, reads 2 to 12 cycles and write responses 2 to 20 cycles after their request. With one buffer without an address per context, each burst's scratchpad reads and fill start only after the write address of the one before, so the 1,024 write beats take 1,590 cycles (41.2 bytes a cycle), also at ``TB_RATE`` 60 bytes a cycle with a bucket that never runs dry.
     - medium
     - A context may hold two buffers without an address, so the reads and fill of its next burst overlap the current one (section 6.12). The second is refused while another context holds two or a buffered store is held for tokens, which keeps the gain of DR-28.
     - Top-level cases ``store_rate_alone``, ``store_rate_alone_long_resp`` and ``store_rate_alone_limited``. Checker assertion ``a_issue_own`` and cover points ``c_second_entry`` and ``c_second_held`` of ``scn_dma_wr_chk``. Unit tests ``dma`` and ``dma_layout`` (``tbkt_cut``, ``lpcut``).

3. Vector row order
===================

In the row order of the vector unit every registered copy of a stage enable
is reset, SOFTMAX, LAYERNORM and attention rows enter without waiting for a
phase of eight cycles, and an S row enters the attention epilogue right after
the rows of a PV or LAST tile. The review cases were written from the
interface specification (sections 6.6, 6.7, 6.13 and 8), the architecture
plan and the microarchitecture document (section 3.3) before the RTL was
read, and the reasons given below were then checked in the RTL of the vector
unit. Each case is a top-level case, run with ``scripts/run_tests.sh`` at
``SEED`` 1. The only fault shown is DR-18. The cases that found no fault are
listed in the following table with the reason the design holds.

.. list-table::
   :header-rows: 1
   :widths: 34 8 40 18

   * - Case worked
     - Severity
     - Reason for no fix
     - Covering test or run
   * - An S row of the next key tile, or of the next query block, enters right behind the rows of a PV or LAST tile, and the S rows of key tile 1 read the running maximum and sum that key tile 0 wrote.
     - none
     - Rows enter the S and PV paths one chunk per cycle from one serializer, and the S path is the longer one, so no output stage holds two chunks and rows leave in order. The loader reads the row values of a PV or LAST row before the S rows behind it enter, and an S row writes them only at its write-back. The row values of key tile t land before the first PV tile of key tile t issues, so the S rows of key tile t + 1 read them after they landed. Measured 7.75 cycles per row for S blocks and at most 7.28 for PV and LAST blocks.
     - ``attn_order_s_behind_last`` (LQ=88, LK=40, D=32)
   * - The same rows while the quantizer holds rows at ``vec_quant_row``, because saves of two other contexts and high-priority copies take the write-back banks.
     - none
     - Every stage takes the registered enable of the same cycle, and the two-row output buffer keeps a free row for the row that leaves in the cycle of the stall. The quantizer held context 0's rows for 15 cycles, and 16 PV tiles and 32 blocks were checked in order.
     - ``attn_order_s_behind_last_wb_stall``
   * - Tiles of two ATTN contexts alternate at ``QUANTUM`` 8, so S rows of one context follow PV or LAST rows of the other and the S rows of both read and write their own row values.
     - none for the order
     - Each S row keeps its row values in the side buffer entry of its sequence number, and at most 11 S rows are in flight in 16 entries. Every output matched the model and 20 blocks left in order. The rate of this case is DR-18.
     - ``attn_order_two_contexts``
   * - Manager reset of one ATTN context while its rows are in the attention epilogue, beside another ATTN context, then a new ATTN in the same partition.
     - none
     - The epilogue keeps the rows of the reset context and the write-back drops them by epoch, and the reset waits until the loader, the block table and the output buffer hold nothing of the context. Four of its rows were in the epilogue at the reset, and both contexts' outputs matched the model.
     - ``attn_order_reset_rows``
   * - SOFTMAX and LAYERNORM rows of up to four contexts, with rows every cycle from the tile reader (MXFP4 input), with gaps (attention reads take the read lanes first) and under write-back stalls, with rows that pass the norm stage unchanged and GELU rows of the array and of tiles.
     - none
     - The per-row values (maximum, reciprocal of the sum, mean, reciprocal standard deviation) are held from chunk 0 to chunk 7 of their row and rows start at least eight cycles apart, so a row never reads a value of the row behind it. Rows of the other operation and passing rows wait for an empty pipeline. The lane count and eps travel with each row, and the eps queue holds 16 rows against at most 12 in flight.
     - ``vec_order_norm_mix``, ``vec_order_norm_mix_wb_stall``, ``vec_order_norm_elementwise_mix``, ``vec_order_same_op_contexts``
   * - SOFTMAX and LAYERNORM tile blocks of two contexts beside an MXFP4 GEMM of 8-cycle tiles, so an array block always waits in the drain buffer behind a tile block.
     - none
     - Array rows win at a block boundary, so an array block waits for at most one tile block. The longest hold of the shadow chain was 274 cycles, within 288.
     - ``vec_order_norm_switch_chain``, ``vec_order_norm_switch_rate``

The reset of the stage enables was read but not shown to fail. The
function units (``scn_vec_exp``, ``scn_vec_recip`` and ``scn_vec_rsqrt``)
reset their enable copy to 0, where the other copies and the registered
enable reset to 1. The two differ only in the first cycle after ``rst_n``,
when no row is in any stage, so no output changes. A block reset with
rows in the vector unit and an ATTN job followed at once by a compute job
of the same context were not run in this review. The second cannot be
built from the case generator, which fences every compute job behind its
own loads.
