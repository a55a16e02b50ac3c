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
  tile boundaries with accumulator save and restore. A holder without a
  ready tile hands on its turn and keeps its credit for its next one.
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
  of at most 10 stages with one rounding into FP32.
- Faults stop only their context. Work in flight carries a per-context
  epoch, and a context reset completes only when nothing of the context is in
  flight. Per-context busy, stall and byte counters, read with the syndromes
  through an addressed read port of the fault unit.

The open items are listed in the known issues (Scioto-NPU Known Issues).

## Repository

| Path | Contents |
|---|---|
| `rtl/` | one directory per unit, `rtl/common` with `scn_pkg` and the shared FIFO, skid, arbiter, reset synchronizer and RAM wrapper modules, `rtl/scn_npu.f` for the whole design, `rtl/builds.txt` for the shipped builds |
| `dv/unit/` | self-checking unit testbenches |
| `dv/tb/` | top-level testbench with host, memory and interrupt models |
| `dv/model/` | Python reference model and case generator |
| `dv/tests/cases/` | top-level test cases |
| `dv/formal/` | SymbiYosys proofs |
| `dv/gls/`, `dv/models/` | gate-level testbenches and models of the ASAP7 RAM macros |
| `dv/mutants/` | the mutant table and its waivers |
| `dv/known_failing.txt` | tests known to fail, each with its reason |
| `doc/` | interface specification, microarchitecture, numerics, implementation, verification, test plan, design review, known issues |
| `include/scn_npu_regs.h` | register and descriptor header for software |
| `syn/` | OpenROAD flow configuration, constraints and Tcl scripts for ASAP7 |
| `scripts/` | scripts behind the make targets |

## Running the checks

The test command is:

```
make check
```

It runs `make lint` (Verible format, Verilator `-Wall` and slang on the
shipped build), `make test` (unit tests, reference-model tests and top-level
cases), `make elab` (Yosys latch, loop and driver checks), `make formal`
(SymbiYosys proofs), `make mutants` and `make coverage` (line, branch and
cover-point coverage) side by side, and prints `N passed, N failed`. A test
listed in `dv/known_failing.txt` is reported as known failing and does not
fail the check. The reference model needs numpy, ml-dtypes, onnxruntime and
onnx, which `.ci/run` installs into `build/venv`. The top-level build links
with gold and the unit and mutant builds compile through ccache, which
`.ci/run` installs with apt-get when they are missing.

`make synth`, `make pnr`, `make gls` and `make pe-chk` run outside CI, from
one flow configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`). `make synth` synthesizes and times the full
`scn_npu_top` with the PE group (`scn_pe_group`) taken as an abstract.
`make pnr` places and routes the layout builds one after another and fails
a build with negative setup or hold slack at the slow or fast corner, a
router DRC violation or an unrouted net. `make gls` checks in Icarus that
each unit netlist leaves reset with its control outputs known, then runs
`gemm_single_tile_store` with the unit netlists in place of their RTL.
`make pe-chk` runs one top-level case with the PE checkers bound.

## Layout builds

The full design is far past 40,000 cells, so `make pnr` lays it out unit by
unit. A unit past 40,000 cells is laid out at reduced parameters, and a unit
that no parameter brings under 50,000 cells is laid out as its largest
sub-modules, which the unit then takes as abstracts. The units are laid out
as listed in the following table, with the cells after synthesis of the
largest build of each unit (implementation document, section 6). Every
build stays under 50,000 cells.

| Unit | Parameters | Sub-module builds | Largest build, cells |
|---|---|---|---|
| `scn_host_if`, `scn_ctx_sched`, `scn_fault_ctr` | shipped | none | `scn_ctx_sched`, 32,562 |
| `scn_cmd_proc` | `NUM_CTX 2` | `scn_cmd_geom`, `scn_cmd_decode`, `scn_cmd_tile_gen` | `scn_cmd_decode`, 45,374 |
| `scn_dma` | `NUM_CTX 2`, `RD_TAGS 4`, `WR_TAGS 2`, `RESP_DEPTH 4` | `scn_dma_rd`, `scn_dma_wr` | `scn_dma_rd`, 46,276 |
| `scn_spad` | 2 banks of 256 words, lanes 6/4/4/2/2 | none | `scn_spad`, 28,057 |
| `scn_operand_stager` | `Rows 8`, `Cols 4`, `KnDepth 4` | `scn_stg_wave`, `scn_stg_walkers`, `scn_stg_conv_rows`, `scn_stg_scale_gather`, `scn_stg_slots` | `scn_stg_wave`, 44,485 |
| `scn_mac_array` | `ROWS 4`, `COLS 4`, `GROUP 2` | `scn_pe_group`, and the drain buffer `scn_mac_drain` alone at its shipped size | `scn_mac_drain`, 45,024 |
| `scn_quantizer` | shipped | `scn_quant_prescale`, `scn_quant_lane`, `scn_quant_wb`, `scn_vec_fmul` | `scn_quantizer`, 41,732 |
| `scn_vector` | `LANES 8` | 20 builds of its tile reader, function units, row pipelines and attention epilogue (`scn_vec_attn_load`, `scn_vec_attn_lane`, `scn_vec_attn_row`, `scn_vec_attn`), and `scn_vec_fmul` | `scn_vec_layernorm`, 48,331 |

## Measured results

The targets of the requirements and the sign-off runs of this revision are
listed in the following table with the command that measured each.

| Result | Target | Figure | Measured by |
|---|---|---|---|
| Utilization, 256×256×2048 MXFP4 GEMM at 200-cycle read latency | at least 80% of array cycles from doorbell to interrupt | 87.46% (32,768 of 37,466 cycles) | `make test`, case `utilization_mxfp4_256` |
| Store rate of one context alone, 65,536-byte row, all readies high | at least 90% of 64 bytes a cycle | 60.3 bytes a cycle unlimited and at `TB_RATE` 60 bytes a cycle, 59.9 with write responses after 150 to 250 cycles | `make test`, cases `store_rate_alone`, `store_rate_alone_limited` and `store_rate_alone_long_resp` |
| Fair sharing, weights 1:1:2:4, worst deviation of the `BUSY` shares per 100,000-cycle window | within ±3 points | 0.31 points (`share_weighted_1124`) and 0.41 points (`share_busy_1124`) | `make test`, cases `share_weighted_1124` and `share_busy_1124` |
| High-priority MXFP8 job under seven loaded contexts, start and completion | 1,000 cycles, 125% of standalone | 422 cycles, 103.8% (106.8% for MXFP4), and with low-priority ATTN at most 486 cycles and 105.7% | `make test`, cases `iso_hp_mxfp8_64`, `iso_hp_mxfp4_64`, `iso_hp_mxfp8_64_lp_attn` |
| Fault containment under a malformed descriptor, a window fault, a watchdog expiry, an SLVERR and a DECERR | no output bit of another context changed | none changed | `make test`, cases `fault_malformed_desc`, `fault_window_burst`, `fault_watchdog_expiry`, `fault_slverr_burst`, `fault_decerr_burst`, `fault_isolation`, `slverr_isolation` |
| CI checks | no failure | 223 passed, 0 failed, 3 known failing cover points: lint 5, elaboration 2, formal 6, 178 tests (31 unit, 4 model, 143 top-level), coverage 2 and 30 mutant rows, in 13 min 6 s | `make check` (`.ci/run`) |
| Formal proofs (partition, DMA windows, read steering and write responses, scheduler invariants and grant bound), unbounded by k-induction | pass | 6 of 6 | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 28 killed, M013 equivalent, M038 waived | `make mutants` |
| Line and branch coverage of `rtl/` | 90% | 99.3% and 95.4% | `make coverage` |
| Cover points of the test plan | every point hit or waived with a reason | 133 of 146 hit, 10 waived, 3 known failing | `make coverage` |
| Whole design at 2.5 ns, PE group as an abstract | no negative setup slack at the slow corner | 36.9 ps, 3,695,257 cells | `make synth` |
| Unit layouts at 2.5 ns | every build clean at both corners | 17 of 46 builds clean: `scn_fault_ctr`, `scn_host_if`, `scn_ctx_sched`, `scn_pe_group`, `scn_stg_scale_gather`, `scn_vec_fmul`, `scn_vec_fadd`, `scn_vec_add`, `scn_vec_convert`, `scn_vec_exp`, `scn_vec_recip`, `scn_vec_rsqrt`, `scn_vec_out_buffer`, `scn_vec_dwconv_read`, `scn_vec_reduce`, `scn_quant_wb`, `scn_quant_lane`; `scn_stg_slots` kept 2 DRC violations in two attempts, `scn_dma_wr`, laid out on this revision, missed hold at the fast corner by 6.2 ps in two attempts, and `scn_mac_drain` has no routed layout (missed) | `make pnr` (`scripts/flow.sh pnr <build>`) |
| Reset from X of the unit netlists | every control output known | all ten units pass at their layout parameters, `scn_vector` as a whole synthesis at `LANES 8` (1,070,362 cells), on the RTL before the changes of this revision (not run on this revision) | `scripts/gls.sh reset` |
| Top-level case on six full-size unit netlists (945,245 cells) | pass | pass, 13 min 19 s and 6.8 GB in the largest process, on the RTL before the changes of this revision (not run on this revision) | `scripts/gls.sh top` |
| Top-level case with the PE checkers bound | pass | pass, 7 min 29 s | `make pe-chk` |

## Release

This revision is not release 1.0. `make check` and `make pe-chk` pass on it,
and `make synth` meets 2.5 ns. `make gls` passed on earlier RTL of the
scheduler and the DMA engine and was not run on this revision. `make pnr`
fails: 17 of its 46 builds have a clean layout, `scn_stg_slots`,
`scn_dma_wr` and `scn_mac_drain` missed after their attempts, and no build
that takes abstracts has been routed. With their abstracts, `scn_vector`
misses 2.5 ns on paths between its layout builds and `scn_dma` on its buffer
admission, whose global routing also stops with overflow. The vector unit is
past its cell and flop targets. Hold on paths between units is not checked,
because the unit builds take port minimum delays that add up to more than
such a path has. The known issues give the reasons and the other open items.

## Packages

The reference model uses NumPy, ml-dtypes, onnxruntime and onnx from PyPI.
The simulators, Yosys with slang, SymbiYosys and Verible are expected on the
machine, as in the OpenROAD flow image.
