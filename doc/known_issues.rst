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
     - The credit of a context is charged the array cycles of each of its
       tiles and nothing else, so waits for a tile's operands or for the
       shadow chain cost the holder no credit. The design review's fix of
       DR-10 charged such waits to the incoming context, and that rule made
       ``share_weighted_1124`` miss (3.14 points against 3) because the target
       counts array busy cycles. The scheduler now hands on the turn when its
       holder has no tile ready and keeps the holder's credit (interface
       specification, section 6.11), but a granted tile that waits in the
       stager to start holds the stager's one pending slot, so no tile of
       another context can start ahead of it. In
       ``preempt_alternate_short_dr2`` each 8-cycle tile of context 1 starts a
       new output block and waits about 105 cycles for the shadow chain
       (verification document, section 8.4), so a turn of context 1 held the
       array for about 450 cycles on a charge of 32, and the array idles for
       most of such a turn. That figure was taken before the scheduler became
       work-conserving and was not measured again, and the change does not
       touch these waits. The share of busy cycles stays exact. The cost of a
       switch with a restore is bounded (interface specification, section
       6.11).
   * - Cover points not hit
     - In the ``.ci/run`` of the merged tree, ``make coverage`` merged the
       cover points of 87 top-level cases and counted 108 of 136 points hit
       with 10 waived. The cases added since then force the timing of the
       18 points that were missing, and each ran alone on one top build of
       this tree with ``SEED`` 1 (test plan, section 2.7). Their counts hit
       14 of those points, and ``reset_ctx_fetch_store`` now hits the two
       context reset points. The grant that fails its granule check
       (``scn_spad_bank_chk.sv`` line 55) is reached only by
       ``fault_save_outside_partition``, which hits it 16 times on a top
       build of this tree with ``SEED`` 1
       (``JOBS=4 scripts/run_tests.sh`` with the fault, reset and
       ``gemm_single_tile_store`` cases), and in the same run
       ``fault_fetch_bus_errors`` hits its two fetch points. One remains in
       ``dv/known_failing.txt``. The restore row shifted in the cycle of a
       drain buffer push (``scn_mac_drain_chk.sv`` line 124) was not seen
       in any restore, neither after high-priority tiles of 256 array
       cycles, which hide the restore, nor behind a GELU epilogue that
       stalls the drain. The merged count over every case was not taken
       again.
   * - Cover points seen at the ports
     - The state of a context at a fault is taken over the 32 cycles before
       its interrupt rises, not in the cycle of the fault, so a state can
       come from work that ended just before the fault. A save cannot be
       seen at the ports, so ``saving`` is the commit of the context that
       takes the array. Opcodes are counted when a descriptor is fetched,
       also when its context faults before running it.
   * - PARTITION faults
     - Fault cause 2 has no cover point. The descriptor checks report every
       range outside the partition as MALFORMED, so only a save area outside
       the partition raises it, as ``fault_save_outside_partition`` does.
   * - Unit of a fetch error
     - The interface specification names no unit for a bus error on a
       descriptor fetch, and the design reports 4 (DMA engine).
   * - Descriptor index of a partition fault
     - No scratchpad request carries its descriptor, so every partition
       fault reports the oldest unretired descriptor of its context, taken
       in the cycle the scratchpad registers the report. A DMA or vector
       request outside the partition therefore names the oldest unretired
       descriptor of the context, which can be older than the descriptor
       that issued the request. A descriptor that retires between the
       failed check and the report moves the index on. The descriptor
       checks report every range outside the partition as MALFORMED, so
       only a save is known to reach this path.
   * - Watchdog cover points
     - The five points of a watchdog fault with work in flight are waived.
       The cases expire the watchdog only on an event wait with nothing
       else in flight, because an expiry during a fetch, burst or tile needs
       a limit below that work's latency, and the model cannot predict how
       much of the work completes.
   * - DWCONV item queue in flops on ASAP7
     - The item queue words sit in 16 ``scn_sram_sp`` instances of 4 × 128
       bits, which the wrapper keeps in flops because each is under its
       4,096-bit threshold (about 10,000 flops). The row sums sit in two
       instances of 8 × 1,024 bits that use one eighth of their macros'
       depth. Rows past ``m_valid`` in the last group of a ragged tile still
       take issue slots as padded items, which costs at most one cycle per
       kernel position.
   * - Scratchpad anti-starvation bound
     - A request waits at most 8 + K − 1 cycles when K lanes contend for one
       bank. A bank serves one request per cycle, so no arbiter can keep the
       16-cycle bound of the plan for more than 17 contenders, and 36 lanes
       and the scrub can target one bank.
   * - Vector unit size
     - ``scripts/flow.sh unit scn_vector`` gave 1,638,383 cells and
       177,439 flops (state D of the implementation document, section
       4.2), against a target of at most 1,000,000 cells and 120,000
       flops. State C had 2,318,744 cells and 292,036 flops. The function
       pipelines now use the fixed-point units and shrank from 1,481,658
       to 797,530 cells, but the blocks that run at one row per cycle were
       not changed. The DWCONV sum path takes 370,765 cells and 41,756
       flops, its 32 multiply and add lanes 266,912 cells, and the 32
       column-scale converters 273,600 cells. An exponential unit takes
       16,854 cells, past the 12,000 planned for it, and there are 13.
   * - Vector row order without review
     - The row order of the vector unit (stage enables reset, no phase of
       eight cycles for SOFTMAX, LAYERNORM and attention rows, and S rows
       right behind PV and LAST rows) was reviewed in section 3 of the
       design review record, with eleven top-level cases run at ``SEED`` 1
       (test plan, section 2.9). Every output matched the model and every
       attention block left in order. The one fault found (DR-18) is fixed.
       Not reviewed: a block reset with rows in the vector unit, and an
       ATTN job followed at once by another compute job of its context,
       which the case generator cannot build.
   * - Vector unit hold and margin
     - ``scripts/flow.sh unit scn_vector`` meets 2.5 ns at the slow corner
       with 43.2 ps of setup slack (state D of the implementation document,
       section 4.2, timed in a second run of its timing step). The worst
       hold slack before clock tree synthesis is -51.9 ps, on the path from
       the input skid buffer into the macro of the description line. The
       worst setup paths still cross one net of 192 pins, the scale byte of
       an MX tile row broadcast to the 32 MX converters of the tile reader
       (925 ps). The unit has not been placed and routed.
   * - Hold before clock tree synthesis
     - Every unit build meets setup at 2.5 ns at the slow corner, but its
       hold slack at the fast corner before clock tree synthesis lies
       between -1 and -52 ps (implementation document, section 4), on
       flop-to-flop and flop-to-macro paths without logic under an ideal
       clock with 50 ps of uncertainty. Hold is repaired after clock tree
       synthesis with a margin of 25 ps. Unit port delays refer to the clock
       at one flop of the unit (implementation document, section 2), and
       without that reference every registered input of ``scn_mac_drain``
       missed hold by up to 566 ps after clock tree synthesis.
   * - Whole design timing
     - ``make synth`` meets 2.5 ns at the slow corner with 230.5 ps of
       setup slack on the full design, with the PE group as an abstract
       (3,673,237 cells, implementation document, section 7.2), and lists
       the worst path into every unit. Its netlist was made before the
       restore buffer fix of the stager, the lane and depth parameters of
       the vector unit and the stager and the fix of DR-18 in the attention
       epilogue, and has not been made again. The
       abstract of the PE group in that run was cut from pin placement,
       because the group has no layout, and ``make synth`` now cuts it after
       global placement (implementation document, section 6.4). The timing step needs 18.2 GB, so it can run on
       this machine only with no layout beside it. The array alone is about
       11 million cells (128 groups of 85,577), which this machine cannot
       lay out flat.
   * - Units past 40,000 cells in ``make pnr``
     - Every layout build of ``scripts/flow.sh`` is under 50,000 cells after
       synthesis except ``scn_vec_attn``, the attention epilogue of the
       vector unit, with 171,935 cells and its six function units as
       abstracts (implementation document, section 6.3). Its multipliers
       take an early enable and cannot be the ``scn_vec_fmul`` abstract, so
       the epilogue needs a split into modules before it can be laid out.
       The vector unit is built at ``LANES 8`` (43,084 cells with its
       abstracts as black boxes), and its row pipelines, tile reader and
       DWCONV datapath are builds of their own. Several vector builds were
       measured only by Yosys, with their abstracts as black boxes or in the
       synthesis that cut their abstract, and have no timing. The vector
       builds at eight lanes have not been simulated. The command processor,
       DMA engine, operand stager and quantizer are laid out as sub-modules
       that the unit takes as abstracts. Their macros are placed in fixed
       rows instead of by the flow's macro placer, which stalled the first
       cut, and the abstracts are cut from the repaired placement
       (implementation document, section 6.4). With such abstracts the
       quantizer misses 2.5 ns by 250.7 ps on its pipeline advance from the
       write-back into the prescale build, which the whole unit met after
       synthesis, and the operand stager misses it by 1,322.8 ps on a path
       from ``scn_stg_slots`` through ``scn_stg_wave`` and back into
       ``scn_stg_walkers``. The PE group was not cut this way, the array was
       not synthesized with its abstracts, and no abstract of a vector build
       that itself holds abstracts has been cut with the present power grid
       script (the earlier cut of ``scn_vec_dwconv_mac`` stopped in the
       power grid step, PDN-0233). An abstract is left out of the power grid
       of the unit that takes it, so a layout of that unit would leave it
       unpowered. The reduced depths ``RESP_DEPTH 4`` of ``scn_dma_wr`` and
       ``KnDepth 4`` of ``scn_stg_wave`` run in the unit tests
       ``dma_layout`` and ``operand_stager_layout`` at the sizes of their
       layout builds (verification document, section 2.6). ``scn_dma`` does
       not pass ``RESP_DEPTH`` to its write path, so a whole synthesis of
       the engine at its layout parameters builds the write path at depth
       8. ``make gls`` checks the reset of a unit that takes abstracts on a
       whole synthesis at the same parameters.
   * - Unit layouts not clean
     - Nine layout builds are clean, with every net routed, no router DRC
       violation and positive setup and hold slack at both corners
       (implementation document, section 6.2): ``scn_fault_ctr`` with the
       addressed read port (823 pins), ``scn_host_if`` with its hold
       repaired to 10 ps, ``scn_quant_lane``, ``scn_vec_fmul``,
       ``scn_stg_scale_gather``, ``scn_vec_add``, ``scn_vec_fadd``,
       ``scn_vec_convert`` and ``scn_vec_exp``. ``scn_mac_drain`` failed twice. Before the
       port delays took a reference pin, the hold repair of clock tree
       synthesis reached its buffer limit at -466.0 ps. After it, clock
       tree synthesis closed hold, but after global routing one macro
       write-data pin stayed at -175.4 ps of hold through more than 1,300
       repair iterations, and the run was ended unrouted. Its best figures
       are those after clock tree synthesis (setup met, hold at the 25 ps
       margin). ``scn_ctx_sched`` failed twice, each time with every net
       routed and 2 router DRC violations left. The first run, before the
       scheduler became work-conserving, also had -2.4 ps of hold at the
       fast corner. The second, on this revision, met setup and hold at
       both corners (57.3 ps setup at the slow corner, 14.9 ps hold at the
       fast corner), and its two violations are metal spacing on M5 at the
       die edge between the ``clk`` pin and two neighbouring input pins,
       which points at pin placement rather than at the unit's logic.
       The clean layout of ``scn_host_if`` has 6.8 ps of hold at the fast
       corner, with a repair margin of 10 ps, because at 25 ps clock tree
       synthesis reached its buffer limit. No other build of ``make pnr``
       was laid out to the end (``scn_vec_recip`` was in detailed routing
       when this revision was recorded), so 35 of its 44 builds have no
       clean layout.
   * - Paths between units
     - Each unit build times only its own side of a path between two units
       against the port budgets of the microarchitecture document (section
       4.1). The scratchpad grant is combinational in the request cycle, so
       the path from a requester's flop through the bank arbitration to the
       requester's ready logic is timed whole only in a build of the top.
       The synthesized top meets 2.5 ns on every such path before placement
       (the worst into the scratchpad has 282.1 ps, implementation document,
       section 7.2), but the top has not been placed, so no figure with wire
       delays exists for them.
   * - Gate-level simulation
     - ``make gls`` fails. The reset check from X passes for the netlists of
       nine units at their layout parameters, with the units that take
       sub-module abstracts synthesized whole at the same parameters
       (verification document, section 11.2). ``scn_vector`` fails it, because it has no
       netlist of the present RTL. Its layout build takes its row pipelines
       as abstracts, and a whole synthesis at ``LANES 8`` keeps about
       800,000 cells of four-lane pipelines. That synthesis and an Icarus
       build of its size were not run beside the layout and check runs of
       the shared machine. The top-level case
       ``gemm_single_tile_store`` passes with the full-size netlists of the
       six units of ``GLS_TOP_UNITS`` (944,703 cells) in place of their RTL.
       It was run with other synthesis and layout runs held back, because its
       build needs about 14 GB (verification document, section 11.3). The
       operand stager, matrix array, vector unit and quantizer stay RTL in
       that case, and it covers one GEMM without errors or resets. Icarus
       ignores the specify blocks of the ASAP7 cell models and no delays are
       annotated, so the simulations have zero delay. The top-level case runs
       in Verilator, which has no X, so it checks function only, and it reads
       the netlists rewritten as assignments by a script of the project.
       Probes and checkers bound inside a netlisted unit are not run.
   * - Quantizer depth
     - Every row passes the 20 prescale stages of output format 5, with its
       34 FP32 multipliers, whatever its output format.
   * - Quantizer delay line macros
     - The two RAM delay lines of the prescale stages use 10 and 6 of the 64
       words of their 20 ``fakeram7_64x256`` macros, about 31,100 um² of
       macros for 28,520 bits (implementation document, section 8).
   * - Registers over 4,096 bits in flops
     - The geometry check records of the command processor (7,287 bits),
       the im2col row table of the stager (4,608 bits) and the stage
       descriptions of the vector unit (4,698 bits) stay in flops. The
       first is a pipeline that takes a descriptor in every cycle, the
       second has five readers in every cycle, and the third belongs to the
       vector unit's own changes (implementation document, section 8).
   * - Drain buffer macros
     - The drain buffer's eight ``fakeram7_64x256`` macros use 16 of their
       64 words and cover about 12,450 um², more than the 32,768 flops that
       they replace (about 9,550 um² before their multiplexers). The
       shallowest 256-bit macro of the platform has 64 words.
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
       proved for two low-priority contexts with one-cycle tiles only, the
       one that passes turns at will at weight 1, and its induction of 56
       cycles is the longest step of ``make formal`` (verification
       document, section 8.1).
   * - Counter retry at the top level
     - ``counters_read_while_counting`` reads every counter of two contexts
       as HI, LO and HI while they count, but no low half wraps within the
       case, so the retry of the read rule is never taken at the top level.
       The fault unit's own test forces the low halves below the carry and
       reads HI in the carry cycle.
   * - Work-conserving case margin
     - ``sched_work_conserving`` bounds the idle cycles of the scheduler
       while a context has a tile ready (4 cycles against 32), but the
       scheduler before the change gave 8 cycles in the same case. That
       scheduler also handed on the turn within a few cycles of a holder
       running out of ready tiles, so no idle bound tells the two rules
       apart. ``sched_kept_credit_slow_loads`` tells them apart by the
       kept credit instead: with ``SEED`` 1 it passed on this revision
       (5 turns above 319 charged cycles) and failed on a copy of the tree
       before the change (0 of 20 turns, verification document, section
       8.4). The idle check treats every ready context as grantable and
       fits only cases without high-priority contexts.
   * - File length
     - ``scn_cmd_ctx.sv`` (621 lines of logic) is at the guide of about 600
       lines of logic.
