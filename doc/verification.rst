=====================================
Scioto-NPU Verification Flow
=====================================

1. Overview
===========

Every check of the design is started from the Makefile in the repository
root. The test command is ``make check``, which runs six stages side by
side and continues past a failing stage so that one run reports all of
them. The CI entry ``.ci/run`` sets up Python for the reference model and
then runs the same command.

The stages are listed in the following table.

============ ============================ =============================================
Target       Script                       Checks
============ ============================ =============================================
``lint``     ``scripts/lint.sh``          Verible format, Verilator ``-Wall`` and slang
                                          on every shipped build
``test``     ``scripts/run_tests.sh``     Self-checking unit and top-level tests
``elab``     ``scripts/elab.sh``          Yosys elaboration of every shipped build
``formal``   ``scripts/formal.sh``        SymbiYosys proofs
``mutants``  ``scripts/mutants_run.sh``   One-line RTL faults from the mutant table
``coverage`` ``scripts/coverage.sh``      Line and branch coverage of ``rtl/``, cover
                                          points of the top-level cases
``check``    ``scripts/check.sh``         All six stages above
============ ============================ =============================================

Each stage prints one closing line ``N passed, N failed`` and exits non-zero
when anything failed. ``make check`` prints the log of every stage with its
wall time and ends with the same line summed over the stages. A stage that
cannot run, or that exits with an error without printing its counts, adds
one failure. Build products go to ``build/``, which is never committed.

2. Unit tests
=============

2.1 Layout
----------

A unit test is a directory ``dv/unit/<test>/``. It contains a file list
``tb.f`` and a top module ``tb_<test>`` in ``tb_<test>.sv``. The file list is
read by Verilator and slang from the repository root, so its paths are
relative to the root. It normally starts with the two common lists:

.. code-block:: text

   -f rtl/common/common.f
   -f rtl/common/common_chk.f
   -f rtl/<unit>/<unit>.f
   dv/unit/<test>/tb_<test>.sv

``common.f`` holds ``scn_pkg`` and the common RTL. ``common_chk.f`` holds the
common checkers and ``scn_common_binds.sv``, which binds them to every
instance of the common blocks in the design under test. A unit keeps its own
checkers in a separate list, so that synthesis file lists never contain
assertions.

2.2 Rules
---------

A test follows the rules in the following table.

================= ==============================================================
Item              Rule
================= ==============================================================
Pass              The last line printed is exactly ``TEST <test> PASS``
Fail              ``TEST <test> FAIL: <reason>`` is printed, then ``$fatal``
Watchdog          A cycle limit that fails the test when it expires
Seed              ``+seed=<n>`` seeds every random process, default 1
Initial state     Built with ``--x-initial unique --x-assign unique`` and run
                  with ``+verilator+rand+reset+2`` and ``+verilator+seed+<n>``
Expected values   From a scoreboard, reference model or independent
                  implementation in the testbench, never from the design
Stimulus          Random on fixed seeds, with backpressure on every ready
Reset             Asserted in mid-traffic away from the clock edge, with an
                  access offered during reset and in the first cycle after it
Goals             The test fails when its stimulus did not reach the states
                  it claims to cover (full, stalled, reset under traffic)
================= ==============================================================

A concurrent assertion that fails stops the simulation with an error, which
counts as a failed test because no PASS line is printed.

2.3 Running
-----------

``make test`` builds and runs every ``dv/unit/*/`` directory in parallel, one
job per core. ``make test TESTS="<test> ..."`` runs a subset. Each test is
built in ``build/unit/<test>/`` with Verilator ``--binary --timing --assert``
and runs with a fixed seed (``SEED``, default 1). Warnings do not stop a
testbench build, but the shipped RTL is held to ``-Wall`` by ``make lint``.
When ccache is installed, the unit builds compile through it, with the
cache in ``build/ccache``. ``COVERAGE=unit`` builds the unit tests with
``--coverage-line`` and leaves the top build as it is.

Each unit result carries a stamp in ``build/unit/<test>/stamp``, a hash of
every file under ``rtl/``, ``dv/`` and ``scripts/``, the seed, the time-out
and the unit build options. The mutant and coverage stages take a result
over only when its stamp equals that of their own tree and options
(``scripts/run_tests.sh --stamp``).

Every run starts from its own random initial state. The stimulus seed
``+seed=<n>`` is ``SEED`` unless the ``runs.txt`` line gives its own, and the
initial-state seed ``+verilator+seed+<n>`` equals the stimulus seed unless the
line gives its own. Both seeds are printed on the first line of the run's
log, so a failing run can be repeated alone. ``SEED`` must be a positive
integer, because Verilator draws a fresh seed from the system for zero.

The top-level testbench drives ``rst_n`` high at time zero and low 0.1 ns
later, so that the asynchronous resets see a falling edge. The reset
synchronizer of the top is forced high for the first 0.05 ns, because a
synchronized reset that starts low at random has no falling edge, and the
flops below it would then take their reset only at the first clock edge.
With ``SEED`` 2 that made the reset checks of the host port fail in the
first cycle of ``sched_work_conserving``, ``gemm_single_tile_store`` and
``attn_wb_stall``, which pass with ``SEED`` 2 since
(``SEED=2 scripts/run_tests.sh`` with these cases). With ``SEED`` 3 these
three and ``reset_ctx_vec_rows``, ``fault_isolation`` and
``preempt_long_mxfp4`` pass as well.

Each test is classified as in the following table.

============ ===================================================================
Result       Condition
============ ===================================================================
PASS         Exit code 0, the PASS line present and no FAIL line
FAIL         A FAIL line, a non-zero exit code, no PASS line, or a wall-clock
             timeout (``TEST_TIMEOUT``, default 3,600 s)
NOBUILD      Verilator or the C++ build failed, counted as FAIL
KNOWN-FAIL   A failing test listed in ``dv/known_failing.txt``
============ ===================================================================

``dv/known_failing.txt`` holds one test per line, the name followed by the
reason. A listed test is still run and reported, but does not fail the
target. A listed test that passes is reported so that its line can be
removed.

2.4 Top-level tests
-------------------

Top-level cases share one simulation binary built from ``dv/tb/tb_top.f``
with the top module ``tb_top`` (``TOP_TB_F`` and ``TOP_MODULE``). The cases to
run are named in ``TOP_TESTS``, and each runs as ``+case=<name>`` and prints
``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>``. Their results are
reported together with the unit tests. Every case runs with
``+verilator+seed+<SEED>``.

The top is built once per run, beside the unit tests, because its Verilator
pass runs on one thread for several minutes. Its C++ is compiled with
``TOP_OPT`` (default ``OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1``) and with
``--threads TOP_THREADS`` when that is above 1 (default 1). Cases then run
``JOBS / TOP_THREADS`` at a time, so threads and cases together never exceed
``JOBS``. Long cases start first. The length of a case is its wall time in
the previous run (``build/top/seconds/<case>``), or else its time in
``dv/tests/case_seconds.txt``, which holds the times of one whole run so
that a fresh clone also starts ``share_weighted_1124`` first. A case known
to neither goes ahead of all others, largest generated input first. The top
build and the cases after it are the longest path of a run, so the unit
builds beside them run at ``nice`` 19 (``BUILD_NICE``). Simulations keep
normal priority, because their time-out is wall-clock, and the cases start
as soon as the top is built, even while unit tests still run.

2.5 Simulation speed
--------------------

The full-size top holds 1,024 instances of ``scn_pe``. Verilator 5.052
emits the code of every instance on its own, because module ports are
replaced by the nets they connect to, and the data-flow graph pass and the
inlined functions give each instance temporaries of its own. Built that way
the array is about 10 MB of machine code, all of it run in every cycle, and
a ``perf`` profile of ``mxfp4_square_64`` put 73% of the time in the
per-instance PE code. The simulation was bound by instruction fetch from
memory.

The top build therefore makes the copies identical and lets the linker fold
them into one:

* the ports of ``scn_pe`` and of the span path ``scn_block_acc_path`` are
  kept (``public`` in ``dv/tb/tb_top.vlt``), so the PE and path code reads
  members of its own instance instead of its neighbours' nets,
* Verilator's data-flow graph pass is off (``-fno-dfg``),
* the C++ is compiled with ``-ffunction-sections`` and linked by gold with
  ``--icf=all``,
* the PE and span path checkers (``scn_pe_chk``, ``scn_block_acc_chk`` and
  ``scn_block_acc_path_chk``, listed in ``rtl/mac_array/pe_chk.f``) are left
  out of the top build, because each
  assertion message holds its instance's name. They run in the unit tests
  ``block_acc`` and ``mac_array``, and in a top build of their own outside
  CI (below). Every other checker stays in.

The 1,024 copies of the PE's main function then share one address, and the
text of the binary falls from 29 MB to 6.5 MB. The C++ of the array is still
compiled once per instance, so the build time does not change.

The measurements are listed in the following table. Each is one run of
``mxfp4_square_64`` (2,400 cycles) alone on a binary built with the options
of ``make test`` and the change shown.

============================== ======================= ========== =================
Build                          Host                    Run time   Cycles per second
============================== ======================= ========== =================
``-O0``                        quiet, earlier RTL      about 24 s about 100
``-O1``, copies apart          load average about 1    20.5 s     117
``-O1``, copies folded         load average about 10   1.6 s      1,460
============================== ======================= ========== =================

The folded build is 12.5 times faster than the ``-O1`` build before it and
about 14 times faster than the ``-O0`` build, so the required ten times is
met. ``--threads`` was not measured, because cases already run one per core.

``make pe-chk`` builds the top once more from ``dv/tb/tb_top_pe_chk.f``,
which adds ``rtl/mac_array/pe_chk.f`` to ``dv/tb/tb_top.f``, in
``build/pe_chk/``, and runs the cases named in ``PE_CHK_CASES`` (default
``gemm_single_tile_store``) with ``scripts/run_tests.sh``. It stays outside
CI, because a second top build costs about 11 minutes of CPU beside a CI
run whose test stage is already its longest path. The last run is listed in
the following table. It was made with ``/usr/bin/time -v make pe-chk
JOBS=2`` on this revision, on a machine shared with layout runs at a load
average of 7 to 10. The build held ``scn_pe_chk`` and ``scn_block_acc_chk``
on each of the 1,024 PEs and ``scn_block_acc_path_chk`` on each of the 128
span paths, as counted in the symbol table of the generated model.

========================== ========================================================
Measure                    Figure
========================== ========================================================
Result                     ``gemm_single_tile_store`` passed, no assertion failed
Wall time, build and case  6 min 59 s
CPU time                   670 s user, 17 s system
Peak memory                2.6 GB resident in the largest single process (the
                           Verilator pass)
Case alone                 3 us simulated, 3.3 s of wall time
========================== ========================================================

Earlier attempts are kept here because they explain the choice. Building
``scn_pe`` once as a Verilator library (``--hierarchical`` with a
``hier_block``) shares its code as well, but each instance then calls the
library through a DPI wrapper three times a cycle, and the wrapper treats the
registered PE outputs as combinational, so the speed did not improve (120
cycles per second). With ``--hierarchical`` the ``bind`` of ``scn_pe_chk``
also lands on the wrapper module, where its internal nets do not exist and
become undriven implicit nets, which gave a false failure after reset. Making
only the PE ports public, without turning off the data-flow graph pass, left
the copies apart.

2.6 Layout sizes
----------------

Units past 40,000 cells are laid out at the reduced parameters of
``scripts/flow.sh`` (implementation document, section 1). Two of those sizes
change more than the number of lanes or contexts, because they also halve
a buffer depth, so the unit tests of the DMA engine and of the operand
stager run once more at them. Each is a test of its own, listed in the
following table. Its directory holds a file list that adds the unit test's
own list to a top module of a few lines, which sets the parameters of the
unit's testbench. The testbench passes them to the unit and derives its
tile sizes, context numbers, tag caps and skew span from them, so its
expected values come from the same models as at full size.

========================= ================================== ======================================
Test                      Parameters                         Runs
========================= ================================== ======================================
``dma_layout``            ``scn_dma`` with ``NUM_CTX`` 2,    ``basic``, ``window``, ``buserr``,
                          ``RD_TAGS`` 4, ``WR_TAGS`` 2 and   ``stop``, ``tbkt``, ``lpcap`` and
                          ``RESP_DEPTH`` 4 (the entries of   ``reset``, then ``basic``, ``stop`` and
                          ``scn_dma``, ``scn_dma_rd`` and    ``reset`` from other initial states
                          ``scn_dma_wr``)
``operand_stager_layout`` ``scn_operand_stager`` with        the four runs of ``operand_stager``
                          ``Rows`` 8, ``Cols`` 4 and         (two seeds, the GEMM and CONV rate
                          ``KnDepth`` 4 (the entries of      runs)
                          ``scn_operand_stager`` and
                          ``scn_stg_wave``)
========================= ================================== ======================================

The ``dma`` scenarios ``fetch_fault`` and ``buserr_both`` need five
contexts, so ``dma_layout`` leaves them out, and the testbench fails a
scenario that needs more contexts than the engine has. With two contexts,
the second faulting context of ``window`` and ``buserr`` and the second
busy context of ``stop`` are context 0. In ``lpcap`` the low class is
capped at two read tags and one write tag, because two read tags stay with
the high class. ``RESP_DEPTH`` and ``KnDepth`` are parameters of the
sub-modules only, so the top module of each test sets them with
``defparam`` on the instance inside the unit, and it fails when the depth
read back differs. The DMA engine and stager checkers, and the SVA twins of
the DMA proofs, take the tag, context, row and column counts of their
instance from their ``bind``.

The runs of this revision are listed in the following table. Each was made
with ``JOBS=2 scripts/run_tests.sh`` and the names shown, ``SEED`` 1.

========================= ====== =============================================
Test                      Result Note
========================= ====== =============================================
``dma_layout``            pass   10 runs, 636 jobs, the low class peaked at
                                 two reads and one write in ``lpcap``
``operand_stager_layout`` pass   4 runs, 45 restores checked in the two
                                 random runs, no bubble in the rate runs
``dma``                   pass   13 runs at the shipped size, after the
                                 testbench change
``operand_stager``        pass   4 runs at the shipped size, after the
                                 testbench change and the fix below
========================= ====== =============================================

Before the fix, ``operand_stager_layout`` failed both random runs with
``restore row 1 word 0``, and its rate runs, which restore nothing, passed.
The restore buffer of ``scn_stg_restore`` had one bank per word of a saved
row and let each of its two read lanes write every fourth word it received,
which is right only for rows of eight words (32 columns). At four columns
a row is a single word, so every row after the first came back wrong. The
buffer now places area word a in bank a mod ``Banks``, where ``Banks`` is the
number of words of a row but at least two. When a row is narrower than the
two lanes, two rows share an address, and the pass selects its row with the
low bit of the row number. At 32 columns these parameters give the banks,
addresses and row of the old buffer. After the fix, the cases
``preempt_long_mxfp4``, ``preempt_during_restore``,
``preempt_alternate_short_dr2`` and ``preempt_cancel_after_restore`` also
passed on one top build, and ``make lint`` and ``make elab`` passed. An eqy
comparison of the module with the buffer before the change at 32 columns,
run by hand with one merged partition and depth 2, passed its base case,
and its induction was stopped undecided after 14 minutes, so the
equivalence is not proved. The other top-level cases were not run.

3. Checkers
===========

Assertions live in checker modules, never in the RTL. A checker for module
``scn_<unit>`` is named ``scn_<unit>_chk``, has the same ports as the checked
module (all inputs) and the same parameters, and is attached with ``bind``.
Properties use the form
``assert property (@(posedge clk) disable iff (!rst_n) ...)``. The sequence
operators ``or``, ``within`` and ``[->N]`` are not checked by Verilator and
are not used.

A reset pulse that falls between two clock edges leaves no trace in
``$past``. Checkers that relate a flag to the cycle after reset therefore keep
a flop that is set by reset and cleared by the first clock edge after it
(``reset_recent_q``).

The common checkers are listed in the following table. They are bound in
``rtl/common/scn_common_binds.sv``.

======================== =================== =================================================
Checker                  Bound to            Main properties
======================== =================== =================================================
``scn_hs_chk``           any handshake       Valid known, held until ready, payload stable
``scn_fifo_chk``         ``scn_fifo``        Count follows push and pop, flags match count,
                                             output handshake
``scn_skid_chk``         ``scn_skid``        At most two entries, ready follows occupancy,
                                             output handshake
``scn_rr_arb_chk``       ``scn_rr_arb``      One-hot grant of a requester, index matches,
                                             no repeat grant while others wait
``scn_prio_rr_arb_chk``  ``scn_prio_rr_arb`` High class wins, grant shape
``scn_sram_sp_chk``      ``scn_sram_sp``     Request known and in range, read data equals
                                             a shadow copy, data held without access
``scn_rst_sync_chk``     ``scn_rst_sync``    Output asserted with the input, release delayed
======================== =================== =================================================

4. Common blocks
================

The common blocks behave as in the following table, which gives the rules
that their tests and their users rely on.

=================== ==============================================================
Block               Behavior
=================== ==============================================================
``scn_fifo``        Any ``DEPTH`` of 1 or more, power of two or not. Flags and
                    count are registered, so a word pushed is visible one cycle
                    later. ``in_ready`` is low in reset and in the first cycle
                    after it. A full FIFO accepts again one cycle after a pop, so
                    ``DEPTH`` 1 passes one word every two cycles. Storage is
                    flops only, and more than 4,096 bits is an elaboration error.
``scn_skid``        Two entries, full throughput, registered ``in_ready``, low
                    in reset and in the first cycle after it
``scn_rr_arb``      Combinational grant for 1 to 64 requesters. The pointer moves
                    past the granted requester only when ``grant_accept`` is high.
                    Requests are not masked in reset.
``scn_prio_rr_arb`` Requesters with ``req_high`` set win over the others, with a
                    separate round-robin pointer per class
``scn_sram_sp``     Read data one cycle after ``ce``, held until the next access.
                    A write returns the old word. Accesses are dropped while
                    ``rst_n`` is low, and contents survive reset.
``scn_rst_sync``    Asynchronous assert, release after ``STAGES`` rising edges
                    (default 2)
=================== ==============================================================

With ``SCN_ASAP7`` defined, a ``scn_sram_sp`` of more than 4,096 bits is built
from ``fakeram7_2048x39`` macros placed side by side. Only 2,048 words of up to
156 bits (four macros) are supported, and any other shape is an elaboration
error. The simulation model of the macro is ``dv/models/fakeram7_2048x39.v``,
and the ``common_sram_asap7`` test runs the same checks as ``common_sram`` on
this mapping.

5. Lint and elaboration
=======================

A shipped build is one line of ``rtl/builds.txt`` giving the top module and
its file list. ``make lint`` runs ``verible-verilog-format --verify`` with the
default settings on every SystemVerilog file under ``rtl/``, then Verilator
``--lint-only -Wall`` and slang on each build. A slang warning counts as a
failure. Verilator waivers are kept in ``rtl/lint_waivers.vlt``, each under a
comment that gives its reason.

``make elab`` reads each build into Yosys with ``read_slang``, runs
``hierarchy -check`` and ``proc``, and then checks the items in the following
table.

==================== ================================================================
Check                Method
==================== ================================================================
No latch             ``select -assert-none`` on latch cells after ``proc``
No logic loop        ``check -assert`` and ``scc`` after ``flatten``
No undriven net      ``check -assert``
No multiple drivers  ``check -assert``
==================== ================================================================

``read_slang`` flattens the whole design, and 1,024 copies of the PE need
more than 17 GB in Yosys. The full build therefore reads ``scn_pe`` as a
black box, and the PE is elaborated and checked as a build of its own.
Every PE output comes from a flop, so no loop passes through a PE
instance. The two builds take about two minutes together.

Note that ``read_slang`` turns an incomplete ``always_comb`` into a mux that
feeds itself, so such a latch is reported as a logic loop. The script also
fails when any of these passes is missing from the Yosys log.

6. Mutants
==========

6.1 Rules
---------

A mutant is a deliberate one-line fault in the RTL. It is applied only to a
copy of the tree under ``build/mutants/<id>/`` and never to the shipped
sources. The mutant table ``dv/mutants/mutants.tsv`` has one row per fault
with the columns id, unit, file, line, old text, new text and test. Rows are
drawn by ``scripts/mutants_draw.sh <unit> <rows> <test>``, which takes lines
from ``rtl/<unit>/`` (packages, checkers and bind files excluded) with
``shuf`` on a fixed random stream, half of them from control logic. Each
line gets one fault from a fixed operator list: a flipped comparison
(``==``, ``!=``, ``<``, ``>``, ``>=``), a swapped logic or arithmetic
operator, a flipped constant bit, an inverted ``if`` condition or swapped
arms of ``?:``. The table is committed before any run. Lines that are
already in the table are not drawn again, later draws only add rows, and a
row leaves the table only when it does not build or its line is gone.

A surviving mutant must be killed by a stronger test or proved equivalent
with eqy, and at most two survivors may be waived, each with a reason in
``dv/mutants/waivers.tsv``.

6.2 Running
-----------

``make mutants`` runs ``scripts/mutants_run.sh``. The baseline of every
test named in the table is its result in ``build/unit/<test>/`` when that
result carries the stamp of the same tree, seed and build options (section
2.3), as it does after the test stage of ``make check``. Otherwise the test
runs on its own unchanged copy of the tree, in the same job pool as the
mutants. The report says where each baseline came from, and a row whose
baseline test fails is counted as failed. The copies compile through the
compiler cache of the tree, so a mutant compiles again only the files that
its fault changes. The
RTL keeps changing under the table, so a row is applied to the line that
holds its old text. That is the line named in the row when it still holds
the text, and otherwise the one line of the file that matches the text as a
whole. The report then gives the line found and the line it moved from. A
row whose old text is on no line is reported as removed, and one whose text
is on several other lines is reported as ambiguous. A
survivor with a proof script ``dv/mutants/eqy/<id>.eqy`` is then compared
with an unchanged copy of its module by eqy. The outcomes are listed in the
following table.

============ ========================================================= ==========
Status       Condition                                                 Counted as
============ ========================================================= ==========
killed       The test failed, its cycle watchdog included              passed
equivalent   The test passed and eqy proved the module unchanged       passed
survived     The test passed                                           failed
timeout      Wall-clock timeout, which is not a kill                   failed
nobuild      The mutant did not build, so the row must leave the table failed
removed      No line holds the old text, so the row must leave the     failed
             table
ambiguous    Several lines hold the old text, none of them the row's   failed
baseline     The named test fails on the unchanged tree                failed
============ ========================================================= ==========

6.3 Results
-----------

The following table gives the outcome of every row as measured by
``make mutants`` with ``SEED`` 1. The rows M001 to M003, M015, M025 and M027
left the table when the host interface was split and the tile generator and
the block accumulator's adder were rewritten, because their lines are gone.
M031 to M036 were drawn over the same units in their place and committed
before their run.
M016 and M018 left when ``scn_vec_add`` took the shared FP32 adder, and
M037 and M038 were drawn over the vector unit in their place. M035 left
when the span sum moved from the normalization into the PE and the
normalization into the span path that a PE group shares, and M039 was drawn
over the array unit in its place, committed before its run and run alone
(``scripts/mutants_run.sh M039``). Every row
was run again in the run of ``.ci/run`` described in section 7, with the
results below.

M009 left when the scratchpad's bank arbiters became one pairwise order
over the lanes. M040 was drawn over the scratchpad in its place
(``scripts/mutants_draw.sh spad 1 spad``), committed before its run, and
run alone (``scripts/mutants_run.sh M040``). When the stager was split into
modules, the line of M023 moved unchanged into ``scn_stg_slots``, and its
row now names that file and line. It was run again there
(``scripts/mutants_run.sh M023``) and is killed.

A baseline now passes only when its test's own result is ``PASS``. Before,
the exit code of ``run_tests.sh`` was taken, which is 0 for a test listed as
known failing, so the rows of ``ctx_sched`` counted as killed while that test
failed on the unchanged tree. Its short-quantum check runs as the test
``ctx_sched_short``. After the scheduler began to charge each tile its own
cycles, M010 to M012 were run again (``scripts/mutants_run.sh M010 M011
M012``, found at their moved lines) and are killed.

M038 moves the sequence number of an attention S row from ``seq_q - 1`` to
``seq_q + 1``. The number only indexes the 16-entry side table of S rows,
and every write and read of a row goes through the same tag, so the mutant
moves each row to another entry and changes no output. It is waived in
``dv/mutants/waivers.tsv`` as equivalent by this reasoning, which was not
proved with eqy.

M037 and M038 were run alone again after the DWCONV buffers moved into RAM
wrappers and the vector paths took one block description table
(``scripts/mutants_run.sh M037 M038``). M038's line moved from 207 to 204
with its text unchanged, and both results are those in the table. After the
PV results of the attention epilogue joined the delay line of the S path,
M038 (now at line 223, text unchanged) was run alone again and survives as
before.

===== ============== ======================== ========== ================ ==================================================
Id    Unit           Operator                 Result     Test             First failing check
===== ============== ======================== ========== ================ ==================================================
M004  fault_ctr      inverted ``if``          killed     fault_ctr        context state after enable
M005  fault_ctr      inverted ``if``          killed     fault_ctr        scrub request context and mask
M006  fault_ctr      ``&&`` to ``||``         killed     fault_ctr        context state after a fault
M007  spad           inverted ``if``          killed     spad             read data against the reference memory
M008  spad           inverted ``if``          killed     spad             scrub against a saturated bank, time bound
M010  ctx_sched      ``&`` to ``|``           killed     ctx_sched        stall pulses
M011  ctx_sched      inverted ``if``          killed     ctx_sched        checker, grant bound
M012  ctx_sched      ``&`` to ``|``           killed     ctx_sched        priority level order
M013  cmd_proc       ``<`` to ``<=``          equivalent cmd_proc         eqy proof ``M013.eqy``
M014  cmd_proc       inverted ``if``          killed     cmd_proc         context did not drain
M017  vector         inverted ``if``          killed     vector           row data against the model
M019  quantizer      inverted ``if``          killed     quantizer        packed word against the model
M020  quantizer      inverted ``if``          killed     quantizer        write-back stuck, watchdog
M021  quantizer      swapped ``?:`` arms      killed     quantizer        packed word against the model
M022  operand_stager inverted ``if``          killed     operand_stager   B column data
M023  operand_stager inverted ``if``          killed     operand_stager   checker, streaming tile lost its slot
M024  operand_stager ``==`` to ``!=``         killed     operand_stager   A row data
M026  mac_array      inverted ``if``          killed     mac_array        block description of a drained row
M028  dma            inverted ``if``          killed     dma              stored bytes against memory image
M029  dma            inverted ``if``          killed     dma              no progress, watchdog
M030  dma            ``&`` to ``|``           killed     dma              stored byte against the memory image
M031  host_if        inverted ``if``          killed     host_if          manager register read back as zero
M032  host_if        inverted ``if``          killed     host_if          DECERR on a manager-page write
M033  host_if        ``&`` to ``|``           killed     host_if          no read response
M034  cmd_proc       inverted ``if``          killed     cmd_proc         unexpected PARTITION fault
M036  mac_array      ``1'b0`` to ``1'b1``     killed     mac_array        rows never drained
M037  vector         ``&&`` to ``||``         killed     vector           checker, tile read dropped before its grant
M038  vector         ``-`` to ``+``           waived     vector           survived, equivalent by reasoning
M039  mac_array      inverted ``if``          killed     block_acc        checker, accumulator read while its update is
                                                                             in flight
M040  spad           inverted ``if``          killed     spad             checker, failing read returned data
===== ============== ======================== ========== ================ ==================================================

M008 survived the first run. It keeps the scrub of a bank from ageing while
lanes hold the bank, so the scrub can starve. The ``spad`` test now scrubs
one granule while nine lanes saturate one bank and fails when the scrub
takes longer than 64 rows of 17 cycles, the wait bound of any request plus
its grant. On the unchanged design it takes about 650 cycles.

M013 clamps the burst length to the ring end with ``<=`` instead of ``<``.
Both assign the same value when the two are equal, and ``M013.eqy`` proves
``scn_cmd_fetch`` unchanged with one merged partition. A variant that
changes the clamp value fails the same proof.

M030 is not equivalent. It makes the store fill stage start on a slot that
is not allocated, which after reset holds stale or random fields. It
survived while every run started from the same initial state. Each run now
starts from the initial state of its own seed, and the ``dma`` test kills
it.

Run alone, before the compiler cache and the baselines of the test stage
were used, the 30 mutants and 11 baselines took 20 minutes of wall-clock
time on 8 cores shared with other builds (51 minutes of CPU time). Nearly
all of it was the Verilator C++ build of each copy, up to 5 minutes for
``host_if``, and simulation took under two minutes in total. With the
cache a ``quantizer`` mutant builds in 16 s instead of 59 s. In the run of
section 7 the stage took 11 minutes beside the top-level cases, four rows
at a time.

7. Continuous integration
=========================

``.ci/run`` must pass with an empty ``HOME`` and no standard input. It
creates a virtual environment in ``build/venv`` from the system Python and
installs numpy, ml-dtypes, onnxruntime and onnx with pip, because the pyenv
shim on the path depends on the caller's ``HOME``. The environment is placed
first on the path. When ``ld.gold`` is missing, ``binutils-gold`` is
installed with apt-get, because the top build links with it (section 2.5),
and ccache is installed the same way for the unit and mutant builds.
``make check`` then runs. The closing line of the run is the summed
``N passed, N failed`` line of ``make check``.

``make check`` starts every stage at once, and the stages wait for each
other only as in the following table. The top build and the top-level
cases after it are the longest path, so they keep normal priority, while
lint, elaboration, formal and every unit build run at ``nice`` 19.

============ ======================================= =========================================
Stage        Starts                                  Jobs
============ ======================================= =========================================
lint         at once                                 one
elab         at once                                 one
formal       at once                                 three proofs at a time
test         at once                                 top build on ``JOBS`` cores, unit tests
                                                     ``JOBS`` at a time beside it, then
                                                     ``JOBS`` cases at a time
coverage     when the unit results and the last      takes over their counts and the cover
             top-level case of the test stage are    points of the cases
             in
mutants      when the unit results are in and the    ``JOBS / 2`` at a time, beside the cases
             top is built
============ ======================================= =========================================

The test stage builds the unit tests with ``--coverage-line``, so that
every unit test is built once per run, and the top with
``--coverage-user``, so that every case counts the cover points of section
10.2. The mutant builds compile through
the cache that the unit builds filled, and only the files that a mutant
changes are compiled again.

The last timed run on an idle machine was made on the tree before the PE
groups, the pairwise scratchpad arbiter, the cover points and the new
proofs. It took 1,524 seconds (25.4 minutes) and ended with 146 passed and
0 failed, with M038 waived. Its test stage (24.7 minutes, the top build
12.9 minutes and ``share_weighted_1124`` 11.8 minutes) was the longest,
beside lint (12.6), elaboration (10.8), formal (12.5, four proofs) and
mutants (12.3).

The last run of ``.ci/run`` was made on a clean clone of this revision
with an empty ``HOME``, beside two unit layout runs on two and three cores.
It took 848 seconds (14.1 minutes, lint 10.6, elaboration 10.1, formal 9.5,
test 11.0 and mutants 3.3 minutes, partly side by side) and ended with 192
passed and 0 failed: lint 3 of 3, elaboration 2 of 2, formal 6 of 6, 149
tests (23 unit tests, 4 model tests and 122 top-level cases), line coverage
99.3% and branch coverage 96.6%, the cover points (125 of 136 hit, 10
waived) with the drain buffer point listed as known failing, and the 30
mutant rows (28 killed, M013 equivalent, M038 waived). An earlier CI run
of this revision ended with 177 passed and 1 failed. The part of its log
that was kept shows only the cover points, and the failure is taken to be
mutant M010, whose old text was the scheduler's ready line before that line
changed, because the mutant script counts such a row as failed. The row now
holds the new line, and ``scripts/mutants_run.sh M010`` kills it.

The run of the previous revision took 1,161 seconds beside one layout run
and ended with 178 passed and 0 failed. The run before it, on the merged tree before two directed cases were moved
back onto their timing, took 1,298 seconds beside two layout runs and
ended with 177 passed and 2 failed. The failures were
``preempt_reset_before_restore``, whose high-priority tile now committed
after the last tile of the block that the case meant to interrupt, and the
cover point ``fault_window_x_fetching``, whose case no longer had a fetch
open within 32 cycles of its window fault. The descriptor check, which now
takes up to nine cycles per descriptor, moved both. The first case rings its
high-priority context one tile earlier, and the second rings a second batch
of its first context at once, and neither check changed.

An earlier run of ``.ci/run`` was made on a clean clone of the merged tree
of the previous revision, on a machine shared with other builds at a load
average of 20 to 38. It took 5,388 seconds and ended with 153 passed and 22 failed.
The failures and what followed them are listed in the following table.

=============================== ===========================================================
Failure                         Change after the run
=============================== ===========================================================
``preempt_alternate_short_dr2`` The restore bound moved into ``preempt_restore_cost_dr2``,
                                which is listed as known failing, and the case is again
                                the one that passed before
``reset_ctx_fetch_store``       A context reset with a descriptor fetch outstanding never
                                completed, because the command processor waited for a last
                                beat that the DMA engine discards for a stopped context.
                                The fetch now ends when the context stops, and the case
                                passes and hits ``ctx_reset_fetch_open`` and
                                ``ctx_reset_writes_open``
``share_weighted_1124``         Wall-clock limit on the build with the PE code unfolded;
                                the code folds again and the limit is 3,600 s
``scn_npu_top`` elaboration     A loop through one process of ``scn_vec_job`` that both
                                fed and read the MX converters; the process is split and
                                ``make elab`` passes
18 cover points                 The two context reset points among them are hit by
                                ``reset_ctx_fetch_store``, and the other 16 are listed as
                                known failing (known issues)
=============================== ===========================================================

Every other check passed in that run: lint, formal (six proofs), the 20
unit and 4 model tests, the other 87 top-level cases, line and branch
coverage, and the 30 mutant rows (28 killed, M013 equivalent, M038 waived). After the
changes above, ``make elab``, ``make lint``, the ``block_acc``,
``mac_array``, ``vector`` and ``vector_dwconv`` unit tests and the cases
``mxfp4_square_64``, ``fmt_nvfp4`` and ``utilization_mxfp4_256`` were run
and pass. After the fetch change, the ``cmd_proc`` unit test, which now
resets a context while its fetch is outstanding, passes. The 16 top-level
cases whose names begin with ``reset_`` or ``fault_`` and
``gemm_single_tile_store`` were run on one top build
(``scripts/run_tests.sh`` with their names), and all 17 pass. The whole
``.ci/run`` was not repeated, and its time on an idle machine is not known.

The restore bound then gained the late grant and the descriptor fetch waits
(interface specification, section 6.11). The nine ``preempt_*`` cases and
``share_weighted_1124`` were then run from one top build with ``JOBS=4
scripts/run_tests.sh`` and all pass. In ``preempt_restore_cost_dr2`` the
worst of the nine restores costs 194 cycles against its bound of 197, with
its grant 7 cycles late. The other eight have no late grant, and none of the
nine has a descriptor fetch wait. The unit tests, lint and the other
top-level cases were not run after this change.

8. Formal proofs
================

``make formal`` runs ``scripts/formal.sh``, which starts SymbiYosys on every
``dv/formal/*.sby`` from within ``dv/formal`` and writes its work to
``build/formal/``. ``FORMAL_JOBS`` proofs (default 3) run at a time, and
``scn_ctx_sched_bound`` starts first because it is the longest. Each proof
prints ``PASS`` or ``FAIL`` with its run time, and the script ends with
``N passed, N failed``. Only a final ``PASS`` of
SymbiYosys counts, so an undecided proof, an error or a missing tool is a
failure.

The unit RTL is read unchanged with ``read_slang``, and sizes are set by
parameter override or by tying unused input bits in the harness. SymbiYosys
takes only immediate assertions or a clocked assertion of one expression, so
each harness keeps explicit history registers, and the same properties are
written again as concurrent SVA for simulation (section 8.3). A harness
register with an initial value holds reset low in the first step. It exists
only in the proof. RAMs behind ``scn_sram_sp`` are replaced by cut points, so
their read data is free. The write-response proof also cuts the storage of
the FIFOs that carry only data (response, W and write-buffer words).

An unbounded proof is a k-induction. Its harness adds invariants that hold
in every reachable state, so that the induction step cannot start from a
state that reset never leads to. The invariants are assertions of the same
proof, or of a proof of their own when they are assumed by another one.

8.1 Results
-----------

The proofs and their measured results are listed in the following table.
Times are wall-clock on a shared, loaded host.

========================= ================= ============================== ================ ========== ====== =======
Proof                     Unit              Size                           Engine           Depth      Result Time
========================= ================= ============================== ================ ========== ====== =======
``scn_spad_partition``    ``scn_spad``      2 banks of 64 words, one lane  smtbmc yices     unbounded, pass   136 s
                                            per requester class,           k-induction      k = 8
                                            ``AGE_LIMIT`` 4
``scn_dma_window``        ``scn_dma_walk``  One context walker, full width smtbmc yices     unbounded, pass   6 s
                                                                           k-induction      k = 8
``scn_dma_rd_steer``      ``scn_dma_rd``    32 read tags, full width       smtbmc bitwuzla  unbounded, pass   271 s
                                                                           k-induction      k = 3
``scn_dma_wr_bresp``      ``scn_dma_wr``    4 of 16 write tags in use, two smtbmc yices     unbounded, pass   40 s
                                            contexts, bursts of one or two k-induction      k = 4
                                            beats
``scn_ctx_sched_inv``     ``scn_ctx_sched`` Two enabled contexts,          smtbmc yices     unbounded, pass   6 s
                          and stager model  ``QUANTUM`` 2, weight 1 to 2   k-induction      k = 6
                                            for the waiting context and 1
                                            for the other
``scn_ctx_sched_bound``   ``scn_ctx_sched`` As ``scn_ctx_sched_inv``, its  smtbmc yices     unbounded, pass   112 s
                          and stager model  invariants assumed             k-induction      k = 56
========================= ================= ============================== ================ ========== ====== =======

A bank of 64 words is the smallest that the scratchpad accepts, because a
bank must hold more than one row per granule. The times are those of one
``make formal`` run with three proofs at a time, which took 4 min 31 s (3 min
31 s of CPU) at a load average near 15. The same six proofs one at a time
took 9 min 9 s at a similar load, and the four proofs before the
write-response and induction proofs took 2 min 11 s on a quieter host.
``scn_ctx_sched_bound`` alone took 11 min 43 s in an earlier run at a load
average near 30. The two scheduler rows are those of the present harness,
run with ``sby -f`` on their two files one after the other in ``dv/formal``
at a load average near 9, and were not part of a ``make formal`` run.

The scratchpad proof of the pairwise arbiter was also run alone
(``sby -f scn_spad_partition.sby``) at a load average near 22 and took
489 s of wall time and 118 s of process time.

8.2 Properties
--------------

The properties of each proof are given in the following table, together
with the assumptions on the environment.

========================= =============================================================================
Proof                     Properties and assumptions
========================= =============================================================================
``scn_spad_partition``    At most one passing request is taken per bank and cycle. Every RAM access
                          of a bank is the row, direction and write data of a request taken in the
                          cycle before whose granule bit was set in the mask of its context at
                          arbitration, or a zero write of the scrub into a granule of the scrub mask.
                          Every such request reaches its RAM. A failing read returns zero four
                          cycles later. Masks may change in any cycle. A scrub request waits for the
                          done pulse of the previous one.
``scn_dma_window``        Every burst entering the walker queue has ``window_ok`` set exactly when
                          the AXI burst it becomes (whole beats from the aligned start) lies in a
                          window with the permission of its direction. Every burst stays in one
                          4 KiB page, has 1 to 16 beats, and its beats cover its bytes. Windows are
                          held constant, and a job starts only on an idle walker.
``scn_dma_rd_steer``      The valid tags are exactly the outstanding bursts. Every read beat is
                          steered to an outstanding tag and to the context recorded at allocation.
                          A tag is freed once, after its last beat, and its free record names that
                          context. The engine allocates only free tags with 1 to 16 beats, and the
                          memory returns exactly the allocated beats of each ID in any order, with
                          RLAST on the last beat and R held while RREADY is low.
``scn_dma_wr_bresp``      Read at the ports of ``scn_dma_wr``. A write tag turns valid only by an
                          issue and every issue makes it valid. Each free report closes exactly one
                          tag, and each closed tag has one free report, which names the context, job
                          and class of the issue. A tag closes only after its B, or without a B
                          when it was dropped before its AW while its context was stopped. AW
                          carries an open tag whose AW has not been sent, with the stream ID of its
                          issue. A B with SLVERR or DECERR is reported on the error port with its
                          job and, unless its context is stopped, as a DMA fault of that context
                          taken by the fault port in the cycle that closes its tag.
                          Every B closes its tag within 3 cycles, not counting cycles in which
                          the fault port stalls. The engine issues only to free tags and slots.
                          The memory sends one B per accepted AW, holds B while BREADY is low and
                          may send B before the burst's W beats. The scratchpad returns every
                          granted read 4 cycles later.
``scn_ctx_sched_inv``     Credits and reservations stay in their reachable ranges (every credit at
                          most two quanta, and at most one quantum for a context that held no turn
                          in this cycle or the one before, no debt beyond two tiles, at most two
                          tiles reserved), the registered level inputs and quanta match the
                          configuration, and the scheduler's outstanding grant agrees with the
                          stager model. Assumptions as for ``scn_ctx_sched_bound``.
``scn_ctx_sched_bound``   A context that keeps ``cmd_sched_tile_ready`` and ``cmd_sched_work`` high
                          is granted within 52 cycles of any cycle in which it starts to wait. The
                          other context raises and drops its tile-ready and work at will, so it can
                          keep the turn through the four cycles after each commit, hand on the turn
                          with its credit kept and start a turn with two quanta. The stager model
                          takes a granted tile into its slot one cycle after the grant, with its
                          cost of one cycle on the tile cost port in the same cycle, commits it
                          when the stream is idle, streams it for one cycle and reads free one
                          cycle after the slot empties. The owner (assigned context) is the
                          streaming or pending context. Both contexts are low priority, and there
                          are no faults or cancels.
========================= =============================================================================

The bound of 52 cycles covers one turn of the other context (at most four
one-cycle tiles, two quanta at weight 1 and ``QUANTUM`` 2, at up to eight
cycles per tile when its next tile is offered only at the end of the four
cycles after a commit), the turn change and the grant latency.
The induction step of ``scn_ctx_sched_bound`` spans 56
cycles, more than the longest wait, so every wait that could break the bound
lies inside it, started from any state that meets the invariants of
``scn_ctx_sched_inv``. Because those invariants are proved on their own, the
bound holds for a wait that begins in any cycle after reset, not only in the
first 16 cycles as the bounded check of 52 cycles did before.

The proofs leave out the following, which only simulation covers.

* ``scn_dma_wr_bresp`` uses tags 0 to 3 and contexts 0 and 1, whole bursts
  of one or two beats at address zero, and no W data. It does not prove that
  an issued burst is eventually sent or dropped, and its invariants name the
  tag table, the B skid buffer and the slot ring inside ``scn_dma_wr``, so a
  change of those names needs a change of the harness.
* Bursts are issued only with ``window_ok`` set (``burst_ready`` in
  ``scn_dma``), but that wiring, the fetch window check and the tag
  allocation of ``scn_dma`` are proved only in simulation. A bounded proof of
  the whole engine at full width reached 8 cycles in more than two minutes.
* ``scn_ctx_sched_bound`` covers two low-priority contexts with one-cycle
  tiles, constant weights and ``QUANTUM``, and no high-priority context,
  fault, clear or cancel. The context that passes turns at will has weight 1,
  so that its turns of two quanta keep the wait within the induction depth.
  The full-size bound of section 8.3 is checked only in simulation.

8.3 Assertions in simulation
----------------------------

Each property is also written as concurrent SVA in a checker bound with
``bind``. ``dv/formal/formal_chk.f`` lists the four checkers, which are added
to a simulation build after the unit file lists. The checkers keep registered
history instead of ``$past`` inside ``|=>``, which Verilator evaluated
against a different sample.

============================== ================= =================================================
Checker                        Bound to          Properties
============================== ================= =================================================
``scn_spad_formal_chk``        ``scn_spad``      As ``scn_spad_partition``, at any size
``scn_dma_formal_chk``         ``scn_dma``       AR and AW inside a window of the context named by
                                                 AxUSER with the right permission and in one page,
                                                 no ID reused while outstanding, R and B steered to
                                                 a live tag of the issuing context, read tag freed
                                                 after its last beat
``scn_dma_wr_formal_chk``      ``scn_dma_wr``    As ``scn_dma_wr_bresp`` on every tag and context
                                                 of the instance (16 and eight at full size), read
                                                 at the ports, and every B names a tag whose AW was
                                                 accepted and has no B yet
``scn_ctx_sched_formal_chk``   ``scn_ctx_sched`` Grant within ``WAIT_BOUND`` (default 7 x (2 x 15 x
                                                 256 + 2 x 256 + 64) cycles), checked only while no
                                                 high-priority context is enabled, ``QUANTUM`` is
                                                 256 and no stop, clear or cancel occurs. The
                                                 invariants of ``scn_ctx_sched_inv`` that hold at
                                                 any size: at most two tiles reserved and one tile
                                                 sent, backlog hold at most ``EMPTY_HOLD``, a grant
                                                 only with a tile outstanding, debt at most two
                                                 tiles, and, while weights, priorities and
                                                 ``QUANTUM`` are unchanged and no stop, clear or
                                                 cancel has occurred since reset, every credit at
                                                 most two quanta
============================== ================= =================================================

When two contexts share a stream ID, ``scn_dma_formal_chk`` accepts a
window of either and skips the owner checks for that burst. With the
checkers added, the ``spad``, ``dma``, ``ctx_sched`` and ``ctx_sched_short``
unit tests pass. The invariants of the proofs that name the harness's stager
model have no twin, because the unit testbenches have stand-ins of their own.

8.4 Findings
------------

The scheduler is now work-conserving (interface specification, section 6.11).
A holder that is no longer active hands on the turn and keeps its credit while
it has work, a context without work loses its credit, and credit off the turn
is cut to one quantum. ``ctx_sched`` has a case of its own for this, two
low-priority contexts of weights 2 and 1 with 64-cycle tiles at ``QUANTUM``
256, in which the testbench withholds the ready of context 0 twice while it
keeps work and once takes its work away. The testbench applies the credit rule
of the specification to the tiles it issues and expects grant runs of 3, 4, 1,
4, 16, 4, 2, 4 and 8 tiles, alternating from context 0, and the scheduler
gives exactly these. On copies of the unit with the credit dropped whenever a
holder hands on the turn, as before the change, ``scripts/run_tests.sh
ctx_sched`` fails at the fifth turn (8 tiles where 16 are expected), and
without the cut to one quantum the checker's ceiling fails first. A turn
passed at most 9 cycles after the slot freed, against the idle bound of 32.
The checker of the unit asserts that bound and the one-quantum ceiling off the
turn in every unit test and top-level case. The bound of
``scn_ctx_sched_bound`` rose from 36 to 52 cycles, and its harness dropped
``QUANTUM`` from 3 to 2, because the other context may now offer tiles at
will, keep the turn through the four cycles after each commit and start a turn
with two quanta (section 8.2).

At the top level, ``sched_kept_credit_slow_loads`` tells the two credit
rules apart (test plan, section 2.3). It was run with ``SEED`` 1 on one top
build of this revision and on a copy of the tree at the revision before
the scheduler became work-conserving, checked out under ``build/`` with
the testbench, model, cases and scripts of this revision copied over it
(``JOBS=2 scripts/run_tests.sh sched_kept_credit_slow_loads
sched_work_conserving`` in each tree). The following table gives both
runs.

================================ ======================= =======================
Figure                           This revision           Before the change
================================ ======================= =======================
``sched_kept_credit_slow_loads`` pass                    fail
Turns of context 0 above 319     5 of 15, largest 384    0 of 20, largest 256
charged cycles (5 needed)
Worst idle scheduler run with a  8 cycles                8 cycles
tile ready (limit 32)
Worst ready wait of context 0    755 cycles              755 cycles
(limit 1,024)
``sched_work_conserving`` worst  4 cycles                8 cycles
idle scheduler run (limit 32)
================================ ======================= =======================

The scheduler before the change also handed on the turn within a few cycles
when its holder had no tile ready, because its holder counted as active
only for the four cycles after a commit, so the idle bound of 32 cycles
does not separate the two rules. What changed is the credit. Before the
change context 0 lost the rest of its quantum at the end of every GEMM and
split every GEMM into two turns. In both runs the array streamed no tile
in 2,500 cycles in which a tile was ready. The scheduler was idle in 288 of
them (325 before the change), and in the rest a granted tile was on its
way to the stager or waited in its one pending slot, which the change does
not touch.

On one top build of this revision (``JOBS=2 scripts/run_tests.sh`` with the
cases named here, ``SEED`` 1) the 19 cases of the fair-sharing, isolation,
utilization, preemption, watchdog and single-tile checks and
``share_weight_change`` passed, as they did on the build before the refund
paths of section 4 of the implementation document moved.
``share_weighted_1124`` deviated by at most 0.08 points over its two windows.
The high-priority job of ``iso_hp_mxfp8_64`` and ``iso_hp_mxfp4_64`` started
422 cycles after its doorbell and completed at 104.2% and 107.7% of its
standalone latency, and the three jobs of ``iso_hp_mxfp8_64_lp_attn`` started
after 449, 501 and 354 cycles and completed at 105.0%, 106.5% and 102.3%.
``utilization_mxfp4_256`` reached 87.43%. The late grant of
``preempt_restore_cost_dr2`` fell from 7 to 3 cycles in its last switch
against a top build of the revision before, and its worst restore cost from
194 to 190 cycles.

Each tile is now charged its own array cycles once (interface
specification, section 6.11). Before, the deficit was charged one cycle for
every cycle in which the array was assigned to the context, and the
holder's next tile was granted at the commit of its current tile, before
any of that tile had been charged. A context with a quantum below one tile
then ran two tiles per turn and passed the round after, and every turn of a
context that had been switched out paid its restore wait and the start of
its first tile out of its own quantum. The reservation of section 3.1 of the
microarchitecture document removes both. The following runs show the
difference.

* ``ctx_sched_short`` (a weight-15 context with 128-cycle tiles beside a
  weight-4 context with 8-cycle tiles, ``QUANTUM`` 8) now runs one long tile
  per turn. The long-tile context passes one round in sixteen and never two
  in a row, so the other context runs at most eight tiles in a row, and the
  service per weight unit of the two stays within two long tiles. The same
  testbench against the scheduler before the change stops at its first
  check (the first turn took a tile after 128 of 120 cycles), and with that
  check and the two-tiles-in-a-row check reported instead of failing, it
  fails on the other context running twelve tiles in a row.
* Turns start only once the registered quantum is loaded, one cycle after
  reset, so a context whose work is offered in the first cycle after reset
  takes the first turn with a full quantum. Both scheduler tests check the
  first turn after every reset (it goes to the lowest ready context of its
  level, its tiles reach its quantum, and between low-priority contexts it
  takes no tile past it). Removing that gate alone is not caught, because
  the round skip then adds the zero quantum of the first cycle as an empty
  round and the turn starts one cycle later with the loaded quantum.
* The bound of ``scn_ctx_sched_bound`` rose from 30 to 36 cycles, because a
  one-cycle tile now costs one cycle of credit where it also paid its wait
  in the stager, so a turn takes more tiles. The proof harness also cut the
  chosen tile length to one bit before it was compared with ``TILE_MAX``,
  so a choice of 2 gave a tile of length 0 that streamed for two cycles.
  The length is now compared at the width of the choice.

The unit tests measure shares and the round-robin rule on the cycles in
which tiles stream, as the top-level cases do, and the budget on the cycles
in which the array is assigned. Busy counters count assigned cycles as
before.

``share_weighted_1124`` now meets the fair-sharing target (section 9). In
the same run ``preempt_alternate_short_dr2`` still fails with two saves of
context 0 where it needs six. The commit cycles of both contexts, taken with
``WAIT_TILE`` lines added to a copy of its host script, show why. Context 1
commits 15 of its 24 tiles (cycles 1,931 to 3,705) before context 0 commits
its first (cycle 3,818), because context 0 first loads its 64×2048 operands.
At ``QUANTUM`` 8 context 1 takes four 8-cycle tiles per turn, so its nine
remaining tiles give context 0 about three switches, and the two that fell in
mid-block are the two saves. Each 8-cycle tile of context 1 starts a new
output block, and its tiles commit about 113 cycles apart also while it runs
alone (cycles 2,012 to 3,705), so each waits about 105 cycles in the stager
before it starts, which the rule of section 6.11 of the interface
specification does not charge. A turn of context 1 therefore held the array
for about 450 cycles while it was charged 32. By the same measure, which was
not run, a context of 8-cycle single-tile blocks would hold the array for
about 14,000 cycles per turn of weight 4 at the default ``QUANTUM``. The
share of busy cycles stays exact, but the wait of the other contexts grows
with it.

An unbounded proof of the grant bound with ``abc pdr`` did not converge
within five minutes, so the bound is proved by k-induction with the
invariants of ``scn_ctx_sched_inv``. The write-response proof was first run
as a bounded check from reset through its ports alone. Both yices and
``abc bmc3`` stalled for minutes at the first step in which a B can arrive
(step 12, or 13 with the small sizes), so it is proved by k-induction
instead, which needs the invariants on the internal state.

9. Targets
==========

The targets of the requirements are measured by top-level cases of
``make test``. Each case prints its figure as a ``METRIC`` line and fails
when the figure misses the requirement. The figures are formed by the
testbench from the ports and from the tile commits that it observes at the
stager's boundary, never from a counter of the design (test plan section
1). The following table gives each target with its case and the figure
measured so far.

=================== ============================= ============================ ==========================================
Target              Requirement                   Case                         Measured
=================== ============================= ============================ ==========================================
Utilization         at least 80% of the cycles    ``utilization_mxfp4_256``    87.4% (32,768 array cycles of 37,490)
                    from doorbell to interrupt
Fair sharing        each of weights 1:1:2:4       ``share_weighted_1124``      0.08 points worst over 2 windows (weight 1
                    within 3 points of its share                               at 12.47% to 12.52%, weight 2 at 24.93% to
                    in every 100,000-cycle window                              25.02%, weight 4 at 49.99% to 50.08%) (1)
                    after the first
Isolation start     within 1,000 cycles of the    ``iso_hp_mxfp8_64``,         422 cycles in both cases, and 427, 502
                    doorbell                      ``iso_hp_mxfp4_64``,         and 355 cycles in the three loaded runs
                                                  ``iso_hp_mxfp8_64_lp_attn``  of ``iso_hp_mxfp8_64_lp_attn`` (1)
Isolation latency   within 125% of standalone     ``iso_hp_mxfp8_64``,         104.2% (3,607 of 3,460 cycles) and
                                                  ``iso_hp_mxfp4_64``,         107.7% (2,072 of 1,924 cycles), and
                                                  ``iso_hp_mxfp8_64_lp_attn``  104.4%, 106.6% and 104.8% (3,612, 3,687
                                                                               and 3,626 of 3,460 cycles) (1)
Token bucket        bytes per 2,048 cycles within ``tbkt_rate_window``         16.262 bytes per cycle over 17,151 cycles
                    the bounds of interface                                    at a configured 16.000, within the bounds
                    section 6.12
Low-priority tags   at most 14 reads and 4 writes ``tbkt_lp_tag_caps``         at most 14 reads and 4 writes open
                    open on the port
=================== ============================= ============================ ==========================================

The rows marked (1) were measured by ``scripts/run_tests.sh`` (the script
behind ``make test``) with ``SEED`` 1 on the design with the per-tile charge
and the registered level inputs of the scheduler, the DWCONV RAMs and the
shared block-description table, on the scheduler, isolation, preemption,
watchdog, counter, token-bucket tag, utilization, attention and vector cases.
All passed except ``preempt_alternate_short_dr2`` (5 saves of the 6
required), whose short-tile context then got 48 tiles instead of 24 and
passed on the same build with 9 saves. The utilization and tag figures came out as in the
table. The busy counters of ``counters_two_contexts`` were 100.8% and 101.4%
of the model's array cycles, and the byte counters equal to the port counts.
That build predates the FP32 save description, the token charge of
descriptor fetches and the settings cases, which the CI run of section 7
covers. The other rows were measured by one ``make test`` run of the whole
suite with ``SEED`` 1 before.

The weight-1 contexts of ``share_weighted_1124`` had got 9.85% to 13.85% and
the weight-4 context up to 53.14% (3.14 points) while the scheduler charged
every assigned cycle and granted the holder's next tile before its current
tile was charged (section 8.4). The isolation cases also print the most
low-priority reads and writes open over the whole run (32 and 16), including
the time before the high-priority context is enabled, when no cap applies.
The cap itself is checked on every cycle while it applies.

10. Coverage
============

10.1 Lines and branches
-----------------------

``make coverage`` runs ``scripts/coverage.sh``. It builds every unit test
and the top with Verilator ``--coverage-line``, which counts every statement
block and both arms of every ``if``, ``case`` item and ``?:``. Each unit run
and each top-level case writes its own counts, and ``verilator_coverage``
merges them and writes an lcov file. The script counts the lines (``DA``
records) and branches (``BRDA`` records) of files under ``rtl/`` and prints
both percentages, then ``PASS`` or ``FAIL`` for each against the required
90%. Points that were never hit are listed in
``build/coverage/missed.txt``.

Within ``make check`` the test stage builds the unit tests with
``--coverage-line`` (``COVERAGE=unit``), and the coverage stage takes over
their counts when every unit result carries the stamp of the same tree and
seed. Otherwise, as when it runs alone, the stage builds and runs the unit
tests itself in ``build/coverage/``.

By default the stage runs the unit tests only. Top-level cases named in
``COVERAGE_CASES`` (for example ``make coverage
COVERAGE_CASES="gemm_single_tile_store mxfp4_square_64"``) add a coverage
build of the full-size top, which takes about 18 minutes on an idle
8-core machine, so CI leaves them out and its line and branch figures are
those of the unit tests alone. Every unit test runs whole. A run that fails
still counts when it wrote its counts, and a run stopped by an assertion
writes none.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one per line with a
path pattern, an optional line range and the reason. An exclusion without a
reason fails the stage. The exclusions are listed in the following table.

================================== ==================================================
Excluded                           Reason
================================== ==================================================
``rtl/*/*_chk.sv``                 Checker modules are assertions bound into the
                                   design, not design logic
``rtl/common/scn_common_binds.sv`` Bind statements of the common checkers only
================================== ==================================================

10.2 Cover points
-----------------

The cover points of the test plan (section 2.7) are ``cover property``
statements of the testbench module ``tb_cover``. The top build of ``make
test`` is always built with ``--coverage-user``, which counts them and the
``cover property`` lines of the RTL checkers but adds no line or branch
counters, and every case writes its counts to
``build/top/<case>/coverage.dat``. Each case also records a stamp of the top
build, its case spec, the model and the seed (``scripts/run_tests.sh
--case-stamp <case>``).

After the line and branch figures, the coverage stage takes the counts of
every case of ``TOP_TESTS`` whose stamp is that of the current tree, runs the
other cases first with ``scripts/run_tests.sh``, and merges the counts with
``verilator_coverage --write``. It then prints one ``POINT`` line per point
with its count. A point of ``tb_cover`` is named by its label. A ``cover
property`` of an RTL checker is named by its file and line, summed over the
instances of its checker, with the number of instances that hit it. A case
stopped by an assertion writes no counts, and its name is printed.

A point without a hit fails as ``cover <point>`` unless
``dv/cover_waivers.txt`` lists it with a reason, or ``dv/known_failing.txt``
lists ``cover <point>``, which reports it as known failing. A waiver without
a reason fails the stage. When every point is hit or waived, the stage
prints ``PASS cover_points``. With ``COVERAGE_CASES`` the points of those
cases are printed but not judged, because the other cases did not run.

Within ``make check`` the coverage stage starts when the test stage has
written ``build/top/done`` after its last case, so it takes over every case.
The waivers are listed in the following table.

=========================== ========================================================
Point                       Reason
=========================== ========================================================
``resp_mem_read_exokay``,   The block issues no exclusive access (AxLOCK is 0), so
``resp_mem_write_exokay``   no memory returns EXOKAY to it
``resp_host_read_exokay``,  AXI4-Lite has no exclusive access, and the host port
``resp_host_write_exokay``  answers with OKAY, SLVERR or DECERR
``resp_host_read_slverr``   Register reads return OKAY or DECERR only (interface
                            specification, section 2.1)
=========================== ========================================================

10.3 Results
------------

The figures of the following table were measured by ``scripts/coverage.sh``
(the script behind ``make coverage``) with ``SEED`` 1, run alone, so that it
built and ran every unit test on its own coverage builds.

=================================== ================================ ======================
Measure                             Figure                           Command
=================================== ================================ ======================
Lines of ``rtl/``, unit tests       99.3% (6,861 of 6,908)           ``make coverage``
Branches of ``rtl/``, unit tests    95.2% (8,809 of 9,251)           ``make coverage``
=================================== ================================ ======================

The cover points were counted in one ``.ci/run`` of the merged tree, on a
machine shared with other builds. ``make coverage`` merged the points of 87
top-level cases (the three that failed there wrote none) and counted 108 of
136 points hit and 10 waived. Of the 18 other points,
``ctx_reset_fetch_open`` and ``ctx_reset_writes_open`` are now hit by
``reset_ctx_fetch_store`` (section 7), and the other 16 are listed in
``dv/known_failing.txt`` and in the known-issues list. The same run
measured 99.4% of lines (6,959 of 7,002) and 95.4% of branches (9,212 of
9,654) over the unit tests. The line and branch coverage of top-level cases
(``COVERAGE_CASES``, about 18 minutes of build on an idle machine) was not
run in it.

The extra cost of the cover points in CI was not measured on an idle machine. The top build
gains the 114 points of ``tb_cover`` and the ``cover property`` lines of
the checkers, the test stage gains seven short cases, and the coverage
stage now starts after the last case and merges one small file per case.

The cases added since that run for the missing points (test plan, section
2.7) ran on one top build of this tree with ``SEED`` 1, first through
``JOBS=4 scripts/run_tests.sh <cases>`` and then one by one with
``scripts/run_tests.sh --top <case>`` on the same build after their
stimulus was retimed. Their ``coverage.dat`` files hit 14 of the 18 missing
points. The points still missing are listed in the known-issues list. The merged count over every case was not taken again.

The line and branch coverage of top-level cases was measured with the
following command and ``SEED`` 1, with the reference model's Python
environment on the path and the top compiled without optimization.

.. code-block:: sh

   TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
   COVERAGE_CASES="mxfp4_square_64 mxfp4_square_out_mxfp8 gemm_single_tile_store
     dma_unaligned_8k ring_wrap_doorbell fmt_special_elements conv_nvfp4_mixed_stride
     conv_depthwise_int8 attn_seq32_d64_mxfp8 vec_dwconv_mx_int8 vec_layernorm
     fault_isolation slverr_isolation fault_decerr_burst wdog_stuck_event
     reset_mid_traffic reset_ctx_tile_dma preempt_long_mxfp4" \
     JOBS=6 make coverage

The 18 cases run every opcode (NOP, DMA_LOAD, DMA_STORE, GEMM, CONV, ATTN
and VECTOR), the window, malformed, SLVERR, DECERR and watchdog faults, saves
and restores, a block reset and a context reset. The run took 8 min 4 s of
wall time and 2.8 GB. Every unit test and all 18 cases passed, and the
merged figures are listed in the following table beside those of the unit
tests alone from the check run of the same tree. The branch count of the
run with the top build is about twice that of the unit tests alone, and
the cause was not analysed.

====================================== ================================ ===========================
Measure                                Figure                           Command
====================================== ================================ ===========================
Lines of ``rtl/``, unit tests          99.3% (7,281 of 7,331)           ``make coverage``
Branches of ``rtl/``, unit tests       95.5% (12,343 of 12,921)         ``make coverage``
Lines, unit tests and the 18 cases     99.6% (7,300 of 7,331)           the command above
Branches, unit tests and the 18 cases  96.6% (26,994 of 27,954)         the command above
Cover points of the 18 cases           52 of 136 hit, 10 waived         the command above
====================================== ================================ ===========================

An earlier attempt of the same run at ``-O1`` did not build. The C++
compile of the constructors of the per-instance code with their line
counters (``Vtb_top_vm_classes_Slow_1.cpp``) ran for 2 hours 14 minutes and
was stopped.

11. Gate-level simulation
=========================

``make gls`` runs outside CI. It checks the synthesized or laid-out netlists
of the units in two steps, the reset check of section 11.2 and the top-level
case of section 11.3, and it fails when either fails. Both use the ASAP7
cell models of the flow's platform (``platforms/asap7/verilog/stdcell``,
RVT) and the macro models of ``dv/models/``. Netlists and PDK files are
never committed.

11.1 Netlist selection
----------------------

The netlists are taken from the flow build folders named in ``GLS_BUILDS``
(``build/syn`` and ``build/syn_full`` unless set), in that order, a layout
netlist (``6_final.v``) ahead of a synthesized one (``1_2_yosys.v``) of the
same folder. A netlist is taken only when the front-end output of its
synthesis (``1_1_yosys_canonicalize.rtlil``, which the flow writes beside
it) is identical to the front-end output of the present RTL at the wanted
size. ``scripts/gls.sh`` makes that reference with ``scripts/flow.sh canon``
under ``build/gls/canon``, one Yosys front-end run of a few seconds per
unit and size, and makes it again whenever a file of ``rtl/`` or ``syn/``,
``scripts/flow.sh``, ``scripts/flist.sh`` or ``scripts/gls.sh`` is newer. The flow writes source locations relative to the clone, so a
netlist made in another clone of the same sources is taken, and one made
from other sources, other parameters or other front-end settings (defines,
the kept hierarchy of the vector unit) is refused with its path and the
reason. Settings that act after the front end, such as the clock period,
are not compared. Because the locations include line numbers, an
edit that moves lines of a unit also refuses its netlist. A layout netlist
older than the front-end output beside it belongs to an earlier synthesis
and is refused too.

The reset check wants each unit at its layout size (the reduced parameters
of ``scripts/flow.sh``, ``FULL_SIZE`` unset), and the top-level case wants
every unit at full size. The layout builds of the command processor, DMA
engine, operand stager, matrix array and quantizer take the abstracts of
their sub-modules, so their netlists hold black boxes and cannot leave reset
from X. For these units the reset check takes a synthesis of the whole unit
at the same parameters (``WHOLE=1 scripts/flow.sh unit <unit>``), and the
reference front-end output is made the same way. ``scripts/gls.sh
netlists`` prints the choice for both sizes. The fault unit, scheduler and
host interface have no reduced parameters, so one synthesis serves both
steps.

11.2 Reset from X
-----------------

``scripts/gls.sh reset`` builds one testbench per unit netlist
(``dv/gls/tb_gls_<unit>.sv``) in Icarus, with the platform's cell models
unchanged. Every flop starts at X, ``rst_n`` is asserted at time 0 for eight
cycles and released after a falling clock edge, and every input other than
``clk`` and ``rst_n`` is left open and pulled to 0
(``dv/gls/open_inputs_pull0.vh``). The check fails when any bit of a control
output is X or Z in the last cycle of reset or in any of the 16 cycles after
it, when a port width differs from the netlist's, and when a unit has no
netlist of the present RTL at its layout size. The control outputs are the
valid, ready, request, busy, interrupt and state outputs of each unit, and
the configuration registers of the host interface. Data outputs are
qualified by a valid and are not checked. Each testbench declares the port
widths of its unit's layout size. The control outputs are listed in the
following table.

====================== ================= ============================================
Unit                   Layout size       Control outputs
====================== ================= ============================================
``scn_fault_ctr``      full              ``fault_spad_scrub_valid``, ``fault_all_stop``,
                                         ``fault_all_epoch``, ``fault_all_clear``,
                                         ``fault_host_state``, ``fault_host_busy``,
                                         ``fault_host_irq``, ``fault_host_rd_valid``
``scn_ctx_sched``      full              ``sched_cmd_grant_valid``, ``sched_stg_cancel``,
                                         ``sched_fault_valid``, ``sched_fault_busy_inc``,
                                         ``sched_fault_stall_inc``
``scn_host_if``        full              ``s_axil_awready``, ``s_axil_wready``,
                                         ``s_axil_bvalid``, ``s_axil_arready``,
                                         ``s_axil_rvalid``, ``irq``,
                                         ``host_cmd_doorbell_valid``,
                                         ``host_cmd_ring_reset``, ``host_fault_reset_req``,
                                         ``host_fault_rd_valid``, ``host_all_glb_cfg``,
                                         ``host_all_ctx_cfg``
``scn_cmd_proc``       2 contexts,       ``cmd_host_tail``, ``cmd_host_head``,
                       whole             ``cmd_host_retire``, ``cmd_host_done_irq``,
                                         ``cmd_dma_fetch_valid``, ``cmd_dma_job_valid``,
                                         ``cmd_sched_tile_ready``, ``cmd_sched_wd_count``,
                                         ``cmd_sched_progress``, ``cmd_sched_work``,
                                         ``cmd_sched_tile_valid``, ``cmd_stg_tile_valid``,
                                         ``cmd_vec_job_valid``, ``cmd_fault_valid``,
                                         ``cmd_fault_busy``
``scn_dma``            2 contexts,       ``m_axi_awvalid``, ``m_axi_wvalid``,
                       4 read and 2      ``m_axi_bready``, ``m_axi_arvalid``,
                       write tags,       ``m_axi_rready``, ``cmd_dma_fetch_ready``,
                       whole             ``dma_cmd_fetch_valid``, ``cmd_dma_job_ready``,
                                         ``dma_cmd_slot_free``, ``dma_cmd_done_valid``,
                                         ``dma_fault_valid``, ``dma_fault_busy``,
                                         ``dma_sched_wait``,
                                         ``dma_fault_read_bytes_valid``,
                                         ``dma_fault_write_bytes_valid``,
                                         ``dma_spad_rd_req_valid``,
                                         ``dma_spad_wr_req_valid``
``scn_spad``           2 banks of 256    ``spad_stg_req_ready``, ``spad_stg_rdata_valid``,
                       words, fewer      ``spad_wb_req_ready``, ``spad_vec_req_ready``,
                       lanes             ``spad_vec_rdata_valid``,
                                         ``spad_dma_rd_req_ready``,
                                         ``spad_dma_rd_rdata_valid``,
                                         ``spad_dma_wr_req_ready``, ``spad_fault_valid``,
                                         ``spad_fault_busy``, ``spad_fault_scrub_done``
``scn_operand_stager`` 8 rows by 4       ``cmd_stg_tile_ready``, ``stg_all_commit_valid``,
                       columns, whole    ``stg_all_cancel_valid``, ``stg_sched_slot_free``,
                                         ``stg_sched_pending_valid``,
                                         ``stg_sched_owner_valid``, ``stg_spad_req_valid``,
                                         ``stg_arr_blk_valid``, ``stg_arr_restore_valid``,
                                         ``stg_fault_busy``
``scn_mac_array``      4 by 4 in groups  ``arr_stg_chain_ready``, ``arr_stg_restore_ready``,
                       of 2, whole       ``arr_vec_row_valid``, ``arr_quant_save_valid``,
                                         ``arr_fault_busy``
``scn_vector``         full              ``arr_vec_row_ready``, ``cmd_vec_job_ready``,
                                         ``vec_quant_row_valid``, ``vec_spad_req_valid``,
                                         ``vec_fault_busy``
``scn_quantizer``      full, whole       ``vec_quant_row_ready``, ``arr_quant_save_ready``,
                                         ``wb_spad_req_valid``,
                                         ``quant_cmd_blk_done_valid``,
                                         ``quant_stg_save_ack_valid``, ``quant_fault_busy``
====================== ================= ============================================

The results of one run of ``scripts/gls.sh reset`` are listed in the
following table. The run took 2 min 40 s with a peak of 3.0 GB (the Icarus
build of ``scn_quantizer``), measured with ``/usr/bin/time -v
scripts/gls.sh reset`` on a machine shared with a layout run. Every netlist
was the synthesized one of the present RTL, made with ``WHOLE=1
BUILD=build/syn scripts/flow.sh unit <unit>``. The cells are the flow's
counts (``scn_cells``) of that command.

====================== ======== ====== ==========================================
Unit                   Cells    Result Note
====================== ======== ====== ==========================================
``scn_fault_ctr``      14,305   pass
``scn_ctx_sched``      33,010   pass
``scn_host_if``        29,332   pass
``scn_cmd_proc``       129,253  pass
``scn_dma``            122,118  pass
``scn_spad``           28,057   pass
``scn_operand_stager`` 164,779  pass   after the restore buffer fix and with
                                       ``KnDepth 4`` passed to the wave build
``scn_mac_array``      259,786  pass
``scn_vector``         --       fail   no netlist of the present RTL, see below
``scn_quantizer``      324,151  pass
====================== ======== ====== ==========================================

The run was made again with the stager's netlist of the restore buffer fix
(section 2.6) and the ``KnDepth`` parameter that the
stager now passes to its wave sequencer, with the other netlists unchanged
(``GLS_BUILDS`` naming both build folders, 2 min 38 s and 3.0 GB), and gave
the results of the table. The vector unit's layout build (``LANES 8``) takes
its row pipelines as abstracts, and synthesized whole it keeps the three
four-lane pipelines of about 800,000 cells at the shipped size
(implementation document, section 4.2). It was not synthesized for this
check, because that could not run beside the layout runs and the check runs
on the machine. The Icarus build of a netlist that
size was not tried either. At the 9 kB per cell of the quantizer's build it
would need about 15 GB, which is an estimate and was not measured.

A copy of the testbench in which ``rst_n`` was never asserted was run by
hand on the ``scn_dma`` netlist of the table, and it failed with control
outputs unknown in 17 of 17 cycles, so the check can fail. Icarus ignores the specify blocks of the cell
models, so the simulation has zero delay and checks no timing.

11.3 Top-level case
-------------------

``scripts/gls.sh top`` runs one top-level case (``gemm_single_tile_store``
unless named) through ``scripts/run_tests.sh`` with a file list of its own.
The list is the testbench's (``dv/tb/tb_top.f``) with the modules of each
unit that has a full-size netlist replaced by the netlist, and with that
unit's checkers left out, because they bind to internal signals. The unit's
packages stay, because the testbench and the other units import them. The
step fails when a unit of ``GLS_TOP_UNITS`` (the host interface, command
processor, scheduler, DMA engine, scratchpad and fault unit unless set) has
no full-size netlist, and the case then runs with that unit's RTL.

The testbench is built with Verilator, because Icarus refuses its concurrent
assertions and unpacked structs. Verilator has two states, so the case
checks function from a random initial state, and the check from X is the
Icarus step of section 11.2. Verilator does not read the netlists as they
are. ``scripts/gls_netlist.py`` rewrites each combinational cell instance as
one assignment per output, with the expression taken from the gate
primitives of the cell's model in the platform's Verilog, and each flop as
a process (``DFFASRHQNx1`` with ``SETN`` ahead of ``RESETN``, as in the
platform's UDP). Latches, clock gates and scan flops would stay instances of
``dv/gls/asap7_seq_cells.v``, and none of the netlists holds one.

Verilator's front end is slow on a netlist of cell instances, which is why
the netlists are rewritten. Alone, the ``scn_cmd_proc`` netlist took 585 s
and 3.8 GB in ``verilator --lint-only`` as cell instances (the platform's
combinational models with the specify blocks cut off) and 165 s and 1.7 GB
rewritten. The stamp of ``scripts/run_tests.sh`` covers ``rtl/`` and
``dv/tb/`` but not the netlists, so ``scripts/gls.sh top`` removes it and
the top is built again whenever the file list or a rewritten netlist
changes.

A netlist keeps the port names of its unit, so the probes of
``dv/tb/tb_probes.sv`` that bind to ``scn_ctx_sched`` and ``scn_fault_ctr``
still bind to the netlists. Yosys names each kept sub-module after its
instance path, so a bind to a sub-module of a netlisted unit finds no module
and is dropped without a message. With the command processor netlisted, the
probe of ``scn_cmd_tile_gen`` (descriptor RAM wait cycles) and the checkers
bound inside the unit are therefore not run.

The runs of the top-level case on this revision are listed in the
following table. The netlists were selected as in section 11.1 and were the
synthesized ones of the present RTL, made with ``BUILD=build/syn
scripts/flow.sh unit <unit>`` for the fault unit, scheduler and host
interface and with ``FULL_SIZE=1 BUILD=build/syn_full NUM_CORES=1
scripts/flow.sh unit <unit>`` for the others. The wall time and the memory
of the largest process are those of ``/usr/bin/time -v`` around the
command.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Netlists in place of RTL
     - Outcome
     - Command
   * - ``scn_fault_ctr``, ``scn_ctx_sched``, ``scn_host_if`` (76,647 cells)
     - pass (206 memory lines compared, no mismatch), 9 min 40 s and 2.5 GB
       for build and run, on a machine shared with a layout run
     - ``GLS_TOP_UNITS="scn_fault_ctr scn_ctx_sched scn_host_if" JOBS=2
       scripts/gls.sh top``
   * - all six of ``GLS_TOP_UNITS`` (944,703 cells)
     - pass (206 memory lines compared, no mismatch, interrupt at cycle
       1,012), 10 min 28 s for build and run, largest process 6.8 GB (the
       Verilator pass), with other synthesis and layout runs held back (a
       formal proof and one placement step were still running at its
       start)
     - ``JOBS=6 TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
       scripts/gls.sh top``

The six netlists hold 944,703 cells, of which ``scn_cmd_proc`` has 227,513,
``scn_dma`` 253,649 and ``scn_spad`` 386,894 at full size. In the run with
all six, the Verilator pass took about 6 minutes, the six C++ compiles at
``-O0`` about 4 minutes, and the simulation 14.8 s for 3 us of simulated
time. The summed resident memory of every Verilator and compiler process
on the machine, sampled every 10 s, reached 13.8 GB during the compiles,
and the machine kept at least 9.4 GB available, so the build fits the 23 GB
machine when no other large run is beside it. Verilator reports 102
``UNOPTFLAT`` warnings on the netlists, because it orders whole vectors and
a vector of a netlist can feed its own other bits. The Yosys ``check`` pass
at the end of each synthesis reported no combinational loop, so the
warnings cost speed only. The case checks one GEMM from
doorbell to interrupt and covers neither errors nor resets under traffic at
gate level.

Earlier revisions had three runs with the six netlists, one as cell
instances and two rewritten. None of them reached the simulation: the
first was ended after 30 minutes in the Verilator pass at 4.6 GB, and the
other two were ended by a watch on free memory after 1 and 5 minutes,
because the machine had less than 1.2 GB free beside other runs.

The rewrite was checked on its own in two ways, both by hand. The unit
tests ``fault_ctr`` and ``ctx_sched`` were built with the rewritten netlist
in place of the unit's RTL (the file list of the unit test with the unit's
``.f`` replaced by the netlist, ``rtl/fault_ctr/scn_fault_ctr_count.sv`` kept
for the instance that the fault test makes of it, and the checkers left out),
with the flags of ``scripts/run_tests.sh``, and both passed. In Icarus, the
netlists of ``scn_fault_ctr``, ``scn_ctx_sched`` and ``scn_host_if`` were
simulated side by side as written (platform models) and rewritten, with
random inputs over 3,000 cycles after reset, and no output differed. The
same comparison found 3 of 8 single-gate changes of the rewritten
``scn_fault_ctr``, so it is a sanity check and not a proof of equivalence.
