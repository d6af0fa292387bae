Verification
============

We verify ``bz_top`` from its ports. Every top-level test drives the block
through its APB registers and a descriptor ring in a testbench AXI memory, and
every expected value comes from the C reference model described in
``model.rst``. Nothing in the testbench looks inside the design.

The unit testbenches under ``dv/<unit>`` are described with their units. This
note covers the top level.

Testbench
---------

``tb_bz_top`` instantiates ``bz_top`` with the same parameters as the build
under test, and around it:

* ``bz_tb_axi_mem``, a sparse byte-addressed AXI4 slave memory;
* ``bz_tb_axi_check``, protocol assertions on all five AXI channels;
* ``bz_tb_apb_master``, an APB4 master that runs one access at a time;
* ``bz_tb_apb_check``, protocol assertions on the APB port.

A test is selected with ``+test=<name>``. All tests share one Verilator build
per configuration, run with assertions on, start from random register state
(``--x-initial unique``), and end on a cycle watchdog
(``+watchdog=<cycles>``). A test prints ``PASS <name>`` or ``FAIL`` lines and
exits non-zero on failure.

Every draw of a test comes from ``+seed=<n>``, which the test prints first
(``seed <n>``). The seed also goes to ``+verilator+seed``, which sets the
random register state. Verilator's ``$urandom(seed)`` reseeds only the
simulator's shared generator, while class methods draw from the generator of
the process that calls them, so ``tb_bz_top`` seeds its main process with
``process::self().srandom``. The random chains draw their layers from their
own generator, seeded from the same value. Each test runs in ``make test`` on
the seed written as the fourth argument of its line in ``dv/top/test.mk`` or
``dv/top/err.mk`` (1 where none is written), and ``BZ_SEED=<n>`` on the
command line overrides it. ``make regress SEEDS=<n>`` runs every seeded unit
and top-level test, except the five performance tests, on seeds 1001 to
1000 + n outside ``make test`` and lists the runs that failed with their
seeds. ``REGRESS_SET=unit`` or ``REGRESS_SET=top`` narrows it to one side.
With seed 1 and seed 2 ``top_conv_one`` draws different strides and
tensor offsets (640 and 960 bytes compared) and passes on both, also when
only ``+seed`` changes. ``top_field_tiles``, ``top_field_fc_width``,
``top_err_two_layers`` and ``top_err_storm`` also pass on seed 2, with other
row strides and error timing than on seed 1. The unit side of
``make regress`` is reported under "Further seeds".

Reference model
~~~~~~~~~~~~~~~

The model keeps its own byte image of DRAM. The testbench writes every input
byte (ifmap, weights, parameters, residual) to both the AXI memory and the
model image. It lays out the weights itself from ``interface.rst`` "Tensor
layouts" (INT8, 4-bit and depthwise blocks), so a layout that the model reads
differently shows up as a mismatch.
The output tensor and 64 bytes on either side of it are filled with the same
random bytes in both. When a descriptor is written into the ring, the model
runs it on its image and returns the expected completion record, so layers
are modelled in ring order and a layer that reads an earlier layer's output
sees the model's own result.

After the block completes a descriptor we compare:

* the record in memory with the model's record, word by word, except the
  cycles field (words 4 and 5), which must only be non-zero;
* every byte from 64 bytes below the output tensor to 64 bytes above it,
  gaps between rows and groups included, between the AXI memory and the model
  image. A mismatch is reported with its group, row, column and channel, or as
  outside the tensor.

The folding comes from the model's mapper (``bz_model_map_desc``), which takes
the opcode, flags, shape, pads and pooling fields and fills the rest. A
preset ``tile_h`` is kept, which the pooled tests use to put windows on the
tile seams. To reach cases the mapper does not choose on its own, a test can
bend the folding of an unpooled layer: at least two vertical passes, at least
two horizontal passes, a horizontal pass that wraps over two output-channel
blocks, at least two output-row tiles, or every column in use.
The testbench then places the GLB regions at the minimum sizes of
``interface.rst`` and keeps the bent folding only if ``bz_model_check_desc``
finds it legal.

Counters
~~~~~~~~

The hardware counters and the model's predictions are cleared together
whenever the block is idle (``CNT_CLEAR`` when the ring is programmed and
after every checked batch), and compared at the next idle point. So every
layer of every top-level test is inside exactly one comparison. We compare
``DRAM_RD``, ``DRAM_WR``, ``GLB``, ``ARRAY``, ``RF`` and ``MACS`` exactly and
print ``CYCLES`` and the stall counters. A mismatch fails the test.

The descriptor part of ``DRAM_RD`` is also checked against the bus: the
testbench counts R beats of ID 0 and expects four per descriptor put into the
ring. After a halt, descriptors that were fetched ahead are dropped and read
again, so in ``top_illegal`` and after the ``RESUME`` of ``top_axi_error`` the
descriptor bytes are taken from the bus count instead. The layer that fails
with an AXI error has no exact count, so ``top_axi_error`` compares only the
layer that runs after ``RESUME``, against ``bz_model_predict``.

Strides are dense or carry random gaps of 4 to 36 bytes per row and 32 bytes
per group, and tensor bases are random multiples of four bytes. All addresses
use bits above 32.

AXI memory model
~~~~~~~~~~~~~~~~

The memory keeps 32-byte lines in an associative array, and unwritten bytes
read as zero. It resets with the block and drops every outstanding
transaction, but keeps its contents. Its knobs are set by the tests.

.. list-table::
   :header-rows: 1

   * - Knob
     - Meaning
   * - ``read_latency``
     - cycles from the AR handshake to the first R beat of the burst
   * - ``write_latency``
     - cycles from the last W beat to the B response
   * - ``ar_stall_pct``, ``aw_stall_pct``, ``w_stall_pct``
     - percentage of cycles with ``ARREADY``, ``AWREADY`` or ``WREADY`` low
   * - ``r_gap_pct``
     - percentage of cycles in which no new R beat is offered
   * - ``r_interleave``
     - R beats of ready bursts with different IDs interleave beat by beat, in
       random order; bursts of one ID stay in order
   * - ``add_error``
     - an address range that answers SLVERR or DECERR on reads or on writes;
       a burst that touches it gets the response on every beat and writes
       nothing

Up to 64 read bursts are accepted. Write data may arrive before its address.

Protocol checks
~~~~~~~~~~~~~~~

``bz_tb_axi_check`` asserts, on every cycle out of reset:

* valid held and payload stable until ready on AR, AW, W, R and B;
* ``LEN`` at most 15, ``SIZE`` 5, ``BURST`` INCR, ``LOCK``, ``CACHE``,
  ``PROT`` and ``QOS`` zero, read IDs 0 or 1 and write ID 0;
* no burst crosses a 4 KiB boundary;
* ``WLAST`` exactly on the last beat of its burst, with data allowed ahead of
  its address;
* no R or B handshake without an outstanding burst of that kind, and
  ``RREADY`` or ``BREADY`` only while one is outstanding (an address
  handshake in the same cycle counts);
* from the second cycle of reset on, every valid and ready of both sides is
  low.

``bz_tb_apb_check`` asserts that the setup phase is followed by the access
phase, that the request is stable while ``PREADY`` is low, that ``PREADY`` is
low in the first access cycle and high in the second, and that ``PREADY`` is
low in reset. ``tb_bz_top`` asserts that ``o_irq`` is low from the second
cycle of reset on, since the interrupt is a register.

Tests
-----

The tests are registered in ``dv/top/test.mk``. ``make test-<name>`` runs one.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus
     - Checks
   * - ``top_regs``
     - full
     - every register, an APB read in the first cycle after each of two resets
     - reset values, ``CONFIG``, unused bits, ``RING_SIZE`` limits, head and
       tail cleared by ring writes, ``PSLVERR`` on partial strobes, read-only
       and unlisted addresses with nothing changed, idle abort setting
       ``ABORT_DONE`` and ``HALTED``, W1C, the interrupt mask and ``o_irq``,
       ``RESUME``, self-clearing ``CTRL`` bits
   * - ``top_conv_one``
     - full
     - one 8-to-8 channel 3x3 convolution on 8x8 with pad 1
     - output, record, ``DONE`` interrupt, ``PSLVERR`` on ring writes while
       busy, ``DRAM_RD``, ``DRAM_WR`` and ``MACS`` against the model,
       ``CYCLES`` non-zero
   * - ``top_conv_shapes``
     - full
     - the twenty shapes of ``dv/tests/cases/conv_shapes.json`` in batches of
       one to four, every fifth with the mapper's folding and the others
       bent, random latency, backpressure, R gaps and interleaving per batch
     - outputs, records and interrupts. Several vertical passes, several
       horizontal passes, a wrapping pass, several tiles and channel counts
       that are not a multiple of four must each be hit at least once
   * - ``top_conv_b2b``
     - full
     - seven descriptors on a four-slot ring: a layer, a layer without barrier
       whose GLB regions overlap the first layer's output region, a layer with
       barrier that reads the first layer's output, a fence and three more
       layers that wrap the ring
     - every output (the first layer's in particular), every record before
       its slot is reused, the interrupt
   * - ``top_reset``
     - full
     - two layers, reset while reads and writes are outstanding, an APB read
       in the first cycle after reset, then a clean layer
     - registers back at reset values, no AXI traffic before ``ENABLE``, the
       clean layer's output and record
   * - ``top_illegal``
     - full
     - a legal layer, one illegal descriptor for each of the eight legality
       rules, then a legal layer, with ``RESUME`` after each halt
     - the ``ILLEGAL`` record with the rule as detail, ``ERROR`` interrupt,
       ``HALTED``, ``ERR_INFO``, ``ERR_INDEX``, head past the descriptor, and
       both legal layers
   * - ``top_axi_error``
     - full
     - three layers, the middle one answered with SLVERR on every weight
       read, then ``RESUME``
     - the first layer's output and record, the failing layer's
       ``READ_ERROR`` record with the response and an address inside the
       error range, ``ERROR`` interrupt, ``HALTED``, the error registers, head
       past the failing layer, and the third layer run after ``RESUME``
   * - ``top_conv_perf``
     - full
     - the 3x3 stride-1 28x28x64 to 64 convolution with pad 1, 200-cycle read
       latency, B 200 cycles after the last beat, 10% of cycles with
       ``ARREADY``, ``AWREADY`` and ``WREADY`` low
     - output, record, counters; prints the cycles from the first descriptor
       ``ARVALID`` to ``o_irq`` and the MACs per cycle as a fraction of 1,024,
       and fails below 85% (more than 33,205 cycles)
   * - ``top_smoke``
     - reduced
     - one 6-to-8 channel 3x3 convolution on the 4x4 array with 4 banks
     - output, record, interrupt
   * - ``top_conv_strided``
     - full
     - the twenty shapes of ``conv_strided.json`` (strides 2 to 4, kernels up
       to 7x7, independent pads), then padding larger than the stride: 3x3
       stride 1 pad 2, 5x5 stride 2 pad 3, 7x7 stride 3 pad 4, and 5x4 stride
       2 with pads 3, 1, 0 and 3
     - outputs, records, interrupts, counters, at least one odd channel count
   * - ``top_conv_large``
     - full
     - the twenty shapes of ``conv_large.json`` (kernels 6 to 11, strides 1 to
       4), an 11x11 stride-4 kernel on 19x227 with 3 input channels, 11x11
       stride 1 pad 5, and 7x3 stride 1
     - outputs, records, interrupts, counters
   * - ``top_conv_pointwise``
     - full
     - the twenty shapes of ``conv_pointwise.json``, 7 to 5 channels, and 13
       to 10 channels at stride 2
     - outputs, records, interrupts, counters
   * - ``top_conv_w4``
     - full
     - the twenty shapes of ``conv_w4.json`` with ``W4``, 6 to 9 channels 3x3,
       16 to 8 channels 5x5 stride 2 pad 2, and 10 to 7 channels 1x1
     - outputs, records, interrupts, counters
   * - ``top_dwconv``
     - full
     - the twenty shapes of ``dwconv.json``, 6 and 10 channels, then 3x3 pad 1
       on 7x7x64 and 14x14x64 with all 16 columns in use
     - outputs, records, interrupts, counters; on 7x7 and 14x14 a horizontal
       pass must hold jobs of at least two channel groups and the job list
       must wrap from one group to the next
   * - ``top_conv_pool``
     - full
     - the twenty shapes of ``pool_shapes.json`` (every window, stride,
       padding and mode, after plain, strided, depthwise and 4-bit layers),
       3x3 stride-2 pad-1 max pooling with ReLU6 (``clamp_hi`` 96), and 2x2
       stride-1 average pooling on 20x18 with five pooled rows per tile
     - outputs, records, interrupts, counters, the preset ``tile_h`` kept
   * - ``top_pool_d2``
     - full
     - a 7x7 stride-2 pad-3 convolution, 3 to 8 channels on 64x40, with 3x3
       stride-2 pad-1 max pooling and four pooled rows per tile (eight
       convolution rows and one shared row)
     - output, record, interrupt, counters
   * - ``top_residual``
     - full
     - the twenty shapes of ``residual_shapes.json`` and a 16-to-16 3x3 layer
       on 14x14, each with ``RESIDUAL``
     - outputs, records, interrupts, counters
   * - ``top_conv_crosses``
     - full
     - the 70 shapes of ``conv_crosses.json``, one for every stride, kernel
       class (2 to 3, 4 to 7 and 8 to 11) and padding class (no pad, largest
       pad below the stride, at or above it) that the pad rule allows, with
       INT8 and 4-bit weights, then 1x1 layers at strides 1 to 4 with both
       weight widths. The clamp cycles through none, ReLU, ReLU6 and a clip
       of -40 to 70
     - outputs, records, interrupts, counters; the file must hold every
       reachable cross
   * - ``top_dwconv_crosses``
     - full
     - the 35 shapes of ``dwconv_crosses.json``, the same crosses for
       ``DWCONV`` with 1x1 kernels included
     - as ``top_conv_crosses``
   * - ``top_dw_perf``
     - full
     - the 3x3 stride-2 pad-1 depthwise layer on 56x56x64 with the traffic of
       ``top_conv_perf``
     - output, record, counters; prints the cycles, the fraction of 1,024
       MACs per cycle and the fraction of those cycles with an R handshake
       (the R channel's busy fraction, counted at the ports), and fails below
       45% of peak (at most 980 cycles)
   * - ``top_w4_perf``
     - full
     - the 3x3 stride-1 28x28x64 to 64 convolution with pad 1 and ``W4``, with
       the traffic of ``top_conv_perf``
     - output, record, counters; prints the cycles and the fraction of 2,048
       MACs per cycle
   * - ``top_fc_shapes``
     - full
     - the twenty shapes of ``fc_shapes.json`` (twelve of two to four
       products, four with ``N = 1``, six with ``WSTREAM`` forced) in batches
       of one to four, every fifth with the mapper's folding and the others
       bent as below, random traffic per batch
     - outputs, records, interrupts, counters. Several vertical passes,
       several horizontal passes, several width tiles, ``WSTREAM``, ``B > 1``,
       ``W4`` and channel counts that are not a multiple of four must each be
       hit at least once
   * - ``top_fc_directed``
     - full
     - ``N = 1`` (200 to 100, 1024 to 64 and 3 to 1 channels); odd channel
       counts (37 to 53, 5 to 7 over width tiles, 70 to 35 over vertical
       passes); ``W4`` (96 to 40, and 61 to 30 with three products); ``B`` of
       6 with ``RESIDUAL`` and its own weights per product, and ``B`` of 5
       sharing one weight matrix; then the layers of ``fc_directed.json``
       below 256 positions other than 1024 to 1024 (1024 to 1000 at
       ``N = 1``, 1001 to 999 at ``N = 7``, 512 to 512 at ``N = 64`` with
       ``W4`` and ``WSTREAM``, eight products of 64 to 64 at ``N = 16``)
     - outputs, records, interrupts, counters, a single width tile for
       ``N = 1``, non-zero matrix strides
   * - ``top_fc_activation``
     - full
     - five ``FC`` layers with the mapper's folding in one batch, with
       8-cycle latencies, 10% ready stalls and R gaps and interleaving. ReLU6
       (``clamp_hi`` 96) runs on 96 to 40 at ``N = 9`` and on 64 to 48 at
       ``N = 5`` with ``B = 3``, and a clip of -40 to 70 on 37 to 53 at
       ``N = 6``, on 40 to 24 at ``N = 3`` with ``B = 2`` and on 61 to 30 at
       ``N = 4`` with ``W4``
     - outputs, records, the interrupt, counters; for every layer, from the
       model's sums requantized by ``bz_model_requant`` without the clamp,
       at least one output below ``clamp_lo`` and one above ``clamp_hi``
   * - ``top_fc_wide``
     - full
     - 1024 to 1024 at ``N = 256`` with the mapper's folding
     - output, record, counters; the mapper must choose ``WSTREAM`` and
       several width tiles (review case R1)
   * - ``top_fc_ring``
     - full
     - review case D1 on a three-slot ring: 512 to 64 at ``N = 8`` with
       ``p4 = 1``, ``ce = 8``, 16 columns, 8 rows and two width tiles, a pass
       of 512 words that wraps the ring; the same layer with 9 rows (576
       words); then a small streamed layer
     - the first layer's output; the second gets ``ILLEGAL`` with detail 7
       ``REGION`` from the model and from the record, ``ERR_INFO``,
       ``ERR_INDEX``, ``HALTED`` and ``ERROR``; after ``RESUME`` the third
       layer's output; counters
   * - ``top_fc_b2b``
     - full
     - without barriers: a convolution, a streamed ``FC`` layer (256 to 96,
       ``N = 12``, ``B = 2``, twelve passes per product through three slots)
       whose ring covers the convolution's output region, and a convolution
       whose regions cover the ring
     - every output, record and counter, the interrupt
   * - ``top_fc_bw``
     - full
     - 1024 to 1024 at ``N = 16`` with the mapper's folding and the traffic of
       ``top_conv_perf``
     - output, record, counters; prints the R beats over the cycles from the
       first descriptor ``ARVALID`` to ``o_irq`` and fails below 90%
   * - ``top_fc_perf``
     - full
     - 512 to 512 at ``N = 256`` with the mapper's folding and the traffic of
       ``top_conv_perf``
     - output, record, counters; prints the cycles and the fraction of 1,024
       MACs per cycle and fails below 80% (more than 81,920 cycles)

   * - ``top_random_s1``, ``top_random_s2``
     - full
     - six chains of four to eight descriptors on an eight-slot ring, see
       "Random chains", on chain seeds 1 and 2
     - outputs, records, interrupts, counters after every chain, and the
       order rules of "Command processing" on the AXI trace
   * - ``top_random_small_s1``, ``top_random_small_s2``
     - reduced
     - thirty chains on the 4x4 array with 4 banks, with smaller layers, on
       chain seeds 3 and 4
     - as above

   * - ``top_field_vertical``, ``top_field_horizontal``, ``top_field_wrap``,
       ``top_field_tiles``, ``top_field_strides``, ``top_field_depthwise``,
       ``top_field_fc_width``, ``top_field_pool``
     - full
     - unit layers (see "Receptive field") folded for one case each: five,
       two and three vertical passes (``ce`` 1 and 2, ``W4``); eight and two
       horizontal passes on whole blocks; passes that wrap from one
       output-channel block to the next, alone and with three vertical
       passes; five and four row tiles with padding on every side, also
       uneven; strides 2, 3 and 4 with tiles and vertical passes and an
       11x11 stride-4 kernel; depthwise passes over several channel groups
       and over three vertical passes; ``FC`` width tiles, the last one
       short, with two products and four vertical passes, and with streamed
       weights; pooled-row tiles whose windows share convolution rows
       (3x3/2 and 2x2/1 average, 3x3/2 max)
     - outputs, records and counters against the model, the folding case
       present in the descriptor, and every output equal to its tap count
   * - ``top_dma_unaligned``
     - full
     - every tensor (ifmap, weights, parameters, residual, output) on an
       odd byte offset in its beat, with packed rows that share beats and a
       one-tile ifmap of 2,400 beats, 8-cycle read latency and no
       backpressure; then odd row strides with gaps under the traffic of
       ``top_conv_perf``
     - every output byte and its guard bytes, records, counters, the
       descriptor offsets, and the load rate: R beats of ID 1 per cycle over
       the cycles from the first beat of a window of outstanding tensor
       reads to its last, at least 0.95 (one beat per cycle)

``top_conv_perf``, ``top_dw_perf``, ``top_fc_bw`` and ``top_fc_perf`` fail
below their targets. The depthwise target cannot be met through the port,
which bounds that layer at about 6.8% of peak, so ``top_dw_perf`` is listed
as a known failure.

Receptive field
~~~~~~~~~~~~~~~

The invariant that every output sums its receptive field exactly once across
all folds is checked with unit layers. Every ifmap entry of a channel below
``C`` is one, every weight of a channel below ``M`` and ``C`` is one, and the
parameters give ``mult`` 1, ``shift`` 0 and a common ``bias``, so that
``y = acc + bias`` passes requantization unchanged. The testbench counts,
from the layer shape alone, the taps of each output that fall inside the
image (times ``C`` for ``CONV``), picks the bias that centres these counts in
the INT8 range and fails the test if they span more than 255. A pass added
twice, a pass left out or a tap taken from the wrong row moves the count. For
pooled layers the counts are pooled as "Arithmetic" prescribes, and average
pooling makes every convolution output of a window move the pooled value. An
``FC`` position ``n`` of product ``b`` holds ones in its first ``C - (n + b)
mod 4`` channels (all ``C`` when ``C`` is 4 or less), so positions of one
tile differ. The outputs are also compared with the model, and the counters
with its prediction.

FC layers
~~~~~~~~~

The FC builder follows "Tensor layouts" for ``FC``. Each of the ``B``
products has its own ifmap, weights, output and residual at the matrix
strides of words 29 to 31. Positions are runs of ``4 C4`` and ``4 M4`` bytes
at the batch strides, with random gaps of 4 to 36 bytes between positions and
up to 64 bytes between products. The bytes in the gaps are random and the
channels from ``C`` up are zero. Row and group strides, which ``FC`` does not
use, are set to non-zero values on about half of the layers. Every product
has its own weights except in one directed layer, whose weight matrix stride
is zero. Output mismatches are reported by product, position and channel.

Before a layer of at most 2^20 MACs runs, the testbench sums its products
from the AXI memory with its own reading of the layouts and compares every
raw sum with the model's (``bz_model_acc``). A layout that the testbench and
the model read differently therefore fails before the block is involved.

Bent foldings are computed from the legality rules and region table of
``interface.rst`` by the testbench, which places the regions at their minimum
sizes and keeps the folding only if ``bz_model_check_desc`` accepts it:

* ``ce = 1`` and half the pairs per vertical pass, for several vertical
  passes;
* ``p4 = 1`` and 8 columns when ``M4`` is above 8, for several horizontal
  passes (``cols p4`` must be a multiple of 8);
* width tiles of a third of ``N``, unless the layer has several already;
* ``WSTREAM`` with half the pairs per pass, width tiles of half of ``N``
  unless there are several already, and a ring of the largest pass plus one
  slot, at least three.

A bent layer that streams its weights keeps the mapper's ring when the bent
pass still fits it.

A run in which neither an AXI beat nor the ring head moves for 200,000 cycles
has hung and fails there, well before the cycle watchdog.

Every ``FC`` record is printed with the mapper's time estimate
(``bz_model_cycles``, the figure the mapper uses to rank foldings) beside the
cycles in the record. ``top_fc_bw`` and ``top_fc_perf`` also print the
estimate against the measured window from the descriptor fetch to the
interrupt. In a batch the record's cycles include the wait behind earlier
layers, so only single-layer runs give a fair ratio.

Random chains
~~~~~~~~~~~~~

The ``top_random`` tests aim at the faults that come with changes to the
buffer, sequencer, feeder and DMA handshakes, which the fixed-shape tests can
miss because their regions, traffic and layer order never change. Each test
takes its own ``+chain_seed`` and runs ``+chains`` chains (six on the full
build, thirty on the reduced one), or more until every kind has run. A
chain is four to eight descriptors put into the ring one at a time, each
doorbell written as soon as a slot is free or after a pause of up to 400
cycles.

* Layer kinds are drawn so that every kind comes once before any comes
  twice: convolution, strided, large kernel (6 to 11), pointwise, depthwise,
  pooled (on plain, depthwise or 4-bit layers, sometimes with a preset
  ``tile_h``), residual, 4-bit, ``FC`` (sometimes 4-bit, residual or
  ``WSTREAM``) and batched ``FC`` of two to four products.
* One layer in three reads the output of the layer before it, a convolution
  that of a convolution and an ``FC`` layer that of a single-product ``FC``
  layer, and carries ``BARRIER``. Other layers get ``BARRIER`` one time in
  four. A fence is put between layers one time in five.
* Convolutions take a random bend of the folding, ``FC`` layers a random
  ``FC`` bend, as in the fixed-shape tests.
* The GLB regions are then placed again at random. Each region gets at least
  its minimum size, the ifmap and output buffers are doubled at random or
  grown by less than a buffer, the residual follows the output, and the
  regions go in random order with random gaps, one in four on a bank
  boundary. A weight ring keeps its slots and starts on a bank. The placement
  is kept only if ``bz_model_check_desc`` accepts it. Consecutive layers
  therefore share banks in ever different ways.
* The AXI memory gets a new read and write latency (1 to 120 cycles), ready
  deassertion and R gaps (0 to 30%) and interleaving with every descriptor.

The chains draw from their own generator seeded by ``+chain_seed``, because
in Verilator 5.052 a seed given to ``$urandom`` does not reach the
``$urandom`` calls of class methods. In the other top-level tests the
shapes, strides and tensors that the test classes draw therefore do not
change with ``+seed``.

After every chain all outputs, records and counters are compared, and the
AXI trace is checked against the order rules: records are written in ring
order, no layer presents a write before every write of the earlier layers is
acknowledged, and a layer with ``BARRIER`` or after a fence presents no
tensor read before the last write response of every earlier layer. The test
prints how many layers of each kind ran, how many were linked, placed at
random, shared a bank between two of their regions or had double-buffered
output, and fails if a kind, a link, a barrier, a fence or a random
placement is missing.

Corner cases
~~~~~~~~~~~~

Every corner case of the requirements' verification list has a named test.

.. list-table::
   :header-rows: 1

   * - Case
     - Tests
   * - channel counts not a multiple of four
     - ``top_conv_shapes`` (which fails without one), ``top_conv_strided``,
       ``top_fc_shapes``, ``top_conv_crosses``
   * - an 11x11, stride-4 kernel on a width that is not a multiple of the
       stride
     - ``top_conv_large`` (3 to 6 channels on 19x227)
   * - batch-1 fully connected
     - ``top_fc_directed`` (1024 to 1000 at ``N = 1``), ``top_fc_shapes``
   * - SLVERR on a weight read mid-layer, then a clean next descriptor
     - ``top_err_weight`` (the second half of the weights in its first
       round), ``top_axi_error``
   * - abort during psum drain
     - ``top_abort_drain``, ``top_abort_phases``
   * - ring wrap with back-to-back dependent layers
     - ``top_ring_wrap``

The block has one reset, ``rst_n``, which is also the AXI reset, and the
memory model resets with it. ``top_reset``, ``top_reset_kinds`` and
``top_reset_states`` assert it in nine states between them, most with
transfers outstanding, and start an APB access in the first cycle after it,
whose setup phase ``bz_tb_top_if`` sees in that cycle. ``top_regs`` reads
``ID`` in the first cycle after two resets.

Results
-------

The results in the table were measured with ``make test`` on seed 1, with
the six predicted counters compared at every idle point and every assertion
of the RTL and the testbench on. After the seeding of the test classes
changed (see "Testbench"), the 43 tests of the full build that existed before
passed again, one by one with the arguments of ``make test-<name>`` and
their own seeds, and ``top_dw_perf`` failed as before. That run used the
model's earlier depthwise count (see ``top_dwconv`` below). On the reduced
build ``top_smoke`` passes with the present model.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top_regs``
     - passes
   * - ``top_conv_one``
     - passes
   * - ``top_conv_shapes``
     - passes, twenty layers in seven counter comparisons. Cover: 5 layers
       with several vertical passes, 11 with several horizontal passes, 11
       with a wrapping pass, 4 with several tiles, 20 with channel counts that
       are not a multiple of four
   * - ``top_conv_b2b``
     - passes, six layers and a fence compared
   * - ``top_reset``
     - passes, reset with 1 read and 7 writes outstanding
   * - ``top_illegal``
     - passes
   * - ``top_axi_error``
     - passes
   * - ``top_conv_strided``
     - passes, 24 layers
   * - ``top_conv_large``
     - passes, 23 layers, the 11x11 stride-4 layer on 227 columns included
   * - ``top_conv_pointwise``
     - passes, 22 layers
   * - ``top_conv_w4``
     - passes, 23 layers
   * - ``top_dwconv``
     - passes, 24 layers. On 7x7x64 and 14x14x64 a pass holds jobs of three
       and two channel groups
   * - ``top_conv_pool``
     - passes, 22 layers
   * - ``top_pool_d2``
     - passes
   * - ``top_residual``
     - passes, 21 layers
   * - ``top_conv_crosses``, ``top_dwconv_crosses``
     - pass, 70 layers over 70 crosses and 35 over 35. Of the 70, 21 have
       several vertical passes, 35 several horizontal passes and 14 several
       tiles
   * - ``top_conv_perf``
     - passes with the mapper's folding. 31,523 cycles from the descriptor
       fetch to the interrupt, 89.5% of 1,024 MACs per cycle against 85%
   * - ``top_w4_perf``
     - passes. 21,979 cycles, 64.2% of 2,048 MACs per cycle
   * - ``top_dw_perf``
     - fails as expected, listed as a known failure. 14,651 cycles, 3.0% of
       1,024 MACs per cycle against the target of 45% (980 cycles), with the
       R channel busy in 47.8% of those cycles (6,998 beats). The port
       alone allows about 6.8%, and the layer runs at about half the port's
       rate because every channel group of a pass is sent the row set of the
       whole pass
   * - ``top_smoke``
     - passes
   * - ``top_fc_ring``
     - passes. The 512-word pass runs on three slots, and the 576-word pass
       gets ``ILLEGAL`` with detail 7
   * - ``top_fc_b2b``
     - passes, three layers and their counters
   * - ``top_fc_perf``
     - passes with the mapper's folding (``p4 = 1``,
       ``ce = 8``, 16 rows, 16 columns, width tiles of 86, a 9-slot ring).
       72,802 cycles from the descriptor fetch to the interrupt, 90.0% of
       1,024 MACs per cycle against 80%
   * - ``top_fc_bw``
     - passes. Output, record and counters match, and the read channel is
       90.5% busy (33,798 R beats in 37,336 cycles) against 90%, with the
       mapper's folding (``p4 = 2``, ``ce = 8``, 16 rows, 16 columns, a
       17-slot ring)
   * - ``top_fc_shapes``
     - passes, twenty layers in nine counter comparisons.
       Cover: 12 layers with several vertical passes, 5 with several
       horizontal passes, 10 with several width tiles, 8 streamed, 12
       batched, 4 with ``W4``, 17 with channel counts that are not a multiple
       of four. 142 CPU seconds
   * - ``top_fc_directed``
     - passes, 139 CPU seconds
   * - ``top_fc_activation``
     - passes, five layers in one counter comparison, 1.4 CPU seconds. On
       seed 1 the clamps moved 243 of 360, 134 of 318, 516 of 720, 61 of 144
       and 65 of 120 outputs, and on seeds 1001 to 1020 each layer had at
       least 26 outputs raised to its lower bound and 15 lowered to its
       upper bound. A probe copy with no clamp (-128 to 127) on the first
       layer failed on that layer
   * - ``top_random_s1``, ``top_random_s2``
     - pass: 27 and 36 layers in six chains, every kind at least twice, 4 and
       7 linked, 4 and 5 fences, every layer placed at random, 25 and 35
       with two regions in one bank, 17 and 24 overlapping the layer before;
       70 and 82 CPU seconds. On the way, ``top_random_s1`` found a PPU read
       request withdrawn before its GLB handshake (the GLB assertion
       ``a_request_held`` of port 6), which the PPU now holds until taken
   * - ``top_random_small_s1``, ``top_random_small_s2``
     - pass: 171 and 153 layers in thirty chains, 10 and 8 CPU seconds
   * - ``top_fc_wide``
     - passes with the mapper's folding (``p4 = 1``,
       ``ce = 4``, six width tiles of 43, a 5-slot ring), 273,028 cycles for
       the layer and every counter equal to the model. On earlier builds,
       without the ring slots freed and the PPU told that a pass is ``FC``,
       FC outputs failed beyond one column or one position per tile
   * - ``top_field_vertical``, ``top_field_horizontal``, ``top_field_wrap``,
       ``top_field_tiles``, ``top_field_strides``, ``top_field_fc_width``,
       ``top_field_pool``
     - pass (this row and the five below were run one by one with the
       arguments of ``make test-<name>``, on seed 1). Every output of the 20 layers equals its tap count, for example
       800, 1,188 and 576 outputs over five, two and three vertical passes
       and 144 outputs of the 11x11 stride-4 layer (counts 72 to 242)
   * - ``top_field_depthwise``
     - passes. Every output equals its tap count, and every counter equals
       the model's. It was a known failure on the ``GLB`` counter alone (29,632
       against 29,312 and 20,992 against 20,480 on the two layers whose passes
       cut a channel group) until each channel group of a depthwise pass got
       only the rows of its own jobs
   * - ``top_dwconv``
     - passes, and ``top_conv_pool`` and the four random chains with it. They
       failed on the ``GLB`` counter alone for the reason of the row above
   * - ``top_dma_unaligned``
     - passes, 0.998 R beats per cycle (2,898 beats in 2,903 streaming cycles)
       against 0.95, with every output byte, record and counter of both
       layers equal to the model's. It was a known failure at 0.893 beats
       per cycle while the DMA took two cycles for a beat shared by two rows
   * - ``top_err_two_layers``
     - passes. B's first read error came 42 cycles before A's first write
       error in the first round, and A's 417 cycles before B's in the
       second, and both gave A's record and registers
   * - ``top_err_storm``
     - passes. In the first round 24 write bursts of A were held and 32
       single-beat reads of B failed; in the two ``FC`` rounds 28 single-beat
       store commands of A failed, but only 3 single-beat loads of B had been
       presented when B's first error came, because B's loads wait for free
       tile buffers

The mapper's time estimate of the two FC targets, against the window from
the descriptor fetch to the interrupt, and of the wide layer against its
record:

.. list-table::
   :header-rows: 1

   * - Layer
     - Estimate
     - Measured
     - Estimate over measured
     - Measured by
   * - 512 to 512 at ``N = 256``
     - 71,808
     - 72,802
     - 0.986
     - ``make test-top_fc_perf``
   * - 1024 to 1024 at ``N = 16``
     - 34,836
     - 37,336
     - 0.933
     - ``make test-top_fc_bw``
   * - 1024 to 1024 at ``N = 256``, 20-cycle latency, record cycles
     - 275,584
     - 273,028
     - 1.009
     - ``make test-top_fc_wide``

The batch-256 estimates are within 1.5%. The batch-16 layer is bound by the
weight stream, and the estimate takes one R beat per cycle, which is what
the layer would reach with the read channel fully busy. The block keeps the
channel 90.5% busy, so the estimate is 6.7% low. We have not
checked whether an estimate at the measured channel rate would make the
mapper choose another folding. In the random chains and the batches of ``top_fc_shapes`` the
record's cycles also hold descriptor fetch, latency and queueing, so the
estimate of a small layer comes out at a third to a half of its record.

Run time
~~~~~~~~

In the last clean-checkout run of ``make -j4 lint test elab`` (31 minutes)
every test result was written in the last three minutes. GNU make starts
jobs in the order of the goal list and comes back to a goal whose build is
still running only at the end of the list, so all 53 unit builds ran before
any top-level test, although the full top-level build was done after 12
minutes. The longest single job was the build of the 16x16 NoC multicast
bench (``noc_mcast``, 18 minutes of wall time, longer than the full
top-level build), and ``make mutants`` took another 15.5 minutes, almost all
of it in Verilator builds. Every unit test runs for under two seconds, so the
unit part of ``make test`` is its builds.

We changed the following, and kept every test, seed, shape and check as it
was:

* Tests with the same bench, file list and Verilator flags share one build
  under ``build/vl`` and link their ``sim`` to it. This takes the 53 unit
  builds down to 35 (one build for the nine ``seq`` tests on the full array,
  one for the seven ``pe`` tests, and one each for the two ``ppu``, ``feed``
  and ``dma_random_s1``/``s2`` pairs).
* Unit benches are compiled with ``-O0`` instead of Verilator's ``-Os``. The
  4x4 ``noc_mcast`` bench took 7.6 CPU seconds to build instead of 329, and
  its run took 0.23 s instead of 0.08 s. The top-level builds keep ``-Os``,
  because their runs take minutes.
* ``scripts/build_test.sh`` lets Verilator write into ``gen/`` and copies
  only the files whose text changed beside the objects, so make recompiles
  only those. A rebuild of the full top level with unchanged sources took
  1.7 minutes instead of 18, and a change of the testbench classes about 16
  CPU minutes, since they spread over most output groups.
* ``make mutants`` copies the clean build of the mutant's test into the
  mutant's tree with its times, so only the changed files compile. Three
  ``pe`` mutants took 16.5 CPU seconds each instead of 24 at ``-Os``.
* ``make test`` lists the two top-level builds first, then the unit tests
  with the longest builds first, then the top-level runs with the longest
  first, so the builds overlap and the runs start once the full build is
  done.

After these changes the 35 unit builds and 58 unit tests took 22.5 CPU
minutes together (``make -j2`` of every unit ``test-<name>``), and every
Verilator unit test passed except the known failure ``pe_straddle``. The
``onnx`` tests were not run there for want of the Python packages, which
``.ci/run`` installs. These figures were measured while seven other
heavy builds ran (load 25 to 31 on eight cores), so their wall times are not
comparable with a quiet run. The 16 tests of ``dv/top/err.mk`` took 3.2 CPU
minutes together (``make test-<name>`` each), ``top_illegal_rules`` and
``top_abort_random`` the longest.

A clean-checkout ``.ci/run`` of this release (with ``CI=true`` and an empty
``HOME``) took 20 minutes while a detailed route, further-seed runs and two
formal proofs shared the machine. Lint and ``make elab`` were clean,
``make -j4 lint test elab`` gave 144 passed, 0 failed and the two known
failures ``pe_straddle`` and ``top_dw_perf``, and ``make mutants`` ran 59
rows with 59 killed. A clean-checkout run of an earlier release, with the
random chains added, took 18 minutes 38 seconds and gave 113 passed, 0
failed and two known failures, with 27 of 28 mutant rows killed and M38
left as its known survivor.

Not covered yet
---------------

* The counters of a layer that fails with an AXI error or is aborted, which
  depend on timing. The stall counters and ``CYCLES`` are printed and not
  compared.

Errors, abort, ring and reset
-----------------------------

These tests live in ``bz_tb_top_err_env``, which extends the top-level
environment, and run on the full build with random latency, ready
deassertion and R gaps on seed 1. They are registered in ``dv/top/err.mk``.

The AXI memory also keeps a log of every handshake (AR, last R beat, AW, each
W beat with the address of its burst, B), with the cycle in which each
request was first presented. It can hold ``ARREADY`` or ``AWREADY`` low for
an address range, hold ``WREADY`` low from a given beat of a write burst in a
range, hold the R data of a read range or the B response of a write range,
accept one write burst at a time, and delay an error B response. The tests
read the log to check the order rules below, so they see only what crosses
the ports.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_err_desc``, ``top_err_ifmap``, ``top_err_weight``,
       ``top_err_param``, ``top_err_residual``, ``top_err_output``,
       ``top_err_record``
     - three layers with writes answered 150 to 300 cycles late; the middle
       layer's access of that kind gets SLVERR in the first round and DECERR
       in the second. Weight, residual and output errors cover the last part
       of the tensor in the first round and all of it in the second. The
       failing layer of ``top_err_residual`` has ``RESIDUAL``
     - the first layer's record and output, and its record acknowledged
       before the failing record is presented; the failing layer's record
       (``READ_ERROR`` or ``WRITE_ERROR``, response, address), or no record
       and head unchanged for descriptor and record errors; ``ERR_INFO``,
       ``ERR_INDEX`` and ``ERR_ADDR`` equal to the address of a burst that was
       answered with the error; ``HALTED`` and ``ERROR``; no record and no
       write of the third layer before the failing layer's last write
       response; later than the cycle after the handshake of the first error
       response (``interface.rst`` "Errors"), no tensor AR, no AW other than
       the first layer's and the records, and no strobed beat of the failing
       or third layer presented for the first time. A read error is dated
       from the first beat of its burst, since every beat carries it;
       ``RESUME``
       runs the rest with correct output and counters. The weight case also
       checks that the first layer was still storing when the error came
   * - ``top_err_wstrb``
     - as ``top_err_output`` with dense output rows, SLVERR and then DECERR
       on the failing layer's first output burst, while its next burst waits
       with ``WREADY`` low at its second beat until 24 cycles after the error
       response
     - the checks of ``top_err_output``; every write burst of the failing
       layer accepted before the error has all its beats, those first
       presented after the error carry zero strobes, and at least one such
       burst exists; every byte of the failing layer's output span holds
       its value from before the run or the model's output
   * - ``top_err_late_write``
     - layer N's last output burst gets SLVERR 2,000 cycles after its data
     - layer N+1 finished its loads at least 1,000 cycles before the error
       and presented no AW and no W beat before it; N's ``WRITE_ERROR``
       record; N+1 and N+2 correct after ``RESUME``
   * - ``top_err_two_layers``
     - a clean layer, then layer A whose every output write gets SLVERR and
       layer B (no ``BARRIER``) whose every ifmap read gets DECERR, then a
       clean layer C. A's write responses are held until B's first read
       error has returned (first round) or until B has presented a read
       while its reads wait 400 cycles (second round)
     - the order of the two first error responses as intended; A's
       ``WRITE_ERROR`` record and ``ERR_INFO``, ``ERR_INDEX`` and
       ``ERR_ADDR`` with the address of A's first error response
       (``interface.rst`` "Errors", layers that fail together); head after
       A; no record of B or C; the stop bounds from B's own first error for B
       and C and from A's for A; A's output span holds old or model bytes;
       ``RESUME`` runs B and C with correct output and counters
   * - ``top_err_storm``
     - the first round of ``top_err_two_layers`` with single-beat commands
       on both engines: 24 output rows of A and 192 ifmap rows of B of 16
       bytes, 64 bytes apart, then twice ``FC`` layers of one position per
       width tile (A 28 stores, B 64 loads of 8 and 16 channels)
     - the checks of ``top_err_two_layers``
   * - ``top_abort_random``
     - two back-to-back layers, aborted at six points spread over their run
     - see the abort checks below
   * - ``top_abort_drain``
     - abort while the first tile's output address is held, so the second
       tile computes and its psums drain through the buffer over three
       vertical passes; then abort while a weight read of the second layer
       is held
     - the abort checks, and the held address stays valid until accepted
   * - ``top_abort_record``
     - abort while the first layer's record address is held, then while its
       B response is held
     - the abort checks, the record written with its data and head past it
   * - ``top_abort_wstrb``
     - abort while an output burst of the first layer waits with ``WREADY``
       low at its second beat, then, with dense rows and two tiles, at its
       fourth beat; ``WREADY`` returns 24 cycles after the abort
     - the abort checks; every burst accepted by the abort bound has all its
       beats, those first presented after the bound carry zero strobes, at
       least one such burst exists, and every byte of the aborted layer's
       output span holds its value from before the run or the model's
       output
   * - ``top_ring_wrap``
     - eleven descriptors on a four-slot ring: a chain of layers that each
       read the output of the one before with ``BARRIER``, a fence every
       third slot and the layer after a fence without ``BARRIER``; every
       doorbell is written as soon as a slot is free
     - every output and record, records written in ring order, each layer's
       first ifmap read presented after the previous layer's last output
       write response and accepted after its record response, at least
       five doorbells written while ``STATUS.BUSY`` was set
   * - ``top_reset_kinds``
     - reset while a descriptor fetch, tensor loads, compute, stores or a
       record write is outstanding
     - after each reset a ``RING_TAIL`` write whose setup phase is in the
       first cycle after reset, registers at reset values, nothing
       outstanding in the memory, no AXI request before ``ENABLE``; then
       ``ENABLE`` alone runs a layer from slot 0 of a ring at address 0
       (the reset values of the ring registers), the first request is that
       fetch, and the record and output are correct
   * - ``top_reset_states``
     - reset while an abort waits behind a held weight read (``STATUS``
       reads ``BUSY`` and ``ABORTING``), while the engine is halted by an
       illegal descriptor with ``o_irq`` high, and in the first access cycle
       of an APB write during tensor loads
     - the checks of ``top_reset_kinds``, ``IRQ_ENABLE`` zero and ``o_irq``
       low after reset, and the cut APB write abandoned
   * - ``top_abort_phases``
     - aborts of two layers in a descriptor fetch in flight and with its
       address held, in tensor loads before any write, at six points of the
       quiet compute window of a layer with one tile and three vertical
       passes, with an output address held, in an output burst, and with a
       record address or record response held
     - the abort checks below. After every abort ``DRAM_RD`` and ``DRAM_WR``
       must equal 32 bytes per R and W handshake on the bus since the last
       ``CNT_CLEAR``. After an abort in a descriptor fetch no tensor request
       may appear and ``GLB``, ``ARRAY``, ``RF`` and ``MACS`` must be zero
   * - ``top_rready_low``
     - two 1x1 layers with rows of 32 bytes and one row per tile. The 30
       one-beat stores of A have their write responses held. B has 64
       channel groups, so its first tile leaves as 64 one-beat group loads,
       every ifmap read of B gets DECERR, and the memory holds their data.
       When B has presented no new group read for 64 cycles, B's group data
       is released, and A's responses in the next cycle
     - the checks of ``top_err_two_layers``, at least one cycle with
       ``RVALID`` high and ``RREADY`` low and one with ``BVALID`` high and
       ``BREADY`` low, and an R handshake after the first refused beat
   * - ``top_err_alone``
     - the rounds of ``top_err_ifmap``, ``top_err_weight``,
       ``top_err_param``, ``top_err_residual`` and ``top_err_output`` with
       SLVERR and then DECERR on the whole tensor, but with write responses
       after 4 to 60 cycles, ``BARRIER`` on the failing layer and, in the
       memory, ``AWREADY`` low while a write burst is outstanding
     - the checks of those tests, except that the first layer need not be
       storing at the weight error; at the first error response no tensor
       write is outstanding on the bus (none for a read error, only the
       failing burst for a write error); every byte of the failing layer's
       output span holds its value from before the run or the model's
       output
   * - ``top_err_overlap``
     - three layers as in ``top_err_desc`` and ``top_err_record``, SLVERR
       and then DECERR. The middle descriptor's doorbell is written once the
       first layer has an output write accepted, and the first layer's write
       responses are held until the fetch error is in. Or the middle layer's
       record write gets the error, and its response is held until a write
       of the third layer is accepted
     - a tensor write outstanding at the error response; no record of the
       middle or third layer, head at the middle descriptor, ``ERR_INFO``,
       ``ERR_INDEX`` and ``ERR_ADDR`` (the descriptor or record address),
       ``HALTED`` and ``ERROR``; the first layer's record and output; no
       write of the third layer before the middle layer's last write
       response; after a record error every byte of the third layer's output
       span holds its old value or the model's; ``RESUME`` fetches the middle
       descriptor again and runs it and the third layer with correct output,
       records and counters
   * - ``top_illegal_rules``
     - 107 descriptors made from legal layers, several per legality rule
       (every reserved field, every dimension limit, each folding limit,
       both scratchpad limits, every region too small or past the buffer,
       overlapping pairs), seven ``FC`` descriptors folded by the model's
       mapper and then broken (bits 31:28 of word 8, ``R`` of 3, ``tile_h``
       of 2, ``p4`` 1 with three columns, a small ifmap region, a two-slot
       ``WSTREAM`` ring, and a 512-to-256 ``WSTREAM`` layer whose ring has
       16 slots where 17 are needed) and pairs of broken rules, six at a
       time between legal layers; a legal layer whose unused psum and residual regions
       hold overlapping and out-of-range values
     - the detail returned by ``bz_model_check_desc`` in the record and in
       ``ERR_INFO``, the record after the earlier layers' records, head,
       ``ERR_INDEX``, ``ERROR``, and the legal layers' outputs. Every rule
       must be the reported one at least once

Abort checks, after every abort:

* ``ABORT_DONE`` is set within 50,000 cycles, and at that point the memory
  has no read, write or early W beat outstanding.
* ``STATUS`` reads ``HALTED`` only, and no AXI request follows for 100
  cycles.
* With ``a`` the cycle in which ``PREADY`` of the abort write is high, no
  tensor AR or AW and no tensor W beat with a strobe is first presented
  after ``a + 3`` (``interface.rst`` "Abort"). A descriptor fetch or record
  write may be first presented later only while an earlier address of its
  channel was still waiting in cycle ``a + 3``.
* Layers behind the head have their record and output, and the others wrote
  no record. A held record write completes and advances the head.
* The ring is reprogrammed, a doorbell while halted starts nothing for 100
  cycles, and ``RESUME`` reruns the aborted layers with correct output.

``bz_tb_axi_check`` asserts the AXI rules during all of this, including a
valid that stays high until its handshake.

Counters are compared with the model for the layers that run after each
``RESUME``, after each reset and in the ring and illegal-descriptor tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on seed 1 (``make test-<name>``)
   * - ``top_err_desc``, ``top_err_ifmap``, ``top_err_weight``,
       ``top_err_output``, ``top_err_record``
     - pass. With the bound of one cycle after the first error response, on the
       tree with the registered-ready GLB and ``+verilator+noassert`` (see
       "Results"), these, ``top_err_param``, ``top_err_residual``,
       ``top_err_wstrb``, ``top_err_late_write`` and ``top_axi_error`` pass.
       The figures below were measured with the earlier eight-cycle
       allowance
   * - ``top_err_param``
     - passes. No tensor read of the failing layer is presented later than
       the cycle after the error beat
   * - ``top_err_residual``
     - passes. The failing layer gets ``READ_ERROR`` before it has written
       any of its output (10 and 40 error beats in the two rounds)
   * - ``top_err_wstrb``
     - passes. In each round one burst had its data phase cut by the error
       (2 of its 4 beats after it), and 11 and 12 beats of started bursts
       went out after the error, all with zero strobes
   * - ``top_err_late_write``
     - passes. Layer N gets ``WRITE_ERROR`` for a response returned 2,000
       cycles late, and the stopped layers' 9 started beats have zero
       strobes
   * - ``top_abort_random``
     - passes. The aborts fell with up to 25 reads, or 20 writes,
       outstanding, and the abort with both outstanding was followed by 11
       tensor beats, all with zero strobes
   * - ``top_abort_wstrb``
     - passes. 26 and 36 tensor beats of five started bursts went out after
       the abort bound, all with zero strobes, the held burst with 5 of its
       7 and 6 of its 10 beats
   * - ``top_abort_drain``, ``top_abort_record``, ``top_ring_wrap``
     - pass
   * - ``top_reset_kinds``
     - passes. After each reset the fetch of slot 0 is presented 4 cycles
       after ``ENABLE``
   * - ``top_reset_states``
     - passes. The abort waited with one read held, and the APB write was
       abandoned by the master and left ``IRQ_ENABLE`` at zero
   * - ``top_abort_phases``
     - passes. Both fetch aborts left ``DRAM_RD`` at 256, 32 for each of
       the eight descriptor beats on R, and ``GLB``, ``ARRAY``, ``RF`` and
       ``MACS`` at zero. The reference layer is quiet for 726 cycles between
       its 45th load and its first store. ``MACS`` after the six aborts in
       that window read 87,360, 195,200, 300,928, 403,328, 516,288 and
       589,824, against 196,608 per vertical pass, so the second abort fell
       1,408 MACs before the end of the first pass, the fourth 10,112 MACs
       into the third, and the last one after the array had finished
   * - ``top_rready_low``
     - passes. Ten group loads of B were held, B's first failing group beat
       came one cycle before A's first failing response, and ``RREADY`` and
       ``BREADY`` were each low for three cycles with a response waiting
       ("Full report queue")
   * - ``top_err_alone``
     - passes, ten rounds. No tensor write was outstanding at the first
       error response of a read, and only the failing burst at that of a
       write, and no byte of the failing layers' output spans was written.
       A probe copy of the bench without ``BARRIER`` and without the
       one-write memory failed that check in five of the ten rounds (2 to
       16 writes outstanding)
   * - ``top_err_overlap``
     - passes. 2 and 17 tensor writes of the first layer were outstanding at
       the fetch error responses. The record responses were held for 5,050
       and 5,021 cycles, the third layer presented no write until they came,
       and then wrote 32 and 8 bytes of its own output before the block
       halted
   * - ``top_illegal_rules``
     - passes, 107 descriptors with details 1 to 8 reported 7, 24, 25, 7,
       19, 4, 17 and 4 times, seven of them ``FC`` or ``WSTREAM`` layers


Full report queue
~~~~~~~~~~~~~~~~~

Both DMA engines write their error reports into one queue of four entries,
one report per tensor load or store command at its first error response and
at most one per engine and cycle, and the queue sends one report a cycle to
``bz_cmd`` (DMA note, "Errors"). Descriptor fetch and record write errors
do not use it. The queue therefore grows only in cycles in which both
engines report, and ``RREADY`` and ``BREADY`` fall once fewer than two
entries would be free. Three rules of the notes limit how many reports can
meet:

* A layer's first write waits until every earlier write is acknowledged, so
  the writes in flight belong to one layer, at most 32 bursts. The write
  reports come from one-burst store commands of the failing layer.
* After a read error no new tensor read is presented, the read engine holds
  at most eight load commands, and the sequencer issues one load command
  every two cycles. One-beat loads report in consecutive cycles only when
  they wait behind a longer read on the R channel.
* ``bz_cmd`` flushes as soon as the oldest failing layer has reported, and
  the DMA makes no report during a flush. The queue can fill only in the few
  cycles between that layer's first report and the flush.

A full queue is therefore reachable from the ports. It needs a stream of
failing write responses of one layer to meet failing one-beat loads of the
next layer within a few cycles of the oldest layer's first report.

In ``top_rready_low`` the memory starts both streams itself. It holds A's
write responses and the data of B's group loads until B has presented no
new group read for 64 cycles, then releases B's group data and, one cycle
later, A's responses. From then on the failing responses of both engines
come one a cycle each. On seed 1 ten group loads were held, B's first
failing group beat came one cycle before A's first failing response, and
``RREADY`` and ``BREADY`` were each low for three cycles with a response
waiting.

The earlier form of the test timed A's release from B's first group
address, so the meeting point moved with the latency of the DMA and the
sequencer in issuing B's loads. Now the memory returns nothing of either
stream before the release, so that latency no longer moves it. What can
still move it is the delay inside the block from the reports to the flush.
We measured the margin on seed 1 in a probe copy of the bench that took
the gap between the two releases as a plusarg, with B's first failing beat
from eight cycles before A's first failing response to ten after it.
``RREADY`` and ``BREADY`` both fell with a response waiting for every gap
tried from six cycles before to four after (-6 and -4 to 4). At eight
before only ``BREADY`` fell, and at 5, 6, 8 and 10 after neither did. The
release one cycle before therefore leaves about five cycles on either
side. With B's error first
the test makes the order checks of the first round of
``top_err_two_layers``. We saw only the ports, not the reports inside the
DMA.


Coverage
--------

``make coverage`` builds every Verilator unit test and a subset of the
top-level tests a second time in ``build/cov``, with Verilator's line
coverage (``--coverage-line``) and user coverage (``--coverage-user``), and
runs them with the plusargs and seeds of ``make test``. Each run writes its
own data file. ``scripts/coverage_report.py`` merges the files with
``verilator_coverage --write``, takes the lines from ``--write-info`` and the
branches from the merged data, and prints the figures for every folder of
``rtl/``, the bins hit in every covergroup and the misses, which it also
writes to ``build/cov/report/missed.txt``. The target fails when a run fails
or leaves no data file, and on any line of the data that it cannot parse.
Coverage below the aim does not fail it.

We count as follows:

* A line is a source line that carries at least one Verilator line point. It
  is covered when one of them was hit.
* A branch is one arm of an ``if``, ``else if``, ``else`` or ``case`` item,
  including the implicit ``else`` of an ``if``. Copies of an arm in generate
  loops and in different instances count once, and the arm is covered when
  any copy was hit.
* Unit and top-level runs add to the same figures. The aim is 95% of lines
  and 90% of branches in every unit.

The unit builds are compiled with ``-O0``, as in ``make test``. A fresh
instrumented full top-level build takes 20 to 50 minutes with two compile
jobs on the shared machine, so the top-level part is the subset in
``COV_TOP_TESTS``: every test of ``dv/top/err.mk``, the layer, register,
reset, illegal-descriptor, cross and receptive-field tests of
``dv/top/test.mk`` and ``top_dma_unaligned``, with ``top_fc_bw`` as the one
performance run and ``top_random_s1`` as the one random chain. Left out are
``top_conv_one``, ``top_conv_large``, ``top_fc_wide``, ``top_fc_b2b``,
``top_random_s2``, the other performance runs and the reduced build
(``top_smoke`` and the reduced chains). Known failures are filtered out of
both lists by ``KNOWN_FAIL``, so ``pe_straddle`` (a hang by design) is not
run.

Toggle coverage of the whole design would instrument every register of the
256 PEs, so ``--coverage-toggle`` is not used. The coverage module instead
puts a rise and a fall cover point on every bit of every ``bz_top`` port, out
of reset. Verilator 5.052 folds the points of a generate loop into one point
per source location, so the data only tells whether some bit of a port rose
and some bit fell. A per-bit figure needs the points written out without a
loop, which we have not done.

Code coverage
~~~~~~~~~~~~~

The figures below come from one complete call of ``make coverage
COV_VL_JOBS=2 COV_RUN_JOBS=3`` on commit ``bcf2e59``, whose RTL is that of
this release. It ran the 73 Verilator unit tests and the 51 top-level tests
of ``COV_TOP_TESTS``, ``top_fc_activation`` and ``top_rready_low``
included, and every one of them passed under coverage. It wrote 124 data
files, the report parsed every line of them, and the call passed. On the
shared machine it took 17 minutes 31 seconds, because it rebuilt the
instrumented builds of an earlier call in place. The builds took the first
7.5 minutes, almost all of it the instrumented full top-level build, which
recompiled only the changed testbench code. The runs took the next 10
minutes, while a normal full top-level build compiled beside them. The
previous complete call, on commit ``71048cf`` with the same RTL and without
the two tests, gave the same code figures and misses. A call that rebuilt
the unit builds as well, on the same RTL with an earlier form of the
coverage module, took 42 minutes 20 seconds and also gave them.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/arr``
     - 29 of 44 (65.9%)
     - 8 of 8 (100.0%)
   * - ``rtl/cmd``
     - 753 of 756 (99.6%)
     - 315 of 318 (99.1%)
   * - ``rtl/csr``
     - 201 of 201 (100.0%)
     - 57 of 57 (100.0%)
   * - ``rtl/dma``
     - 558 of 558 (100.0%)
     - 202 of 202 (100.0%)
   * - ``rtl/feed``
     - 401 of 401 (100.0%)
     - 116 of 116 (100.0%)
   * - ``rtl/glb``
     - 127 of 129 (98.4%)
     - 30 of 30 (100.0%)
   * - ``rtl/lib``
     - 118 of 118 (100.0%)
     - 42 of 42 (100.0%)
   * - ``rtl/noc``
     - 282 of 285 (98.9%)
     - 81 of 85 (95.3%)
   * - ``rtl/pe``
     - 323 of 323 (100.0%)
     - 97 of 97 (100.0%)
   * - ``rtl/ppu``
     - 862 of 862 (100.0%)
     - 250 of 250 (100.0%)
   * - ``rtl/ram``
     - 15 of 16 (93.8%)
     - 8 of 9 (88.9%)
   * - ``rtl/seq``
     - 833 of 843 (98.8%)
     - 338 of 350 (96.6%)
   * - all of ``rtl``
     - 4502 of 4536 (99.3%)
     - 1544 of 1564 (98.7%)

``rtl/pkg`` and ``rtl/top`` hold no procedural code, so they carry no line
point and do not appear. Two folders are below the aim, and neither has a
line that a test could reach:

* ``rtl/arr``: ``bz_arr_count.sv`` lines 16 to 20, 22, 25 to 32 and 34 are
  the bodies of ``level_size`` and ``level_count``, the constant functions
  that size the adder tree. Verilator evaluates them during elaboration, so
  their line points never count. Every line that runs in simulation is
  covered.
* ``rtl/ram``: ``model/fakeregfile_64x64.sv`` line 34 and the ``if`` arm at
  line 30 scramble a read of the word being written in the same cycle. The
  wrapper ``bz_ram_rf_64x64`` asserts that this never happens, and the
  assertion is on in every run, so the arm is unreachable through it.

The other misses are:

.. list-table::
   :header-rows: 1

   * - Place
     - Reason
   * - ``rtl/cmd/bz_cmd_check.sv`` line 304 (``default`` of the result
       write)
     - Unreachable. The arithmetic unit is started only in the arithmetic
       states, and the state moves on when it finishes, so it never finishes
       in another state.
   * - ``rtl/cmd/bz_cmd_check.sv`` line 537, ``rtl/cmd/bz_cmd_record.sv``
       line 66, ``rtl/seq/bz_seq.sv`` line 193, ``rtl/seq/bz_seq_load.sv``
       line 257, ``rtl/seq/bz_seq_pass.sv`` line 215,
       ``rtl/seq/bz_seq_walk.sv`` line 181 (``default`` of a state case)
     - Unreachable. The state register is reset to its idle state and only
       ever loaded with named states, so the unused encodings never occur.
   * - ``rtl/glb/bz_glb.sv`` lines 31 and 32 (``ordered_pair``)
     - Unreachable at run time. The function is called only in generate
       conditions and is evaluated during elaboration.
   * - ``rtl/seq/bz_seq_tile.sv`` lines 62 to 65 (the arms of ``times_u``)
       and ``rtl/noc/bz_noc.sv`` lines 206 to 209 (the arms of
       ``stride_phase``)
     - Executed but never counted. Neither case is exhaustive without its
       ``default``: the stride field is three bits, the arms name 2, 3 and 4,
       and the ``default`` is the arm of ``U = 1``, which rule 3 (``DIM``)
       allows, so it runs in every stride-1 layer (``tb_bz_seq`` draws ``U``
       from 1 to 4 and checks the rows of every ifmap command, which rest on
       ``times_u``). The other values of the field are illegal. The counts say
       nothing either way. In the C++ that Verilator 5.052 generated for the
       instrumented ``tb_bz_seq`` the four points of ``times_u`` are registered
       but never incremented, while the ``if`` arms around its two calls were
       hit in every tile of ``seq_conv``. In the C++ of an instrumented
       ``tb_bz_noc_mcast`` at 4 x 4 (its compile was stopped for lack of memory
       on the shared machine, after Verilator had written all of it) the four
       line points of ``stride_phase`` have no increment either, and only the
       conditional-expression points of line 207 have one. A small probe
       outside the tree, a function with ``return`` in each ``case`` arm beside
       one that assigns a variable in each arm, got increments only in the
       second, so Verilator 5.052 drops the counter of a ``case`` arm that ends
       in ``return``. The arms were left as they are, as the RTL is not changed
       for coverage.
   * - ``rtl/seq/bz_seq_load.sv`` implicit ``else`` of the ``if`` at line
       233
     - Not exercised, and unreachable given a premise that is argued here and
       not proved. The arm is taken when the parameter load is not accepted in
       the first cycle of ``LD_PARAM``. ``make formal-seq-param`` proves
       (k-induction, 2 s, see "Sequencer" in the formal note) that this never
       happens when the load unit offers no load at the layer start. With the
       rule and the invariants taken out, a bounded run of the harness finds
       the wait in step 8, with the previous layer's last load still in the
       output slice. The premise holds because ``bz_seq`` accepts a layer only
       after the previous layer's last store, or after a flush or reset, which
       empty the slice. That store waits for the PPU to finish the last tile,
       the PPU finishes a pass only after the feeder has taken the pass's
       commands, and each command waits for the loads it needs, counted in
       issue order. The last load of a layer (an ifmap group, a late weight
       block or the residual rows of the last tile) is needed by such a
       command, so every load has been taken. By this argument no unit or
       top-level stimulus can take the arm. ``tb_bz_seq`` asserts the premise
       in every sequencer test (``a_loads_taken_at_accept``, no load offered
       when a layer is accepted), and in ``seq_conv`` under coverage each of
       the 80 layers left ``LD_PARAM`` in its first cycle.
   * - ``rtl/seq/bz_seq_pass.sv`` line 264 (``if`` arm at 263)
     - Unreachable for a legal layer. The pass steps to a further width tile
       only while ``tile_w`` is below ``F``, but rule 5 (``FOLD``) of the
       legality check in the interface note sets ``tile_w = F`` for
       convolutions, and ``FC`` has ``F = 1`` and ``tile_w`` of at least 1.
   * - ``rtl/seq/bz_seq_pass.sv`` implicit ``else`` of the ``if`` at line
       210
     - Unreachable, proved by ``make formal-seq-mark`` (k-induction on
       ``bz_seq_pass`` with its queues at full size, 5 s, see "Sequencer"
       in the formal note). A mark finds at most three marks
       queued, and ``make formal-seq-mark_reach`` shows three reached in
       step 37. ``tb_bz_seq`` asserts the same (``a_mark_never_waits``) in
       every sequencer test, and the 16 tests of ``dv/seq/test.mk`` queued
       at most three marks.
   * - ``rtl/seq/bz_seq_ring.sv`` line 86 (``if`` arm at 85)
     - Unreachable for a legal layer. A ring of 32 slots is the whole buffer
       at the largest size of 32 banks, and an ``FC`` layer also needs its
       input, parameter and output regions, which rule 8 (``OVERLAP``) keeps
       apart from the ring.

Every miss is the same as in the complete run on the RTL before this
release's DMA, sequencer and PPU changes, moved to the new line numbers. We
checked that each line is the construct that its reason names. The reasons
themselves were carried over and not analysed again, and the two tests
added since then hit none of the misses. The exceptions are the rows of
``times_u`` and ``stride_phase``, the parameter load and the mark wait,
whose reasons were worked out afterwards on the same RTL with the proofs,
assertions and generated code named in them. No complete ``make coverage``
call has run since, so the figures above are unchanged.

Functional coverage
~~~~~~~~~~~~~~~~~~~

``dv/top/bz_tb_top_cov.sv`` is bound into ``tb_bz_top`` in the coverage
build only (``BZ_COVERAGE``) and looks at nothing but the ports. It keeps
every descriptor that came back from a fetch with ``OKAY`` beats, by address,
and the ring and record bases from the APB writes. When a record is written
with status ``OK``, the layer of its slot is sampled. So a layer counts when
the block completed it, and an illegal or failed layer does not. The groups
are:

* ``cg_conv``: weight width, stride, kernel class (2 to 3, 4 to 7, 8 to 11,
  the larger of ``R`` and ``S``) and padding (none, largest pad below the
  stride, at or above it) of ``CONV`` layers with a kernel above 1x1, crossed.
* ``cg_pointwise``: weight width and stride of 1x1 ``CONV`` layers.
* ``cg_depthwise``: stride, kernel class (1 included) and padding of
  ``DWCONV`` layers.
* ``cg_fc``: weight width of ``FC`` layers, single or batched (``B1`` above
  zero).
* ``cg_pool``: kind, window and stride of pooled layers.
* ``cg_layer``: per layer kind, the residual add, the activation, channel
  counts that are not a multiple of four, and the folding. The activation
  is read from the clamp: none (-128, 127), ReLU (0, 127), ReLU6 (0, 96, the
  scale of "Arithmetic" in the interface note) and any other clamp. The
  folding is worked out from the descriptor by the pass and tile counts of
  "Mapping and passes" in the interface note. Its bins are several vertical
  passes and several horizontal passes (each crossed with the layer kind), a
  horizontal pass that holds jobs of two output-channel blocks, several
  output-row tiles, several width tiles of an ``FC`` layer, ``WSTREAM``
  weights and a depthwise pass that holds several channel groups. Jobs and
  wraps are counted in the first output-row tile. The reference model
  exports no pass counts through DPI, so the monitor computes them itself
  and does not call the mapper.
* ``cg_error``: access kind crossed with ``SLVERR`` and ``DECERR`` and with
  whether other tensor writes were outstanding at the first error response
  of the failing burst. Descriptor errors are taken from R beats of ID 0 and
  record errors from B responses to the record ring. A tensor error is taken
  from the record of the failing layer, and put in the region (ifmap,
  weights, parameters, residual, output) whose base is the highest one at or
  below the error address. Its burst is found by the record's address. A
  read error with writes outstanding is a load that overlaps a store, of the
  same layer or of an earlier one. The ports do not tell which layer a write
  belongs to, so the two are not separated. An error record whose address
  matches no error response is counted by the monitor, and the report fails
  when the count is not zero.
* ``cg_stop``: aborts and resets by the phase of the bus when ``ABORT`` was
  written or ``rst_n`` fell. The phase is the oldest kind of transfer
  outstanding, in the order record write, tensor write (store), tensor read
  (load) and descriptor read (fetch). With nothing outstanding it is compute
  when a layer was fetched and has no record yet, and idle otherwise.
  Compute and psum drain move nothing on the bus, so the ports cannot tell
  them apart and they share the compute bin. A further point records
  whether an APB access other than the ``ABORT`` write was in progress
  (``PSEL`` high), which only a reset can hit.
* ``cg_illegal``: the detail of every ``ILLEGAL`` record, one bin for each of
  the eight rules of "Legality rules" in the interface note.
* ``cg_ring_wrap``: a layer recorded ``OK`` whose previous layer in ring
  order sits at the same or a later slot, so the ring wrapped between them.
  It is crossed by whether the layer reads the previous layer's output (its
  ifmap or residual base equals that output base) and by ``BARRIER``, and it
  records whether a ``FENCE`` lay between them.
* ``cg_read_latency``: cycles from the AR handshake to the first R beat of the
  burst.
* ``cg_backpressure``: a valid held without ready on each of the five AXI
  channels.
* ``cg_outstanding``: read bursts in flight, counted at each AR handshake.

Every write uses ID 0 and write data may lead its address, so the n-th W
burst belongs to the n-th AW whichever comes first. The module keeps the
addresses that have no data yet and the first beats that have no address yet,
and pairs the two in order. A record that names a slot whose descriptor was
never fetched can only come from a wrong pairing, so the module prints a
``FAIL`` line for it, which fails the run.

At the end of a run the module prints the number of layers it sampled and
the number of error records that matched no error response. The report
reads both lines for every top-level run and fails when either is missing or
the second is not zero. For the tests in ``COV_LAYER_TESTS`` it also
compares the layer count with the one that the test prints itself. These are
the tests whose printed count covers every layer they run, and a difference
fails ``make coverage``. ``top_dwconv`` and ``top_conv_pool`` run directed
layers beyond their printed count, and most other tests print no count. In
the coverage run above the module sampled every layer of every test with a
printed count, and no error record went unmatched:

.. list-table::
   :header-rows: 1

   * - Test
     - Sampled by the module
     - Printed by the test
   * - ``top_conv_shapes``
     - 20
     - 20
   * - ``top_conv_strided``
     - 24
     - 24
   * - ``top_conv_pointwise``
     - 22
     - 22
   * - ``top_conv_w4``
     - 23
     - 23
   * - ``top_residual``
     - 21
     - 21
   * - ``top_fc_shapes``
     - 20
     - 20
   * - ``top_random_s1``
     - 27
     - 27 (not compared by the report)
   * - ``top_conv_crosses``
     - 70
     - 70
   * - ``top_dwconv_crosses``
     - 35
     - 35
   * - ``top_dwconv``
     - 24
     - 22 and two directed layers
   * - ``top_conv_pool``
     - 22
     - 21 and one directed layer

In every top-level run the module decoded as many records as there were
record bursts. The bins hit in that run are below, 305 of the 341 bins of
all coverpoints and crosses. A bin of a coverpoint counts also where a cross
contains it.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins hit
   * - ``cg_backpressure.cp_channel``
     - 5 of 5
   * - ``cg_conv.cp_kernel``
     - 3 of 3
   * - ``cg_conv.cp_pad``
     - 3 of 3
   * - ``cg_conv.cp_stride``
     - 4 of 4
   * - ``cg_conv.cp_weight``
     - 2 of 2
   * - ``cg_conv.x_layer``
     - 62 of 72
   * - ``cg_depthwise.cp_kernel``
     - 4 of 4
   * - ``cg_depthwise.cp_pad``
     - 3 of 3
   * - ``cg_depthwise.cp_stride``
     - 4 of 4
   * - ``cg_depthwise.x_layer``
     - 35 of 48
   * - ``cg_error.cp_access``
     - 7 of 7
   * - ``cg_error.cp_resp``
     - 2 of 2
   * - ``cg_error.cp_writes``
     - 2 of 2
   * - ``cg_error.x_error``
     - 15 of 28
   * - ``cg_fc.cp_batched``
     - 2 of 2
   * - ``cg_fc.cp_weight``
     - 2 of 2
   * - ``cg_fc.x_layer``
     - 4 of 4
   * - ``cg_illegal.cp_rule``
     - 8 of 8
   * - ``cg_layer.cp_activation``
     - 4 of 4
   * - ``cg_layer.cp_c_partial``
     - 1 of 1
   * - ``cg_layer.cp_depthwise_groups``
     - 1 of 1
   * - ``cg_layer.cp_horizontal``
     - 1 of 1
   * - ``cg_layer.cp_kind``
     - 5 of 5
   * - ``cg_layer.cp_m_partial``
     - 1 of 1
   * - ``cg_layer.cp_residual``
     - 2 of 2
   * - ``cg_layer.cp_row_tiles``
     - 1 of 1
   * - ``cg_layer.cp_streamed``
     - 1 of 1
   * - ``cg_layer.cp_vertical``
     - 1 of 1
   * - ``cg_layer.cp_width_tiles``
     - 1 of 1
   * - ``cg_layer.cp_wrapped``
     - 1 of 1
   * - ``cg_layer.x_activation``
     - 20 of 20
   * - ``cg_layer.x_c``
     - 5 of 5
   * - ``cg_layer.x_horizontal``
     - 5 of 5
   * - ``cg_layer.x_m``
     - 5 of 5
   * - ``cg_layer.x_residual``
     - 10 of 10
   * - ``cg_layer.x_vertical``
     - 5 of 5
   * - ``cg_outstanding.cp_reads``
     - 3 of 3
   * - ``cg_pointwise.cp_stride``
     - 4 of 4
   * - ``cg_pointwise.cp_weight``
     - 2 of 2
   * - ``cg_pointwise.x_layer``
     - 8 of 8
   * - ``cg_pool.cp_kind``
     - 2 of 2
   * - ``cg_pool.cp_stride``
     - 2 of 2
   * - ``cg_pool.cp_window``
     - 2 of 2
   * - ``cg_pool.x_pool``
     - 8 of 8
   * - ``cg_read_latency.cp_latency``
     - 5 of 5
   * - ``cg_ring_wrap.cp_barrier``
     - 2 of 2
   * - ``cg_ring_wrap.cp_dependent``
     - 2 of 2
   * - ``cg_ring_wrap.cp_fence``
     - 2 of 2
   * - ``cg_ring_wrap.x_wrap``
     - 4 of 4
   * - ``cg_stop.cp_apb``
     - 2 of 2
   * - ``cg_stop.cp_cause``
     - 2 of 2
   * - ``cg_stop.cp_phase``
     - 6 of 6
   * - ``cg_stop.x_phase``
     - 12 of 12
   * - port toggles
     - 34 of 48 ports with a rising and a falling bit

The abort bins of earlier runs are not comparable with these. The monitor
then took the kind of a write burst from the queue of write addresses when
its response came, and the pairing block pops that queue in the same time
step, so a record write could be counted as outstanding long after its
response. In a probe of ``top_abort_phases`` with that way of counting, 12
of its 14 aborts fell in the record bin. The monitor now keeps the burst
kinds in a queue of its own.

The four ReLU6 and clip bins of ``cg_layer.x_activation`` for ``FC`` and
batched layers were hit by ``top_fc_activation`` alone, with one or two
layers each. The ``R`` and ``B`` bins of ``cg_backpressure`` were hit by
``top_rready_low`` alone, in two cycles each, which are the cycles of the
full report queue described in "Full report queue" above. No other test of
the subset lowers ``RREADY`` or ``BREADY``.

Every bin that was not hit is listed below with its reason.

* Unreachable: pads must be smaller than the kernel, so a 1x1 kernel has
  none:

  ``cg_depthwise.x_layer.u1_x_k1_x_above``,
  ``cg_depthwise.x_layer.u2_x_k1_x_above``,
  ``cg_depthwise.x_layer.u2_x_k1_x_below``,
  ``cg_depthwise.x_layer.u3_x_k1_x_above``,
  ``cg_depthwise.x_layer.u3_x_k1_x_below``,
  ``cg_depthwise.x_layer.u4_x_k1_x_above``,
  ``cg_depthwise.x_layer.u4_x_k1_x_below``

* Unreachable: pads must be smaller than the kernel, so with a kernel of at
  most 3 none reaches a stride of 3 or 4:

  ``cg_conv.x_layer.int8_x_u3_x_k2_3_x_above``,
  ``cg_conv.x_layer.int8_x_u4_x_k2_3_x_above``,
  ``cg_conv.x_layer.w4_x_u3_x_k2_3_x_above``,
  ``cg_conv.x_layer.w4_x_u4_x_k2_3_x_above``,
  ``cg_depthwise.x_layer.u3_x_k2_3_x_above``,
  ``cg_depthwise.x_layer.u4_x_k2_3_x_above``

* Unreachable: with a stride of 1 no pad lies below the stride:

  ``cg_conv.x_layer.int8_x_u1_x_k2_3_x_below``,
  ``cg_conv.x_layer.int8_x_u1_x_k4_7_x_below``,
  ``cg_conv.x_layer.int8_x_u1_x_k8_11_x_below``,
  ``cg_conv.x_layer.w4_x_u1_x_k2_3_x_below``,
  ``cg_conv.x_layer.w4_x_u1_x_k4_7_x_below``,
  ``cg_conv.x_layer.w4_x_u1_x_k8_11_x_below``,
  ``cg_depthwise.x_layer.u1_x_k1_x_below``,
  ``cg_depthwise.x_layer.u1_x_k2_3_x_below``,
  ``cg_depthwise.x_layer.u1_x_k4_7_x_below``,
  ``cg_depthwise.x_layer.u1_x_k8_11_x_below``

* Hit after that run. ``top_err_alone`` and ``top_err_overlap`` were
  written for these bins, and ``top_rready_low`` and ``top_fc_activation``
  changed, after the run. We built the coverage build and ran the four with
  ``make BUILD=build/cov BZ_COVERAGE=1 VL_JOBS=2 -j2`` on their result
  files, and all passed. Alone they hit 15 of the 28 ``cg_error.x_error``
  bins. ``scripts/coverage_report.py`` then read their data files together
  with the other 122 kept from the run above (``top_conv_shapes`` and
  ``top_field_wrap`` among them had been run again since, on the same RTL),
  in place of its files for the two changed tests. That gave 26 of the 28
  ``cg_error.x_error`` bins and 316 of 341 bins in all, with the line and
  branch figures above unchanged. This is not a complete call of ``make
  coverage``.
  The eleven bins below were hit, the tensor ones by ``top_err_alone``,
  whose failing layers have ``BARRIER`` and whose memory accepts one write
  burst at a time, and the descriptor ones by ``top_err_overlap``. Both
  tests check at the ports that the error came with no tensor write, or
  with one, outstanding:

  ``cg_error.x_error.ifmap_x_decerr_x_none``,
  ``cg_error.x_error.ifmap_x_slverr_x_none``,
  ``cg_error.x_error.ofmap_x_decerr_x_none``,
  ``cg_error.x_error.param_x_decerr_x_none``,
  ``cg_error.x_error.param_x_slverr_x_none``,
  ``cg_error.x_error.residual_x_decerr_x_none``,
  ``cg_error.x_error.residual_x_slverr_x_none``,
  ``cg_error.x_error.weight_x_decerr_x_none``,
  ``cg_error.x_error.weight_x_slverr_x_none``,
  ``cg_error.x_error.descriptor_x_decerr_x_busy``,
  ``cg_error.x_error.descriptor_x_slverr_x_busy``

* Unreachable: a record is written once its layer and every earlier layer
  have all their writes acknowledged, and a later layer's first write waits
  until every write of earlier layers has been acknowledged ("Command
  processing" in the interface note). We read that rule as including the
  record writes, and the block follows it. In ``top_err_overlap`` the
  record response was held for about 5,000 cycles after the third layer's
  loads, and the third layer presented no write until it came, so no tensor
  write can be outstanding at a record write error:

  ``cg_error.x_error.record_x_decerr_x_busy``,
  ``cg_error.x_error.record_x_slverr_x_busy``

* Ports with no rising or no falling bit that are constant by "AXI usage" in
  the interface note (INCR, 32-byte size, zero ``LOCK``, ``CACHE``, ``PROT``
  and ``QOS``, and ID 0 on every write): ``arburst``, ``arcache``,
  ``arlock``, ``arprot``, ``arqos``, ``arsize``, ``awburst``, ``awcache``,
  ``awid``, ``awlock``, ``awprot``, ``awqos``, ``awsize``, ``bid``.


Further seeds
-------------

``make regress REGRESS_SET=unit SEEDS=20`` runs every seeded Verilator unit
test on seeds 1001 to 1020, with ``+seed`` and ``+verilator+seed`` ahead of
the test's own plusargs, so that they replace a seed fixed in the test list.
Known failures run too and are tagged in the summary. We ran it on the
RTL and benches of the coverage run, with ``-j2``, while the coverage target
ran. The ``regress.mk`` of that run made its rules while the test lists
were still being read, so it left out ``formal_glb_sim`` and
``formal_noc_sim``, which are registered later. Its summary counted both as failed with no result on
every seed. The rules are now made by a second make that is handed the
whole list, and the two tests were run on the same 20 seeds with
``make regress REGRESS_TESTS="formal_glb_sim formal_noc_sim" SEEDS=20``.

Together the two calls made 1,500 runs of 75 tests. 46 failed, 20 of them
the known failure ``pe_straddle`` (a hang by design, on every seed).
``dma_random_s2``, ``feed_random_s7`` and ``ppu_random_s5`` differ from
``dma_random_s1``, ``feed_random`` and ``ppu_random`` only in their fixed
seed, and on a replaced seed their logs were the same apart from run times,
so 60 of the runs repeat another run. ``make regress`` now leaves the three
out.

.. list-table::
   :header-rows: 1

   * - Test
     - Failing seeds
     - First failing check
   * - ``arr_count_16``, ``arr_count_idle``
     - 1001, 1010, 1014, 1019
     - "sum 7, expected 10" and further sums (seed 1014). On seed 1014 each
       reported sum equals the expected sum of the cycle before, so the
       bench appears to have found its latency one cycle short from a
       chance match. This has not been checked further.
   * - ``dma_random_s1``, ``dma_random_s2``
     - 1002
     - "the first store reaches the last beat of the layer", a check on the
       bench's own error stimulus, then "3 error reports, expected 2" and an
       assertion at ``tb_bz_dma.sv`` line 1939
   * - ``formal_glb_sim``
     - 1002, 1004, 1005, 1006, 1008, 1009, 1010, 1011, 1012, 1019
     - "too few ordered pairs", a check on the amount of stimulus (89 to
       100 ordered pairs against more than 100). No property failed.
   * - ``pe_fc_head``
     - 1001, 1015, 1020
     - "chain word 1 of pass 0 came 31 cycles after the last, expected 32"
       (seed 1001, 15 and 9 cycles on the others) and "fc pass 0 took 511
       cycles for 16 positions of T = 32"
   * - ``pe_rate``
     - 1013
     - "chain word 1 of pass 0 came 1 cycles after the last, expected 12"
   * - ``seq_wstream_small``
     - 1010, 1019
     - "no streamed pass kept whole from an unaligned base", the bench's
       own stimulus check. The 40 layers of those seeds drew no streamed
       pass of that kind. No output or order check failed.

A failing run is repeated with ``make regress REGRESS_TESTS=<test>
REGRESS_FIRST=<seed> SEEDS=1``. The failures are in benches and RTL that
other notes cover, and none was changed here. ``formal_noc_sim``,
``seq_wstream`` and every other unit test passed on all 20 seeds. The
top-level tests were not run on further seeds here.

After that run the failures were settled as follows, each rerun with
``make regress`` on its failing seeds:

- ``arr_count_16`` and ``arr_count_idle``: the bench found the tree's latency
  from the first chance match of a sum. It now checks every sum at the
  latency that the NoC note states (ceil(log4 ``n``) cycles), and seeds 1001,
  1010, 1014 and 1019 pass.
- ``formal_glb_sim``: the run is now 80,000 cycles, and seeds 1001 to 1020
  pass with 180 or more ordered pairs.
- ``pe_fc_head`` and ``pe_rate``: a random hold of ``i_ps_ready`` drawn
  before a rate list ran on into it, and the bench measured the spacing of
  held words. The rate lists now cancel the hold and fail if ``i_ps_ready``
  is ever low during them. The ten PE tests on seeds 1001 to 1020 gave 200
  runs with only the known ``pe_straddle`` failing (``pe.rst``).
- ``seq_wstream_small``: the stimulus generator drew too few passes of the
  kind its check asks for. Every third streamed layer now keeps its passes
  whole from an unaligned base, and the 16 sequencer tests on seeds 1001 to
  1020 gave 320 passing runs (``seq.rst``).

The PE testbench was later rewritten to keep each pass's data in queues of
its package, so that Icarus Verilog compiles it for the gate-level run
(``implementation.rst``, "Gate-level simulation"). With the rewritten bench
every PE test wrote the same log on its own seed as before, and ``make -j2
regress REGRESS_TESTS="<the nine PE tests other than pe_straddle>" SEEDS=20
REGRESS_FIRST=1001`` made 180 runs, and all passed.

Top level
~~~~~~~~~

We ran the 57 seeded top-level tests of ``dv/top/test.mk`` and
``dv/top/err.mk`` on seeds 1001 to 1020, in a clean clone of RTL
and benches at commit ``7ba69f0``. The five performance tests are left out,
as ``make regress`` leaves them out, so ``top_dw_perf`` did not run. The
command was::

    make -j3 BZ_TIMEOUT=2400 REGRESS_SET=top SEEDS=20 REGRESS_FIRST=1001 \
        REGRESS_LIST="<the 57 tests>" <the 1,140 result files> regress-runs

The result files were named test by test, the longest tests of
``make test`` first, because the ``regress.mk`` of that clone ordered the
runs seed by seed. Make skips a goal while the build it depends on is being
checked, so it ran 35 short tests first (12:05 to 12:22), the three
reduced-build tests among them, and then the other 22 from ``top_fc_wide``
down. ``regress.mk`` now orders the runs the same way, every seed of a test
together and the long tests first, so ``make regress REGRESS_SET=top
SEEDS=20 -j3`` makes the same 1,140 runs in about the same order. The new
order was checked with ``make -n``, and a six-run ``make regress`` of three
short tests passed with the new file, but the full run was not repeated
with it.

The wall-clock limit was raised from 900 to 2,400 seconds because two
layouts shared the machine (a load average of 11 to 18 on 8 cores). The
longest run took 442 seconds (``top_fc_wide``), so no run came near either
limit. The whole run took 2 h 4 min (7,434 seconds, and 21,960 seconds
summed over the runs).

.. list-table::
   :header-rows: 1

   * - Tests
     - Tests run
     - Runs
     - Failed
   * - ``test.mk``, full build
     - 33
     - 660
     - 0
   * - ``test.mk``, reduced build (``top_smoke``, ``top_random_small_s1``,
       ``top_random_small_s2``)
     - 3
     - 60
     - 0
   * - ``err.mk`` except ``top_rready_low``
     - 20
     - 400
     - 0
   * - ``top_rready_low`` (known failure)
     - 1
     - 20
     - 20

Of the 1,140 runs, 20 failed, all of them the known failure
``top_rready_low``. On every seed it stopped at its check "RREADY never low
with a beat waiting", with no cycle of ``RVALID`` without ``RREADY`` and
none of ``BVALID`` without ``BREADY``, which is its known issue. No other
run failed, so no bench was changed and no new design fault was found. The
longest runs per test were 442 seconds for ``top_fc_wide``, 190 and 176 for
the two full-size random chains, 114 and 101 for ``top_fc_directed`` and
``top_fc_shapes``, and under 60 for every other test.

``top_regs`` wrote the same log on all 20 seeds. Its register sequence was
fixed, and the seed reached it only through the random register state of
``+verilator+seed``. Every other test wrote a different log on at least 19
of its 20 seeds (compared without the seed line and the run times).

Three benches changed after that run, so their earlier runs no longer
stand for them:

* ``top_regs`` now writes 24 random values to random read-write registers
  and checks each against the register map's masks and limits, and prints a
  checksum of what it wrote. ``make regress REGRESS_TESTS=top_regs SEEDS=20``
  passed on seeds 1001 to 1020 with 20 different checksums.
* ``top_rready_low`` got its new stimulus ("Full report queue"), so the 20
  failures above are those of the earlier stimulus.
* ``top_fc_activation`` is new and was not in the run.

``make -j2 regress REGRESS_TESTS="top_fc_activation top_rready_low" SEEDS=20
REGRESS_FIRST=1001`` then made 40 runs, and all passed. On every seed
``top_rready_low`` held ``RREADY`` and ``BREADY`` low for two cycles each with
a response waiting, with A's first failing write response two cycles before
B's first failing read beat.

``top_rready_low`` then got its paired release, ``top_fc_activation`` its
clamp count, and ``top_err_alone`` and ``top_err_overlap`` were added.
``make -j3 regress REGRESS_TESTS="top_rready_low top_err_alone
top_err_overlap top_fc_activation" SEEDS=20`` made 80 runs on seeds 1001 to
1020, and all passed. ``top_rready_low`` then had A's first failing
response one cycle before B's first failing beat. Its release was then
turned round, so that B's beat comes one cycle before A's response (see
"Full report queue"), and the same call on the final benches again made 80
runs, and all passed. On every seed ``top_rready_low`` held ten group
loads and ``RREADY`` and ``BREADY`` were each low for three cycles with a
response waiting. ``top_err_alone`` had no tensor write outstanding at
the 160 read errors and only the failing burst at the 40 write errors,
``top_err_overlap`` had 2 to 17 tensor writes outstanding at its fetch
errors and none at its record errors, and in ``top_fc_activation`` every
layer had at least 26 outputs below its lower bound and 15 above its
upper bound before the clamp.

Before that run we ran every seeded top-level test of ``dv/top/test.mk`` and
``dv/top/err.mk`` except the five performance tests on seeds 1001 to 1003,
and the 34 tests that took 20 seconds or less on seeds 1004 to 1010 as
well. Each run was made as ``make regress`` makes it, with ``+seed`` and
``+verilator+seed`` ahead of the test's own plusargs and a wall-clock limit
of 900 seconds (3,600 for the ``FC`` shape tests), but by hand, one test and
seed at a time and two at a time, from one build of each configuration of
the RTL before the load realigner, sequencer and parameter-shift changes of
this release, and before ``top_abort_phases``, ``top_reset_states``,
``top_rready_low`` and the two cross tests were added. In all, 394 runs
were made and 13 failed, one of them on the wall-clock limit.

.. list-table::
   :header-rows: 1

   * - Tests
     - Seeds
     - Failed
   * - ``top_abort_random``, ``top_conv_large``, ``top_conv_pointwise``,
       ``top_conv_pool``, ``top_conv_shapes``, ``top_conv_strided``,
       ``top_conv_w4``, ``top_dwconv``, ``top_err_storm``,
       ``top_fc_directed``, ``top_fc_shapes``, ``top_illegal_rules``,
       ``top_random_s1``, ``top_random_s2``, ``top_reset_kinds``,
       ``top_residual``
     - 1001 to 1003
     - none
   * - ``top_fc_wide``
     - 1001 to 1003
     - none. Seed 1001 first hit the 900-second wall-clock limit on the
       loaded machine and passed when run again with a limit of 3,600
       seconds (148 seconds)
   * - ``top_dma_unaligned``
     - 1001 to 1003
     - all three, on the load rate of the old realigner (0.945 beats per
       cycle), which this release replaced
   * - ``top_abort_drain``, ``top_abort_record``, ``top_abort_wstrb``,
       ``top_axi_error``, ``top_conv_b2b``, ``top_conv_one``,
       ``top_err_desc``, ``top_err_ifmap``, ``top_err_late_write``,
       ``top_err_output``, ``top_err_record``, ``top_err_residual``,
       ``top_err_two_layers``, ``top_err_weight``, ``top_err_wstrb``,
       ``top_fc_b2b``, ``top_fc_ring``, the eight ``top_field`` tests,
       ``top_illegal``, ``top_pool_d2``, ``top_random_small_s1``,
       ``top_random_small_s2``, ``top_regs``, ``top_reset``, ``top_smoke``
     - 1001 to 1010
     - none
   * - ``top_err_param``
     - 1001 to 1010
     - 1003 and 1006
   * - ``top_ring_wrap``
     - 1001 to 1010
     - 1001, 1002 and 1004 to 1008

``top_err_param`` stopped on the RTL assertion ``a_shift_range`` of
``bz_ppu_lane``. The failing layer's parameter loads get SLVERR and write
nothing, so the PPU took a shift from stale words of the parameter region.
A shift byte is data in memory, and the lane's rounding step indexed the
product out of range for shifts above 48. The parameter loader now clamps
the byte at 48, which gives zero exactly as "Arithmetic" does for every
shift from 48 to 255, and the interface note says so.

``top_ring_wrap`` failed only its check that a ``BARRIER`` layer's first
ifmap read comes after the previous layer's record response. "Command
processing" defines completion as the output acknowledged, before the
record is written, so that check asked more than the specification. It was
removed, the note now says that a barrier does not wait for records, and
the check that the read is presented after the previous layer's last output
write response stays.

On the final RTL we ran ``make regress`` for twelve top-level tests on seeds
1001 to 1003 (``top_err_param``, ``top_ring_wrap``, ``top_smoke``, both small
random chains, ``top_abort_phases``, ``top_reset_states``, ``top_err_storm``,
``top_err_two_layers``, ``top_dma_unaligned``, ``top_abort_drain`` and
``top_err_weight``) and for ``top_ring_wrap`` and ``top_err_param`` on seeds
1004 to 1010. All 50 runs passed.
