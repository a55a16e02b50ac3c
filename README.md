# Scioto-NPU

Scioto-NPU is an eight-context microscaling inference accelerator IP written
in synthesizable SystemVerilog. A 32×32 output-stationary array performs 4,096
E2M1 or 1,024 INT8 multiply-accumulates per cycle into FP32. A 1 MiB banked
scratchpad, a 32-lane FP32 vector unit, a quantizer and a 512-bit AXI4 memory
port complete the datapath. Up to eight virtual machines share the block, each
through its own context page, descriptor ring, scratchpad partition, memory
windows and interrupt line.

## Block diagram

```
           AXI4-Lite host                                    irq[7:0]
                 |                                               ^
        +--------v--------+    +------------------+    +---------+--------+
        | scn_host_if     |--->| scn_cmd_proc     |<-->| scn_fault_ctr    |
        | manager page,   |    | rings, checks,   |    | faults, epochs,  |
        | 8 context pages |    | queues, tiles    |    | resets, counters |
        +-----------------+    +---+---------+----+    +------------------+
                                   |         |
                      fetch, jobs  |         | tiles     +----------------+
                 +-----------------v+       +v-------+   | scn_ctx_sched  |
  AXI4 512-bit <-| scn_dma          |       | stager |<--| DRR, priority, |
  memory port  ->| tags, windows,   |       +---+----+   | watchdogs      |
                 | seams, buckets   |           |        +----------------+
                 +--------+---------+           v
                          |           +-------------------+
                 +--------v---------+ | scn_mac_array     |
                 | scn_spad         | | 32x32 PEs with    |
                 | 32 banks x 32 KiB|<| block accumulators|
                 | granule checks   | +---------+---------+
                 +--------^---------+           v
                          |           +-------------------+
                          +-----------| scn_vector,       |
                          write-back  | scn_quantizer     |
                                      +-------------------+
```

## Features

- AXI4-Lite host port with one manager page and eight 4 KiB context pages,
  doorbells, ring registers, status, fault syndrome and one level interrupt
  per context.
- Descriptor rings with wrap bits and 64-byte descriptors of all seven
  opcodes (NOP, DMA_LOAD, DMA_STORE, GEMM, CONV, ATTN, VECTOR), descriptor
  checks with detail codes, per-context DMA and compute queues, sixteen
  counting events per context, fences, and the overlap rule between compute
  jobs.
- One shared tile generator for GEMM, CONV (one GEMM per group), ATTN (S
  and PV tiles per key tile) and VECTOR tiles, issuing tiles of one context
  back to back.
- Two-level deficit round-robin scheduling on array cycles with a
  high-priority budget per window, a per-context watchdog, and preemption at
  tile boundaries with accumulator save and restore. The scheduler is
  work-conserving: a holder without a ready tile hands on its turn and keeps
  its credit for its next one.
- AXI4 master with 32 read and 16 write tags, 3-D strided byte-granular
  transfers, seam merging of split scratchpad words, four windows and a token
  bucket per context, and the stream ID on AxUSER.
- 1 MiB scratchpad in 32 banks with a granule check on every access and a
  hardware scrub when a context is enabled.
- Operand stager with implicit im2col (stride, dilation, padding, groups),
  K×N transposition, E2M1 unpacking and block-aligned scale streams.
- 32×32 array whose PEs take INT8, MXFP8 (E4M3 and E5M2 in any pairing),
  MXFP4, and E2M1 with E4M3 scales per 16 and FP32 tensor scales, with exact
  block sums and one round to nearest even per 32 K-elements, NaN scales,
  subnormals and extended-range scale sums.
- Vector unit with the INT8 column scale, bias, ReLU and GELU epilogue, the
  attention epilogues (row maximum, exponent, row sum and online rescaling
  of running sums and outputs, all resident in the scratchpad), and VECTOR
  ELEMENTWISE, SOFTMAX, LAYERNORM and DWCONV jobs.
- Quantizer writing FP32, INT8, MXFP8 (E4M3, E5M2), MXFP4 and E2M1 with
  E4M3 scales per 16.
- Exponential, reciprocal and reciprocal square root as fixed-point units
  of at most 10 stages with one rounding into FP32, within 0.52 ulp of
  float64.
- Faults stop only their context. Work in flight carries a per-context
  epoch, and a context reset completes only when nothing of the context is in
  flight. Per-context busy, stall and byte counters, read with the syndromes
  through an addressed read port of the fault unit.

Open items are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Repository

| Path | Contents |
|---|---|
| `rtl/` | one directory per unit, `rtl/common` with `scn_pkg`, `rtl/scn_npu.f` for the whole design |
| `dv/unit/` | self-checking unit testbenches |
| `dv/tb/` | top-level testbench with host, memory and interrupt models |
| `dv/model/` | Python reference model and case generator |
| `dv/tests/cases/` | top-level test cases |
| `dv/mutants/` | the mutant table |
| `doc/` | interface specification, microarchitecture, verification, design review, known issues |
| `include/scn_npu_regs.h` | register and descriptor header for software |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Running the checks

The test command is:

```
make check
```

It runs `make lint` (Verible format, Verilator `-Wall` and slang on the
shipped build), `make test` (unit tests, reference-model tests and top-level
cases), `make elab` (Yosys latch, loop and driver checks), `make formal`
(SymbiYosys proofs), `make mutants` and `make coverage` (line, branch and
cover-point coverage) side by side, and prints `N passed, N failed`. A test listed in `dv/known_failing.txt` is
reported as known failing and does not fail the check. The reference model
needs numpy, ml-dtypes, onnxruntime and onnx, which `.ci/run` installs into
`build/venv`. The unit and mutant builds compile through ccache, which
`.ci/run` installs with apt-get when it is missing.
`make synth`, `make pnr`, `make gls` and `make pe-chk` run outside CI, from
one flow configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`). `make synth` synthesizes and times the full
`scn_npu_top` with the PE group (`scn_pe_group`) taken as an abstract.
`make gls` checks in Icarus that each unit netlist leaves reset with its
control outputs known, then runs `gemm_single_tile_store` with the unit
netlists in place of their RTL. `make pe-chk` runs one top-level case with
the PE checkers bound.

`make pnr` places and routes the layout builds of `scripts/flow.sh` one
after another, and `scripts/pnr_report.py` fails a build with negative setup
or hold slack at the slow or fast corner, a router DRC violation or an
unrouted net. Units past 50,000 cells are laid out at reduced parameters,
and a unit that no parameter brings there is laid out as its largest
sub-modules, which the unit then takes as abstracts. The builds are listed
in the following table with their cells after synthesis at 2.5 ns
(`scripts/flow.sh unit <build>`; a figure marked † comes from Yosys alone,
with the build's abstracts as black boxes or in the synthesis that cut its
abstract, implementation document, section 6.3).

| Build | Parameters, abstracts | Cells |
|---|---|---|
| `scn_fault_ctr` | shipped | 14,305 |
| `scn_ctx_sched` | shipped | 32,562 |
| `scn_host_if` | shipped | 29,332 |
| `scn_cmd_geom` | shipped | 28,591 |
| `scn_cmd_decode` | `NUM_CTX 2`, `scn_cmd_geom` abstract | 45,374 |
| `scn_cmd_tile_gen` | `NUM_CTX 2` | 25,725 |
| `scn_cmd_proc` | `NUM_CTX 2`, decode and tile generator abstracts | 29,961 |
| `scn_dma_rd` | `NUM_CTX 2`, `RD_TAGS 4` | 46,638 |
| `scn_dma_wr` | `NUM_CTX 2`, `WR_TAGS 2`, `RESP_DEPTH 4` | 41,646 |
| `scn_dma` | `NUM_CTX 2`, `RD_TAGS 4`, `WR_TAGS 2`, read and write path abstracts | 21,553 |
| `scn_spad` | 2 banks of 256 words, lanes 6/4/4/2/2 | 28,057 |
| `scn_stg_wave` | `Rows 8`, `Cols 4`, `KnDepth 4` | 40,528 |
| `scn_stg_conv_rows`, `scn_stg_scale_gather` | `Rows 8` | 27,648, 10,697 |
| `scn_stg_walkers`, `scn_stg_slots` | `Rows 8`, `Cols 4` | 37,497, 13,422 |
| `scn_operand_stager` | `Rows 8`, `Cols 4`, wave, walker and slot abstracts | 32,917 |
| `scn_pe_group` | `GROUP 2` | 30,851 |
| `scn_mac_drain` | shipped | 45,003 |
| `scn_mac_array` | `ROWS 4`, `COLS 4`, `GROUP 2`, group abstracts | 13,226 |
| `scn_vec_fmul`, `scn_quant_lane` | shipped | 5,896, 1,296 |
| `scn_quant_prescale`, `scn_quant_wb` | shipped | 16,963, 18,948 |
| `scn_quantizer` | shipped, prescale, lane and write-back abstracts | 41,057 |
| `scn_vec_dwconv_mac` | `LANES 8`, `RD_LANES 2`, multiplier abstracts | 47,534 † |
| `scn_vec_dwconv_read` | `RD_LANES 2` | 16,405 |
| `scn_vec_dwconv`, `scn_vec_job` | `LANES 8`, `RD_LANES 2`, DWCONV abstracts | 8,419 †, 14,449 † |
| `scn_vec_exp`, `scn_vec_recip`, `scn_vec_rsqrt` | shipped | 16,729 †, 8,142 †, 12,251 † |
| `scn_vec_gelu`, `scn_vec_softmax` | shipped, exponential and reciprocal abstracts | 37,369, 27,244 |
| `scn_vec_func` | shipped, GELU lane abstracts | 31,592 † |
| `scn_vec_reduce`, `scn_vec_layernorm` | shipped, the layer normalization with rsqrt and sum tree abstracts | 14,280 †, 48,331 |
| `scn_vec_out_buffer`, `scn_vec_fadd` | `WIDTH 1282`, `AHEAD 1` | 12,696, 2,425 |
| `scn_vec_norm` | shipped, softmax, layer normalization, buffer and add abstracts | 41,836 † |
| `scn_vec_attn` | shipped, exponential and reciprocal abstracts | 171,935 (past 50,000) |
| `scn_vec_convert`, `scn_vec_add` | shipped | 8,548, 2,267 |
| `scn_vector` | `LANES 8`, tile reader, pipeline, converter and add abstracts | 43,084 † |

Which of these runs have completed, and with what result, is recorded in
the implementation and verification documents and in the known issues.

## Release

This revision is not release 1.0, and the known issues give the reasons.
`make pnr` does not pass, because most layout builds have not been laid
out, `scn_ctx_sched` kept two router DRC violations and `scn_mac_drain` a
hold violation after two attempts each, and the attention epilogue of the
vector unit has no layout build under 50,000 cells. `make gls` fails,
because the vector unit has no netlist for its reset check. The vector unit
is also past its cell and flop targets. `make synth` and `make pe-chk` pass,
and so does the gate-level top-level case.

## Measured results

The following results were measured with the make target named in each row.

| Result | Target | Figure | Measured by |
|---|---|---|---|
| Utilization, 256×256×2048 MXFP4 GEMM at 200-cycle read latency, array cycles counted by the testbench | at least 80% | 87.4% (32,768 of 37,489 cycles) | `make test`, case `utilization_mxfp4_256` |
| Fair sharing, 1:1:2:4 weights, worst deviation per 100,000-cycle window | within ±3 points | 0.08 points at the top level; 0.41 points in the scheduler unit test | `scripts/run_tests.sh` (behind `make test`), case `share_weighted_1124` and unit test `ctx_sched` |
| High-priority start and completion under seven loaded contexts | 1,000 cycles, 125% | 422 cycles, 103.8% (MXFP8) and 106.8% (MXFP4); with low-priority ATTN at most 488 cycles and 105.7% | `scripts/run_tests.sh` (behind `make test`), cases `iso_hp_mxfp8_64`, `iso_hp_mxfp4_64`, `iso_hp_mxfp8_64_lp_attn` |
| Work conservation, idle scheduler while a context has a tile ready | the bound of the interface specification, 32 cycles | 4 cycles at most (122 runs) | `make test`, case `sched_work_conserving` |
| Epilogue rate of attention blocks with 32 valid keys per tile | at most 8 cycles per row | 7.75 cycles per row | `make test`, case `attn_epilogue_rate_dr15` |
| Exponential, reciprocal and reciprocal square root against float64 | 1.05 ulp | 0.523, 0.512 and 0.518 ulp | `python3 dv/model/tests/test_numerics.py --full` |
| Vector unit size at 32 lanes | at most 1,000,000 cells and 120,000 flops, 2.5 ns | 1,638,383 cells and 177,439 flops (missed), 43.2 ps of slack | `scripts/flow.sh unit scn_vector` |
| Whole-design setup slack at the slow corner, 2.5 ns, PE group as an abstract | no negative slack | 230.5 ps (3,673,237 cells; worst path into every unit in the implementation document, section 7.2) | `make synth` |
| Clean unit layouts at 2.5 ns (every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners) | every build of `make pnr` | 9 of 44 builds: `scn_fault_ctr`, `scn_host_if`, `scn_quant_lane`, `scn_vec_fmul`, `scn_stg_scale_gather`, `scn_vec_add`, `scn_vec_fadd`, `scn_vec_convert`, `scn_vec_exp` (missed, implementation document, section 6.2) | `scripts/flow.sh pnr <build>` (behind `make pnr`) |
| Gate-level top-level case, `gemm_single_tile_store` with six full-size unit netlists (944,703 cells) | pass | pass, 10 min 28 s and 6.8 GB in the largest process | `make gls` (`scripts/gls.sh top`) |
| PE checkers bound in a top-level build, `gemm_single_tile_store` | pass | pass, 6 min 59 s | `make pe-chk` |
| Fault containment, other contexts' outputs under a malformed descriptor, a window fault, a watchdog expiry, an SLVERR and a DECERR | unchanged | unchanged | `make test`, cases `fault_window_burst`, `fault_watchdog_expiry`, `fault_malformed_desc`, `fault_slverr_burst`, `fault_decerr_burst`, `fault_isolation`, `slverr_isolation` |
| Token bucket, bytes per cycle at a configured 16.0 | within the bounds of the interface specification | 16.255 over 17,159 cycles | `make test`, case `tbkt_rate_window` |
| Low-priority read and write bursts open at once | at most 14 and 4 | 14 and 4 | `make test`, case `tbkt_lp_tag_caps` |
| Scratchpad longest wait under full contention, 36 lanes | 16 cycles | 15 cycles | `make test`, unit test `spad` |
| Line and branch coverage of `rtl/` over the unit tests | 90% | 99.3% and 95.6% | `make coverage` |
| Line and branch coverage of `rtl/` over the unit tests and 18 top-level cases | 90% | 99.6% and 96.6% on the previous revision | `make coverage` with `COVERAGE_CASES` (verification document, section 10.3) |
| Cover points of the test plan over the top-level cases | every point hit or waived with a reason | 125 of 136 hit, 10 waived, 1 missed (known issues) | `make coverage` |
| Formal proofs (partition, DMA windows, read steering and write responses, scheduler invariants and grant bound), all unbounded by k-induction | pass | 6 of 6 | `make formal` |
| Top-level simulation speed, `mxfp4_square_64` | ten times the `-O0` build (about 1,000 cycles/s) | about 1,770 cycles/s (2,400 cycles in 1.38 s) on the previous revision, measured beside seven other cases, not alone on an idle machine | binary of `make test` |

Every top-level case and the known failures are listed in
[doc/test_plan.rst](doc/test_plan.rst) and
[doc/known_issues.rst](doc/known_issues.rst).

## Packages

The reference model uses NumPy, ml-dtypes, onnxruntime and onnx from PyPI. The
simulators, Yosys with slang, SymbiYosys and Verible are expected on the
machine, as in the OpenROAD flow image.
