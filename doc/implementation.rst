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
and the 128 ``scn_pe_group`` instances would each have been mapped
separately.

``scripts/flow.sh`` drives the flow. The commands are listed in the
following table.

=============================== ================================================
Command                         Result
=============================== ================================================
``scripts/flow.sh synth``       Full ``scn_npu_top`` synthesized and timed,
                                with ``scn_pe_group`` taken as an abstract
``scripts/flow.sh unit <top>``  One unit synthesized and timed
``scripts/flow.sh macro <top>`` LEF view and WC and BC Liberty models of a
                                unit
``scripts/flow.sh pnr``         Every unit placed, routed and timed at both
                                corners (``finish`` target)
``scripts/flow.sh pnr <top>``   The named units only
=============================== ================================================

Units past 40,000 cells are laid out at reduced parameters, so that every
layout build stays under 50,000 cells. Each unit takes the sizes that a
layout may shrink as parameters, whose defaults are the shipped values of
``scn_pkg``. The parameters are listed in the following table.

======================== ======================================================
Unit                     Size parameters (default)
======================== ======================================================
``scn_cmd_proc``         ``NUM_CTX`` (8), passed to the decoder, fetch, DMA
                         issue and tile generator
``scn_dma``              ``NUM_CTX`` (8), ``RD_TAGS`` (32), ``WR_TAGS`` (16),
                         and ``RESP_DEPTH`` (8) of ``scn_dma_wr``
``scn_spad``             ``NUM_BANKS`` (32), ``BANK_WORDS`` (2,048) and the
                         lane count of each requester (12, 8, 8, 4 and 4)
``scn_operand_stager``   ``Rows`` and ``Cols`` (32), and ``KnDepth`` (8) of
                         ``scn_stg_wave``
``scn_mac_array``        ``ROWS``, ``COLS`` (32) and ``GROUP`` (8)
``scn_pe_group``         ``GROUP`` (8)
``scn_mac_drain``        ``ROWS`` and ``COLS`` (32)
``scn_quantizer``        ``LANES`` (32), which must equal ``ArrayCols``
``scn_vector``           ``LANES`` (32) of the column scale, bias, tile reader
                         and DWCONV lanes, passed to ``scn_vec_job`` with
                         ``RD_LANES`` (8), one read lane per four lanes
======================== ======================================================

The reduced values of each layout build are given as Tcl name and value
pairs in ``PARAMS`` of ``scripts/flow.sh``. A unit that no parameter brings
under 50,000 cells is laid out as its largest sub-modules instead. Each
sub-module named in ``UNIT_ABSTRACTS`` of ``scripts/flow.sh`` is a layout
of its own, at its own ``PARAMS`` entry, and the unit build takes its LEF
view and Liberty models (``scripts/flow.sh macro``) in place of the logic,
as the top takes the PE group. ``unit``, ``macro``, ``canon`` and ``pnr``
cut the abstracts of a unit first. A Liberty cell has no parameters, so the
frontend runs with ``-Wno-undefined-param-override`` and drops the
parameters that a parent gives an abstract. The parent's ``PARAMS`` entry
must therefore agree with that of the sub-module, which nothing but the
entries themselves ensures. The same configuration and constraint file
serve every build. ``FULL_SIZE=1`` in the environment of ``flow.sh`` builds
every unit whole at its shipped parameters instead, and ``WHOLE=1`` builds
it whole at its reduced parameters, which gives the cells of every
sub-module from one synthesis.

The quantizer cannot be reduced. It takes a whole output row of 32 lanes
per cycle, and the OCP block of 32 elements (or two of 16) is exactly that
row, so a quantizer with fewer lanes would have to find the block maximum
over several cycles, which the unit does not do. The unit refuses a lane
count other than ``ArrayCols``, and it is laid out as its sub-modules
(section 6).

The whole design holds 128 groups of eight PEs (``scn_pe_group``), each
group about 88,000 cells. The top build therefore takes the group as a hard
macro. ``scripts/flow.sh macro scn_pe_group`` synthesizes the group, runs
the floorplan, pin placement, global placement and design repair steps
and cuts the result into a LEF view and one Liberty timing model per
corner (the flow's ``generate_abstract`` step, section 6.1). The top build names the group in ``SCN_ABSTRACTS``, so Yosys reads
it as a black box and the timer loads 128 macro instances instead of about
11 million cells. ``scripts/flow.sh synth`` builds the top and the group at
their shipped parameters and cuts the abstract under ``build/syn/full/``,
apart from the reduced group of the layout builds. Paths inside the group
are timed by the group's own build, and paths into and out of it by the
Liberty model. ``TOP_ABSTRACTS``
in the environment of ``flow.sh`` names the units taken as abstracts
(``scn_pe_group`` unless set). The abstract of the full-size group has not
been cut in this revision (the array build of section 4 took a group of two
PEs), so the figures of sections 4 and 7 that name ``scn_pe``
as the abstract were measured with the unshared PE of the previous
revision.

``SCN_DEFINES`` adds Verilog defines to a build, and ``TOP_DEFINES`` passes
them to the top build. ``SCN_ARRAY_ROWS`` and ``SCN_ARRAY_COLS`` set
``ArrayRows`` and ``ArrayCols`` of ``scn_pkg``, which stay at 32 when the
defines are absent. A reduced array does not elaborate at present. The tile
reader of the vector unit requires 32 array rows, its row pipelines take
rows of 32 columns, and the quantizer requires the lane count to equal
``ArrayCols``.

Synthesis timing is reported by ``syn/timing.tcl`` on the synthesized
netlist with ideal clocks. Resets are not yet buffered at that point, so
only register data pins and outputs are timed. The report gives the cell,
flop and macro counts, the worst slacks and the twenty worst setup
endpoints with their start points. Build products are written to
``build/syn/<top>/``.

2. Constraints
==============

The block runs on one clock. Every port faces flops on the same clock, so
each side of a port path is given a share of the period. The delays follow
the port budgets of the microarchitecture document (section 4.1) and are
listed in the following table.

=========================== ============ ======================================
Constraint                  Value        Applies to
=========================== ============ ======================================
Clock period                2,500 ps     ``clk`` (400 MHz)
Clock uncertainty           50 ps        ``clk``
Input delay, maximum        750 ps       every input except ``clk``
Input delay, minimum        125 ps       every input except ``clk``
Output delay, maximum       750 ps       every output
Output delay, minimum       125 ps       every output
False path                  --           from ``rst_n`` of ``scn_npu_top``
Setup corner                WC           SS libraries, 0.63 V
Hold corner                 BC           FF libraries
=========================== ============ ======================================

The false path is the only exception. The top's ``rst_n`` asserts
asynchronously and its release passes the ``scn_rst_sync`` wrapper, whose
output is timed like any other net. In a unit build ``rst_n`` stands for
that synchronizer's output, so its recovery and removal checks are timed
against the port delays. Before this change the false path applied to every
build, and the unit layouts started before it (``scn_ctx_sched`` and the
first ``scn_fault_ctr`` run) did not time the reset.

In a unit build the port delays refer to the clock at the clock pin of one
flop of the unit (``-reference_pin``), because at the top the flops on the
other side of a port hang on the same clock tree. Under the ideal clock of
synthesis and placement that pin has no latency, so the budgets above apply
unchanged. After clock tree synthesis the outside flops take the unit's
insertion delay instead of an ideal edge at the clock port. Without the
reference, the first ``scn_mac_drain`` layout of this revision met a clock
tree of 309 to 741 ps of latency, and every registered input missed hold by
up to 566 ps at the slow corner, which the hold repair could not mend within
its buffer limit. With the reference the worst hold slack of the same
placement and tree was -39.4 ps before repair. The top keeps the plain
delays at its own ports.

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
one module at a time, which bounds the run time of the full design. The
vector unit is built by the flat script with its hierarchy kept instead
(section 3.2).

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
A run at 8 rows by 8 columns of the stager with im2col reached ABC on
``scn_stg_wave`` after 67 minutes, at a load average near 50, and was ended
30 minutes later with that call still running. The later runs of section 4
completed. Runs of ``scn_stg_scale_gather``, ``scn_stg_conv_rows`` and
``scn_stg_walker`` alone were ended during canonicalization for the same
reason.

3.1 Measurements of this revision
---------------------------------

The runs of this revision shared the eight-core machine with simulation
builds at a load average of 13 to 33, with all memory in use at times. A
synthesis process then received 15 to 30% of one core. Only the quantizer
ran Yosys on an idle machine (94% of a core). The runs are listed in the
following table. CPU is the Yosys process alone.

============================================ ========= ========= ======================
Command                                      Yosys     Yosys     Outcome
                                             wall      CPU
                                             (min:s)   (min:s)
============================================ ========= ========= ======================
``scripts/flow.sh unit scn_quantizer``       4:25      4:09      finished, 16:39 in all
``scripts/flow.sh unit scn_pe``              11:35     2:31      finished, 14:12 in all
``scripts/flow.sh unit scn_operand_stager``  56:18     10:30     netlist written, then
                                                                 stopped by the 60 min
                                                                 limit in the database
                                                                 step (1)
``scripts/flow.sh unit scn_dma``             over 59   --        stopped by the 60 min
                                                                 limit in ABC (2)
``scripts/flow.sh unit scn_dma``, again      21:23     13:32     netlist written, then
                                                                 stopped by a 35 min
                                                                 limit in the database
                                                                 step (4)
``scripts/flow.sh unit scn_dma_rd``          16:57     7:09      finished, 20:12 in all
``scripts/flow.sh unit scn_vector``          over 59   --        stopped by the 60 min
                                                                 limit in ``SHARE`` (3)
``scripts/flow.sh unit scn_vector``,         over 16   --        stopped at 16:46 in
``SCN_SHARE = 0``                                                ABC, low memory (5)
The same, again                              over 25   --        stopped at 25:07 in
                                                                 ABC, low memory (5)
The same, a third time                       over 19   --        stopped at 19:46 in
                                                                 ABC, low memory (5)
The same, a fourth time                      25:52     26:25     netlist written, then
                                                                 stopped at 30:27 in
                                                                 the timing step, low
                                                                 memory (5)
============================================ ========= ========= ======================

(1) The database and timing steps were then run alone on the written
netlist. (2) ABC had mapped ``scn_dma_rd`` (about 20 minutes of wall time),
the walkers and ``scn_dma_wr`` and was on the write data FIFO when the
limit ended the run. ``scn_dma_rd`` no longer stalls ABC. (3) The run spent
at least its last 40 minutes in the SAT-based resource sharing of the first
coarse run. A second run, started under a 50-minute limit as the load fell,
got through that pass and was ended in the same pass of the second coarse
run, which it still ran because it predates ``-noshare``. (4) The repeated run started when the load had fallen to about
13. Yosys reported 252,095 cells, 36,681 flops and eight
``fakeram7_64x256`` macros for ``scn_dma``, but the run was ended before
timing to close the session. (5) These runs skip resource sharing
(section 3.2). They ran under ``nice -n 10`` with ``NUM_CORES=2``, and each
was stopped when the available memory of the machine fell below 3 GiB, the
limit set for synthesis beside the simulator builds that filled it. The
first run got through the coarse passes in about 4.5 minutes at a load near
9 and reached ABC after about 10 minutes. When stopped, ABC had
mapped 37, 54 and 38 of the unit's 55 modules. No figure of these runs is a
result. The fourth run wrote its netlist after 25:52 of Yosys (peak 1.6 GB)
and its database in 2:38 (peak 6.8 GB). Yosys reported 2,987,971 cells and
413,055 flops for ``scn_vector``, with 37% of its 411,296 um2 of cells in
flops. Which modules hold the flops was not broken down. The timing step had loaded the design and counted
the cells when the available memory fell below 3 GiB, with its own process
at 6.6 GB. The timing step was then run again alone on the written database
under an 8-minute limit. It reported a worst setup slack of -1,181.0 ps, a
worst hold slack of -19.2 ps and a setup TNS of -80,266,064 ps, and was
stopped by that limit before the path reports, so the failing paths of the
vector unit are not yet known.

The PE is one Yosys module at every size. With instance caching the
frontend emits one module per parameter set, so each module of a unit is
mapped by one ABC call however many instances it has.

3.2 Resource sharing in the vector unit
---------------------------------------

The resource sharing pass (``share``) looks for operators whose results are
never used in the same cycle and proves each pair exclusive with a SAT
solver before it merges them. In ``scn_vector`` every candidate lies in the
tile reader ``scn_vec_job``. Its MX conversion is a function called once per
lane inside one ``always_comb`` block, so the 32 lanes form one module with
97 shifters (three per lane, from the fraction alignment and the two
subnormal shifts, and one in the row check). Each shifter is paired with the same
shifter of the 31 other lanes, and every pair costs one SAT call over the
lane's exponent adders and compares. The lanes always convert together, so
no pair can be merged, and the pass only spends time.

The pass was measured by hand on the canonical netlist. Yosys read the unit
with slang and the flow's options, ran the coarse passes of the flow's
``synth`` up to ``alumacc`` and wrote the result, and ``share`` was then run
on that netlist alone. The runs are listed in the following table. The
machine was otherwise idle at a load near 1.

=============================================== ============ ==================================
Run                                             Wall time    Result
=============================================== ============ ==================================
``proc`` to ``alumacc`` on ``scn_vector``       4 min 15 s   netlist before ``share``
``share`` on every module                       stopped at   15 of the 97 shifters of
                                                3 min 30 s   ``scn_vec_job`` analysed, 348 SAT
                                                             calls of about 0.55 s each, all
                                                             refused
``share`` on every module but ``scn_vec_job``   3 s          two never-activated multipliers
                                                             of ``scn_vec_dwconv_seq`` removed,
                                                             nothing merged
=============================================== ============ ==================================

The 97 shifters give about 1,500 pairs, or about 14 minutes on an idle
machine at the measured rate. This figure is an estimate. On the loaded
machine, where a synthesis process received 15 to 30% of one core, it
becomes the 40 to 60 minutes seen in section 3.1.

The unit is therefore built with ``SCN_SHARE = 0`` (``syn/config.mk``),
which ``scripts/flow.sh`` sets for ``scn_vector`` alone. The first coarse
run of the flow's hierarchical script takes no ``SYNTH_ARGS``, so
``-noshare`` cannot reach it. With ``SCN_SHARE = 0`` the flow runs its flat
script instead, and the canonicalization step marks every module
``keep_hierarchy`` (``syn/keep_hierarchy.tcl``). The hierarchy is the same
as that of the hierarchical script, ABC still maps one module at a time,
and the coarse passes run once, with ``-noshare``. The clock and the
constraints are unchanged.

The conversion is now a module of its own, ``scn_vec_mx_convert``, with one
instance per lane, so the pass looks at one small module with three
shifters and ABC maps the conversion once instead of 32 times. Yosys ran
the coarse passes of ``synth`` (``synth -run begin:fine``) on
``scn_vec_job`` alone, read with the flow's slang options, in 85 s of wall
time on the loaded machine. The ``share`` pass found the three shifters of
``scn_vec_mx_convert``, found no candidate for any of them, and removed the
two never-activated multipliers of ``scn_vec_dwconv_seq``. The unit keeps
``SCN_SHARE = 0`` until a run of ``scripts/flow.sh unit scn_vector`` with
the normal script completes (section 4.2).

4. Unit results
===============

Each unit was synthesized with ``scripts/flow.sh unit <top>`` and timed at
the slow corner against 2,500 ps. The results are listed in the following
table. Cells include macros, and slack is in picoseconds. A stalled unit
did not get through ABC (section 3), a stopped one was ended by its time
limit, and a refused one failed the flow's memory check.

====================== ===================== ========= ======= ========= ========= =======
Unit                   Parameters            Cells     Flops   Worst     Worst     Result
                                                               slack     reg to
                                                                         reg slack
====================== ===================== ========= ======= ========= ========= =======
``scn_pe_group``       full (5)              85,577    6,887   756.1     756.1     met
``scn_pe_group``       GROUP 4 (10)          49,339    4,083   974.0     974.0     met
``scn_pe_group``       GROUP 2 (10)          30,851    2,671   815.0     815.0     met
``scn_pe``             full (6)              22,449    2,029   700.6     700.6     met
``scn_block_acc``      full (11)             8,126     500     -263.7    945.9     missed
``scn_mac_array``      ROWS 4, COLS 4,       13,226    2,345   1,395.3   1,990.0   met
                       GROUP 2 (1)
``scn_mac_drain``      full (8)              45,003    6,976   1,348.4   1,857.4   met
``scn_quantizer``      full (4)              325,350   34,136  651.6     651.6     met
``scn_quantizer``      full (15)             324,151   34,136  855.5     855.5     met
``scn_vector`` (9)     full                  1,638,383 177,439 43.2      43.2      met
``scn_spad``           NUM_BANKS 2,          28,057    2,619   457.3     1,396.7   met
                       BANK_WORDS 256,
                       lanes 6/4/4/2/2 (12)
``scn_spad`` (2)       full                  387,174   14,553  154.8     996.7     met
``scn_dma``            full (3)              251,995   36,664  187.0     507.7     met
``scn_dma``            NUM_CTX 2, RD_TAGS 4, 121,519   17,967  508.5     836.2     met
                       WR_TAGS 2 (13)
``scn_dma_rd``         full                  116,650   18,171  172.7     953.2     met
``scn_dma_rd``         NUM_CTX 2, RD_TAGS 4  46,638    7,281   589.5     1,098.4   met
``scn_dma_wr``         NUM_CTX 2, WR_TAGS 2, 41,646    5,660   686.3     1,396.1   met
                       RESP_DEPTH 4
``scn_cmd_proc``       full                  248,995   29,415  539.3     539.3     met
``scn_cmd_proc``       NUM_CTX 2 (14)        129,154   18,547  576.7     576.7     met
``scn_ctx_sched``      full                  32,562    1,177   152.1     361.0     met
``scn_operand_stager`` Rows 8, Cols 8        211,797   29,711  262.9     262.9     met
``scn_operand_stager`` Rows 8, Cols 4 (14)   182,274   24,203  185.5     185.5     met
``scn_operand_stager`` full (7)              716,700   150,678 263.7     263.7     met
``scn_host_if``        full (17)             29,332    4,414   998.1     1,215.9   met
``scn_fault_ctr``      full (16)             14,305    2,343   1,055.5   1,657.3   met
====================== ===================== ========= ======= ========= ========= =======

(1) With the PE group of two PEs as its abstract, eight macros, measured by
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_mac_array``, which
cuts the abstract of ``scn_pe_group`` at ``GROUP 2`` first. The cells include
the eight group macros, and the drain buffer at four rows by four columns
holds 13,076 of them. The previous row (``ROWS 4`` with 128 ``scn_pe``
macros, 28,557 cells) was measured with ``SCN_ABSTRACTS=scn_pe`` by the
flow's ``synth`` target.

(2) Measured with ``FULL_SIZE=1 scripts/flow.sh unit scn_spad`` (32 banks,
128 ``fakeram7_2048x39``, 472,273 um², 19 min 36 s and 2.6 GB on a machine
at a load near 20). The four-bank run took 4 min 10 s and 0.8 GB.

(3) With the tag caps, the zero-rate flag of each token bucket and the
priority view of each context registered, and one bus error register
(8 ``fakeram7_64x256``, 45,315 um², 9 min 41 s and 1.6 GB on a machine at a
load near 13). Two earlier runs missed, by 105.3 ps with the tag caps read
from the port and by 20.3 ps with only the caps registered. The ring index
of a descriptor fetch, which the fault report now carries, was added after
this run and has not been synthesized. It is registered in the window check
stage, so it adds no path from a port.

(4) With the prescale delay lines in RAM (20 ``fakeram7_64x256``, 73,178
um², 9 min 25 s and 1.9 GB on a machine at a load near 20). Before that
change the unit had 392,424 cells and 57,628 flops with 569.9 ps of slack.

(5) Eight PEs and their shared span path (section 4.1).

(6) The unshared PE of the previous revision.

(7) 32 by 32, with ``FULL_SIZE=1 scripts/flow.sh unit scn_operand_stager``
(104,199 um², 21 min 59 s and 4.4 GB on a machine at a load near 20). The
wave sequencer holds 221,130 cells and the B skew lines 100,255. The 8 by 8
row is ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_operand_stager``
on this revision.

(8) The drain buffer alone at the shipped array size, with its eight
``fakeram7_64x256`` (section 8.1), measured by ``scripts/flow.sh unit
scn_mac_drain``. The flops include the macros, and the area is 18,076.0 um².
The worst path runs from the ready input ``arr_vec_row_ready`` to the enable
of the output register, and the worst register-to-register path from the
chain state to a macro address. The worst hold slack (-51.0 ps) is the
staging register feeding the macro write data without logic.

(9) State C of section 4.2, which also gives the baseline (2,932,759 cells,
402,983 flops, -1,299.4 ps). The timing is met, and the cell and flop
targets of the unit are not.

(10) ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_pe_group`` at
the ``PARAMS`` entry of the group. Four PEs come within 0.7% of 50,000
cells, so the layout build takes two (section 6.1).

(11) The block accumulator of one PE, ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit scn_block_acc``. The failing path runs from the input
``pe_bacc_acc`` to the output ``bacc_pe_acc`` without a register, 1,213.7 ps
of logic against the 950 ps that the port budgets leave such a path. Inside
the group both ends are PE registers, so the unit is laid out as part of
``scn_pe_group`` and not on its own.

(12) Two banks of 256 words (one ``fakeram7_256x256`` each) and six stager,
four write-back, four vector, two DMA read and two DMA write lanes, with
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_spad``. Two banks with
the 36 lanes of the block held 53,714 cells (31,513 of them in the lane
decode and read return of ``scn_spad`` itself), so the lanes were halved.

(13) The whole engine, before ``RESP_DEPTH`` was added. The store path held
53,164 cells, the read path 46,681 and the rest 21,674. The read data path
(byte rotator, lane FIFOs, the 512-bit skid buffer and the response FIFOs
of the store path) does not depend on contexts or tags, so the engine is
laid out as three builds (section 6.1).

(14) ``WHOLE=1``, the whole unit at the reduced parameters of its layout
builds (sections 4.4 and 6.1).

(15) ``WHOLE=1 BUILD=build/synw NUM_CORES=2 scripts/flow.sh unit
scn_quantizer`` on this revision, with the prescale multipliers and the
lanes in the build (section 6.1). The worst path runs from the write-back
skid register through the pipeline advance to a lane's exponent register.

(16) With the addressed read port of the syndromes and counters
(microarchitecture document, section 2.2), measured with
``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit scn_fault_ctr`` in
1 min 39 s. The unit has 823 pins (666 inputs and 157 outputs, counted on
the ports of the synthesized netlist), against 6,837 when it sent every
syndrome and counter on parallel buses and took the whole configuration
of every context. The worst path runs from the input
``sched_fault_busy_inc`` to the low half of a busy counter, and the worst
register-to-register path is the carry chain of that low half. The worst
hold slack before clock tree synthesis is -13.7 ps on a flop-to-flop path
without logic.

(17) Measured with ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh unit
scn_host_if`` after the syndrome and counter words moved to the read port
of the fault unit (section 4.3).

Both units take a context count ``NUM_CTX`` for layout builds. At their
shipped eight contexts ``scn_fault_ctr`` has 823 pins and ``scn_host_if``
29,332 cells, so neither needs a reduced size, and ``scripts/flow.sh`` sets
none. ``NUM_CTX 2`` shrinks the configuration outputs of ``scn_host_if``
to 1,052 pins. Both units elaborate with slang at ``NUM_CTX`` 2, 3 and 8,
and neither was synthesized at a reduced size.

The ``scn_quantizer`` figures include the prescale stages of output format
5, which hold 34 FP32 multipliers and delay every row and its description
by 20 stages. Its worst path runs from the write-back skid register
through the pipeline advance to the enable of the lane stages
(``exp_field_s26``). The worst path of ``scn_operand_stager`` runs from the pending
pointer of the stager through the wave sequencer to the pixel row register
of the scale gatherer (``dy_q``), and meets 2.5 ns with 263.7 ps to spare
at 32 by 32.

``scn_dma`` missed 2.5 ns by 105.3 ps while its tag caps came straight
from the input ``host_all_glb_cfg``, through the tag cap compare, the burst
arbiter of ``scn_dma_issue`` and the issued burst record into the slot
record ``slot_q`` of ``scn_dma_wr``. With the caps registered it missed by
20.3 ps on the same endpoints from ``host_all_ctx_cfg``, where a zero token
rate made a bucket unlimited in the same cycle. The zero-rate flag and the
priority of each context are now registered as well, so a change of either
takes effect one cycle later, and the worst path starts at
``m_axi_arready`` with 187.0 ps of slack. The read path
``scn_dma_rd``, which holds the tag table, realignment and seam merge, was
then synthesized alone with ``scripts/flow.sh unit scn_dma_rd`` (Yosys
17 min wall, 7 min CPU). Its worst path is combinational from the context
stop input to the tag free output (16 cells), within the 950 ps that the
unit budgets leave such a path. Its worst register-to-register path runs
from the beat's tag register to the job word counters of
``scn_dma_rd_emit`` (32 cells). That run had the bus error register in the
read path, before it moved to ``scn_dma``.

The scratchpad's worst paths at both sizes run from a request input through
the pairwise lane order to a ready output (``dma_spad_wr_req`` to
``spad_dma_wr_req_ready`` at 32 banks), within the budgets of the
microarchitecture document, section 4.1. At four banks the lane ready
missed by 474.0 ps before it became one pairwise order over the lanes
(section 5). The scratchpad of the layout build holds two
``fakeram7_256x256`` macros and ``scn_cmd_proc`` holds two
``fakeram7_64x256``. The ``scn_host_if`` and
``scn_cmd_proc`` rows are described in section 4.2. The ``scn_ctx_sched`` row
is the run of ``NUM_CORES=2 scripts/flow.sh unit scn_ctx_sched`` on the
work-conserving scheduler, whose credit is a register of its own (5 minutes in
a build slot of a loaded machine). Its worst path runs from the input
``stg_sched_owner_ctx`` through the payment of the reservation, the choice
between the two refunds of a dropped tile and the three-input credit add into
``credit_q``. The first run of that scheduler, with the refund formed after
the payment, missed by 9.0 ps (32,560 cells, section 5). The scheduler before
the work-conserving change had 26,016 cells, 1,169 flops and 182.3 ps, with
its worst path from ``deficit_q`` through the credit subtract and the round
skip back to ``deficit_q``, which the credit register removes. The run before
that one, with the levels fed straight from the unit inputs, missed by 505.1
ps on paths from ``host_all_glb_cfg`` through the budget and the round skip to
``deficit_q``, which is why the levels take their inputs from registers. Hold
slack before clock tree synthesis lies between -5 and -52 ps on every unit.
These are flop-to-flop paths without logic under an ideal clock, which the
hold repair after clock tree synthesis is expected to fix.

4.1 Processing element
----------------------

The PEs are built in groups of eight adjacent PEs of an array row around one
shared span path (``scn_pe_group``). A group holds the multipliers and block
accumulator paths of every format (INT8, MXFP8 in all four pairings, MXFP4
and E2M1 with E4M3 scales). It was synthesized alone with ``BUILD=build/syn
scripts/flow.sh unit scn_pe_group`` and timed at the slow corner against
2,500 ps on this revision, with an idle machine, in 1 min 45 s of wall time.
Its cells and flops by module are listed in the following table.

================================ ========= ======== ======= ====================================================
Module                           Instances Cells    Flops   Contents
================================ ========= ======== ======= ====================================================
``scn_pe`` (flattened)           8         6,160    1,568   operand registers, active and shadow accumulators
``scn_block_acc``                8         45,112   3,176   products, span sums, half-span scaling, term register
``scn_block_acc_sum``            8         20,112   824     exact span sum of 100 bits
``scn_block_acc_path``           1         1,126    0       span select, accumulator select, return to the PEs
``scn_block_acc_norm``           1         4,198    623     carries, magnitude, normalization
``scn_block_acc_add``            1         8,869    696     frame align, chunk sums, carry select, rounding
Group                                      85,577   6,887
Per PE, its share of the path              10,697   861
================================ ========= ======== ======= ====================================================

The target of at most 11,000 cells and 1,000 flops per PE is met. The
previous measurement (88,353 cells and 7,151 flops per group) was taken
while each PE still held its INT8 sum until the exchange and delayed its FP8
terms through hold muxes.

The worst setup path runs from the PE index of the normalized span
(``norm_add_id``) through the accumulator select of the eight PEs and the
alignment shift into ``small_b`` of the add, and meets 2.5 ns with 756.1 ps
of slack. The worst hold slack before clock tree synthesis is -19.2 ps at
the fast corner, on the boundary delay line of the PE (``tag_valid_q``), a
flop-to-flop path that the 50 ps of clock uncertainty exceeds. The array
holds 128 groups, so the PEs come to 10,953,856 cells and 881,536 flops.

The unshared PE of the previous revision was synthesized with
``scripts/flow.sh unit scn_pe`` by the same flow. Its cells by module are
listed in the following table.

============================ ======== =================================================
Module                       Cells    Contents
============================ ======== =================================================
``scn_pe``                   775      operand registers, active and shadow accumulators
``scn_block_acc``            6,517    products, span sums, digit products, term register
``scn_block_acc_norm``       6,268    chunked term sum, carries, magnitude, normalization
``scn_block_acc_add``        8,889    frame align, chunk sums, carry select, rounding
Total                        22,449   2,029 flops
============================ ======== =================================================

Every register-to-register path of that PE met 2.5 ns, and the worst five
all ended in the chunk sums of the frame adder with 701 to 779 ps of slack.

4.2 Vector unit
---------------

The vector unit is synthesized with ``scripts/flow.sh unit scn_vector`` and
timed at the slow corner against 2,500 ps. The flow builds it with the flat
script and every module kept (section 3.2). Five states of the unit were
measured:

- the baseline, before any change of this section;
- state A, with the changes of the list below up to the constant
  operands;
- state B, state A with the block descriptions of the tile path in a RAM
  line and the stage enables distributed as described below;
- state C, state B with the scale byte of the next MX tile row registered;
- state D, state C with the fixed-point function units and the pipelines
  rebuilt around them.

The figures of each run are listed in the following table. Cells, flops
and macros are ``scn_cells``, ``scn_flops`` and ``scn_macros`` of
``syn/timing.tcl``, the area is that of ``synth_stat.txt``, and the wall
time and peak memory are those of ``/usr/bin/time -v`` around the whole
``flow.sh`` command on the shared machine. Slack is in picoseconds, and
hold slack is taken before clock tree synthesis. ``scn_flops`` counts the
macros as sequential cells, and the flops by module further below do not.

=============== ========= ======= ====== ========== ========= ======= ========= =======
Run             Cells     Flops   Macros Area (um²) Worst     Worst   Wall time Peak
                                                    setup     hold    (min:s)   memory
=============== ========= ======= ====== ========== ========= ======= ========= =======
Baseline        2,932,759 402,983 8      --         -1,299.4  -27.9   --        --
State A         2,327,900 291,836 17     346,773    -1,836.2  -51.5   25:10     11.3 GB
State B         2,317,462 292,027 18     346,251    -108.8    -51.9   20:56     11.0 GB
State C         2,318,744 292,036 18     346,400    43.2      -51.9   20:21     11.0 GB
State D         1,638,383 177,439 13     234,442    43.2      -51.9   27:47     6.6 GB
Target          1,000,000 120,000 --     --         0         --      --        --
=============== ========= ======= ====== ========== ========= ======= ========= =======

The baseline's worst register-to-register slack was -720.2 ps, and its worst
path started at the input ``vec_quant_row_ready``. Every failing path of
state A starts at a register. The worst, at -1,836.2 ps, runs from the
output stream select ``select_attn_q`` through the advance of the GELU stage
to the stage registers of the exp lanes inside the four GELU lanes. That
advance is driven by one ``BUFx2`` in ``scn_vec_func`` and reaches 1,158
pins (769 fF) in the kept modules below it, which takes 2,495 ps. The
twenty worst endpoints of state A all lie on that net. Its failing hold
path ends at the input pins of a delay-line macro of the attention epilogue.

In state B the GELU advance was gone from the failing paths. Every failing
path started at the row counter of the tile reader (``out_row_q``),
selected the scale byte of the row, and reached the 32 MX converters on one
net of 192 pins (919 ps), before it passed the SOFTMAX and LAYERNORM stage
as a row that does not stop there and ended in that stage's output buffer.
The worst slack was -108.8 ps and the setup TNS -54,346 ps, against
-118,724,800 ps in state A.

State C meets 2,500 ps at the slow corner with 43.2 ps to spare and a setup
TNS of zero. Its worst paths keep the 192-pin net of the scale byte, now
driven by the DWCONV select of the registered byte (925 ps), and end in the
same output buffer. The failing hold path ends at the input pins of the
macro of the description line (-51.9 ps), a flop-to-macro path without
logic under an ideal clock, like the hold paths of the other units. The
twenty worst endpoints of state C are listed in the following table
(``syn/timing.tcl``, between ``scn_worst_paths_begin`` and
``scn_worst_paths_end`` of ``timing.log``).

======== ================== =====================================
Slack    Start              End
======== ================== =====================================
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[914]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[274]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[498]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[530]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[562]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[594]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[626]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[658]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[754]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[882]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[306]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[338]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[370]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[402]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[434]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[466]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[690]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[722]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[786]``
43.2     ``u_job/dwconv_q`` ``u_norm/u_out/buffer_out_data[818]``
======== ================== =====================================

Cells and flops by module, summed over every instance from
``reports/asap7/scn_vector/base/synth_stat.txt`` of each run, are listed in
the following table.

============================ ====== ========= ======= ========= ======= ========= ======= ========= =======
Module                       Count  Baseline          State A           State C           State D
                                    cells     flops   cells     flops   cells     flops   cells     flops
============================ ====== ========= ======= ========= ======= ========= ======= ========= =======
``scn_vec_func``             1      711,075   98,219  611,319   78,359  613,130   79,860  277,008   29,304
``scn_vec_norm``             1      794,152   129,726 418,118   55,463  420,262   56,894  254,932   25,742
``scn_vec_attn``             1      599,932   83,373  440,801   60,918  448,266   62,626  265,590   29,742
``scn_vec_job``              1      409,246   46,760  418,165   46,760  413,838   46,769  415,726   46,769
``scn_vec_convert``          32     275,584   24,128  273,600   24,128  273,600   24,128  273,600   24,128
``scn_vec_add``              32     77,824    7,968   77,056    7,968   75,040    7,968   76,928    7,968
``scn_vector``, own logic    1      32,722    5,769   32,940    5,801   18,570    1,346   18,561    1,346
Others                       --     32,224    7,032   55,901    12,422  56,038    12,427  56,038    12,427
Total                        --     2,932,759 402,975 2,327,900 291,819 2,318,744 292,018 1,638,383 177,426
============================ ====== ========= ======= ========= ======= ========= ======= ========= =======

State D misses both targets, by 638,383 cells and 57,439 flops. The
function units now account for 13 exponential, six reciprocal and one
reciprocal square root instances, 280,316 cells in all (the function unit
table of this section gives each unit). A GELU lane takes 61,354 cells and
5,784 flops, against 146,005 and 18,084 in state A. The largest blocks left
are outside the function pipelines. The DWCONV sum path (``scn_vec_dwconv``
in ``scn_vec_job``) takes 370,765 cells and 41,756 flops, of which its 32
multiply and add lanes take 266,912 cells, and the 32 column-scale
converters take 273,600. Both run at one row per cycle and were not
changed. The timing step of the state D run ended with exit status 2 on the
loaded machine after it had written the cell, flop and macro counts. It was
run again alone on the same netlist, with the flow's ``run`` target and
``RUN_SCRIPT=syn/timing.tcl`` as ``scripts/flow.sh`` calls it, and its
slack is the one in the table above. State D meets 2,500 ps with 43.2 ps to
spare on the paths of state C. They start at ``u_job/dwconv_q`` and cross
the 192-pin scale byte net of the 32 MX converters into the output buffer
of ``scn_vec_norm``, and the failing hold path ends at the macro of the
description line (-51.9 ps). The wall time and peak memory are those of the
flow run. State D was built with ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit scn_vector``.

The baseline was built from a few blocks used many times. Their figures per
instance in the baseline are listed in the following table. In state A a
multiply with a constant operand takes 2,798 to 4,666 cells and an add
2,037 to 2,088, against 6,065 and 2,352 for the general ones. The function
engines take 17,584 cells and 1,908 flops (``scn_vec_norm_func``) and
16,186 cells and 1,948 flops (``scn_vec_attn_func``), and an exp lane
60,897 cells and 7,850 flops.

===================== ========= ========= ======= ===============================
Block                 Instances Cells     Flops   Share of the unit
===================== ========= ========= ======= ===============================
``scn_vec_fmul``      207       5,783     459     41% of cells, 24% of flops
``scn_vec_fadd``      234       2,376     244     19% of cells, 14% of flops
``scn_vec_delay``     219       2,118     650     16% of cells, 35% of flops
``scn_vec_exp``       13        68,011    7,982   in softmax, GELU and attention
``scn_vec_recip``     7         51,387    6,773   one in each GELU lane, three
                                                  once per row
===================== ========= ========= ======= ===============================

In the baseline every failing path came from a stage enable. Each pipeline of the unit
(tile path, softmax and layer normalization, GELU, attention) stalls as a
whole, so its advance signal enables every stage register behind it. The
worst path runs from the input ``vec_quant_row_ready`` through the merge
and the GELU advance to the stage registers of the GELU reciprocals. The
advance net crosses the kept module boundaries of the GELU lanes, which ABC
cannot buffer, and reaches 638 pins from one ``BUFx2`` (1,609 ps, then a
733 ps input slew at the next cell). The 20 worst endpoints of the run are
listed in the following table (``syn/timing.tcl``, between
``scn_worst_paths_begin`` and ``scn_worst_paths_end`` of ``timing.log``).

======== ======================= ===================================================
Slack    Start                   End
======== ======================= ===================================================
-1,299.4 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/fraction_s1[20]``
-1,299.4 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/fraction_s1[20]``
-1,299.4 ``vec_quant_row_ready`` ``u_func/g_lane[2].u_gelu/u_recip/fraction_s1[20]``
-1,299.4 ``vec_quant_row_ready`` ``u_func/g_lane[3].u_gelu/u_recip/fraction_s1[20]``
-1,295.4 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/fraction_s1[19]``
-1,295.4 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/fraction_s1[19]``
-1,295.4 ``vec_quant_row_ready`` ``u_func/g_lane[2].u_gelu/u_recip/fraction_s1[19]``
-1,295.4 ``vec_quant_row_ready`` ``u_func/g_lane[3].u_gelu/u_recip/fraction_s1[19]``
-1,242.5 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/fraction_s1[21]``
-1,242.5 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/fraction_s1[21]``
-1,242.5 ``vec_quant_row_ready`` ``u_func/g_lane[2].u_gelu/u_recip/fraction_s1[21]``
-1,242.5 ``vec_quant_row_ready`` ``u_func/g_lane[3].u_gelu/u_recip/fraction_s1[21]``
-1,239.8 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/exponent_s1[8]``
-1,239.8 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/exponent_s1[8]``
-1,239.8 ``vec_quant_row_ready`` ``u_func/g_lane[2].u_gelu/u_recip/exponent_s1[8]``
-1,239.8 ``vec_quant_row_ready`` ``u_func/g_lane[3].u_gelu/u_recip/exponent_s1[8]``
-1,236.5 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/fraction_s1[5]``
-1,236.5 ``vec_quant_row_ready`` ``u_func/g_lane[0].u_gelu/u_recip/fraction_s1[7]``
-1,236.5 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/fraction_s1[5]``
-1,236.5 ``vec_quant_row_ready`` ``u_func/g_lane[1].u_gelu/u_recip/fraction_s1[7]``
======== ======================= ===================================================

The changes of this section are the following, in the order they were
made. The first four came before state A.

- The MX conversion is a module of its own per lane (section 3.2).
- Every delay line over 4,096 bits is a ``scn_vec_delay_ram`` over
  ``scn_sram_sp`` (architecture document, section 3.4). ``scn_vec_delay``
  refuses more than 4,096 bits at elaboration.
- Softmax and layer normalization share their subtract lanes and output
  multiply lanes, and their tag stages carry no ``eps``.
- Array rows and output rows pass a skid buffer each, so no input port
  reaches a stage enable.
- The functions taken once per row (the reciprocal of the softmax sum, the
  layer normalization mean, variance, eps add and rsqrt, the attention
  rescale exp and the reciprocal of the running sum) run as step sequences
  on two function engines of one multiplier and one adder each
  (``scn_vec_norm_func`` and ``scn_vec_attn_func``). Rows enter on a common
  phase of eight cycles. The reciprocal of the lane count is a table. The
  25 multiply and 20 add pipelines of one exp, two reciprocals, one rsqrt
  and the mean, variance and eps steps, with their delay lines, became two
  of each, and the LAYERNORM path shortened from 197 to 171 stages.
- Multiplies and adds with a constant operand take it as a parameter, so it
  is folded in synthesis.
- The block descriptions of the 18 tile-path stages wait in a RAM line,
  and the stages keep 14 bits each (section 8). (State B.)
- The GELU stage, the SOFTMAX and LAYERNORM path and the attention epilogue
  advance on a registered enable, leave through a two-row buffer, and
  every module in them registers its own copy of the next-cycle enable.
  Each lane module of the tile path takes its enable from a gate of its
  own (architecture document, section 3.3). (State B.)
- The tile reader registers the scale byte of the MX row it presents
  next, and its first MX row waits one cycle more after the scale run.
  (State C.)
- Exponential, reciprocal and reciprocal square root are the fixed-point
  units ``scn_vec_exp``, ``scn_vec_recip`` and ``scn_vec_rsqrt`` of at
  most 10 stages. The GELU lane is composed of them and shrank from 179
  to 65 stages. The softmax, layer normalization and attention pipelines
  keep four lanes over the eight cycles of a row, with four instances of
  each function they need. (State D.)
- The values formed once per row run on plain instances of the units
  beside the lanes, so the function engines ``scn_vec_norm_func`` and
  ``scn_vec_attn_func``, their step sequences and the phase alignment of
  rows are gone. SOFTMAX shortened from 194 to 77 stages, LAYERNORM from
  171 to 114, the attention S path from 136 to 73 and the PV path from
  71 to 33. Every delay line follows the shorter depths, and the GELU
  input and attention PV lines left their RAMs. (State D.)
- Every registered copy of a stage enable is reset. (State D.)

Each change up to state C kept every result bit-exact. The ``vector`` and
``vector_dwconv`` unit tests (``scripts/run_tests.sh vector
vector_dwconv``) passed after each change. ``scripts/lint.sh``
passed on the state C tree, which differs from state C only in the place of
one declaration and a bound checker of the output buffers. The three mutants drawn
on the vector unit were run again on it (``scripts/mutants_run.sh M017
M037 M038``), with the outcomes that the verification document lists. The top-level cases were run with ``JOBS=4
scripts/run_tests.sh <cases>`` on every ``vec_*`` and ``attn_*`` case, ``iso_hp_mxfp8_64_lp_attn``,
``preempt_attn_split_s``, ``conv_e5m2_dilated_gelu`` and
``conv_int8_stride2_gelu``. All 19 passed on state A (10 minutes of wall
time with the top build). All 19 passed again on that tree (7 minutes of wall
time with the top build).

State D changes the function results to those of the fixed-point units
(numerics chapter, section 7.6), and the operation order of every lane
computation is unchanged, so its outputs match the reference model of
those units bit for bit. The ``vector`` test checks each of the four
function lanes (exp, recip, rsqrt and GELU) at one input per cycle against
the model, special values included, and checks the shortest row latencies
of the interface specification (section 6.13). Both unit tests passed on
state D (``JOBS=2 scripts/run_tests.sh vector vector_dwconv``).
On state D, 25 top-level cases passed with ``JOBS=2 scripts/run_tests.sh
<cases>`` (11 minutes of wall time with the top build): the 23 whose names
start with ``vec_`` or ``attn_`` or name GELU, softmax, layer normalization
or DWCONV, ``iso_hp_mxfp8_64_lp_attn`` and ``preempt_attn_split_s``.
``scripts/lint.sh`` passed on state D. Of the three mutants of the vector
unit, M017 and M037 were killed and M038 survived under its waiver
(``scripts/mutants_run.sh M017 M037 M038``, run before the last change of
the exponential unit).

The row latencies are given in the interface specification (section
6.13). A row of SOFTMAX, LAYERNORM or the attention epilogue that follows a
gap no longer waits for a phase, and an S row may follow the rows of a
last PV tile at once.

The exponential, reciprocal and reciprocal square root units (numerics
specification, sections 7.6.3 to 7.6.5) were each synthesized alone with
``scripts/flow.sh unit <module>`` at ``NUM_CORES=2`` and timed at the slow
corner against 2,500 ps. Their figures are listed in the following table.
Cells and flops are ``scn_cells`` and ``scn_flops`` of ``syn/timing.tcl``,
the area is that of ``synth_stat.txt``, and the slack is the worst setup
slack of ``timing.log``, in picoseconds, with the 750 ps input delay of the
port budget on the operand. The target is at most 10 stages and about
12,000 cells per unit.

================= ====== ====== ===== ========== ============
Module            Stages Cells  Flops Area (um²) Worst setup
================= ====== ====== ===== ========== ============
``scn_vec_exp``   10     16,729 629   2,003.5    936.0
``scn_vec_recip`` 9      8,192  506   1,013.9    697.4
``scn_vec_rsqrt`` 10     12,119 683   1,508.8    641.9
================= ====== ====== ===== ========== ============

The exponential misses the cell target by about 40%. Most of its cells are
in its multipliers (the 24 by 40 bit range reduction product, the 29 by 26
bit linear term, the 16 by 16 bit square, weight and square term products
and the cube coefficient product) and in its two 64-entry tables of 33 and
29 bits. Reaching the target needs a cheaper algorithm, which the numerics
specification would state first. The worst hold slack before clock tree
synthesis is -1.1 ps (exp), -0.8 ps (recip) and -1.3 ps (rsqrt).

4.3 Host interface and command processor
----------------------------------------

``scn_host_if`` and ``scn_cmd_proc`` were synthesized at full size with
``BUILD=build/syn scripts/flow.sh unit <top>`` on this revision and timed by
``syn/timing.tcl`` at the slow corner for setup and the fast corner for hold,
with ideal clocks. Both meet 2.5 ns. The runs are listed in the following
table. Wall time and peak memory are those of the whole command, measured
with ``/usr/bin/time -v`` on a machine at a load average of 15 to 35.

====================== =========== ========== ========= ========== ========= ========== =========
Unit                   Cells       Flops      Macros    Area (um²) Setup     Hold       Wall time,
                                                                   slack     slack      peak
                                                                   (ps)      (ps)       memory
====================== =========== ========== ========= ========== ========= ========== =========
``scn_host_if``        29,332      4,414      0         3,876      998.1     -13.1      1 min,
                                                                                        0.5 GB
``scn_cmd_proc``       248,252     29,415     2         35,539     539.3     -37.4      31 min,
                                                                                        1.6 GB
====================== =========== ========== ========= ========== ========= ========== =========

The ``scn_host_if`` row was measured after the syndrome and counter words
moved behind the read port of the fault unit, with ``BUILD=build/syn
NUM_CORES=2 scripts/flow.sh unit scn_host_if``. Its wall time is that of
the flow steps, without the 20 minutes in which the command waited for a
build slot. The unit has 4,840 pins (482 inputs and 4,358 outputs, counted
on the ports of the synthesized netlist), against 6,910 in the previous
revision, and 4,208 of them are the configuration outputs
``host_all_ctx_cfg``. The worst setup path of ``scn_host_if`` starts at the
input ``fault_host_state`` and ends in the doorbell tail register, and its
worst register-to-register path runs from the write address register of
``scn_host_if_axi`` to the configuration register of a context. In
``scn_cmd_proc`` the worst
path runs between two ``carry`` registers of the geometry decoder
(``u_decode/u_geom``). The negative hold slack lies on flop-to-flop and
flop-to-macro paths without logic under an ideal clock (in ``scn_cmd_proc``
from the fetch write data to the descriptor RAM). Hold is repaired after
clock tree synthesis, so these figures are not a result of the unit.
``scn_cmd_proc`` grew from 97,773 to 248,252 cells since its last run, with
the CONV, ATTN and VECTOR checks and tiles. It is past the 40,000 cells up
to which units are laid out at full size (section 4.4).

4.4 Command processor by module
-------------------------------

The cells of ``scn_cmd_proc`` at eight contexts are listed by module in the
following table, from the Yosys statistics of ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit scn_cmd_proc``, run on the decoder before the change
below, with two multipliers for every range. A module of several instances
is listed with the cells of all of them.

================================== ========= ======== ====== ==========================================
Module                             Instances Cells    Flops  Contents
================================== ========= ======== ====== ==========================================
``scn_cmd_ctx`` with               8         94,840   13,464 descriptor slots, queues, events, job
``scn_cmd_run_step``                                         table, tile position and its step
``scn_cmd_decode``                 1         66,193   5,606  selection, 18 range multipliers, range
                                                             ends, partition and overlap checks
``scn_cmd_geom``                   1         28,353   5,345  window sizes and group products, seven
                                                             stages that carry the descriptor
``scn_cmd_ranges``                 1         6,510    0      range operands of each opcode
``scn_cmd_check``                  1         220      0      field checks
``scn_cmd_tile_gen`` with          1         38,012   3,157  shared tile generator, tile addresses
``scn_cmd_tile_base``
``scn_cmd_fetch``                  1         11,210   1,347  ring pointers, fetch requests, landing
``scn_cmd_dma_issue``              1         1,579    275    DMA job issue
``scn_cmd_proc``                   1         2,074    219    tile cost, faults, RAM port
Descriptor RAM                     1         4        2      two ``fakeram7_64x256``
Total                                        248,995  29,415
================================== ========= ======== ====== ==========================================

The descriptor checks (decode, geometry, range operands and field checks)
hold 101,276 cells, the eight contexts 94,840 and the tile generator
38,012. In the decoder the ranges took their two products each in one
stage, 18 multipliers of 16 by 16 bits for a descriptor that could enter
in every cycle. Descriptors arrive far less often, so the decoder now
reads a descriptor from the RAM at most once per nine cycles and one
multiplier pair serves the nine ranges in turn, range r in step r of the
multiply stage. The stage registers before it hold until the last step, and
every later stage is unchanged, so the check results, the detail codes and
the job ranges are those of before. A check takes eight cycles longer and
the decoder checks at most one descriptor per nine cycles. An assertion in
``scn_cmd_decode_chk`` checks that no descriptor reaches the multiply stage
before the one ahead of it has finished its steps.

The unit tests ``cmd_proc``, ``dma``, ``spad``, ``mac_array`` and
``block_acc`` and the top-level cases ``gemm_single_tile_store``,
``fault_malformed_desc``, ``fault_in_array_window_malformed``,
``conv_dilated_groups2_mxfp4``, ``conv_stride2_pad_mxfp8``,
``attn_seq32_d64_mxfp8``, ``iso_hp_mxfp8_64`` and ``utilization_mxfp4_256``
pass on the shared multipliers and the new parameters at their shipped
values (``scripts/run_tests.sh`` with these names). The utilization case
measured 87.35% (32,768 array cycles in 37,513, eight cycles more than
before), and the isolation case a start delay of 422 cycles and a loaded
completion of 103.8% of standalone.

At the two contexts of the layout build the unit holds 129,154 cells and
18,547 flops (two ``fakeram7_64x256`` macros included) and meets 2.5 ns with
576.7 ps of slack. Its worst path runs between two ``carry`` registers of
``scn_cmd_geom``, and the worst hold slack before clock tree synthesis is
-37.4 ps. The run was ``WHOLE=1 BUILD=build/synw NUM_CORES=2
scripts/flow.sh unit scn_cmd_proc`` on the shared multipliers. Its cells by
module are listed in the following table.

================================== ========= ======== ====== ==========================================
Module                             Instances Cells    Flops  Layout build
================================== ========= ======== ====== ==========================================
``scn_cmd_ctx`` with               2         23,456   3,366  ``scn_cmd_proc``
``scn_cmd_run_step``
``scn_cmd_decode``                 1         38,577   5,604  ``scn_cmd_decode``
``scn_cmd_ranges``                 1         6,377    0      ``scn_cmd_decode``
``scn_cmd_check``                  1         223      0      ``scn_cmd_decode``
``scn_cmd_geom``                   1         28,254   5,345  ``scn_cmd_geom``
``scn_cmd_tile_gen`` with          1         25,674   3,117  ``scn_cmd_tile_gen``
``scn_cmd_tile_base``
``scn_cmd_fetch``                  1         4,707    769    ``scn_cmd_proc``
``scn_cmd_dma_issue``              1         1,211    265    ``scn_cmd_proc``
``scn_cmd_proc`` and RAM           1         675      81     ``scn_cmd_proc``
Total                                        129,154  18,547
================================== ========= ======== ====== ==========================================

The descriptor checks hold 73,431 of the 129,154 cells at two contexts, and
the decoder's own logic fell from 66,193 cells to 38,577 with the shared
multipliers. Fewer contexts cannot bring the unit under 50,000 cells,
because the checks and most of the tile generator do not depend on the
context count, so the unit is laid out as four builds (section 6.1): the
geometry stage, the decoder with the geometry stage as its abstract, the
tile generator, and the rest of the unit with the decoder and the tile
generator as abstracts. Without the shared multipliers the decoder build
would hold about 73,000 cells. The full-size unit was not synthesized again
after the change, so its cells with the shared multipliers are not known.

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
   * - ``scn_spad`` (before the fix)
     - input ``dma_spad_rd_req`` to output ``spad_dma_rd_req_ready``
     - -474.0
     - The ready was formed in the same cycle from the request, through the
       granule check, the bank decode and the arbiter of each bank. The
       arbiters are now one pairwise order over the lanes. A lane's ready
       is its valid less any same-bank request that goes ahead of it, and
       ages, rotation positions and the scrub state come from registers.
       A failing request is arbitrated like any other, so the granule check
       leaves the path. The requesters and the lane interface are
       unchanged. The unit now meets 2.5 ns with 404.9 ps at four banks
       and 154.8 ps at 32 banks (section 4).
   * - ``scn_host_if`` (before the fix)
     - no netlist
     - --
     - ABC did not finish (section 3). The registers now merge writes
       against their own value, and the unit meets 2.5 ns with 861.9 ps of
       slack (``scripts/flow.sh unit scn_host_if``).
   * - ``scn_ctx_sched`` (before the fix)
     - input ``stg_sched_owner_ctx`` to ``credit_q``
     - -9.0
     - The owner input decided the payment of the reservation, whose
       decrement and compare with the dropped tile's cycles formed the
       refund ahead of the three-input credit add. Both refunds are now
       formed from registers and the payment only selects one, and the
       unit meets 2.5 ns with 152.1 ps (section 4, from the same command).
   * - ``scn_dma`` (before the fix)
     - input ``host_all_glb_cfg[37]`` to ``slot_q`` of ``scn_dma_wr``
     - -105.3
     - The low-priority tag cap from the port, its compare with the tag
       count, the burst arbiter, the issued burst record and the slot
       fields in one cycle. The caps, the zero-rate flags of the token
       buckets and the priority views are now registered in the engine,
       and it meets 2.5 ns with 187.0 ps (section 4).
   * - ``scn_vector``
     - input ``vec_quant_row_ready`` to ``fraction_s1`` of the GELU
       reciprocals
     - -1,299.4
     - The GELU advance enables every stage of the four GELU lanes, and
       one buffer drives its 638 pins across the kept lane modules. Array
       and output rows now pass skid buffers, so no port starts such a
       path, and the fanout of the stage enables is left (section 4.2).

The worst paths of the units that met timing are listed in the following
table for reference.

====================== ============================================== ========
Unit                   Worst path                                     Slack
====================== ============================================== ========
``scn_quantizer``      write-back ``skid_valid_q`` through the        569.9
                       pipeline advance to ``exp_field_s26`` of the
                       lanes
``scn_operand_stager`` ``pend_ptr_q`` through ``scn_stg_wave`` to     105.3
                       ``pix_row_q`` of ``scn_stg_scale_gather``
``scn_dma_rd``         input ``stop`` to output ``free``              172.7
``scn_dma_rd``         ``tag`` to ``job_words_q`` of                  953.2
                       ``scn_dma_rd_emit``
``scn_mac_array``      ``drain_pe_shift`` of ``scn_mac_drain`` to     818.5
                       the shift input of a PE
``scn_pe``             ``small_b`` through a 26-bit chunk add with    700.6
                       carry in one to ``sum1_c`` in the block
                       accumulator's frame adder
``scn_ctx_sched``      input ``stg_sched_owner_ctx`` through the      152.1
                       reservation payment and the refund choice to
                       ``credit_q``
``scn_host_if``        input ``fault_host_state`` to the doorbell     998.1
                       tail register
``scn_host_if``        write address register of ``scn_host_if_axi``  1,215.9
                       to the configuration register of a context
``scn_cmd_proc``       ``carry`` to ``carry`` of the geometry         539.3
                       decoder ``scn_cmd_geom``
``scn_fault_ctr``      input busy increment to a 48-bit counter       1,055.5
====================== ============================================== ========

6. Layout
=========

Each unit is placed and routed by ``scripts/flow.sh pnr <top>``, which runs
the flow's ``finish`` target and then ``scripts/pnr_report.py``. The report
takes the cells, the worst setup and hold slack at each corner and the
unrouted nets from ``syn/layout_timing.tcl``, which loads the final database
with the parasitics extracted by the finish step. Area and utilization come
from the flow's finish metrics, the DRC count from its detailed routing
metrics and the wall time and peak memory from the step logs. A missing
report, an unparsed line or estimated instead of extracted parasitics fails
the unit, and so do negative slack, a DRC violation and an unrouted net.

Unit builds have thousands of pins on small cores, so the core is kept at
30% utilization and pins may sit on every track. ``scn_fault_ctr`` has 6,837
pins on 2,054 um² of cells, and at 30% its die edge held only 6,768 pin
positions, so it is laid out at 20%.

6.1 Layout builds
-----------------

``make pnr`` lays out the builds of ``PNR_UNITS`` in ``scripts/flow.sh`` in
turn. Every build is under 50,000 cells after synthesis. A unit that no
parameter brings there is laid out as its largest sub-modules, each a build
of its own, and the unit itself then takes them as abstracts (section 1).
The builds of the units of this section are listed in the following table,
in the order of ``make pnr``. Cells and flops are those of the build, with
an abstract counted as one cell. The host interface, the scheduler and the
fault unit are laid out at the parameters that their own entries give
(section 4). The builds of the vector unit are listed in section 6.3.

======================== ======================== ========================== ========= ======= =========
Build                    Parameters               Abstracts                  Cells     Flops   Slack
                                                                                               (ps)
======================== ======================== ========================== ========= ======= =========
``scn_cmd_geom``         full                     --                         28,254    5,345   576.7 (a)
``scn_cmd_decode``       NUM_CTX 2                ``scn_cmd_geom``           45,178    5,604   576.7 (a)
``scn_cmd_tile_gen``     NUM_CTX 2                --                         25,674    3,117   576.7 (a)
``scn_cmd_proc``         NUM_CTX 2                ``scn_cmd_decode``,        30,051    4,481   576.7 (a)
                                                  ``scn_cmd_tile_gen``
``scn_dma_rd``           NUM_CTX 2, RD_TAGS 4     --                         46,638    7,281   589.5
``scn_dma_wr``           NUM_CTX 2, WR_TAGS 2,    --                         41,646    5,660   686.3
                         RESP_DEPTH 4
``scn_dma``              NUM_CTX 2, RD_TAGS 4,    ``scn_dma_rd``,            21,676    2,962   508.5 (b)
                         WR_TAGS 2                ``scn_dma_wr``
``scn_spad``             NUM_BANKS 2,             --                         28,057    2,619   457.3
                         BANK_WORDS 256, lanes
                         6/4/4/2/2
``scn_stg_wave``         Rows 8, Cols 4,          --                         40,528    6,189   347.0
                         KnDepth 4
``scn_stg_conv_rows``    Rows 8                   --                         27,671    2,264   185.5 (c)
``scn_stg_scale_gather`` Rows 8                   --                         10,805    1,142   185.5 (c)
``scn_stg_walkers``      Rows 8, Cols 4           ``scn_stg_conv_rows``,     38,218    2,791   185.5 (c)
                                                  ``scn_stg_scale_gather``
``scn_stg_slots``        Rows 8, Cols 4           --                         13,424    2,169   185.5 (c)
``scn_operand_stager``   Rows 8, Cols 4           ``scn_stg_wave``,          32,956    5,892   185.5 (c)
                                                  ``scn_stg_walkers``,
                                                  ``scn_stg_slots``
``scn_pe_group``         GROUP 2                  --                         30,851    2,671   815.0
``scn_mac_drain``        full                     --                         45,003    6,976   1,348.4
``scn_mac_array``        ROWS 4, COLS 4,          ``scn_pe_group``           13,226    2,345   1,395.3
                         GROUP 2
``scn_vec_fmul``         full                     --                         5,913     463     855.5 (d)
``scn_quant_prescale``   full                     34 ``scn_vec_fmul``        16,702    2,218   855.5 (d)
``scn_quant_lane``       full                     --                         1,409     96      855.5 (d)
``scn_quant_wb``         full                     --                         20,292    3,591   855.5 (d)
``scn_quantizer``        full                     ``scn_quant_prescale``,    41,095    9,513   855.5 (d)
                                                  32 ``scn_quant_lane``,
                                                  ``scn_quant_wb``
======================== ======================== ========================== ========= ======= =========

Cells, flops and slack come from ``BUILD=build/syn NUM_CORES=2
scripts/flow.sh unit <top>``. A unit whose sub-modules are builds of their
own was run with ``WHOLE=1 BUILD=build/synw``, and the cells and flops of
each build were read from the Yosys statistics of its modules. An abstract is counted as
one cell. The slack is the worst setup slack at the slow corner after
synthesis with ideal clocks. (a) The worst slack of the whole command
processor at two contexts, between two ``carry`` registers of
``scn_cmd_geom``. (b) The whole engine before ``RESP_DEPTH`` (section 4).
(c) The worst slack of the whole stager at 8 by 4, from the pending pointer
of ``scn_stg_slots`` to a pixel row register of ``scn_stg_scale_gather``. (d) The worst slack of the whole quantizer
(``WHOLE=1``, 324,151 cells, 34,136 flops, 20 ``fakeram7_64x256``), from
the skid register of ``scn_quant_wb`` through the pipeline advance to the
exponent register of a lane. A sub-module build times each side of such a
path against the port budgets of the constraint file, and these sides have
not been timed on their own. ``scn_stg_wave`` was synthesized on its own
(``BUILD=build/synw NUM_CORES=2 scripts/flow.sh unit scn_stg_wave``).
The cells of each build from its own synthesis, and the cells and slack of
the units with their abstracts, are given in section 6.4.

The quantizer is laid out as its prescale stage, its lanes and its
write-back, each a build, because its 32 lanes cannot be reduced (section
1). Its 34 FP32 multipliers (``scn_vec_fmul``, 201,042 cells in all) are
abstracts of the prescale build, and the rest of the unit holds 41,095
cells with 34 abstracts.

``RESP_DEPTH`` of ``scn_dma_wr`` (eight response entries per lane in the
block) and ``KnDepth`` of ``scn_stg_wave`` (eight words in each K by N
buffer) are halved only in their own builds, because the response FIFOs and
the K by N buffers do not shrink with contexts, tags, rows or columns. The
rate of store data and of K by N operands is lower at these depths, and
neither build has been simulated at them. The block accumulator is laid out
inside ``scn_pe_group`` (section 4, note 11).

6.2 Results
-----------

The layouts are listed in the following table. They ran on a machine at a
load average of 10 to 35.

.. list-table::
   :header-rows: 1
   :widths: 16 22 36 26

   * - Unit
     - Size, core utilization, reset
     - Result
     - Command
   * - ``scn_fault_ctr``
     - full, 30%, reset not timed
     - stopped in pin placement after 6 min (PPL-0024, 6,837 pins for
       6,768 positions)
     - ``BUILD=build/syn scripts/flow.sh pnr scn_fault_ctr`` on the
       previous revision
   * - ``scn_fault_ctr``
     - full, 20%, reset timed
     - stopped after 2 h 7 min. The out-of-memory killer ended detailed
       routing after 58 min, with the router at 8.0 GB and 4,438
       violations left after its first iteration. After global routing
       22,475 instances, 2,524 um², 25.9% utilized, worst setup slack
       978.6 ps and hold slack 0.5 ps over both corners, no antenna
       violation
     - ``BUILD=build/syn scripts/flow.sh pnr scn_fault_ctr``
   * - ``scn_fault_ctr``
     - full, 20%, reset timed
     - stopped after 41 min. The out-of-memory killer ended detailed
       routing after 11 min, with the router at 7.2 GB and 1,690
       violations at 60% of its first iteration, while a synthesis and two
       simulation builds shared the machine (load near 20). Global routing
       gave the same figures as the run before
     - ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_fault_ctr`` on
       this revision
   * - ``scn_ctx_sched``
     - full, 30%, reset not timed
     - ended after about 3 h 40 min to free the machine for the checks of
       the merged tree, at 70% of the first iteration of detailed routing
       with 2,806 violations and the router at 7.5 GB. After global routing
       31,484 instances, 3,421 um², 33.5% utilized, worst setup slack
       -4.9 ps (two ``deficit_q`` endpoints) and hold slack 1.5 ps, no
       antenna violation
     - ``BUILD=build/syn2 scripts/flow.sh pnr scn_ctx_sched`` on the
       previous revision
   * - ``scn_ctx_sched``
     - full, 30%, reset timed
     - routed in 100 min (peak 9.4 GB). 30,210 cells, 3,438.6 um², 33.6%
       utilized, every net routed, no antenna violation. Setup slack
       46.4 ps (slow) and 1,076.0 ps (fast), hold slack 19.5 ps (slow) and
       -2.4 ps (fast), 2 router DRC violations left, so the unit fails
     - ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_ctx_sched`` on
       the revision before the work-conserving scheduler, which has not
       been laid out
   * - ``scn_host_if``
     - full, 30%, reset timed
     - ended after 26 min at the start of detailed routing, to free the
       machine for the checks of this revision. After global routing
       47,211 instances, 5,099.0 um², 36.6% utilized, worst setup slack
       328.8 ps and hold slack 0.1 ps over both corners, no antenna
       violation
     - ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_host_if`` on
       this revision
   * - ``scn_host_if``
     - full, 30%, reset timed
     - ended after 13 min during global placement to free the machine for
       the checks of the merged tree, so no figure exists
     - ``BUILD=build/syn scripts/flow.sh pnr scn_host_if``

   * - ``scn_mac_drain``
     - full, 30%, reset timed, port delays at the clock port
     - ended by the flow after 27 min in clock tree synthesis: the hold
       repair inserted 10,351 buffers and reached its buffer limit
       (RSZ-0060) with -466.0 ps left. The tree had 309 to 741 ps of
       latency, and the worst paths ran from registered inputs
       (section 2)
     - ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_mac_drain`` on
       this revision, before the port delays took a reference pin
   * - ``scn_mac_drain``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - ended by hand after 2 h 3 min in the timing repair after global
       routing, to free memory for the check run of this revision. Clock
       tree synthesis had closed hold to its 25 ps margin with 9,611
       buffers (setup met), but after global routing one macro write-data
       pin (``u_row_ram``, ``wd_in[46]``) stayed at -175.4 ps of hold for
       over 1,300 repair iterations. Estimated at placement the same pin had
       26.8 ps. Not routed
     - ``BUILD=build/syn NUM_CORES=4 scripts/flow.sh pnr scn_mac_drain`` on
       this revision

   * - ``scn_fault_ctr``
     - full, 20%, reset timed, port delays at a flop's clock pin, 823 pins
       of the addressed read port
     - clean, routed in 2 h 8 min (peak 7.71 GB) on a machine shared with
       the check runs. 21,719 cells, 2,697.9 um², 25.6% utilized, every net
       routed, no router DRC violation (19 detailed routing iterations,
       iterations 8 to 18 with one violation left), no antenna violation. Setup slack
       815.2 ps (slow) and 1,293.1 ps (fast), hold slack 68.5 ps (slow) and
       19.5 ps (fast)
     - ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr scn_fault_ctr`` on
       a clone with the fault unit, packages and constraints of this
       revision and the flow configuration before the sub-module abstracts,
       which do not touch this unit
   * - ``scn_ctx_sched``
     - full, 30%, reset timed, port delays at a flop's clock pin, the
       work-conserving scheduler
     - routed in 83.6 min (peak 10.53 GB) beside a whole-design synthesis.
       34,628 cells, 4,098.6 um², 31.5% utilized, every net routed, no
       antenna violation. Setup slack 57.3 ps (slow) and 977.2 ps (fast),
       hold slack 78.6 ps (slow) and 14.9 ps (fast). Two router DRC
       violations (metal spacing on M5 at the lower die edge, between the
       ``clk`` pin and the pins of ``host_all_ctx_cfg`` bits 1253 and 1256)
       stayed from iteration 33 to the end, so the unit fails. The
       previous attempt ended with two violations as well
     - ``BUILD=build/syn NUM_CORES=3 scripts/flow.sh pnr scn_ctx_sched`` on
       a clone of this revision before the vector row-order cases
   * - ``scn_quant_lane``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 5.3 min (peak 1.37 GB). 1,520 cells, 180.8 um²,
       34.7% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 746.3 ps (slow) and 1,259.4 ps (fast),
       hold slack 101.7 ps (slow) and 20.2 ps (fast)
     - ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr scn_quant_lane``
       on a clone of this revision before the abstract cuts of section 6.4,
       which change only builds that take abstracts
   * - ``scn_vec_fmul``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 11.3 min (peak 2.79 GB). 6,564 cells, 831.5 um²,
       33.2% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 306.8 ps (slow) and 1,053.6 ps (fast),
       hold slack 100.2 ps (slow) and 23.7 ps (fast)
     - the same command for ``scn_vec_fmul``, on the same clone
   * - ``scn_stg_scale_gather``
     - ``Rows 8``, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 29.4 min (peak 4.52 GB) beside a check run. 14,164
       cells, 1,674.5 um², 36.3% utilized, every net routed, no router DRC
       violation, no antenna violation. Setup slack 433.2 ps (slow) and
       713.5 ps (fast), hold slack 50.9 ps (slow) and 20.4 ps (fast)
     - the same command for ``scn_stg_scale_gather``, on the same clone
   * - ``scn_host_if``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - ended by the flow after 1 min in clock tree synthesis: the hold
       repair at a 25 ps margin inserted 7,875 buffers and reached its
       buffer limit (RSZ-0060) with every hold path at 4.5 ps or more
     - ``BUILD=build/syn NUM_CORES=3 scripts/flow.sh pnr scn_host_if`` on
       a clone of this revision
   * - ``scn_host_if``
     - full, 30%, reset timed, port delays at a flop's clock pin, hold
       repaired to 10 ps
     - clock tree synthesis closed hold with 4,467 buffers, and global
       routing ended with 444.2 ps of setup slack. The out-of-memory killer
       ended detailed routing after 8 min (router at 8.8 GB, no violation at
       20% of the first iteration) while a check run shared the machine
     - the same command, with ``HOLD_SLACK_MARGIN=10`` from the unit's
       entry in ``scripts/flow.sh``
   * - ``scn_host_if``
     - full, 30%, reset timed, port delays at a flop's clock pin, hold
       repaired to 10 ps
     - clean, detailed routing and the final steps run again from the
       global routing of the run above, in 29 min with six threads (peak
       13.47 GB, flow total 40.2 min). 42,152 cells, 4,782.8 um², 37.1%
       utilized, every net routed, no router DRC violation, no antenna
       violation. Setup slack 492.9 ps (slow) and 1,155.7 ps (fast), hold
       slack 73.3 ps (slow) and 6.8 ps (fast)
     - ``BUILD=build/syn NUM_CORES=6 scripts/flow.sh pnr scn_host_if``, in
       the same build folder
   * - ``scn_vec_add``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 8.2 min (peak 3.18 GB). 2,709 cells, 341.8 um²,
       34.7% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 879.9 ps (slow) and 1,319.5 ps (fast),
       hold slack 100.0 ps (slow) and 22.0 ps (fast)
     - ``BUILD=build/syn NUM_CORES=2 scripts/flow.sh pnr scn_vec_add`` on a
       clone of this revision
   * - ``scn_vec_fadd``
     - ``AHEAD 1``, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 10.2 min (peak 1.86 GB). 2,766 cells, 343.9 um²,
       34.2% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 852.9 ps (slow) and 1,316.9 ps (fast),
       hold slack 37.9 ps (slow) and 22.8 ps (fast)
     - the same command for ``scn_vec_fadd``, on the same clone
   * - ``scn_vec_convert``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 17.8 min (peak 3.52 GB). 9,626 cells, 1,233.8 um²,
       33.4% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 127.0 ps (slow) and 975.7 ps (fast),
       hold slack 98.6 ps (slow) and 20.0 ps (fast)
     - the same command for ``scn_vec_convert``, on the same clone
   * - ``scn_vec_exp``
     - full, 30%, reset timed, port delays at a flop's clock pin
     - clean, routed in 22.9 min (peak 6.2 GB). 16,793 cells, 2,060.1 um²,
       30.9% utilized, every net routed, no router DRC violation, no
       antenna violation. Setup slack 529.5 ps (slow) and 1,498.1 ps (fast),
       hold slack 50.2 ps (slow) and 21.2 ps (fast)
     - ``BUILD=build/syn2 NUM_CORES=4 scripts/flow.sh pnr scn_vec_exp`` on
       the same clone

The figures after global routing come from the flow's metrics of that
step, which time with estimated parasitics and report the worst slack over
both corners. They are not a layout result. The previous revision's runs
used the constraint file before the reset of a unit was timed (section 2).
The timing repair of the ``scn_ctx_sched`` run closed the ``deficit_q``
path of the deficit round-robin from -94.9 ps to -4.0 ps and then stopped
with two endpoints failing. That path runs from ``deficit_q`` through the
credit subtract and the round skip back to ``deficit_q`` (51 cells, 182.3 ps
of slack after synthesis with ideal clocks, section 5).

6.3 Vector unit builds
----------------------

The vector unit is laid out at ``LANES 8``. The lane count sets the
column-scale converters (``scn_vec_convert``), the bias and ReLU lanes
(``scn_vec_add``), the input buffer, the bias prefetch and the tile reader
with its MX converters and DWCONV lanes. These read a row on one read lane
per four lanes, and eight lanes is the least count that leaves the two read
lanes of an MX scale run. The other read lanes then serve the attention
epilogue alone, and the columns past ``LANES`` pass on as +0.0. The GELU
pipeline, the SOFTMAX and LAYERNORM pipeline and the attention epilogue
take whole rows in eight chunks of four lanes at every lane count. Their
size is set by their four function lanes, so they keep their shipped size
and are laid out as their sub-modules. At ``LANES 32`` every module has
its shipped width.

The builds are listed in the following table in the order of ``make pnr``.
An abstract is counted as one cell. Slack is the worst setup slack at the
slow corner after synthesis with ideal clocks, in picoseconds.

======================== ===================== ============================== ======= ====== ======= ===
Build                    Parameters            Abstracts                      Cells   Flops  Slack   Run
======================== ===================== ============================== ======= ====== ======= ===
``scn_vec_fmul``         full                  --                             5,896   459    --      (b)
``scn_vec_dwconv_mac``   LANES 8, RD_LANES 2   8 ``scn_vec_fmul``             47,534  8,226  --      (b)
``scn_vec_dwconv_read``  RD_LANES 2            --                             16,405  3,366  1,091.3 (a)
``scn_vec_dwconv``       LANES 8, RD_LANES 2   ``scn_vec_dwconv_mac``,        8,419   898    --      (c)
                                               ``scn_vec_dwconv_read``
``scn_vec_job``          LANES 8, RD_LANES 2   ``scn_vec_dwconv``             14,449  1,713  --      (c)
``scn_vec_exp``          full                  --                             16,729  629    --      (b)
``scn_vec_recip``        full                  --                             8,142   506    --      (b)
``scn_vec_rsqrt``        full                  --                             12,251  683    --      (b)
``scn_vec_gelu``         full                  ``scn_vec_exp``,               37,369  4,628  559.1   (a)
                                               ``scn_vec_recip``
``scn_vec_func``         full                  4 ``scn_vec_gelu``             31,592  6,168  --      (c)
``scn_vec_reduce``       full                  --                             14,280  1,637  --      (b)
``scn_vec_softmax``      full                  4 ``scn_vec_exp``,             27,244  4,898  907.9   (a)
                                               ``scn_vec_recip``
``scn_vec_layernorm``    full                  ``scn_vec_rsqrt``,             48,331  5,455  488.9   (a)
                                               2 ``scn_vec_reduce``
``scn_vec_out_buffer``   WIDTH 1282            --                             12,696  2,566  780.6   (a)
``scn_vec_fadd``         AHEAD 1               --                             2,425   245    1,065.3 (a)
``scn_vec_norm``         full                  ``scn_vec_softmax``,           41,836  4,850  --      (c)
                                               ``scn_vec_layernorm``,
                                               ``scn_vec_out_buffer``,
                                               4 ``scn_vec_fadd``
``scn_vec_attn``         full                  5 ``scn_vec_exp``,             171,935 26,047 642.3   (a)
                                               ``scn_vec_recip``
``scn_vec_convert``      full                  --                             8,548   754    305.8   (a)
``scn_vec_add``          full                  --                             2,267   249    1,096.3 (a)
``scn_vector``           LANES 8               ``scn_vec_job``,               43,084  8,131  --      (c)
                                               ``scn_vec_func``,
                                               ``scn_vec_norm``,
                                               ``scn_vec_attn``,
                                               8 ``scn_vec_convert``,
                                               8 ``scn_vec_add``
======================== ===================== ============================== ======= ====== ======= ===

The figures come from three kinds of run, all on this revision with
``NUM_CORES=1``.

- (a) ``BUILD=build/syn scripts/flow.sh unit <build>``, with the cells,
  flops and slack of ``syn/timing.tcl``. Its flops count the macros as
  sequential cells.
- (b) The Yosys statistics (``synth_stat.txt``) of the synthesis that a
  run of ``scripts/flow.sh unit`` on a parent build made of the build to
  cut its abstract (``scn_vec_gelu`` for the exponential and reciprocal,
  ``scn_vec_layernorm`` for the reciprocal square root and the sum tree,
  ``scn_vec_dwconv`` for the multiplier and ``scn_vec_dwconv_mac``). Its
  flops are flip-flops only, and the cut has no timing step.
- (c) ``WHOLE=1 SCN_SHARE=0 SCN_BLACKBOXES="<abstracts>" BUILD=build/synbb
  scripts/flow.sh unit <build>``, in which Yosys takes each abstract of
  the build as a black box and counts it as one cell. Its flops are
  flip-flops only. The flow stops after Yosys, because the netlist reader
  of the next step does not accept the black boxes, so these builds have
  no slack. The flat script of ``SCN_SHARE = 0`` is needed here, because
  the hierarchical one stops at black boxes that carry no size estimate.
  The 31,592 cells of ``scn_vec_func`` equal its state D figure less its
  four GELU lanes (section 4.2).

``scn_vec_attn`` holds 171,935 cells with its six function units as
abstracts, past 50,000, and has no smaller layout build. Its nine
multipliers take their enable a cycle early (``AHEAD``). The abstract of
``scn_vec_fmul`` is cut without it, for the DWCONV lanes and the quantizer
prescale, so these multipliers stay in the build. Its twelve adds could
take the abstract of ``scn_vec_fadd``, which is cut with ``AHEAD``, but
that would leave about 144,000 cells (estimated from the 2,332 cells of one
add in ``scn_vec_norm``). The epilogue must first be split into modules of
its own. ``scn_vec_norm`` is the only build that takes the ``scn_vec_fadd``
abstract, because its four adds all take ``AHEAD``. ``scn_vec_reduce`` is
cut as the sum tree, which is the only tree of ``scn_vec_layernorm``.

No abstract of a build that holds abstracts itself has been cut. The one
attempt, the cut of ``scn_vec_dwconv_mac`` in ``BUILD=build/syn
NUM_CORES=1 scripts/flow.sh unit scn_vec_dwconv``, stopped in the power
grid step of the floorplan. The grid of each of its eight ``scn_vec_fmul``
abstracts held no shapes (PDN-0232), and the grid failed (PDN-0233). The
cuts of ``scn_vec_dwconv``, ``scn_vec_job``, ``scn_vec_gelu``,
``scn_vec_func``, ``scn_vec_softmax``, ``scn_vec_layernorm`` and
``scn_vec_norm`` take the same step and have not been tried, so
``scn_vector`` has not been built with its abstracts. No layout of a vector
build has been run.

At ``LANES 32`` the ``vector``, ``vector_dwconv`` and ``vec_func`` unit
tests pass (``JOBS=2 scripts/run_tests.sh vector vector_dwconv vec_func``),
and ``make lint`` and ``make elab`` pass. So do the top-level cases
``vec_elementwise``, ``vec_dwconv_mx_gelu``, ``vec_layernorm`` and
``attn_seq32_d64_mxfp8`` (``JOBS=2 scripts/run_tests.sh <cases>``).
``scn_vector`` at ``LANES 8`` and
16 elaborates with slang without a warning, and every build of the table
was read by the flow's slang frontend at its entry. The builds at eight
lanes have not been simulated.

6.4 Abstract cuts
-----------------

An abstract is cut by ``scripts/flow.sh macro <build>``. The command
synthesizes the build and runs the floorplan, pin placement, global
placement and design repair steps, and the flow's ``generate_abstract``
step then writes the LEF view and the WC and BC Liberty models from the
repaired placement. The cut places the build without the timing- and
routability-driven passes, and it removes the placement afterwards, so
that a layout of the build places it again with the flow's own settings.
An abstract that is newer than its netlist and than the abstracts that it
takes is kept by the next command.

A build that takes abstracts has its macros placed by
``syn/macro_place.tcl``, in rows centred in the core, and the flow's macro
placer then finds none left to place. The macro placer clusters the
netlist by repeated partitioning around the macros, and on
``scn_cmd_decode`` it was still partitioning around its one
``scn_cmd_geom`` macro after 13 minutes. With the script the whole macro
placement step took 7 s. The same builds take their power grid from ``syn/pdn.tcl``, which is
the platform grid with its macro grids limited to the RAM macros. An
abstract carries its supply pins on M6, which the platform's macro grid
(M4 to M5) cannot reach, and the step failed with PDN-0233. The core grid
is therefore cut around each abstract, and its supply pins are joined to
the supply nets only logically, so a layout of a build that takes
abstracts would leave them unpowered. ``scn_stg_slots`` has 8,472 pins,
and at 30% utilization its die edge held 6,412 pin positions (PPL-0024),
so it is built at 15%.

The first cuts of this revision were made from pin placement, without
global placement and repair. Their models time every high-fanout net of
the build unbuffered, with placement wire loads. In the quantizer the
pipeline advance from ``scn_quant_wb`` reached ``scn_quant_prescale`` with
4,070 ps of slew, and the prescale model gave it 10,785.7 ps of setup
time. The cut was then moved to the repaired placement. The cuts are
listed in the following table, with the wall time of the flow steps of
each build (synthesis included) from its step logs, on a machine shared
with other builds at a load of 3 to 11. Cells are those of the build's
own synthesis, with an abstract counted as one cell, and the slack is the
worst setup slack of its ``unit`` run.

======================== ========================== ========= ======= ===== =========
Build                    Abstracts                  Cells     Slack   Cut   Time (s)
                                                              (ps)
======================== ========================== ========= ======= ===== =========
``scn_cmd_geom``         --                         28,591    597.7   (r)   231
``scn_cmd_decode``       ``scn_cmd_geom``           45,374    692.7   (r)   622
``scn_cmd_tile_gen``     --                         25,725    636.6   (r)   314
``scn_dma_rd``           --                         47,820    620.4   (r)   303
``scn_dma_wr``           --                         41,646    686.3   (r)   398
``scn_stg_wave``         --                         40,528    347.0   (t)   508
``scn_stg_conv_rows``    --                         27,648    603.1   (t)   315
``scn_stg_scale_gather`` --                         10,697    562.3   (t)   153
``scn_stg_walkers``      ``scn_stg_conv_rows``,     37,497    403.1   (r)   636
                         ``scn_stg_scale_gather``
``scn_stg_slots``        --                         13,422    418.1   (r)   330
``scn_vec_fmul``         --                         5,896     522.1   (t)   106
``scn_quant_prescale``   34 ``scn_vec_fmul``        16,963    919.1   (r)   749
``scn_quant_lane``       --                         1,296     769.0   (r)   59
``scn_quant_wb``         --                         18,948    1,150.7 (r)   275
``scn_pe_group``         --                         --        --      --    --
======================== ========================== ========= ======= ===== =========

The commands were ``BUILD=build/syn NUM_CORES=1 scripts/flow.sh macro
<build>`` and the ``unit`` runs below, which cut the abstracts of a unit
first, and ``scripts/flow.sh unit <build>`` for the slack. (r) Cut from
the repaired placement by the present ``scripts/flow.sh``. (p) Cut from
pin placement. (t) Cut from the repaired placement with the timing- and
routability-driven passes still on, which took 192 s of the 508 s of
``scn_stg_wave``. The slowest steps of the present cut are the two global
placements of a build with macros (296 s and 276 s of the 749 s of
``scn_quant_prescale``, with its 34 macros). The first cut of
``scn_stg_slots`` failed in pin placement at 30% utilization, and the cut
at 15% went through. A cut of ``scn_quant_prescale`` with the timing- and
routability-driven passes on was stopped after 9 minutes of global
placement around its 34 macros, which is why the cut now places without
them. ``scn_pe_group`` was not cut in this revision.

The units with their abstracts are listed in the following table. The
slack is the worst slack at the slow (setup) and fast (hold) corner after
synthesis with ideal clocks, from ``syn/timing.tcl``, which leaves the
reset input of an abstract out as it leaves out the reset pins of flops.
Hold is not repaired at this point.

======================== ========= ======= ============ ============ =========
Unit                     Cells     Flops   Setup (ps)   Hold (ps)    Abstracts
======================== ========= ======= ============ ============ =========
``scn_cmd_proc``         29,961    4,485   773.9        -37.4        (r)
``scn_dma``              21,553    2,964   388.4        -12.0        (r)
``scn_dma``              21,553    2,964   330.2        -12.0        (p)
``scn_quantizer``        41,057    9,547   -250.7       -48.6        (r)
``scn_quantizer``        41,057    9,547   -10,593.2    -48.6        (p)
``scn_operand_stager``   32,917    5,895   -1,322.8     -19.2        (r)
``scn_mac_array``        --        --      --           --           --
======================== ========= ======= ============ ============ =========

Each figure comes from ``BUILD=build/syn NUM_CORES=1 scripts/flow.sh unit
<unit>`` with the abstracts marked as in the table above. The worst setup
path of the command processor runs from the port ``host_all_ctx_cfg`` to a
tail pointer of the fetch stage, and that of the DMA engine from
``m_axi_arready`` through the issue stage into ``scn_dma_wr``. The worst
hold paths end at a RAM write-data pin and at an arbiter mask flop.

The quantizer fails 2.5 ns on its pipeline advance. The ready flop of
``scn_quant_wb`` reaches its output ``wb_quant_ready_s27`` after 493.9 ps,
and the prescale model needs the advance 2,206.7 ps ahead of the clock at
``prescale_enable``, where it gates the stage registers and the 34
multipliers of the prescale build across its die. Synthesized whole
(``WHOLE=1``) the same path met 2.5 ns with 855.5 ps, because synthesis
alone sees no wires and no buffer tree. The advance is decoded from two
write-back flops (``run_q`` and ``skid_valid_q``) and enables every stage
of the unit, so the path has to be shortened in the RTL before the unit
can meet the clock when it is laid out in parts.
The stager fails on a path through three abstracts, from the command
register of ``scn_stg_slots`` (859.7 ps to its output) through
``cur_data_ready`` of ``scn_stg_wave`` (911.0 ps) and ``cancel`` of
``scn_stg_slots`` (417.6 ps) into ``scn_stg_walkers``, whose model needs
``cancel`` 1,584.6 ps ahead of the clock. Synthesized whole, the stager met
2.5 ns with 185.5 ps. The array was not run in this revision.

7. Whole design
===============

7.1 Size
--------

The array holds 1,024 PEs in 128 groups of eight. The PE figures and the
totals that follow from them are listed in the following table, with the
whole design of section 7.2.

============================== ============ =========== ==========================================
Item                           Cells        Flops       Measured by
============================== ============ =========== ==========================================
``scn_pe_group``, one instance 85,577       6,887       ``scripts/flow.sh unit scn_pe_group``
PE groups of the array (128)   10,953,856   881,536     the row above times 128
``scn_pe`` of the previous     22,449       2,029       ``scripts/flow.sh unit scn_pe``
revision, one instance
PEs of that revision (1,024)   22,987,776   2,077,696   the row above times 1,024
``scn_mac_array`` at 4 rows    28,557       6,043       ``synth`` with ``SCN_ABSTRACTS=scn_pe``
with 128 PE macros                                      and ``SCN_PARAMS="ROWS 4"`` (section 4)
``scn_npu_top``, each PE       3,673,237    457,932     ``scripts/flow.sh synth`` (section 7.2)
group one cell
============================== ============ =========== ==========================================

At 22,449 cells per PE the array alone was about 23 million cells, and at
10,697 per PE it is about 11 million, still over 180 times the 60,000 cells
that take about 18 GB to lay out on ASAP7. The flat design can therefore be
neither timed nor laid out on this machine, and the top is synthesized and
timed with the PE group as an abstract (section 1). The cells of a group
cover 10,548 um2, so the 128 groups hold 1.35 mm2 of cells, against 2.84 mm2
for the 1,024 unshared PEs (2,775 um2 each). The abstract of the unshared PE
was 98 by 98 um, at the 30% utilization of unit builds, and the abstract of
the group has not been cut.

7.2 Synthesis run
-----------------

``make synth`` (``scripts/flow.sh synth``) ran to a written netlist of
``scn_npu_top`` at full size, with the PE group taken as its abstract, cut
from the group after pin placement because the group has no clean layout
yet. The run read this revision before the restore buffer fix of the stager,
the lane parameter of the vector unit, the depth parameter of the stager
(these three keep the shipped logic, and the first was not proved
equivalent at 32 columns, verification document, section 2.6) and the fix
of DR-18, which sends the PV results of the attention epilogue down the
delay line of the S path (384 more flops in the vector unit), and after the vector
unit's fixed-point redesign, the work-conserving scheduler, the addressed
read port of the fault unit and the shared geometry multiplier of the
command processor. Its steps are listed in the following table, as wall time
on a machine shared with one unit layout and simulation builds.

============================== ============ ============
Step                           Wall time    Peak memory
============================== ============ ============
Abstract of the PE group       about 6 min  1.0 GB
Yosys frontend                 14 s         0.4 GB
Yosys synthesis                50 min 45 s  4.0 GB
Database                       2 min 14 s   9.3 GB
Timing (``syn/timing.tcl``)    8 min 10 s   18.2 GB
============================== ============ ============

The first timing run was ended by hand after 24 s, to keep it from meeting a
detailed router of 10 GB on the 23 GB machine, and the step was run again
alone with the flow's ``run`` target and ``RUN_SCRIPT=syn/timing.tcl``, as
``scripts/flow.sh`` calls it. The netlist holds 3,673,237 cells, counting
each of the 128 PE groups and 179 RAM macros as one, and 457,932 registers
as the timer counts them, and covers 2,342,621 um² of cells and macros, of
which 1,350,000 um² are the PE groups. The worst setup slack at the slow
corner is 230.5 ps, so the design meets 2.5 ns. The worst hold slack before
clock tree synthesis is -51.9 ps, on the path into the macro of the vector
unit's description line that the unit build also shows (section 4.2), and
hold is repaired after clock tree synthesis. The 20 worst endpoints all lie
in the output buffer of ``scn_vec_norm`` and start at ``u_job/dwconv_q``,
the path of the vector unit's own build, across the 192-pin scale byte net of
the 32 MX converters. The worst path into each unit is listed in the
following table.

==================== ========== ======================================================
Endpoints in         Slack (ps) Start of the worst path
==================== ========== ======================================================
``u_cmd_proc``       602.1      ``u_cmd_proc/u_decode/u_geom/carry``
``u_ctx_sched``      357.0      ``u_ctx_sched/credit_q``
``u_dma``            235.7      input ``m_axi_arready``
``u_fault_ctr``      1,663.2    ``u_fault_ctr/g_count[0].u_stall_cycles.low_q``
``u_host_if``        1,224.0    ``u_host_if/u_axi.axi_reg_wr_addr``
``u_mac_array``      1,020.4    ``u_quantizer/u_wb/skid_valid_q``
``u_operand_stager`` 282.1      ``u_operand_stager/u_slots/pend_ptr_q``
``u_quantizer``      479.4      ``u_vector/u_job/u_dwconv.u_read/issue_ptr_q``
``u_spad``           282.1      ``u_vector/u_attn/u_load/used_q``
``u_vector``         230.5      ``u_vector/u_job/dwconv_q``
==================== ========== ======================================================

Four of the worst paths cross a unit boundary (quantizer to array, vector
unit to quantizer, vector unit to scratchpad through the bank arbitration,
and the memory port into the DMA engine), and each meets 2.5 ns. The path
into the scratchpad starts at the attention loader of the vector unit and
runs through the combinational grant of the bank arbitration, which a unit
build times only against its port budget (known issues, "Paths between
units").

The previous run, on the previous revision with the vector unit before its
redesign, wrote 4,676,649 cells and missed 2.5 ns by 723.8 ps on the GELU
stage advance of the old vector unit, which drove 922 pins from one buffer.
The reset synchronizer drives its whole reset tree through one unbuffered
net before placement, so ``syn/timing.tcl`` disables the timing of the
synchronizer and leaves the asynchronous set and reset pins out of its
endpoints.

8. Arrays over 4,096 bits
=========================

The ASAP7 flow refuses an inferred memory of more than 4,096 bits, and a
register bank of that size costs more area and hold repair than a macro.
Every array over 4,096 bits therefore sits in ``scn_sram_sp``, which maps it
to single-port ``fakeram7`` macros with no write mask, or is named below
with the reason why it stays in flops.

The arrays were listed by ``scripts/arrays.sh``. It reads the design with
``read_slang`` as ``scripts/elab.sh`` does (the PE group as a black box and
``SCN_ASAP7`` undefined, so each wrapper keeps its behavioral array), runs
``proc``, ``opt_clean`` and ``memory -nomap`` followed by ``stat -width``,
and dumps every memory and flop cell. Memories are listed by cell. Flops are
summed by the register that they drive, with the element index of an
unpacked array dropped, so an array of registers counts as one. The run of
this revision took 100 s and 3.4 GB. Every memory over 4,096 bits that it
found is the array of an ``scn_sram_sp`` instance. They are listed in the
following table, one line for a set of equal instances.

================================================== ============= ============ ==============================
Instance                                           Words × width Bits         ASAP7 macros
================================================== ============= ============ ==============================
``u_spad.g_bank[*].u_bank.u_ram``                  2048 × 128    32 × 262,144 four ``fakeram7_2048x39`` each
``u_cmd_proc.u_desc_ram``                          64 × 512      32,768       two ``fakeram7_64x256``
``u_mac_array.u_drain.u_row_ram``                  16 × 2048     32,768       eight ``fakeram7_64x256``
``u_dma.u_wr.g_buffer[*].u_buffer``                16 × 512      4 × 8,192    two ``fakeram7_64x256`` each
``u_quantizer.u_row_delay.g_bank[*].u_ram``        10 × 1426     2 × 14,260   six ``fakeram7_64x256`` each
``u_quantizer.u_prescale.u_value_delay.g_bank[*]`` 6 × 1024      2 × 6,144    four ``fakeram7_64x256`` each
``u_vector.u_norm.u_layernorm.u_d_delay``          116 × 128     14,848       one ``fakeram7_256x256``
``u_vector.u_norm.u_softmax.u_e_delay``            92 × 128      11,776       one ``fakeram7_256x256``
``u_vector.u_norm.u_layernorm.u_x_delay``          67 × 128      8,576        one ``fakeram7_256x256``
``u_vector.u_job.u_dwconv.u_mac.g_part[*].u_sums`` 8 × 1024      2 × 8,192    four ``fakeram7_64x256`` each
``u_vector.u_func.g_lane[*].u_gelu.u_x_delay_3``   149 × 32      4 × 4,768    one ``fakeram7_256x256`` each
``u_vector.u_attn.u_e_delay``                      36 × 128      4,608        one ``fakeram7_64x256``
``u_vector.u_attn.u_rescaled_delay``               34 × 128      4,352        one ``fakeram7_64x256``
================================================== ============= ============ ==============================

Three registers of more than 4,096 bits remain in flops. They are listed in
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
       each stage reads the fields of its own record and writes the next
       one in the same cycle, so no record is ever addressed. The largest
       part is the descriptor carried along, 7 × 512 bits, and a delay
       line for it would hold 3,584 bits, which the wrapper keeps in flops
       by its own threshold.
   * - ``u_operand_stager.u_walkers.u_conv_rows.entry_q``, the window
       origins of the two im2col slots, 2 × 32 × 72
     - 4,608
     - Read in every cycle by the four walker lanes at rows of their own and
       by the scale gatherer at eight rows at once. A single-port RAM serves
       one row per cycle, so the table would need a copy per reader. The
       table of one slot holds 2,304 bits.
   * - ``u_vector.meta_q``, the stage descriptions of the vector unit
     - 4,698
     - Listed before the vector unit's changes of section 4.2, which put
       its six delay lines and the block descriptions of its epilogue rows
       behind ``scn_vec_delay_ram`` and leave 14 bits per stage in flops.
       The listing was not run again after them.

The quantizer's two delay lines use 10 and 6 of the 64 words of their 20
``fakeram7_64x256`` macros. These cover about 31,100 um² (33.25 by 46.8 um
each, from the macro's LEF view), while the 28,520 flops that they replace
come to about 8,300 um² as ``DFFHQNx1_ASAP7_75t_R`` cells (0.2916 um² each)
before their enable multiplexers. The port bundle ``host_all_ctx_cfg``
(4,208 bits) is not an array but the eight context register sets of
``scn_host_if_ctx``, which every unit reads in parallel.

8.1 Drain buffer
----------------

The drain buffer of the array holds one output block of 32 rows of 32 FP32
values, which the shadow chain writes one row per cycle while the epilogue
and save outputs take rows as their ready allows. It now sits in one
``scn_sram_sp`` of 16 words of 2,048 bits, each word an even row and the
odd row after it, so a chain pass writes the RAM in every other cycle and
a read fits in between. The stored rows, the ports and the cycle of every
output row are those of the flop buffer before it.

A row is read from one of three places, so no output waits on the RAM
latency. The two pairs at the read position sit in two slots of 2,048
bits, one for each pair parity. A pair enters its slot from the chain as it
completes when the slot is free, and otherwise waits in the RAM until the
reader leaves the pair two places before it. A pair fetched from the RAM is
read from the RAM output in the cycle that it arrives, and the even row of a
pair not yet complete comes from its staging register. A pair that missed
its slot is fetched in the first cycle without a chain write after its slot
frees, which is at most one cycle late, and the reader needs it two rows
after the slot frees at the earliest. The checker asserts that a row outside
the slots is the even row that the chain completes in that cycle.

The buffer holds 6,144 bits of flops besides its output register (staging
register and slots) in place of 32,768, and the 32-way row multiplexer has
become a three-way one. The eight ``fakeram7_64x256`` macros use 16 of their
64 words and cover about 12,450 um², against about 9,550 um² for the
32,768 flops before their multiplexers. In the array of the layout build
(``ROWS 4``, ``COLS 4``) the RAM holds 1,024 bits and the wrapper keeps it
in flops.

The new buffer was compared cycle by cycle with the flop version of the
previous revision in a scratch testbench that drives both with random
boundaries, block descriptions, restores and output readies (200,000 cycles
each at 32, 8, 6 and 4 rows, no difference in any output). The testbench was
not kept, because it needs the old module as a second version of the unit.
The ``mac_array`` unit test passes with the new buffer, and so do the
top-level cases ``gemm_single_tile_store``, ``mxfp4_square_64``,
``utilization_mxfp4_256`` (87.37%, 32,768 array cycles in 37,505), every
``conv_*`` case and every ``preempt_*`` case but
``preempt_restore_cost_dr2``, which is a known failure and costs the same
194 cycles as before (``scripts/run_tests.sh`` with these cases).
