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
- INT8 stride-1 convolution checked end to end with kernels up to 5x5, zero
  padding, channel counts that are not a multiple of four, and folding
  over input and output channels: several vertical passes with psum
  read-modify-write through the buffer, several horizontal passes, passes
  that wrap over two output-channel blocks and output-row tiles. Kernels up
  to 11x11, strides up to 4 and 4-bit weights are exercised in the PE unit
  tests only.
- Post-processing with bias, per-channel multiplier and shift with round half
  to even, saturation, clamp (ReLU, ReLU6, clip).
- 256-bit AXI4 DMA with 4-D strided transfers, unaligned bases, merged
  16-beat bursts, 32 reads in flight and in-order write completion.
- Illegal descriptors and AXI read errors halt the engine with a record, and
  `RESUME` continues with the next descriptor.
- 64-bit access and stall counters behind the APB registers.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| 3x3 stride-1 conv, 28x28x64 to 64, 200-cycle read latency, 10% backpressure | 35,166 cycles, 80.3% of 1,024 MACs per cycle | 85% | `make test-top_conv_perf` |
| Reference model against onnxruntime `ConvInteger` (exact) and `QLinearConv` (1 LSB) | 20 of 20 shapes agree | 20 | `make test-model_onnx` |
| The same 20 shapes through the RTL, descriptor to interrupt | every output byte matches the model | all | `make test-top_conv_shapes` |
| DMA R channel busy on a long contiguous read, 200-cycle latency | 100% (4,096 beats in 4,096 cycles) | 95% | `make test-dma_random_s1` |
| PE rate with data present | one MAC per lane per cycle, no bubbles between pixels or passes | T cycles per pixel | `make test-pe_rate` |
| Filter and ifmap global stages | 1 word per cycle | 1 | `make test-noc_mcast` |
| Psum-in and psum-out | 1.99 column words per cycle | 2 | `make test-noc_psum` |
| Sequencer pass change | 17.9 cycles per pass on average | 20 | `make test-seq_rate` |
| Mutants (deliberate test bugs in copies, `doc/mutants.rst`) | 27 of 30 killed, 2 equivalent by reading and waived, 1 known survivor | every one killed or proved equivalent | `make mutants` |

## Known issues

- The 3x3 convolution target is missed: 80.3% of peak against 85%
  (`make test-top_conv_perf`).
- The depthwise target (45%) cannot be met through a 256-bit port. The ifmap
  alone needs 6,272 beats against 441 cycles at peak, a bound of about 6.8%.
  Depthwise layers are not built yet, so it is not measured.
- The fully connected targets (90% of read bandwidth at batch 16, 80% of
  peak at batch 256) are not measured, because `FC` is not built yet.
- Not built yet: `DWCONV`, `FC` and batched matrix multiply, 4-bit weights
  end to end, residual add, pooling, streamed weight regions (`WSTREAM`).
  The legality check refuses `POOL` and `WSTREAM`.
- Convolutions with `ce` of 2 or more read each stored ifmap word `ce` times,
  so the ifmap stream runs at one word per `ce` cycles on those layers.
- Abort and recovery are built in `bz_cmd` and the units' flush paths, but
  no top-level test aborts under traffic yet. Write, descriptor-fetch and
  record-write errors and DECERR have unit tests only.
- The row stages of the array report no idle state, so `bz_arr`'s `o_idle`
  covers the PEs only.
- `GLB`, `ARRAY` and `RF` counters are not yet compared with the model.
  `DRAM_RD`, `DRAM_WR` and `MACS` are compared in `top_conv_one`.
- Coverage and formal targets do not exist yet.
- Mutant M13 survives: no test checks that a completion record enters the
  AXI write stream only between two store commands, as `doc/dma.rst` says.
  A first check in the DMA testbench also fired on the unmutated RTL in two
  of three seeds. Whether the check or the RTL is at fault was not found, so
  the check was not kept. The two waived mutants (M09, M17)
  are equivalent by reading and have no `eqy` proof yet.
- `ppu_random` fails its strict rate check: when every column ends an output
  row in the same cycles, the single PPU write port loses 19 cycles in a run
  of 10,516. It is listed as a known failure of `make test`.
- `pe_straddle` hangs by design on `ce` of 3, 5 or 7, which the legality
  check now refuses. It is listed as a known failure of `make test`.
- `make synth` at full size fails the flow's memory check: the command
  slots and parameter store of `bz_ppu` are arrays over 4,096 bits that are
  not macros. A run with the limit raised did not finish.
- `make pnr` has laid out `bz_csr` only (WC setup +581.7 ps, hold +19.4 ps,
  BC setup +670.9 ps, hold +47.6 ps, no DRC violation). In the reduced build
  `bz_dma`, `bz_feed`, `bz_ppu` and `bz_seq` are over the 40,000-cell limit
  and must shrink or split before their layout.
- Before placement `bz_ppu` has the least slack, +82 ps (`make synth
  BZ_DESIGN=bz_ppu BZ_SIZE=small`), on the column counters updated from
  `i_psum` in its arrival cycle. Several units have combinational paths from
  inputs to outputs that add up at the top level, for example a filter valid
  of `bz_noc` that depends on the row ready.
