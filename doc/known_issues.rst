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
   * - Attention epilogues
     - Not built. The command processor accepts ATTN and issues its S and PV
       tiles, but the vector unit has no ``EPI_ATTN_S``, ``EPI_ATTN_PV`` or
       ``EPI_ATTN_LAST`` step, and its checker stops the simulation at the
       first attention block. The ``attn_*`` cases fail for this reason.
   * - VECTOR DWCONV
     - Not built in the vector unit. A DWCONV tile is never accepted, so its
       job does not complete (case ``vec_dwconv``).
   * - Failing top-level cases not yet diagnosed
     - ``fault_watchdog_expiry`` (the watchdog fault comes when no other
       context has a burst open, so the case's condition is not met),
       ``preempt_alternate_short_dr2`` (four mid-block saves of context 0
       where the case needs six) and ``reset_block_three_contexts`` (after a
       block reset in mid-traffic, context 2 reports FAULT instead of DONE on
       its second run). Each is listed in ``dv/known_failing.txt``.
   * - Top-level simulation speed
     - The full-size top simulates at about 200 cycles per second (``-O1``),
       against the ten times the ``-O0`` build (about 1,000 cycles per
       second) that was aimed at. Verilator 5.052 emits separate code for
       each of the 1,024 PEs, about 10 MB of machine code run every cycle.
       Building the PE as a library shared the code but its call overhead ate
       the saving.
   * - Fair-sharing and isolation targets
     - Not measured at the top level. ``share_weighted_1124`` needs about
       333,000 array cycles and ``iso_hp_mxfp8_64`` and ``iso_hp_mxfp4_64``
       about 70,000 cycles with eight contexts active, which at the current
       simulation speed pass the 900-second limit of one case. The scheduler
       unit test measures 0.90 points of worst deviation for 1:1:2:4 weights
       at QUANTUM 256, 64, 16 and 1 (``make test``, unit test ``ctx_sched``).
   * - CI run time
     - ``make check`` is estimated at about 70 minutes on 8 cores against
       the half hour aimed at. The full-size top takes about 18 minutes to
       build and each of the 61 top-level cases takes 3 to 6 minutes. The
       whole run was not timed on this landing.
   * - Scratchpad ready timing
     - The lane ready is formed combinationally through bank decode and
       arbitration and misses 2.5 ns by 0.47 ns at four banks
       (``scripts/flow.sh unit scn_spad``). A registered ready needs an
       interface change that every requester sees: read data a variable
       number of cycles after the handshake, writes performed at the bank
       grant, and a write-done pulse for the write-back and the DMA engine.
       It has not been made.
   * - Scratchpad anti-starvation bound
     - A request waits at most 8 + K − 1 cycles when K lanes contend for one
       bank. A bank serves one request per cycle, so no arbiter can keep the
       16-cycle bound of the plan for more than 17 contenders, and 36 lanes
       and the scrub can target one bank.
   * - Synthesis of the DMA engine, stager, vector unit and quantizer
     - ``scripts/flow.sh unit`` runs of ``scn_dma``, ``scn_operand_stager``
       and ``scn_vector`` were stopped in ABC on a heavily loaded machine,
       so their timing is unknown. The quantizer, the scheduler and the
       command processor were last synthesized before this landing's
       changes to them. The host interface and the PE meet 2.5 ns.
   * - Synthesis and layout of the whole design
     - ``make synth`` of the full design was stopped in its first coarse pass
       after 70 minutes. The array alone is about 23 million cells (1,024
       PEs of 22,449 cells, ``scripts/flow.sh unit scn_pe``). ``make pnr``
       has not completed detailed routing on any unit, and no synthesized
       netlist has run a top-level test.
   * - PE size
     - The PE grew from 6,872 to 22,449 cells when the FP8 and E4M3-scaled
       paths were added. Its wide stages are fully pipelined although a span
       arrives at most every eight cycles, so an iterative normalizer and
       frame adder would save flops.
   * - Quantizer depth
     - Every row passes the 20 prescale stages of output format 5, with its
       34 FP32 multipliers, whatever its output format.
   * - CONV scale gather rate
     - A CONV block needs at least 4 cycles of input-scale reads. It keeps
       up with MXFP4 only when the 32 rows of a tile need at most 8 reads,
       so small images with large strides and every E2M1 CONV with E4M3
       scales run below the full array rate.
   * - Formal proofs
     - The scheduler bound is a bounded check of 40 cycles, and the DMA is
       proved in its walker and read-steering modules, not as a whole.
   * - File length
     - ``scn_dma_wr.sv`` (590 lines of logic) and ``scn_cmd_ctx.sv`` (621
       lines) are at the guide of about 600 lines of logic.
