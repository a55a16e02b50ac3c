=====================================
Scioto-NPU Implementation
=====================================

1. Flow
=======

Scioto-NPU is implemented on the ASAP7 PDK with the stock OpenROAD flow
scripts, at one clock of 2,500 ps (400 MHz). The whole design is synthesized
and timed with the PE group taken as an abstract (section 7), and every unit
is placed and routed on its own, at reduced parameters or as its largest
sub-modules where it would exceed 50,000 cells (section 6). One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every build.

The module to build is chosen with ``SCN_TOP``, its sources come from
``rtl/scn_npu.f`` through ``scripts/flist.sh``, and ``SCN_PARAMS`` overrides
its top-level parameters. Yosys reads the sources with the slang frontend and
``SCN_ASAP7`` defined, and every ``scn_sram_sp`` instance of more than 4,096
bits becomes ``fakeram7_2048x39``, ``fakeram7_256x256`` or
``fakeram7_64x256`` macros (section 8). Hierarchy is kept, and the frontend
caches instances (``SYNTH_SLANG_ARGS``). Each parameter set of a module
becomes one Yosys module, which ABC maps once however many instances it has.

``scripts/flow.sh`` drives the flow. Its commands are listed in the
following table.

=============================== ======================================================
Command                         Result
=============================== ======================================================
``scripts/flow.sh synth``       Full ``scn_npu_top`` synthesized and timed, with
                                ``scn_pe_group`` taken as an abstract (``make synth``)
``scripts/flow.sh unit <top>``  One build synthesized and timed
``scripts/flow.sh macro <top>`` LEF view and WC and BC Liberty models of a build
                                (section 6.4)
``scripts/flow.sh pnr``         Every layout build placed, routed and timed at both
                                corners (``make pnr``)
``scripts/flow.sh pnr <top>``   The named builds only
``scripts/flow.sh pins <top>``  Synthesis, floorplan and pin placement of one build
                                (section 6)
``scripts/flow.sh grid <top>``  Power grid check of the floorplan of one build
                                (section 6.5)
=============================== ======================================================

The command takes the settings of the following table from its
environment.

================== =============================================================
Setting            Effect
================== =============================================================
``BUILD``          Build folder (``build/syn`` unless set)
``NUM_CORES``      Threads of the flow steps
``FULL_SIZE=1``    Every unit built whole at its shipped parameters
``WHOLE=1``        Every unit built whole at its reduced parameters, which gives
                   the cells of each sub-module from one synthesis
``TOP_ABSTRACTS``  Units that the top build takes as abstracts
                   (``scn_pe_group`` unless set)
``SCN_BLACKBOXES`` Modules that Yosys takes as black boxes, one cell each
                   (section 6.3)
``SCN_DEFINES``    Verilog defines of a build (``TOP_DEFINES`` for the top)
``SCN_SHARE=0``    Resource sharing off (section 3.2)
================== =============================================================

Each unit takes the sizes that a layout may shrink as parameters, whose
defaults are the shipped values of ``scn_pkg``. They are listed in the
following table.

====================== =====================================================
Unit                   Size parameters (default)
====================== =====================================================
``scn_cmd_proc``       ``NUM_CTX`` (8), passed to the decoder, fetch, DMA
                       issue and tile generator
``scn_dma``            ``NUM_CTX`` (8), ``RD_TAGS`` (32), ``WR_TAGS`` (16)
                       and ``RESP_DEPTH`` (8), passed to ``scn_dma_wr``
``scn_spad``           ``NUM_BANKS`` (32), ``BANK_WORDS`` (2,048) and the
                       lane count of each requester (12, 8, 8, 4 and 4)
``scn_operand_stager`` ``Rows`` and ``Cols`` (32), and ``KnDepth`` (8) of
                       ``scn_stg_wave``
``scn_mac_array``      ``ROWS``, ``COLS`` (32) and ``GROUP`` (8)
``scn_pe_group``       ``GROUP`` (8)
``scn_mac_drain``      ``ROWS`` and ``COLS`` (32)
``scn_quantizer``      ``LANES`` (32), which must equal ``ArrayCols``
``scn_vector``         ``LANES`` (32) of the column scale, bias, tile reader
                       and DWCONV lanes, passed to ``scn_vec_job`` with
                       ``RD_LANES`` (8), one read lane per four lanes
``scn_host_if``        ``NUM_CTX`` (8)
``scn_fault_ctr``      ``NUM_CTX`` (8)
====================== =====================================================

A layout build takes the reduced values that ``PARAMS`` of
``scripts/flow.sh`` gives it as Tcl name and value pairs. A unit that no
parameter brings under 50,000 cells is laid out as its largest sub-modules,
named in ``UNIT_ABSTRACTS``. Each of them is a layout of its own at its own
``PARAMS`` entry, and the unit takes its LEF view and Liberty models in
place of the logic. ``unit``, ``macro``, ``canon``, ``pins`` and ``pnr`` cut
the abstracts of a unit first. A Liberty cell has no parameters, so the
frontend runs with ``-Wno-undefined-param-override`` and drops the
parameters that a parent gives an abstract. The parent's entry must
therefore agree with that of the sub-module, and nothing but the entries
themselves ensures it.

The quantizer takes a whole output row of 32 lanes per cycle, which is
exactly one OCP block of 32 elements or two of 16. It cannot find a block
maximum over several cycles, so it refuses a lane count other than
``ArrayCols`` and is laid out as its sub-modules instead.

The top build names ``scn_pe_group`` as an abstract. Yosys reads it as a
black box, and the timer loads 128 macro instances instead of about 11
million cells (section 7.1). ``scripts/flow.sh synth`` cuts the abstract of
the full-size group under ``build/syn/full/``, apart from the reduced group
of the layout builds. Paths inside the group are timed by the group's own
build, and paths into and out of it by its Liberty model.

``SCN_ARRAY_ROWS`` and ``SCN_ARRAY_COLS`` set ``ArrayRows`` and
``ArrayCols`` of ``scn_pkg``, which are 32 when the defines are absent. A
reduced array does not elaborate at present, because the tile reader of the
vector unit requires 32 array rows, its row pipelines take rows of 32
columns, and the quantizer requires its lane count to equal ``ArrayCols``.

Synthesis timing is reported by ``syn/timing.tcl`` on the synthesized
netlist with ideal clocks. The report gives the cell, flop and macro counts
(``scn_cells``, ``scn_flops`` and ``scn_macros``, where ``scn_flops``
counts the macros as sequential cells), the worst slacks and the twenty
worst setup endpoints with their start points, between
``scn_worst_paths_begin`` and ``scn_worst_paths_end`` of ``timing.log``.
Build products are written to ``build/syn/<top>/``.

2. Constraints
==============

The block runs on one clock. Every port faces flops on the same clock, so
each side of a port path is given a share of the period. The delays follow
the port budgets of the microarchitecture document (section 4.1). The
constraints are listed in the following table.

===================== ======== =====================================
Constraint            Value    Applies to
===================== ======== =====================================
Clock period          2,500 ps ``clk`` (400 MHz)
Clock uncertainty     50 ps    ``clk``
Input delay, maximum  750 ps   every input except ``clk``
Input delay, minimum  125 ps   every input except ``clk``
Output delay, maximum 750 ps   every output
Output delay, minimum 125 ps   every output
False path            --       from ``rst_n`` of ``scn_npu_top``
Setup corner          WC       SS libraries, 0.63 V
Hold corner           BC       FF libraries
Hold repair margin    25 ps    after clock tree synthesis (10 ps for
                               some builds, section 6)
===================== ======== =====================================

The false path is the only timing exception. The top's ``rst_n`` asserts
asynchronously, and its release passes the ``scn_rst_sync`` wrapper, whose
output is timed like any other net. In a unit build ``rst_n`` stands for
that synchronizer's output, and its recovery and removal checks are timed
against the port delays.

Before placement the synchronizer drives the whole reset tree through one
unbuffered net. ``syn/timing.tcl`` therefore disables the timing of the
synchronizer and leaves the asynchronous set and reset pins, and the reset
input of an abstract, out of its endpoints, so that synthesis timing covers
register data pins and outputs only.

In a unit build the port delays refer to the clock pin of one flop of the
unit (``-reference_pin``), because at the top the flops on the other side
of a port hang on the same clock tree. Under the ideal clock of synthesis
and placement that pin has no latency, and the budgets apply unchanged.
After clock tree synthesis the outside flops take the unit's insertion
delay instead of an ideal edge at the clock port, which would otherwise
turn every registered input into a hold violation. The top keeps the plain
delays at its own ports.

A combinational path from an input to an output of a unit is left 950 ps by
these budgets. At the top the same path continues into the logic of both
neighbouring units, and it is therefore treated as failing when it misses
that budget.

Hold slack after synthesis, given in the tables of section 4, lies on
flop-to-flop and flop-to-macro paths without logic under an ideal clock with
50 ps of uncertainty. It is repaired after clock tree synthesis and is not a
result of the unit.

3. Synthesis
============

Technology mapping runs ABC with the flow's speed script. Hierarchical
synthesis (``SYNTH_HIERARCHICAL = 1``) hands ABC one module at a time, which
bounds the run time of the full design. The vector unit is built by the flat
script with its hierarchy kept instead (section 3.2).

3.1 Technology mapping
----------------------

The speed script computes structural choices with SAT (``&dch`` and
``&synch2``, six calls per module), and on wide register multiplexers each
call can take minutes. The flow has no setting that drops the choice step.
``SYNTH_ARGS = -noabc`` removes only the generic ABC pass inside the Yosys
``synth`` command, never the mapping to the liberty cells, and ``ABC_AREA``
selects a script that also computes choices. The RTL therefore avoids
registers whose next value depends on a wide shared read multiplexer:

- The registers of ``scn_host_if`` merge the strobed bytes with their own
  value, its write checks read only the control and mask words of the
  context written, and the per-context registers form a module of their own
  (``scn_host_if_ctx``).
- ``scn_dma_rd`` reads the tag record and the three seam words of a beat
  one cycle ahead into a lookup register, and takes the word written by the
  beat in process when both meet. The realignment and the word emission are
  modules of their own (``scn_dma_rd_align``, ``scn_dma_rd_emit``).

3.2 Resource sharing in the vector unit
---------------------------------------

The vector unit is built with ``SCN_SHARE = 0`` (``syn/config.mk``), which
``scripts/flow.sh`` sets for ``scn_vector`` alone. The first coarse run of
the hierarchical script takes no ``SYNTH_ARGS``, so ``-noshare`` cannot reach
it. With ``SCN_SHARE = 0`` the flow runs its flat script instead, and the
canonicalization step marks every module ``keep_hierarchy``
(``syn/keep_hierarchy.tcl``). The hierarchy is that of the hierarchical
script, ABC still maps one module at a time, and the coarse passes run once,
with ``-noshare``. The clock and the constraints are unchanged.

The sharing pass (``share``) proves each candidate pair of operators
exclusive with one SAT call before it merges them. While the tile reader
converted its 32 MX lanes in one module, the pass paired each of its 97
shifters with the same shifter of the other lanes and could merge none,
because the lanes always convert together. The conversion is now one module
per lane (``scn_vec_mx_convert``), in which the pass finds no candidate, but
no run of ``scripts/flow.sh unit scn_vector`` with sharing has completed, so
the unit keeps the setting.

4. Unit results
===============

Each unit is synthesized with ``scripts/flow.sh unit <top>`` and timed by
``syn/timing.tcl`` at the slow corner against 2,500 ps, with hold at the
fast corner. The results are listed in the following table. Cells include
macros, flops count the macros as sequential cells, and slack is in
picoseconds. The notes below the table give the command, area, wall time
and peak memory where they were recorded.

====================== =============== ========= ======= ====== ======= =========== ===== ====
Unit                   Parameters      Cells     Flops   Macros Setup   Register    Hold  Note
                                                                        to register
====================== =============== ========= ======= ====== ======= =========== ===== ====
``scn_host_if``        shipped         29,332    4,414   0      998.1   1,215.9     -13.1 (1)
``scn_ctx_sched``      shipped         32,562    1,177   0      152.1   361.0       --    (2)
``scn_fault_ctr``      shipped         14,305    2,343   0      1,055.5 1,657.3     -13.7 (3)
``scn_cmd_proc``       shipped         248,252   29,415  2      539.3   539.3       -37.4 (4)
``scn_cmd_proc``       NUM_CTX 2       129,154   18,547  2      576.7   576.7       -37.4 (5)
``scn_dma``            shipped         251,995   36,664  8      187.0   507.7       --    (6)
``scn_spad``           shipped         387,174   14,553  128    154.8   996.7       --    (7)
``scn_operand_stager`` shipped         716,700   150,678 0      263.7   263.7       --    (8)
``scn_operand_stager`` Rows 8, Cols 4  182,274   24,203  0      185.5   185.5       --    (9)
``scn_pe_group``       shipped         85,577    6,887   0      756.1   756.1       -19.2 (10)
``scn_pe_group``       GROUP 4         49,339    4,083   0      974.0   974.0       --    (11)
``scn_pe_group``       GROUP 2         30,851    2,671   0      815.0   815.0       --    (11)
``scn_block_acc``      shipped         8,126     500     0      -263.7  945.9       --    (12)
``scn_mac_drain``      shipped         45,024    9,029   8      1,360.2 1,911.4     -52.3 (13)
``scn_mac_array``      ROWS 4, COLS 4, 13,226    2,345   8      1,395.3 1,990.0     --    (14)
                       GROUP 2
``scn_quantizer``      shipped         324,151   34,136  20     855.5   855.5       --    (15)
``scn_vector``         shipped         1,638,383 177,439 13     43.2    43.2        -51.9 (16)
====================== =============== ========= ======= ====== ======= =========== ===== ====

(1) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_host_if``,
3,876 um², 1 min of flow steps and 0.5 GB.

(2) ``NUM_CORES=2 scripts/flow.sh unit scn_ctx_sched``, 5 min.

(3) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_fault_ctr``,
1 min 39 s.

(4) ``BUILD=build/syn scripts/flow.sh unit scn_cmd_proc``, 35,539 um²,
31 min and 1.6 GB. This run predates the shared range multipliers of the
decoder (section 4.4), and the full-size unit has not been synthesized
since.

(5) ``WHOLE=1 BUILD=build/synw NUM_CORES=2 scripts/flow.sh unit
scn_cmd_proc``, the whole unit at the parameters of its layout builds
(section 4.4).

(6) ``scripts/flow.sh unit scn_dma`` before the unit had layout parameters
(``FULL_SIZE=1`` builds the same size now), 45,315 um², 9 min 41 s and
1.6 GB. This run predates the ring index of fetch faults, the byte count of
read beats and the ``RESP_DEPTH`` parameter.

(7) ``FULL_SIZE=1 scripts/flow.sh unit scn_spad``, 128 ``fakeram7_2048x39``,
472,273 um², 19 min 36 s and 2.6 GB. This run predates the partition fault
report that names the oldest unretired descriptor.

(8) ``FULL_SIZE=1 scripts/flow.sh unit scn_operand_stager``, 104,199 um²,
21 min 59 s and 4.4 GB. This run predates the restore buffer fix and the
``KnDepth`` parameter of the stager.

(9) ``WHOLE=1 BUILD=build/synw NUM_CORES=2 scripts/flow.sh unit
scn_operand_stager``, before the restore buffer fix and with the K by N
buffers at their shipped depth of eight.

(10) ``BUILD=build/syn scripts/flow.sh unit scn_pe_group``, 1 min 45 s on an
idle machine (section 4.1).

(11) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_pe_group`` with
the group size of its ``PARAMS`` entry. Four PEs come within 0.7% of 50,000
cells, so the layout build takes two.

(12) The block accumulator of one PE, ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit scn_block_acc``. It misses on a combinational port
path (section 5) and is laid out inside ``scn_pe_group``.

(13) ``BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit scn_mac_drain``,
eight ``fakeram7_64x256`` (section 8.1), 18,739.0 um². The worst hold path
runs from the RAM write register to the macro write data and is left to the
hold repair after clock tree synthesis (section 2).

(14) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_mac_array``, with
eight ``scn_pe_group`` abstracts of two PEs as its macros, cut before the
cuts moved to the repaired placement (section 6.4) and before the RAM
write register of the drain buffer (section 8.1). The drain buffer at four
rows by four columns holds 13,076 of the cells.

(15) ``WHOLE=1 BUILD=build/synw NUM_CORES=2 scripts/flow.sh unit
scn_quantizer``, with the prescale multipliers and the lanes in the build
and 20 ``fakeram7_64x256``. This run predates the registered stage enable
of the quantizer (section 5) and was not repeated.

(16) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_vector``,
234,442 um², 27 min 47 s and 6.6 GB, with the slack of its timing step run
again alone on the same netlist with the flow's ``run`` target and
``RUN_SCRIPT=syn/timing.tcl``. The unit misses its cell and flop targets
(section 4.2). This run predates the ``LANES`` parameter, the shared operand
normalization of the reciprocal units and the fix of DR-18, which sends the
PV results of the attention epilogue down the delay line of the S path (384
more flops). It is the best figure of the unit.

4.1 Processing element
----------------------

The PEs are built in groups of eight adjacent PEs of an array row around one
shared span path (``scn_pe_group``). A group holds the multipliers and block
accumulator paths of every format (INT8, MXFP8 in all four pairings, MXFP4
and E2M1 with E4M3 scales). Its cells and flops by module, from the run of
note (10) in section 4, are listed in the following table.

============================= ========= ====== ===== =====================================================
Module                        Instances Cells  Flops Contents
============================= ========= ====== ===== =====================================================
``scn_pe`` (flattened)        8         6,160  1,568 operand registers, active and shadow accumulators
``scn_block_acc``             8         45,112 3,176 products, span sums, half-span scaling, term register
``scn_block_acc_sum``         8         20,112 824   exact span sum of 100 bits
``scn_block_acc_path``        1         1,126  0     span select, accumulator select, return to the PEs
``scn_block_acc_norm``        1         4,198  623   carries, magnitude, normalization
``scn_block_acc_add``         1         8,869  696   frame align, chunk sums, carry select, rounding
Group                                   85,577 6,887
Per PE, its share of the path           10,697 861
============================= ========= ====== ===== =====================================================

The target of at most 11,000 cells and 1,000 flops per PE is met. The worst
hold path after synthesis is the boundary delay line of the PE
(``tag_valid_q``). The block accumulator is no layout build of its own,
because alone it has a combinational path from the PE accumulator back to
the PE, whose ends inside the group are both PE registers (section 5).

4.2 Vector unit
---------------

The vector unit is built by the flat script with every module kept (section
3.2). Its cells and flops by module, summed over every instance from
``reports/asap7/scn_vector/base/synth_stat.txt`` of the run of note (16) in
section 4, are listed in the following table. These flops do not count the
13 macros.

========================= ========= ========= =======
Module                    Instances Cells     Flops
========================= ========= ========= =======
``scn_vec_func``          1         277,008   29,304
``scn_vec_norm``          1         254,932   25,742
``scn_vec_attn``          1         265,590   29,742
``scn_vec_job``           1         415,726   46,769
``scn_vec_convert``       32        273,600   24,128
``scn_vec_add``           32        76,928    7,968
``scn_vector``, own logic 1         18,561    1,346
Others                    --        56,038    12,427
Total                     --        1,638,383 177,426
========================= ========= ========= =======

The unit misses its targets of at most 1,000,000 cells and 120,000 flops by
638,383 cells and 57,439 flops. Most of the excess lies in blocks that run
at one row per cycle and were not changed when the function pipelines were
rebuilt: the DWCONV sum path and the 32 column-scale converters. The
largest blocks are listed in the following table.

==================================== ========= =========== ==========
Block                                Instances Cells       Flops
==================================== ========= =========== ==========
DWCONV sum path (``scn_vec_dwconv``) 1         370,765     41,756
DWCONV multiply and add lanes        32        266,912     --
Function units (exp, recip, rsqrt)   13, 6, 1  280,316     --
GELU lane (``scn_vec_gelu``)         4         61,354 each 5,784 each
==================================== ========= =========== ==========

The GELU pipeline, the SOFTMAX and LAYERNORM pipeline and the attention
epilogue take a row in eight chunks of four lanes, with four instances of
each function unit that they need, and the values formed once per row run
on plain instances beside the lanes. Each pipeline stalls as a whole. Its
advance is registered, every module in it registers its own copy of the
next-cycle enable, every copy is reset, and rows leave through a two-row
buffer, because a single advance net would cross the kept module boundaries,
which ABC cannot buffer. Each lane module of the tile path takes its enable
from a gate of its own (microarchitecture document, section 3.3). The block
descriptions of the 18 tile-path stages wait in a RAM line, and the stages
keep 14 bits each. The tile reader registers the scale byte of the MX row
that it presents next, so its first MX row waits one cycle more after the
scale run. The worst paths of the unit still cross that byte's net of 192
pins (section 5).

The exponential, reciprocal and reciprocal square root units (numerics
specification, sections 7.6.3 to 7.6.5) were synthesized alone with
``NUM_CORES=2 scripts/flow.sh unit <module>``, with the 750 ps input delay
of the port budget on the operand. Their figures are listed in the
following table. The reciprocal and reciprocal square root were measured
before their FP32 operand normalization became one shared module, and
section 6.3 gives their cells after it.

================= ========== ============ ===== ========== ===== ====
Module            Stages     Cells        Flops Area (um²) Setup Hold
================= ========== ============ ===== ========== ===== ====
``scn_vec_exp``   10         16,729       629   2,003.5    936.0 -1.1
``scn_vec_recip`` 9          8,192        506   1,013.9    697.4 -0.8
``scn_vec_rsqrt`` 10         12,119       683   1,508.8    641.9 -1.3
Target            at most 10 about 12,000 --    --         --    --
================= ========== ============ ===== ========== ===== ====

The exponential misses its cell target by about 40%. Most of its cells are
in its multipliers (the 24 by 40 bit range reduction product, the 29 by 26
bit linear term, the 16 by 16 bit square, weight and square term products
and the cube coefficient product) and in its two 64-entry tables of 33 and
29 bits. Reaching the target needs a cheaper algorithm, which the numerics
specification would state first.

4.3 Host interface, scheduler and fault unit
--------------------------------------------

The three units are laid out whole at their shipped eight contexts. The
fault unit answers the host interface through an addressed read port
(microarchitecture document, section 2.2) instead of wide buses. The pins of
both units, counted on the ports of the synthesized netlists of section 4,
are listed in the following table.

================= ====== ======= =====
Unit              Inputs Outputs Pins
================= ====== ======= =====
``scn_host_if``   482    4,358   4,840
``scn_fault_ctr`` 666    157     823
================= ====== ======= =====

4,208 of the outputs of ``scn_host_if`` are the configuration bundle
``host_all_ctx_cfg``, the eight context register sets of
``scn_host_if_ctx``, which every unit reads in parallel. Both units take
``NUM_CTX`` and elaborate with slang at 2, 3 and 8 contexts, but neither
needs a reduced size and neither was synthesized at one.

The levels of the scheduler take their inputs from registers, and its
credit is a register of its own. Both refunds of a dropped tile and the
charge of an assigned cycle past the reservation are formed from registers,
and the owner input only selects one of them ahead of the credit add. The
high-priority budget compares its window and assigned-cycle counts with the
registers in every cycle and registers the result, so the grant reads a
flop for each context's level.

4.4 Command processor
---------------------

The descriptor decoder checks at most one descriptor per nine cycles.
Because descriptors arrive far less often than once per cycle, one multiplier
pair of 16 by 16 bits serves the nine ranges of a descriptor in turn, range
r in step r of the multiply stage, where two products per range in one
stage would take 18 multipliers. The stage registers before it hold until
the last step, and every later stage is unchanged. The check results, the
detail codes and the job ranges therefore do not depend on the sharing. A check
takes eight cycles longer than with one stage. An assertion in
``scn_cmd_decode_chk`` checks that no descriptor reaches the multiply stage
before the one ahead of it has finished its steps.

The cells of the unit at the two contexts of its layout builds, from the
Yosys statistics of the run of note (5) in section 4, are listed by module
in the following table with the layout build that holds each module. A
module of several instances is listed with the cells of all of them.

=========================================== ========= ======= ====== ====================
Module                                      Instances Cells   Flops  Layout build
=========================================== ========= ======= ====== ====================
``scn_cmd_ctx``, ``scn_cmd_run_step``       2         23,456  3,366  ``scn_cmd_proc``
``scn_cmd_decode``                          1         38,577  5,604  ``scn_cmd_decode``
``scn_cmd_ranges``                          1         6,377   0      ``scn_cmd_decode``
``scn_cmd_check``                           1         223     0      ``scn_cmd_decode``
``scn_cmd_geom``                            1         28,254  5,345  ``scn_cmd_geom``
``scn_cmd_tile_gen``, ``scn_cmd_tile_base`` 1         25,674  3,117  ``scn_cmd_tile_gen``
``scn_cmd_fetch``                           1         4,707   769    ``scn_cmd_proc``
``scn_cmd_dma_issue``                       1         1,211   265    ``scn_cmd_proc``
``scn_cmd_proc`` and RAM                    1         675     81     ``scn_cmd_proc``
Total                                                 129,154 18,547
=========================================== ========= ======= ====== ====================

The descriptor checks (decode, geometry, range operands and field checks)
hold 73,431 of the 129,154 cells, and neither they nor most of the tile
generator depend on the context count. Fewer contexts therefore cannot bring
the unit under 50,000 cells, and it is laid out as four builds (section
6.1): the geometry stage, the decoder with the geometry stage as its
abstract, the tile generator, and the rest of the unit with the decoder and
the tile generator as abstracts.

4.5 DMA engine and scratchpad
-----------------------------

The low-priority tag caps of the DMA engine, the zero-rate flag of each
token bucket and the priority view of each context are registered in the
engine, so a change of the configuration takes effect one cycle later. The
ring index of a descriptor fetch is registered in the window check stage,
which every fetch burst passes before it can issue or fault. Bus errors are
reported through one register of ``scn_dma``.

The four write buffers of ``scn_dma_wr`` form a pool. A store takes the
lowest free buffer, and the scratchpad read and fill stages work through the
buffers in allocation order, which a ring of buffer indices keeps. The write
address stage issues from the oldest filled buffer without an address whose
context is neither stopped nor held for tokens, found with a 4 × 4 age
matrix. A low-priority buffer is also skipped while a high-priority context
is enabled and ``low_open_q`` has reached ``LP_WRITE_TAGS``. This count of
``scn_dma_wr`` follows each low-priority write from its write address to its
response, so the limit holds exactly at the memory port. A filled buffer of a
stopped context is dropped and freed at once. Write data leaves in write
address order through a FIFO of buffer indices, and a buffer is freed when
its last beat has been read. The pick reads only registers (the slot flags,
the bucket signs, the two tag caps and ``low_open_q``), so it fits in the
cycle that loads the write address register.

A token bucket (``scn_dma_tbkt``) is charged for a read in the cycle that
loads its address register, and for a store when ``scn_dma_wr`` reports the
write address from a register one cycle after issuing it. The sign bit and
zero-rate flag of each bucket go to the write address stage straight from
their registers. A limited context is held while its bucket is negative and
for the two cycles after each of its write addresses, until that charge has
reached the bucket. The hold covers the whole context, which keeps its own
addresses in order while the buffers of other contexts pass it. Each bucket
also counts the beats of its context's stores that hold a write buffer and
have no write address yet, and a store takes a buffer only while the bucket
less those beats is not negative. A context holds at most two buffers
without a write address, so the scratchpad reads and the fill of its next
burst overlap the fill and write address of the one before, and a context
that stores alone keeps the port busy. A store enters beside one of its own
context only while no context holds two such buffers and no buffer without
an address belonged to a limited context whose bucket was negative in the
cycle before (``ctx_room`` of ``scn_dma_wr``, which that register keeps off
the input ports). A lowered ``TB_DEPTH`` clips a bucket to a value that is
not negative, and a context that becomes limited starts from a full bucket,
so the older of two buffered stores then still finds tokens and only the
second can wait for them. While it waits, no store enters beside another of
its context, so it holds one buffer and the other three take one store of
each other context at a time. A store that enters while the charge of an
earlier write address of its context has not reached the bucket can also
wait, when ``TB_DEPTH`` is lowered below that burst's length in those
cycles. A store of a limited context also waits while more than two buffers
hold stores of limited contexts without a write address (``wr_limited_free``
of ``scn_dma_issue``), which leaves one buffer to the unlimited stores.

The low-priority write count ``wr_low_used_q`` of ``scn_dma`` follows each
low-priority store from its buffer to its response or drop. Admission
compares it, less the low-priority buffers without an address whose bucket
is negative (``low_held_count`` of ``scn_dma_wr``), with ``LP_WRITE_TAGS``,
so a store held for tokens keeps no other context out. A low-priority store
also waits while more than two buffers hold low-priority stores without an
address, and a limited one while more than one of them is limited
(``wr_low_free`` and ``wr_low_limited_free``). A low-priority buffer that the
write limit holds, for example after ``LP_WRITE_TAGS`` is written zero,
therefore always leaves a buffer to the high-priority stores, and held
limited stores always leave one to the unlimited low-priority stores. The
limit is applied to each buffer by its own class, so a context whose
priority changes sends its new high-priority stores past its older
low-priority ones rather than holding them on the limit.

The low-priority read count of ``scn_dma`` is released by the last beat of
each read, which ``scn_dma_rd`` reports from a register. The read tag itself
stays allocated while its last scratchpad word waits for the next burst of
the row (a tail seam), because that word is kept in the tag's carry slot.
Tail seams whose next burst has not issued hold at most one tag per context,
so the low class always finds a tag below its limit of ``RD_TAGS`` − 2 while
``RD_TAGS`` exceeds ``NUM_CTX`` + 1, which the checker of ``scn_dma`` requires.

``RESP_DEPTH`` (eight response entries per write lane in the block) is
halved in the builds of ``scn_dma_wr`` and ``scn_dma``, which passes it to
its write path, so the whole engine at its layout parameters is the engine
that is laid out. The unit test ``dma_layout`` runs the engine at these
parameters (verification document, section 2.6).

The context and tag fields of the engine's records keep their full widths
at every size. An array sized by ``NUM_CTX``, ``RD_TAGS`` or ``WR_TAGS`` is
indexed with the low bits of such a field, through the index widths
``CtxIndexW`` and ``TagIndexW``. At the shipped size these equal the field
widths, and every tag is allocated below ``RD_TAGS`` or ``WR_TAGS`` and
every context is below ``NUM_CTX``, so the dropped bits are zero.

The lane ready of the scratchpad is one pairwise order over the lanes. A
lane's ready is its valid less any same-bank request that goes ahead of it,
and the ages, rotation positions and scrub state come from registers. A
request that fails its granule check is arbitrated like any other, which
keeps the check off the ready path. The grant is still combinational in the
request cycle, so the path from a requester's flop through the bank
arbitration to that requester's ready logic crosses units and is timed whole
only at the top (section 7.2).

Every requester holds a lane request, unchanged, until its ready. This also
applies to a request whose context is reset or faults while it waits. The
write-back keeps the words of a row whose epoch has changed on their lanes
until each is granted, and drops only the stale rows that have not yet
reached its issue stage. The scratchpad takes ``fault_all_stop`` and performs
no bank access for a granted write of a stopped context, so the writes that
the write-back and the DMA load lanes drain after a reset or fault leave the
partition unchanged. The stop and the epoch of a context change on the same
clock edge, so every old-epoch write granted from then on is dropped. The
stop is selected by the lane's context like its granule mask and gates only
the bank access, which keeps it off the ready path.

The age and rotation registers of the arbiter are loaded from the request of
the cycle before and apply to the request of the next cycle. They are right
only because a waiting request is still the same request one cycle later.
``scn_hs_chk`` on every lane and ``a_aged_request_held`` of
``scn_spad_arb_chk`` check this. A request that was replaced while it waited
would otherwise inherit the age of the request before it and could pass
high-priority requests of its new bank without having waited.

The layout build of the scratchpad takes two banks of 256 words (one
``fakeram7_256x256`` each) and half the lanes of each requester: six
stager, four write-back, four vector, two DMA read and two DMA write lanes.
With the 36 lanes of the block, ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit scn_spad`` at two banks gave 53,714 cells, 31,513 of
them in the lane decode and read return of ``scn_spad`` itself.

4.6 Operand stager, array and quantizer
---------------------------------------

The operand stager is laid out as its wave sequencer (``scn_stg_wave``),
its walkers with the im2col rows and the scale gatherer
(``scn_stg_walkers``), and its slots (``scn_stg_slots``). ``KnDepth`` of
``scn_stg_wave`` (eight words in each K by N buffer) is halved in the
layout builds, as ``RESP_DEPTH`` of the DMA engine is (section 4.5),
because neither buffer shrinks with rows, columns, contexts or tags. The
rate of K by N operands and of store data is lower at these depths. The
unit test ``operand_stager_layout`` runs the stager at the size of its
layout builds (verification document, section 2.6).

The array takes its PE groups as abstracts. Its drain buffer keeps its rows
in RAM (section 8.1), and at the four rows by four columns of the layout
build that RAM holds 1,024 bits, which the wrapper keeps in flops.

Every row of the quantizer passes the 20 prescale stages of output format 5,
with their 34 FP32 multipliers, whatever its output format, and the two
delay lines of those stages sit in RAM (section 8). The quantizer is laid
out as its prescale stages, its 32 lanes and its write-back, with the
multipliers (``scn_vec_fmul``) as abstracts of the prescale build.

5. Critical paths
=================

The worst paths of the unit builds that meet 2.5 ns are listed in the
following table. Their slacks are those of sections 4 and 6.1.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Build
     - Worst path
     - Worst register-to-register path
   * - ``scn_host_if``
     - input ``fault_host_state`` to the doorbell tail register
     - write address register of ``scn_host_if_axi`` to the configuration
       register of a context
   * - ``scn_ctx_sched``
     - input ``stg_sched_owner_ctx`` through the reservation payment, the
       choice between the two refunds of a dropped tile and the three-input
       credit add into ``credit_q``
     - --
   * - ``scn_fault_ctr``
     - input ``sched_fault_busy_inc`` to the low half of a busy counter
     - the carry chain of that low half
   * - ``scn_cmd_proc``
     - between two ``carry`` registers of ``scn_cmd_geom``, at both sizes
     - the same
   * - ``scn_cmd_proc`` with abstracts
     - input ``host_all_ctx_cfg`` to a tail pointer of the fetch stage
     - --
   * - ``scn_dma``
     - input ``m_axi_arready``, and with abstracts from there through the issue
       stage into ``scn_dma_wr``
     - --
   * - ``scn_spad``
     - a request input through the pairwise lane order to a ready output
       (``dma_spad_wr_req`` to ``spad_dma_wr_req_ready`` at 32 banks)
     - --
   * - ``scn_operand_stager``
     - the pending pointer of ``scn_stg_slots`` through the wave sequencer to a
       pixel row register of ``scn_stg_scale_gather``, at both sizes
     - the same
   * - ``scn_pe_group``
     - the PE index of the normalized span (``norm_add_id``) through the
       accumulator select of the eight PEs and the alignment shift into
       ``small_b`` of the add
     - the same
   * - ``scn_mac_drain``
     - input ``arr_vec_row_ready`` to the enable of the output register
     - the chain state to a macro address
   * - ``scn_quantizer`` whole
     - the write-back skid register through the pipeline advance to the
       exponent register of a lane, before the registered stage enable
     - the same
   * - ``scn_vector``
     - ``u_job/dwconv_q`` through the DWCONV select of the registered scale
       byte, its net of 192 pins to the 32 MX converters of the tile reader
       (925 ps), and the SOFTMAX and LAYERNORM stage, which the row passes
       without stopping, to the output buffer of ``scn_vec_norm``
     - the same

The paths that fail are listed in the following table with their cause.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Build
     - Path
     - Cause
   * - ``scn_block_acc``
     - input ``pe_bacc_acc`` to output ``bacc_pe_acc``
     - A combinational path of 1,213.7 ps of logic against the 950 ps that the
       port budgets leave such a path. Inside ``scn_pe_group`` both ends are PE
       registers, so the block accumulator is laid out inside the group and the
       path does not fail there.

The quantizer meets 2.5 ns with its abstracts. Its stages advance on a
registered enable, which the write-back decides a cycle ahead
(``wb_quant_advance_ahead``, the next-cycle value of its ready) and which
the quantizer top, the prescale build and each lane load into a flop of
their own, reset to 0. Each copy equals the former advance, so the cycle
behaviour is unchanged. The quantizer testbench gave the same trace before
and after the change for seeds 1 to 3, with 3,033 cycles of scratchpad
backpressure, and the assertion ``a_advance_copies`` of
``scn_quantizer_chk`` checks that the copies agree. The prescale model
needs that input 176.5 ps ahead of the clock, where it needed the enable
itself 2,206.7 ps ahead before. The prescale build has no combinational
path through it. It returns the product, the NVFP4 flag, the NaN-half flags
and the E4M3 scale from flops, and the top makes the final choice. Every
other signal between the three builds leaves a flop, except
``wb_quant_busy``, which decodes two flops of the write-back. The worst path
into an abstract runs from the input ``fault_all_epoch`` through the stale
check of the write-back to the enable flop of the prescale build
(918.4 ps), and the write-back alone meets the port budgets on that path
with 654.1 ps. The worst hold path ends at a write-data pin of the row
delay RAM.

The operand stager also meets 2.5 ns with its abstracts (551.9 ps, with
``BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit scn_operand_stager``,
26 min 31 s and 0.70 GB with its five cuts). Its readiness, emit and cancel
once crossed three abstracts in one cycle and missed by 1,322.8 ps. Every
signal between its five builds now leaves its module from a register
(architecture document, section 3.3.1), and the restore of a switch takes
one cycle more (interface specification, section 6.11). The worst path runs
from the pending pointer of ``scn_stg_slots`` (671.0 ps to its output) into
the wave sequencer, whose model needs it 1,227.0 ps ahead of the clock. The
only port path left through the glue is ``accept``, from the top port
through one AND gate to the walkers.

6. Layout
=========

Each build is placed and routed by ``scripts/flow.sh pnr <top>``, which runs
the flow's ``finish`` target and then ``scripts/pnr_report.py``. The report
takes the cells, the worst setup and hold slack at each corner and the
unrouted nets from ``syn/layout_timing.tcl``, which loads the final database
with the parasitics extracted by the finish step. Area and utilization come
from the flow's finish metrics, the DRC count from its detailed routing
metrics, and the wall time and peak memory from the step logs. A missing
report, an unparsed line or estimated instead of extracted parasitics fails
the build, and so do negative slack, a router DRC violation and an unrouted
net.

Unit builds have thousands of pins on small cores, so the core is kept at
30% utilization and pins may sit on every track. The builds that differ are
given their own settings in ``UNIT_VARS`` of ``scripts/flow.sh``, which are
listed in the following table.

================= ============================ =========================================
Build             Setting                      Reason
================= ============================ =========================================
``scn_ctx_sched`` ``PRE_IO_PLACEMENT_TCL``     its layouts kept two M5 spacing
                  (``syn/clock_pin.tcl``)      violations between ``clk`` and the
                                               signal pins beside it (section 6.2)
``scn_fault_ctr`` ``CORE_UTILIZATION=20``      its clean layout was made at 20%
``scn_host_if``   ``HOLD_SLACK_MARGIN=10``     at 25 ps the hold repair after clock tree
                                               synthesis reached its buffer limit
                                               (RSZ-0060) with every hold path at 4.5 ps
                                               or more
``scn_stg_slots`` ``CORE_UTILIZATION=15``      8,472 pins, and at 30% the die edge holds
                                               6,412 pin positions (PPL-0024)
six builds        ``HOLD_SLACK_MARGIN=10``     as ``scn_host_if``, for the builds of
                                               the hold table of section 6.2
``scn_vector``    ``SCN_SHARE=0``              section 3.2
``scn_mac_drain`` ``POST_CTS_TCL``             the macro clocks are taken from the
                  (``syn/macro_clock.tcl``),   register tree (section 8.1), and
                  ``SKIP_CTS_REPAIR_TIMING``   hold is repaired to 10 ps
                  and ``HOLD_SLACK_MARGIN``
================= ============================ =========================================

The scheduler places its clock pin with ``syn/clock_pin.tcl`` before pin
placement. The pin sits on M5 at the track nearest the middle of the lower
die edge, and signal pins are kept off the six tracks on each side of it.
``BUILD=build/syn NUM_CORES=1 scripts/flow.sh pins scn_ctx_sched`` placed
``clk`` at x 58.092 um, with the nearest signal pins six tracks (0.288 um)
away on both sides. The script assumes a regular M5 track grid and the
lower edge.

6.1 Layout builds
-----------------

``make pnr`` lays out the builds of ``PNR_UNITS`` in ``scripts/flow.sh`` in
turn. Every build stays under 50,000 cells after synthesis. A unit that no
parameter brings there is laid out as its largest sub-modules, and the unit
itself then takes them as abstracts (section 1). The builds are listed in the
following table in the order of ``make pnr``, with the builds of the vector
unit and the FP32 multiplier in section 6.3. Cells are those of the build's
own synthesis, with an abstract counted as one cell, and the slack is the
worst slack after synthesis with ideal clocks, setup at the slow corner and
hold at the fast corner, in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 20 24 24 9 7 8 8

   * - Build
     - Parameters
     - Abstracts
     - Cells
     - Flops
     - Setup
     - Hold
   * - ``scn_fault_ctr``
     - shipped
     - --
     - section 4
     -
     -
     -
   * - ``scn_ctx_sched``
     - shipped
     - --
     - section 4
     -
     -
     -
   * - ``scn_host_if``
     - shipped
     - --
     - section 4
     -
     -
     -
   * - ``scn_cmd_geom``
     - shipped
     - --
     - 28,591
     - --
     - 597.7
     - --
   * - ``scn_cmd_decode``
     - ``NUM_CTX 2``
     - ``scn_cmd_geom``
     - 45,374
     - --
     - 692.7
     - --
   * - ``scn_cmd_tile_gen``
     - ``NUM_CTX 2``
     - --
     - 25,725
     - --
     - 636.6
     - --
   * - ``scn_cmd_proc``
     - ``NUM_CTX 2``
     - ``scn_cmd_decode``, ``scn_cmd_tile_gen``
     - 29,961
     - 4,485
     - 773.9
     - -37.4
   * - ``scn_dma_rd``
     - ``NUM_CTX 2``, ``RD_TAGS 4``
     - --
     - 46,276
     - 7,272
     - 514.1
     - -12.9
   * - ``scn_dma_wr``
     - ``NUM_CTX 2``, ``WR_TAGS 2``, ``RESP_DEPTH 4``
     - --
     - 41,822
     - 5,703
     - 475.2
     - -11.8
   * - ``scn_dma``
     - ``NUM_CTX 2``, ``RD_TAGS 4``, ``WR_TAGS 2``, ``RESP_DEPTH 4``
     - ``scn_dma_rd``, ``scn_dma_wr``
     - 22,188
     - 3,016
     - 280.1
     - -15.5
   * - ``scn_spad``
     - ``NUM_BANKS 2``, ``BANK_WORDS 256``, lanes 6/4/4/2/2
     - --
     - 28,102
     - 2,619
     - 467.1
     - -51.9
   * - ``scn_stg_wave``
     - ``Rows 8``, ``Cols 4``, ``KnDepth 4``
     - --
     - 44,485
     - 6,484
     - 604.8
     - -17.4
   * - ``scn_stg_conv_rows``
     - ``Rows 8``
     - --
     - 27,680
     - 2,281
     - 708.6
     - -12.9
   * - ``scn_stg_scale_gather``
     - ``Rows 8``
     - --
     - 11,214
     - 1,209
     - 891.3
     - -19.2
   * - ``scn_stg_walkers``
     - ``Rows 8``, ``Cols 4``
     - ``scn_stg_conv_rows``, ``scn_stg_scale_gather``
     - 36,623
     - 2,813
     - 466.7
     - -9.3
   * - ``scn_stg_slots``
     - ``Rows 8``, ``Cols 4``
     - --
     - 11,538
     - 2,433
     - 1,156.3
     - -14.3
   * - ``scn_operand_stager``
     - ``Rows 8``, ``Cols 4``, ``KnDepth 4``
     - ``scn_stg_wave``, ``scn_stg_walkers``, ``scn_stg_slots``
     - 33,545
     - 6,024
     - 551.9
     - -19.2
   * - ``scn_pe_group``
     - ``GROUP 2``
     - --
     - section 4
     -
     -
     -
   * - ``scn_mac_drain``
     - shipped
     - --
     - section 4
     -
     -
     -
   * - ``scn_mac_array``
     - ``ROWS 4``, ``COLS 4``, ``GROUP 2``
     - ``scn_pe_group``
     - section 4
     -
     -
     -
   * - ``scn_quant_prescale``
     - shipped
     - 34 ``scn_vec_fmul``
     - 15,361
     - --
     - 968.4
     - --
   * - ``scn_quant_lane``
     - shipped
     - --
     - 1,453
     - --
     - 920.0
     - --
   * - ``scn_quant_wb``
     - shipped
     - --
     - 19,562
     - 3,591
     - 765.0
     - -1.4
   * - ``scn_quantizer``
     - shipped
     - ``scn_quant_prescale``, 32 ``scn_quant_lane``, ``scn_quant_wb``
     - 41,732
     - 9,541
     - 872.7
     - -48.6

A build without abstracts was synthesized by ``BUILD=build/syn NUM_CORES=1
scripts/flow.sh macro <build>``, which cuts its abstract (section 6.4), and
timed by ``scripts/flow.sh unit <build>``. A unit with abstracts was run with
``BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit <unit>``, which cuts its
abstracts first, and ``syn/timing.tcl`` leaves the reset input of an abstract
out as it leaves out the reset pins of flops. The scratchpad was run with
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_spad`` and holds two
``fakeram7_256x256`` macros, with 1,396.7 ps of slack from register to
register, and the quantizer holds the 12 ``fakeram7_64x256`` of its row delay.
The operand stager misses 2.5 ns with its abstracts on a path that the whole
unit meets (section 5). The row of ``scn_dma_wr`` was measured on this
revision by ``scripts/flow.sh unit scn_dma_wr`` on the synthesis of its
layout build (section 6.2), and the row of ``scn_dma`` by
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_dma`` with the
``scn_dma_wr`` abstract cut from that layout. The other rows are from RTL of
those builds that this revision does not change.

6.2 Results
-----------

The builds that were laid out to the end are listed in the following
table, all at the port delays of section 2 with the reset timed. Every net
of each is routed and no antenna violation is left. Slack is in
picoseconds, and wall time and peak memory are those of the flow steps.

.. list-table::
   :header-rows: 1
   :widths: 20 22 15 13 16 14

   * - Build
     - Cells, area, utilization
     - Setup slack, slow and fast
     - Hold slack, slow and fast
     - Wall time, peak memory
     - Result
   * - ``scn_fault_ctr``
     - 21,719, 2,697.9 um², 25.6%
     - 815.2, 1,293.1
     - 68.5, 19.5
     - 2 h 8 min, 7.71 GB
     - clean (1)
   * - ``scn_host_if``
     - 42,322, 4,795.2 um², 37.4%
     - 451.6, 1,151.6
     - 68.3, 7.0
     - 57.6 min, 13.55 GB
     - clean (2)
   * - ``scn_quant_lane``
     - 1,658, 199.8 um², 33.8%
     - 875.7, 1,320.8
     - 49.7, 24.0
     - 5.3 min, 1.44 GB
     - clean (12)
   * - ``scn_vec_fmul``
     - 6,564, 831.5 um², 33.2%
     - 306.8, 1,053.6
     - 100.2, 23.7
     - 11.3 min, 2.79 GB
     - clean (3)
   * - ``scn_stg_scale_gather``
     - 14,758, 1,748.6 um², 36.2%
     - 694.6, 1,244.4
     - 53.7, 19.5
     - 44.9 min, 4.68 GB
     - clean (10)
   * - ``scn_vec_add``
     - 2,709, 341.8 um², 34.7%
     - 879.9, 1,319.5
     - 100.0, 22.0
     - 8.2 min, 3.18 GB
     - clean (4)
   * - ``scn_vec_fadd``
     - 2,766, 343.9 um², 34.2%
     - 852.9, 1,316.9
     - 37.9, 22.8
     - 10.2 min, 1.86 GB
     - clean (4)
   * - ``scn_vec_convert``
     - 9,626, 1,233.8 um², 33.4%
     - 127.0, 975.7
     - 98.6, 20.0
     - 17.8 min, 3.52 GB
     - clean (4)
   * - ``scn_vec_exp``
     - 16,793, 2,060.1 um², 30.9%
     - 529.5, 1,498.1
     - 50.2, 21.2
     - 22.9 min, 6.2 GB
     - clean (5)
   * - ``scn_vec_recip``
     - 8,589, 1,073.5 um², 32.1%
     - 341.2, 1,097.7
     - 49.2, 20.1
     - 31.2 min, 3.06 GB
     - clean (7)
   * - ``scn_vec_rsqrt``
     - 12,882, 1,605.4 um², 32.0%
     - 346.5, 1,059.2
     - 45.1, 18.4
     - 43.7 min, 4.46 GB
     - clean (7)
   * - ``scn_pe_group``
     - 34,263, 4,183.2 um², 33.0%
     - 403.1, 1,481.0
     - 59.4, 15.3
     - 61.2 min, 10.31 GB
     - clean (8)
   * - ``scn_vec_out_buffer``
     - 17,226, 2,219.7 um², 37.1%
     - 727.4, 829.0
     - 54.7, 10.6
     - 95.4 min, 6.08 GB
     - clean (9)
   * - ``scn_ctx_sched``
     - 35,923, 4,207.9 um², 31.3%
     - 92.3, 985.5
     - 72.4, 19.3
     - 48.2 min, 11.29 GB
     - clean (6)
   * - ``scn_vec_dwconv_read``
     - 19,159, 2,743.7 um², 34.1%
     - 773.5, 1,254.6
     - 71.2, 7.4
     - 52.7 min, 7.23 GB
     - clean (11)
   * - ``scn_vec_reduce``
     - 14,960, 1,995.4 um², 32.1%
     - 825.2, 1,297.2
     - 62.8, 7.7
     - 27.3 min, 5.71 GB
     - clean (11)
   * - ``scn_quant_wb``
     - 23,039, 3,184.8 um², 34.4%
     - 684.1, 828.5
     - 59.4, 6.1
     - 46.7 min, 8.68 GB
     - clean (13)
   * - ``scn_dma_wr``
     - 49,065, 18,599.5 um², 31.5%
     - 314.8, 657.0
     - 70.8, -6.2
     - 87.8 min, 24.15 GB
     - hold missed (14)

(1) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr scn_fault_ctr`` on a
clone with the fault unit, packages and constraints of this revision and the
flow configuration before the sub-module abstracts, which do not touch this
unit.

(2) ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_host_if``, hold
repaired to 10 ps. Its first detailed routing was ended by the
out-of-memory killer beside other builds, and detailed routing and the
final steps were run again from its global routing with ``NUM_CORES=5`` in
the same build folder. The wall time is that of the steps of the final
database. The hold slack of 7.0 ps at the fast corner lies below the 25 ps
margin of the other builds.

(3) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr <build>`` on a clone
whose RTL of these builds equals this revision's, before the abstract cuts
of section 6.4, which change only builds that take abstracts.

(4) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr <build>`` on a clone
whose RTL of these builds equals this revision's.

(5) ``BUILD=build/syn2 NUM_CORES=4 scripts/flow.sh pnr scn_vec_exp`` on the
clone of note (4).

(6) ``BUILD=build/syn NUM_CORES=3 scripts/flow.sh pnr scn_ctx_sched``,
with the clock pin placed alone by ``syn/clock_pin.tcl`` (section 6). Its
detailed routing was held for 20 minutes while another layout finished its
own, and the wall time includes that pause. Two layouts before that script
routed every net and kept two metal spacing violations on M5 at the lower
die edge, between ``clk`` and the signal pins on the tracks beside it.

(7) ``BUILD=build/synb NUM_CORES=2 scripts/flow.sh pnr <build>`` on a clone
whose RTL of these builds equals this revision's, made before the attention
epilogue split and the
registered quantizer enable, which do not touch these units, beside
another layout and unit builds.

(8) ``BUILD=build/syna NUM_CORES=4 scripts/flow.sh pnr scn_pe_group``. Its
first detailed routing was ended by the out-of-memory killer beside other
builds, and detailed routing and the final steps were run again from its
global routing in the same folder. The wall time is that of the steps of
the final database.

(10) ``BUILD=build/syng NUM_CORES=2 scripts/flow.sh pnr scn_stg_scale_gather``
on the stager with its registered boundaries, beside four other layouts
and the check run. Its earlier clean layout (14,164 cells) was made before
that change.

(12) ``BUILD=build/la NUM_CORES=2 scripts/flow.sh pnr scn_quant_lane`` on
the lane RTL of this revision, with its registered stage enable (section 5).

(11) ``BUILD=build/synf NUM_CORES=3 scripts/flow.sh pnr scn_vec_dwconv_read``
and ``BUILD=build/synd NUM_CORES=3 scripts/flow.sh pnr scn_vec_reduce``, each
with hold repaired to 10 ps, on clones whose RTL of these builds, flow
configuration and constraints equal this revision's. Detailed routing and the final steps were
run from the global routing of the second attempt, which the out-of-memory
killer or the end of a session had stopped, in the same build folder. The
hold slack at the fast corner lies below the 25 ps margin of the other
builds.

(13) ``BUILD=build/syn NUM_CORES=3 scripts/flow.sh pnr scn_quant_wb`` with
hold repaired to 10 ps, beside another layout in detailed routing. The hold
slack at the fast corner lies below the 25 ps margin of the other builds.

(9) ``BUILD=build/synd NUM_CORES=1 scripts/flow.sh pnr scn_vec_out_buffer``
with hold repaired to 10 ps, beside five other layouts and the check runs.
At 25 ps the hold repair of clock tree synthesis reached its buffer limit
(RSZ-0060) with every hold path at 18.2 ps or more.

(14) ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_dma_wr`` with
hold repaired to 10 ps, its second attempt, run from the placement of the
first. Detailed routing took 61 minutes and 24.15 GB. Two address pins of
one buffer RAM macro keep a hold violation at the fast corner (-6.2 and
-0.2 ps), on the path from ``w_beat_q`` through the address select, where
the macro clock arrives 12 ps after the register clock. The repair after
global routing left every hold path at 10.1 ps or more, and the routed
wires took 16.3 ps of that from this path.

The power grid check of section 6.5 was added after these layouts, and
``scripts/flow.sh report <build>`` ran it on the final databases of
``scn_vec_recip``, ``scn_vec_rsqrt``, ``scn_pe_group``, ``scn_ctx_sched``
and ``scn_vec_out_buffer``, with no unconnected instance on VDD or VSS, and
the layout of ``scn_stg_scale_gather`` was checked with it. It was not run
on the earlier layouts.

Several builds stopped in clock tree synthesis at the 25 ps hold margin in
the same way, each with every hold path near or above zero but the repair
at its buffer limit. They are listed in the following table with the hold
slack at which the repair stopped. Each was started again with a margin of
10 ps (``UNIT_VARS`` of ``scripts/flow.sh``), and the last column gives the
state of that second attempt when this revision was recorded.

========================== ============= ============= =====================================
Build                      Hold buffers  Hold slack    Second attempt at 10 ps
                                         (ps)
========================== ============= ============= =====================================
``scn_vec_reduce``         2,936         8.0           clean, see the table above
``scn_vec_out_buffer``     3,389         18.2          clean, see the table above
``scn_vec_dwconv_read``    3,506         -4.9          clean, see the table above
``scn_stg_slots``          3,626         0.0           routed, 2 DRC violations, see below
``scn_quant_wb``           4,166         2.8           clean, see the table above
``scn_vec_attn_load``      5,457         -9.5          stopped in detailed routing
``scn_dma_wr``             9,583         4.5           routed, hold -6.2 ps, see note (14)
========================== ============= ============= =====================================

The first three layouts of ``scn_mac_drain`` failed on hold at the macro
write-data pins. Clock tree synthesis built the eight macro clock pins a
tree of their own, which stopped after one level, and each of its two
buffers drove four 25 fF clock pins over 364 um of unbuffered wire on
average. The macro clock then arrived 88 ps after the write register at the
fast corner, on top of the 40 ps by which a register-to-macro path misses
the 50 ps macro hold time and 50 ps uncertainty under an ideal clock.
``syn/macro_clock.tcl`` now feeds each macro clock pin from a buffer of its
own, driven from the register tree at the last buffer common to the clocks
of the macro's writers. This leaves 825 of 2,096 macro input pins negative
before repair (1,814 before), worst -45.9 ps (-273.8 ps before).
``BUILD=build/syn NUM_CORES=3 scripts/flow.sh pnr scn_mac_drain`` repaired
hold to 10 ps with 5,415 buffers after clock tree synthesis and 254 after
global routing, with 713.6 ps of setup slack. Detailed routing reached
15.5 GB in its first iteration and was ended twice beside other builds, once
by the out-of-memory killer at 16.4 GB, so the build has no routed layout.

The second attempt of ``scn_stg_slots`` (``BUILD=build/syni NUM_CORES=3
scripts/flow.sh pnr scn_stg_slots``, detailed routing run again from its
global routing) routed every net with 708.6 ps of setup slack and 0.9 ps of
hold at the fast corner, in 55.4 min of flow steps and 8.11 GB, but kept two
M5 spacing violations at the lower die edge between ``clk`` and the signal
pins beside it, as ``scn_ctx_sched`` did. The build now places its clock pin
with ``syn/clock_pin.tcl`` as the scheduler does, and that setting has not
been laid out. The second attempt of ``scn_vec_attn_load`` was stopped in its
first detailed routing iteration with 4,169 violations.

Seventeen of the 46 builds of ``make pnr`` have a clean layout of this
revision. The other 29 have either failed their attempts
(``scn_mac_drain``, ``scn_stg_slots``) or not been laid out to the end.

6.3 Vector unit builds
----------------------

The vector unit is laid out at ``LANES 8``. The lane count sets the
column-scale converters (``scn_vec_convert``), the bias and ReLU lanes
(``scn_vec_add``), the input buffer, the bias prefetch and the tile reader
with its MX converters and DWCONV lanes. These read a row on one read lane
per four lanes, and eight lanes is the least count that leaves the two read
lanes of an MX scale run. The other read lanes then serve the attention
epilogue alone, and the columns past ``LANES`` pass on as +0.0. The GELU
pipeline, the SOFTMAX and LAYERNORM pipeline and the attention epilogue take
whole rows in eight chunks of four lanes at every lane count. They keep
their shipped size and are laid out as their sub-modules. At ``LANES 32``
every module has its shipped width.

The builds are listed in the following table in the order of ``make pnr``.
An abstract is counted as one cell, and the slack is the worst setup slack
at the slow corner after synthesis with ideal clocks, in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 20 17 27 9 7 8 6

   * - Build
     - Parameters
     - Abstracts
     - Cells
     - Flops
     - Setup
     - Run
   * - ``scn_vec_fmul``
     - shipped
     - --
     - 5,896
     - 459
     - 522.1
     - (b)
   * - ``scn_vec_dwconv_mac``
     - ``LANES 8``, ``RD_LANES 2``
     - 8 ``scn_vec_fmul``
     - 47,534
     - 8,226
     - --
     - (b)
   * - ``scn_vec_dwconv_read``
     - ``RD_LANES 2``
     - --
     - 16,405
     - 3,366
     - 1,091.3
     - (a)
   * - ``scn_vec_job``
     - ``LANES 8``, ``RD_LANES 2``
     - ``scn_vec_dwconv_mac``, ``scn_vec_dwconv_read``
     - 22,462
     - 2,611
     - --
     - (b)
   * - ``scn_vec_exp``
     - shipped
     - --
     - 16,729
     - 629
     - --
     - (b)
   * - ``scn_vec_recip``
     - shipped
     - --
     - 8,142
     - 506
     - --
     - (b)
   * - ``scn_vec_rsqrt``
     - shipped
     - --
     - 12,251
     - 683
     - --
     - (b)
   * - ``scn_vec_gelu``
     - shipped
     - ``scn_vec_exp``, ``scn_vec_recip``
     - 37,369
     - 4,628
     - 559.1
     - (a)
   * - ``scn_vec_func``
     - shipped
     - 4 ``scn_vec_gelu``
     - 31,592
     - 6,168
     - --
     - (c)
   * - ``scn_vec_reduce``
     - shipped
     - --
     - 14,280
     - 1,637
     - --
     - (b)
   * - ``scn_vec_softmax``
     - shipped
     - 4 ``scn_vec_exp``, ``scn_vec_recip``
     - 27,244
     - 4,898
     - 907.9
     - (a)
   * - ``scn_vec_layernorm``
     - shipped
     - ``scn_vec_rsqrt``, 2 ``scn_vec_reduce``
     - 48,331
     - 5,455
     - 488.9
     - (a)
   * - ``scn_vec_out_buffer``
     - ``WIDTH 1282``
     - --
     - 12,696
     - 2,566
     - 780.6
     - (a)
   * - ``scn_vec_fadd``
     - ``AHEAD 1``
     - --
     - 2,425
     - 245
     - 1,065.3
     - (a)
   * - ``scn_vec_norm``
     - shipped
     - ``scn_vec_softmax``, ``scn_vec_layernorm``, ``scn_vec_out_buffer``, 4
       ``scn_vec_fadd``
     - 41,836
     - 4,850
     - --
     - (c)
   * - ``scn_vec_attn_load``
     - shipped
     - --
     - 18,915
     - 5,050
     - 843.1
     - (a)
   * - ``scn_vec_attn_lane``
     - shipped
     - 2 ``scn_vec_fmul``, ``scn_vec_fadd``, ``scn_vec_exp``
     - 4,185
     - 1,253
     - 371.6
     - (a)
   * - ``scn_vec_attn_row``
     - shipped
     - ``scn_vec_fmul``, 8 ``scn_vec_fadd``, ``scn_vec_exp``,
       ``scn_vec_recip``
     - 19,876
     - 3,298
     - 632.1
     - (a)
   * - ``scn_vec_attn``
     - shipped
     - ``scn_vec_attn_load``, 4 ``scn_vec_attn_lane``, ``scn_vec_attn_row``
     - 39,493
     - 6,845 (one RAM macro)
     - 825.2
     - (a)
   * - ``scn_vec_convert``
     - shipped
     - --
     - 8,548
     - 754
     - 305.8
     - (a)
   * - ``scn_vec_add``
     - shipped
     - --
     - 2,267
     - 249
     - 1,096.3
     - (a)
   * - ``scn_vector``
     - ``LANES 8``
     - ``scn_vec_job``, ``scn_vec_func``, ``scn_vec_norm``, ``scn_vec_attn``, 8
       ``scn_vec_convert``, 8 ``scn_vec_add``
     - 43,084
     - 8,131
     - --
     - (c)

The figures come from three kinds of run, all with ``NUM_CORES=1``:

- (a) ``BUILD=build/syn scripts/flow.sh unit <build>``, with the cells,
  flops and slack of ``syn/timing.tcl``. Its flops count the macros as
  sequential cells.
- (b) The Yosys statistics (``synth_stat.txt``) of the synthesis that a run
  of ``scripts/flow.sh unit`` on a parent build made of the build to cut its
  abstract (``scn_vec_gelu`` for the exponential and reciprocal,
  ``scn_vec_layernorm`` for the reciprocal square root and the sum tree,
  ``scn_vec_job`` for the multiplier, ``scn_vec_dwconv_mac`` and itself). Its
  flops are flip-flops only, and the cut has no timing step.
- (c) ``WHOLE=1 SCN_SHARE=0 SCN_BLACKBOXES="<abstracts>" BUILD=build/synbb
  scripts/flow.sh unit <build>``, in which Yosys takes each abstract of the
  build as a black box. Its flops are flip-flops only. The flow stops after
  Yosys, because the netlist reader of the next step does not accept the
  black boxes, so these builds have no slack. The flat script of
  ``SCN_SHARE = 0`` is needed, because the hierarchical one stops at black
  boxes that carry no size estimate.

The slack of the FP32 multiplier is that of its own run of
``BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit scn_vec_fmul``.

The attention epilogue is laid out as four builds. ``scn_vec_attn_load``
holds the two row entries and their scratchpad reads, ``scn_vec_attn_lane``
one of the four function lanes, and ``scn_vec_attn_row`` the row-rate units
with the side table of S rows. ``scn_vec_attn`` keeps the serializer, the
chunk tags, the block descriptions, the result delay line, the collector
and the output buffer, and takes the other three as abstracts, the lane
four times. Whole, with its six function units as abstracts, the epilogue
held 171,935 cells. Its nine multipliers are the plain ``scn_vec_fmul``.
The lane and row modules register the early stage enable themselves and
drive each multiplier from that flop, so the stages move as before. The
twelve adds take the abstract of ``scn_vec_fadd``. The maximum tree stays
in logic in the row build, because ``scn_vec_reduce`` is cut as the sum
tree, which is the only tree of ``scn_vec_layernorm``, and an abstract
replaces every instance of its module in a build.

Every signal between the four builds starts at a flop. The lane operands of
stage 0 are loaded a cycle ahead from the serializer state of the next
cycle, which is safe because the entry of a chunk in flight is never
written. The entry release is registered a cycle ahead from the enable of
the next cycle, and the entry module registers its completion and busy
flags from its next state. The lanes register their result once, and the
delay line of the top is one stage shorter to match. The row unit reads the
carry operands and chooses the final multiplier a stage early. The stage
enables cross a cycle ahead and are registered at the input of each build.
The attention latencies of the interface specification (section 6.13) are
unchanged. Two assertions of ``scn_vec_attn_chk`` check the look-ahead: the
release flop equals the advance of the last chunk, and the lane operand
flops equal what the serializer presents. A deliberately wrong look-ahead
of the operands failed the ``vector`` unit test on the second.

The worst setup path of the lane build runs from its operand port into the
multiplier abstract, which needs the operand 1,328.4 ps before the clock.
Two combinational paths remain, both to the epilogue's own ports. The
entry module's ready output depends on its release input, and the
scratchpad request and ready paths pass through to the ports of the
epilogue.

The DWCONV sequencer (``scn_vec_dwconv`` with ``scn_vec_dwconv_seq``) is
synthesized inside ``scn_vec_job``, which takes ``scn_vec_dwconv_mac`` and
``scn_vec_dwconv_read`` as abstracts below its DWCONV instance. The flow
leaves the source of an abstract out of the build, so every instance of the
module at any depth becomes the Liberty cell. As a build of its own,
``scn_vec_dwconv`` put the multiplier four abstracts below ``scn_vector``,
one more than the strap layers of section 6.5 allow.

Every vector abstract was cut without error by ``BUILD=build/syn
NUM_CORES=2 scripts/flow.sh macro <build>`` on ``scn_vec_dwconv_mac``,
``scn_vec_job``, ``scn_vec_func``, ``scn_vec_norm`` and ``scn_vec_attn``, each
of which cuts its children first, with every cut under 1.3 GB. They were cut
from the repaired placement, before the clock tree step of section 6.4
joined the cut. The power grid step of ``scn_vec_dwconv_mac``, which stopped
with PDN-0232 and PDN-0233 before the straps of section 6.5, now connects
all eight multipliers. ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit
scn_vector`` with its abstracts gave 43,092 cells, 8,152 flops (macros
counted), one RAM macro, -1,130.5 ps of setup slack and -51.9 ps of hold.
The worst path runs from the ``scn_vec_job`` abstract into
``job_norm_row_valid`` of the ``scn_vec_norm`` abstract (required 863.2 ps,
arrival 1,993.7 ps), ``job_norm_row`` misses by up to 55.5 ps and
``vec_attn_row_ready`` of the epilogue by 163.1 ps. Each side meets its port
budget alone, but a path through two abstracts does not, and no layout of a
vector build that takes abstracts has been run.

A SOFTMAX or LAYERNORM row is normalized over its COLS columns, with the
columns past ``LANES`` entering as +0.0, and those columns leave the unit
as +0.0, or as the GELU of +0.0 in a row with GELU. Attention rows keep all
32 columns. At ``LANES 8`` the unit tests ``vector_layout`` and
``vector_dwconv_layout`` run and pass (verification document, section
2.6). A whole synthesis
at ``LANES 8`` (``WHOLE=1 BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit
scn_vector``), made before the attention epilogue split, held 1,065,958
cells, 119,046 flops and five macros, with 680.5 ps of setup slack after
synthesis.

6.4 Abstract cuts
-----------------

An abstract is cut by ``scripts/flow.sh macro <build>``. The command
synthesizes the build and runs the floorplan, pin placement, global
placement, design repair, detailed placement and clock tree steps, the last
without timing repair, and the flow's ``generate_abstract`` step then writes
the LEF view and the WC and BC Liberty models from the clock tree database
with propagated clocks. A model cut before the clock tree carries the whole
clock net of the build as the load of its clock pin. The ``scn_dma_rd``
model cut from the repaired placement gave ``clk`` 3,271.4 fF and the
``scn_dma_wr`` model 2,736.4 fF, and the models cut after the clock tree
give 2.2 fF and 4.4 fF with an insertion delay of 212 to 247 ps and 239 to
282 ps at the slow corner. The cut places the build without the timing- and
routability-driven passes, because with them the global placement of
``scn_quant_prescale`` around its 34 macros had not finished after 9
minutes, and it removes the placement and clock tree afterwards, so that a
layout of the build places it again with the flow's own settings. A build
with a finished layout that is newer than its netlist is cut from that
layout instead (``ABSTRACT_SOURCE=6_final``), so that its Liberty models
carry the routed clock tree and the extracted wires. Such a view obstructs
M7 over the whole build, which the grid of a parent needs (section 6.5). An
abstract that is newer than its netlist, than its finished layout and than
the abstracts that it takes is kept by the next command, so an abstract cut
by an earlier ``scripts/flow.sh`` is kept too, and its LEF and Liberty files
must be removed to cut it again with the clock tree. Only ``scn_dma_rd`` and
``scn_dma_wr`` have been cut with it.

A build that takes abstracts has its macros placed in rows centred in the
core by ``syn/macro_place.tcl``, and the flow's macro placer finds none left
to place. The macro placer partitions the netlist around the macros, and on
``scn_cmd_decode`` it was still partitioning around its one ``scn_cmd_geom``
macro after 13 minutes. The same builds take their power grid from
``syn/pdn.tcl`` (section 6.5).

The cuts are listed in the following table with the wall time of the flow
steps of each build, synthesis included, from its step logs. The cells and
slack of each build are those of sections 6.1 and 6.3.

======================== === ========
Build                    Cut Time (s)
======================== === ========
``scn_cmd_geom``         (r) 231
``scn_cmd_decode``       (r) 622
``scn_cmd_tile_gen``     (r) 314
``scn_dma_rd``           (c) 619
``scn_dma_wr``           (f) 55
``scn_stg_wave``         (r) 399
``scn_stg_conv_rows``    (r) 233
``scn_stg_scale_gather`` (r) 138
``scn_stg_walkers``      (r) 659
``scn_stg_slots``        (r) 285
``scn_vec_fmul``         (t) 106
``scn_vec_attn_lane``    (r) 95
``scn_vec_attn_row``     (r) 309
``scn_quant_prescale``   (r) 524
``scn_quant_lane``       (r) 51
``scn_quant_wb``         (r) 236
======================== === ========

(c) Cut with the clock tree, synthesis included, as the first step of
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_dma``, at a peak of
0.86 GB. (f) Cut from its final layout (section 6.2) in the same run, at a
peak of 1.23 GB, synthesis and layout not included. Its cut with the clock
tree, which the layout of ``scn_dma`` takes (section 6.5), took 444 s with
synthesis at a peak of 1.09 GB.

(r) Cut from the repaired placement by the ``scripts/flow.sh`` before the
clock tree step was added to the cut,
with ``BUILD=build/syn NUM_CORES=1 scripts/flow.sh macro <build>`` or with
``unit`` on a build that takes the abstract, which cuts it first. (t) Cut
from the repaired placement with the timing- and routability-driven passes
still on. The slowest
steps of the present cut are the two global placements of a build with
macros (296 s and 276 s of a 749 s cut of ``scn_quant_prescale`` made
before its registered stage enable).

The abstract of ``scn_pe_group`` at ``GROUP 2`` was cut from its clean
layout (section 6.2) by ``BUILD=build/syna NUM_CORES=1 scripts/flow.sh macro
scn_pe_group`` in 41 s with a peak of 0.79 GB. The shipped group of eight PEs
(85,577 cells) has no layout, so ``make synth`` takes an abstract of it cut
from the repaired placement.

6.5 Power grid of builds with abstracts
---------------------------------------

A build without abstracts takes the platform grid. Its supply pins are the
M6 straps, so an abstract cut from it carries VDD and VSS on M6 over its
whole area and obstructs M1 to M6 everywhere (``generate_abstract`` writes
every occupied layer as one obstruction). A parent can reach these pins
only from M7. A build that takes abstracts gets its grid from
``syn/pdn.tcl``. The script reads the supply pins of each abstract from its
LEF view, adds straps on the layer above the highest of them, and connects
every abstract from its pin layer to that strap layer. The RAM macros keep
the platform's connection from their M4 pins to the M5 straps. The supply
pins of the build itself are placed on its top strap layer, so an abstract
cut from a build with abstracts carries its pins on M7 and its parent adds
M8.

The layers of the grid are listed in the following table. Widths, spacings
and pitches are in micrometres.

======== ============================ ======= ======= ======= ==========================
Layer    Use                          Width   Spacing Pitch   Builds
======== ============================ ======= ======= ======= ==========================
M1, M2   Followpin rails              0.018   --      0.54    every build
M5       Straps                       0.12    0.072   5.4     every build
M6       Straps                       0.288   0.096   5.4     every build
M7       Straps, abstract pins to M7  0.288   0.096   10.8    builds with abstracts
M8       Straps, abstract pins to M8  0.32    0.08    10.8    builds whose abstracts
                                                              take abstracts
M9       Straps, abstract pins to M9  0.32    0.08    10.8    ``scn_vector``
======== ============================ ======= ======= ======= ==========================

Each strap layer above M6 connects to the layer below it over the whole
core. M7 is the top signal layer of the flow, so its straps come in pairs
every 10.8 um only. M8 and M9 carry no signals. M9 is the last strap layer,
so abstracts can nest three deep at most, and a deeper build stops in its
power grid step with FLW-11.

``syn/macro_place.tcl`` places every macro on the site grid and on the
routing tracks of its signal pin layers (0.048 um on M4 and M5), with the
halos of neighbours overlapping by less than one step. With the abstracts
on the site grid only, the first global route of ``scn_dma`` found no
access point for pins of both abstracts (DRT-0073), and halos left apart by
rounding left slivers of rail that the grid of ``scn_quantizer`` could not
connect (PDN-0179).

``syn/layout_timing.tcl`` checks the grid with ``check_power_grid`` on VDD
and VSS. It prints the unconnected instances of each net
(``scn_power_grid``) and its floating grid shapes (``scn_power_shapes``),
and ``scripts/pnr_report.py`` fails a layout on either figure above zero or
a missing line. Only the fixed instances, the macros and abstracts, are
taken as terminals (``-floorplanning``). Standard cells sit on the
followpin rails, and every rail shape must connect. A check of every cell of
the placed ``scn_dma`` (27,442 cells) took about 13 minutes and over
6.6 GB, and it found no unconnected instance.

``scripts/flow.sh grid <build>`` runs ``syn/layout_timing.tcl`` on the
floorplan database through the flow's ``run`` target and fails unless both
nets have no unconnected instance and no floating shape.
``scn_vec_dwconv_mac``, ``scn_vec_job``, ``scn_vec_gelu``, ``scn_vec_func``,
``scn_vec_softmax``, ``scn_vec_layernorm``, ``scn_vec_norm``,
``scn_vec_attn_lane``, ``scn_vec_attn_row`` and ``scn_vec_attn`` each gave 0
on VDD and VSS, and so did ``scn_vector``, whose abstracts nest three deep,
in a check of 12 min 4 s with a peak of 7.74 GB
(``BUILD=build/syn NUM_CORES=2 scripts/flow.sh grid scn_vector``).

The grid was checked on four floorplans, listed in the following table.
Figures are given for VDD and VSS.

=============================== ================= ============ =========== =====================
Build and grid                  Macros            Unconnected  Floating    Connection over
                                                  instances    shapes      each abstract
=============================== ================= ============ =========== =====================
``scn_dma``                     2 abstracts       0 / 0        0 / 0       351 and 990 M6-M7
                                                                           vias per net
``scn_dma``, RAM grids only     2 abstracts       2 / 2        72 / 72     none
``scn_quant_prescale``          34 abstracts,     0 / 0        0 / 0       40 or 50 M6-M7 vias
                                8 RAMs                                     per net
``scn_quantizer``               34 lane, write-   0 / 0        0 / 0       3,080 M7-M8 vias per
                                back and prescale                          net over the
                                abstracts,                                 prescale
                                12 RAMs
=============================== ================= ============ =========== =====================

The abstracts were cut by ``BUILD=build/syn NUM_CORES=1 scripts/flow.sh
macro <build>``. Each parent was built by the flow's ``floorplan`` target,
called with the variables that ``scripts/flow.sh`` gives the build, and
checked by ``syn/layout_timing.tcl`` with ``SCN_STAGE=2_floorplan``
through the flow's ``run`` target. The second row is the same floorplan
with the grid that left the abstracts out. That check reported both
abstracts (PSM-0039) and their M6 pins as floating shapes. The cut of
``scn_quant_prescale`` took 12.3 minutes of step time.

With abstracts cut from the repaired placement, ``scn_dma`` had 524.1 ps
of negative setup slack after placement with an ideal clock and 5,471.1 ps
after a clock tree without timing repair (port ``dma_spad_wr_req[410]``).
The clock tree could drive the clock pin of each abstract only through one
wire with its whole load, as listed in the following table, and it then
delayed the registers of ``scn_dma`` to about 8.8 ns to balance them. The
figures are from ``report_checks -format full_clock_expanded`` at the slow
corner on the database of the flow's ``do-4_1_cts`` step with
``SKIP_CTS_REPAIR_TIMING=1``.

============== ========= ========= ========= ============
Clock pin      Load (fF) Slew (ps) Wire (ps) Arrival (ps)
============== ========= ========= ========= ============
``u_rd/clk``   3,299.1   39,009.1  12,308.3  12,708.7
``u_wr/clk``   2,760.2   15,709.5  4,955.4   5,314.9
============== ========= ========= ========= ============

1,398 endpoints failed setup, 1,221 of them launched by ``u_rd``, and 1,781
failed hold, the worst by 10,761.9 ps at the fast corner into ``u_rd``. An
earlier run with timing repair had ended at -9,071.6 ps on the same port.
The abstracts are now cut after their own clock tree (section 6.4). On
this revision ``scn_dma`` was laid out by ``CORE_UTILIZATION=20
WORK_BASE=build/cut BUILD=build/cut NUM_CORES=4 scripts/flow.sh pnr
scn_dma``, with the ``scn_dma_rd`` abstract of section 6.4 copied into that
folder, so that ``scn_dma_wr`` was cut there after its own clock tree. Its
core of 422,076 um² holds the two abstracts and 84,466 um² of cells. Global
placement ended at a weighted routing congestion of 1.21 with 14.5% of its
tiles overflowed, and the clock tree step ended with 131.2 ps of negative
setup slack after inserting 5,084 hold buffers. The failing path runs from
the zero-rate flag of a token bucket into ``scn_dma_wr``
(``token_unlimited`` to ``low_limited_slot_free``, 400 ps inside the
abstract) and through the burst arbitration of ``scn_dma_issue`` back into
the ``issue`` port of ``scn_dma_wr``, because the buffer admission crosses
the sub-module boundary twice without a flop. Global routing then stopped
after its 30 extra iterations with an overflow of 169,236, almost all on M2
and M3 while the layers were 4.6% used (GRT-0116), after 72.5 minutes of
flow steps and at most 4.3 GB. The same build with ``scn_dma_wr`` cut from
its routed layout of section 6.2 stopped in its power grid step (PDN-0006),
because that abstract carries the M7 wires of the layout as an obstruction
over the whole build, and the grid reaches the M6 supply pins of an abstract
only from M7 straps.

7. Whole design
===============

7.1 Size
--------

The array holds 1,024 PEs in 128 groups of eight. The size of its PE
groups, 128 times that of the group in section 4, is given in the following
table.

============================ ========== ======= =============
Item                         Cells      Flops   Area of cells
============================ ========== ======= =============
One ``scn_pe_group``         85,577     6,887   10,548 um²
PE groups of the array (128) 10,953,856 881,536 1.35 mm²
============================ ========== ======= =============

The array alone is about 11 million cells, over 180 times the 60,000 cells
that take about 18 GB to lay out on ASAP7. The flat design can therefore be
neither timed nor laid out on this machine, and the top is synthesized and
timed with the PE group as an abstract (section 1).

7.2 Synthesis run
-----------------

``make synth`` (``scripts/flow.sh synth``) synthesizes ``scn_npu_top`` at
full size with the PE group taken as its abstract, cut from the repaired
placement of the shipped group of eight PEs (section 6.4). The run of the
following tables was made on this revision with the steps of
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh synth`` run one after another,
the Yosys synthesis beside a unit synthesis, the check run and ``make
pe-chk``, and the timing step alone after it. The Yosys synthesis took
40 min 6 s with a peak of 4.01 GB, and the database and timing steps took
7 min 35 s with a peak of 18.4 GB.

The timing step cannot run beside a layout on this machine. Its results are
listed in the following table. Cells count each of the 128 PE groups and
179 RAM macros as one, and flops are the registers as the timer counts
them.

============================================ =================================
Result                                       Figure
============================================ =================================
Cells                                        3,695,257
Flops                                        462,708
Chip area reported by Yosys                  2,399,545 um²
Worst setup slack, slow corner               36.9 ps
Worst hold slack before clock tree synthesis -52.3 ps
============================================ =================================

The design meets 2.5 ns. The 20 worst endpoints all lie in the write slots
of the DMA engine (``u_dma/u_wr/slot_q``) and start at the input
``m_axi_arready``, which arrives 750 ps into the cycle by the port budget of
section 2, passes the read issue logic and the burst arbitration, and
reaches the write slot fields through the offset adders of the granted
store.
Hold is repaired after clock tree synthesis. The worst path into each unit
is listed in the following table.

==================== ========== ====================================================
Endpoints in         Slack (ps) Start of the worst path
==================== ========== ====================================================
``u_cmd_proc``       602.1      ``u_cmd_proc/u_decode/u_geom/carry``
``u_ctx_sched``      276.3      ``u_ctx_sched/credit_q``
``u_dma``            36.9       input ``m_axi_arready``
``u_fault_ctr``      1,621.7    ``u_fault_ctr/g_count[4].u_busy_cycles.low_q``
``u_host_if``        1,155.8    ``u_host_if/u_axi.axi_reg_wr_addr``
``u_mac_array``      1,546.6    ``scn_pe_group`` abstract output ``group_south_b``
``u_operand_stager`` 741.4      ``u_vector/u_attn/u_load/load_head``
``u_quantizer``      509.3      ``u_vector/u_attn/u_load/load_head``
``u_spad``           298.6      ``u_vector/u_job/u_dwconv.u_read/item_q``
``u_vector``         239.9      ``u_vector/u_job/dwconv_q``
==================== ========== ====================================================

Three of these paths cross from the vector unit into another unit (the
stager, the quantizer and the scratchpad), and each meets 2.5 ns. The paths
into the scratchpad and the stager run through the combinational grant of
the bank arbitration, which a unit build times only against its port budget
(known issues, "Paths between units"). The top has not been placed, and no
figure with wire delays exists for these paths.

8. Arrays over 4,096 bits
=========================

The ASAP7 flow refuses an inferred memory of more than 4,096 bits, and a
register bank of that size costs more area and hold repair than a macro.
Every array over 4,096 bits therefore sits in ``scn_sram_sp``, which maps it
to single-port ``fakeram7`` macros with no write mask, taking the shallowest
macro that holds its words, or is named below with the reason why it stays
in flops.

The arrays are listed by ``scripts/arrays.sh``. It reads the design with
``read_slang`` as ``scripts/elab.sh`` does (the PE group as a black box and
``SCN_ASAP7`` undefined, so each wrapper keeps its behavioral array), runs
``proc``, ``opt_clean`` and ``memory -nomap`` followed by ``stat -width``,
and dumps every memory and flop cell. Memories are listed by cell. Flops are
summed by the register that they drive, with the element index of an
unpacked array dropped, and an array of registers counts as one. The
script took 1 min 7 s and 3.0 GB. It was last run before the attention
epilogue split, which shortened the attention result line by one stage.
Every memory over 4,096 bits that it found is the array of an
``scn_sram_sp`` instance. They are listed in the following table, one line
for a set of equal instances, 179 macros in all.

======================================================== ============= ============ ==============================
Instance                                                 Words × width Bits         ASAP7 macros
======================================================== ============= ============ ==============================
``u_spad.g_bank[*].u_bank.u_ram``                        2048 × 128    32 × 262,144 four ``fakeram7_2048x39`` each
``u_cmd_proc.u_desc_ram``                                64 × 512      32,768       two ``fakeram7_64x256``
``u_mac_array.u_drain.u_row_ram``                        16 × 2048     32,768       eight ``fakeram7_64x256``
``u_dma.u_wr.g_buffer[*].u_buffer``                      16 × 512      4 × 8,192    two ``fakeram7_64x256`` each
``u_quantizer.u_row_delay.g_bank[*].u_ram``              10 × 1426     2 × 14,260   six ``fakeram7_64x256`` each
``u_quantizer.u_prescale.u_value_delay.g_bank[*].u_ram`` 6 × 1024      2 × 6,144    four ``fakeram7_64x256`` each
``u_vector.u_job.u_dwconv.u_mac.g_part[*].u_sums``       8 × 1024      2 × 8,192    four ``fakeram7_64x256`` each
``u_vector.u_norm.u_layernorm.u_d_delay.u_line``         61 × 128      7,808        one ``fakeram7_64x256``
``u_vector.u_norm.u_softmax.u_e_delay.u_line``           41 × 128      5,248        one ``fakeram7_64x256``
``u_vector.u_norm.u_layernorm.u_x_delay.u_line``         39 × 128      4,992        one ``fakeram7_64x256``
``u_vector.u_attn.u_line_delay.u_line``                  36 × 128      4,608        one ``fakeram7_64x256``
``u_vector.u_info_delay.u_line``                         17 × 252      4,284        one ``fakeram7_64x256``
======================================================== ============= ============ ==============================

Two registers of more than 4,096 bits remain in flops. They are listed in
the following table with the reason.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Register
     - Bits
     - Reason
   * - ``u_cmd_proc.u_decode.u_geom.carry_q``, the records of the seven
       geometry check stages
     - 7,287
     - A pipeline, not an array. A descriptor can enter in every cycle, and
       each stage reads the fields of its own record and writes the next one in
       the same cycle, so no record is ever addressed. The largest part is the
       descriptor carried along, 7 × 512 bits, and a delay line for it would
       hold 3,584 bits, which the wrapper keeps in flops by its own threshold.
   * - ``u_operand_stager.u_walkers.u_conv_rows.entry_q``, the window origins
       of the two im2col slots, 2 × 32 × 72
     - 4,608
     - Read in every cycle by the four walker lanes at rows of their own and by
       the scale gatherer at eight rows at once. A single-port RAM serves one
       row per cycle, so the table would need a copy per reader. The table of
       one slot holds 2,304 bits.

The quantizer's two delay lines use 10 and 6 of the 64 words of their 20
``fakeram7_64x256`` macros. These cover about 31,100 um² (33.25 by 46.8 um
each, from the macro's LEF view), while the 28,520 flops that they replace
would come to about 8,300 um² as ``DFFHQNx1_ASAP7_75t_R`` cells
(0.2916 um² each) before their enable multiplexers. The shallowest 256-bit
macro of the platform has 64 words.

8.1 Drain buffer
----------------

The drain buffer of the array holds one output block of 32 rows of 32 FP32
values, which the shadow chain writes one row per cycle while the epilogue
and save outputs take rows as their ready allows. It sits in one
``scn_sram_sp`` of 16 words of 2,048 bits, each word an even row and the
odd row after it, so a chain pass writes the RAM in every other cycle and a
read fits in between.

A row is read from one of three places, and no output waits on the RAM
latency. The two pairs at the read position sit in two slots of 2,048 bits,
one for each pair parity. A pair enters its slot from the chain as it
completes when the slot is free, and otherwise waits in the RAM until the
reader leaves the pair two places before it. A pair fetched from the RAM is
read from the RAM output in the cycle that it arrives, and the even row of a
pair not yet complete comes from its staging register. A pair that missed
its slot is fetched in the first cycle without a RAM write after its slot
frees, which is at most one cycle late, and the reader needs it two rows
after the slot frees at the earliest. The checker asserts that a row outside
the slots is the even row that the chain completes in that cycle.

A completed pair is written to the RAM one cycle after the chain completes
it, from a write register of 2,048 bits with its pair address and write
enable, whose outputs drive only the macro inputs. While the staging
register drove the macro write data and also the slots and the output
multiplexer, one write-data pin kept negative hold slack after global
routing (section 6.2). The data register loads in every cycle, because an
enable would add 2,048 multiplexers (50,847 cells, past the layout limit)
and the register changes only while the chain shifts. A fetch waits for a cycle
without this delayed write, so it never reads a pair whose write is
pending. The delayed writes of a pass fall in alternate cycles as the chain
writes did, so a fetch is still at most one cycle late, and the rows at the
ports and their cycles are unchanged. A scratch testbench that was not kept
drove this version and the previous one with random boundaries, block
descriptions, restores and output readies for 200,000 cycles each at 32 by
32, 8 by 4 and 6 by 8 with four seeds, and no output differed.

Besides its output register the buffer holds 8,192 bits of flops (staging
register, slots and RAM write register), and its row multiplexer has three
inputs. The buffer stays in macros. The eight ``fakeram7_64x256`` use 16 of
their 64 words and cover about 12,450 um², and the write register takes
2,053 flops (598.7 um² of flop area). The 32,768 flops of a flop buffer
would take about 9,550 um² before their load and read multiplexers, and
with those multiplexers the unit would pass the 50,000 cells of a layout
build.

The macro clock pins are fed by buffers beside them, each driven from the
last register clock buffer common to the flops that drive that macro
(``syn/macro_clock.tcl``, section 6.2), so the macro clock leaves the tree
ahead of its writers. The read side allows this, because the macro output
arrives 218 ps after its clock. The script treats every block instance on
the clock net as a macro, so it is set only for ``scn_mac_drain`` and not for
builds that take abstracts.
