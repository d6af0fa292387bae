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
| `make mutants` | planted faults in copies of the RTL, see `doc/mutants.rst` |
| `make coverage` | line, branch and functional coverage of the unit tests and a top-level subset, outside CI, see `doc/verification.rst` |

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
  zero strobes, and `RESUME` with the next descriptor.
- 64-bit access and stall counters behind the APB registers. Every top-level
  test compares `DRAM_RD`, `DRAM_WR`, `GLB`, `ARRAY`, `RF` and `MACS` with the
  reference model after every layer or batch of layers.
- The reference model in C maps convolution, depthwise, pooled, residual,
  fully connected and batched layers with the cost model, chooses resident or
  streamed weights, and predicts those counters.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| 3x3 stride-1 conv, 28x28x64 to 64, 200-cycle read latency, 10% backpressure, mapper's folding | 31,523 cycles, 89.5% of 1,024 MACs per cycle | 85% | `make test-top_conv_perf` |
| The same layer with 4-bit weights | 21,979 cycles, 64.2% of 2,048 MACs per cycle | none | `make test-top_w4_perf` |
| FC 512 to 512 at batch 256, same traffic, mapper's folding (streamed weights) | 72,802 cycles, 90.0% of 1,024 MACs per cycle | 80% | `make test-top_fc_perf` |
| FC 1024 to 1024 at batch 16, same traffic, mapper's folding (streamed weights, 17-slot ring) | 90.5% busy (33,798 R beats in 37,336 cycles) | 90% | `make test-top_fc_bw` |
| 3x3 stride-2 pad-1 depthwise on 56x56x64, same traffic | 14,651 cycles, 3.0% of 1,024 MACs per cycle | 45% | `make test-top_dw_perf` (known failure) |
| Reference model against onnxruntime: `ConvInteger` and `MatMulInteger` exact, `QLinearConv`, `QLinearMatMul`, `MaxPool`, `AveragePool` and `QLinearAdd` within 1 LSB | 197 of 197 shapes agree | all | `make test-model_onnx test-onnx_conv_modes test-onnx_post test-onnx_fc` |
| Convolution, strided, large-kernel, pointwise, 4-bit, depthwise, pooled, residual, fully connected and batched layers through the RTL, descriptor to interrupt (about 20 shapes each plus directed cases) | every output byte, record and predicted counter matches the model | all | `make test-top_conv_shapes`, `make test-top_fc_shapes` and the other `top_*` mode tests |
| Random chains of mixed layers with random buffer placement, traffic, barriers and fences | 6 chains per seed on the full build, 30 on the reduced build, every output byte, record and counter equal to the model | all | `make test-top_random_s1 test-top_random_s2 test-top_random_small_s1 test-top_random_small_s2` |
| DMA R channel busy on a long contiguous read, 200-cycle latency | 100% (4,096 beats in 4,096 cycles) | 95% | `make test-dma_random_s1` |
| PE rate with data present | one MAC per lane per cycle, no bubbles between pixels or passes | T cycles per pixel | `make test-pe_rate` |
| Filter and ifmap global stages | 1 word per cycle | 1 | `make test-noc_mcast` |
| Psum-in and psum-out | 1.99 column words per cycle | 2 | `make test-noc_psum` |
| PPU element path with every column ending a row together | one psum word per cycle (13,216 in 13,216 cycles) | psum-out rate | `make test-ppu_random` |
| Sequencer pass change | 13.6 cycles per pass on average | 20 | `make test-seq_rate` |
| Full-size synthesis of each unit alone, slow corner before placement | every unit meets timing, the worst `bz_ppu` at +198.8 ps (`bz_glb` 182,519 cells, +530.3 ps) | no negative slack | `make synth BZ_DESIGN=<unit>` |
| Full-size block timed against the unit models, slow corner before placement | 7,236,618 cells, worst slack +364.2 ps, no failing path | no negative slack | `make synth` |
| Line and branch coverage of `rtl`, unit tests and 34 top-level tests | 99.3% of lines, 99.0% of branches. Every folder at 95% and 90% except `rtl/arr` (57.1% of lines, the rest are constant functions evaluated at elaboration) and `rtl/ram` (93.3%, 88.9%, one arm that the wrapper's assertion excludes) | 90% | `make coverage` (steps run by hand, `doc/verification.rst`) |
| Functional coverage of the same top-level runs (crosses and single groups) | 100 of 212 bins hit, the others listed with their reasons | every bin hit or explained | `make coverage` |
| Mutants (deliberate test bugs in copies, `doc/mutants.rst`) | 27 of 30 killed, 2 waived and 1 known survivor, all three equivalent by reading | every one killed or proved equivalent | `make mutants` |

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
full. The same probe then gave 92.1%. The registered GLB ready added since
costs one cycle per GLB read, which gives the 90.5% above. What remains is
the start of the layer (567 cycles) and the end of the last pass, its store
and its record (about 2,300 cycles).

## Known issues

- The depthwise target is missed: 3.0% of peak (`make test-top_dw_perf`,
  a known failure of `make test`), with the R channel busy in 47.8% of the
  layer's cycles. The 256-bit port bounds the layer at
  about 6.8%. The layer also runs at about half the port's rate, because
  every channel group of a depthwise pass is sent the row set of the whole
  pass. Per-group row sets are not built, so the block's `GLB` count of a
  depthwise pass that cuts a channel group exceeds the specification's, and
  `top_dwconv`, `top_field_depthwise`, `top_conv_pool` and the four random
  chain tests, which hold such layers, are known failures on that counter
  alone.
- Packed unaligned rows, whose neighbours share a beat, load at 0.89 R
  beats per cycle instead of one, measured at the ports with 8-cycle read
  latency (`make test-top_dma_unaligned`, a known failure).
- All timing of the full-size block is before placement (`make synth`).
  The PPU's GLB read request leaves `bz_ppu` through its read arbiter and
  address multiplexer rather than from a register, and ends in the GLB's
  request skid with +515 ps.
- In the reduced build `bz_dma` (54,167 cells, +508.6 ps), `bz_seq` (51,969
  cells, +315.2 ps) and `bz_ppu` (92,107 cells, +139.6 ps) are over the
  40,000-cell limit of a unit-by-unit layout (`make synth BZ_DESIGN=<unit>
  BZ_SIZE=small`). `bz_dma` has no size parameter, and about 4,250 of its
  flops are 256-bit stages needed at one beat per cycle and the 1,024-bit
  descriptor register, which a macro cannot hold. `bz_seq` sizes its command
  queues and pass registers for the 16x16 array in every build. The PPU
  keeps eight requantization lanes in every build for the psum-out rate,
  about 34,600 cells. `bz_feed` is now 25,577 cells. `make pnr` has laid out
  `bz_csr` only (WC setup +581.7 ps, hold +19.4 ps, BC setup +670.9 ps, hold
  +47.6 ps, no DRC violation).
- Convolution passes with `ce` of 2 or more and `p4 (S + 7 - 16 / ce) > 16`
  keep word order and read each stored ifmap word `ce` times, at one bus word
  per `ce` cycles. Fully connected passes with `ce` below 8 send one bus word
  per `8 / ce` cycles, because the feeder reads one word per position and
  row. Deadlock freedom of the block order rests on analysis and the
  top-level runs, with no formal proof.
- A filter pass change waits one GLB read latency for its return path,
  because the filter stream has no return queue. Ifmap pass changes no
  longer wait.
- `bz_seq_pass` and `bz_seq_load` use the same tile walker module, but each
  has its own instance, so the tile window and its multiplier exist twice in
  `bz_seq`. The load command of `bz_seq_load` leaves the unit through 40-bit
  adders, and `i_flush` reaches the sequencer's command valids through
  gates.
- A batched product's resident weights load only after every tile of the
  earlier products is stored, and the mapper streams weights only when no
  resident folding fits. The mapper's fully connected time estimate is within
  1.5% of the block at batch 256 (`make test-top_fc_perf`,
  `make test-top_fc_wide`) and 6.7% low at batch 16, where it assumes a
  fully busy read channel (`make test-top_fc_bw`).
- The first pass waits for the whole weight load and the whole first ifmap
  tile unless the tensors are 32-byte aligned.
- With a residual add, the PPU's finishing stage moves about one word every
  two cycles, which is below the element path's rate only in rows of fewer
  than eight pixels.
- The `STALL_GLB` counter counts GLB requests that wait in the buffer's
  request skids. The reference model does not predict stall counters.
- In Verilator 5.052 a seed given with `+seed` does not reach the stimulus
  that the top-level test classes draw, so the top-level tests other than the
  random chains run one stimulus each. The random chains use their own seeded
  generator.
- Mutants M02 and M17 are waived as equivalent by reading, and M38 survives
  as a known survivor of `make mutants`: like M17 it changes the reset value
  of a decode register that the legality check loads before it reads it.
  None of the three has an `eqy` proof.
- `pe_straddle` hangs by design on `ce` of 3, 5 or 7, which the legality
  check refuses. It is listed as a known failure of `make test`.
- A code coverage miss that no test reaches yet (`make coverage`, listed
  in `doc/verification.rst`): a tile mark that finds the sequencer's mark
  queue full. The width tile step and the 32-slot weight ring are
  unreachable for a legal layer, and the DMA's same-cycle error reports are
  reached by the error storm of `dma_random_s1`. Functional bins not
  hit are listed there too, among them aborts during descriptor fetch and
  tensor load, RREADY held low, and several stride, kernel and padding
  crosses.
- The coverage module misses or misplaces a few completed layers (21 of 24
  in `top_conv_strided`), most likely because it pairs W beats with bursts
  in order and does not handle a W beat ahead of its AW. It counts port toggles per port, not per
  bit, because Verilator 5.052 folds the cover points of a generate loop.
- `seq_wstream_small` fails on seeds 1010 and 1019 (of 1001 to 1020) with
  its own stimulus check, "no streamed pass kept whole from an unaligned
  base". No output or order check failed. Further seeds were run on a part
  of the unit tests only (462 runs, `doc/verification.rst`).
- The formal target does not exist yet. The GLB's arbitration bound
  (every request granted within 128 cycles of its handshake) and its
  same-word order are concurrent assertions checked in simulation only.
