=====================================
Scioto-NPU Test Plan
=====================================

1. Checks of every case
=======================

Every top-level case runs in the testbench ``tb_top`` of the verification
document (section 1), against the reference model's expected values. A case
passes only when all of the following hold.

* The memory image after the run equals the model's, bit for bit, on every
  byte that the model lists, and the block writes no line that the model
  does not list. Outputs of a context that faults are left out, and a case
  may mark further outputs as free (section 2.1).
* Every interrupt line rose within the model's least and most rising edges
  and ends at the model's level.
* Every tile commit at the stager matches the next tile of its context in
  the model's tile list, and no context commits past the end of its list.
* Every rule of the memory and host port checks holds in every cycle.
* Every check of the case's host script passes, and its watchdog does not
  expire.
* No assertion of a bound checker fails.

The host script checks are listed in section 2.2, and the cover points that
the cases count in section 2.7. Unit tests and model tests follow their own
rules (sections 3 and 4).

2. Top-level cases
==================

2.1 Case files
--------------

A case is a JSON spec in ``dv/tests/cases/``, named after the case. It gives
a description, the latency profile of the memory model, the contexts with
their granules, seeds, rings, priorities, weights and jobs or descriptor
batches, and optionally memory error ranges, a scheduler quantum, a cycle
limit and a ``script``. ``dv/model/gen_cases.py`` expands it with the
reference model into the case files of the verification document (section
1.3). A case whose spec has a ``script`` is expanded by
``dv/model/scn_model/scenario.py``. Its steps ring a batch of one context
(the model runs the batch at its doorbell), wait for tiles, reset contexts
and issue the checks of section 2.2.

Every context gets a 4 KiB save area at a 4 KiB boundary inside its own
partition unless its spec sets ``save_area`` false. In a case of two or
more contexts, a context whose tile list holds a tile that does not end its
output block can be saved in mid-block, so the generator refuses the case
when that context has no save area, when the area leaves the partition or
when it overlaps a scratchpad range of any of the context's descriptors. A
save outside the partition would be a partition fault, and one over a
tensor would overwrite the context's own data.
A case of the partition fault sets ``save_base`` instead, and the generator
then refuses an area that touches the context's own partition.

The generator also refuses a case whose doorbell would put more descriptors
in a ring than it holds, counted from the last point at which the host
script knew the context drained (its interrupt or a context reset). Such a
tail would wrap and overwrite entries that are still to be fetched. A batch
that a context reset cuts can leave its output unfinished, so the script
marks its outputs as free (``free_outputs``) and they are not compared.

2.2 Host script
---------------

The commands of ``host.cmd`` are listed in the following table. Addresses and
data are hex, counts are decimal, and an omitted response means OKAY.

=============================================== ===================================================
Command                                         Action
=============================================== ===================================================
``W addr data [resp]``                          Register write with all strobes
``WS addr data strb [resp]``                    Register write with the given strobes
``R addr value mask [resp]``                    Register read, compared under the mask
``R_RING addr low high mask name``              Register read, whose masked value must lie from low
                                                to high counted modulo mask + 1, kept as name
``R_SAME addr name``                            Register read, equal to the value kept as name
``WAIT_IRQ ctx cycles``                         Wait for ``irq[ctx]``, fail after the cycles
``CLEAR_IRQ ctx bits``                          Write the bits to the context's ``IRQ_STATUS``
``WAIT cycles``                                 Idle
``POLL addr value mask cycles``                 Read until the masked value matches
``MARK name``                                   Record the current cycle
``RESET_PULSE cycles [addr v]``                 Assert ``rst_n`` between edges for the cycles. With
                                                an address, a read offered in reset must return v
``MEM_ERR low high resp``                       Error range of the memory model
``MEM_LINE addr data``                          Host write of one 64-byte memory line (ring refill)
``LATENCY profile``                             Memory latency profile
``TIMEOUT cycles``                              Cycle limit of the watchdog
``UTIL ctx mark percent``                       Array cycles of the context's tiles on the tile
                                                timeline from the mark to the last rise of
                                                ``irq[ctx]``, printed as ``METRIC utilization``,
                                                fails below the percentage
``WN addr data [resp]``                         Register write with no host delay
``WRITE_UNTIL_OKAY addr data cycles``           Writes with no host delay until OKAY, SLVERR
                                                accepted meanwhile (doorbell during RESETTING)
``RESET_DONE ctx mark``                         Prints the cycles from the end of the context
                                                reset to this line
``WAIT_TILE ctx tile delta cycles lead``        Waits for the commit of a model tile, then until
                                                its end plus delta, less the lead measured for
                                                context ``lead`` (-1 for none)
``LEAD ctx mark``                               Cycles from the mark to the context's next commit
``TILE_SKIP ctx job``                           Next model tile of the context is the first of the
                                                job at this ring position (after a context reset)
``TILE_FREE ctx``                               Commits of a faulted context are not checked
``TILES_DONE ctx``                              Every model tile of the context committed
``EXPECT what ctx min``                         At least min saves, restores, cancels or commits
``CHECK_SAVED ctx``                             The context is off the array in mid-block now
``RESTORE_COST ctx base``                       Every switch that restores the context, from the
                                                end of the outgoing tile to the restoring commit,
                                                against the base plus the late grant, bank waits,
                                                fetch waits and save wait less the outgoing
                                                tile's array cycles (interface specification,
                                                section 6.11), ``METRIC restore_cost``, fails
                                                above the bound, without a restore or when a
                                                restore has no save acknowledge to measure from
``INFLIGHT_AT_IRQ ctx user min``                At least min other streams had bursts open when
                                                ``irq[ctx]`` first rose
``OPEN_NOW user min``                           The stream has at least min bursts open now
``DRAIN user cycles``                           Waits until the stream has no burst open
``START_DELAY ctx mark max``                    Mark to the context's first commit, ``METRIC
                                                start_delay``, fails above max (0 reports only)
``START_AFTER ctx mark min``                    Fails when the first commit came before min
``IRQ_AFTER ctx mark min``                      Fails when ``irq[ctx]`` rose before min
``LATENCY_OF name ctx mark``                    Mark to the last rise of ``irq[ctx]`` as ``METRIC``
``RATIO name num den max``                      Ratio of two latencies in percent, fails above max
``SHARE mark window n tol ctx weight ...``      Shares of array cycles per window after the first
                                                while every context is backlogged, ``METRIC
                                                share``, fails beyond tol points or with fewer
                                                than n windows
``WATCH user``                                  Records every burst of the stream for ``TBKT``
``NO_BURSTS user mark``                         Fails when the stream, watched since an earlier
                                                ``WATCH user``, issued a burst between the mark
                                                and this line
``TBKT user rate depth window``                 Bytes issued per window between the stream's first
                                                and last burst against the bucket bounds of the
                                                interface specification section 6.12
``PRIO_HIGH user``                              Declares a high-priority stream
``TAG_CAP reads writes``                        Checks the open low-priority reads and writes in
                                                every cycle against the caps
``TAG_CAP_REACHED r w``                         Ends the cap check, ``METRIC lp_tags``, fails when
                                                the traffic never reached the numbers
``COUNTERS ctx user``                           Counters from the context page and the manager
                                                page, equal to each other, bytes equal to the
                                                stream's port counts, busy at least the model's
                                                array cycles of the committed tiles
``COUNTERS_SPAN mark``                          Busy counters summed at most the cycles since mark
``STALL_AT_LEAST ctx other``                    Stall at least half the array cycles that the
                                                other context ran between this context's first
                                                and last commit
``WM name addr data strb [resp]``               Register write with the given strobes and no host
                                                delay, with the mark taken at its write response
``IRQ_BY ctx mark cycles``                      Fails unless ``irq[ctx]`` rises between the mark
                                                and the given cycles after it, ``METRIC irq_by``
``MARK_WITHIN later mark cycles``               Fails when the later mark is not within the cycles
                                                after the mark (the case did not reach its state)
``BUCKET user mark rate|depth value``           Bucket setting of the stream from the write
                                                response at the mark, ``-`` for the setting
                                                written before the stream starts
``BUCKET_BOUND user``                           Every burst of the stream against the largest
                                                bucket content its settings allow
                                                (``METRIC bucket_bound``)
``BUCKET_FLOOR user mark stop window``          Bytes per window from the eighth cycle after the
                                                mark to the last burst before ``stop``, at least
                                                the floor of section 6.12 of the interface
                                                specification
``SHARE_FROM mark offset window n tol ctx ...`` Shares of array cycles in n windows from the mark
                                                plus the offset, every context backlogged
                                                throughout, with a weight after each context,
                                                ``METRIC share_from``
``EPI_RATE class bound blocks``                 Worst cycles per row of the blocks of one class
                                                (``gemm``, ``gelu``, ``attn_s``, ``attn_pv``,
                                                ``attn_last``) at the epilogue input, ``METRIC
                                                epilogue_cycles_per_row_<class>``, fails above
                                                the bound or with fewer blocks
``EPI_REPORT``                                  Prints the measurements of ``EPI_RATE`` for every
                                                class and of ``CHAIN_WAIT``, checks nothing
``CHAIN_WAIT cycles``                           Longest run of ``arr_stg_chain_ready`` low,
                                                ``METRIC chain_wait``, fails above the cycles
``QUANT_STALL ctx min``                         Cycles in which the quantizer held a row of the
                                                context at ``vec_quant_row``, ``METRIC
                                                quant_stall``, fails below min
``VEC_BUSY ctx``                                Fails unless rows of the context that entered the
                                                epilogue have not yet left it
``ATTN_ORDER pv blocks``                        Fails when fewer PV tiles were checked against
                                                their P write-back, or fewer attention blocks
                                                against the tile order, than given
``COUNTER_SWEEP cycles ctx user rd wr ...``     Reads every counter of the contexts as HI, LO and
                                                HI from the manager page and the context page
                                                until every context's interrupt line is high.
                                                Each value must be at least the last value read
                                                of its counter from either page and at most its
                                                bound, and every counter must change during the
                                                sweep (``METRIC counter_sweep``)
``COUNTERS_EXACT ctx user rd wr``               Counters from both pages equal to each other,
                                                bytes equal to the model's, busy and stall equal
                                                to the scheduler's counting pulses and to their
                                                definitions on the scheduler's boundary
``IDLE_READY mark later limit``                 Idle scheduler runs with a tile ready between the
                                                marks (``now`` for the present cycle), each from
                                                its first cycle to the next grant, ``METRIC
                                                sched_idle_ready``, fails above the limit. The
                                                cycles with no tile streaming while a tile is
                                                ready are printed as ``METRIC array_idle_ready``
``KEPT_CREDIT ctx mark later limit min``        Turns of the context between the marks, each a run
                                                of its commits with no commit of another context
                                                in between, charged the model's array cycles of
                                                their tiles, ``METRIC kept_credit``, fails when
                                                fewer than min turns are above the limit
``READY_WAIT ctx mark later limit``             From each rise of the context's tile ready
                                                between the marks to its next commit, the array
                                                cycles of the other contexts' tiles, ``METRIC
                                                ready_wait``, fails above the limit or when the
                                                context never waited
``BUSY_SAMPLE name ctx ...``                    Reads ``BUSY`` of each context from the manager
                                                page as HI, LO and HI, kept as name with the
                                                cycles before and after the reads
``BUSY_TRACE name period n ctx ...``            n samples ``name_0`` to ``name_<n-1>``, one
                                                every period cycles
``BUSY_SHARE from to tol ctx weight ...``       Shares of the busy cycles between two samples,
                                                every context backlogged between them, ``METRIC
                                                busy_share``, fails beyond tol points or when
                                                the counts together grew faster than the cycles
``BUSY_DELTA from to ctx min max``              Busy cycles of the context between two samples,
                                                ``METRIC busy_delta``, fails outside the range
``BUSY_GAP name ctx max``                       Longest run of a trace in which the context's
                                                ``BUSY`` did not move, from the end of a sample
                                                or its first ready tile to the start of a later
                                                sample, ``METRIC busy_gap``, fails above max or
                                                when it had no tile ready
``WB_WAIT ctx cycles timeout``                  Waits until a write-back row of the context has
                                                waited the cycles in a row for its bank
``STREAM_DONE ctx user cycles``                 Waits for ``irq[ctx]``, and after the cycles fails
                                                with the bytes, open bursts and last burst of the
                                                watched stream
``TIMED_W at addr data [count]``                Queues writes of the next timed group, AW and W
                                                raised in the given cycle of the group, one after
                                                another with the data counting up
``TIMED_R at addr``                             Queues a read of the next timed group
``TIMED_RUN cycles``                            Runs the timed group with ``bready`` and ``rready``
                                                high and checks every read against the host port
                                                rules (section 2.3), fails after the cycles
``TIMED_CHECKED min``                           Fails when a timed read broke the host port rules
                                                or fewer than min were checked, ``METRIC
                                                host_order``
``TBKT_EVERY user rate depth``                  Bytes issued over every interval from one burst of
                                                the stream to a later one against the bucket bound
                                                of interface specification section 6.12 (``METRIC
                                                tbkt_every``)
``WAIT_AW user mark n cycles``                  Waits for the stream's nth write address after the
                                                mark, fails after the cycles
``WAIT_RANDOM low high``                        Idles for a number of cycles from low to high drawn
                                                from the seed
``AW_PASSING waiting other mark stop min max``  Write addresses of the other stream between the
                                                marks, ``METRIC aw_passing``, fails when a run
                                                without one, the first counted from the mark, is
                                                longer than max cycles, or when fewer than min
                                                fell in the longest run without a burst of the
                                                waiting stream
``W_RATE user mark beats percent``              W beats of the stream after the mark, each given to
                                                the stream of its write address, from the first to
                                                the last, both included, ``METRIC w_rate``. Fails
                                                unless exactly beats of them carry at least the
                                                percentage of 64 bytes per cycle
``END``                                         Waits until every burst on the memory port has
                                                completed, compares memory and interrupts, then
                                                passes
=============================================== ===================================================

The stall check (``STALL_AT_LEAST``) uses half of the other
context's array cycles because readiness cannot be seen from the ports, and
a backlogged context with resident operands is ready for all but the grant
and commit cycles of each switch.

2.3 Case list
-------------

The cases of the basic flow are listed in the following table. Each context sets
up its granules, stream ID, one read and write window over its own 16 MiB of
memory, its ring, a 4 KiB save area inside its own partition and its interrupt
enables, waits for ACTIVE and rings its doorbell. Each GEMM job is DMA_LOAD of
A, of B and of both scale tensors, each waiting on the previous load's event,
then the GEMM waiting on the last load, then DMA_STORE of C (and of C's
scales) waiting on the GEMM with the interrupt bit.

================================ ============================================== ========== ===========================
Case                             Shows                                          Finding    Cover points
================================ ============================================== ========== ===========================
``mxfp4_square_64``              64x64x256 MXFP4 to FP32 end to end             --         4 tiles, 2 K tiles, events
``mxfp4_square_out_mxfp8``       Same shape to MXFP8 E4M3 with output scales    --         MX quantizer, scale runs
``mxfp4_ragged_fp32``            M=40, N=50, K=200 under heavy backpressure     --         lanes past N, rows past M,
                                                                                           padded K block
``mxfp4_ragged_mxfp4``           Ragged shape to MXFP4 with scales              --         E2M1 packing of output
``mxfp4_ragged_mxfp8``           Ragged shape to MXFP8 E5M2 with bias and ReLU  --         epilogue, E5M2 output
``gemm_single_tile_store``       One 32x32x256 tile, then a store waiting on it DR-1       flush of the last block
``dma_unaligned_8k``             8 KiB row from offset 8, stored back           DR-3       seams at 1 KiB and 4 KiB
``dma_offset_sweep``             Rows at every memory offset mod 16             DR-3       all 16 seam offsets
``gemm_scale_pitch_m197``        M=197 and M=40 at the smallest scale pitch,    DR-4       scale pitch check,
                                 then pitch 208 for M=197 is malformed                     padded scale runs
``gemm_scale_pitch_m197_mxfp4``  The same with MXFP4 inputs into MXFP8 E4M3     DR-4       scale pitch check with
                                 and MXFP4 outputs                                         E2M1 operands
``fault_isolation``              Malformed and window faults stop only their    --         syndromes, FAULT interrupt
                                 contexts while a GEMM completes
``slverr_isolation``             SLVERR on one context with another's bursts in --         bus-error drain
                                 flight, the other's output unchanged
``ring_wrap_doorbell``           Ring refilled across its end, doorbell written --         fetch split at ring end
                                 twice while the fetch wraps
``reset_mid_traffic``            ``rst_n`` during a job, a read offered in      DR-6       reset values, first access
                                 reset, then the job runs again                            after reset
``utilization_mxfp4_256``        256x256x2048 MXFP4 as 64 block GEMMs at 200    DR-11      ``METRIC utilization``
                                 cycles read latency, at least 80 % busy
================================ ============================================== ========== ===========================

The cases of the tenant guarantees are listed in the following table. Unless
the table says otherwise, the GEMMs are MXFP4 to FP32, and the outputs of
every context that does not fault are compared bit for bit with the model.

========================================= ============================================== ========== ===========================
Case                                      Shows                                          Finding    Cover points
========================================= ============================================== ========== ===========================
``preempt_long_mxfp4``                    High-priority doorbells inside three output    DR-2       saves, restores
                                          blocks of a 64x64x2048 low-priority job
``preempt_last_tile_end``                 High-priority doorbells swept from 8 cycles    --         no save at a job end
                                          before to 36 after the end of the last tile
                                          of eight single-block jobs
``preempt_during_restore``                A second high-priority context arrives while   --         cancel of a pending
                                          the preempted context's restore tile is                   restore
                                          pending
``preempt_alternate_short_dr2``           Weight 15 with 128-cycle tiles against weight  DR-2,      save and restore at
                                          4 with 8-cycle tiles at QUANTUM 8              DR-10      most long tiles
``preempt_restore_cost_dr2``              The same, with the cost of every switch with   DR-10      ``METRIC restore_cost``
                                          a restore held to its bound (interface                    within its bound
                                          specification, section 6.11)
``preempt_reset_before_restore``          A preempted context is reset and runs a new    DR-6       no stale restore
                                          job in the same partition
``preempt_fault_before_restore``          A preempted context takes a window fault,      DR-6       fault while saved
                                          then a reset and a new job
``fault_window_burst``                    Window fault in mid-load beside three GEMM     --         syndrome, drain, other
                                          contexts                                                  streams in flight
``fault_malformed_desc``                  Reserved bit set, own load in flight           --         as above
``fault_watchdog_expiry``                 Event wait that nothing signals, limit 1,500   DR-7       as above, not before
                                                                                                    the limit
``fault_slverr_burst``                    SLVERR on the fifth burst of a 16 KiB load     --         as above
``fault_decerr_burst``                    DECERR on the fifth burst of a 16 KiB load     --         as above
``fault_doorbell_after_malformed``        Context 1 faults on a NOP with a reserved bit  --         ``doorbell_faulted``
                                          set. A doorbell within its ring then sets TAIL
                                          and fetches nothing: no burst of its stream,
                                          no write by the store that it rang, HEAD,
                                          RETIRE and the syndrome unchanged. A doorbell
                                          19 entries ahead of RETIRE leaves TAIL
                                          unchanged and sets only OVERFLOW. Then a
                                          context reset through the context page and a
                                          new MXFP4 GEMM, while context 0 runs two GEMMs
                                          throughout
``fault_doorbell_after_window``           Context 2 takes a window fault on the last     --         as above
                                          descriptor of a batch. A doorbell then refills
                                          its 16-entry ring across the ring end, which
                                          sets TAIL and fetches nothing. A doorbell
                                          equal to TAIL has no effect, and one at RETIRE
                                          (behind HEAD) leaves TAIL unchanged and sets
                                          only OVERFLOW. Then a context reset through
                                          the manager page and a new MXFP8 GEMM, beside
                                          MXFP8 and INT8 GEMMs of context 0
``fault_doorbell_malformed_mid_range``    Context 1 faults on a malformed NOP that four  --         ``doorbell_faulted``, HEAD
                                          more rung descriptors follow, so HEAD may lie             between its bounds
                                          anywhere from the next entry to TAIL. Two
                                          doorbells while FAULTED, the second across the
                                          ring end, set TAIL and fetch nothing, HEAD
                                          keeps its first value, and doorbells at RETIRE
                                          and 17 entries past it set only OVERFLOW. Then
                                          a context reset through the context page and a
                                          new MXFP4 GEMM, while context 0 runs two GEMMs
``fault_doorbell_window_mid_range``       Context 2 takes a window fault on a load that  --         as above, TAIL taken back
                                          three more rung descriptors follow. Two
                                          doorbells while FAULTED, the second across the
                                          ring end, one equal to TAIL, one at the
                                          highest HEAD that the fault allows, which
                                          takes TAIL back, and one at RETIRE, which sets
                                          only OVERFLOW. Then a reset through the
                                          manager page and a new MXFP8 GEMM beside two
                                          GEMMs of context 0
``fault_doorbell_fetch_error_mid_range``  SLVERR on the fetch of the first of 20 rung    --         as above, fetch stopped
                                          NOPs of a 32-entry ring. Two doorbells while              inside the rung range
                                          FAULTED, the second across the ring end, and
                                          overruns past the ring and at RETIRE, then a
                                          reset through the context page and a new MXFP4
                                          GEMM beside two GEMMs of context 0
``reset_ctx_tile_dma``                    Context reset with a tile in the array and     DR-6       reset drain, doorbell
                                          its load open, doorbell retried until the                 at the end of RESETTING
                                          reset ends, new job in the same partition
``reset_ctx_mid_epilogue``                Context reset 40 cycles after the last K tile  DR-6       no stale write-back
                                          of its first output block, while the block is             into a new job
                                          in the epilogue and write-back, then a new job
                                          in the same partition
``reset_block_three_contexts``            ``rst_n`` while three contexts run, a read     --         block reset in traffic
                                          offered in reset, then every job again
``wdog_stuck_event``                      Watchdog fault no earlier than its limit       DR-7       watchdog expiry
``wdog_starved_weight1_dr7``              Weight 1 with a 20,000-cycle limit waits over  DR-7       no watchdog while
                                          20,000 cycles behind seven weight-15 contexts             waiting for a grant
``share_weighted_1124``                   Weights 1:1:2:4 with MXFP4 K=2048, INT8 K=512, DR-10      ``METRIC busy_share``
                                          MXFP4 K=480 and MXFP4 K=1024 tiles, ``BUSY``
                                          read through the manager page at the
                                          doorbells and every 100,000 cycles after,
                                          every window after the first within 3 points
``iso_hp_mxfp8_64``                       High-priority 64x64x512 MXFP8 GEMM and store   DR-5,      ``METRIC start_delay``,
                                          while seven low-priority contexts saturate the DR-9       ``iso_completion``
                                          array and the port after fetching across their
                                          ring ends, start within 1,000 cycles and
                                          completion within 125% of standalone
``iso_hp_mxfp4_64``                       The same with MXFP4 operands                   DR-5,      as above
                                                                                         DR-9
``iso_hp_mxfp8_64_lp_attn``               The same job rung three times while contexts   DR-5,      as above, ATTN
                                          1, 3 and 5 run ATTN (D of 32, 64 and 256) and  DR-9       epilogues ahead of the
                                          the other four GEMMs with loads and copies                high-priority blocks
``preempt_attn_split_s``                  A high-priority GEMM rung while the first K    --         save and restore of an
                                          range of an S tile with D=288 runs, so the                S block
                                          ATTN context is saved in mid-block
``preempt_gemm_int8_out``                 A high-priority GEMM rung inside the only      --         save and restore of a
                                          output block of an MXFP8 GEMM with INT8                   block whose output
                                          output                                                    format is not FP32
``tbkt_rate_window``                      16 bytes per cycle with a 4 KiB bucket beside  --         ``METRIC tbkt``
                                          an unlimited context, per 2,048-cycle window
``tbkt_lp_tag_caps``                      Six low-priority streams at 200 cycles of      DR-5,      ``METRIC lp_tags``
                                          latency never hold more than 14 reads and 4    DR-9
                                          writes while a high-priority context is
                                          enabled
``counters_two_contexts``                 Counters of two contexts against the port      --         both pages, kept over a
                                          counts and the model's tile cycles                        context reset
``wdog_limit_change``                     ``WDOG_LIMIT`` of a stuck context lowered from --         ``METRIC irq_by``, limit
                                          1,000,000 to 1,000 after about 3,000 counted              raised before expiry
                                          cycles faults within 12 cycles of the write
                                          response, and one raised from 3,000 to 9,000
                                          before expiry does not fault before 9,000
``tbkt_rate_cut_raise``                   After a gap that fills the bucket,             --         ``METRIC bucket_bound``,
                                          ``TB_RATE`` cut from 16 to 4 bytes per cycle              ``bucket_floor``
                                          and ``TB_DEPTH`` from 16 KiB to 2 KiB in
                                          mid-load, then ``TB_RATE`` raised to 24 bytes
                                          per cycle
``tbkt_depth_gap``                        ``TB_DEPTH`` cut from 16 KiB to 2 KiB in       --         ``METRIC bucket_bound``,
                                          mid-load, then a gap of twelve GEMMs that                 refill past the new depth
                                          would refill the old depth before the next
                                          load
``tbkt_rate_change``                      The cut of ``tbkt_rate_cut_raise`` without the --         ``METRIC bucket_bound``,
                                          gap, then an idle gap, a second doorbell and              ``bucket_floor``, fetch
                                          the raise, so the fetch of the second batch               after a refill
                                          meets a full bucket
``counters_read_while_counting``          Every counter of contexts 2 and 5 read as HI,  DR-16      ``METRIC counter_sweep``,
                                          LO and HI from both pages while both run                  both pages, unaligned
                                          GEMMs, loads and unaligned copies, then bytes             copies
                                          against the model and busy and stall against
                                          their definitions
``sched_work_conserving``                 Short MXFP4 tiles whose operands arrive from   --         ``METRIC sched_idle_ready``,
                                          memory at 200 cycles of latency beside long               ``array_idle_ready``
                                          MXFP8 tiles with resident operands, every idle
                                          scheduler run with a tile ready within 32
                                          cycles of its grant, every wait of the short
                                          context within one turn of the other
``sched_kept_credit_slow_loads``          Rounds of four one-tile INT8 GEMMs and one of  --         ``METRIC kept_credit``,
                                          six 64-cycle tiles, each loaded at 200 cycles             ``sched_idle_ready``,
                                          of latency behind the store of the GEMM                   ``ready_wait``,
                                          before, beside 256-cycle MXFP8 tiles of a                 ``busy_delta``
                                          weight-2 context with resident operands at
                                          ``QUANTUM`` 256, every six-tile GEMM in a turn
                                          above one quantum and one tile
``share_weight_change``                   Weights 1:3 of two backlogged contexts         --         ``METRIC busy_share``
                                          rewritten to 3:1, ``BUSY`` over the
                                          100,000-cycle window from the eighth cycle
                                          after the last write response within 3
                                          points of the new shares
``sched_hp_budget_window``                ``HP_WINDOW`` 4,000 and ``HP_BUDGET`` 1,000 of --         ``METRIC busy_gap``,
                                          a high-priority context beside a low-priority             ``busy_delta``
                                          one, ``BUSY`` of both read every 500 cycles
                                          for 8,000 cycles, the low context never
                                          without array cycles for longer than the bound
                                          below
``sched_hp_budget_cut``                   ``HP_BUDGET`` of a high-priority context that  --         ``METRIC busy_gap``
                                          holds the array cut from 50,000 to 1,000 in
                                          mid-window, the low context served within the
                                          bound below plus the 8 settling cycles
``sched_hp_window_cut``                   ``HP_WINDOW`` cut from 100,000 to 4,000 after  --         ``METRIC busy_delta``
                                          the high context spent its budget of 1,000, at
                                          least two budgets of ``BUSY`` for it and two
                                          tiles for the low context in the 12,000 cycles
                                          from the eighth cycle after the write
``sched_credit_cut_quantum``              Two high-priority contexts at weights 2 and 1  --         kept credit cut after a
                                          and a low one at ``QUANTUM`` 181, WEIGHT of               lower quantum
                                          the second raised to 4, then ``QUANTUM`` cut
                                          to 105 about 1,200 cycles later, no checker
                                          fires
``sched_quantum_one``                     ``QUANTUM`` 0 and two low contexts at WEIGHT 0 --         ``IDLE_READY``, idle
                                          (a quantum of one cycle), eight rounds of two            bound at a quantum
                                          random-format GEMM programs each, outputs                of one cycle
                                          exact and every idle run with a tile ready
                                          granted within 32 cycles
``reset_ctx_wb_wait``                     Four contexts of 32-row MXFP4 and INT8 GEMMs,  --         fault containment,
                                          one reset through ``CONTROL`` 20 times, each              write-back row dropped
                                          once a write-back row of it has waited one to             at a reset
                                          four cycles for its bank, the others' outputs
                                          exact
``share_busy_1124``                       Weights 1:1:2:4 with E4M3 x E5M2 K=1024, MXFP4 --         ``METRIC busy_share``
                                          K=2048, INT8 K=960 and E2M1 with E4M3 scales
                                          K=1536 tiles, ``BUSY`` read through the
                                          manager page, three 100,000-cycle windows from
                                          8,000 cycles after the doorbells within 3
                                          points
``host_order_overlap``                    A write of ``HP_WINDOW`` done 0 to 3 cycles    --         ``METRIC host_order``
                                          before a read's AR and a second write 1 to 4
                                          cycles after it, all 16 spacings, each read
                                          equal to the first write and a later read to
                                          the second
``host_order_write_stream``               A write, a read and then 80 writes back to     --         ``METRIC host_order``
                                          back, to ``HP_BUDGET`` of context 3 and to
                                          ``HP_WINDOW``, the read answered within its
                                          bound with the first write's value
``lp_tags_unaligned_load``                ``LP_READ_TAGS`` 1 with an idle high-priority  --         ``METRIC lp_tags``
                                          context, a low-priority load of 2,000 bytes
                                          from 5 bytes past a 64-byte boundary at 60
                                          cycles of read latency completes and is
                                          stored back
``lp_tags_unaligned_contexts``            The same load in three low-priority contexts   --         ``METRIC lp_tags``
                                          at ``LP_READ_TAGS`` 2
``tbkt_store_then_load``                  ``TB_RATE`` 5,899 and ``TB_DEPTH`` 3,205, a    --         ``METRIC tbkt_every``,
                                          16,000-byte store from a full bucket and then             ``bucket_bound``
                                          a 16,000-byte load at 2 to 12 cycles of
                                          latency, within the bucket bound over every
                                          interval and never issued while the bucket
                                          is negative
``tbkt_depth_cut_other_store``            Four rounds of two 16,000-byte stores at one   --         ``METRIC irq_by``,
                                          W ready cycle in ten, ``TB_DEPTH`` of the                 ``aw_passing``,
                                          limited context cut to 64 and ``TB_RATE`` to              ``tbkt_every``,
                                          4 in mid-store, the unlimited context's store             ``bucket_bound``
                                          done within 8,000 cycles and its write
                                          addresses passing the waiting bursts
``store_rate_alone``                      One unlimited low-priority context alone       --         ``METRIC w_rate``
                                          stores a 65,536-byte row from the scratchpad
                                          to a 4 KiB boundary with every memory port
                                          ready high and write responses 2 to 20 cycles
                                          after the last beat, its 1,024 W beats from
                                          first to last at 90% or more of 64 bytes per
                                          cycle
``store_rate_alone_long_resp``            The same with write responses 150 to 250       --         ``METRIC w_rate``
                                          cycles after the last beat
``store_rate_alone_limited``              The same at ``TB_RATE`` 60 bytes per cycle     --         ``METRIC w_rate``,
                                          with the reset ``TB_DEPTH`` of 16 KiB, a                  ``tbkt_every``,
                                          bucket that the store never empties, within               ``bucket_bound``
                                          the bucket bound throughout
========================================= ============================================== ========== ===========================

The settings cases check the rule of interface specification section 8.1
that every decision from the eighth cycle after a write response uses the
new value. The testbench takes the cycle of the write's B handshake as its
mark. A memory burst counts as decided in the cycle of its address
handshake, which is when the specification subtracts its length from the
bucket. The interrupt line rises 4 cycles after a watchdog expiry (interface
specification, section 6.11), so ``wdog_limit_change`` allows those 4 cycles
on top of the 8 cycles of the rule. Sharing is checked in one window of the
required 100,000 cycles with the required 3 points, and a 20,000-cycle
window before the change is held to 10 points of the old weights to show
that the change was a real one. Tiles of one 128-cycle K range per output
block keep both quanta above one tile and avoid saves.

The high-priority budget cases read ``BUSY`` through the host port, so their
figures are the counts that software sees. A backlogged low-priority context
beside one high-priority context can go without array cycles while the high
context spends its ``HP_BUDGET`` and the tile that crosses it at the start
of a window (interface specification, section 6.11). Just before that, the
high context may hold one turn at the low level (two quanta and one tile of
charged cycles), or, when it became ready late in the window before, a
budget and a tile that ran out at that window's end. The limit of
``BUSY_GAP`` is the larger of the two plus one budget and one tile, and 187
cycles for a restore at its base cost, the 32 idle cycles of the scheduler
bound and 37 cycles for bank and fetch waits. That gives 2,768 cycles for
``HP_BUDGET`` 1,000 and 256-cycle tiles at ``QUANTUM`` 256 and weight 1.
A run counts only from the end of one sample to the start of a later one,
and not before the context first has a tile ready at the scheduler, so the
check can miss a gap but never reports one that did not happen.
``sched_hp_window_cut`` relies on the rule that a ready high-priority context
wins until it has been assigned ``HP_BUDGET`` cycles in its window, and from
any cycle after the new value is used, 12,000 cycles hold two whole windows
of 4,000.

The sharing cases measure the fair-share target on ``BUSY``, which counts
the cycles in which the array is assigned to a context, restore waits and
bubbles included, and which the scheduler charges. ``BUSY`` of every context
is read through the manager page at the start of every window, and every
context must still have a tile left when a checked window ends.
``share_weighted_1124`` starts its windows at the doorbells and leaves out
the first, and its stimulus lasts for two more. ``share_busy_1124`` starts them 8,000
cycles after the doorbells and checks three. Memory latency does not reach
the array in either case, because the operands stay resident.

``reset_ctx_wb_wait`` places each reset by the write-back wait counter of
``tb_epi_probe`` (``wb_spad_req`` valid without ``spad_wb_req_ready``), so that
it meets a row that waits for its bank in every run. The outputs of the
batches that a reset cuts are free. Rows of the reset context wait at most
four cycles under this load, and the reset write is taken one cycle after
the trigger, so 13 of the 20 resets are placed after a wait of three cycles
to land while the row still waits. After each trigger the case prints the
whole wait of the row and the cycle in which the host port took the reset
write.

The bucket check keeps, cycle by cycle from the stream's first burst, the
largest content that the bucket can hold: it starts at the largest depth set
so far, gains the rate up to the depth in every cycle, and loses the length of
every burst at its address, descriptor fetches included. During the eight
settling cycles of a write the larger of the old and the new value is taken. A
burst issued while this bound is negative fails the case. The bound is only as
sharp as its least value before a burst, which the case prints. It is near
zero once the bucket has been full, so ``tbkt_rate_cut_raise`` and
``tbkt_depth_gap`` let a gap of GEMMs fill the bucket before the writes. The
floor check takes windows from the eighth cycle after a write to the last
burst before a mark and requires at least ``T × TB_RATE / 256 − TB_DEPTH −
1,024`` bytes in each, as interface specification section 6.12 gives for a
stream that waits for tokens only.

The host order check applies interface specification section 2.2 to the
handshakes that the port shows. A write is done in the cycle in which the
later of its AW and W is accepted. A read must return the value of the last
write to its address that was done in or before the cycle of its AR
handshake, because a write done while the read waits is applied after it is
sampled. The read may be sampled once no such write waits, the response of
the last of them rose three cycles earlier and the previous read response
has been taken, so ``rvalid`` must rise within 3 cycles of the latest of the
AR handshake, that response plus 3 and the previous read response plus 1. A
read offered while no other read is outstanding must be accepted in the
cycle it arrives, as a read that arrives with a write is. The timed reads
are of plain registers, sampled 1 cycle after AR.

The interval bucket check (``TBKT_EVERY``) takes every pair of bursts of
the stream, reads and writes together, and compares the bytes from the
first one's address cycle to the second one's, both included, with
``TB_DEPTH + T × TB_RATE / 256 + 1,024``. When the stream has ``BUCKET``
settings, they replace the rate and depth of the line. The tokens of an
interval are then summed cycle by cycle with the larger rate in the eight
settling cycles of a write, and the depth is the largest one set by the
interval's first cycle.

The store rate cases hold a context that stores alone to the rate of the
memory port. No other context is enabled, and the memory model keeps
``awready``, ``wready`` and ``arready`` high in every cycle, ``wready`` also
while no write address waits. Reads return 2 to 12 cycles after their
address, and write responses 2 to 20 cycles after the last beat
(``fast12_b20``) or 150 to 250 cycles (``fast12_b250``). The W channel
carries no ID, and its beats follow the order of the write addresses
(interface specification, section 2.3), so the testbench gives each beat to
the stream of the oldest write address whose data is not complete.
``W_RATE`` counts the cycles from the first W beat of the store to its last,
both included, and requires the 1,024 beats to carry at least 90% of 64 bytes
per cycle (57.6). That leaves room for small gaps between bursts, but not for
a rule that holds a lone context below the port. In the limited case the
bucket is full when the store starts and gains 60 bytes per cycle, so it
loses at most a few KiB of its 16 KiB during the store and only the port can
hold the store back.

The isolation cases measure the standalone latency first, in the same run with
the other contexts idle, from the doorbell of the GEMM and store to the rise
of the interrupt. The loaded run is rung once the last low-priority context
has started its GEMMs. In ``iso_hp_mxfp8_64_lp_attn`` each of the three loaded
runs is rung at the commit of an S tile of one ATTN context, so that the
high-priority job arrives while that S block drains into the softmax epilogue.
Each run is checked against the start and completion limits on its own, and
``START_AFTER`` checks that every ATTN context committed tiles after the
doorbell it straddles. The low-priority GEMM contexts of this case store their
outputs behind a fenced DMA_STORE, so that their saved and restored blocks are
compared with the model. Faulting contexts ring their doorbell 150 cycles
after the others, so that their fault meets bursts of at least two other
streams, which ``INFLIGHT_AT_IRQ`` checks.

The faulted-doorbell cases judge in three ways that nothing is fetched. No
burst of the context's stream is issued after the doorbell (``NO_BURSTS``),
HEAD reads the value that it held at the fault, and the rung batch holds a
DMA_STORE, whose write would be an unexpected write in the memory
comparison. HEAD is not fixed by the fault, because the descriptors rung
behind the faulting one may not all have been fetched when the fetch stopped
(interface specification, section 6.10). The first read after the fault must
therefore lie from the entry after the faulting descriptor to the tail of the
last doorbell taken while ACTIVE (``R_RING``), and every later read must equal
it (``R_SAME``). ``CTX_STATUS`` must show the context busy with its interrupt
line low. The generator refuses a doorbell whose tail lies between these
bounds, because its outcome would depend on where the fetch stopped.

The counter and scheduler checks read the scheduler's boundary through the
probe ``tb_sched_probe`` of the testbench: ``cmd_sched_tile_ready``, ``stg_sched_slot_free``,
``stg_sched_pending_valid``, ``sched_cmd_grant_valid``, ``cmd_sched_tile_valid``,
``stg_sched_owner_valid`` and ``stg_sched_owner_ctx``, and the counting
pulses ``sched_fault_busy_inc`` and ``sched_fault_stall_inc``. In
``counters_read_while_counting`` a busy or stall value read during the sweep
must not exceed the pulses sent so far, and a byte count must not exceed
the bytes of the stream's beats on the memory port so far nor the model's
total. After the work ends the bytes must equal the model's totals, which
count the 64 bytes of every fetched descriptor, the bytes that each
DMA_LOAD uses and the bytes that each DMA_STORE writes, so the unaligned
copies tell a count of used bytes from a count of whole beats. Busy must
equal the cycles in which the stager reports the array assigned to the
context, and stall the cycles in which the context has a tile ready while
the array is not assigned to it. No low half of a counter wraps within
the case, so the sweep never sees two HI values differ, and the retry of the
read rule is taken only in the ``fault_ctr`` unit test.
``sched_work_conserving`` takes an idle scheduler
cycle as one with the slot free, no tile pending and no granted tile between
its grant and the stager's ``cmd_sched_tile_valid``. The limit of its ready
wait is one turn of every other context (two quanta and one tile of charged
cycles, interface specification section 6.11) and one more tile for the tile
that streams when the wait starts, 1,024 cycles for the one other context at
weight 1 with 256-cycle tiles.

``sched_kept_credit_slow_loads`` checks the credit that a holder keeps when
it hands on the turn with work left (interface specification, section
6.11). Its context 0 runs at weight 1 and ``QUANTUM`` 256. It has four
rounds, each of four INT8 GEMMs of one 64-cycle tile followed by one INT8
GEMM of six such tiles. The store of each GEMM waits for the GEMM at the
head of the DMA queue, so the loads of the next GEMM start only after it,
and the next GEMM waits in the compute queue, so the context keeps its work
while it has no tile ready. Every GEMM therefore ends a turn.

A turn that starts with at most one quantum holds at most 319 array cycles
(one quantum and one tile, less one), whatever the overhead of its tiles.
Its last tile is granted while less than a quantum is charged, and by then
every earlier tile of the turn has entered the stager and been charged at
least its array cycles, so the earlier tiles hold fewer than 256 array
cycles. A six-tile GEMM (384 array cycles) therefore needs two such turns.

With credit kept, each one-tile GEMM adds one quantum less its charged
cycles to the credit. The last turn of a six-tile GEMM leaves a debt of less
than one tile and the overhead of two tiles. Four one-tile GEMMs then lift
the credit to the one quantum that a holder can keep whenever the overhead
of each tile is below 74 cycles. The next six-tile GEMM starts a turn with
two quanta and is granted its fifth tile while its first four have been
charged less than 512 cycles, which holds while their overhead is below 256
cycles in all. ``KEPT_CREDIT`` therefore requires four turns of
context 0 above 319 array cycles. Context 1 runs at weight 2, so that its
debt never reaches its quantum and it never passes a turn, which would join
two turns of context 0 on the tile timeline. ``BUSY`` of context 1 must grow
in the 2,000 cycles after context 0 ends, to show that it was still
backlogged.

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

2.4 Format cases
----------------

The format cases check every input pairing and every output format without
running the full cross product. The quantizer sees only FP32 rows, so an
output format depends on the pairing only through the INT8 path. Each
pairing therefore gets one case of three jobs with ragged M, N and K, each
into a different output format, and every output format is reached from at
least two pairings and from the INT8 path where it applies. The jobs of these
cases use the job kind ``mm``: every scratchpad tensor is laid out in memory
as in the scratchpad and moved by one DMA_LOAD without events, the GEMM
carries the fence bit, so it starts when every load has completed, and the
output and its scales are stored whole, gaps included. The CONV, ATTN and
VECTOR jobs of section 2.5 are submitted the same way. The matrix is given
in the following table.

===================== ====================== ======= ======= ========== ========== ======= ========
Case                  Pairing                FP32    INT8    MXFP8 E4M3 MXFP8 E5M2 MXFP4   Format 5
===================== ====================== ======= ======= ========== ========== ======= ========
``fmt_int8``          INT8, column scales    x       x                                     x
``fmt_e4m3_e4m3``     E4M3 x E4M3            x               x                     x
``fmt_e4m3_e5m2``     E4M3 x E5M2            x       x                  x
``fmt_e5m2_e4m3``     E5M2 x E4M3            x               x                             x
``fmt_e5m2_e5m2``     E5M2 x E5M2            x                          x          x
``fmt_mxfp4``         MXFP4                          x                  x                  x
``fmt_nvfp4``         E2M1, E4M3 per 16      x               x                             x
===================== ====================== ======= ======= ========== ========== ======= ========

Each x of the matrix is a job of the case and hits the cover point
``tile_<pairing>_x_<output>`` of that pairing and output format (section
2.7), and a job whose K is not a multiple of 32 hits ``tile_k_ragged``. The
format 5 job of ``fmt_int8`` adds bias and GELU. K takes values from 37 to
1,000, most of them not a multiple of 32 or 16 (``fmt_nvfp4`` pads K=200 to
13 half blocks, so its last span holds 16 elements). Two jobs read B stored
K×N, and the latency profile alternates between ``random`` and
``backpressure``.

The directed format cases are listed in the following table.

=========================== ================================================ ========== ===========================
Case                        Shows                                            Finding    Cover points
=========================== ================================================ ========== ===========================
``fmt_nan_scales``          E8M0 0xFF from A and from B, E4M3 scales 0x7F    --         NaN span, NaN block scale
                            and 0xFF, NaN and infinite tensor scales, NaN                of the output
                            and infinite INT8 column scales with a zero sum
``fmt_scale_range``         Scale sums past 2^128 and below 2^-149,          --         overflow to infinity,
                            subnormal results, subnormal E4M3 scales,                    subnormal sums, quantizer
                            tensor scales of 2^-125 and 2^104                            with subnormal block maximum
``fmt_special_elements``    E5M2 infinities of both signs in one span,       --         infinity flags, NaN
                            infinity times zero, infinities in later spans,
                            E4M3 and E5M2 NaN elements
``fmt_int8_extremes``       INT8 sums past 2^24 from -128, -127 and 127,     --         RNE of the INT32 sum,
                            with and without column scales, INT8 output                  INT8 saturation
``fmt_large_then_small``    Per format, one span that sets the accumulator   DR-8       one rounding per span,
                            and then spans just below half an ulp, and an                one rounding of the INT8
                            INT8 sum of 2^24 + odd with a column scale                   column scale
``fmt_nvfp4_k16_contexts``  E2M1 with E4M3 scales per 16 at K = 48 and 80,   DR-12,     lone last half with its
                            tiles alternating with INT8, MXFP4 and MXFP8     DR-13      zero half, format and
                            tiles of two other contexts                                 context switch at a tile
                                                                                        boundary
=========================== ================================================ ========== ===========================

The INT8 accumulator cannot wrap, because K is at most 65,535 and a product
is at most 2^14 (section 7.5.5 of the interface specification), so no case
tries to wrap it.

2.5 CONV, ATTN and VECTOR cases
-------------------------------

The CONV, ATTN and VECTOR cases are listed in the following table. Channel
counts that are not a multiple of 32 leave channels unused in the padded
channel pitch. Those channels hold zero in the weights and random finite
values in the input.

=============================== ====================================================== ===========================
Case                            Shows                                                  Cover points
=============================== ====================================================== ===========================
``conv_stride2_pad_mxfp8``      3x3, stride 2, padding 1, 0, 2, 1, 40 channels, E4M3 x padded positions, bias,
                                E5M2, bias and ReLU, MXFP8 E4M3 out                    ReLU
``conv_dilated_groups2_mxfp4``  3x3, dilation 2, two groups of 20 channels, MXFP4,     groups, dilation, GELU
                                bias and GELU, FP32 out
``conv_depthwise_int8``         Six groups of one channel, 3x2, stride 1 and 2,        groups equal to channels,
                                dilation 2 and 1, INT8 with column scales and bias     INT8 epilogue
``conv_nvfp4_mixed_stride``     2x3, 48 channels, E2M1 with E4M3 scales and tensor     mode 2 padding scale 0x38,
                                scales, format 5 out                                   format 5 scale planes
``conv_e5m2_k_tiles``           3x3 over 33 channels (K=576, tiles end inside the      K tiles across kernel
                                kernel), E5M2 inputs, MXFP4 and FP32 out               positions
``conv_e4m3_groups_bias_relu``  Five groups of one channel, 2x3, dilation 1 and 2,     MX scale planes per group,
                                padding 1, 0, 3, 1, E4M3 x E4M3, bias and ReLU, MXFP8  bias and ReLU after groups
                                E5M2 out
``conv_int8_stride2_gelu``      3x3, stride 2, padding 0, 2, 1, 0, 45 channels, INT8   INT8 epilogue with GELU
                                with column scales, bias and GELU, FP32 out
``conv_nvfp4_groups2_relu``     3x3, dilation 2, two groups of 40 channels (K=576),    two E2M1 K tiles, mode 2
                                E2M1 with E4M3 scales and tensor scales, bias and      with groups
                                ReLU, FP32 out
``conv_e5m2_dilated_gelu``      3x2, dilation 2 and 1, stride 1 and 2, 50 channels,    E5M2 with GELU
                                E5M2 x E5M2, bias and GELU, format 5 out
``conv_nvfp4_k16_contexts``     3x3 over 16 channels and 1x3 over 48 channels, E2M1    a zero half at the end of
                                with E4M3 scales and tensor scales, FP32 and format 5  every kernel position,
                                out, beside INT8 and MXFP8 tiles of another context    context switch (DR-12)
``attn_seq32_d64_mxfp8``        LQ=LK=32, D=64, E4M3 Q, K and V, FP32 out              one key tile
``attn_seq32_d64_mxfp4``        LQ=20, LK=32, D=64, MXFP4 Q and K, E4M3 V, MXFP8 E5M2  ragged queries in one tile
                                out
``attn_seq32_d128_mxfp4``       LQ=LK=32, D=128, MXFP4 Q and K, E5M2 V, FP32 out       four PV tiles
``attn_seq32_d128_mxfp8``       LQ=LK=32, D=128, E5M2 Q, K and V, format 5 out         E5M2 scores
``attn_seq77_d64_mxfp8``        LQ=LK=77, D=64, E4M3 x E5M2, E4M3 V, MXFP4 out         masked keys with FP8
``attn_seq77_d128_mxfp4``       LQ=LK=77, D=128, MXFP4 Q and K, E5M2 V, MXFP8 out      masked keys, ragged queries
``attn_seq256_d64_mxfp8``       LQ=50, LK=256, D=64, E5M2 x E4M3, E5M2 V and out       eight key tiles, rescale
``attn_seq256_d128_mxfp4``      LQ=33, LK=256, D=128, MXFP4, E4M3 V, format 5 out      four PV tiles per key tile
``vec_elementwise``             FP32, MXFP4 and MXFP8 E5M2 rows with scale, bias, ReLU MX input decode, ragged
                                and GELU, into MXFP8, FP32 and format 5                columns
``vec_elementwise_ragged``      One row of 3 MXFP8 E4M3 lanes with ReLU into INT8, 65  one row, one row past two
                                FP32 rows of 33 lanes with GELU into MXFP8 E5M2        row tiles
``vec_softmax``                 29 FP32 lanes, 32 MXFP8 lanes and a single lane        lane masks of the tree
``vec_layernorm``               24 FP32 lanes, 32 MXFP8 E5M2 lanes into INT8, 5 lanes  reciprocal of n, eps
``vec_dwconv``                  FP32 3x3 stride 2 with scale, bias and ReLU, MXFP8     padding, dilation,
                                E4M3 3x2 dilation 2 into MXFP4                         channels past 32
``vec_dwconv_mx_gelu``          MXFP4 5x1 dilation 2 by stride 2 with bias and GELU    MXFP4 and E5M2 pixels,
                                into MXFP8, MXFP8 E5M2 2x3 stride 2 with scale over    asymmetric padding, GELU
                                70 channels into FP32
``vec_dwconv_mx_int8``          20 MXFP8 E5M2 channels 2x2 with bias and GELU into     MX scale planes, two lane
                                INT8, 64 MXFP4 channels 3x1 stride 2 with scale into   groups
                                format 5
=============================== ====================================================== ===========================

The ATTN inputs are normal values quantized by the quantizer rules, with the
score scale ``1/sqrt(D)``, so that the softmax is neither flat nor one-hot.

2.6 Requirement coverage
------------------------

The requirements ask for the CONV, ATTN and VECTOR cases in the following
table at the top level, each compared bit for bit with the model. Every pair
of sequence length, head size and operand format of ATTN is reached by at
least one case. Their results are those of ``make test`` (verification
document, section 7).

====================================== ===============================================================================
Requirement                            Cases
====================================== ===============================================================================
CONV stride 1                          ``conv_dilated_groups2_mxfp4``, ``conv_e4m3_groups_bias_relu``,
                                       ``conv_nvfp4_groups2_relu``, ``conv_e5m2_k_tiles`` (first job)
CONV stride 2                          ``conv_stride2_pad_mxfp8``, ``conv_int8_stride2_gelu``, ``conv_e5m2_k_tiles``
                                       (second job), and on one axis ``conv_depthwise_int8``,
                                       ``conv_nvfp4_mixed_stride``, ``conv_e5m2_dilated_gelu``
CONV dilation 1                        ``conv_stride2_pad_mxfp8``, ``conv_int8_stride2_gelu``, ``conv_e5m2_k_tiles``
CONV dilation 2                        ``conv_dilated_groups2_mxfp4``, ``conv_nvfp4_groups2_relu``, and on one axis
                                       ``conv_depthwise_int8``, ``conv_nvfp4_mixed_stride``,
                                       ``conv_e4m3_groups_bias_relu``, ``conv_e5m2_dilated_gelu``
CONV asymmetric padding                ``conv_stride2_pad_mxfp8`` (1, 0, 2, 1), ``conv_int8_stride2_gelu``,
                                       ``conv_e4m3_groups_bias_relu``, ``conv_nvfp4_mixed_stride``,
                                       ``conv_dilated_groups2_mxfp4``, ``conv_nvfp4_groups2_relu``,
                                       ``conv_e5m2_dilated_gelu``
CONV one group                         ``conv_stride2_pad_mxfp8``, ``conv_int8_stride2_gelu``,
                                       ``conv_e5m2_dilated_gelu``, ``conv_e5m2_k_tiles``, ``conv_nvfp4_mixed_stride``
CONV two groups                        ``conv_dilated_groups2_mxfp4``, ``conv_nvfp4_groups2_relu``
CONV groups equal to the channel count ``conv_depthwise_int8`` (INT8, six), ``conv_e4m3_groups_bias_relu`` (MXFP8,
                                       five)
CONV channels not a multiple of 32     every CONV case (1, 20, 33, 40, 45, 48, 50 and 70 channels)
CONV MXFP8 E4M3 input                  ``conv_stride2_pad_mxfp8`` (E4M3 x E5M2), ``conv_e4m3_groups_bias_relu`` (E4M3
                                       x E4M3)
CONV MXFP8 E5M2 input                  ``conv_e5m2_k_tiles`` (E5M2 x E4M3 and E5M2 x E5M2), ``conv_e5m2_dilated_gelu``
CONV MXFP4 with E8M0 scales            ``conv_dilated_groups2_mxfp4``
CONV E2M1 with E4M3 scales per 16      ``conv_nvfp4_mixed_stride``, ``conv_nvfp4_groups2_relu``,
                                       ``conv_nvfp4_k16_contexts``
CONV INT8                              ``conv_depthwise_int8``, ``conv_int8_stride2_gelu``
CONV bias and ReLU                     ``conv_stride2_pad_mxfp8`` (E4M3), ``conv_e4m3_groups_bias_relu`` (E4M3),
                                       ``conv_nvfp4_groups2_relu`` (E2M1 mode 2)
CONV bias and GELU                     ``conv_dilated_groups2_mxfp4`` (MXFP4), ``conv_int8_stride2_gelu`` (INT8),
                                       ``conv_e5m2_dilated_gelu`` (E5M2)
ATTN sequence length 32                ``attn_seq32_d64_mxfp8``, ``attn_seq32_d64_mxfp4``, ``attn_seq32_d128_mxfp4``,
                                       ``attn_seq32_d128_mxfp8``
ATTN sequence length 77                ``attn_seq77_d128_mxfp4``, ``attn_seq77_d64_mxfp8``
ATTN sequence length 256               ``attn_seq256_d64_mxfp8``, ``attn_seq256_d128_mxfp4``
ATTN head size 64                      ``attn_seq32_d64_mxfp8``, ``attn_seq32_d64_mxfp4``, ``attn_seq77_d64_mxfp8``,
                                       ``attn_seq256_d64_mxfp8``
ATTN head size 128                     ``attn_seq32_d128_mxfp4``, ``attn_seq32_d128_mxfp8``,
                                       ``attn_seq77_d128_mxfp4``, ``attn_seq256_d128_mxfp4``
ATTN MXFP8 operands                    ``attn_seq32_d64_mxfp8``, ``attn_seq32_d128_mxfp8``, ``attn_seq77_d64_mxfp8``,
                                       ``attn_seq256_d64_mxfp8``
ATTN MXFP4 operands                    ``attn_seq32_d64_mxfp4``, ``attn_seq32_d128_mxfp4``, ``attn_seq77_d128_mxfp4``,
                                       ``attn_seq256_d128_mxfp4``
VECTOR ELEMENTWISE, ragged rows        ``vec_elementwise`` (45, 33 and 7 rows), ``vec_elementwise_ragged`` (1 and 65
                                       rows)
VECTOR SOFTMAX, ragged rows            ``vec_softmax`` (37, 70 and 3 rows)
VECTOR LAYERNORM, ragged rows          ``vec_layernorm`` (50, 31 and 9 rows)
VECTOR DWCONV, ragged rows             ``vec_dwconv`` (15 and 42 output pixels), ``vec_dwconv_mx_int8`` (20 and 4)
====================================== ===============================================================================

2.7 Counted cover points
------------------------

The testbench module ``tb_cover`` (``dv/tb/tb_cover.sv``) turns the events of
the following table into one-cycle flags, and each flag has its own ``cover
property``. The top build of ``make test`` uses ``--coverage-user``, so every
case writes the count of every point, and of the ``cover property`` lines of
the RTL checkers, to ``build/top/<case>/coverage.dat``. ``make coverage``
merges and judges them (verification document, section 10). Covergroups are
not used, because Verilator 5.052 leaves the bin counters of a covergroup
that is never sampled uninitialized, so they can read as large counts.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Points
     - Event
   * - ``tile_<pairing>_x_<output>`` (42)
     - A tile commit at the stager, with the element pairing (``int8``,
       ``e4m3_e4m3``, ``e4m3_e5m2``, ``e5m2_e4m3``, ``e5m2_e5m2``,
       ``mxfp4``, ``e2m1_e4m3_16``) and output format of its job. Every
       commit is matched in order to the model's tile list, which carries
       the job's opcode, pairing, output format and classes
       (``tiles.txt``).
   * - ``tile_gemm``, ``tile_conv``, ``tile_attn``
     - A tile commit of a GEMM, CONV or ATTN job
   * - ``tile_nan_scale``
     - A tile of a GEMM that has a NaN block scale or tensor scale
   * - ``tile_scale_sum_over``, ``tile_scale_sum_under``
     - A tile of a GEMM in which a product of the block scales of one
       block, tensor scales included, is at least 2^128, or is below 2^-149
       and not zero
   * - ``tile_k_ragged``
     - A tile of a GEMM whose K is not a multiple of 32
   * - ``conv_window_k_cut``
     - A CONV tile whose window of KH × KW × CH_PITCH elements is longer
       than one K range (256 elements, 512 for E2M1), so that a K-range
       edge falls inside a window
   * - ``conv_window_row_cut``
     - A CONV tile of a job in which a 32-pixel output tile starts inside
       an output row
   * - ``conv_window_padded``
     - A CONV tile of a job with padding
   * - ``fetch_<opcode>`` (7)
     - A beat with OKAY of a read burst inside a context's ring, which
       holds one descriptor, by its OPCODE. Ring base and size come from
       the accepted host writes.
   * - ``fault_<cause>_x_<state>`` (25)
     - A read of ``FAULT_CAUSE`` with cause WINDOW, MALFORMED, WATCHDOG,
       SLVERR or DECERR after a rise of the context's interrupt, once for
       each state that held within the 32 cycles before the rise:
       ``fetching`` (a fetch burst open), ``dma_open`` (another burst of
       the context's stream open), ``tile_in_array`` (the context's last
       tile on the timeline not ended), ``saving`` (another context
       committed while the context's block was open) and ``restoring`` (the
       context committed a tile that continues a saved block)
   * - ``preempt_save_gemm_fp32_out``, ``preempt_save_gemm_other_out``,
       ``preempt_save_attn``
     - A commit of another context while a context's GEMM block with FP32
       output, a GEMM or CONV block with another output format, or an ATTN
       S block is open
   * - ``preempt_restore``
     - A commit that continues a saved block
   * - ``preempt_switch_at_job_end``
     - A context that another context followed directly after the last tile
       of a job commits again
   * - ``preempt_cancel_of_restore``
     - A cancel at the stager of a context whose last commit continued a
       saved block
   * - ``doorbell_faulted``
     - A ``DOORBELL`` write with OKAY to a context whose ``STATUS`` was read as
       FAULTED since its last accepted context reset
   * - ``doorbell_end_burst_open``, ``doorbell_base_burst_after_end``
     - An accepted ``DOORBELL`` write while a fetch burst that ends at the
       ring end is open, or while the burst from the ring base that follows
       it is open
   * - ``ctx_reset_<work>`` (4)
     - An accepted context reset (``CONTROL`` or ``CTX_CTRL``) while the
       context has a DMA read, a DMA write or a fetch burst open on the
       memory port, or its tile on the array
   * - ``resp_<channel>_<resp>`` (16)
     - Every response on the memory port (read beats, write responses) and
       the host port, by OKAY, EXOKAY, SLVERR and DECERR
   * - ``bucket_empty``, ``bucket_refilled``
     - A burst that takes the bucket of a limited context below zero, and
       the bucket reaching its depth again after that. The bucket follows
       the rule of interface specification section 6.12 from the settings
       that the host wrote.

The save itself cannot be seen at the ports, so ``saving`` is taken from the
commit of the context that takes the array. A point that no case can reach
is listed with its reason in ``dv/cover_waivers.txt`` (verification
document, section 10.2). A point that a case could reach but none does is
listed in ``dv/known_failing.txt`` as ``cover <point>`` and in the
known-issues list. Three such points remain: the restore row shifted in
the cycle of a drain buffer push (``scn_mac_drain_chk.sv`` line 124), a
high-priority write address that passes a low-priority buffer held at
``LP_WRITE_TAGS`` (``scn_dma_wr_chk.sv`` line 345), and three limited
contexts each with a buffered store without an address while a buffer is
free (line 384).

The cases of the following table reach cover points that the cases of
sections 2.3 to 2.6 leave out.

=========================== ============================================== ===========================================
Case                        Shows                                          Cover points
=========================== ============================================== ===========================================
``fmt_output_cross``        Ten small ragged GEMMs, one for each pairing   the ten ``tile_<pairing>_x_<output>`` points
                            and output format that the format cases of     that no other case reaches
                            section 2.4 leave out
``fault_store_errors``      SLVERR and DECERR on the first burst of a      ``resp_mem_write_slverr``,
                            store of two contexts while a third runs, and  ``resp_mem_write_decerr``,
                            a host write and read outside the address map  ``resp_host_*_decerr``
``fault_tile_in_array``     Window, malformed, SLVERR and DECERR faults of ``fault_<cause>_x_tile_in_array``
                            four contexts in turn, each raised while its
                            own 64×64×2048 GEMM holds the array
``reset_ctx_fetch_store``   A context reset 12 cycles after the doorbell   ``ctx_reset_fetch_open``,
                            of a 30-descriptor batch, and one while a      ``ctx_reset_writes_open``
                            64 KiB store is in flight, each followed by a
                            new job in the same partition
``fault_while_saving``      Malformed, window, SLVERR and DECERR faults of ``fault_<cause>_x_saving``
                            four low-priority contexts in turn, each rung
                            before the end of the tile after which a
                            high-priority GEMM takes the array, the
                            malformed descriptor 5 cycles before, the
                            other three 25 cycles before
``fault_while_restoring``   The same faults, each rung 5 cycles after the  ``fault_<cause>_x_restoring``
                            end of the high-priority tile, when the
                            preempted context resumes its block
``fault_after_fetch``       Window, SLVERR and DECERR faults on the first  ``fault_<cause>_x_fetching``
                            burst of the first descriptor of three
                            contexts in turn. The first context rings a
                            second batch at once, so that its next fetch
                            is open at the window fault
=========================== ============================================== ===========================================

The cases of the next table time their event so that the point is reached.
Most of them hold a fault back by the context's own token bucket. With ``TB_DEPTH`` at 1 KiB and
``TB_RATE`` at 1 (1/256 byte per cycle), a 1 KiB load takes the bucket below
zero, so the next burst of the context, a descriptor fetch or the burst of
the faulting load, waits until the host writes ``TB_RATE`` 0. By the
settings rule of the interface specification (section 8.1) the burst may
issue from the eighth cycle after that write's response. The write follows
the commit that the point needs, except for the window fault at a restore,
where it comes 20 cycles before the end of the high-priority tile that the
restore follows, because a restore after a tile of 256 array cycles is
hidden (interface specification, section 6.11). A malformed fault at a
restore comes from a doorbell that overruns the ring. ``IRQ_AFTER`` fails
such a case when the interrupt rose before the write that releases the
fault, and ``EXPECT`` fails it when the save or restore did not happen.

=================================== ============================================== ===========================================
Case                                Shows                                          Cover points
=================================== ============================================== ===========================================
``fault_fetch_bus_errors``          SLVERR and DECERR on the descriptor fetch of   ``fault_slverr_x_fetching``,
                                    two contexts, each on the first descriptor of  ``fault_decerr_x_fetching``
                                    a doorbell after the ring drained, while a
                                    third context runs a GEMM
``fault_gated_fetch_open``          SLVERR and DECERR of a load whose burst waits  ``fault_slverr_x_fetching``,
                                    in the bucket together with the fetch of a     ``fault_decerr_x_fetching``
                                    later doorbell, both released by one write
``fault_in_array_window_malformed`` Window and malformed faults of two contexts,   ``fault_window_x_tile_in_array``,
                                    each from a descriptor rung 28 cycles after a  ``fault_malformed_x_tile_in_array``
                                    tile of its own 64×64×2048 GEMM committed
``fault_gated_while_saving``        SLVERR and DECERR of a load held in the        ``fault_slverr_x_saving``
                                    bucket until right after the high-priority
                                    commit that saves the context in mid-block
``fault_gated_while_restoring``     Malformed (ring overrun), window (fetch held), ``fault_<cause>_x_restoring`` for
                                    SLVERR and DECERR (burst held) faults of four  window, malformed, SLVERR and DECERR
                                    low-priority contexts, each raised as the
                                    context restores its block after two
                                    high-priority tiles of 256 array cycles
``preempt_cancel_after_restore``    A high-priority GEMM rung right after the      ``preempt_cancel_of_restore``
                                    restore commit of a low-priority context, so
                                    its next tile, pending in the stager, is
                                    cancelled
``ring_end_doorbells``              A 16-entry ring at 200 cycles of read latency  ``doorbell_end_burst_open``,
                                    (``fixed200``): a doorbell 100 cycles after    ``doorbell_base_burst_after_end``
                                    the one whose fetch ends at the ring end, and
                                    one 150 cycles later, while the burst from
                                    the ring base is open
``tile_gen_gemm_vector_mix``        A VECTOR job of 1,024 rows and 64 lanes rung   ``scn_cmd_tile_gen_chk.sv`` line 112
                                    while another context streams 256 GEMM tiles   (array and vector tile in the
                                    of 16 array cycles                             generator together)
``spad_scrub_behind_hp_writeback``  A context enabled with 24 granules while a     ``scn_spad_arb_chk.sv`` line 98 (aged
                                    high-priority GEMM writes back FP32 rows of a  and high-priority requests in one
                                    512-byte pitch, whose words fall into the same bank)
                                    eight banks, and the scrub still completes
``fault_save_outside_partition``    ``SAVE_BASE`` of a low-priority context in the ``scn_spad_bank_chk.sv`` line 55 (a
                                    partition of another context, preempted in     grant that fails its granule check)
                                    mid-block. The save is a partition fault, and
                                    the other context's GEMM output in that area
                                    is stored afterwards and matches the model
=================================== ============================================== ===========================================

The model reports a bus error on a descriptor fetch as a fault of the
fetched descriptor, with the burst address and unit 4 (DMA engine), as
interface specification section 6.10 gives.
The partition fault of a save is compared with the address masked to the
4 KiB of the save area and with OVERFLOW masked, because the order of the
saved rows and whether the later rows are also reported are free.

2.8 Epilogue rate, write-back and attention order
-------------------------------------------------

``tb_epi_probe`` watches the nets between the units at the top level and
checks two attention rules of interface specification section 6.6 in every
case that runs ATTN. A PV or LAST tile accepted on ``cmd_stg_tile`` fails
the case unless every word of its key tile's P rows, P scales and row values
(the scratch layout of section 6.6, rows below ``m_valid``) was written on a
write-back lane after the commit of that key tile's S tile. The attention
blocks of one job must also leave ``vec_quant_row`` in the order in which
they entered ``arr_vec_row``, which is the tile order, so the S block of a
query block never overtakes the LAST blocks of the query block before it.
The probe also measures the epilogue of each array block. Its cycles per row
are the cycles from the handshake of its first row at ``arr_vec_row`` to
that of its last row, less the cycles in which the array offered no row,
divided by the rows of the block. The architecture bounds this at eight
cycles per row, 256 per block, and the drain buffer that follows the shadow
chain keeps a slow epilogue from delaying the next exchange by more than one
tile. The case below takes that as the longest run of
``arr_stg_chain_ready`` low, at most one tile of 256 array cycles plus the
32 cycles of the chain shift.

The cases of the following table show these rules, the epilogue under
backpressure from the write-back, and a context reset with rows in the
vector unit. In the backpressure cases two low-priority contexts alternate
32x32x2048 MXFP4 GEMMs at ``QUANTUM`` 8, so every switch drains a saved
block of 32 rows at one row per cycle through the quantizer and the
write-back, and a high-priority context copies twelve blocks of 16 KiB
through its own granules, so its DMA words win the banks that the write-back
needs (interface specification, section 8.8). ``QUANT_STALL`` fails such a
case when the quantizer held context 0's rows at ``vec_quant_row`` for fewer
cycles than the table gives, so a case that does not reach backpressure
fails, and ``EXPECT`` fails it when either GEMM context was saved fewer than
four times. The saves and restores of these cases count toward the
preemption points of section 2.7, and their tiles toward the tile points of
their jobs.

================================ ====================================================== ===========================
Case                             Shows                                                  Checks
================================ ====================================================== ===========================
``attn_epilogue_rate_dr15``      ATTN with LQ=64, LK=128 and D=64, so all eight S tiles ``EPI_RATE`` of S, PV and
                                 have 32 valid keys (DR-15), two query blocks           LAST at 8, ``CHAIN_WAIT``
                                                                                        288, ``ATTN_ORDER`` 16 24
``gemm_gelu_chain_dr17``         A writes X behind GELU, B is one INT8 tile and C reads memory, so C read X after
                                 X, with no fence between them (DR-17)                  A's last rows landed
``vec_softmax_wb_stall``         256 FP32 rows of SOFTMAX beside the saves and copies   ``QUANT_STALL`` 0 32
``vec_layernorm_wb_stall``       256 FP32 rows of LAYERNORM, the same                   ``QUANT_STALL`` 0 32
``vec_gelu_wb_stall``            256 FP32 rows of ELEMENTWISE with GELU, the same       ``QUANT_STALL`` 0 32
``attn_wb_stall``                ATTN with LQ=256, LK=256 and D=64, the same, with the  ``QUANT_STALL`` 0 8,
                                 array shared three ways and 32 GEMMs in each GEMM      ``ATTN_ORDER`` 128 192
                                 context
``reset_ctx_vec_rows``           Manager reset of context 0 while rows of its GELU GEMM ``VEC_BUSY`` at the reset,
                                 are in the vector unit, beside context 1's GELU GEMM,  ``RESET_DONE``, memory of
                                 then a new GELU GEMM in the same partition (DR-6)      both contexts
================================ ====================================================== ===========================

The ``ATTN_ORDER`` counts of ``attn_wb_stall`` follow from its shape:
eight query blocks of eight key tiles give 64 S blocks, and with two output
column blocks 128 PV tiles, 112 PV blocks and 16 LAST blocks, 192 blocks in
all. Its GEMM contexts hold enough GEMMs that they switch during most of the
ATTN job, so attention rows meet the quantizer held.

2.9 Vector row order
--------------------

The cases of the following table work the row order of the vector unit
(design review record, section 3). They run S rows right behind the rows
of PV and LAST tiles, ATTN blocks of two contexts, write-back stalls, a
context reset with attention rows in flight, and SOFTMAX and LAYERNORM
rows of several contexts. Every case compares memory with the model, and
``tb_epi_probe`` checks the attention order rules of section 2.8 in every
case that runs ATTN. The counted cover points that these cases hit are the
tile points of their jobs and, in the cases with write-back stalls, the
preemption points of their saves.

====================================== ====================================================== ===========================
Case                                   Shows                                                  Checks
====================================== ====================================================== ===========================
``attn_order_s_behind_last``           ATTN with LQ=88, LK=40 and D=32, so S rows follow PV   ``ATTN_ORDER`` 6 12,
                                       and LAST rows at once and key tile 1 reads the row     ``EPI_RATE`` of S, PV and
                                       values of key tile 0                                   LAST at 8, ``CHAIN_WAIT``
                                                                                              288
``attn_order_s_behind_last_wb_stall``  ATTN with LQ=120, LK=104 and D=32 beside the saves     ``QUANT_STALL`` 0 8,
                                       and copies of section 2.8                              ``ATTN_ORDER`` 16 32
``attn_order_two_contexts``            Two ATTN contexts at ``QUANTUM`` 8 (D=32 in E4M3, D=64 ``ATTN_ORDER`` 12 20
                                       in MXFP4), so their tiles alternate
``attn_order_pv_behind_s_rate``        The same on other seeds, a PV block behind an S block  ``ATTN_ORDER`` 12 20,
                                       of the other context (DR-18)                           ``CHAIN_WAIT`` 288,
                                                                                              ``EPI_RATE`` of S, PV and
                                                                                              LAST at 8
``attn_order_reset_rows``              Manager reset of an ATTN context with rows in the      ``VEC_BUSY`` at the reset,
                                       attention epilogue, beside another ATTN context, then  ``RESET_DONE``, memory of
                                       a new ATTN in the same partition                       both contexts
``vec_order_norm_mix``                 SOFTMAX (FP32 and MXFP4 input), LAYERNORM (24 columns) memory
                                       and ATTN of four contexts at once
``vec_order_norm_mix_wb_stall``        SOFTMAX over MXFP4 rows and LAYERNORM beside the saves ``QUANT_STALL`` 0 8 and
                                       and copies of section 2.8                              4 8
``vec_order_norm_elementwise_mix``     SOFTMAX, ELEMENTWISE with GELU, LAYERNORM into MXFP8   memory
                                       and a GEMM with GELU in four contexts
``vec_order_same_op_contexts``         LAYERNORM blocks of two contexts with eps 1e-5 and     memory
                                       0.25, SOFTMAX blocks of 32 and 7 columns
``vec_order_norm_switch_chain``        SOFTMAX and LAYERNORM tile blocks beside a 128x128x64  ``CHAIN_WAIT`` 288
                                       MXFP8 GEMM
``vec_order_norm_switch_rate``         The same with 256 rows each beside 8-cycle MXFP4 tiles ``CHAIN_WAIT`` 288
====================================== ====================================================== ===========================

3. Model tests
==============

The reference model is checked on its own by four model tests, which
``make test`` runs as ``model_block``, ``model_jobs``, ``model_cases`` and
``model_numerics``. Each ends with ``TEST model_<name> PASS``.

``dv/model/tests/test_numerics.py`` checks the numerics that every other
model uses. Element and scale decodes and encodes of every format are
compared with ml-dtypes, and rounding into FP32 with the NumPy cast, on long
significands and corner cases. The block sums are compared bit for bit with
an exact model in rational arithmetic, held to the accuracy bound of the
requirements, and checked on half blocks (DR-8), on a large block followed
by blocks below half an ulp, on special values with E8M0 and E4M3 scales and
on every supported pairing. Further checks cover whole matrices with
infinities, the INT8 dot product and its conversion and epilogue, the
constant tables, the fixed-point exponential, reciprocal and reciprocal
square root (bit for bit against a step-by-step transcription of their
integer algorithms, and against float64 within 1.05 ulp on a sweep of their
inputs that ``--full`` makes dense, with their thresholds and special
values), GELU and ReLU, the order and maximum of the reduction tree, row and
online softmax, layer normalization, and the quantizer's MX, E2M1 with E4M3,
INT8 and FP32 rows and packing.

``dv/model/tests/test_block.py`` checks the block model. It covers the
descriptor checks with their detail codes (the DR-4 pitches included), DMA
loads and stores at every memory offset mod 16 with the zero fill of each
row's last word, the window, overrun and fetch-error syndromes, and the GEMM
layouts. It also checks the MatMul semantics: every FP32 output of ragged and
square MXFP4 GEMMs lies within ``ceil(K/32) * 2^-24`` of the sum of absolute
products of the dequantized inputs, against NumPy float64 and onnxruntime.
It also checks doorbells to a faulted context: the bounds of HEAD after a
fault in mid-range and after a fetch error, doorbells across the ring end,
behind HEAD and past the ring, the refusal of a tail between the bounds, and
a context reset followed by new work.

``dv/model/tests/test_jobs.py`` checks the models of every GEMM pairing, of
CONV, ATTN and VECTOR, and of their descriptor checks. Operands are decoded
with ml-dtypes, and graphs are built with the onnx helper and run in
onnxruntime. The checks are listed in the following table.

============================== ====================================================================
Check                          Reference
============================== ====================================================================
GEMM in all seven pairings     float64 and onnxruntime MatMul (double) on the dequantized inputs,
                               each FP32 output within ``ceil(K/32) * 2^-24`` of the sum of
                               absolute products, INT32 sums equal
Adversarial patterns           the same bound, and at least one output that differs from the
                               once-rounded exact sum (from two roundings for INT8)
CONV                           a direct float64 convolution, itself checked against onnxruntime
                               Conv (float32, strides, dilation, asymmetric padding, groups of
                               1, 2 and the channel count), then the bound per group
Softmax                        onnxruntime Softmax (double), within ``2^-23 (|x - m| + 8)`` of
                               each value
Key-tile softmax               onnxruntime Softmax (double) over 32, 77 and 256 keys of the
                               weights that the running maximum, sum and rescale factors give,
                               within the softmax tolerance plus ``2^-22`` per key tile
ATTN                           float64 attention with onnxruntime Softmax, within 2^-3 of the
                               largest V value of each column
VECTOR                         NumPy float32 for ELEMENTWISE, onnxruntime Softmax, float64
                               layer normalization, onnxruntime Conv for DWCONV, ml-dtypes for
                               the MX input decode
Descriptor checks              each detail code of CONV, ATTN and VECTOR
============================== ====================================================================

``dv/model/tests/test_cases.py`` checks the expected values of the top-level
cases themselves. It expands every case that holds CONV, ATTN or VECTOR jobs,
copies the scratchpad before and after each job as the model ran it, and
reads operands and outputs by the layouts of interface specification
sections 6.5 to 6.8 with ml-dtypes decodes, not by the model's readers. The
checks are listed in the following table. Each compares the written output
with the reference within the error that the FP32 steps may add plus half a
step of the output format at its written scale, and the script prints the
largest distance as a share of its limit.

============================== ====================================================================
Job                            Reference
============================== ====================================================================
CONV                           float64 convolution by shifted windows, checked against
                               onnxruntime Conv (float32) with the descriptor's strides,
                               dilations, padding and groups. The model's FP32 accumulators of
                               each group lie within ``ceil(K/32) * 2^-24`` of the sum of
                               absolute products (INT32 sums equal), and the written output
                               matches the float64 column scale, bias, ReLU or GELU.
ATTN                           float64 flash attention by the steps of numerics section 7.6.8
                               with P rounded to E4M3 by ml-dtypes under the OCP scale. It is
                               checked against onnxruntime Softmax attention within ``2^-4`` of
                               the weighted magnitudes. A P element whose FP32 value may round
                               to another E4M3 code adds that difference to the bound, and a
                               row whose P scale may differ falls back to ``2^-3`` of the
                               largest V value.
VECTOR                         float64 ELEMENTWISE steps, onnxruntime Softmax, float64 layer
                               normalization and onnxruntime Conv with one group per channel
                               for DWCONV, on inputs decoded as the unit takes them
============================== ====================================================================

4. Unit tests
=============

The unit tests of ``dv/unit/`` are listed in the following table with what
each checks and the states that its stimulus must reach. A test fails when
it misses one of those states (verification document, section 2.2). Every
test also runs the bound checkers of its units. Every test except
``vector``, ``vector_layout``, ``vector_lanes12``, ``vector_lanes16``,
``vector_lanes24`` and ``top_models`` resets in mid-traffic and offers an
access in the first cycle after the reset ends.

================================ ================================================ ===================================
Test                             Checks                                           States reached
================================ ================================================ ===================================
``common_fifo``                  ``scn_fifo`` at depths 4, 5, 1 and 16 against a  full, stalled, reset under traffic,
                                 queue model: data, count, flags and              push in the first cycle after reset
                                 ``almost_full``, quiet in reset
``common_skid``                  ``scn_skid`` against a queue model, with full    skid entry used, a full-rate run,
                                 throughput on runs without stalls                reset under traffic, push after
                                                                                  reset
``common_arb``                   ``scn_rr_arb`` with 1, 5 and 64 requesters and   every requester granted, reset,
                                 ``scn_prio_rr_arb`` with 8 and 33 against a      grant in the first cycle after
                                 round-robin model                                reset
``common_sram``                  ``scn_sram_sp`` at seven shapes against a shadow reset with writes offered, checks in
                                 memory: read latency, held data, writes dropped  the first cycle after reset
                                 in reset, contents kept over reset
``common_sram_asap7``            The checks of ``common_sram`` with ``SCN_ASAP7`` as ``common_sram``
                                 defined, on the macro models of ``dv/models/``
``common_rst_sync``              ``scn_rst_sync`` at two and three stages:        glitches shorter than a cycle,
                                 asynchronous assert and release after the        full releases
                                 stated edges, sampled away from the edges
``host_if``                      Every register of the manager page and the       SLVERR of each kind (isolation,
                                 context pages against a register model: reset    mask overlap, enable, disable,
                                 values, strobes, responses, pulses to the        RESETTING, ring), DECERR, write and
                                 command processor and fault unit, interrupts,    read in one cycle, interrupt race,
                                 syndrome and counter reads through the fault     ignored doorbell, partial and zero
                                 unit's read port, read latency                   strobes, context reset
``fault_ctr``                    Context states, fault records and syndromes,     faults of one context in one cycle,
                                 epochs, scrub requests, reset completion and     a late fault, reset requests from
                                 counters against a cycle model, with reads of    every state, queued and completed
                                 every syndrome and counter word through the      scrubs, reset and fault in one
                                 read port and a narrow counter that carries      cycle, counter carries, high words
                                 often                                            read in their carry cycle, back-to-
                                                                                  back reads
``cmd_proc``                     Descriptor fetch, checks, events, fences and the rings that wrap and cross a page,
                                 tile sequences of GEMM, CONV, ATTN and VECTOR    every malformed detail code,
                                 against an independent range and tile model,     event overflow, ring overrun,
                                 with DMA, scheduler, stager and write-back       fetch error, context reset with a
                                 stand-ins                                        fetch open, block reset, back-to-
                                                                                  back tiles
``ctx_sched``                    Deficit round-robin shares at 1:1:2:4, the       a replaced pending tile, a
                                 high-priority bypass, replacement and budget,    low-weight context that runs, a
                                 the watchdog, stop and clear, the kept credit    starved context that never
                                 of a holder without a ready tile, and the first  faults, a cleared context granted
                                 turn after reset, against a model of the rules
``ctx_sched_short``              The quantum below one tile (verification         as ``ctx_sched``
                                 document, section 8.4)
``dma``                          Loads and stores at every memory offset mod 64   the nine scenarios ``basic``,
                                 against a memory and scratchpad model, windows,  ``window``, ``buserr``,
                                 fetch faults, bus errors of one and of both      ``buserr_both``, ``fetch_fault``,
                                 paths in one cycle, stop, token bucket, low-     ``stop``, ``tbkt``, ``lpcap`` and
                                 class tag caps, byte counters, the SVA twins of  ``reset``, and four of them from
                                 the DMA proofs                                   other initial states
``dma_layout``                   ``dma`` at the layout build's parameters         seven scenarios and three repeats
                                 (verification document, section 2.6)             (verification document,
                                                                                  section 2.6)
``spad``                         Read data against a reference memory, granule    full contention on every lane,
                                 checks and fault reports, the bank arbitration   nine lanes on one bank, a scrub
                                 rule and wait bound, scrub completion, dropped   against them that only its age
                                 writes of stopped contexts, the SVA twin of the  serves, a high-priority overtake,
                                 partition proof                                  contexts stopped under traffic
``operand_stager``               Wavefront of every A and B word and scale        CONV and PV tile kinds, cancels of
                                 against the interface layouts, skew, chain       the pending tile, restores after
                                 exchange, saves and restores, owner, reads       saves, full rate in the GEMM and
                                 only inside the tile's operands                  CONV rate runs without a bubble
``operand_stager_layout``        ``operand_stager`` at the layout build's         as ``operand_stager``
                                 parameters
``block_acc``                    A PE group's block sums, block scaling, one      restores, exchanges at block
                                 rounding per block and exchanges against         boundaries, reset with exchanges
                                 vectors from the reference model, with the PE    pending
                                 and span path checkers
``mac_array``                    Skewed blocks through the array, flush, drain    output ready from 30% to 100%,
                                 in descending row order with block               restore in the first cycle after a
                                 descriptions, restore, against exact sums        reset, back-to-back blocks of
                                 computed in the testbench                        minimum K
``vector``                       Epilogue rows, attention rows and function       every phase drained, attention rows
                                 lanes against rows from the reference model,     in their own order, every row kind
                                 the latency of rows that enter an idle unit,     entering an idle unit after a block
                                 tile reads, read lanes shared by scale and row   of each path
                                 words
``vector_dwconv``                DWCONV tiles through the vector unit against     reset with tiles in flight, NaN
                                 rows from the reference model, and the rate of   lanes, timed tiles
                                 a tile's rows with every lane ready
``vector_layout``                ``vector`` at the layout build's eight lanes     as ``vector``, and a row word
                                 and two read lanes (verification document,       waiting behind a refused scale word
                                 section 2.6)                                     on its read lane
``vector_lanes12``               ``vector`` at 12 lanes and three read lanes      as ``vector_layout``
``vector_lanes16``,              ``vector`` at 16 and 24 lanes, with no read      as ``vector``
``vector_lanes24``               lane shared by scale and row words
``vector_dwconv_layout``         ``vector_dwconv`` at the layout build's eight    as ``vector_dwconv``
                                 lanes, with the elaborated parameters of the
                                 DWCONV modules
``vector_dwconv_lanes12``,       ``vector_dwconv_layout`` at 12, 16 and 24 lanes  as ``vector_dwconv``
``vector_dwconv_lanes16``,
``vector_dwconv_lanes24``
``vec_func``                     ``scn_vec_exp``, ``scn_vec_recip`` and           three resets in mid-traffic, each
                                 ``scn_vec_rsqrt`` bit for bit against the model  followed by an advance in the first
                                 and against float64 within 1.05 ulp, on every    cycle after it, full-rate, sparse
                                 special class, the overflow and underflow        and bursty enables
                                 thresholds, extreme and subnormal operands and
                                 ties of the final rounding in both directions
``quantizer``                    Packed words of every output format and the      at least eight phases, aborted
                                 write-back against the reference model, block    phases that reset in mid-traffic,
                                 completions, save acknowledges, requests held    every word written once, an epoch
                                 until their grant, also across an epoch change   change while a row waits for its
                                                                                  banks
``top_models``                   The host model against a small register slave    address-first and data-first
                                 and the memory model against a random AXI4       writes, reordered and interleaved
                                 master with a scoreboard                         reads, reordered write responses,
                                                                                  error responses, the exact
                                                                                  200-cycle latency
================================ ================================================ ===================================

The ``vector`` testbench measures the latency of every array row from the
cycle in which the unit takes it to the cycle in which it first presents it.
A row that is taken while the unit holds no other row or tile, and before
whose presentation no read lane requests a word, must have the latency of
the interface specification (section 6.13) after a row of its own path and
at most two cycles more after a row of the other path, and no row may take
less. The generator ends with eleven phases of one block each at full ready
that read nothing: plain and GELU blocks without column scale or bias, S
blocks of the first key tile, and PV and LAST blocks sent from row 31 with
``m_valid`` of at most 8. Each kind therefore enters an idle unit after a
block of its own path and after one of the other, and the test fails when a
kind has no such row after a row of its own path.

5. Not covered
==============

The following gaps remain in the top-level cases.

* No case reaches the cover point of the drain buffer push (section 2.7).
* The loaded runs of ``iso_hp_mxfp8_64_lp_attn`` are rung at the commit of
  one ATTN context's S tile, but the blocks of the other ATTN contexts fall
  where the scheduler puts them. The case therefore does not force the
  worst case of DR-9, in which two softmax blocks wait in the epilogue and
  the drain buffer when the high-priority tile arrives.
* The ATTN contexts of the isolation case have S tiles of one K range, so
  they are never saved in mid-block there. An S block saved in mid-block is
  covered only by ``preempt_attn_split_s``.
* The low-priority GEMMs of ``iso_hp_mxfp8_64`` and ``iso_hp_mxfp4_64`` do
  not store their outputs, so their saved and restored blocks are compared
  with the model only in ``iso_hp_mxfp8_64_lp_attn`` and the preemption
  cases.
* HEAD after a fault is checked against its bounds and against its own
  first read, not against the entry at which the fetch stopped, and no case
  rings a faulted context with a tail between the bounds.
* The watchdog expires only on an event wait with nothing else in flight
  (verification document, section 10.2).
* A block reset with rows in the vector unit is not run at the top level,
  and the ``vector`` unit test has no reset in mid-traffic. A context reset
  with rows in the vector unit is run by ``reset_ctx_vec_rows`` and
  ``attn_order_reset_rows``.
* An ATTN job followed at once by another compute job of its context is not
  run, because the case generator cannot build it.
