Reference model
===============

The reference model is a transaction-level C model of the block, written from
``interface.rst`` alone. It holds a sparse byte image of the 40-bit DRAM space,
takes one 128-byte descriptor at a time and does what the block must do with
it: check it, compute the layer bit-exactly into the memory image, predict the
access counters and return the completion record. It also contains the mapper
that software would use to choose the folding of a convolution.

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

Pooling is not modelled yet, and ``POOL`` is illegal in this release anyway.
A ``FENCE`` changes no memory.

Legality and records
--------------------

``bz_model_check_desc`` applies the eight rules of ``interface.rst`` in their
order and returns the detail code of the first one that fails, or zero. The
reserved bits it checks are every bit outside a named field of words 0 to 28,
and all of words 29 to 31. ``bz_model_run_desc`` builds the record from the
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

DRAM counts follow the layer's transfer list. A transfer is a 4-D list of
chunks. Chunks that continue the previous one in DRAM merge into a run, and
each run costs 32 bytes for every aligned 32-byte block it touches.

.. list-table::
   :header-rows: 1

   * - Transfer
     - When
     - Chunks
   * - descriptor
     - every fetched descriptor
     - one 128-byte burst
   * - record
     - every completed descriptor
     - one 32-byte beat
   * - parameters
     - once per layer
     - ``32 M4`` bytes at the parameter address
   * - weights
     - once per layer (resident)
     - every block, ``32 Bw`` bytes each, contiguous
   * - ifmap
     - every output-row tile
     - ``4 W`` bytes per stored row, rows clipped to the image, all ``C4`` groups
   * - residual
     - every tile, with ``RESIDUAL``
     - ``4 F`` bytes per output row of the tile, all ``M4`` groups
   * - output
     - every tile
     - ``4 F`` bytes per output row of the tile, all ``M4`` groups

A descriptor that is fetched twice (dropped after an illegal one and fetched
again after ``RESUME``) costs its 128 bytes twice, which the testbench adds.

``MACS`` and ``ARRAY`` follow the counting points of ``interface.rst``
directly from the pass enumeration of "Mapping and passes". ``RF`` and ``GLB``
need choices that the specification leaves to the design, and we took these:

* ``RF`` counts, per PE in use and pass, ``F T`` MAC cycles at the ifmap bytes
  plus 4, ``32 Bw`` weight bytes, ``4 npos ce`` ifmap bytes and 32 bytes per
  chain word.
* ``GLB`` counts the load and store words of the transfer list, ``Bw`` words
  per filter block and pass, ``ce min(ceil(npos / 8), ipitch)`` words per
  distinct stored ifmap row of a pass, ``cols ceil(F p4 / 2)`` psum words per
  read and write, and in the final pass ``p4`` parameter words per channel
  block plus ``p4 opitch`` output words (twice with ``RESIDUAL``) per column.
* Only rows below ``rows`` count as PEs in use. PEs that forward the chain
  below the tail are not counted.

Until the hardware counters run, only ``DRAM_RD``, ``DRAM_WR`` and ``MACS`` of
convolutions should be compared exactly. The ``FC`` transfer list (whole
``[N][C]`` input once, output once) is also unverified.

Mapper
------

``bz_model_map_conv`` chooses the folding of a ``CONV`` layer for the array
and buffer sizes given to ``bz_model_config``. It keeps the addresses, strides,
clamp and flags already in the descriptor and writes the shape, ``E``, ``F``,
the folding and the GLB regions. Only what this release runs is searched:
resident weights, ``tile_w = F`` and no pooling.

The search space is every ``p4`` up to ``min(4, M4)``, every ``ce`` that
divides ``C4`` and passes the scratchpad rule, every ``rows`` up to the pair
count and every ``cols`` up to the job count, and the tile heights
``ceil(E / k)``. A folding is kept only if its regions fit the buffer at
their minimum sizes and no horizontal pass spans more than two output-channel
blocks, which keeps the filter traffic of a pass low.

Each folding gets a compute time (``F T + 20`` cycles per pass) and the cost
of the paper "Eyeriss: A Spatial Architecture for Energy-Efficient Dataflow for
Convolutional Neural Networks" (ISCA 2016), section "Energy-Efficient
Dataflow", which weighs DRAM, GLB, array and RF bytes at 200, 6, 2 and 1. We
take the cheapest folding among those within 10% of the fastest. Energy alone
picks foldings that leave columns idle (12 by 14 PEs for the 28x28x64 layer),
which would miss the throughput target.

Regions are placed weights, parameters, ifmap, output, residual, psum 0 and
psum 1, in that order. The mapper tries double ifmap and output buffers on bank
boundaries first, then packed, then single buffers the same two ways. It
returns -1 when no folding fits, for example a 64-to-64 3x3 layer on the
4-bank build, whose weights alone exceed 32 KiB.

For the 3x3 stride-1 28x28x64-to-64 layer with pad 1 and dense strides it
chooses ``p4 = 4``, ``ce = 1``, 16 rows, 16 columns and one tile of 28 rows,
and predicts ``DRAM_RD`` 87,680, ``DRAM_WR`` 50,208 and ``MACS`` 28,901,376.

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
   * - ``int bz_model_map_conv(int c, int m, int h, int w, int r, int s, int u, int pad_top, int pad_bottom, int pad_left, int pad_right, int flags, unsigned int *desc)``
     - fills the folding of a convolution into ``desc`` (inout), 0 on success
   * - ``int bz_model_acc(int n, int m, int e, int x)``
     - raw sum of the last layer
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
     - 2,000 random layers (``CONV`` with strides 1 to 4, padding, 1x1 and 11x11, ``DWCONV``, ``FC`` with batch, 4-bit weights, residual, clamps, unaligned bases and gapped strides) against a direct nested-loop implementation, every output byte and raw sum; requantization on every shift with ties; legality of every rule and their order; DRAM beats of a dense and an unaligned layer; ``MACS`` in closed form; the planned mapping of the 28x28x64 convolution (28,224 ideal cycles); mapper legality at 16x16 with 32 banks and 4x4 with 4 banks, and that no neighbouring folding as fast is cheaper
     - passes
   * - ``model_onnx``
     - the twenty shapes of ``dv/tests/cases/conv_shapes.json``, even ones mapped for the full build and odd ones for the 4x4 build with 4 banks: raw sums equal onnxruntime ``ConvInteger`` exactly, outputs agree with ``QLinearConv`` within one LSB, channels from ``M`` up are zero; it first regenerates the shape file and fails if it differs
     - passes
   * - ``model_dpi``
     - the DPI imports under Verilator: twelve mapped layers against a direct convolution written in SystemVerilog, counter accumulation and an illegal ``FENCE``
     - passes

The onnxruntime check derives each channel's multiplier and shift from
``x_scale w_scale / y_scale`` as the largest shift up to 47 whose multiplier,
rounded to nearest with ties to even, fits 16 bits. ``ConvInteger`` gets the
input shifted into ``uint8`` with zero point 128, which is exact and pads with
the zero point. The bias goes to ``QLinearConv`` as ``B``. The check needs
``numpy``, ``onnx`` and ``onnxruntime`` in ``MODEL_PYTHON`` (the ``venv``
under the build folder when present, else ``python3``) and fails without them.
``make model-cases`` rewrites the shape file from its generator.

Open points
-----------

These are places where ``interface.rst`` does not fix what the model needs.

* Depthwise weights. The block index ``(b G + g) R + r`` does not say which
  ``g`` a depthwise block has. The model takes block ``b R + r`` of ``Bw =
  ceil(16 S ce / 32)`` words, with the weight of channel ``4 b + l`` and tap
  ``s`` at byte ``((s ce + k) 4 + l) 4 + l``.
* ``FC`` regions. The minimum ifmap and output sizes of the region table give
  ``C4`` and ``M4`` words for ``H = W = 1``, which cannot hold ``tile_w``
  positions.
* Two blocks per pass. A horizontal pass can span more than two channel blocks
  when ``cols`` exceeds the rows of a tile plus one, which the filter command
  cannot express, yet no legality rule refuses it.
* Transfer list. ``interface.rst`` does not state which transfers a layer
  makes, which ``DRAM_RD`` and ``DRAM_WR`` depend on. The table above is the
  model's assumption.
