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
       tiles and nothing else, so waits for a restore or for a tile's
       operands cost the holder no credit. The design review's fix of DR-10
       charged restore waits to the incoming context, and that rule made
       ``share_weighted_1124`` miss (3.14 points against 3) because the
       target counts array busy cycles. A context whose short tiles wait in
       the stager keeps its turn well past its quantum in wall time. In a
       run of ``preempt_alternate_short_dr2`` a context held the array for
       about 450 cycles on a charge of 32. The share of busy cycles stays
       exact, but the array idles during such a turn.
   * - Save rows in the write-back
     - The quantizer's write-back chooses byte, nibble and MX packing from
       the output format alone, not from the save flag. A save is written
       as raw FP32 only because the stager describes every save as FP32,
       and the quantizer unit test sends saves in FP32 only.
   * - Watchdog interrupt latency
     - The interface specification gives no latency from a watchdog
       decision to the syndrome and interrupt, so ``wdog_limit_change``
       allows 8 cycles for that path on top of the 8 cycles of the settings
       rule (it measured 4 cycles after the write response).
   * - Ring size in the case generator
     - The case generator does not refuse a batch with more descriptors
       than its ring holds, and writes a tail past the ring size, so such a
       case runs a different workload than it describes.
   * - PE checkers in the top build
     - ``scn_pe_chk`` and ``scn_block_acc_chk`` run in the ``block_acc`` and
       ``mac_array`` unit tests but not in the top-level build, because
       their per-instance messages would keep the 1,024 copies of the PE code
       apart and slow the top about twelve times (verification document,
       section 2.5).
   * - DWCONV item queue in flops on ASAP7
     - The item queue words sit in 16 ``scn_sram_sp`` instances of 4 × 128
       bits, which the wrapper keeps in flops because each is under its
       4,096-bit threshold (about 10,000 flops). The row sums sit in two
       instances of 8 × 1,024 bits that use one eighth of their macros'
       depth. Rows past ``m_valid`` in the last group of a ragged tile still
       take issue slots as padded items, which costs at most one cycle per
       kernel position.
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
   * - Vector unit timing and size
     - ``scripts/flow.sh unit scn_vector``, which now skips resource
       sharing (implementation document, section 3.2), gives 2,987,971
       cells and 413,055 flops and misses 2.5 ns with a worst setup slack
       of −1,181.0 ps (hold −19.2 ps). Its failing paths were not reported,
       because the timing step was stopped after the slack summary. Where
       the flops sit was not broken down.
   * - Unit synthesis not completed
     - ``scn_dma`` wrote its netlist (252,095 cells) but was stopped in the
       database step, so its timing is unknown; its read path
       ``scn_dma_rd`` meets 2.5 ns with 172.7 ps. ``scn_operand_stager``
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
       so its cells, flops and slack are unknown. The reduced-array fallback does not elaborate, because the
       vector unit and the quantizer require 32 rows and lanes. The array
       alone is about 23 million cells (1,024 PEs of 22,449 cells,
       ``scripts/flow.sh unit scn_pe``), which this machine cannot lay out
       flat.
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
