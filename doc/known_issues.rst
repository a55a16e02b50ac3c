==========================
Scioto-NPU Known Issues
==========================

1. Sign-off and targets
=======================

Each item below is a missing feature, a failing test, a missed target or a
known weakness of this revision, with its effect and the document section
that gives the detail. A release has all its features, passes ``make pnr``
and ``make gls``, and has no known data corruption or hang. The items that
keep this revision from sign-off are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Reason
   * - Unit layouts not clean
     - ``make pnr`` fails, because only 17 of its 46 builds have a clean
       layout of this revision. ``scn_stg_slots`` kept two M5 spacing
       violations between ``clk`` and its neighbouring pins in its second
       attempt, ``scn_dma_wr`` missed hold at the fast corner by 6.2 ps in
       its second, ``scn_mac_drain`` has no routed layout (row below), and
       the other builds have not been laid out to the end (implementation
       document, section 6.2).
   * - Vector builds not laid out
     - Of the vector builds, ``scn_vec_fmul``, ``scn_vec_fadd``,
       ``scn_vec_add``, ``scn_vec_convert``, ``scn_vec_exp``,
       ``scn_vec_recip``, ``scn_vec_rsqrt``, ``scn_vec_out_buffer``,
       ``scn_vec_dwconv_read`` and ``scn_vec_reduce`` have a clean layout.
       The attention builds and every vector build that takes abstracts have
       not been laid out to the end (implementation document, sections 6.2
       and 6.3).
   * - Abstracts cut before the clock tree step
     - Every vector abstract is cut, but before the clock tree step joined
       the cut (implementation document, section 6.4), so their clock pins
       carry the whole clock net of each build as load, as the DMA
       abstracts did. Only ``scn_dma_rd`` and ``scn_dma_wr`` have been cut
       again. The abstract of the shipped PE group in ``make synth`` is cut
       from placement, because that group of 85,577 cells has no layout.
   * - Layouts with abstracts
     - A build with abstracts connects their supply pins through straps on
       the layer above them, and ``scripts/flow.sh grid`` found no
       unconnected instance or floating shape on eleven vector floorplans,
       ``scn_vector`` included, but no build that takes abstracts has been
       routed (implementation document, section 6.5).
   * - ``scn_vector`` timing with abstracts
     - With its abstracts, ``scn_vector`` misses 2.5 ns by 1,130.5 ps on the
       path from the tile reader build into the row valid of the
       normalization build, and by 163.1 ps on the attention epilogue's row
       ready, because these signals cross two layout sub-modules in one
       cycle (implementation document, section 6.3).
   * - ``scn_dma`` layout
     - The buffer admission crosses the boundary of ``scn_dma_wr`` twice
       without a flop, from the zero-rate flag of a token bucket through
       ``low_limited_slot_free`` and the burst arbitration back into its
       ``issue`` port, and misses setup by 131.2 ps after the clock tree.
       Global routing stops with an overflow of 169,236, almost all on M2
       and M3 beside the abstracts, also at 20% utilization, so the build
       has no routed layout (implementation document, section 6.5).
   * - Abstract from a routed layout
     - An abstract cut from a finished layout carries its M7 wires as an
       obstruction over the whole build, and the grid of ``syn/pdn.tcl``
       reaches the supply pins of an abstract only from M7. ``make pnr``
       therefore stops ``scn_dma`` in its power grid step (PDN-0006) after
       laying out ``scn_dma_wr``, and the same holds for every parent of a
       build with a finished layout (implementation document, sections 6.4
       and 6.5).
   * - Vector unit size
     - ``scn_vector`` has 1,638,383 cells and 177,439 flops against at most
       1,000,000 and 120,000, measured before its lane parameter and the fix of
       DR-18. The DWCONV sum path and the 32 column-scale converters run at one
       row per cycle and were not reduced, and each of the 13 exponential units
       takes 16,729 cells against about 12,000 planned (implementation
       document, section 4.2).
   * - Vector unit timing margin
     - ``scn_vector`` meets 2.5 ns after synthesis with 43.2 ps of setup slack
       on paths that cross one net of 192 pins, the scale byte of an MX tile
       row broadcast to the 32 MX converters of the tile reader. Its timing
       with wires is not known, because the unit has not been placed
       (implementation document, section 5).
   * - Vector builds without timing
     - Several vector builds were measured by Yosys alone, with their abstracts
       as black boxes, and have no slack (implementation document, section
       6.3).
   * - Hold before clock tree synthesis
     - Every unit build has between -1 and -52.3 ps of hold slack at the fast
       corner after synthesis, on flop-to-flop and flop-to-macro paths without
       logic under an ideal clock. Hold is repaired after clock tree synthesis,
       so only a layout shows the final hold (implementation document, sections
       2, 4 and 6.2).
   * - Drain buffer layout
     - ``scn_mac_drain`` closes hold after clock tree synthesis and global
       routing with its macro clocks taken from the register tree
       (``syn/macro_clock.tcl``), but its detailed routing needs more than
       16 GB and was ended twice in its first iteration, so the build has no
       routed layout. The script repeats the repair step of the flow's clock
       tree script and would drift from it if the flow changes, and the
       register tree keeps about 280 ps of skew (implementation document,
       sections 6.2 and 8.1).
   * - Clock pin script
     - ``syn/clock_pin.tcl`` assumes a regular M5 track grid and the lower die
       edge, and only its pin placement has been run (implementation document,
       section 6).
   * - Hold margin of 10 ps
     - The clean layouts of ``scn_host_if``, ``scn_vec_dwconv_read``,
       ``scn_vec_reduce`` and ``scn_quant_wb`` have 6.1 to 7.7 ps of hold
       slack at the fast corner, because their hold repair runs to 10 ps
       where a margin of 25 ps made clock tree synthesis reach its buffer
       limit (implementation document, section 6.2).
   * - Whole design timing
     - ``make synth`` meets 2.5 ns with 36.9 ps of setup slack, on the path
       from the input ``m_axi_arready`` through the burst arbitration into
       the write slot fields of the DMA engine, before wires. The PE group in
       it is an abstract cut from the placement of the shipped group of eight
       PEs (85,577 cells), which has no layout, and the array of about 11
       million cells cannot be laid out flat on this machine (implementation
       document, section 7).
   * - Hold between units
     - Every unit build takes 125 ps as the minimum delay of each input and
       each output (implementation document, section 2), so the two sides of
       a path between units assume 250 ps between them. A flop-to-flop path
       between units with no logic has only the clock-to-output delay of its
       launching flop, 30 to 47 ps for ``DFFHQNx1`` in the fast library. No
       unit build therefore pads such a path, and the top, where every path
       between units lies, is not taken through clock tree synthesis and hold
       repair, so hold between units is not checked. Minimum delays that add
       up to no more than a real path (for example 30 ps on inputs and none
       on outputs) would need every unit laid out again.
   * - Paths between units
     - The scratchpad grant is combinational in the request cycle, so the path
       from a requester's flop through the bank arbitration to its ready logic
       is timed whole only at the top, which has not been placed
       (implementation document, sections 4.5 and 7.2).
   * - Write path layout
     - The routed layout of ``scn_dma_wr`` has no DRC violation and meets
       setup at both corners, but two address pins of one buffer RAM macro
       miss hold at the fast corner by 6.2 and 0.2 ps, after the repair at
       global routing had left 10.1 ps. Its first attempt stopped at the
       buffer limit of the clock tree hold repair at 25 ps (implementation
       document, section 6.2, note 14).
   * - Gate-level simulation
     - ``make gls`` was not run on the present RTL of the host interface,
       scheduler, DMA engine, scratchpad and write-back. Its
       top-level case keeps the stager, array, vector unit and quantizer as
       RTL, its simulation has zero delay and no X, and checkers bound inside
       a netlist are not run (verification document, sections 11.2 and
       11.3).
   * - Item
     - Reason
   * - Cover points not hit
     - The restore row shifted in the cycle of a drain buffer push
       (``scn_mac_drain_chk.sv`` line 124) is not hit by any restore, also
       after high-priority tiles of 256 array cycles and behind a GELU epilogue
       that stalls the drain. No unit phase of the DMA engine has a
       high-priority write address pass a low-priority buffer held at
       ``LP_WRITE_TAGS`` (``c_low_passed``, ``scn_dma_wr_chk.sv`` line 345),
       or three limited contexts each with a buffered store without an
       address while a buffer is free (``c_limited_full``, line 384). All
       three are listed in ``dv/known_failing.txt`` (test plan, section
       2.7).
   * - Cover points seen at the ports
     - The state of a context at a fault is taken over the 32 cycles before its
       interrupt rises, ``saving`` is the commit of the context that takes the
       array, and opcodes are counted when a descriptor is fetched, so a point
       can be hit by work that ended before the fault or never ran (test plan,
       section 2.7).
   * - Tuned fault and stall timing
     - The doorbell offsets of ``fault_while_saving`` and the copy start of
       ``vec_order_norm_mix_wb_stall`` are tuned to the present save, fault
       and write-back latencies, not derived from them, and each missed its
       cover point or stall after the stager and quantizer changes of this
       revision until it was tuned again (test plan, sections 2.7 and 2.9).
   * - Watchdog cover points
     - The five points of a watchdog fault with work in flight are waived,
       because an expiry during a fetch, burst or tile needs a limit below that
       work's latency and the model cannot predict how much of the work
       completes (test plan, section 2.7).
   * - PARTITION faults
     - Fault cause 2 has no cover point. The descriptor checks report every
       range outside the partition as MALFORMED, so only a save area outside
       the partition raises it, as ``fault_save_outside_partition`` does (test
       plan, section 2.7).
   * - Vector row order without review
     - A block reset with rows in the vector unit and an ATTN job followed at
       once by another compute job of its context have not been reviewed, and
       the case generator cannot build the second (design review record,
       section 3, and test plan, section 2.9).
   * - Vector unit test reset
     - The vector unit tests (``vector``, ``vector_layout``,
       ``vector_lanes12``, ``vector_lanes16`` and ``vector_lanes24``) never
       reset the unit in mid-traffic. Context
       resets with rows in the vector unit run only at the top level
       (``reset_ctx_vec_rows``, ``attn_order_reset_rows``, test plan, section
       4).
   * - Vector row latency after a path change
     - A row that enters an idle vector unit after a row of the other path
       (array epilogue or attention) takes one or two cycles more than after
       a row of its own path. The interface specification (section 6.13)
       allows it, and the cause in the output stage was not traced.
   * - Counter retry at the top level
     - The retry of the HI, LO and HI read rule is taken only in the fault
       unit's own test, because ``counters_read_while_counting`` wraps no low
       half (test plan, section 2.3).
   * - Work-conserving case margin
     - The idle bound of ``sched_work_conserving`` is also met by the scheduler
       before the work-conserving change, so ``sched_kept_credit_slow_loads``
       tells the two apart by the kept credit, and the idle check fits only
       cases without high-priority contexts (verification document, section
       8.4).
   * - Switch cost without a save wait
     - Every restore of ``preempt_restore_cost_dr2``,
       ``preempt_alternate_short_dr2``, ``preempt_long_mxfp4`` and
       ``preempt_during_restore`` waits for its own context's save, so no
       case measures the switch cost bound of a restore whose save was
       already written back (interface specification, section 6.11).
   * - Resets during a write-back wait
     - ``reset_ctx_wb_wait`` prints for each reset whether the host write was
       taken while the row still waited, but does not check it, and it was
       not run against the design before the lane rule change after its
       trigger waits were changed (test plan, section 2.3).
   * - Scheduler unit credit floor
     - The scheduler unit test holds a context's credit above two tiles of
       debt, which holds only while the assigned cycles of a tile past its
       array cycles stay small, and the top-level cases do not bind that
       check.
   * - Low-priority cut phase
     - The ``lpcut`` phase of ``dma_layout`` has the unlimited store at high
       priority and passes also on the design without the low-priority
       buffer rules of section 6.12 of the interface specification.
   * - Store waiting after a bucket cut
     - A store that enters a write buffer while the charge of an earlier
       write address of its context has not yet reached the bucket (three
       cycles) can wait for tokens in its buffer, when ``TB_DEPTH`` is
       lowered below that burst's length or ``TB_RATE`` is set in those
       cycles. It then holds its buffer beside the one second store of a
       context that can wait after such a cut, so two buffers can wait for
       tokens together. No test places a cut in those cycles
       (implementation document, section 4.5).
   * - Formal proofs
     - The DMA engine is proved in its walker, read and write modules, not as a
       whole. Its tag allocation and window wiring are checked only in
       simulation. The write-response proof uses 4 of the 16 tags and two
       contexts, and the scheduler bound holds for two low-priority contexts
       with one-cycle tiles at ``QUANTUM`` 2. Its stager model assigns a tile
       at most two cycles past its reservation, so it never reaches a drain
       of tens of cycles that meets turns of a one-cycle quantum, which only
       the top-level case ``sched_quantum_one`` covers (verification
       document, section 8.1).

3. Design
=========

The weaknesses of the design and the points where it departs from a rule
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Reason
   * - Descriptor index of a partition fault
     - A partition fault reports the oldest unretired descriptor of its
       context, because no scratchpad request carries its descriptor. That
       descriptor can be older than the one that issued the request, and a
       descriptor that retires between the check and the report moves the index
       on. Only a save is known to reach this path (microarchitecture document,
       section 2.6).
   * - Scratchpad anti-starvation bound
     - A request waits at most 8 + K − 1 cycles when K lanes contend for one
       bank. A bank serves one request per cycle, so no arbiter can keep a
       bound of 16 cycles for more than 17 contenders, and 36 lanes and the
       scrub can target one bank (interface specification, section 8.8).
   * - CONV scale gather rate
     - A CONV block needs at least 4 cycles of input-scale reads and keeps up
       with MXFP4 only when the 32 rows of a tile need at most 8, so small
       images with large strides and every E2M1 CONV with E4M3 scales run below
       the full array rate (microarchitecture document, section 3.3).
   * - DWCONV padded rows
     - Rows past ``m_valid`` in the last group of a ragged DWCONV tile take
       issue slots as padded items, which costs at most one cycle per kernel
       position (microarchitecture document, section 3.3).
   * - Quantizer depth
     - Every row passes the 20 prescale stages of output format 5 with its 34
       FP32 multipliers, whatever its output format, and every format therefore
       takes their latency (implementation document, section 4.6).
   * - Quantizer delay line macros
     - The two RAM delay lines of the prescale stages use 10 and 6 of the 64
       words of their 20 ``fakeram7_64x256`` macros, about 31,100 um² for
       28,520 bits (implementation document, section 8).
   * - Drain buffer macros
     - The eight ``fakeram7_64x256`` macros of the drain buffer use 16 of their
       64 words and take more area than the flops that they replace
       (implementation document, section 8.1).
   * - DWCONV item queue in flops
     - The item queue sits in 16 ``scn_sram_sp`` instances of 4 × 128 bits,
       which the wrapper keeps in flops (about 10,000 flops), and the row sums
       use one eighth of the depth of their macros (microarchitecture document,
       section 3.3).
   * - Registers over 4,096 bits in flops
     - The geometry check records of the command processor (7,287 bits) and the
       im2col row table of the stager (4,608 bits) stay in flops, because the
       first is a pipeline that takes a descriptor in every cycle and the
       second has five readers in every cycle (implementation document, section
       8).
   * - File length
     - ``scn_cmd_ctx.sv`` (621 lines of logic) is at the guide of about 600
       lines of logic.
