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
| 3x3 stride-1 conv, 28x28x64 to 64, 200-cycle read latency, 10% backpressure, mapper's folding | 31,377 cycles, 90.0% of 1,024 MACs per cycle | 85% | `make test-top_conv_perf` |
| The same layer with 4-bit weights | 21,833 cycles, 64.6% of 2,048 MACs per cycle | none | `make test-top_w4_perf` |
| FC 512 to 512 at batch 256, same traffic, mapper's folding (streamed weights) | 71,760 cycles, 91.3% of 1,024 MACs per cycle | 80% | `make test-top_fc_perf` |
| FC 1024 to 1024 at batch 16, same traffic, mapper's folding (streamed weights, 17-slot ring) | 84.8% busy (33,798 R beats in 39,854 cycles) | 90% | `make test-top_fc_bw` (known failure) |
| 3x3 stride-2 pad-1 depthwise on 56x56x64, same traffic | 14,546 cycles, 3.0% of 1,024 MACs per cycle | 45% | `make test-top_dw_perf` (known failure) |
| Reference model against onnxruntime: `ConvInteger` and `MatMulInteger` exact, `QLinearConv`, `QLinearMatMul`, `MaxPool`, `AveragePool` and `QLinearAdd` within 1 LSB | 197 of 197 shapes agree | all | `make test-model_onnx test-onnx_conv_modes test-onnx_post test-onnx_fc` |
| Convolution, strided, large-kernel, pointwise, 4-bit, depthwise, pooled, residual, fully connected and batched layers through the RTL, descriptor to interrupt (about 20 shapes each plus directed cases) | every output byte, record and predicted counter matches the model | all | `make test-top_conv_shapes`, `make test-top_fc_shapes` and the other `top_*` mode tests |
| DMA R channel busy on a long contiguous read, 200-cycle latency | 100% (4,096 beats in 4,096 cycles) | 95% | `make test-dma_random_s1` |
| PE rate with data present | one MAC per lane per cycle, no bubbles between pixels or passes | T cycles per pixel | `make test-pe_rate` |
| Filter and ifmap global stages | 1 word per cycle | 1 | `make test-noc_mcast` |
| Psum-in and psum-out | 1.99 column words per cycle | 2 | `make test-noc_psum` |
| PPU element path with every column ending a row together | one psum word per cycle (13,024 in 13,024 cycles) | psum-out rate | `make test-ppu_random` |
| Sequencer pass change | 13.6 cycles per pass on average | 20 | `make test-seq_rate` |
| Full-size synthesis of each unit alone, slow corner before placement | every unit meets timing, the worst `bz_glb` at +122 ps (`bz_ppu` 135,827 cells, +155 ps) | no negative slack | `make synth BZ_DESIGN=<unit>` |
| Full-size block timed against the unit models, on the RTL before the fully connected changes | 7,340,739 cells, worst slack -436.8 ps | no negative slack | `make synth` |
| Mutants (deliberate test bugs in copies, `doc/mutants.rst`) | 28 of 30 killed, 2 equivalent by reading and waived | every one killed or proved equivalent | `make mutants` |

The convolution target was first missed with a single output-row tile
(35,166 cycles). A probe of that run put 4,254 of the 6,956 cycles above the
ideal 28,224 before the first MAC (descriptor fetch and check 289, layer setup
119, then the weight load and the whole ifmap tile), 200 in pass changes and
ifmap waits, and 2,503 after the last MAC (one store of the whole output at
0.77 beats per cycle, its last response and the record). The layer setup was
removed, and the mapper of the reference model now adds the first tile's load
and the last tile's store to its time estimate, so it chooses four-row tiles
whose loads and stores overlap compute.

## Known issues

- The batch-16 fully connected target is missed on the first attempt: the
  AXI read channel is 84.8% busy against 90% (`make test-top_fc_bw`,
  a known failure of `make test`). A pass's streamed weights are read by the
  feeder only once all of its slots are full, and the next width tile's
  ifmap load waits behind the current tile's weight loads. Neither loss has
  been measured on its own.
- The depthwise target is missed: 3.0% of peak (`make test-top_dw_perf`,
  a known failure of `make test`). The 256-bit port bounds the layer at
  about 6.8%. The layer also runs at about half the port's rate, because
  every channel group of a depthwise pass is sent the row set of the whole
  pass. Per-group row sets are not built.
- The full-size block misses timing through the combinational ready of
  `bz_glb` into its requesters (worst slack -436.8 ps before placement,
  `make synth`, measured on the RTL before the fully connected changes and
  not repeated since). Every unit alone meets timing. A GLB with registered
  readies and per-port request skids is designed and passes its unit
  testbench, and every requester now takes GLB read data on `rvalid` as
  that design needs, but it is not in this release because it has not run
  at the top level.
- In the reduced build `bz_dma` (65,697 cells, `make synth BZ_DESIGN=bz_dma
  BZ_SIZE=small`), `bz_feed` (54,275 cells, same target with
  `BZ_DESIGN=bz_feed`) and `bz_ppu` (107,735 cells, +84.1 ps, measured before
  its GLB read-return queues and 16-position FC staging were added) are over
  the 40,000-cell limit of a unit-by-unit layout. `bz_dma` and `bz_feed` have
  no size parameter. Their flops are the five DMA address walkers, the
  descriptor register and the read buffer's error flags, and the feeder's
  block-order gather registers and ifmap command fields. The PPU keeps eight
  requantization lanes in every build for the psum-out rate. `make pnr` has laid out `bz_csr` only (WC setup
  +581.7 ps, hold +19.4 ps, BC setup +670.9 ps, hold +47.6 ps, no DRC
  violation).
- Convolution passes with `ce` of 2 or more and `p4 (S + 7 - 16 / ce) > 16`
  keep word order and read each stored ifmap word `ce` times, at one bus word
  per `ce` cycles. Fully connected passes with `ce` below 8 send one bus word
  per `8 / ce` cycles, because the feeder reads one word per position and
  row. Deadlock freedom of the block order rests on analysis and the
  top-level runs, with no formal proof.
- `i_flush` reaches the command readies of `bz_feed` and `bz_noc` through one
  gate, and every feeder pass change waits one GLB read latency for its
  return path.
- `bz_seq_load` and `bz_seq_pass` each run their own tile walker and
  multiplier over the same tile sequence, and `bz_seq_pass.sv` is about
  1,010 lines and `bz_ppu.sv` 626 lines, above the size at which a module is
  split. The two feeder streams each hold their own copy of the one-entry
  command register.
- The lead of one fully connected column over the others in `bz_ppu` is
  bounded by an assertion (16 staged positions), not by flow control.
- A batched product's resident weights load only after every tile of the
  earlier products is stored. The reference model's fully connected cycle
  estimate, which its mapper uses to choose the folding and the ring size,
  has not been compared with the block, and the mapper streams weights only
  when no resident folding fits.
- The first pass waits for the whole weight load and the whole first ifmap
  tile unless the tensors are 32-byte aligned, and the DMA load realigner
  takes one piece per cycle, so rows that share a beat load at about 0.75
  beats per cycle.
- The specification gives no bound from an AXI error response to the last
  strobed write beat of the failing layer. The top-level error tests allow
  eight cycles.
- Mutants M02 and M17 are waived as equivalent by reading, with no `eqy`
  proof.
- `pe_straddle` hangs by design on `ce` of 3, 5 or 7, which the legality
  check refuses. It is listed as a known failure of `make test`.
- Coverage and formal targets do not exist yet.
