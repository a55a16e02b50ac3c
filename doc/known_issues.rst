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
   * - CONV, ATTN and VECTOR descriptors
     - Not built. The command processor rejects these opcodes as malformed
       (detail OPCODE), and the stager has no im2col.
   * - GELU and layer-normalization, softmax and depthwise epilogues
     - Not built. The GELU bit of a GEMM is ignored. The algorithms are
       specified in the numerics chapter and modelled in Python.
   * - Output format 5 (E2M1 with E4M3 scales per 16)
     - Not built in the quantizer. The block description also lacks the
       output scale pitch that its second scale run needs.
   * - Scratchpad anti-starvation bound
     - A request waits at most 8 + K − 1 cycles when K lanes contend for one
       bank, so the 16-cycle bound of the plan holds only up to 9 lanes per
       bank. Thirty-six lanes can in principle target one bank.
   * - Coverage
     - No ``coverage`` target exists yet.
   * - Formal proofs
     - The scheduler bound is a bounded check of 40 cycles, and the DMA is
       proved in its walker and read-steering modules, not as a whole.
   * - MXFP8 inputs (E4M3 and E5M2 in any pairing) and E2M1 with E4M3 scales per 16
     - Not built in the PE. A block of these formats trips the block
       accumulator's format assertion. The top-level case
       ``gemm_scale_pitch_m197``, which uses MXFP8 inputs, fails for this reason
       and is listed in ``dv/known_failing.txt``. The stager already forms the
       combined B scale of the E4M3 mode.
   * - Preemption and restore at the top level
     - The save, restore and high-priority replacement paths are tested in the
       stager, array and scheduler unit tests only. No top-level case preempts
       a context, and the fair-sharing and isolation targets are not measured.
   * - Context reset at the top level
     - Tested in the fault unit, DMA and quantizer unit tests. No top-level
       case resets a context in the middle of a tile.
   * - Timing of the scratchpad ready
     - The lane ready is formed combinationally through bank decode and
       arbitration and misses 2.5 ns by 0.47 ns at four banks
       (``scripts/flow.sh unit scn_spad``).
   * - Synthesis of the host interface, DMA engine, stager and vector unit
     - The flow's ABC mapping stalls on ``scn_host_if`` and ``scn_dma_rd``,
       the stager was stopped after 25 minutes, and the vector unit's 4,736-bit
       stage register is refused as a memory outside ``scn_sram_sp``. Their
       timing is unknown.
   * - Synthesis and layout of the whole design
     - ``make synth`` has not been run on the full design (about seven million
       cells), and ``make pnr`` has not completed detailed routing on any unit.
       No synthesized netlist has run a top-level test.
   * - CI run time
     - ``make check`` takes well over the ten minutes aimed at, because the
       full-size top (1,024 PEs) takes several minutes to build and its
       simulation runs near 100 cycles per second.
   * - File length
     - ``scn_host_if.sv``, ``scn_cmd_decode.sv`` and ``scn_dma.sv`` are past
       the guide of about 600 lines of logic and should be split.
   * - Scheduler first turn and small quanta
     - A context whose turn starts in the first cycle after reset gets no
       credit for that turn. With a QUANTUM below the charge of one tile, a
       context skips whole rounds until its deficit is positive.
