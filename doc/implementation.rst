=====================================
Scioto-NPU Implementation
=====================================

1. Flow
=======

The design is implemented with the stock OpenROAD flow scripts on the ASAP7
PDK. One flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every build. The module to build is chosen
with ``SCN_TOP``, its sources come from ``rtl/scn_npu.f`` through
``scripts/flist.sh``, and ``SCN_PARAMS`` overrides top-level parameters for
reduced builds. Yosys reads the sources with the slang frontend and
``SCN_ASAP7`` defined, so every ``scn_sram_sp`` instance of more than 4,096
bits becomes a ``fakeram7_2048x39``, ``fakeram7_256x256`` or
``fakeram7_64x256`` macro. Hierarchy is kept, and the frontend runs with
instance caching (``SYNTH_SLANG_ARGS``), so each parameter set of a module
becomes one Yosys module. Without it every instance was a module of its own,
and the 1,024 ``scn_pe`` instances would each have been mapped separately.

``scripts/flow.sh`` drives the flow. The commands are listed in the
following table.

============================== ================================================
Command                        Result
============================== ================================================
``scripts/flow.sh synth``      Full ``scn_npu_top`` synthesized and timed
``scripts/flow.sh unit <top>`` One unit synthesized and timed
``scripts/flow.sh pnr``        Every unit placed, routed and timed at both
                               corners (``finish`` target)
``scripts/flow.sh pnr <top>``  The named units only
============================== ================================================

Synthesis timing is reported by ``syn/timing.tcl`` on the synthesized
netlist with ideal clocks. Resets are not yet buffered at that point, so
only register data pins and outputs are timed. The report gives the cell,
flop and macro counts, the worst slacks and the twenty worst setup
endpoints with their start points. Build products are written to
``build/syn/<top>/``.

2. Constraints
==============

The block runs on one clock. Every port faces flops of the surrounding SoC
on the same clock, so each side of a port path is given a share of the
period. The values are listed in the following table.

=========================== ============ ======================================
Constraint                  Value        Applies to
=========================== ============ ======================================
Clock period                2,500 ps     ``clk`` (400 MHz)
Clock uncertainty           50 ps        ``clk``
Input delay, maximum        750 ps       all inputs except ``clk``, ``rst_n``
Input delay, minimum        125 ps       all inputs except ``clk``, ``rst_n``
Output delay, maximum       750 ps       all outputs
Output delay, minimum       125 ps       all outputs
False path                  --           from ``rst_n``
Setup corner                WC           SS libraries, 0.63 V
Hold corner                 BC           FF libraries
=========================== ============ ======================================

The ``rst_n`` exception is the only one. The port asserts asynchronously
and its release passes the ``scn_rst_sync`` wrapper, whose output is timed
like any other net.

A combinational path from an input to an output of a unit is left 950 ps
by these budgets. At the top level the same path continues into the logic
of both neighbouring units, so it is treated as failing when it misses the
unit budget.

3. Synthesis run time
=====================

Technology mapping runs ABC with the flow's speed script. Its structural
choice commands (``&dch`` and ``&synch2``) prove equivalences with SAT, and on
wide register multiplexers they take minutes per call. The script calls them
six times per module. The following table lists measurements taken by
running ``yosys-abc`` on the input that ``scripts/flow.sh unit scn_host_if``
hands to ABC.

================================================ ============== ==============
Step on ``scn_host_if`` (23,406 gates, 6,929 PI)  Time           Result
================================================ ============== ==============
``strash; map`` and sizing, no choices           25 s           31,564 gates
``&dch``, once                                   191 s          13,324 choices
Speed script, ``&dch`` and five ``&synch2``      over 15 min    not finished
Area script (``ABC_AREA = 1``), ``dch``          over 150 s     not finished
================================================ ============== ==============

The stall follows the structure of the logic, not the environment. ABC
writes its files under ``/tmp`` on a local disk, ``TERM`` only changes the
colour of its log, and the netlist is small. ``SYNTH_ARGS = -noabc`` removes
only the generic ABC pass inside the Yosys ``synth`` command, never the
mapping to the liberty cells, and ``ABC_AREA`` selects a script that also
computes choices. The flow has no setting that drops the choice step, so the
cure is in the RTL. ``SYNTH_HIERARCHICAL = 1`` is kept because it gives ABC
one module at a time, which bounds the run time of the full design.

In ``scn_host_if`` every register's next value was the write data merged
with the word read back through the read multiplexer shared by all context
pages, so each register input depended on the whole multiplexer. Each
register now merges the strobed bytes with its own value, the write checks
read only the control and mask words of the context written, and the
per-context registers form their own module (``scn_host_if_ctx``). ABC
then maps the unit in 121 s in all, and the unit meets timing (section 4).

The read path of ``scn_dma_rd`` (44,561 gates) showed the same behaviour, and
``scripts/flow.sh unit scn_dma`` did not finish within 20 minutes. The same
input maps without choices in 65 s. Each carry register depended on two
chained 32-way multiplexers there (the beat's tag record, then the previous
burst's carry word), in the same cycle as the realignment. A lookup register
now reads the tag record and the three seam words of a beat one cycle ahead,
with the word written by the beat in process taken instead when both meet,
and the realignment and the word emission are modules of their own
(``scn_dma_rd_align``, ``scn_dma_rd_emit``). ``scripts/flow.sh unit scn_dma``
on this version mapped ``scn_dma`` itself and was then stopped by its
45-minute limit after 38 minutes in ABC on ``scn_dma_rd``, of which about
5 minutes were CPU time, on a machine at a load of 25 to 47. Whether the
module still stalls or was only starved of CPU is therefore not known.
A full-size ``scripts/flow.sh unit
scn_operand_stager`` run of the stager before im2col reached ABC on
``scn_stg_wave`` (112,965 gates) after 28 minutes and was stopped 42 minutes
later with that call still running, at a machine load average of about 40.
The flow gives every instance of a kept module its own ABC call, so the
stager also makes one call per walker and per word buffer. ``flow.sh``
therefore builds the stager at 8 rows by 8 columns (``Rows 8 Cols 8``). That
run of the stager with im2col reached ABC on ``scn_stg_wave`` after 67
minutes, at a load average near 50, and was ended 30 minutes later with
that call still running, so no cell count or slack exists for the stager
yet. Runs of ``scn_stg_scale_gather``, ``scn_stg_conv_rows`` and
``scn_stg_walker`` alone were ended during canonicalization for the same
reason.

4. Unit results
===============

Each unit was synthesized with ``scripts/flow.sh unit <top>`` and timed at
the slow corner against 2,500 ps. The results are listed in the following
table. Cells include macros, and slack is in picoseconds. A stalled unit
did not get through ABC (section 3), a stopped one was ended by its time
limit, and a refused one failed the flow's memory check.

====================== ============ ======== ======= ========= ========= =======
Unit                   Parameters   Cells    Flops   Worst     Worst     Result
                                                     slack     reg to
                                                               reg slack
====================== ============ ======== ======= ========= ========= =======
``scn_pe``             full         22,449   2,029   700.6     700.6     met
``scn_quantizer``      full         91,603   13,609  1,003.8   --        met (1)
``scn_vector``         full         --       --      --        --        stopped
``scn_spad``           NUM_BANKS 4  93,065   5,117   -474.0    781.8     failed
``scn_dma``            full         --       --      --        --        stopped
``scn_cmd_proc``       full         97,773   12,240  667.2     1,030.7   met
``scn_ctx_sched``      full         11,612   980     198.7     907.7     met
``scn_operand_stager`` Rows/Cols 8  --       --      --        --        stopped
``scn_host_if``        full         33,944   4,404   861.9     1,218.2   met
``scn_fault_ctr``      full         14,282   2,325   1,081.5   1,696.8   met
====================== ============ ======== ======= ========= ========= =======

(1) Measured before the prescale stages of output format 5 were added. They
hold 34 FP32 multipliers and delay every row and its description by 20
stages. The quantizer was not synthesized again.

``scn_spad`` at four banks holds 16 ``fakeram7_2048x39`` macros and
``scn_cmd_proc`` holds two ``fakeram7_64x256``. The ``scn_cmd_proc`` figures
were measured before the CONV, ATTN and VECTOR checks and tiles were added,
and the unit has not been synthesized since. The ``scn_ctx_sched`` row was
measured before the round skip of the scheduler was added. ``scripts/flow.sh
unit scn_ctx_sched`` on the current RTL was stopped by its 30-minute limit
in ABC on a loaded machine, so the current figures are not known. Hold slack
before clock tree synthesis lies between -5 and -52 ps on every unit. These
are flop-to-flop paths without logic under an ideal clock, which the hold
repair after clock tree synthesis is expected to fix.

4.1 Processing element
----------------------

``scn_pe`` holds the multipliers and block accumulator paths of every format
(INT8, MXFP8 in all four pairings, MXFP4 and E2M1 with E4M3 scales) and was
synthesized alone with ``scripts/flow.sh unit scn_pe``, timed at the slow
corner against 2,500 ps. Its cells by module are listed in the following
table.

============================ ======== =================================================
Module                       Cells    Contents
============================ ======== =================================================
``scn_pe``                   775      operand registers, active and shadow accumulators
``scn_block_acc``            6,517    products, span sums, digit products, term register
``scn_block_acc_norm``       6,268    chunked term sum, carries, magnitude, normalization
``scn_block_acc_add``        8,889    frame align, chunk sums, carry select, rounding
Total                        22,449   2,029 flops
============================ ======== =================================================

Every register-to-register path meets 2.5 ns, and the worst five all end in
the chunk sums of the frame adder with 701 to 779 ps of slack. The 14 by 18
bit digit products and the FP8 product shift-and-add are not among them. The
array holds 1,024 PEs, so the PEs alone come to 22,987,776 cells and
2,077,696 flops. The whole array (``scn_mac_array``) was not synthesized.

5. Failing paths
================

The failing paths are listed in the following table. Each is reported with
the unit command that measured it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 10 46

   * - Unit
     - Start and end
     - Slack
     - Logic on the path
   * - ``scn_quantizer`` (before the fix)
     - ``log2_s2`` to ``shared_s3``
     - -5,266.8
     - The block maximum was a chain of 32 compare-and-select steps in one
       stage, followed by the subtract and clamp of the shared exponent.
       It is now a comparator tree over three stages, and the unit meets
       2.5 ns with 1,003.8 ps of slack (figure in the table above, from the
       same command).
   * - ``scn_spad``
     - input ``dma_spad_rd_req`` to output ``spad_dma_rd_req_ready``
     - -474.0
     - The ready is formed in the same cycle from the request, through the
       bank decode and arbitration of each bank. It must come from
       registered state (a skid buffer at the requester port) so that no
       valid-to-ready path crosses the unit.
   * - ``scn_host_if`` (before the fix)
     - no netlist
     - --
     - ABC did not finish (section 3). The registers now merge writes
       against their own value, and the unit meets 2.5 ns with 861.9 ps of
       slack (``scripts/flow.sh unit scn_host_if``).
   * - ``scn_dma``
     - no netlist
     - --
     - ABC on ``scn_dma_rd`` did not finish within the run's limit
       (section 3). Its timing is unknown.
   * - ``scn_vector``
     - no netlist
     - --
     - The stage metadata ``meta_q`` (4 entries of 1,184 bits) was inferred
       as a 4,736-bit memory, and the flow refuses memories over 4,096 bits
       outside ``scn_sram_sp``. The metadata and every delay line are now
       packed arrays, and the synthesis log of ``scripts/flow.sh unit
       scn_vector`` lists no inferred memory, so the memory check passes.
       ABC maps each of the 64 lane instances of that run on its own, and
       the run had mapped 46 modules after 90 minutes on the loaded
       machine when it was stopped, so cells and slack are not known. The
       run predates the GELU stage, the tile reader and the SOFTMAX and
       LAYERNORM pipelines.

The worst paths of the units that met timing are listed in the following
table for reference.

====================== ============================================== ========
Unit                   Worst path                                     Slack
====================== ============================================== ========
``scn_pe``             ``small_b`` through a 26-bit chunk add with    700.6
                       carry in one to ``sum1_c`` in the block
                       accumulator's frame adder
``scn_ctx_sched``      input ``host_all_glb_cfg`` to ``deficit_q``    198.7
``scn_ctx_sched``      ``budget_left_q`` to ``deficit_q``             907.7
``scn_host_if``        input ``fault_host_state`` to the doorbell     861.9
                       tail register
``scn_host_if``        write address slot of ``scn_host_if_axi`` to   1,218.2
                       the doorbell tail register
``scn_cmd_proc``       input ``quant_cmd_blk_done`` to the progress   667.2
                       flag of a context
``scn_cmd_proc``       ``p2_x_q`` to ``p3_prod_q`` in the decoder     1,030.7
``scn_fault_ctr``      input stall increment to a 48-bit counter      1,081.5
====================== ============================================== ========

6. Layout
=========

``scn_ctx_sched`` was taken through the layout flow with ``scripts/flow.sh
pnr scn_ctx_sched`` at full size. The core is kept at 30% utilization and
pins may sit on every track, because the unit has 4,427 pins on about
1,550 um² of cells. At 45% utilization and the default pin spacing the pins
did not fit on the die edge. The figures after each stage are listed in the
following table. Slack is the worst over both corners, in picoseconds.

====================== ============ ============ ============ ================
Stage                  Instances    Setup slack  Hold slack   Other
====================== ============ ============ ============ ================
Detailed placement     13,649       -34.7        -11.5        31.8% utilized
Clock tree synthesis   14,847       126.3        0.0
Global routing         14,847       45.5         1.8          no antenna
                                                              violation
====================== ============ ============ ============ ================

The negative slack after placement is repaired by the timing repair of the
clock tree stage. Detailed routing was started but stopped by the run's
time limit during its first iteration, so routed DRC, the final timing at
both corners and the ``finish`` stage are not known for this unit. No other
unit was laid out.

7. Whole design
===============

``scn_npu_top`` was taken through synthesis once at full size with
hierarchy kept and instance caching on, from a copy of the sources, with
its address space and run time capped so that it could not starve other
builds:

``prlimit --as=12000000000 -- timeout 5700 scripts/flow.sh synth``

The frontend step (``1_1_yosys_canonicalize``) elaborated the whole design
in 13 min 50 s with a peak of 274 MB (295 MB for the whole process tree),
on a machine at a load of 20 to 47. The synthesis step (``1_2_yosys``) then ran for 70 min
with 5 min 26 s of CPU time and 162 MB of memory, and was stopped by hand
inside the first coarse pass (``OPT_CLEAN`` of step 3.6.14), before any
module had reached ABC, so that the run ended within its session. The full-design cells, flops,
macros and slack are therefore not known, and no result of this run counts
as a pass.

The array cannot be reduced for a shorter run from the flow configuration
alone. ``ArrayRows`` and ``ArrayCols`` are constants of ``scn_pkg`` rather
than parameters of ``scn_npu_top``, so ``SCN_PARAMS`` has nothing to
override. The full design holds 1,024 ``scn_pe`` instances of 22,449 cells
each, about 23 million cells for the array alone. ``scn_mac_array`` was not synthesized as a whole, and the
gate-level test of a synthesized netlist in Icarus was not run.
