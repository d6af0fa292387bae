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

The interface, register map, descriptor and arithmetic are specified in
`doc/interface.rst`, the unit connections in `doc/microarchitecture.rst`, and
each unit has an engineering note in `doc/`.

## Building and testing

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, Python 3
with numpy, onnx and onnxruntime (installed by `.ci/run` into `build/venv`),
and OpenROAD-flow-scripts for the implementation targets.

The test command is

```
make -j4 lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the reduced build (4x4 array, 4 banks, 8 PPU lanes) |
| `make test` | every self-checking unit and top-level test, ending with `N passed, M failed` |
| `make elab` | Yosys reads both builds and fails on latches, loops, undriven and multiply driven nets |
| `make test-<name>` | one test |
| `make mutants` | the CI share of the planted faults in copies of the RTL, see `doc/mutants.rst` |
| `make mutants-all` | every planted fault and the `eqy` proofs of the equivalent ones, outside CI |
| `make coverage` | line, branch and functional coverage of the unit tests and a top-level subset, outside CI, see `doc/verification.rst` |
| `make regress SEEDS=N` | every seeded unit and top-level test on N further seeds (`REGRESS_SET=unit` or `top` for one side), outside CI, listing the seeds that failed |
| `make formal` | SymbiYosys proofs of `dv/formal`, outside CI, see `doc/formal.rst` |
| `make synth`, `make pnr`, `make gls` | synthesis, layout unit by unit (and block by block for a unit past 40,000 cells) and a gate-level run of a laid-out netlist, outside CI, see `doc/implementation.rst` |
| `make synth-blocks BZ_DESIGN=<unit>` | synthesis and timing before placement of a unit's blocks and of the unit with them as black boxes, outside CI |

`.ci/run` installs what the checks need and runs the test command, then
`make mutants`, which reuses the verdicts of `make test` as baselines. The
implementation targets `make synth` (full size) and `make pnr` (unit by unit
on the reduced build, 4x4 array, 4 banks and an 8-lane PPU, from one config
and SDC, with `bz_dma`, `bz_ppu` and `bz_arr` as parents of separately laid
out blocks) run outside CI and are described in `doc/implementation.rst`.

## Features in this release

- One layer at a time from a descriptor ring: fetch with two-deep prefetch,
  legality check with the failing rule reported, barrier and fence,
  completion records in ring order, level interrupt with W1C status.
- Convolution from descriptor to interrupt with INT8 or 4-bit weights,
  strides 1 to 4, kernels from 1x1 to 11x11 (R and S independent), zero
  padding on each side, pointwise and depthwise (`DWCONV`) layers and
  channel counts that are not a multiple of four. Folding over input and
  output channels: several vertical passes with psum read-modify-write
  through the buffer, several horizontal passes, passes that wrap over two
  output-channel blocks or several depthwise channel groups, and output-row
  tiles. With `ce` of 2 or more each stored ifmap word is read once per row
  sent, within the limit given under known issues.
- Fully connected layers and batched matrix multiply (`FC` with up to 4,096
  independent products, each with its own DRAM strides) with INT8 or 4-bit
  weights, row-major `[N][C]` inputs, up to eight entries per position,
  output-width (batch) tiles, and weights either resident in the GLB or
  streamed per pass through a ring of bank-sized slots with full flags
  (`WSTREAM`).
- Post-processing with bias, per-channel multiplier and shift with round half
  to even, saturation, residual add, clamp (ReLU, ReLU6, clip), and pooling
  (2x2 and 3x3, max and average, stride 1 or 2, padding 0 or 1) in its own
  pipeline over tiles defined in pooled rows, with the shared rows computed
  twice.
- 256-bit AXI4 DMA with 4-D strided transfers, unaligned bases, merged
  16-beat bursts, 32 reads in flight and in-order write completion. The load
  realigner takes one R beat per cycle, also a beat shared by two rows, and
  the reads and writes in flight are parameters (`MAX_READS`, `RBUF_DEPTH`,
  `MAX_WRITES`) at the specification's 32 by default.
- Illegal descriptors, SLVERR and DECERR on descriptor, tensor, parameter,
  residual, output and record transfers, and abort under traffic, each with
  the specified records and registers, started write bursts completed with
  zero strobes, and `RESUME` with the next descriptor. When two layers fail
  before one flush, the oldest gets the record. Error reports of both DMA
  engines are queued in response order and a full queue holds `RREADY` and
  `BREADY`, so none is lost.
- 64-bit access and stall counters behind the APB registers. Every top-level
  test compares `DRAM_RD`, `DRAM_WR`, `GLB`, `ARRAY`, `RF` and `MACS` with the
  reference model after every layer or batch of layers.
- The reference model in C maps convolution, depthwise, pooled, residual,
  fully connected and batched layers with the cost model, chooses resident or
  streamed weights, and predicts those counters.

## Measured results

Figures of `make test` are from a clean-checkout run of `.ci/run` on the RTL
of this release.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| 3x3 stride-1 conv, 28x28x64 to 64, 200-cycle read latency, 10% backpressure, mapper's folding | 31,203 cycles, 90.5% of 1,024 MACs per cycle | 85% | `make test-top_conv_perf` |
| The same layer with 4-bit weights | 21,509 cycles, 65.6% of 2,048 MACs per cycle | none | `make test-top_w4_perf` |
| FC 512 to 512 at batch 256, same traffic, mapper's folding (streamed weights) | 72,706 cycles, 90.1% of 1,024 MACs per cycle | 80% | `make test-top_fc_perf` |
| FC 1024 to 1024 at batch 16, same traffic, mapper's folding (streamed weights, 17-slot ring) | 90.6% busy (33,798 R beats in 37,310 cycles) | 90% | `make test-top_fc_bw` |
| 3x3 stride-2 pad-1 depthwise on 56x56x64, same traffic | 9,900 cycles, 4.5% of 1,024 MACs per cycle, R channel busy 70.7% | 45% | `make test-top_dw_perf` (known failure) |
| Reference model against onnxruntime: `ConvInteger` and `MatMulInteger` exact, `QLinearConv`, `QLinearMatMul`, `MaxPool`, `AveragePool` and `QLinearAdd` within 1 LSB | 302 of 302 shapes agree (105 of them the stride, kernel and padding crosses) | all | `make test-model_onnx test-onnx_conv_modes test-onnx_post test-onnx_fc test-onnx_crosses` |
| Convolution, strided, large-kernel, pointwise, 4-bit, depthwise, pooled, residual, fully connected and batched layers through the RTL, descriptor to interrupt (about 20 shapes each plus directed cases, and 105 shapes covering every reachable stride, kernel class and padding class) | every output byte, record and predicted counter matches the model | all | `make test-top_conv_shapes`, `make test-top_conv_crosses`, `make test-top_dwconv_crosses`, `make test-top_fc_shapes` and the other `top_*` mode tests |
| Receptive field: all-ones inputs and weights, each raw sum checked against its tap count computed from the shape, for vertical, horizontal, wrapped, tiled, strided, depthwise, FC width and pooled foldings | every output equals its count | all | `make test-top_field_<kind>` |
| Random chains of mixed layers with random buffer placement, traffic, barriers and fences | 6 chains per seed on the full build, 30 on the reduced build, every output byte, record and counter equal to the model | all | `make test-top_random_s1 test-top_random_s2 test-top_random_small_s1 test-top_random_small_s2` |
| Abort in each phase (fetch, load, compute, output address held, mid-burst, record), two layers failing before one flush, and a storm of failing single-beat transfers on both DMA engines | every record, error register and counter as specified, the next descriptor clean after `RESUME` or a new ring | all | `make test-top_abort_phases test-top_err_two_layers test-top_err_storm` |
| An error of each tensor kind and response with no other tensor write outstanding, and descriptor-fetch and record-write errors while stores are on AXI | the record, error registers, head, `HALTED`, stop bounds and `RESUME` as specified, and the outstanding writes at the first error checked at the ports | all | `make test-top_err_alone test-top_err_overlap` |
| DMA load of packed unaligned tensors of a padded layer | 0.998 R beats per cycle (2,898 beats in 2,903 streaming cycles) | 0.95 | `make test-top_dma_unaligned` |
| DMA load-rate bound of the interface note ("Load rate"), six row shapes | every load within its bound (112-byte rows: last word 3,207 cycles after the first beat, bound 3,210) | the bound | `make test-dma_random_s1` |
| DMA R channel busy on a long contiguous read, 200-cycle latency | 100% (4,096 beats in 4,096 cycles) | 95% | `make test-dma_random_s1` |
| PE rate with data present | one MAC per lane per cycle, no bubbles between pixels or passes | T cycles per pixel | `make test-pe_rate` |
| Filter and ifmap global stages, depthwise included | 1 word per cycle (264 depthwise words in 264 cycles) | 1 | `make test-noc_mcast` |
| Psum-in and psum-out | 1.99 column words per cycle | 2 | `make test-noc_psum` |
| PPU element path with every column ending a row together | one psum word per cycle (12,896 in 12,896 cycles) | psum-out rate | `make test-ppu_random` |
| Sequencer pass change | 13.1 cycles per pass on average | 20 | `make test-seq_rate` |
| Full-size synthesis of each unit alone, slow corner before placement, on the RTL of this release | every unit meets timing, the worst `bz_cmd` at +11.2 ps and `bz_ppu` at +51.3 ps (`bz_glb` 182,519 cells, +530.3 ps) | no negative slack | `make synth BZ_DESIGN=<unit>` |
| Full-size block timed against the unit models, same RTL | 7,242,874 cells, worst slack +132.0 ps, no failing path | no negative slack | `make synth` |
| Reduced build, cells of the units over the layout limit | `bz_seq` 38,960 (was 51,969), `bz_dma` 65,844, `bz_ppu` 83,548 | 40,000 cells per layout | `make synth BZ_DESIGN=<unit> BZ_SIZE=small` |
| Blocks of `bz_dma`, reduced build, before placement | `bz_dma_rd_data` 22,192 cells (+141.7 ps), `bz_dma_wr` 25,338 (+317.3 ps), parent 18,162 (+432.0 ps against the blocks' models) | 40,000 cells per layout | `make synth-blocks BZ_DESIGN=bz_dma` |
| Reduced `bz_top` netlist assembled from the unit netlists of `make synth BZ_SIZE=small` (758,792 cells, 104,019 flops, 134 macros), every flop starting at X in Icarus, idle AXI slave, APB reads of `ID`, `CONFIG`, `STATUS` and `IRQ_STATUS` from the first cycle after reset | passes: AXI valids and readies, `PREADY`, `PSLVERR` and `o_irq` known on all 507 edges after reset, no transfer started, the four reads as specified; compile 67 s, run 96 s | pass | `make gls-top-reset` |
| The same netlist through top-level tests in Verilator (one library per unit, a nonblocking model of the one flop cell, `dv/top/gls_dff.v`) | `top_smoke` passes (output bytes, record and six counters equal to the model) and `top_random_small_s1` passes (169 layers, seed 3); build about 13 min | pass | `make gls-top-sim` |
| Gate-level run of the laid-out `bz_csr` netlist in Icarus, every flop starting at X, against the unit test (reduced parameters, seed 5) | passes, no unknown output after reset (167,614 edges, 3,025 read completions checked), 4 min. The synthesized netlist passes the same run | pass | `make gls` |
| Gate-level run of the laid-out `bz_cmd` netlist in Icarus against `tb_bz_cmd` (reduced parameters, seed 9, all 90 episodes), every flop starting at X | passes, no unknown output after reset (90,191 edges, 3,778 with valid data checked, 706 records), 13 min. The synthesized netlist passes the same run | pass | `make gls GLS_UNIT=bz_cmd GLS_NETLIST=<its 6_final.v>` |
| Gate-level run of the laid-out `bz_pe` netlist in Icarus against `tb_bz_pe` (random mode, row 5, seed 2, 400 passes), every flop starting at X except the 128 accumulator flops, which start at seeded random bits until their first write (`doc/implementation.rst`, "Accumulators of bz_pe") | passes, no unknown output after reset (100,338 edges checked, 6,225 chain words and the event totals compared), 17 min. The synthesized netlist passes the same run | pass | `make gls GLS_UNIT=bz_pe` |
| Formal (SymbiYosys) | GLB same-word order, grant correctness and the 128-cycle grant bound (8 ports, 8 banks, the bound split into the arbiter's fairness and the skids' age order), NoC multicast delivery in the global and row stages, and the sequencer's mark queue (full size) and parameter load (given every load of a layer is taken before the next layer) proved by k-induction, with the mark queue's bound of three shown reached (`make formal-seq-mark_reach`); DMA beat tracking on the read and W sides checked by bounded model checking at two reads and two write bursts in flight to depth 37, which holds every run of its harness, with its covers reached (414 s and 316 s on the final harness), and with readies and responses held in any cycle at one store (`make formal-dma-write_stall`, depth 32, 1,282 s) or one load and a descriptor fetch (`make formal-dma-read_stall`, depth 32, 730 s) | every property proved or bounded as `doc/formal.rst` states | `make formal` (passes in 1,608 s before the sequencer tasks were added, which take under 2 minutes; outside CI) |
| Line and branch coverage of `rtl`, 73 unit tests and 51 top-level tests, on the RTL of this release | 99.3% of lines (4,502 of 4,536), 98.7% of branches (1,544 of 1,564). Every folder at 95% and 90% except `rtl/arr` (65.9% of lines, the rest are constant functions evaluated at elaboration) and `rtl/ram` (93.8%, 88.9%, one arm that the wrapper's assertion excludes) | 95% lines, 90% branches | `make coverage` (one complete run, 17 min 31 s on instrumented builds kept from an earlier call) |
| Functional coverage of the same top-level runs | 305 of 341 bins hit by the last complete `make coverage`. With the new error tests merged in (not a complete run) 316 of 341: the 25 others are 23 stride, kernel and pad crosses and 2 record-error crosses that the rules exclude, listed with their reasons. 34 of 48 `bz_top` ports rose and fell, and the other 14 are constant by "AXI usage" | every bin hit or explained | `make coverage` |
| Further seeds of the unit tests (1001 to 1020, 75 tests) | 1,500 runs, 46 failed (20 the known `pe_straddle`). Every other failure was in a bench and was fixed, and its seeds pass | none failing | `make regress REGRESS_SET=unit SEEDS=20` (`doc/verification.rst`, "Further seeds") |
| Further seeds of the top-level tests (1001 to 1020, the 57 seeded tests, the five performance tests left out), on the RTL of this release | 1,140 runs, 20 failed, all of them `top_rready_low` with its earlier stimulus, then a known failure. The present stimulus of `top_rready_low`, `top_fc_activation` with its clamp check and the new `top_err_alone` and `top_err_overlap` pass on seeds 1001 to 1020 (80 runs), and `top_regs` with its seeded writes too | none failing | `make regress REGRESS_SET=top SEEDS=20 -j3` (`doc/verification.rst`, "Further seeds") |
| Mutants (deliberate test bugs in copies, `doc/mutants.rst`) | 84 rows: 78 killed, 6 proved equivalent with `eqy`, none waived | every one killed or proved equivalent | `make mutants-all` (one complete run of 84 rows, M77 and M99 run alone after it; 59 rows in CI with `make mutants`) |


## Layout of the reduced build

`make pnr PNR_UNITS=<design>` on the 4x4 array, 4 banks and 8 PPU lanes, one
config and SDC, 533 MHz at both corners. A pass has every net routed, no
router DRC violation and no negative setup or hold slack at WC and BC
(`doc/implementation.rst`, "Layout"). Cells include the hold buffers.

| Design | Cells | Die um2 | WC setup / hold ps | BC setup / hold ps | Result |
|---|---|---|---|---|---|
| `bz_csr` | 7,148 | 2,712 | +418.8 / +94.0 | +665.2 / +18.9 | pass |
| `bz_cmd` | 29,882 | 10,612 | +200.9 / +94.2 | +715.8 / +47.9 | pass |
| `bz_dma_rd_data` (block of `bz_dma`) | 21,357 | 6,803 | +104.3 / +99.4 | +460.6 / +49.7 | pass |
| `bz_dma_wr` (block of `bz_dma`) | 27,067 | 15,987 | +203.8 / +74.8 | +529.5 / +14.0 | pass |
| `bz_dma` (parent) |  |  |  |  | fail: clock tree synthesis, hold repair at its buffer limit (-579 ps) |
| `bz_glb` | 43,675 | 40,233 | +176.5 / +58.3 | +434.5 / -5.9 | fail: BC hold (first attempt); the second, with a 10 ps hold margin, was stopped in detailed routing after global routing at +179.7 / +10.1 ps (WC setup / BC hold) |
| `bz_feed` | 31,800 | 24,591 | +168.7 / +94.8 | +787.4 / +22.9 | pass |
| `bz_noc` | 39,743 | 13,546 | +439.7 / +92.5 | +828.2 / +47.6 | pass |
| `bz_pe` (block of `bz_arr`) | 24,105 | 9,187 | +325.8 / +65.3 | +797.8 / +8.9 | pass |
| `bz_arr` (parent of 16 `bz_pe`) |  |  |  |  | fail: clock tree synthesis, hold repair at its buffer limit (-690 ps) |
| `bz_seq` | 39,167 | 13,878 | +173.5 / +84.2 | +640.1 / +38.9 | pass |
| `bz_ppu_lane` (block of `bz_ppu`) | 4,285 | 1,522 | +145.3 / +66.9 | +672.8 / +16.1 | pass |
| `bz_ppu_pool` (block of `bz_ppu`) | 24,302 | 11,779 | +243.3 / +68.5 | +766.3 / +9.8 | pass |
| `bz_ppu` (parent) |  |  |  |  | not laid out |

## Known issues

This release is not release 1.0: the layout of the reduced build is not
complete (below), so the known issues stand as listed.

- The depthwise target is missed at 4.5% of peak (`make test-top_dw_perf`,
  a known failure of `make test`), because the 256-bit port bounds the layer
  at about 6.8%. The R channel is busy in 70.7% of the layer, and the
  mapper's folding (270 feed cycles per pass for 264 ifmap words) bounds it
  at about 86%.
- `pe_straddle`, a known failure of `make test`, hangs by design on windows
  with `ce` of 3, 5 or 7 and `S ce` above 13, where a position straddles a
  4-entry part of the ifmap FIFO. Rule 5 (`FOLD`) of the interface
  specification ("Legality rules") admits only `ce` of 1, 2, 4 or 8, and
  `make test-top_illegal_rules` shows all three shapes refused with record
  status `ILLEGAL` and detail 5.
- `top_conv_ce2_s7`, a known failure of `make test`, hangs with no AXI beat for 200,000 cycles on a legal convolution (C 16, M 27, 20x28 input, 6x7 kernel, pads 2, 3, 4 and 1) with the mapper's folding of `ce` 2, 12 rows and 16 columns, and the cause is not yet found. `top_random_s1` hit it on seed 4005.
- The netlist top-level test runs in Verilator with its own nonblocking model of `DFFHQx4_ASAP7_75t_R`, because the PDK's table primitive races there, and it is two-state; the X check runs in Icarus at reset only.
- Layout of the reduced build is not complete ("Layout of the reduced
  build" above). The `bz_dma` and `bz_arr` parents stopped in clock tree
  synthesis, because their own clock trees reach 400 ps to 1,330 ps with
  about 660 ps of skew, against the 200 ps that the port delays assume, and
  hold repair ran out of buffers. `bz_glb` fails hold at BC by 5.9 ps on its
  first attempt, and its second attempt was stopped in detailed routing,
  which needs the machine alone for over an hour. `bz_ppu` has not been
  laid out. Release 1.0 waits for these layouts.
- `bz_cmd`, `bz_noc` and the first `bz_glb` attempt were placed with the
  config before its placement window was widened. No cell of `bz_cmd` or
  `bz_noc` moved further than the default window allows, and no such check
  was made on `bz_glb`.
- `bz_feed` keeps the single tie-high and tie-low cells of synthesis, because
  spread tie cells could not be legalized beside its lane memories, so one
  tie net has 1,794 terminals across the die and no noise analysis.
- Timing of the full-size block is from before placement (`make synth`),
  because only the reduced build is laid out. Its port delays assume a
  200 ps clock tree in the neighbouring unit, which only a top-level clock
  tree can confirm.
- At full size `bz_cmd` has only +11.2 ps on `i_rec_resp` to
  `head_rec_addr_r`, because the 200 ps port-delay shift falls on that path.
- `i_flush` reaches `o_layer_ready` of `bz_seq` through a gate, because
  `bz_cmd` counts a handshake in the flush cycle as a dispatch and the next
  layer must be taken in the first cycle after it (Sequencer, "Flush").
- `i_cmd` reaches `o_cmd_ready` of `bz_ppu`, because the ready depends on
  whether the command is a pass or a pooled tile.
- `bz_seq` issues at most one load command every two cycles, because the
  command leaves from a one-entry slice.
- Convolution passes with `ce` of 2 or more and `p4 (S + 7 - 16 / ce) > 16`
  read each stored ifmap word `ce` times and send one bus word per `ce`
  cycles, because block order would overrun the psum scratchpad. Fully
  connected passes with `ce` below 8 send one bus word per `8 / ce` cycles,
  because the feeder reads one word per position and row.
- Deadlock freedom of the feeder's block order rests on analysis and the
  top-level runs, because no formal harness covers the feeder.
- A batched product's resident weights load only after every tile of the
  earlier products is stored, so the next product does not overlap the last
  tile of the one before (Sequencer, "Limits").
- The mapper streams weights only when no resident folding fits, and its
  fully connected time estimate is 6.6% low at batch 16
  (`make test-top_fc_bw`), because it assumes a fully busy read channel.
- With a residual add the PPU's finishing stage moves about one word every
  two cycles, because each entry is held for its residual read. That is
  below the element path's rate only in rows of fewer than eight pixels.
- `STALL_GLB` counts requests waiting in the buffer's request skids, and the
  reference model predicts no stall counter, because stalls depend on timing.
- The DMA beat checks of `make formal` are bounded model checks, not proofs,
  at the smallest size at which transfers collide (two reads and two write
  bursts of single-row commands, readies free only in cycles 1 to 3), so
  larger runs are checked in simulation only (Formal proofs).
- The DMA stall tasks, which free the readies in every cycle, are not part
  of `make formal`, because they take 730 s (`make formal-dma-read_stall`)
  and 1,282 s (`make formal-dma-write_stall`). Both pass.
- NoC columns 8 to 15 are covered in simulation only, because the formal row
  stage has two columns, which do not use the second column word.
- `make formal` and `make coverage` run outside CI, because `make formal`
  alone takes about 27 minutes on a loaded machine and `make coverage` about
  18 minutes on instrumented builds kept from an earlier call.
- The `eqy` proof of mutant M67 covers the four columns of the reduced build,
  because the 16-column unit has not been run through `eqy`.
- The mutant runner is two scripts of 672 lines together, because the fault
  generators were kept line for line.
- Two crosses of `cg_error`, a record-write error while tensor writes are
  outstanding, are unreachable, because a later layer's first write waits
  for every earlier write, records included (Verification, "Functional
  coverage").
- The `R` and `B` backpressure bins are hit only by `top_rready_low`, three
  cycles each, because only a full error-report queue holds `RREADY` and
  `BREADY` low. Its stimulus fills the queue with about five cycles of margin
  (Verification, "Full report queue").
- Code coverage misses the else arm of the parameter load in `bz_seq_load`,
  which `make formal-seq-param` proves unreachable under a premise that
  `tb_bz_seq` asserts but no proof covers, and the stride-1 `default` arms of
  `stride_phase` in `bz_noc` and `times_u` in `bz_seq_tile`, because
  Verilator 5.052 drops the counter of a `case` arm that ends in `return`.
  The mark wait of `bz_seq_pass` is missed too, and `make formal-seq-mark`
  proves it unreachable.
- A wrong layer count of the coverage monitor fails `make coverage` but not
  the simulation run, because the coverage report makes that comparison.
- Port toggles are counted per port, not per bit, because Verilator 5.052
  folds the cover points of a generate loop.
- The last complete top-level further-seed run predates the seeded writes of
  `top_regs`, the present stimulus of `top_rready_low` and
  `top_fc_activation` and the tests `top_err_alone` and `top_err_overlap`,
  each run alone on 20 further seeds since (Verification, "Further seeds"),
  and the straddle cases of `top_illegal_rules`, run on seeds 1 and 2 only.
- After a record-write error the next layer can still write 32 or 8 bytes of
  its own output, with correct data, before the block halts, because the
  interface specification gives no stop bound for record errors.
