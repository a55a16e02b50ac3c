==========================
Scioto-NPU Known Issues
==========================

1. Open items
=============

Each line below is a missing feature, a failing test, a missed target or a
weakness that is known. The list is kept in one place, and a release has all
its features and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Scheduler waits not charged
     - The deficit of a context is charged the array cycles of each of its
       tiles and nothing else, so waits for a tile's operands or for the
       shadow chain cost the holder no credit. The design review's fix of
       DR-10 charged such waits to the incoming context, and that rule made
       ``share_weighted_1124`` miss (3.14 points against 3) because the
       target counts array busy cycles. A context whose short tiles wait in
       the stager keeps its turn well past its quantum in wall time. In a
       run of ``preempt_alternate_short_dr2`` a context held the array for
       about 450 cycles on a charge of 32. The share of busy cycles stays
       exact, but the array idles during such a turn. The cost of a switch
       with a restore is bounded (interface specification, section 6.11).
   * - Cover points not hit
     - In the ``.ci/run`` of the merged tree, ``make coverage`` merged the
       cover points of 87 top-level cases and counted 108 of 136 points hit
       (114 of ``tb_cover`` and 22 ``cover property`` lines of the RTL
       checkers) with 10 waived. The 18 others are listed in
       ``dv/known_failing.txt``: a fault by window or malformed descriptor
       with a tile in the array, a fault of every cause while restoring, an
       SLVERR while fetching or saving, a DECERR while fetching, a
       preemption that cancels a restore, both doorbell points at the ring
       end, both context reset points (their case does not end, see "Reset
       during fetch and store") and four checker points. The cases written
       for the fault points do not force the timing of the fault, and
       ``fault_while_restoring`` passed without hitting a restoring point.
       ``preempt_alternate_short_dr2`` and ``share_weighted_1124`` gave no
       counts in that run, because they failed there. The line and branch
       coverage of top-level cases (``COVERAGE_CASES``) was not run.
   * - Cover points seen at the ports
     - The state of a context at a fault is taken over the 32 cycles before
       its interrupt rises, not in the cycle of the fault, so a state can
       come from work that ended just before the fault. A save cannot be
       seen at the ports, so ``saving`` is the commit of the context that
       takes the array. Opcodes are counted when a descriptor is fetched,
       also when its context faults before running it.
   * - PARTITION faults
     - Fault cause 2 has no cover point and no case. The descriptor checks
       report every range outside the partition as MALFORMED, and the case
       generator refuses a save area outside the partition, so only a
       hand-written host script could raise it.
   * - Watchdog cover points
     - The five points of a watchdog fault with work in flight are waived.
       The cases expire the watchdog only on an event wait with nothing
       else in flight, because an expiry during a fetch, burst or tile needs
       a limit below that work's latency, and the model cannot predict how
       much of the work completes.
   * - Restore cost bound
     - The interface specification (section 6.11) bounds the cost of a
       switch with a restore by 186 − T cycles after an outgoing tile of T
       array cycles, plus one cycle for each cycle in which a restore read
       waited for a bank. In the ``.ci/run`` of this tree, eight of the nine
       restores of that scenario met the bound (186 or 187 cycles against
       187 or 190) and the ninth cost 194 cycles against 190, so a wait that
       the bound does not count remains (a descriptor fetch beside the
       restore reads is the likely one, not shown). The check runs in its
       own case, ``preempt_restore_cost_dr2``, which is listed in
       ``dv/known_failing.txt``. ``preempt_alternate_short_dr2`` runs the
       same scenario without the bound and passes.
   * - Reset during fetch and store
     - ``reset_ctx_fetch_store``, written for the cover point of a context
       reset with its own bursts open, did not end within the 1,800 s
       wall-clock limit in the ``.ci/run`` of this tree on a loaded machine,
       and printed nothing after its start. Whether a reset never completes
       (a hang) or the case waits on a step that cannot happen is not
       diagnosed. The case now stops at 200,000 cycles on the testbench
       watchdog, and it is listed in ``dv/known_failing.txt``.
   * - DWCONV item queue in flops on ASAP7
     - The item queue words sit in 16 ``scn_sram_sp`` instances of 4 × 128
       bits, which the wrapper keeps in flops because each is under its
       4,096-bit threshold (about 10,000 flops). The row sums sit in two
       instances of 8 × 1,024 bits that use one eighth of their macros'
       depth. Rows past ``m_valid`` in the last group of a ragged tile still
       take issue slots as padded items, which costs at most one cycle per
       kernel position.
   * - Scratchpad ready timing not measured
     - The lane ready missed 2.5 ns by 0.47 ns at four banks when it was
       formed through the bank decode, the granule check and an arbiter per
       bank. It is now one pairwise order over the lanes with the ages and
       rotation positions in registers and the granule check off the path
       (architecture document, section 3.2). The new ready has not been
       timed. ``scripts/flow.sh unit scn_spad`` and ``FULL_SIZE=1
       scripts/flow.sh unit scn_spad`` were queued for the shared synthesis
       slots and did not run in this revision.
   * - Top-level cases of the last changes
     - Every top-level case ran in the ``.ci/run`` of the merged tree before
       its last two changes (the significand outside the function, and the
       restore bound in a case of its own). All passed except
       ``preempt_alternate_short_dr2`` with the restore bound (now
       ``preempt_restore_cost_dr2``), ``reset_ctx_fetch_store`` and
       ``share_weighted_1124`` (wall-clock limit, see "Top-level simulation
       time"). After those changes, the ``block_acc`` and ``mac_array`` unit
       tests and ``mxfp4_square_64``, ``fmt_nvfp4`` and
       ``utilization_mxfp4_256`` were run and pass.
   * - Scratchpad anti-starvation bound
     - A request waits at most 8 + K − 1 cycles when K lanes contend for one
       bank. A bank serves one request per cycle, so no arbiter can keep the
       16-cycle bound of the plan for more than 17 contenders, and 36 lanes
       and the scrub can target one bank.
   * - Vector unit size
     - ``scripts/flow.sh unit scn_vector`` gave 2,318,744 cells and
       292,036 flops (state C of the implementation document, section 4.2),
       against a target of at most 1,000,000 cells and 120,000 flops. The
       baseline had 2,932,759 cells and 402,983 flops. The row-rate
       functions now run on two shared engines, but the lane-rate function
       hardware remains: 12 exp lanes (four each in softmax, attention and
       the GELU lanes), four GELU reciprocals and the multiply and add lanes
       of the tile path and DWCONV. In state A an exp lane took 60,897
       cells and 7,850 flops and a GELU lane 146,005 cells and 18,084
       flops. The exp lanes of softmax, attention and GELU never serve one
       row, but the three pipelines can hold rows of different contexts at
       once, so sharing them would need the pipelines to take turns and
       would break the bound of eight cycles per row when they alternate.
   * - Vector unit hold and margin
     - ``scripts/flow.sh unit scn_vector`` meets 2.5 ns at the slow corner
       with 43.2 ps of setup slack (state C of the implementation document,
       section 4.2). The worst hold slack before clock tree synthesis is
       -51.9 ps, on the path from the input skid buffer into the macro of
       the description line. The worst setup paths still cross one net of
       192 pins, the scale byte of an MX tile row broadcast to the 32 MX
       converters of the tile reader (925 ps). The unit has not been placed
       and routed.
   * - Unit synthesis not completed
     - ``scn_dma`` missed 2.5 ns by 105.3 ps on paths from the tag cap
       input into the write slot record. The caps are now registered, and
       that version has not been synthesized. ``scn_quantizer`` with its
       RAM delay lines has not been synthesized. ``scn_operand_stager``
       was timed only with an 8 × 8 array (105.3 ps of slack before
       placement). ``scn_ctx_sched`` meets 2.5 ns with 182.3 ps
       after the per-tile charge. Commands and figures are in the
       implementation document, section 4.
   * - Synthesis and layout of the whole design
     - ``make synth`` of the full design, with the PE as an abstract, spent
       83 minutes in its first coarse pass on a loaded machine (45 of them
       in ``SHARE``) and then stopped because Yosys time stamps (``-t``)
       garbled the module names that the flow reads back. The configuration
       now sets ``YOSYS_FLAGS`` itself, but the top has not been run again,
       so its cells, flops and slack are unknown. That run took the unshared
       PE as its abstract, and the abstract of the PE group
       (``scripts/flow.sh macro scn_pe_group``) has not been cut. The
       reduced-array fallback does not elaborate, because the vector unit
       and the quantizer require 32 rows and lanes. The array alone is
       about 11 million cells (128 groups of 88,353 cells,
       ``scripts/flow.sh unit scn_pe_group``), which this machine cannot
       lay out flat.
   * - Units past 40,000 cells in ``make pnr``
     - ``scn_cmd_proc`` (248,252 cells), ``scn_dma`` (252,095),
       ``scn_quantizer`` (392,424) and ``scn_vector`` (2,987,971) have no
       reduced size in ``scripts/flow.sh``, so ``make pnr`` would lay them out
       at full size, which this machine cannot do (60,000 cells take about
       18 GB). None of them was laid out.
   * - Unit layouts not completed
     - No unit has been routed to the end. ``scn_fault_ctr`` failed twice:
       its pins did not fit the die at 30% utilization, and at 20% the
       detailed router was ended by the out-of-memory killer at 8.0 GB with
       4,438 violations after its first iteration. Its best figures are
       those after global routing (978.6 ps setup, 0.5 ps hold, worst over
       both corners). The ``scn_ctx_sched`` run on the previous constraint
       file left two ``deficit_q`` endpoints at -4.0 ps after the repair of
       global routing and was still routing. The ``scn_host_if`` layout was
       ended during placement. Commands and figures are in the
       implementation document, section 6.1.
   * - Paths between units
     - Each unit build times only its own side of a path between two units
       against the port budgets of the microarchitecture document (section
       4.1). The scratchpad grant is combinational in the request cycle, so
       the path from a requester's flop through the bank arbitration to the
       requester's ready logic is timed whole only in a build of the top,
       which has not been laid out.
   * - Gate-level simulation
     - ``make gls`` checks the reset of four unit netlists from X
       (``scn_fault_ctr``, ``scn_ctx_sched``, ``scn_host_if``,
       ``scn_cmd_proc``). The other units have no full-size netlist. Icarus
       ignores the specify blocks of the ASAP7 cell models and no delays are
       annotated, so the simulations have zero delay. The top-level case
       runs in Verilator, which has no X, so it checks function only. The
       target takes any netlist that it finds in the build folders and does
       not check that it was made from the present RTL.
   * - PE size
     - The target is at most 11,000 cells and 1,000 flops per PE, its share
       of the shared span path included. The best measured figure is 11,044
       cells and 894 flops per PE (88,353 cells and 7,151 flops for a group
       of eight, ``scripts/flow.sh unit scn_pe_group``), taken before the
       INT8 sum moved to the ending boundary and the FP8 term delay lost its
       hold muxes. The tree with those two changes has not been synthesized.
   * - Top-level simulation time
     - The PE groups made the top build's simulation code per instance
       again, because Verilator kept the argument of a function called in a
       continuous assignment of ``scn_block_acc`` as a member of every PE.
       Its text grew from 6.5 MB to 13.4 MB, and ``share_weighted_1124``
       passed its 1,800 s wall-clock limit in the ``.ci/run`` of that tree
       on a loaded machine. The significand is now formed outside the
       function, the text is 8.3 MB, and ``mxfp4_square_64`` took 8.0 s and
       ``utilization_mxfp4_256`` 154 s of CPU on the loaded machine (5 s and
       74 s of wall time on an idle machine before the PE groups). The
       speed on an idle machine and the CI time of this tree were not
       measured, so the default ``TEST_TIMEOUT`` is raised to 3,600 s. The
       README row on simulation speed is the figure before the PE groups.
   * - Quantizer depth
     - Every row passes the 20 prescale stages of output format 5, with its
       34 FP32 multipliers, whatever its output format.
   * - Quantizer delay line macros
     - The two RAM delay lines of the prescale stages use 10 and 6 of the 64
       words of their 20 ``fakeram7_64x256`` macros, about 31,100 um² of
       macros for 28,520 bits (implementation document, section 8).
   * - Flop arrays over 4,096 bits
     - The drain buffer, the geometry check records of the command
       processor, six delay lines, two tag arrays and the stage
       descriptions of the vector unit and the im2col row entries of the
       stager are still flop arrays of more than 4,096 bits
       (implementation document, section 8).
   * - CONV scale gather rate
     - A CONV block needs at least 4 cycles of input-scale reads. It keeps
       up with MXFP4 only when the 32 rows of a tile need at most 8 reads,
       so small images with large strides and every E2M1 CONV with E4M3
       scales run below the full array rate.
   * - Formal proofs
     - The DMA engine is proved in its walker, read and write modules, not
       as a whole, so its tag allocation and window wiring are checked only
       in simulation. The write-response proof uses 4 of the 16 tags and two
       contexts, and its induction invariants name the tag table, B skid
       buffer and slot ring inside ``scn_dma_wr``. The scheduler bound is
       proved for two low-priority contexts with one-cycle tiles only, and
       its induction of 40 cycles makes ``make formal`` take several minutes
       more than before (verification document, section 8.1).
   * - File length
     - ``scn_cmd_ctx.sv`` (621 lines of logic) is at the guide of about 600
       lines of logic.
