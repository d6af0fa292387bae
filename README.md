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
| `make regress SEEDS=N` | every seeded unit and top-level test on N further seeds, outside CI, listing the seeds that failed |
| `make formal` | SymbiYosys proofs of `dv/formal`, outside CI, see `doc/formal.rst` |
| `make synth`, `make pnr`, `make gls` | synthesis, unit-by-unit layout and a gate-level run of a laid-out netlist, outside CI, see `doc/implementation.rst` |

`.ci/run` installs what the checks need and runs the test command, then
`make mutants`, which reuses the verdicts of `make test` as baselines. The
implementation targets `make synth` (full size) and `make pnr` (unit by unit
on the reduced build, 4x4 array, 4 banks and an 8-lane PPU, from one config
and SDC) run outside CI and are described in `doc/implementation.rst`.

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
  16-beat bursts, 32 reads in flight and in-order write completion.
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

| Figure | Value | Target | Measured by |
|---|---|---|---|
| 3x3 stride-1 conv, 28x28x64 to 64, 200-cycle read latency, 10% backpressure, mapper's folding | 31,203 cycles, 90.5% of 1,024 MACs per cycle | 85% | `make test-top_conv_perf` |
| The same layer with 4-bit weights | 21,532 cycles, 65.5% of 2,048 MACs per cycle | none | `make test-top_w4_perf` |
| FC 512 to 512 at batch 256, same traffic, mapper's folding (streamed weights) | 72,706 cycles, 90.1% of 1,024 MACs per cycle | 80% | `make test-top_fc_perf` |
| FC 1024 to 1024 at batch 16, same traffic, mapper's folding (streamed weights, 17-slot ring) | 90.6% busy (33,798 R beats in 37,310 cycles) | 90% | `make test-top_fc_bw` |
| 3x3 stride-2 pad-1 depthwise on 56x56x64, same traffic | 9,902 cycles, 4.5% of 1,024 MACs per cycle, R channel busy 70.7% | 45% | `make test-top_dw_perf` (known failure) |
| Reference model against onnxruntime: `ConvInteger` and `MatMulInteger` exact, `QLinearConv`, `QLinearMatMul`, `MaxPool`, `AveragePool` and `QLinearAdd` within 1 LSB | 197 of 197 shapes agree | all | `make test-model_onnx test-onnx_conv_modes test-onnx_post test-onnx_fc` |
| Convolution, strided, large-kernel, pointwise, 4-bit, depthwise, pooled, residual, fully connected and batched layers through the RTL, descriptor to interrupt (about 20 shapes each plus directed cases) | every output byte, record and predicted counter matches the model | all | `make test-top_conv_shapes`, `make test-top_fc_shapes` and the other `top_*` mode tests |
| Receptive field: all-ones inputs and weights, each raw sum checked against its tap count computed from the shape, for vertical, horizontal, wrapped, tiled, strided, depthwise, FC width and pooled foldings | every output equals its count | all | `make test-top_field_<kind>` |
| Random chains of mixed layers with random buffer placement, traffic, barriers and fences | 6 chains per seed on the full build, 30 on the reduced build, every output byte, record and counter equal to the model | all | `make test-top_random_s1 test-top_random_s2 test-top_random_small_s1 test-top_random_small_s2` |
| Two layers failing before one flush (both orders), and a storm of failing single-beat transfers on both DMA engines | every record, error register and counter as specified, the next descriptor clean after `RESUME` | all | `make test-top_err_two_layers test-top_err_storm` |
| DMA R channel busy on a long contiguous read, 200-cycle latency | 100% (4,096 beats in 4,096 cycles) | 95% | `make test-dma_random_s1` |
| DMA load of 800 unaligned 224-byte rows, `glb_offset` 0 | 5,604 beats in 5,614 cycles | one beat per cycle | `make test-dma_random_s1` |
| PE rate with data present | one MAC per lane per cycle, no bubbles between pixels or passes | T cycles per pixel | `make test-pe_rate` |
| Filter and ifmap global stages, depthwise included | 1 word per cycle (264 depthwise words in 264 cycles) | 1 | `make test-noc_mcast` |
| Psum-in and psum-out | 1.99 column words per cycle | 2 | `make test-noc_psum` |
| PPU element path with every column ending a row together | one psum word per cycle (12,896 in 12,896 cycles) | psum-out rate | `make test-ppu_random` |
| Sequencer pass change | 13.6 cycles per pass on average | 20 | `make test-seq_rate` |
| Full-size synthesis of each unit alone, slow corner before placement, on the RTL and port delays before this release's changes | every unit meets timing, the worst `bz_ppu` at +198.8 ps (`bz_glb` 182,519 cells, +530.3 ps) | no negative slack | `make synth BZ_DESIGN=<unit>` |
| Full-size block timed against the unit models, same RTL and port delays | 7,236,618 cells, worst slack +364.2 ps, no failing path | no negative slack | `make synth` |
| `bz_ppu` in the reduced build, this release | 83,548 cells, +248.5 ps | 40,000 cells for a layout | `make synth BZ_DESIGN=bz_ppu BZ_SIZE=small` |
| Layout of `bz_csr`, reduced build, this release's config and SDC | 7,611 cells, 2,712 um2 die, every net routed, no DRC violation, WC setup +418.8 ps and hold +94.0 ps, BC setup +665.2 ps and hold +18.9 ps | sign-off of `doc/implementation.rst` | `make pnr PNR_UNITS=bz_csr` |
| Gate-level run of the laid-out `bz_csr` netlist in Icarus, every flop starting at X, against the unit test | passes, no unknown control output after reset (167,614 edges checked) | pass | `make gls` |
| Formal proofs (SymbiYosys, k-induction) | GLB same-word order and grant correctness (8 ports, 8 banks), NoC multicast delivery in the global and row stages (exactly the matching PEs, once, in order) proved unbounded; the GLB grant bound and the DMA beat tracking do not close | every property proved | `make formal` (fails, outside CI) |
| Line and branch coverage of `rtl`, unit tests and 34 top-level tests, on the RTL before this release's DMA, sequencer, feeder, NoC and PPU changes | 99.3% of lines, 99.0% of branches. Every folder at 95% and 90% except `rtl/arr` (57.1% of lines, the rest are constant functions evaluated at elaboration) and `rtl/ram` (93.3%, 88.9%, one arm that the wrapper's assertion excludes) | 95% lines, 90% branches | `make coverage` (its steps run one by one, `doc/verification.rst`) |
| Functional coverage of the same top-level runs (crosses and single groups) | 100 of 212 bins hit, the others listed with their reasons | every bin hit or explained | `make coverage` |
| Further seeds of the randomized unit tests (1001 to 1020, 23 tests) | 462 runs, 2 failed (`seq_wstream_small`, seeds 1010 and 1019) | none failing | run one by one on the coverage builds before `make regress` existed (`doc/verification.rst`); `make regress` itself has not been run |
| Mutants (deliberate test bugs in copies, `doc/mutants.rst`) | 84 rows: 77 killed, 3 proved equivalent with `eqy`, 4 open | every one killed or proved equivalent | `make mutants-all` (58 rows in CI with `make mutants`) |

The convolution target was first missed with a single output-row tile
(35,166 cycles). A probe of that run put 4,254 of the 6,956 cycles above the
ideal 28,224 before the first MAC (descriptor fetch and check 289, layer setup
119, then the weight load and the whole ifmap tile), 200 in pass changes and
ifmap waits, and 2,503 after the last MAC (one store of the whole output at
0.77 beats per cycle, its last response and the record). The layer setup was
removed, and the mapper of the reference model now adds the first tile's load
and the last tile's store to its time estimate, so it chooses four-row tiles
whose loads and stores overlap compute.

The batch-16 fully connected target was first missed at 84.8% (39,834
cycles). A probe of the R channel put 1,396 idle cycles on passes whose load
waited for the feeder to free every slot of an earlier pass, and 4,066 after
the last R beat, 2,060 of them while the feeder read the last pass. Streamed
passes are now loaded in slot-sized pieces, a slot is freed as soon as the
feeder has moved past it, and the feeder starts a pass once its first slot is
full. What remains is the start of the layer (567 cycles) and the end of the
last pass, its store and its record (about 2,300 cycles).

The depthwise layer went from 3.0% (14,651 cycles, R channel busy 47.8%) to
the figure above. Every channel group of a depthwise pass now gets only the
rows of its own jobs, and the NoC sends a depthwise word only to the rows
whose filter row matches its padded row modulo the stride (a row stage spent
a cycle on every word it did not take, which held the bus at 11 words per 16
cycles). That gave 3.7% (11,941 cycles, R channel busy 58.6%). The DMA now
pulses each landed step of a load, so the first pass starts on its own rows
and weights also when the tensors are unaligned, which gave the figure above.
A probe of the 3.7% run put the rest on the feeder and the folding: with the
mapper's folding (3 rows, 15 columns, 5-row tiles) each pass takes 270 cycles
for 264 ifmap words, about 8,140 feed cycles against 6,998 R beats, so the R
channel can be at most about 86% busy. The unaligned ifmap base of the test
also makes every tile one load through the realigner's two-cycle path for
shared beats.

## Known issues

- The depthwise target is missed: 4.5% of peak, with the R channel busy in
  70.7% of the layer (`make test-top_dw_perf`, a known failure of
  `make test`). The 256-bit port bounds the layer at about 6.8% of peak. The
  R channel is below the 85% busy aim, for the reasons above.
- Rows that are not a multiple of 32 bytes, or that start at a non-zero
  `glb_offset` (every padded ifmap load), take two cycles for a beat shared
  with the next row (`interface.rst`, "Load rate"). Packed unaligned rows
  therefore load at 0.945 R beats per cycle instead of one
  (`make test-top_dma_unaligned`, a known failure). The load rate bound of
  the specification (`B + X + 2` cycles per load) is read from the RTL and no
  test measures it yet.
- All timing of the full-size block is before placement and was measured on
  the RTL before this release's changes to `bz_dma`, `bz_seq`, `bz_feed`,
  `bz_noc` and `bz_ppu`, with the port delays before the 200 ps clock-tree
  shift of `syn/constraints.sdc`. `make synth` was not run again. The shift
  assumes that a neighbouring unit's clock tree is 200 ps long; the real
  figure comes from the top-level clock tree.
- In the reduced build `bz_ppu` (83,548 cells), `bz_seq` (51,969 cells) and
  `bz_dma` (54,167 cells before its queues moved onto `bz_fifo_rf`, not
  measured since) are over the 40,000-cell limit of a unit-by-unit layout.
  The PPU could be laid out as three blocks (lane 4,353 cells, pooling engine
  27,118, the rest of the element path 31,422, `make synth-modules`), which
  has not been done. `bz_seq` sizes its command queues and pass registers for
  the 16x16 array in every build, and `bz_seq_pass` and `bz_seq_load` each
  have their own instance of the tile walker.
- `make pnr` has laid out `bz_csr` with this release's config and SDC.
  `bz_cmd` and `bz_pe` were still being laid out when this release was made,
  and `bz_glb`, `bz_noc` and `bz_feed` have not been laid out. The first
  layout of `bz_cmd`, before the port delays were shifted, failed hold by
  158 ps on the descriptor registers and stopped in clock tree synthesis.
- `i_flush` reaches valids and readies of `bz_seq`, `bz_feed` and `bz_noc`
  through gates. Registering it where it enters would move the cycle in which
  the units drop transfers, which the other units rely on.
- Convolution passes with `ce` of 2 or more and `p4 (S + 7 - 16 / ce) > 16`
  keep word order and read each stored ifmap word `ce` times, at one bus word
  per `ce` cycles. Fully connected passes with `ce` below 8 send one bus word
  per `8 / ce` cycles, because the feeder reads one word per position and
  row. Deadlock freedom of the block order rests on analysis and the
  top-level runs, with no formal proof.
- A batched product's resident weights load only after every tile of the
  earlier products is stored, and the mapper streams weights only when no
  resident folding fits. The mapper's fully connected time estimate is within
  1.5% of the block at batch 256 (`make test-top_fc_perf`,
  `make test-top_fc_wide`) and 6.7% low at batch 16, where it assumes a
  fully busy read channel (`make test-top_fc_bw`).
- With a residual add, the PPU's finishing stage moves about one word every
  two cycles, which is below the element path's rate only in rows of fewer
  than eight pixels.
- The `STALL_GLB` counter counts GLB requests that wait in the buffer's
  request skids. The reference model does not predict stall counters.
- `make formal` fails. The GLB's grant bound (every request granted within
  128 cycles of its handshake) is proved only with its eight-cycle progress
  step assumed, and the proof of that step was undecided after 35 minutes.
  The DMA beat set has a bounded read-side check to depth 12 and nothing for
  the write side. NoC columns 8 to 15 are covered in simulation only
  (`doc/formal.rst`).
- Four mutants are open (`doc/mutants.rst`): the `eqy` proofs of M17, M38
  and M67 did not finish, and M77 only delays the counter sums by one cycle,
  which no test written from the interface can see and `eqy` cannot prove
  equivalent. `make mutants-all` has not run as one complete run.
- `pe_straddle` hangs by design on `ce` of 3, 5 or 7, which the legality
  check refuses. It is listed as a known failure of `make test`.
- `seq_wstream_small` fails on seeds 1010 and 1019 (of 1001 to 1020) with
  its own stimulus check, "no streamed pass kept whole from an unaligned
  base". No output or order check failed. The top-level tests have not been
  run on further seeds.
- A code coverage miss that no test reaches yet (`make coverage`, listed
  in `doc/verification.rst`): a tile mark that finds the sequencer's mark
  queue full. The width tile step and the 32-slot weight ring are
  unreachable for a legal layer, and the DMA's same-cycle error reports are
  reached by the error storm of `dma_random_s1`. Functional bins not hit are
  listed there too, among them aborts during descriptor fetch and tensor
  load, RREADY held low, and several stride, kernel and padding crosses. The
  coverage was measured before this release's RTL changes, and
  `make coverage` has not run as one complete call.
- The coverage module misses or misplaces a few completed layers (21 of 24
  in `top_conv_strided`), most likely because it pairs W beats with bursts
  in order and does not handle a W beat ahead of its AW. It counts port
  toggles per port, not per bit, because Verilator 5.052 folds the cover
  points of a generate loop.
