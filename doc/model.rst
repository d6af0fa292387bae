Reference model
===============

The reference model is a transaction-level C model of the block, written from
``interface.rst`` alone. It holds a sparse byte image of the 40-bit DRAM space,
takes one 128-byte descriptor at a time and does what the block must do with
it: check it, compute the layer bit-exactly into the memory image, predict the
access counters and return the completion record. It also contains the mapper
that software would use to choose the folding of a layer.

The model is one C file (``dv/model/bz_model.c``) with one global state, so the
same object serves the SystemVerilog testbench over DPI-C, the C self-test and
the onnxruntime check through ``ctypes``. It compiles as C11 or C++ because
Verilator builds DPI sources with its C++ compiler.

Layers
------

A legal ``CONV``, ``DWCONV`` or ``FC`` descriptor is computed in three steps.

* The ifmap entries, weights and parameter records are read from the memory
  image at the descriptor's addresses and strides, in the layouts of
  ``interface.rst`` "Tensor layouts". 4-bit weights are sign-extended from
  their nibbles.
* Every output channel up to ``4 M4`` is summed over all ``4 C4`` input
  channels, taps and rows in 32-bit wrapping arithmetic. Input pixels outside
  the image contribute nothing, so the padding is never read.
* Channels below ``M`` go through the seven PPU steps. Channels from ``M`` to
  ``4 M4 - 1`` are written as zero. Only the bytes of output entries are
  written, so gaps between rows or groups keep their old contents.

The raw sums of the last layer stay available through ``bz_model_acc`` for
every channel below ``M``. Rounding is done with an arithmetic shift and an
explicit remainder test, so shifts 0 to 47 and every tie are exact.

An ``FC`` layer runs its ``B = B1 + 1`` products one after another. Product
``b`` reads position ``n`` as ``4 C4`` bytes at ``ifmap + b if_mat_stride + n
batch_stride``, takes its weight blocks from ``weights + b weight_mat_stride``
and writes ``4 M4`` bytes at ``output + b out_mat_stride + n batch_stride``,
with the residual at the same offsets from its own address. Row and group
strides are never read. All products share the parameters. The raw sums of
product ``b`` are kept as rows ``b N`` to ``b N + N - 1``, so
``bz_model_acc(b N + n, m, 0, 0)`` returns sum ``m`` of position ``n``.

With ``POOL`` the INT8 results of a channel are kept as an ``E`` by ``F``
plane and pooled into ``Ep`` by ``Fp`` elements, which are written to the
output tensor with the output strides. Elements of a window outside the plane
are skipped by both max and average. The average divides by the count of the
remaining elements with an integer quotient and a remainder test for the tie,
so it rounds half to even exactly. A ``FENCE`` changes no memory.

Legality and records
--------------------

``bz_model_check_desc`` applies the eight rules of ``interface.rst`` in their
order and returns the detail code of the first one that fails, or zero.
This includes the ``POOL`` rules and the ``FC`` rules: words 29 to 31 are
reserved unless the opcode is ``FC``, ``B1`` and ``WSTREAM`` need ``FC``, an
``FC`` folding has ``tile_h = 1`` and horizontal passes of whole output words,
and a streamed weights region is a ring of whole banks with at least
``max(3, ceil(Wp / 256) + 1)`` slots. The other reserved bits it checks are
every bit outside a named field of words 0 to 28. ``N`` may take any value
of its field from 1. ``bz_model_run_desc`` builds the record from the
same result. Words 4 and 5 (cycles) are returned as zero because the model has
no timing, so the testbench must mask them. Read and write errors come from
the testbench memory, which therefore writes those records' expected values
itself.

Counter prediction
------------------

Every call of ``bz_model_run_desc`` adds its prediction to the model's own
counters, which ``bz_model_counter`` reads and ``bz_model_counter_clear``
clears like ``CTRL.CNT_CLEAR``. ``CYCLES`` and the three stall counters are not
predicted and read as zero.

The seven predicted counters follow ``interface.rst``: ``DRAM_RD`` and
``DRAM_WR`` from "DRAM transfers", ``GLB`` from "Buffer accesses" with the row
sets of "Ifmap rows of a pass", and ``ARRAY``, ``RF`` and ``MACS`` from the
counting points of "Counters". The model walks the tiles, horizontal passes
and vertical passes of "Mapping and passes" and adds each pass's terms. With ``POOL`` each tile computes the convolution rows its windows need,
so rows shared by two tiles count twice. A ``DWCONV`` pass reads for each of
its channel groups only the rows of that group's own jobs, so a pass that cuts
a group reads fewer rows than the pass's whole row set.

A DRAM transfer is a 4-D list of chunks. Chunks that continue the previous one
in DRAM merge into a run, and each run costs 32 bytes for every aligned
32-byte block it touches. A descriptor that is fetched twice (dropped after an
illegal one and fetched again after ``RESUME``) costs its 128 bytes twice,
which the testbench adds.

Full tiles whose input rows all lie inside the image give the same on-chip
counts, so the model counts the first one and reuses it. This keeps the
mapper's search fast on large layers.

An ``FC`` layer is walked in its own loop nest (product, width tile,
horizontal pass, vertical pass) with ``f = npos = Nt``. Its terms differ from
a convolution in these places, all taken from ``interface.rst``:

* DRAM: the parameters once, resident weights once per product as one run,
  and per width tile the ``Nt`` ifmap runs, the residual runs and the output
  runs. With ``WSTREAM`` every pass of every width tile loads its blocks
  (``32 rows Bw`` bytes each, at ``32 Bw (b P + k0)``) as one transfer, so
  the weights are read again for every width tile.
* GLB: the DMA writes the resident weights (``MB P Bw`` words) once per
  product, and ``Nt ipitch_fc`` ifmap words and ``Nt opitch_fc`` residual
  words per tile, and the store reads ``Nt opitch_fc``. The ifmap
  feed reads ``rows Nt`` words per pass. A streamed pass adds its own filter
  words once more as DMA writes into the ring. In the last vertical pass the
  PPU reads one parameter word per column and group below ``M4`` and writes
  ``Nt`` words for every output word that holds one of those groups.
* ARRAY, RF and MACS follow the convolution rules with ``ceil(Nt ce / 8)``
  ifmap bus words per row.

Width tiles of one size and products count alike on chip, so the model
counts one tile of each size. DRAM is counted per product unless every
matrix stride is a multiple of 32 bytes, because the alignment of a run
changes its beats.

Mapper
------

``bz_model_map_desc`` chooses the folding of a ``CONV``, ``DWCONV`` or ``FC``
layer, with or without 4-bit weights, ``RESIDUAL`` or ``POOL``, for the array and
buffer sizes given to ``bz_model_config``. It reads the opcode, flags and
shape from the descriptor, keeps the addresses, strides and clamp, and writes
``E``, ``F``, the folding and the GLB regions. A non-zero ``tile_h`` in the
descriptor is kept, so a test can force the tile seams of a pooled layer.
``bz_model_map_conv`` is the older entry point for ``CONV`` from separate
arguments.

The search space is every ``p4`` up to ``min(4, M4)`` (1 for depthwise),
every ``ce`` that divides ``C4`` and passes the scratchpad rule (1 for
depthwise), every ``rows`` up to the pair count and every ``cols`` up to the
job count, and the tile heights ``ceil(E / k)``, in pooled rows with
``POOL``. A folding is kept only if its regions fit the buffer at their
minimum sizes.

Each folding gets a time and the cost of the paper "Eyeriss: A Spatial
Architecture for Energy-Efficient Dataflow for Convolutional Neural Networks"
(ISCA 2016), section "Energy-Efficient Dataflow", which weighs DRAM, GLB,
array and RF bytes at 200, 6, 2 and 1. The time is ``F T + 20`` cycles per
pass, or one cycle per DRAM beat of the busier AXI channel if that is longer,
plus one cycle per DRAM beat of the first tile's ifmap and of the last tile's
output, because those two transfers cannot overlap compute. The DRAM term
keeps port-bound depthwise layers from small tiles whose halo rows are read
again. We take the
cheapest folding among those within 3% of the fastest. Energy alone picks
foldings that leave columns idle (12 by 14 PEs for the 28x28x64 layer), and
with a wider margin it picks a single tile for that layer, whose whole ifmap
load and output store then sit outside compute.

Regions are placed weights, parameters, ifmap, output, residual, psum 0 and
psum 1, in that order. The mapper tries double ifmap and output buffers on bank
boundaries first, then packed, then single buffers the same two ways. It
returns -1 when no folding fits, for example a 64-to-64 3x3 layer on the
4-bank build, whose weights alone exceed 32 KiB.

For the 3x3 stride-1 28x28x64-to-64 layer with pad 1 and dense strides it
chooses ``p4 = 4``, ``ce = 1``, 16 rows, 16 columns and tiles of 4 rows, so
each tile is one horizontal pass of 16 jobs, and predicts ``DRAM_RD``
112,256, ``DRAM_WR`` 50,208 and ``MACS`` 28,901,376.

Fully connected mapping
~~~~~~~~~~~~~~~~~~~~~~~

For ``FC`` the mapper searches ``p4`` up to ``min(4, M4)``, every ``ce`` that
divides ``C4`` with a block of at most 512 bytes, the smallest ``rows`` for
each count of vertical passes, every ``cols`` that keeps horizontal passes on
whole output words, the width tiles ``ceil(N / k)``, one or two tile buffers
and, for streamed weights, a ring of two passes plus one slot or of one pass
plus one slot. Weights stream only when no resident folding fits, or when
the descriptor handed to the mapper already has ``WSTREAM``. A non-zero
``tile_w`` in that descriptor is kept. The weights region is placed at word
0, so a ring starts on a bank, and the other regions follow it on bank
boundaries when they fit that way, or packed otherwise.

The time of an ``FC`` folding is the sum over its passes of ``Nt T + 20``
cycles. A streamed pass loads while the previous pass computes when the ring
holds two passes and a slot, and between passes otherwise. Resident weights
load before each product, single tile buffers put each tile's load and store
between its passes, and the first tile's load and the last store are added.
The layer takes at least one cycle per beat of the busier AXI channel. As
for convolution, the cheapest folding within 3% of the fastest is chosen.

.. list-table::
   :header-rows: 1

   * - Layer (full build, dense strides)
     - Mapper's folding
     - Estimate
   * - ``FC`` 1024 to 1024, batch 16
     - ``WSTREAM``, ``p4 = 2``, ``ce = 8``, 16 rows, 16 columns, ``tile_w = 16``, ring of 17 slots
     - 34,836 cycles, bound by 32,768 beats of weights
   * - ``FC`` 512 to 512, batch 256
     - ``WSTREAM``, ``p4 = 1``, ``ce = 8``, 16 rows, 16 columns, ``tile_w = 86``, ring of 9 slots, two tile buffers
     - 71,808 cycles
   * - ``FC`` 1024 to 1024, batch 256
     - ``WSTREAM``, ``p4 = 1``, ``ce = 4``, 16 rows, 16 columns, ``tile_w = 43``, ring of 5 slots
     - 275,584 cycles

The batch-16 layer gets the folding of the architecture's table. For the
batch-256 layer the table's ``p4 = 2`` needs a ring of 17 slots for full
overlap, which leaves room for tiles of at most 58 positions, so five
tiles and five fetches of the weights. The mapper prefers three tiles of 86
with ``p4 = 1``, which read 16,384 fewer weight beats. The table's folding (``p4 = 2``,
``ce = 8``, 16 by 16, tiles of 64, a ring of 9 slots) is also legal. These
rows are printed by ``make test-model_selftest``, and the estimates are the
model's, not measurements.

DPI-C entry points
------------------

``dv/model/bz_model_dpi.svh`` holds the imports and ``bz_model_dpi.h`` the C
prototypes. Descriptors are ``int unsigned [32]`` with word 0 first, records
``int unsigned [8]``, and addresses ``longint``.

.. list-table::
   :header-rows: 1

   * - C prototype
     - Use
   * - ``void bz_model_reset(void)``
     - clears the memory image and the counters
   * - ``void bz_model_config(int array_rows, int array_cols, int glb_banks)``
     - build parameters for the legality rules and the mapper (16, 16, 32 after load)
   * - ``void bz_model_mem_write(long long addr, int value)``
     - writes one byte
   * - ``int bz_model_mem_read(long long addr)``
     - reads one byte, 0 to 255, unwritten bytes read zero
   * - ``int bz_model_check_desc(const unsigned int *desc)``
     - legality detail, 0 when legal
   * - ``int bz_model_run_desc(const unsigned int *desc, int index, unsigned int *record)``
     - runs one descriptor from ring slot ``index``, returns the record status
   * - ``int bz_model_map_desc(unsigned int *desc)``
     - fills ``E``, ``F``, the folding and the regions of the layer in ``desc`` (inout), and for ``FC`` also ``WSTREAM``, 0 on success
   * - ``int bz_model_map_conv(int c, int m, int h, int w, int r, int s, int u, int pad_top, int pad_bottom, int pad_left, int pad_right, int flags, unsigned int *desc)``
     - fills the folding of a ``CONV`` layer into ``desc`` (inout), 0 on success
   * - ``int bz_model_acc(int n, int m, int e, int x)``
     - raw sum of the last layer, for ``FC`` with ``n = b N + position`` and ``e = x = 0``
   * - ``int bz_model_requant(int acc, int bias, int mult, int shift)``
     - PPU steps 1 to 4 of one sum
   * - ``unsigned long long bz_model_counter(int index)``
     - predicted counter ``index`` since the last clear
   * - ``void bz_model_counter_clear(void)``
     - clears the predicted counters
   * - ``void bz_model_predict(const unsigned int *desc, unsigned long long *counts)``
     - the ten counter increments of one descriptor, without running it

The ``flags`` argument of the mapper uses the bit positions of descriptor word
0 (``W4`` is ``1 << 18``, ``RESIDUAL`` is ``1 << 19``).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``model_selftest``
     - 2,000 random layers (``CONV`` with strides 1 to 4, padding, 1x1 and 11x11, ``DWCONV``, 4-bit weights, residual, clamps, unaligned bases and gapped strides) against a direct nested-loop implementation, every output byte and raw sum; 1,000 random ``FC`` layers (1 to 3 products with their own weights and matrix strides that need not be multiples of 32 bytes, resident and streamed weights with rings of the minimum to two slots more, one or several width tiles, 4-bit weights, residual, random row and group strides) against a direct product, every output byte and raw sum, and all six predicted counters against a second count that walks every transfer chunk, pass, PE and output word; ``FC`` legality (``tile_h``, whole output words per horizontal pass, ``B1`` and matrix strides only with ``FC``, ring size, alignment and the three-slot case of D1 on both sides of its limit); the ``FC`` mapper on the three layers above, the table's batch-256 folding, and random layers on both builds; requantization on every shift with ties; legality of every rule and their order; DRAM beats of a dense and an unaligned layer; ``MACS`` in closed form; ``MACS``, ``ARRAY``, ``RF`` and ``GLB`` of three hand-folded layers (one pass, two vertical passes, a depthwise pass over two groups) written out term by term, and of about 1,900 random ``CONV`` and ``DWCONV`` layers (with 4-bit weights, residual or pooling) against a second count that visits every pass, PE, sent row and pooling window; legality of ``POOL`` rule by rule; the planned mapping of the 28x28x64 convolution (28,224 ideal cycles); mapper legality at 16x16 with 32 banks and 4x4 with 4 banks, that no neighbouring folding as fast is cheaper, and random depthwise and pooled layers with a preset tile height
     - passes
   * - ``model_onnx``
     - the twenty shapes of ``conv_shapes.json``: raw sums equal onnxruntime ``ConvInteger`` exactly, outputs agree with ``QLinearConv`` within one LSB, channels from ``M`` up are zero
     - passes
   * - ``onnx_conv_modes``
     - the same checks on twenty shapes each of ``conv_strided.json`` (strides 2 to 4), ``conv_large.json`` (R and S 6 to 11), ``conv_pointwise.json``, ``dwconv.json`` (``group = C``) and ``conv_w4.json`` (weights -8 to 7), with padding drawn per side, and the ten layers of ``conv_directed.json`` (the 11x11 stride-4 first layer of AlexNet on 227 by 227 with 3 channels, the depthwise target layer, depthwise 7x7 and 14x14 layers whose passes wrap over channel groups, padding larger than the stride, the 4-bit 28x28x64 convolution, and odd channel counts in each mode)
     - passes, 110 shapes
   * - ``onnx_post``
     - ``pool_shapes.json``: the convolution through ``QLinearConv``, then ``MaxPool``, or ``AveragePool`` with ``count_include_pad = 0``, within one LSB of the model, and the model's pooling equal to an independent pooling in the check applied to the model's own sums; every window, stride, pad and mode combination. ``residual_shapes.json``: ``QLinearConv`` then ``QLinearAdd`` with unit scales, within one LSB
     - passes, 40 shapes
   * - ``onnx_fc``
     - ``fc_shapes.json``: eight ``FC`` layers of one product and twelve batched layers of two to four products, each product with its own weights, 1 to 40 positions (four layers of one), ``C`` up to 300 and ``M`` up to 200, mostly not multiples of four, four with 4-bit weights, six with ``WSTREAM`` set before mapping and three with a preset ``tile_w``, mapped by the model with gapped position strides and ifmap and output matrix strides that need not be multiples of 32 bytes. Raw sums equal ``MatMulInteger`` exactly (3-D inputs for the batched layers), outputs agree with ``QLinearMatMul`` (one scale per layer, zero bias) within one LSB, channels from ``M`` up are zero. The same checks on the seven layers of ``fc_directed.json`` on the full build: both ``FC`` targets, 1024 to 1024 at batch 256, 1024 to 1000 at one position, 1001 to 999 at 7 positions, 512 to 512 with 4-bit weights and ``WSTREAM`` set, and eight products of 64 to 64
     - passes, 27 shapes
   * - ``model_dpi``
     - the DPI imports under Verilator: twelve mapped layers against a direct convolution written in SystemVerilog, counter accumulation and an illegal ``FENCE``
     - passes

Even shapes are mapped for the full build and odd ones for the 4x4 build with
4 banks. The shape files in ``dv/tests/cases`` are written by
``dv/onnx/gen_shapes.py`` on fixed seeds. Every onnxruntime test first
regenerates them and fails if one differs, and ``make model-cases`` rewrites
them.

The onnxruntime checks derive each channel's multiplier and shift from
``x_scale w_scale / y_scale`` as the largest shift up to 47 whose multiplier,
rounded to nearest with ties to even, fits 16 bits. ``ConvInteger`` gets the
input shifted into ``uint8`` with zero point 128, which is exact and pads with
the zero point. ``MatMulInteger`` keeps an ``int8`` input, because
onnxruntime's kernel for ``uint8`` inputs with ``int8`` weights saturates pairs
of products to 16 bits and is not exact. The bias goes to ``QLinearConv`` as
``B``. ``AveragePool``
runs on the float values of the ``QLinearConv`` output. The checks need
``numpy``, ``onnx`` and ``onnxruntime`` in ``MODEL_PYTHON`` (the ``venv``
under the build folder when present, else ``python3``) and fail without them.

Open points
-----------

* The ``FC`` time estimate of the mapper decides between foldings. It has
  been compared with the block only on the two ``FC`` targets (verification
  note, "Results"), and it is low where the weight stream bounds the layer,
  because it assumes one R beat per cycle.
* The mapper streams weights only when no resident folding fits, so a layer
  whose resident weights fit gets ``WSTREAM`` only when the caller sets it.
