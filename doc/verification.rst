=====================================
Scioto-NPU Verification Flow
=====================================

1. Testbenches and reference model
==================================

The design is verified at two levels. The units that are hardest to reach
from the ports have self-checking testbenches of their own under
``dv/unit/`` (section 2), and the whole block runs in one top-level
testbench, ``tb_top``, which connects ``scn_npu_top`` to behavioral models
of the host, the memory and the interrupt lines. Expected values come from
the Python reference model in ``dv/model/``, from a scoreboard or from an
independent implementation in the testbench, never from the design. Every
case and unit test is listed in the test plan.

1.1 Top-level testbench
-----------------------

``tb_top`` runs one case per simulation, selected with ``+case=<name>``. Its
components are listed in the following table. The probes are bound to unit
ports inside the design and only observe.

====================== ===============================================================
Component              Behavior
====================== ===============================================================
``tb_host``            AXI4-Lite master. Address and data phases start after
                       independent random delays, so either may come first, and
                       every ready it drives is delayed at random. A timed group
                       raises each AW, W and AR in a chosen cycle instead, with
                       ``bready`` and ``rready`` held high, and records the
                       cycle of every handshake.
``tb_mem``             Sparse AXI4 memory. Responses of different IDs return in any
                       order and read beats of different bursts interleave, while
                       each ID keeps its own order. Error ranges return SLVERR or
                       DECERR on every beat that touches them, and a write beat in
                       an error range is not stored.
``tb_irq_mon``         Records every rising and falling edge of each interrupt line
                       with its cycle.
``tb_watchdog``        Fails the case when its cycle limit passes and names the
                       host script line that was running.
``tb_axi_chk``         Memory port rules (section 1.2).
``tb_axil_chk``        Host port handshakes, and valid and ready outputs quiet in
                       reset and for two edges after it (interface specification,
                       section 3.1).
``tb_axi_stream_mon``  Bytes issued, read and written and bursts open per stream ID
                       (AxUSER), open low-priority reads and writes, and the
                       streams with bursts open at the first rise of each
                       interrupt line.
``tb_tile_probe``      Bound to the stager's ``stg_all_commit_*`` and
                       ``stg_all_cancel_*`` ports. Each commit takes the next tile
                       of its context from the model's tile list (section 1.3),
                       which gives the array timeline. A commit of another context
                       after a tile that did not carry its block's final K range
                       counts as a save, and a commit past the end of the list
                       fails the case.
``tb_restore_probe``   Bound to the stager's ``cmd_stg_tile_*``,
                       ``quant_stg_save_ack_*``, its two restore lanes and
                       ``stg_arr_restore_*``. Counts the cycles in which a restore
                       read waits for its bank (``B`` of the restore cost,
                       interface specification, section 6.11). The save wait
                       ``S`` of a restore is the distance from its tile's latest
                       entry into the stager to the later save acknowledge of
                       its context, and zero when the acknowledge came first.
                       Each restore also prints its path (grant, stager entry,
                       save acknowledge, first restore read and row, commit)
                       in cycles from the outgoing commit.
``tb_grant_probe``     Bound to ``sched_cmd_grant_*``. Records each context's last
                       grant, from which the late grant ``D`` of a restore is taken.
``tb_fetch_probe``     Bound to the tile generator's ``tile_ram_read_req`` and
                       ``ram_tile_read_gnt``. Counts the cycles in which its
                       descriptor read waits for a landing fetch beat (``F``).
``tb_reset_probe``     Bound to the fault unit's ``fault_all_clear``. Records the
                       cycle in which a context reset ends.
``tb_sched_probe``     Bound to the scheduler's boundary (``cmd_sched_tile_ready``,
                       ``stg_sched_slot_free``, ``stg_sched_pending_valid``,
                       ``sched_cmd_grant_valid``, ``cmd_sched_tile_valid``,
                       ``stg_sched_owner_*``, ``sched_fault_busy_inc`` and
                       ``sched_fault_stall_inc``) for the counter and scheduler
                       checks.
``tb_bytes_probe``     Bound to ``dma_fault_read_bytes_*`` and
                       ``dma_fault_write_bytes_*``. Sums the bytes that the DMA
                       engine reports to the counters.
``tb_epi_probe``       Bound to ``arr_vec_row_*``, ``vec_quant_row_*``,
                       ``cmd_stg_tile_*``, ``wb_spad_req_*`` and
                       ``arr_stg_chain_ready``. Measures the epilogue rate per
                       array block, the quantizer holds and the longest hold of
                       the shadow chain, and checks the attention order rules in
                       every case that runs ATTN (test plan, section 2.8).
``tb_cover``           The counted cover points (section 10.2).
====================== ===============================================================

A case ends when its host script reaches ``END``. The testbench then waits
until every burst on the memory port has completed, compares the memory
image and the interrupt edges with the model's, and prints
``TEST <case> PASS`` or ``TEST <case> FAIL: <reason>``. The host script
commands are listed in the test plan (section 2.2).

The testbench never reads a counter or status of the design to form an
expected value. Shares of array cycles come from the tile timeline, in which
a tile occupies the array from its commit for the array cycles that the
model gives it (interface specification, section 6.8), cut at the next
commit. Bytes per window come from the address handshakes on the memory
port, and the counters of the design are compared with these counts. The
busy-share and budget checks (``BUSY_SHARE``, ``BUSY_DELTA`` and
``BUSY_GAP``) read ``BUSY`` through the host port and hold it to the weights
and bounds of the specification, never to another count of the design.

``rst_n`` is driven high at time zero and low 0.1 ns later, so that every
asynchronous reset sees a falling edge. The output of the top's reset
synchronizer is forced high for the first 0.05 ns. A synchronized reset that
starts low from a random initial state has no falling edge, and the flops
below it would then take their reset only at the first clock edge.

1.2 Memory model and port checks
--------------------------------

The memory model has the latency profiles in the following table. A case
selects one with ``LATENCY``. Latencies are in cycles from the address
handshake to the first read beat, or from the last write beat to the
response.

================ ========= ============== ============== =========== ============
Profile          Ready     Read latency   Write latency  Beat gaps   Interleave
================ ========= ============== ============== =========== ============
``fast``         always    2 to 6         2 to 6         none        yes
``random``       75 %      5 to 60        5 to 60        20 %        yes
``backpressure`` 30 %      20 to 150      20 to 150      50 %        yes
``fixed200``     always    200            200            none        no
``fixed60``      always    60             60             none        no
``fast12``       always    2 to 12        2 to 12        none        yes
``wready10``     W 10 %    2 to 6         2 to 20        none        yes
``fast12_b20``   always    2 to 12        2 to 20        none        yes
``fast12_b250``  always    2 to 12        150 to 250     none        yes
================ ========= ============== ============== =========== ============

Ready applies to ``awready``, ``wready`` and ``arready`` alike, except in
``wready10``, where only ``wready`` is held off and the other two are always
high. The model raises ``wready`` only while a write address waits for its
data, except in ``fast12_b20`` and ``fast12_b250``, where it is high in
every cycle.

With ``fixed200`` and ``fixed60`` a burst keeps the read channel until its
last beat, so 32 outstanding 16-beat reads return one beat per cycle.

``tb_axi_chk`` checks the memory port rules in the following table. Each
fails the case with a ``TEST <case> FAIL`` line.

=================== ==================================================================
Check               Rule
=================== ==================================================================
Quiet in reset      Valid and ready outputs low while ``rst_n`` is low and for two
                    edges after its release
Known               Every valid and ready of the port known
Handshake stability AW, W, AR, R and B held with stable payload until accepted
Burst shape         len at most 15, size 6, INCR, lock 0, cache 0011, prot 010,
                    write ID below 16
4 KiB               No burst crosses a 4 KiB boundary
WLAST               Set on exactly the last beat of each burst
W without gaps      A started burst offers its next beat at once
W after AW          No W beat before its burst's address
Tags                No AR or AW reuses an ID that is outstanding
Responses           Every R and B matches an outstanding ID, and RLAST closes
                    exactly the burst's beats
=================== ==================================================================

The behavioral models are checked by the ``top_models`` unit test (test
plan, section 4).

1.3 Reference model
-------------------

The transaction-level reference model is the package
``dv/model/scn_model/``, written from the interface specification. Its
modules are listed in the following table.

======================== ==========================================================
Module                   Contents
======================== ==========================================================
``registers.py``         Register map of the host port
``descriptors.py``       Descriptor fields and the descriptor checks with their
                         detail codes
``memory.py``            Sparse byte memory
``block.py``             Contexts, rings, windows, DMA copies, faults and the order
                         in which a context runs its descriptors
``jobs.py``              GEMM, CONV, ATTN and VECTOR jobs and their array tiles
``numerics.py``          Element and scale encodings, the block sums in the order
                         of the array, rounding, the function units and the
                         quantizer
``numerics_tables.py``   Constant tables of the function units
``scenario.py``          Expansion of a case's ``script`` into host commands
======================== ==========================================================

``dv/model/gen_cases.py`` runs the model on each case spec of
``dv/tests/cases/`` and writes the files of the following table to
``build/top/cases/<case>/``. The testbench reads them at run time, so one
simulation binary runs every case.

==================== ===============================================================
File                 Contents
==================== ===============================================================
``mem_init.hex``     Memory image before the run, one line per 64-byte line:
                     address and data, both in hex
``host.cmd``         Host script, one command per line
``expected.hex``     Memory image after the run: address, data and a 64-bit byte
                     mask. Every line the block writes must be listed.
``expected_irq.txt`` Per interrupt line the least and most rising edges and the
                     final level
``tiles.txt``        The array tiles of every context in order, each with its
                     array cycles, opcode, element pairing, output format and
                     classes
==================== ===============================================================

The model runs the descriptors of each context in ring order and reproduces
the accumulation order of the array, so every output must match bit for bit.
Output bytes of a context that faults are left out of the comparison,
because its work in flight may have been cut at any point. After a fault
the model keeps HEAD as a range, from the entry after the faulting
descriptor to the tail of the last doorbell taken while ACTIVE, because the
fetch may stop anywhere in between. All other bytes,
inputs included, are compared. Window and bus-error addresses assume that a
row is cut into bursts at 1 KiB boundaries, so the cases place every such
fault at the first burst of a 1 KiB-aligned row, where the syndrome does not
depend on the cut.

The tile list holds the tiles of every GEMM, CONV and ATTN descriptor that
passes its checks, in the order of interface specification sections 6.5, 6.6
and 6.8. A CONV is one GEMM per group, groups in increasing order. An ATTN
runs, for each query block and each key tile, the S tile in K ranges over D
and then one PV tile per 32 columns of D, which streams the E4M3 P of the key
tile padded to 32 keys in 32 array cycles. VECTOR jobs do not use the array
and list no tile. The order within a context is fixed by the specification,
so every commit is matched. Two host commands change the matching: a
context that has faulted (``TILE_FREE``) is not matched, because how many of
its tiles commit before the fault stops it is free, and a context reset moves
the context to the first tile of its next job (``TILE_SKIP``).

The model's own checks against ml-dtypes, NumPy float64 and onnxruntime are
the model tests of the test plan (section 3).

2. Tests
========

2.1 Unit test layout
--------------------

A unit test is a directory ``dv/unit/<test>/``. It contains a file list
``tb.f`` and a top module ``tb_<test>`` in ``tb_<test>.sv``. The file list is
read from the repository root, so its paths are relative to the root. It
normally starts with the two common lists:

.. code-block:: text

   -f rtl/common/common.f
   -f rtl/common/common_chk.f
   -f rtl/<unit>/<unit>.f
   -f rtl/<unit>/<unit>_chk.f
   dv/unit/<test>/tb_<test>.sv

``common.f`` holds ``scn_pkg`` and the common RTL. ``common_chk.f`` holds the
common checkers and ``scn_common_binds.sv``, which binds them to every
instance of the common blocks in the design under test. A unit keeps its own
checkers in a separate list, so that synthesis file lists never contain
assertions. A directory may also hold ``gen_vectors.py``, which writes the
test's expected values from the reference model before the run, and
``runs.txt``, which lists one set of plusargs per line. Each line is a run of
its own, and the test passes only when every run passes.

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

``make test`` runs ``scripts/run_tests.sh``, which builds and runs every
``dv/unit/*/`` test, every model test ``dv/model/tests/test_<name>.py`` (as
``model_<name>``) and every case of ``TOP_TESTS`` (all of
``dv/tests/cases/``), ``JOBS`` at a time (default one per core).
``make test TESTS="<name> ..."`` runs a subset. Each unit test is built in
``build/unit/<test>/`` with Verilator ``--binary --timing --assert``, with its
C++ compiled at ``-O0``, and through ccache (cache in ``build/ccache``) when
it is installed. Warnings do not stop a testbench build, but the shipped RTL
is held to ``-Wall`` by ``make lint``. ``COVERAGE=unit`` adds
``--coverage-line`` to the unit builds, and ``COVERAGE=1`` to every build.

Every run starts from its own random initial state. The stimulus seed
``+seed=<n>`` is ``SEED`` (default 1) unless the ``runs.txt`` line gives its
own, and the initial-state seed ``+verilator+seed+<n>`` equals the stimulus
seed unless the line gives its own. Both seeds are printed on the first line
of the run's log, so a failing run can be repeated alone. ``SEED`` must be a
positive integer, because Verilator draws a fresh seed from the system for
zero.

Each unit result carries a stamp in ``build/unit/<test>/stamp``, a hash of
every file under ``rtl/``, ``dv/`` and ``scripts/``, the seed, the time-out,
the unit build options and the Verilator version
(``scripts/run_tests.sh --stamp``). The mutant and coverage stages take a
result over only when its stamp equals that of their own tree and options.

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
target. A listed test that passes is reported, so that its line can be
removed.

2.4 Top-level build
-------------------

Top-level cases share one simulation binary built from ``dv/tb/tb_top.f``
with the top module ``tb_top`` (``TOP_TB_F`` and ``TOP_MODULE``), and each
runs as ``+case=<name>`` with ``+verilator+seed+<SEED>``. The generator writes
the case files beside the build. The top is always built with
``--coverage-user``, so every case writes the counts of the cover points to
``build/top/<case>/coverage.dat``, and each case records a stamp of the top
build, its spec, the model and the seed (``scripts/run_tests.sh
--case-stamp <case>``).

The top's Verilator pass runs on one thread for several minutes, so the top
is built beside the unit tests. Its C++ is compiled with ``TOP_OPT``
(default ``OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1``) and with ``--threads
TOP_THREADS`` when that is above 1 (default 1). Cases then run
``JOBS / TOP_THREADS`` at a time and start as soon as the top is built, even
while unit tests still run. The top build and the cases after it are the
longest path of a run, so the unit builds beside them run at ``nice`` 19,
while simulations keep normal priority because their time-out is wall-clock.

Long cases start first. The length of a case is its wall time in the
previous run (``build/top/seconds/<case>``), or else its time in
``dv/tests/case_seconds.txt``, which holds the times of one whole run so
that a fresh clone also starts ``share_weighted_1124`` first. A case known to
neither goes ahead of all others, largest generated input first.

2.5 Simulation speed
--------------------

The full-size top holds 1,024 instances of ``scn_pe``. Verilator 5.052 emits
the code of every instance on its own, because module ports are replaced by
the nets they connect to, and the data-flow graph pass and the inlined
functions give each instance temporaries of its own. All of that code runs
in every cycle, and the simulation is then bound by instruction fetch from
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
  out, because each assertion message holds its instance's name. They run in
  the unit tests ``block_acc`` and ``mac_array`` and in the build of
  section 12. Every other checker stays in.

The C++ of the array is still compiled once per instance, so the fold saves
simulation time and not build time. The speed of this revision's build is
given in section 9.

2.6 Layout sizes
----------------

Units too large for one layout are laid out at the reduced parameters of
``scripts/flow.sh`` (implementation document, section 1). Two of those sizes
change more than the number of lanes or contexts, because they also halve a
buffer depth, so the unit tests of the DMA engine and of the operand stager
run once more at them. The vector unit at eight lanes also reads a row on
two read lanes instead of eight, so its two unit tests run once more at that
size. Each is a test of its own, listed in the following table. Its
directory holds a file list that adds the unit test's own list to a top
module of a few lines, which sets the parameters of the unit's testbench.
The testbench passes them to the unit and derives its tile sizes, context
numbers, tag caps and skew span from them, so its expected values come from
the same models as at full size.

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
``vector_layout``         ``scn_vector`` with ``LANES`` 8,   the stimulus of ``vector`` from
                          which gives ``scn_vec_job``        testbench seeds 1 and 2, the second
                          ``RD_LANES`` 2 (the entries of     from initial state 3
                          ``scn_vector`` and
                          ``scn_vec_job``)
``vector_dwconv_layout``  as ``vector_layout``               the stimulus of ``vector_dwconv``,
                                                             as above
========================= ================================== ======================================

The ``dma`` scenarios ``fetch_fault`` and ``buserr_both`` need five contexts,
so ``dma_layout`` leaves them out, and the testbench fails a scenario that
needs more contexts than the engine has. With two contexts, the second
faulting context of ``window`` and ``buserr`` and the second busy context of
``stop`` are context 0. In ``lpcap`` the low class is capped at two read tags
and one write tag, because two read tags stay with the high class.

The DMA testbench passes ``RESP_DEPTH`` to ``scn_dma``, which passes it
to its write path. The stager testbench has no depth parameter, so the top
module of its test sets ``KnDepth`` on the stager with ``defparam``, and the
stager passes it to its wave sequencer. Each test fails when the depth read
back from the sub-module differs. The DMA engine and stager checkers, and
the SVA twins of the DMA proofs, take the tag, context, row and column
counts of their instance from their ``bind``.

The stager's restore buffer (``scn_stg_restore``) places area word a in
bank a mod ``Banks``, where ``Banks`` is the number of words of a row but at
least two. At four columns a row is a single word and two rows share an
address, so ``operand_stager_layout`` is the test that restores rows
narrower than the buffer's two read lanes. At 32 columns the buffer is
checked by ``operand_stager`` and the preemption cases, and its equivalence
with the buffer before the change to any column count was not proved.

The vector testbenches take the lane count as a parameter, and their
generators take it as ``--lanes``. The first line of the vector file gives
the lane count, and the testbench fails when it differs. The expected rows
follow the rule of the implementation document (section 6.3) for the
columns past ``LANES``, and every column is compared. Besides the layout
size, both testbenches run at 12, 16 and 24 lanes, each as a test of its own
with the runs of ``vector_layout`` or ``vector_dwconv_layout``. The top
module of each test sets the lane count of ``tb_vector_sized`` or
``tb_vector_dwconv_sized`` (``dv/unit/vector/`` and ``dv/unit/vector_dwconv/``),
which fails when the tile reader (``u_job``) is not at that count with one
read lane per four lanes. The top module of each DWCONV test
also binds a probe (``dv/unit/vector_dwconv/tb_vec_dwconv_params.sv``) to
every instance of ``scn_vec_dwconv``, ``scn_vec_dwconv_mac`` and
``scn_vec_dwconv_read``, which records ``LANES`` and ``RD_LANES`` as
elaborated, and the test fails when a module has no instance or an instance
differs from the tile reader. The lane counts are given in the following
table.

============================================== ===== ======== ===================
Tests                                          LANES RD_LANES Scale run shares a
                                                              read lane
============================================== ===== ======== ===================
``vector_layout``, ``vector_dwconv_layout``    8     2        yes
``vector_lanes12``, ``vector_dwconv_lanes12``  12    3        yes
``vector_lanes16``, ``vector_dwconv_lanes16``  16    4        no
``vector_lanes24``, ``vector_dwconv_lanes24``  24    6        no
``vector``, ``vector_dwconv``                  32    8        no
============================================== ===== ======== ===================

Below 16 lanes the scale run of an MX tile shares a read lane with row
words. ``vector_layout`` found that a grant of the scale word also advanced
the row count of its lane, so row 0 of every MX tile was never read and the
tile hung. A row word now waits until the scale word of its lane is granted,
and ``scn_vec_job_chk`` checks that every row below ``m_valid`` is read
once, in order, at its own address. The ``vector`` testbench counts at its
read ports the MX tiles whose scale word and row words are granted on one
lane, and those whose scale word was refused at least once before a row word
followed. Below 16 lanes the test fails when no row word waited, and from 16
lanes on it fails when any tile shares a lane. The results are given in the
following table, measured with ``SEED=<n> JOBS=1 scripts/run_tests.sh
<test>`` for seeds 1, 2 and 3. The row latency check of the test plan
(section 4) in its present form, with the path-change cycles of the
interface specification (section 6.13), was run at seeds 1 and 3 for
``vector`` and at seed 1 for the other vector tests.

================================================ ====== ================================================
Test                                             Result Figures
================================================ ====== ================================================
``vector_layout``                                pass   38 to 49 tiles share a lane, 9 to 14 waits
``vector_lanes12``                               pass   13 to 19 tiles share a lane, 4 to 7 waits
``vector_lanes16``, ``vector_lanes24``           pass   no shared lane
``vector_dwconv_layout``                         pass   2 runs, 69 tiles, 1,770 to 1,792 rows, 19 tiles
                                                        timed, 4 resets during traffic
``vector_dwconv_lanes12``, ``_lanes16``,         pass   as ``vector_dwconv_layout``, 3 DWCONV
``_lanes24``                                            instances checked
================================================ ====== ================================================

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

Each unit keeps its checkers in ``rtl/<unit>/<unit>_chk.f``, and every one of
these lists is part of the top-level build (``dv/tb/tb_top.f``) except the PE
checkers of ``rtl/mac_array/pe_chk.f`` (section 2.5). The SVA twins of the
formal proofs are listed in section 8.3.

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
from at most eight of the platform's RAM macros placed side by side:
``fakeram7_2048x39`` for exactly 2,048 words, ``fakeram7_64x256`` for up to
64 words and ``fakeram7_256x256`` for up to 256 words. Any other shape is an
elaboration error. The simulation models of the macros are in
``dv/models/``, and the ``common_sram_asap7`` test runs the checks of
``common_sram`` on this mapping.

5. Lint and elaboration
=======================

A shipped build is one line of ``rtl/builds.txt`` giving the top module and
its file list. The only shipped build is ``scn_npu_top`` with
``rtl/scn_npu.f``. ``make lint`` runs ``verible-verilog-format --verify``
with the default settings on every SystemVerilog file under ``rtl/``, then
Verilator ``--lint-only -Wall`` and slang on each build. A slang warning
counts as a failure. Verilator waivers are kept in ``rtl/lint_waivers.vlt``,
each under a comment that gives its reason.

The DMA engine is also linted at the parameters of its layout build
(``NUM_CTX`` 2, ``RD_TAGS`` 4, ``WR_TAGS`` 2, ``RESP_DEPTH`` 4), which
``make lint`` reads from the ``PARAMS`` table of ``scripts/flow.sh``, because
its index widths follow the context and tag counts. It is read from
``rtl/common/common.f`` and ``rtl/dma/dma.f`` with the same Verilator flags
and with slang. The other layout builds and the bound checkers are not
linted at reduced sizes, and the DMA checkers give 6 truncation and 5
unused-signal warnings there. The target counts five results: the format
check, and Verilator and slang of each of the two builds.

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

``read_slang`` flattens the whole design, and 1,024 PE copies need more
memory than the machine has. The full build therefore reads the PE group
``scn_pe_group`` as a black box, and the group is elaborated and checked as
a build of its own, so the target counts two results. Every group output
comes from a flop, so no loop passes through a group instance.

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
of ``always`` blocks and ``assign`` statements from ``rtl/<unit>/`` (packages,
checkers, bind files, comments and reset lines excluded) with ``shuf`` on a
fixed random stream, half of them from control logic. Each line gets one
fault from the fixed operator list of the following table, chosen on a
stream of its own among the operators that change the line.

=============================== =========================================
Operator                        Change
=============================== =========================================
Flipped comparison              ``==`` and ``!=`` swapped, ``<`` to ``<=``,
                                ``>=`` to ``>``, ``>`` to ``>=``
Swapped logic operator          ``&&`` and ``||`` swapped, ``&`` and ``|``
                                swapped
Swapped arithmetic operator     ``+`` and ``-`` swapped
Flipped constant bit            ``1'b0`` and ``1'b1`` swapped
Inverted condition              ``if (c)`` to ``if (!(c))``
Swapped arms                    the two arms of ``?:`` swapped
=============================== =========================================

The table is committed before any run. Lines that are already in the table
are not drawn again, later draws only add rows, and a row leaves the table
only when it does not build or its line is gone. A surviving mutant must be
killed by a stronger test or proved equivalent with eqy, and at most two
survivors may be waived, each with a reason in ``dv/mutants/waivers.tsv``.

6.2 Running
-----------

``make mutants`` runs ``scripts/mutants_run.sh``, which runs every row, or
the rows named on its command line, ``JOBS`` at a time. The baseline of every
test named in the table is its result in ``build/unit/<test>/`` when that
result carries the stamp of the same tree, seed and build options (section
2.3), as it does after the test stage of ``make check``. Otherwise the test
runs on its own unchanged copy of the tree, in the same job pool as the
mutants. A baseline passes only when its test's own result is ``PASS``, so a
test listed as known failing cannot give kills. The copies compile through
the compiler cache of the tree, so a mutant compiles again only the files
that its fault changes.

A row is applied to the line that holds its old text. That is the line named
in the row when it still holds the text, and otherwise the one line of the
file that matches the text as a whole, and the report then gives the line
found and the line it moved from. A survivor with a proof script
``dv/mutants/eqy/<id>.eqy`` is compared with an unchanged copy of its module
by eqy. The outcomes are listed in the following table.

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

A survivor listed in ``dv/mutants/waivers.tsv`` is reported with its reason
and counted as passed. A third waived survivor counts as failed.

6.3 Results
-----------

The table holds 30 rows, three on each of the ten units of ``rtl/`` that
have RTL of their own (the block accumulator belongs to ``mac_array``). Ids
M001 to M003, M009, M012, M015, M016, M018, M025, M027 and M035 left the
table because their lines were removed from the RTL, and M031 to M041 were
drawn over the same units in their place. The outcome of every row in the ``make
check`` run of this revision (section 7) is given in the following table.

===== ================== ============================ ========================= ============== ==========
Id    Unit               File                         Operator                  Test           Result
===== ================== ============================ ========================= ============== ==========
M004  ``fault_ctr``      ``scn_fault_ctr.sv``         inverted ``if``           fault_ctr      killed
M005  ``fault_ctr``      ``scn_fault_ctr.sv``         inverted ``if``           fault_ctr      killed
M006  ``fault_ctr``      ``scn_fault_ctr.sv``         ``&&`` to ``||``          fault_ctr      killed
M007  ``spad``           ``scn_spad_bank.sv``         inverted ``if``           spad           killed
M008  ``spad``           ``scn_spad_bank.sv``         inverted ``if``           spad           killed
M040  ``spad``           ``scn_spad.sv``              inverted ``if``           spad           killed
M010  ``ctx_sched``      ``scn_ctx_sched.sv``         ``&`` to ``|``            ctx_sched      killed
M011  ``ctx_sched``      ``scn_ctx_sched_level.sv``   inverted ``if``           ctx_sched      killed
M041  ``ctx_sched``      ``scn_ctx_sched.sv``         inverted ``if``           ctx_sched      killed
M013  ``cmd_proc``       ``scn_cmd_fetch.sv``         ``<`` to ``<=``           cmd_proc       equivalent
M014  ``cmd_proc``       ``scn_cmd_ctx.sv``           inverted ``if``           cmd_proc       killed
M034  ``cmd_proc``       ``scn_cmd_decode.sv``        inverted ``if``           cmd_proc       killed
M017  ``vector``         ``scn_vec_convert.sv``       inverted ``if``           vector         killed
M037  ``vector``         ``scn_vec_job.sv``           ``&&`` to ``||``          vector         killed
M038  ``vector``         ``scn_vec_attn.sv``          ``-`` to ``+``            vector         waived
M019  ``quantizer``      ``scn_quant_lane.sv``        inverted ``if``           quantizer      killed
M020  ``quantizer``      ``scn_quant_wb.sv``          inverted ``if``           quantizer      killed
M021  ``quantizer``      ``scn_quant_lane.sv``        swapped ``?:`` arms       quantizer      killed
M022  ``operand_stager`` ``scn_stg_wave.sv``          inverted ``if``           operand_stager killed
M023  ``operand_stager`` ``scn_stg_slots.sv``         inverted ``if``           operand_stager killed
M024  ``operand_stager`` ``scn_stg_wordbuf.sv``       ``==`` to ``!=``          operand_stager killed
M026  ``mac_array``      ``scn_mac_drain.sv``         inverted ``if``           mac_array      killed
M036  ``mac_array``      ``scn_mac_drain.sv``         ``1'b0`` to ``1'b1``      mac_array      killed
M039  ``mac_array``      ``scn_block_acc_norm.sv``    inverted ``if``           block_acc      killed
M028  ``dma``            ``scn_dma_walk.sv``          inverted ``if``           dma            killed
M029  ``dma``            ``scn_dma_wr.sv``            inverted ``if``           dma            killed
M030  ``dma``            ``scn_dma_wr.sv``            ``&`` to ``|``            dma            killed
M031  ``host_if``        ``scn_host_if.sv``           inverted ``if``           host_if        killed
M032  ``host_if``        ``scn_host_if.sv``           inverted ``if``           host_if        killed
M033  ``host_if``        ``scn_host_if_axi.sv``       ``&`` to ``|``            host_if        killed
===== ================== ============================ ========================= ============== ==========

The counts are given in the following table.

===================== ======
Outcome               Rows
===================== ======
killed                28
equivalent (eqy)      1
waived                1
survived or failed    0
===================== ======

M013 clamps the burst length of a descriptor fetch to the ring end with
``<=`` instead of ``<``. Both assign the same value when the two are equal,
and ``dv/mutants/eqy/M013.eqy`` proves ``scn_cmd_fetch`` unchanged with one
merged partition. A variant that changes the clamp value fails the same
proof.

M038 moves the sequence number of an attention S row from ``seq_q - 1`` to
``seq_q + 1``. The number only indexes the 16-entry side table of S rows, and
every write and read of a row goes through the same tag, so the mutant moves
each row to another entry consistently and changes no output. It is waived
in ``dv/mutants/waivers.tsv`` as equivalent by this reasoning, which has not
been proved with eqy. After the attention epilogue was split into builds,
M038 (its text unchanged, still in ``scn_vec_attn.sv``) was run alone again
with ``scripts/mutants_run.sh M038`` and survives under its waiver.

M030 makes the store fill stage of the DMA write path start on a slot that
is not allocated, which after reset holds stale or random fields, so its
kill depends on the random initial state of each run (section 2.3).

7. Continuous integration
=========================

Every check of the design is started from the Makefile in the repository
root. The CI entry ``.ci/run`` must pass with an empty ``HOME`` and no
standard input. It creates a virtual environment in ``build/venv`` from the
system Python and installs numpy, ml-dtypes, onnxruntime and onnx with pip,
because the pyenv shim on the path depends on the caller's ``HOME``, and
places the environment first on the path. When ``ld.gold`` or ccache is
missing, it installs ``binutils-gold`` or ``ccache`` with apt-get, because
the top build links with gold (section 2.5) and the unit and mutant builds
compile through the cache. It then runs ``make check``.

The make targets are listed in the following table. ``make check`` runs
the first six as its stages, and the last four run outside CI.

============ ============================ =============================================
Target       Script                       Checks
============ ============================ =============================================
``lint``     ``scripts/lint.sh``          Verible format, Verilator ``-Wall`` and slang
                                          on every shipped build (section 5)
``test``     ``scripts/run_tests.sh``     Unit tests, model tests and top-level cases,
                                          and the targets they measure (sections 2
                                          and 9)
``elab``     ``scripts/elab.sh``          Yosys latch, loop and driver checks of every
                                          shipped build (section 5)
``formal``   ``scripts/formal.sh``        SymbiYosys proofs (section 8)
``mutants``  ``scripts/mutants_run.sh``   Every row of the mutant table (section 6)
``coverage`` ``scripts/coverage.sh``      Line and branch coverage of ``rtl/`` and the
                                          cover points of the top-level cases
                                          (section 10)
``check``    ``scripts/check.sh``         The six stages above
``gls``      ``scripts/gls.sh``           Unit netlists from reset and one top-level
                                          case on netlists (section 11)
``pe-chk``   ``scripts/run_tests.sh``     A top build with the PE checkers bound
                                          (section 12)
``synth``    ``scripts/flow.sh``          Synthesis of the full design
                                          (implementation document)
``pnr``      ``scripts/flow.sh``          Layout of the unit builds
                                          (implementation document)
============ ============================ =============================================

Each stage prints one closing line ``N passed, N failed`` and exits non-zero
when anything failed. ``make check`` prints the log of every stage with its
wall time and ends with the same line summed over the stages. A stage that
ends without a count line, or exits non-zero with no failure counted, adds
one failure. Build products go to ``build/``, which is never committed.

``make check`` starts every stage at once, and the stages wait for each other
only as in the following table. The top build and the top-level cases after
it are the longest path, so they keep normal priority, while lint,
elaboration, formal and every unit and mutant build run at ``nice`` 19.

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

The test stage builds the unit tests with ``--coverage-line``
(``COVERAGE=unit``), so that every unit test is built once per run, and the
coverage and mutant stages take over its results. The mutant builds compile
through the cache that the unit builds filled.

The run of ``.ci/run`` on a clean clone of this revision, with an empty
``HOME``, gave the results of the following table. It took 13 min 6 s of
wall time with no other job beside it, with a peak of 2.7 GB in its largest
process, and only documents changed after it.

============ ================================================================ ============
Stage        Result                                                           Counted
============ ================================================================ ============
lint         format, Verilator and slang of ``scn_npu_top`` and of the DMA    5 passed
             engine at its layout parameters pass
elab         ``scn_npu_top`` and ``scn_pe_group`` pass                        2 passed
formal       the six proofs of section 8.1 pass                               6 passed
test         31 unit tests, 4 model tests and 143 top-level cases pass        178 passed
coverage     lines and branches pass, cover points with three known failing   2 passed
             points (section 10.3)
mutants      28 killed, M013 equivalent, M038 waived                          30 passed
``check``    summed                                                           223 passed,
                                                                              0 failed
============ ================================================================ ============

8. Formal proofs
================

``make formal`` runs ``scripts/formal.sh``, which starts SymbiYosys on every
``dv/formal/*.sby`` from within ``dv/formal`` and writes its work to
``build/formal/``. ``FORMAL_JOBS`` proofs (default 3) run at a time, and
``scn_ctx_sched_bound`` starts first because it is the longest. Each proof
prints ``PASS`` or ``FAIL`` with its run time, and the script ends with
``N passed, N failed``. Only a final ``PASS`` of SymbiYosys counts, so an
undecided proof, an error or a missing tool is a failure.

The unit RTL is read unchanged with ``read_slang``, and sizes are set by
parameter override or by tying unused input bits in the harness. SymbiYosys
takes only immediate assertions or a clocked assertion of one expression, so
each harness keeps explicit history registers, and the same properties are
written again as concurrent SVA for simulation (section 8.3). A harness
register with an initial value holds reset low in the first step. It exists
only in the proof. RAMs behind ``scn_sram_sp`` are replaced by cut points, so
their read data is free. The write-response proof also cuts the storage of
the FIFOs that carry only data (response, W and write-buffer words).

Every proof is unbounded, by k-induction. Its harness adds invariants that
hold in every reachable state, so that the induction step cannot start from
a state that reset never leads to. The invariants are assertions of the same
proof, or of a proof of their own when another proof assumes them.

8.1 Results
-----------

The proofs are listed in the following table with their sizes, engines and
induction depths. Every proof passed in the ``make check`` run of this
revision (section 7).

========================= ================= ============================== ================ ========== ======
Proof                     Unit              Size                           Engine           Induction  Result
========================= ================= ============================== ================ ========== ======
``scn_spad_partition``    ``scn_spad``      2 banks of 64 words, one lane  smtbmc yices     k = 8      pass
                                            per requester class,
                                            ``AGE_LIMIT`` 4
``scn_dma_window``        ``scn_dma_walk``  One context walker, full width smtbmc yices     k = 8      pass
``scn_dma_rd_steer``      ``scn_dma_rd``    32 read tags, full width       smtbmc bitwuzla  k = 3      pass
``scn_dma_wr_bresp``      ``scn_dma_wr``    4 of 16 write tags in use, two smtbmc yices     k = 4      pass
                                            contexts, bursts of one or two
                                            beats
``scn_ctx_sched_inv``     ``scn_ctx_sched`` Two enabled contexts,          smtbmc yices     k = 10     pass
                          and stager model  ``QUANTUM`` 2, weight 1 to 2
                                            for the waiting context and 1
                                            for the other
``scn_ctx_sched_bound``   ``scn_ctx_sched`` As ``scn_ctx_sched_inv``, its  smtbmc yices     k = 56     pass
                          and stager model  invariants assumed
========================= ================= ============================== ================ ========== ======

A bank of 64 words is the smallest that the scratchpad accepts, because a
bank must hold more than one row per granule.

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
                          arbitration and which is not a write of a stopped context, or a zero write
                          of the scrub into a granule of the scrub mask. Every such request reaches
                          its RAM. A failing read returns zero four cycles later. Masks and stops
                          may change in any cycle. A scrub request waits for the done pulse of the
                          previous one.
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
                          Token signs and zero-rate flags are free inputs. An AW is the oldest
                          filled slot of its context, a filled slot of a context that is neither
                          stopped nor held for tokens is sent whenever the AW stage is free, and
                          W slots leave in AW order.
                          The memory sends one B per accepted AW, holds B while BREADY is low and
                          may send B before the burst's W beats. The scratchpad returns every
                          granted read 4 cycles later.
``scn_ctx_sched_inv``     Credits and reservations stay in their reachable ranges (every credit at
                          most two quanta, and at most one quantum for a context that held no turn
                          in this cycle or the one before, no debt beyond two tiles and two cycles
                          once owed cycles are paid, at most two owed cycles, at most two tiles
                          reserved), the registered level inputs and quanta match the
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
cycles after a commit), the turn change and the grant latency. The induction
step of ``scn_ctx_sched_bound`` spans 56 cycles, more than the longest wait,
so every wait that could break the bound lies inside it, started from any
state that meets the invariants of ``scn_ctx_sched_inv``. Because those
invariants are proved on their own, the bound holds for a wait that begins in
any cycle after reset.

The proofs leave out the following, which only simulation covers.

* ``scn_dma_wr_bresp`` uses tags 0 to 3 and contexts 0 and 1, whole bursts
  of one or two beats at address zero, and no W data. It does not prove that
  an issued burst is eventually sent or dropped, and its invariants name the
  tag table, the B skid buffer, the allocation ring, the age matrix and the
  W order FIFO inside ``scn_dma_wr``, so a change of those names needs a
  change of the harness.
* Bursts are issued only with ``window_ok`` set (``burst_ready`` in
  ``scn_dma``), but that wiring, the fetch window check and the tag
  allocation of ``scn_dma`` are proved only in simulation, because the DMA
  engine is proved in its walker, read and write modules and not as a whole.
* ``scn_ctx_sched_bound`` covers two low-priority contexts with one-cycle
  tiles, constant weights and ``QUANTUM``, and no high-priority context,
  fault, clear or cancel. The context that passes turns at will has weight 1,
  so that its turns of two quanta keep the wait within the induction depth.
  The full-size bound of section 8.3 is checked only in simulation.

8.3 Assertions in simulation
----------------------------

Each property is also written as concurrent SVA in a checker bound with
``bind``. ``dv/formal/formal_chk.f`` lists the four checkers. The ``spad``,
``dma``, ``dma_layout``, ``ctx_sched`` and ``ctx_sched_short`` unit tests
build them in after the unit file lists. The checkers keep registered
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

When two contexts share a stream ID, ``scn_dma_formal_chk`` accepts a window
of either and skips the owner checks for that burst. The invariants of the
proofs that name the harness's stager model have no twin, because the unit
testbenches have stand-ins of their own.

8.4 Scheduler rules in simulation
---------------------------------

The proofs cover two contexts at small sizes. The rules of interface
specification section 6.11 at full size are checked in simulation by the
tests of the following table.

=================================== ==================================================================
Test                                Rule checked
=================================== ==================================================================
``ctx_sched``                       Two low-priority contexts of weights 2 and 1 with 64-cycle tiles
                                    at ``QUANTUM`` 256, with the ready of context 0 withheld twice
                                    while it keeps work and its work taken away once. The testbench
                                    applies the credit rule to the tiles it issues and expects grant
                                    runs of 3, 4, 1, 4, 16, 4, 2, 4 and 8 tiles, alternating from
                                    context 0. The unit checker asserts the idle bound of 32 cycles
                                    and the one-quantum ceiling of credit off the turn.
``ctx_sched_short``                 A weight-15 context with 128-cycle tiles beside a weight-4
                                    context with 8-cycle tiles at ``QUANTUM`` 8. Each turn takes one
                                    long tile, the long-tile context passes at most one round in a
                                    row, and the service per weight unit of the two stays within two
                                    long tiles.
``ctx_sched``, ``ctx_sched_short``  The first turn after every reset goes to the lowest ready context
                                    of its level, its tiles reach its quantum, and between
                                    low-priority contexts it takes no tile past it.
``sched_work_conserving``           Every idle scheduler run with a tile ready ends in a grant within
                                    32 cycles, and every wait of the short context stays within one
                                    turn of the other (test plan, section 2.3).
``sched_kept_credit_slow_loads``    A holder that hands on the turn with work left keeps its credit,
                                    so each of the four six-tile GEMMs of context 0 runs in a turn
                                    above 319 array cycles (test plan, section 2.3).
=================================== ==================================================================

The unit tests measure shares and the round-robin rule on the cycles in which
tiles stream, and the budget on the cycles in which the array is assigned.
The top-level sharing cases measure shares on ``BUSY``, which counts assigned
cycles.

``sched_kept_credit_slow_loads`` tells the two credit rules apart by the
derivation of the test plan (section 2.3). A scheduler that drops the credit
of a holder that hands on the turn with work left starts every turn with at
most one quantum, so no turn of context 0 holds more than 319 array cycles
and the case finds none of the four such turns that it needs. No tree with
that rule has been run against the present stimulus. The idle bound does
not separate the rules, because the scheduler before the work-conserving
change also handed on the turn within a few cycles of a holder running out
of ready tiles (8 cycles in ``sched_work_conserving`` on that tree).

9. Targets
==========

The targets of the requirements are measured by top-level cases of
``make test``. Each case prints its figure as a ``METRIC`` line and fails
when the figure misses the requirement. The figures are formed by the
testbench from the ports and from the tile commits that it observes at the
stager's boundary, never from a counter of the design (section 1.1). The
fair-sharing figure is the exception. The requirement states it in array
busy cycles, so it is formed from ``BUSY`` read through the host port, which
``counters_read_while_counting`` checks against the stager's owner signals
(test plan, section 2.3). The
requirements' targets are given in the following table with their cases and
the figures of this revision.

=================== ============================== ============================ ==========================================
Target              Requirement                    Case                         Figure
=================== ============================== ============================ ==========================================
Utilization         at least 80% of peak array     ``utilization_mxfp4_256``    87.46% (32,768 array cycles of 37,466)
                    cycles from doorbell to
                    interrupt, 256×256×2048 MXFP4,
                    200-cycle read latency
Fair sharing        weights 1:1:2:4, each share    ``share_weighted_1124``      0.31 points worst over 2 windows of
                    of array busy cycles within 3                               ``BUSY`` (weight 1 at 12.19% to 12.48%,
                    points in every 100,000-cycle                               weight 2 at 24.90% to 25.11%, weight 4 at
                    window after the first                                      50.22% to 50.24%)
Isolation start     high-priority 64×64×512 MXFP8  ``iso_hp_mxfp8_64``,         422 cycles in the first two cases, and
                    job on the array within 1,000  ``iso_hp_mxfp4_64``,         398, 486 and 344 cycles in the three loaded
                    cycles of its doorbell         ``iso_hp_mxfp8_64_lp_attn``  runs of the third
Isolation latency   completion within 125% of      as above                     103.8% (3,611 of 3,478 cycles), 106.8%
                    standalone latency                                          (2,076 of 1,943 cycles), and 103.1%,
                                                                                105.7% and 101.6% (3,587, 3,675 and 3,533
                                                                                of 3,478 cycles)
Fault containment   a faulting context changes no  the ``fault_*`` cases,       pass, every output of the other contexts
                    output bit of another context  ``slverr_isolation``         equal to the model's
=================== ============================== ============================ ==========================================

The high-priority job is MXFP8 in ``iso_hp_mxfp8_64`` and
``iso_hp_mxfp8_64_lp_attn`` and MXFP4 in ``iso_hp_mxfp4_64``. The loaded
runs of the third case are rung while ATTN contexts drain S blocks into the
softmax epilogue (test plan, section 2.3).

The bounds of the interface specification that the cases and unit tests
measure are given in the following table.

======================== ============================ ================================== =====================================
Measure                  Bound                        Case or test                       Figure
======================== ============================ ================================== =====================================
Token bucket rate        within the bounds of         ``tbkt_rate_window``               16.255 bytes per cycle over 17,159
                         interface specification                                         cycles at a configured 16.000
                         section 6.12
Low-priority tags open   at most 14 reads and 4       ``tbkt_lp_tag_caps``               14 reads and 4 writes
                         writes
Idle scheduler run with  32 cycles                    ``sched_work_conserving``,         5 cycles over 122 runs, 8 cycles
a tile ready                                          ``sched_kept_credit_slow_loads``   over 221 runs
Ready wait of a context  one turn of the other        ``sched_work_conserving``,         758 of 1,024 and 1,010 of 1,536
                         context and one tile         ``sched_kept_credit_slow_loads``   array cycles
Kept credit              4 turns above 319 array      ``sched_kept_credit_slow_loads``   4 of 20 turns, largest 384
                         cycles
Restore cost             per switch, interface        ``preempt_restore_cost_dr2``       219 cycles in each of 6 restores
                         specification section 6.11                                      after 8-cycle tiles, bound 219
                                                                                         with 40 save waits and no late
                                                                                         grant, bank or fetch wait
Epilogue rate of S, PV   8 cycles per row             ``attn_epilogue_rate_dr15``,       7.75 cycles per row in every class
and LAST blocks                                       ``attn_order_pv_behind_s_rate``    of both cases
Shadow chain hold        288 cycles                   ``attn_epilogue_rate_dr15``,       254, 254 and 274 cycles
                                                      ``attn_order_pv_behind_s_rate``,
                                                      ``vec_order_norm_switch_rate``
Busy counters            at least the model's array   ``counters_two_contexts``          100.8% and 101.4% of the model's
                         cycles of committed tiles                                       array cycles
Fair sharing, unit test  3 points                     ``ctx_sched``                      0.47 points worst of ``BUSY``
                                                                                         (76 windows in 6 runs, tiles of 8
                                                                                         to 256 cycles)
Scratchpad wait          16 cycles, nine lanes on one ``spad``                           15 cycles with nine lanes on one
                         bank                                                            bank, 11 cycles under full
                                                                                         contention
Function units           1.05 ulp against float64     ``model_numerics`` with ``--full`` 0.523 ulp (exponential, 23,291,600
                                                                                         inputs), 0.512 ulp (reciprocal,
                                                                                         every significand), 0.518 ulp
                                                                                         (reciprocal square root, every
                                                                                         significand of two binades)
======================== ============================ ================================== =====================================

Every figure of the two tables was measured on this revision with ``SEED`` 1,
the cases and the unit tests ``spad`` and ``ctx_sched`` in the ``make check``
run of section 7 or with ``JOBS=2 scripts/run_tests.sh <names>`` (the script
behind ``make test``),
``attn_order_pv_behind_s_rate`` and ``vec_order_norm_switch_rate`` on the
same top build with ``scripts/run_tests.sh --top <case>``, and the function
units with ``python3 dv/model/tests/test_numerics.py --full``. The fault
containment row is the pass of every ``fault_*`` case in the ``make check`` run of this
revision (section 7). The isolation cases also print the most low-priority
reads and writes open over the whole run (32 and 16), which includes the
time before the high-priority context is enabled, when no cap applies. The
cap itself is checked in every cycle while it applies.

The speed of the top-level simulation was measured on the same top build,
with the binary of ``make test`` run alone three times on ``mxfp4_square_64``
(6.1 us simulated, about 2,450 cycles at 2.5 ns), on a machine shared with
two layout runs at a load average near 15. It took 1.01 to 1.12 s of wall
time, about 2,300 cycles per second. The text of the binary is 7.6 MB
(``size build/top/sim``). The speed of a build without the fold of section
2.5 was not measured on this revision.

10. Coverage
============

10.1 Lines and branches
-----------------------

``make coverage`` runs ``scripts/coverage.sh``. It builds every unit test
with Verilator ``--coverage-line``, which counts every statement block and
both arms of every ``if``, ``case`` item and ``?:``. Each unit run writes its
own counts, and ``verilator_coverage`` merges them and writes an lcov file.
The script counts the lines (``DA`` records) and branches (``BRDA`` records)
of files under ``rtl/`` and prints both percentages, then ``PASS`` or
``FAIL`` for each against the required 90%. Points that were never hit are
listed in ``build/coverage/missed.txt``.

Within ``make check`` the coverage stage takes over the counts of the test
stage when every unit result carries the stamp of the same tree and seed.
Otherwise, as when it runs alone, the stage builds and runs the unit tests
itself in ``build/coverage/``. Every unit test runs whole. A run that fails
still counts when it wrote its counts, and a run stopped by an assertion
writes none.

Top-level cases named in ``COVERAGE_CASES`` (for example ``make coverage
COVERAGE_CASES="gemm_single_tile_store mxfp4_square_64"``) add a coverage
build of the full-size top, which takes about 18 minutes on an idle 8-core
machine. CI leaves them out, so its line and branch figures are those of the
unit tests alone. The top build with line coverage must be compiled at
``-O0`` (``TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"``), because the
constructors of its per-instance line counters do not compile in useful time
at ``-O1``.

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
statements of the testbench module ``tb_cover``. Every case writes their
counts, and those of the ``cover property`` lines of the RTL checkers, to
``build/top/<case>/coverage.dat`` (section 2.4).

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
a reason fails the stage, and a waived point that is hit is reported. When
every point is hit or waived, the stage prints ``PASS cover_points``. With
``COVERAGE_CASES`` the points of those cases are printed but not judged,
because the other cases did not run. Within ``make check`` the coverage stage
starts when the test stage has written ``build/top/done`` after its last
case, so it takes over every case.

The waivers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``resp_mem_read_exokay``, ``resp_mem_write_exokay``
     - The block issues no exclusive access (AxLOCK is 0), so no memory
       returns EXOKAY to it
   * - ``resp_host_read_exokay``, ``resp_host_write_exokay``
     - AXI4-Lite has no exclusive access, and the host port answers with
       OKAY, SLVERR or DECERR
   * - ``resp_host_read_slverr``
     - Register reads return OKAY or DECERR only (interface specification,
       section 2.1)
   * - ``fault_watchdog_x_fetching``, ``fault_watchdog_x_dma_open``,
       ``fault_watchdog_x_tile_in_array``, ``fault_watchdog_x_saving``,
       ``fault_watchdog_x_restoring``
     - A watchdog that expires with work in flight needs a limit below the
       latency of that work, and the model cannot predict how much of the
       work completes, so the cases expire the watchdog only on an event wait
       with nothing else in flight

10.3 Results
------------

The coverage figures of the ``make check`` run of this revision (section 7)
are given in the following table. The line and branch figures are those of
the unit tests alone.

===================================== ============================== ==================
Measure                               Figure                         Command
===================================== ============================== ==================
Lines of ``rtl/``, unit tests         99.3%                          ``make coverage``
Branches of ``rtl/``, unit tests      95.4%                          ``make coverage``
Cover points of the top-level cases   133 of 146 hit, 10 waived,     ``make coverage``
                                      3 known failing
===================================== ============================== ==================

The 146 points are the 115 of ``tb_cover`` and the 31 ``cover property``
lines of the RTL checkers in the top build. The points that are not hit are
named in the test plan (section 2.7) and listed in ``dv/known_failing.txt``.
The line and branch coverage of top-level cases (``COVERAGE_CASES``) was not
measured on this revision.

11. Gate-level simulation
=========================

``make gls`` runs outside CI. It checks netlists of the units in two steps,
the reset check of section 11.2 and the top-level case of section 11.3, and
it fails when either fails. Both use the ASAP7 cell models of the flow's
platform (``platforms/asap7/verilog/stdcell``, RVT) and the macro models of
``dv/models/``. Netlists and PDK files are never committed.

11.1 Netlist selection
----------------------

The netlists are taken from the flow build folders named in ``GLS_BUILDS``
(``build/syn`` and ``build/syn_full`` unless set), in that order, a layout
netlist (``6_final.v``) ahead of a synthesized one (``1_2_yosys.v``) of the
same folder. A netlist is taken only when the front-end output of its
synthesis (``1_1_yosys_canonicalize.rtlil``, which the flow writes beside it)
is identical to the front-end output of the present RTL at the wanted size.
``scripts/gls.sh`` makes that reference with ``scripts/flow.sh canon`` under
``build/gls/canon``, one Yosys front-end run of a few seconds per unit and
size, and makes it again whenever a file of ``rtl/`` or ``syn/``,
``scripts/flow.sh``, ``scripts/flist.sh`` or ``scripts/gls.sh`` is newer. A
netlist made in another clone of the same sources is therefore taken, and one
made from other sources, other parameters or other front-end settings
(defines, the kept hierarchy of the vector unit) is refused with its path and
the reason. Settings that act after the front end, such as the clock period,
are not compared. An edit that moves lines of a unit also refuses its
netlist. A layout netlist older than the front-end output beside it belongs
to an earlier synthesis and is refused too. Each netlist taken is copied to
``build/gls/``, so that a flow run in its build folder cannot change it
during a simulation build.

The reset check wants each unit at its layout size (the reduced parameters
of ``scripts/flow.sh``, ``FULL_SIZE`` unset), and the top-level case wants
every unit at full size. The layout builds of the command processor, DMA
engine, operand stager, matrix array and quantizer take the abstracts of
their sub-modules, so their netlists hold black boxes and cannot leave reset
from X. For these units the reset check takes a synthesis of the whole unit
at the same parameters (``WHOLE=1 scripts/flow.sh unit <unit>``), and the
reference front-end output is made the same way. ``scripts/gls.sh netlists``
prints the choice for both sizes. The fault unit, scheduler and host
interface have no reduced parameters, so one synthesis serves both steps.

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
widths of its unit's layout size. Icarus ignores the specify blocks of the
cell models, so the simulation has zero delay and checks no timing. The
control outputs are listed in the following table.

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
``scn_vector``         8 lanes, whole    ``arr_vec_row_ready``, ``cmd_vec_job_ready``,
                                         ``vec_quant_row_valid``, ``vec_spad_req_valid``,
                                         ``vec_fault_busy``
``scn_quantizer``      full, whole       ``vec_quant_row_ready``, ``arr_quant_save_ready``,
                                         ``wb_spad_req_valid``,
                                         ``quant_cmd_blk_done_valid``,
                                         ``quant_stg_save_ack_valid``, ``quant_fault_busy``
====================== ================= ============================================

The results are listed in the following table. The netlists were made on
the RTL before the changes of this revision to the host interface, the
scheduler, the DMA engine, the scratchpad and the write-back, with ``WHOLE=1 BUILD=build/syn NUM_CORES=1 scripts/flow.sh
unit <unit>`` and named with ``GLS_BUILDS``, and ``/usr/bin/time -v
scripts/gls.sh reset`` checked all ten in 5 min 32 s, with a peak of 9.7 GB
in the Icarus compiler of ``scn_vector``, beside placement steps of other
builds. The cells are the flow's counts (``scn_cells``) of that command.

====================== ========= ======
Unit                   Cells     Result
====================== ========= ======
``scn_fault_ctr``      14,305    pass
``scn_ctx_sched``      33,010    pass
``scn_host_if``        29,332    pass
``scn_cmd_proc``       129,253   pass
``scn_dma``            110,012   pass
``scn_spad``           28,057    pass
``scn_operand_stager`` 167,168   pass
``scn_mac_array``      261,727   pass
``scn_vector``         1,070,362 pass
``scn_quantizer``      314,380   pass
====================== ========= ======

A copy of the testbench in which ``rst_n`` is never asserted fails on the
``scn_dma`` netlist, and on the vector unit's netlist, with every control
output unknown in 17 of 17 cycles, so the check can fail. That copy was run
on earlier netlists of both units.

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
assertions and unpacked structs. Verilator has two states, so the case checks
function from a random initial state, and the check from X is the Icarus step
of section 11.2. Verilator's front end is slow on a netlist of cell
instances, so ``scripts/gls_netlist.py`` rewrites each combinational cell
instance as one assignment per output, with the expression taken from the
gate primitives of the cell's model in the platform's Verilog, and each flop
as a process (``DFFASRHQNx1`` with ``SETN`` ahead of ``RESETN``, as in the
platform's UDP). Latches, clock gates and scan flops would stay instances of
``dv/gls/asap7_seq_cells.v``, and none of the netlists holds one. The stamp of
``scripts/run_tests.sh`` covers ``rtl/`` and ``dv/tb/`` but not the
netlists, so ``scripts/gls.sh top`` removes it and the top is built again
whenever the file list or a rewritten netlist changes.

A netlist keeps the port names of its unit, so the probes of
``dv/tb/tb_probes.sv`` that bind to ``scn_ctx_sched`` and ``scn_fault_ctr``
still bind to the netlists. Yosys names each kept sub-module after its
instance path, so a bind to a sub-module of a netlisted unit finds no module
and is dropped without a message. With the command processor netlisted, the
probe of ``scn_cmd_tile_gen`` (descriptor RAM wait cycles) and the checkers
bound inside the unit are therefore not run.

The run is listed in the following table. It was made on the RTL before the
changes of this revision to the host interface, the scheduler, the DMA
engine, the scratchpad and the write-back, with the netlists of ``WHOLE=1 BUILD=build/syn scripts/flow.sh unit <unit>``
for the fault unit, scheduler and host interface, whose layout size is the
shipped size, and of ``FULL_SIZE=1 BUILD=build/syn_full NUM_CORES=1
scripts/flow.sh unit <unit>`` for the others. No layout or synthesis ran
beside it, only the placement steps of two abstract cuts (under 1 GB).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Netlists in place of RTL
     - Outcome
     - Command
   * - ``scn_host_if``, ``scn_cmd_proc``, ``scn_ctx_sched``, ``scn_dma``,
       ``scn_spad``, ``scn_fault_ctr`` (945,245 cells)
     - pass, 206 memory lines compared with no mismatch, interrupt at cycle
       1,012, 13 min 19 s for build and run, 6.8 GB in the largest process
       (the Verilator pass)
     - ``JOBS=6 TOP_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
       /usr/bin/time -v scripts/gls.sh top``

Of the 945,245 cells, ``scn_cmd_proc`` has 227,513, ``scn_dma`` 254,191 and
``scn_spad`` 386,894 at full size. In an earlier run of the same build the
summed resident memory of every Verilator and compiler process reached
13.8 GB during the C++ compiles, so the build fits the machine only when no
other large run is beside it.
Verilator reports ``UNOPTFLAT`` warnings on the netlists, because it orders
whole vectors and a vector of a netlist can feed its own other bits. The
Yosys ``check`` pass at the end of each synthesis reported no combinational
loop, so the warnings cost speed only. The case checks one GEMM from doorbell
to interrupt and covers neither errors nor resets under traffic at gate
level.

The rewrite of ``scripts/gls_netlist.py`` is a sanity check, not a proof of
equivalence. The unit tests ``fault_ctr`` and ``ctx_sched`` pass with the
rewritten netlist in place of the unit's RTL, and in Icarus the netlists of
``scn_fault_ctr``, ``scn_ctx_sched`` and ``scn_host_if`` as written and as
rewritten gave the same outputs over 3,000 cycles of random inputs after
reset. The same comparison found 3 of 8 single-gate changes of the rewritten
``scn_fault_ctr``.

12. PE checker build
====================

``make pe-chk`` builds the top once more from ``dv/tb/tb_top_pe_chk.f``,
which adds ``rtl/mac_array/pe_chk.f`` to ``dv/tb/tb_top.f``, in
``build/pe_chk/``, and runs the cases named in ``PE_CHK_CASES`` (default
``gemm_single_tile_store``) with ``scripts/run_tests.sh``. The build binds
``scn_pe_chk`` and ``scn_block_acc_chk`` to each of the 1,024 PEs and
``scn_block_acc_path_chk`` to each of the 128 span paths, and its PE code is
not folded (section 2.5). It stays outside CI, because a second top build
would run beside the test stage, which is already the longest path of a CI
run.

The run on this revision is given in the following table. It was measured
with ``JOBS=2 time make pe-chk`` beside the Yosys step of ``make synth``,
and its peak memory was not recorded. The symbol table of the generated
model holds the checker instances.

========================== ========================================================
Measure                    Figure
========================== ========================================================
Result                     ``gemm_single_tile_store`` passed, no assertion failed
Wall time, build and case  7 min 29 s
CPU time                   774 s user, 19 s system
Case alone                 3 us simulated in 2.2 s of wall time
========================== ========================================================

No other case runs with the PE checkers bound at the top level.
