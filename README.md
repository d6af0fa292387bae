# Bozcaada-NPU

Bozcaada-NPU is a row-stationary neural-network accelerator IP in
SystemVerilog. A 16x16 array of processing elements runs 1,024 INT8
multiply-accumulates per cycle, fed from a 256 KiB global buffer of 32
banks. Layers are described by 128-byte descriptors in a ring in memory and
run by a command processor behind an APB register slave. All tensor,
descriptor and record traffic uses one 256-bit AXI4 master, and one level
interrupt reports completion. The target clock is 533 MHz on ASAP7.

```
            APB                                   AXI4 (256-bit)
             |                                          |
         +---+----+      +---------+      +-------------+-----------+
         | bz_csr |<---->| bz_cmd  |----->|         bz_dma          |
         +---+----+      +----+----+      |  read engine  write eng |
             |                |           +------+-----------+------+
            irq               v                  |           ^
                         +---------+      +------v-----------+------+
                         | bz_seq  |----->|  bz_glb  32 x 8 KiB     |
                         +----+----+      +--+-----+-----+------+---+
                              |              |     |     ^      ^
                   pass cmds  v              v     v     |      |
                         +---------+   +---------+ |  +--+---+  |
                         | bz_feed |-->| bz_noc  |-+->|bz_ppu|--+
                         +---------+   +----+----+    +------+
                                            |   ^ psum out
                                  filter,   v   |
                                  ifmap +----------------+
                                        | bz_arr 16 x 16 |
                                        | bz_pe, chains  |
                                        +----------------+
```

Each unit and each part of the flow has an engineering note in `doc/`, cited
below by its title. The ports, registers, descriptor and arithmetic are
specified in the Interface specification, and the connections between the
units in the Microarchitecture note.

## Release 1.0

Release 1.0 contains the RTL of `bz_top` and its units, the C reference model,
the unit and top-level testbenches, the formal harnesses, the table of planted
faults, and the synthesis and layout scripts with one config and one SDC
(`syn/config.mk`, `syn/constraints.sdc`). The layouts of the reduced build are
made by `make pnr` and given in their own table below. The same RTL gives two
builds:

| Build | Array | Global buffer | PPU lanes | Used by |
|---|---|---|---|---|
| full | 16x16 | 32 banks, 256 KiB | 32 | `make lint`, `make elab`, the unit and top-level tests, `make synth` |
| reduced | 4x4 | 4 banks, 32 KiB | 8 | `make lint`, `make elab`, three top-level tests and the mutant runs, `make pnr`, the gate-level runs |

The latest clean-checkout run of `.ci/run` on this RTL had `make lint` and
`make elab` clean, `make test` at 163 passed and 0 failed, with the known
failures `pe_straddle`, `top_conv_ce2_s7` and `top_dw_perf`, and `make
mutants` at 68 of 68 rows killed. The three rows added since, for the
registered flush of `bz_arr`, were run alone and killed. The figures of the
`make test` targets below come from that run.

### Targets

The performance targets are measured from the first descriptor fetch to the
completion interrupt, with 200-cycle read latency and 10% random
backpressure, on the full build with the mapper's folding.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| 3x3 stride-1 convolution, 28x28x64 to 64 | at least 85% of peak INT8 MACs | 90.4% (31,205 cycles) | `make test-top_conv_perf` |
| 3x3 stride-2 depthwise layer on 56x56x64 | at least 45% of peak INT8 MACs | 4.5% (9,902 cycles), missed (known issues) | `make test-top_dw_perf` |
| Fully connected at batch 16 (1024 to 1024) | at least 90% of AXI read bandwidth | 90.6% (33,798 R beats in 37,320 cycles) | `make test-top_fc_bw` |
| Fully connected at batch 256 (512 to 512) | at least 80% of peak INT8 MACs | 90.1% (72,713 cycles) | `make test-top_fc_perf` |
| The convolution above with 4-bit weights | none | 65.6% of 2,048 MACs per cycle (21,513 cycles) | `make test-top_w4_perf` |
| Full-size block synthesized and timed at 533 MHz, slow corner | no negative slack | +332 ps worst slack before placement, 7,244,068 cells, on the row stage before its output register (not run since) | `make synth` |
| Layout of the reduced build from one config and SDC, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | the layout table below | `make pnr` |
| Synthesized reduced netlist passes a top-level test | pass | `top_smoke` passed on the row stage before its output register, and `top_random_small_s1` on an earlier RTL; neither was run again (known issues) | `make gls-top-sim` (`GLS_TOP_TEST` selects the test) |
| The same netlist started from X in Icarus leaves reset with every control output known | pass | pass, on all 507 edges after reset, on the row stage before its output register (not run since) | `make gls-top-reset` |
| Reference model against onnxruntime on random shapes | twenty shapes agree | 302 of 302 shapes agree | `make test-model_onnx test-onnx_conv_modes test-onnx_post test-onnx_fc test-onnx_crosses` |
| Line and branch coverage of the RTL | 90% | 99.3% of lines, 98.7% of branches, on the row stage before its output register (not run since) | `make coverage` |
| Planted one-line faults | 30, at most two waived | 93 rows, 87 killed, 6 proved equivalent, none waived | `make mutants-all` |

### Verification

The top-level tests compare every output byte, completion record and access
counter of each completed layer with the reference model, and the
receptive-field tests check that every output sums its field once across all
folds. The method and results are in the Verification note, and the proofs in
the Formal proofs note. The unit tests also measure the rate of each unit,
listed in the unit's note.

| Check | Result | Make target |
|---|---|---|
| Layers of every mode through the RTL, descriptor to interrupt (about twenty shapes each, directed cases and the 105 stride, kernel and padding crosses) | every output byte, record and counter equal to the model | `make test` |
| Errors, aborts, resets and ring wrap under traffic | records, registers, stop bounds and `RESUME` as specified | `make test` |
| Functional coverage of the top-level runs | 316 of 341 bins, the other 25 unreachable with their reasons | `make coverage` |
| Formal proofs | GLB same-word order and grant correctness, the parts of the 128-cycle grant bound (their composition is argued in the note), NoC multicast delivery in the global and row stages, the sequencer's mark queue and its parameter load (given a start rule asserted in simulation), all proved by k-induction. DMA beat tracking checked by bounded model checking to depths that hold every run of its harness | `make formal`, `make formal-dma-read_stall`, `make formal-dma-write_stall` |
| Further seeds 1001 to 1020 | 1,500 unit runs and 1,140 top-level runs on earlier RTL, and seed 1001 of the 68 top-level tests on this RTL. Every failure was a known one (`pe_straddle`, `top_conv_ce2_s7`), the earlier stimulus of `top_rready_low` or a fault of a bench, since fixed | `make regress SEEDS=20` |
| Gate-level runs of the laid-out `bz_csr` and `bz_cmd` netlists of the table below, and of an earlier `bz_pe` layout, from X (the `bz_pe` accumulators from random bits) | pass | `make gls` (Implementation, "Gate-level results") |

## Building and testing

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, Python 3
with numpy, onnx and onnxruntime (installed by `.ci/run` into `build/venv`),
and OpenROAD-flow-scripts for the implementation targets. The test command is

```
make -j4 lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make test` | every self-checking unit and top-level test, ending with `N passed, M failed` |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven and multiply driven nets |
| `make test-<name>` | one test |
| `make mutants` | the CI share of the planted faults (Mutation testing) |
| `make mutants-all` | every planted fault and the `eqy` proofs of the equivalent ones, outside CI |
| `make coverage` | line, branch and functional coverage, outside CI |
| `make regress SEEDS=N` | every seeded test on N further seeds (`REGRESS_SET=unit` or `top` for one side), outside CI |
| `make formal` | the SymbiYosys proofs of `dv/formal`, outside CI |
| `make synth` | full-size synthesis unit by unit and timing of the whole block, outside CI |
| `make pnr` | layout of the reduced build, outside CI |
| `make gls`, `make gls-top-reset`, `make gls-top-sim` | gate-level runs of a laid-out unit and of the synthesized reduced block, outside CI |

`.ci/run` installs what the checks need, runs the test command and then
`make mutants`, which reuses the verdicts of `make test`. The implementation
targets are described in the Implementation note.

## Features

- One layer at a time from a descriptor ring: fetch with two-deep prefetch,
  legality check with the failing rule reported, barrier and fence,
  completion records in ring order, level interrupt with W1C status.
- Convolution with INT8 or 4-bit weights, strides 1 to 4, kernels from 1x1 to
  11x11 (R and S independent), zero padding on each side, pointwise and
  depthwise (`DWCONV`) layers and channel counts that are not a multiple of
  four. The folding is chosen per layer in the descriptor: several vertical
  passes with psum read-modify-write through the buffer, several horizontal
  passes, passes that wrap over two output-channel blocks or several
  depthwise channel groups, and output-row tiles.
- Fully connected layers and batched matrix multiply (`FC` with up to 4,096
  independent products, each with its own DRAM strides) with INT8 or 4-bit
  weights, output-width (batch) tiles, and weights either resident in the
  buffer or streamed per pass through a ring of bank-sized slots (`WSTREAM`).
- Post-processing with bias, per-channel multiplier and shift with round half
  to even, saturation, residual add, clamp (ReLU, ReLU6, clip), and 2x2 and
  3x3 max and average pooling at stride 1 or 2 and padding 0 or 1, over
  tiles defined in pooled rows.
- 256-bit AXI4 DMA with 4-D strided transfers, unaligned bases, merged
  16-beat bursts, 32 reads in flight and in-order write completion.
- Illegal descriptors, SLVERR and DECERR on every kind of transfer, and abort
  under traffic, each with the specified records and registers, and `RESUME`
  with the next descriptor.
- 64-bit access and stall counters behind the APB registers. The reference
  model predicts every access counter for the chosen folding.

## Layout of the reduced build

`make pnr PNR_UNITS=<design>` on the reduced build at 533 MHz. `bz_dma`,
`bz_arr` and `bz_ppu` are past the 40,000 cells of one layout and are laid
out as parents of separately laid out blocks (Implementation, "Layout"). A
design passes when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at WC or BC. Cells include the hold
buffers. The port delays are taken from the design's own clock at each
corner, with one 20 ps hold figure on both sides of a connection
(Implementation, "Constraints"). The table gives every design laid out under
these constraints and the present RTL.

| Design | Cells | Die um2 | WC setup / hold ps | BC setup / hold ps | Result |
|---|---|---|---|---|---|
| `bz_csr` | 7,137 | 2,712 | +443.8 / +40.9 | +685.9 / +26.1 | pass |
| `bz_cmd` | 30,552 | 10,830 | +145.4 / +34.6 | +656.6 / +24.9 | pass |
| `bz_dma_rd_data` (block of `bz_dma`) | 21,349 | 6,803 | +106.0 / +59.9 | +462.8 / +36.8 | pass |
| `bz_dma_wr` (block of `bz_dma`) | 26,866 | 15,987 | +198.9 / +49.8 | +572.9 / +4.8 | pass |
| `bz_feed` | 28,730 | 24,591 | +193.5 / +38.6 | +792.5 / +11.5 | pass |
| `bz_noc` | 39,707 | 13,546 | +409.6 / +31.8 | +850.7 / +20.3 | pass |
| `bz_pe` (block of `bz_arr`) | 24,272 | 9,187 | +326.5 / +39.8 | +848.4 / +7.7 | pass, second attempt |
| `bz_noc_row` (block of `bz_arr`) | 11,111 | 4,069 | +426.8 / +31.8 | +914.7 / +26.3 | pass |
| `bz_seq` | 39,186 | 13,878 | +208.4 / +39.9 | +661.9 / +26.0 | pass |
| `bz_ppu_lane` (block of `bz_ppu`) | 4,283 | 1,522 | +202.7 / +7.7 | +798.0 / +14.5 | pass |
| `bz_ppu_pool` (block of `bz_ppu`) | 24,326 | 11,779 | +256.5 / +25.9 | +809.6 / +4.8 | pass |

The first attempt of the `bz_dma` parent did not get through global
routing, the `bz_arr` parent misses setup on its reset input, the first
attempt of `bz_glb` was stopped unfinished in detailed routing, and `bz_ppu`
has not been laid out under these constraints (known issues).

## Known issues

- The depthwise target is missed at 4.5% of peak (`make test-top_dw_perf`, a
  known failure of `make test`), because the 256-bit port alone bounds the
  layer at about 6.8%.
- `pe_straddle` hangs (a known failure of `make test`), because windows with
  `ce` of 3, 5 or 7 straddle a 4-entry part of the PE's ifmap FIFO, and rule
  5 (`FOLD`) of the Interface specification refuses those shapes
  (`make test-top_illegal_rules`).
- A legal convolution (C 16, M 27, 20x28 input, 6x7 kernel, the mapper's
  `ce` of 2) completes correctly but at 3.1% of peak, with no AXI beat for
  more than the testbench's 200,000-cycle bound (`make
  test-top_conv_ce2_s7`, a known failure), because at `S ce = 14` the
  16-entry ifmap FIFO of a PE takes a half only when the PE is about to
  stall, and the row stage serves one PE at a time (Processing element, "Ifmap").
- A convolution folded by the mapper to `ce` 8 in block order (C 63, M 30,
  16x22 input, 5x1 kernel at stride 3, `p4` 2, `S ce` of 8) is correct but
  takes 13,884 cycles, 2.9% of peak, with a `STALL_PE` count of 1,093,644
  (`build/test/top_build_full/sim +test=top_conv_ce2_s7
  +shape=63,30,16,22,5,1,3,1,0,0,0 +fold=2,8,10,12,3`). The row stage before
  its output register took the same 13,884 cycles. The cause has not been
  traced, and no test bounds the cycles of woven passes.
- `bz_glb` and `bz_ppu` have no finished layout under the present port
  delays, because a layout of one design takes up to an hour on eight cores
  and the largest detailed routes have to run one at a time. The first
  attempt of `bz_glb` was stopped in the third iteration of detailed routing
  with 2,521 violations left. After global routing it had +297.0 ps of setup
  slack at WC and one hold path at -5.4 ps at BC, from a write-data register
  to a bank macro (Implementation, "Misses"). The blocks of `bz_ppu` were
  laid out again and passed with the figures of the table.
- The `bz_dma` parent has no layout. Packed to 45%, its first attempt under
  the present port delays still had overflow in global routing after 25 of
  its 30 congestion iterations, where the run was stopped unfinished
  (Implementation, "Misses"). Its read-buffer macros now keep 6 um at their
  pin edges, which no layout has tried yet.
- The `bz_arr` parent misses setup after two attempts. In the second, with
  its row stages and PEs as blocks, the worst slack at WC after global
  routing was -322.8 ps on 15 paths from the `rst_n` input to the `rst_n`
  pins of the PEs, because the input is given 30% of the period after the
  parent's late-clocked flip-flops and then crosses the die (Implementation,
  "Misses"). Its detailed route passed 22.7 GB with four threads at a fifth
  of its first iteration and was stopped. Registering `rst_n` once per row
  in the parent, as the flush is, would end the input at flip-flops beside
  the port, and the weight RAM's address check, which starts at the second
  clock edge, may then have to start one edge later.
- The DMA formal harness ties `i_abort` low, because its environment flushes
  only after an error report and would have to model the abort flush of
  `bz_cmd`. The abort cut is checked by the DMA unit bench and the top-level
  abort tests.
- Timing of the full-size block is from before placement, because only the
  reduced build is laid out.
- The hold budgets of the ports leave nothing for clock skew between units.
  A sending unit is held to 20 ps after its own clock and a receiving unit
  assumes 20 ps after its own, so two units compose only where the top-level
  tree clocks their flip-flops together (Implementation, "Constraints"), and
  no top-level layout has checked that.
- The top-level netlist test runs two-state in Verilator with its own flop
  model (`dv/top/gls_dff.v`), because the PDK's flop primitive races there,
  so the check from X covers reset only (`make gls-top-reset`).
- One tie net of `bz_feed` reaches 1,794 terminals across the die with no
  noise analysis, because spread tie cells could not be legalized beside its
  lane memories.
- Convolution passes with `ce` of 2 or more and `p4 (S + 7 - 16 / ce) > 16`
  read each stored ifmap word `ce` times and send one bus word per `ce`
  cycles, because block order would overrun the psum scratchpad.
- Fully connected passes with `ce` below 8 send one bus word per `8 / ce`
  cycles, because the feeder reads one word per position and row.
- The mapper's fully connected time estimate is 6.6% low at batch 16
  (`make test-top_fc_bw`), because it assumes a fully busy read channel.
- Deadlock freedom of the feeder's block order rests on analysis and the
  top-level runs, because no formal harness covers the feeder.
- The DMA beat checks are bounded model checks at the smallest size at which
  transfers collide, because the time per frame grows with the commands in
  flight, so larger runs are checked in simulation only.
- The DMA stall tasks run alone (`make formal-dma-read_stall`,
  `make formal-dma-write_stall`), not in `make formal`, because of their run
  time.
- NoC columns 8 to 15 are covered in simulation only, because the formal row
  stage has two columns.
- `make formal` and `make coverage` run outside CI, because of their run time
  (Formal proofs, "Results", and Verification, "Coverage").
- `make mutants` leaves out the DMA and NoC rows, because each rebuilds most
  of its bench, and the rows killed by top-level tests and the `eqy` proofs,
  which take a top-level build or a proof each (Mutation testing, "Running").
- Of the mutant rows only the CI share was run on this RTL, because the
  complete `make mutants-all` run predates the last changes to `bz_dma`,
  `bz_seq` and `bz_cmd` (Mutation testing, "Results").
- The further seeds 1002 to 1020 and the unit side of the seed runs, and
  `top_random_small_s1` on the top-level netlist, predate the abort cut in
  `bz_cmd` and `bz_dma`, because only seed 1001 of the top-level tests and
  `top_smoke` on the netlist were run again (the netlist build of
  `top_random_small_s1` ran out of memory beside the layouts).
- `make synth`, `make coverage` and the gate-level runs predate the row
  stage's output register and the registered flush of `bz_arr`, because the
  layouts left no memory for them. On the present RTL `make test`, the CI
  share of the mutant rows, five seeds of the woven tests and seed 1001 of
  the top-level seed runs were run (Verification, "Further seeds").
- The `eqy` proof of mutant M67 covers four columns, because the 16-column
  unit has not been run through `eqy`.
- The mutant runner is two scripts of 672 lines together, because the fault
  generators were kept line for line.
- Two `cg_error` crosses, a record-write error while tensor writes are
  outstanding, are unreachable, because a later layer's first write waits for
  every earlier write, records included.
- The `R` and `B` backpressure bins are hit only by `top_rready_low`, because
  only a full error-report queue holds `RREADY` and `BREADY` low.
- The parameter load's wait in `bz_seq_load` is proved unreachable only under
  a premise that `tb_bz_seq` asserts, because no proof covers that premise.
- The further-seed run of the unit tests predates the last changes to
  `bz_dma`, `bz_seq` and `bz_ppu`, and that of the top-level tests predates
  the present error environment, because neither run was repeated after
  those changes, apart from the top-level tests added or changed since
  (Verification, "Further seeds").
- The reference model predicts no stall counter, because stalls depend on
  timing, so the tests only print them.
- After a record-write error the next layer can write 32 or 8 bytes of its own
  output, with correct data, before the block halts, because the Interface
  specification gives no stop bound for record errors.
