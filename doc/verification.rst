Verification
============

We verify the design at two levels. Each unit has a self-checking testbench
under ``dv/<unit>`` that builds its expected values from the specification on
its own. The top-level testbench drives ``bz_top`` from its ports only, and
every expected value comes from the C reference model (reference model note).
Nothing in the top-level testbench looks inside the design. The assertions of
the RTL and of the testbenches are on in every run. The formal proofs and the
planted faults have notes of their own.

Test runs
---------

A test is registered in the ``test.mk`` of its folder under ``dv`` (the
top-level error tests in ``dv/top/err.mk``) and runs alone with
``make test-<name>``. ``make test`` runs every test and ends with
``N passed, M failed``. A run passes when the simulation exits with status
zero, prints a ``PASS`` line and prints no line containing ``FAIL``,
``Error`` or ``Assertion failed``. A missing build, a missing ``PASS`` line
and a wall-clock time-out (``BZ_TIMEOUT``, 900 seconds) are failures.

A test listed with ``BZ_KNOWN_FAIL`` still runs. When it fails, ``make test``
prints ``known-fail <name>: <reason>`` and does not count it. When it
passes, ``make test`` prints ``known-fail-passes <name>`` and a line saying
that the known issues and the ``KNOWN_FAIL`` list must be updated, and counts
it as failed. ``make test-<name>`` prints the same lines for a known failure
and fails in both cases. ``pe_straddle`` is listed because windows with
``ce`` of 3, 5 or 7 hang the ifmap FIFO, which the legality check refuses,
and the test stays to show the hang. ``top_dw_perf`` is listed because the
256-bit port alone bounds the depthwise layer at about 6.8% of peak against
the 45% target.

Every test takes its seed from ``+seed`` and prints it first. The same value
goes to ``+verilator+seed``, which sets the random initial register state
(``--x-initial unique``). Unit tests run on ``BZ_SEED`` (1 by default) unless
their line fixes ``+seed``. A top-level test runs on the fourth argument of
its line (1 where none is written), and ``BZ_SEED=<n>`` on the command line
overrides it. Verilator's ``$urandom(seed)`` reseeds only the shared
generator, while class methods draw from the generator of their process, so
``tb_bz_top`` seeds its main process with ``process::self().srandom``.

Unit tests with the same bench, file list and flags share one build. The
top-level tests share one build per configuration, full or reduced (4x4
array, 4 banks, 8 PPU lanes).

Unit tests
----------

Each unit testbench is described with its results in the note named below.

* ``lib_fifo_d1``, ``lib_fifo_d3``, ``lib_fifo_d4``, ``lib_fifo_d13``
  (flop FIFO), ``lib_fifo_rf_d2``, ``lib_fifo_rf_d32``, ``lib_fifo_rf_d64``,
  ``lib_fifo_rf_head_d2``, ``lib_fifo_rf_head_d16``, ``lib_fifo_rf_head_d64``,
  ``lib_fifo_rf_out1_d4``, ``lib_fifo_rf_out1_d8``,
  ``lib_fifo_rf_heads2_d10`` (register-file FIFO), ``lib_skid`` and
  ``lib_slice`` compare the queues with a reference queue under random
  traffic. ``lib_rr_arb_n1``, ``lib_rr_arb_n5`` and ``lib_rr_arb_n8`` compare
  the arbiter with a round-robin model, and ``lib_ram_sp_256x256``,
  ``lib_ram_rf_64x64`` and ``lib_ram_rf_64x64_mask`` the RAM wrappers with a
  reference array.
* ``lib_secded_72_64`` and ``lib_secded_39_32`` run the SECDED encoder and
  decoder of the buffer and scratchpad codes, which no unit uses yet. The
  bench builds its own Hsiao matrix from the column rule stated in
  ``bz_secded_pkg`` and compares the encoder's check bits with its own
  parity. On the zero word, all ones, every walking one and 16 random words
  it decodes the clean codeword, every single inversion and every pair of
  inversions of the 72 or 39 positions, and checks the data, both flags and
  the syndrome, which for a single inversion must equal the column of the
  inverted position. Random triple inversions (48 per word) add syndromes
  that match no column. Results are in the formal proofs note ("SECDED
  codec").
* ``csr_full`` and ``csr_small`` run random APB traffic against a register
  model, and ``cmd_full`` and ``cmd_small`` run random rings of legal and
  illegal descriptors against an independent legality checker, with errors,
  aborts and resets (command processor note).
* ``dma_random_s1``, ``dma_random_s2``, ``dma_random_s3`` and
  ``dma_small_s1`` run random 4-D loads and stores against AXI and GLB models
  with error storms, error bounds, aborts among random error responses and
  the load-rate bound, the last at two reads and two writes in flight (DMA
  note).
* ``feed_random`` and ``feed_random_s7`` check every word of random filter
  and ifmap commands against the bench's own sequence (feeder note).
* ``glb_banks32`` and ``glb_banks4`` check every read against a reference
  memory, same-word order and streaming (global buffer note).
* ``noc_mcast`` and ``noc_mcast_4x4`` check multicast delivery and bus rates,
  ``noc_psum`` and ``noc_psum_4x4`` the psum engines against a GLB model, and
  ``arr_count_256``, ``arr_count_16`` and ``arr_count_5`` the event adder
  tree against a plain sum (network on chip note).
* ``pe_random_head``, ``pe_random_row``, ``pe_shapes_head``,
  ``pe_shapes_row``, ``pe_fc_head``, ``pe_fc_row``, ``pe_interrupt``,
  ``pe_rate`` and ``pe_straddle`` check every chain word against a reference
  class (processing element note).
* ``ppu_random``, ``ppu_random_s5`` and ``ppu_small`` run random tiles with
  residual add, pooling and ``FC`` width tiles (post-processing unit note).
* ``seq_conv``, ``seq_conv_busy``, ``seq_rate``, ``seq_flush``,
  ``seq_reset``, ``seq_small``, ``seq_target``, ``seq_dw``,
  ``seq_dw_small``, ``seq_pool``, ``seq_resid``, ``seq_fc``,
  ``seq_fc_small``, ``seq_wstream``, ``seq_wstream_small`` and
  ``seq_ring_d1`` check every command against the bench's own enumeration of
  passes and every GLB word read against the loads (sequencer note).
* ``arr_idle`` checks the registered idle of the array against the words it
  takes, flushes and resets (network on chip note, "Verification").
* ``arr_reset`` runs the array's event counters across resets, and
  ``arr_count_idle``, ``noc_psum_in_idle``, ``pe_stall`` and
  ``cmd_err_info`` add a bound check to an existing bench. Each was added to
  kill a planted fault (mutation testing note, "New tests").
* ``model_selftest``, ``model_dpi``, ``model_onnx``, ``onnx_conv_modes``,
  ``onnx_post``, ``onnx_fc`` and ``onnx_crosses`` check the reference model
  against direct implementations and onnxruntime (reference model note).
  ``onnx_crosses`` runs the 105 shapes of ``conv_crosses.json`` and
  ``dwconv_crosses.json``.
* ``formal_glb_sim``, ``formal_noc_sim`` and ``formal_dma_sim`` simulate the
  formal harnesses under random stimulus (formal proofs note).

Top-level testbench
-------------------

``tb_bz_top`` instantiates ``bz_top`` with the parameters of the build under
test, and around it an AXI4 slave memory (``bz_tb_axi_mem``), AXI protocol
assertions on all five channels (``bz_tb_axi_check``), an APB4 master
(``bz_tb_apb_master``) and APB protocol assertions (``bz_tb_apb_check``). A
test is selected with ``+test=<name>`` and ends on a cycle watchdog. A run
in which neither an AXI beat nor the ring head moves for 200,000 cycles has
hung and fails there.

Expected values
~~~~~~~~~~~~~~~

The model keeps its own byte image of DRAM. The testbench writes every input
byte to both the AXI memory and the model image, and lays out the weights
itself from "Tensor layouts" of the interface specification, so a layout
that the model reads differently shows up as a mismatch. The output tensor
and 64 bytes on either side are filled with the same random bytes in both.
When a descriptor is written into the ring, the model runs it on its image
and returns the expected record, so layers are modelled in ring order and a
layer that reads an earlier output sees the model's own result.

After the block completes a descriptor we compare the record with the
model's record word by word (the cycles field, words 4 and 5, must only be
non-zero), and every byte from 64 bytes below the output tensor to 64 bytes
above it, gaps included. A mismatch is reported with its group, row, column
and channel, or as outside the tensor.

The folding comes from the model's mapper (``bz_model_map_desc``), and a
preset ``tile_h`` is kept. To reach cases the mapper does not choose, a test
can bend the folding of an unpooled layer to several vertical passes,
several horizontal passes, a horizontal pass that wraps over two
output-channel blocks, several output-row tiles, or every column in use. The
testbench then places the GLB regions at their minimum sizes and keeps the
bent folding only if ``bz_model_check_desc`` finds it legal. Strides are
dense or carry random gaps of 4 to 36 bytes per row and 32 bytes per group,
tensor bases are random multiples of four bytes, and all addresses use bits
above 32.

The counters and the model's predictions are cleared together whenever the
block is idle and compared at the next idle point, so every layer is inside
exactly one comparison. ``DRAM_RD``, ``DRAM_WR``, ``GLB``, ``ARRAY``,
``RF`` and ``MACS`` must be equal, and ``CYCLES`` and the stall counters are
printed. The descriptor part of
``DRAM_RD`` is also checked against the four R beats of ID 0 per descriptor.
After a halt, descriptors fetched ahead are read again, so ``top_illegal``
and ``top_axi_error`` take the descriptor bytes from the bus count, and
``top_axi_error`` compares only the layer after ``RESUME``.

Memory model and protocol checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory keeps 32-byte lines, reads unwritten bytes as zero, accepts up to
64 read bursts and takes write data ahead of its address. It resets with the
block, dropping every outstanding transaction but keeping its contents.

===================================  ==========================================
Knob                                 Meaning
===================================  ==========================================
``read_latency``                     cycles from AR handshake to first R beat
``write_latency``                    cycles from last W beat to B
``ar_stall_pct``, ``aw_stall_pct``,  percentage of cycles with the ready low
``w_stall_pct``
``r_gap_pct``                        percentage of cycles with no new R beat
``r_interleave``                     R beats of different IDs interleave at
                                     random, one ID stays in order
``add_error``                        a range answering SLVERR or DECERR on
                                     every beat and writing nothing
===================================  ==========================================

``bz_tb_axi_check`` asserts on every cycle out of reset that valid is held
and payload stable until ready on all five channels, that ``LEN`` is at most
15, ``SIZE`` 5 and ``BURST`` INCR with ``LOCK``, ``CACHE``, ``PROT`` and
``QOS`` zero, that read IDs are 0 or 1 and the write ID 0, that no burst
crosses 4 KiB, that ``WLAST`` marks exactly the last beat, and that R and B
handshakes and ``RREADY`` and ``BREADY`` occur only with a burst of that
kind outstanding. From the second cycle of reset on, every valid and ready
must be low. ``bz_tb_apb_check`` asserts the setup and access phases, a
stable request while ``PREADY`` is low, ``PREADY`` low in the first access
cycle and high in the second, and ``PREADY`` low in reset. ``tb_bz_top``
asserts that ``o_irq`` is low from the second cycle of reset on.

Top-level tests
---------------

Every top-level test compares the output, record and interrupt of each layer
and the counters of each batch as described above. The table gives the
stimulus and the further checks. Tests run on the full build unless marked
reduced.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and further checks
   * - ``top_regs``
     - Every register, an APB read of ``ID`` in the first cycle after each
       of two resets, and 24 seeded writes checked against the register
       map's masks and limits. Also ``RING_SIZE`` limits, ring writes
       clearing head and tail, ``PSLVERR`` on partial strobes, read-only and
       unlisted addresses, idle abort, W1C, the interrupt mask, ``RESUME``
       and self-clearing ``CTRL`` bits.
   * - ``top_conv_one``
     - One 8-to-8 channel 3x3 convolution on 8x8 with pad 1, with
       ``PSLVERR`` on ring writes while busy.
   * - ``top_smoke``
     - Reduced build, one 6-to-8 channel 3x3 convolution.
   * - ``top_conv_shapes``
     - The twenty shapes of ``dv/tests/cases/conv_shapes.json`` in batches
       of one to four, every fifth with the mapper's folding and the others
       bent, with random latency, backpressure, R gaps and interleaving per
       batch. Several vertical passes, several horizontal passes, a wrapping
       pass, several tiles and a channel count that is not a multiple of four
       must each occur.
   * - ``top_conv_strided``
     - The twenty shapes of ``conv_strided.json`` (strides 2 to 4, kernels up
       to 7x7), then padding larger than the stride (3x3/1 pad 2, 5x5/2 pad
       3, 7x7/3 pad 4, 5x4/2 with pads 3, 1, 0 and 3). An odd channel count
       must occur.
   * - ``top_conv_large``
     - The twenty shapes of ``conv_large.json`` (kernels 6 to 11), an 11x11
       stride-4 kernel on 19x227 with 3 input channels, 11x11 stride 1 pad
       5, and 7x3 stride 1.
   * - ``top_conv_pointwise``, ``top_conv_w4``
     - The twenty shapes of ``conv_pointwise.json``, then 7 to 5 and 13 to
       10 channels at stride 2, and the twenty of ``conv_w4.json`` with
       ``W4``, then 6 to 9 channels 3x3, 16 to 8 5x5 stride 2 and 10 to 7
       1x1.
   * - ``top_dwconv``
     - The twenty shapes of ``dwconv.json``, 6 and 10 channels, then 3x3 pad
       1 on 7x7x64 and 14x14x64 with all 16 columns in use, where a
       horizontal pass must hold jobs of two channel groups and wrap from one
       group to the next.
   * - ``top_conv_pool``, ``top_pool_d2``
     - The twenty shapes of ``pool_shapes.json`` (every window, stride,
       padding and mode), 3x3/2 pad 1 max pooling with ReLU6, 2x2/1 average
       pooling with five pooled rows per tile, and a 7x7/2 convolution on
       64x40 pooled 3x3/2 with four pooled rows per tile. The preset
       ``tile_h`` must be kept.
   * - ``top_residual``
     - The twenty shapes of ``residual_shapes.json`` and a 16-to-16 3x3
       layer on 14x14, each with ``RESIDUAL``.
   * - ``top_conv_crosses``, ``top_dwconv_crosses``
     - The 70 shapes of ``conv_crosses.json`` and the 35 of
       ``dwconv_crosses.json``, one for every stride, kernel class (2 to 3, 4
       to 7, 8 to 11, and 1 for depthwise) and padding class (none, below the
       stride, at or above it) that the pad rule allows, with INT8 and 4-bit
       weights, and 1x1 layers at strides 1 to 4. The clamp of
       ``top_conv_crosses`` cycles through none, ReLU, ReLU6 and a clip.
       Every reachable cross must be present.
   * - ``top_conv_b2b``
     - Seven descriptors on a four-slot ring: a layer, a layer without
       barrier whose regions overlap the first output region, a barrier layer
       that reads the first output, a fence and three layers that wrap the
       ring. Every record is checked before its slot is reused.
   * - ``top_reset``
     - Reset with reads and writes outstanding, an APB read in the first
       cycle after it, then a clean layer. Registers must be at reset values
       and no AXI traffic may precede ``ENABLE``.
   * - ``top_illegal``
     - One illegal descriptor per legality rule between legal layers, with
       ``RESUME`` after each halt. Checks the ``ILLEGAL`` record and detail,
       ``ERROR``, ``HALTED``, ``ERR_INFO``, ``ERR_INDEX`` and the head.
   * - ``top_axi_error``
     - SLVERR on every weight read of the middle of three layers, then
       ``RESUME``. Checks the ``READ_ERROR`` record, its address inside the
       range, ``ERROR``, ``HALTED``, the error registers and the head.
   * - ``top_fc_shapes``
     - The twenty shapes of ``fc_shapes.json`` (twelve with two to four
       products, four with ``N = 1``, six with ``WSTREAM`` forced) in batches
       with random traffic, every fifth with the mapper's folding and the
       others bent. Several vertical passes, horizontal passes and width
       tiles, ``WSTREAM``, ``B > 1``, ``W4`` and odd channel counts must each
       occur.
   * - ``top_fc_directed``
     - ``N = 1`` (200 to 100, 1024 to 64, 3 to 1), odd channel counts over
       width tiles and vertical passes, ``W4`` with one and three products,
       ``B`` of 6 with ``RESIDUAL`` and ``B`` of 5 sharing one weight matrix,
       then the layers of ``fc_directed.json`` below 256 positions other
       than 1024 to 1024. ``N = 1`` must give a single width tile.
   * - ``top_fc_activation``
     - Five ``FC`` layers in one batch with ReLU6 (two layers) or a clip of
       -40 to 70 (three layers), batched and 4-bit among them. Every layer
       must have an output below ``clamp_lo`` and one above ``clamp_hi``
       before the clamp (the model's sums requantized by
       ``bz_model_requant``).
   * - ``top_fc_wide``
     - 1024 to 1024 at ``N = 256`` with the mapper's folding, which must
       choose ``WSTREAM`` and several width tiles (design review, case R1).
   * - ``top_fc_ring``
     - Design review case D1 on a three-slot ring: a 512-word pass that wraps
       the ring, the same layer with 576 words, which must get ``ILLEGAL``
       with detail 7 ``REGION`` from the model and the block, then a streamed
       layer after ``RESUME``.
   * - ``top_fc_b2b``
     - Without barriers, a convolution, a streamed ``FC`` layer whose ring
       covers the convolution's output region, and a convolution whose
       regions cover the ring.
   * - ``top_random_s1``, ``top_random_s2``, ``top_random_small_s1``,
       ``top_random_small_s2``
     - Random chains (below) on seeds 1 and 2, and on the reduced build on
       seeds 3 and 4.
   * - ``top_enable_pause``
     - Random chains in which ``ENABLE`` is cleared one to three times per
       chain, the first time early. The block must go idle having completed
       exactly the descriptors it fetched, stay still for 3,000 cycles, and
       finish every output once enabled again.
   * - ``top_net_layers``
     - A small network of linked layers on a 64x64 RGB input: a stem with
       max pooling, depthwise, pointwise, 4-bit strided, residual, 64 to 128
       channels and 1x1 with average pooling, then a streamed ``FC`` 1024 to
       250 and a 4-bit batched ``FC`` of 12 products.
   * - ``top_conv_ce2_s7``
     - One legal convolution (C 16, M 27, 20x28 input, 6x7 kernel, pads 2,
       3, 4 and 1) with the mapper's folding of ``ce`` 2 on 12 rows and 16
       columns, which sits at the ifmap scratchpad limit. A known failure:
       the layer is correct but so slow that no AXI beat comes for more than
       the bench's 200,000-cycle bound (README, known issues).
   * - ``top_conv_woven``, ``top_conv_woven_small`` (reduced)
     - Random convolutions with ``ce`` of 2, 4 and 8, INT8 and ``W4``, in
       block order and in word order (Feeder, "Block order"), strides 1 to 4
       in turn, in batches of one to three, under read and write latency of
       1 to 150 cycles, 0 to 40% ``ARREADY``, ``AWREADY`` and ``WREADY``
       low, 0 to 40% R gaps and random interleaving, drawn again every 200
       to 3,000 cycles. The mapper folds the block-order layers where it
       picks the class within eight shapes, and otherwise ``p4`` and ``ce``
       are preset. Word order needs ``p4 (S + 7 - 16 / ce) > 16``, which
       with ``ce`` 2 takes ``W4`` and ``S ce`` of 12 or more, so with ``S
       ce`` kept at 8 or less it is reached only with ``ce`` of 4 and 8.
       Word-order layers are always preset. Every class and stride must
       occur. Ten layers run on the full build and forty on the reduced one,
       ``+layers`` gives more and ``+max_window`` raises the ``S ce`` limit.
       ``DWCONV`` has ``ce`` of 1, so no depthwise layer weaves.
   * - ``top_soak_random`` (``make regress`` and ``make
       test-top_soak_random`` only, 60 to 126 s)
     - Random chains with more channels, larger images, pads up to 7 and up
       to 8 products, while latency (0 to 900 cycles), stall and gap rates
       (up to 97%) and interleaving change every 1 to 3,000 cycles, and APB
       reads and writes run during the layers (``PSLVERR`` cases included),
       checked against values that do not depend on timing.
   * - ``top_field_vertical``, ``top_field_horizontal``, ``top_field_wrap``,
       ``top_field_tiles``, ``top_field_strides``, ``top_field_depthwise``,
       ``top_field_fc_width``, ``top_field_pool``
     - Unit layers (below) folded for one case each: vertical passes,
       horizontal passes, passes that wrap over output-channel blocks, row
       tiles with padding on every side, strides 2 to 4 with an 11x11
       stride-4 kernel, depthwise passes over several channel groups,
       ``FC`` width tiles with a short last one, and pooled-row tiles whose
       windows share convolution rows. The case must be present in the
       descriptor and every output must equal its tap count.
   * - ``top_dma_unaligned``
     - Every tensor on an odd byte offset, packed rows that share beats and a
       one-tile ifmap of 2,400 beats at 8-cycle latency, then odd row strides
       under the traffic of ``top_conv_perf``. Guard bytes are compared, and
       R beats of ID 1 per cycle over a window of outstanding tensor reads
       must be at least 0.95.
   * - ``top_conv_perf``, ``top_w4_perf``
     - The 3x3 stride-1 28x28x64 to 64 convolution with pad 1 (INT8, and
       ``W4``), 200-cycle read latency, B 200 cycles after the last beat and
       10% of cycles with ``ARREADY``, ``AWREADY`` and ``WREADY`` low. The
       cycles from the first descriptor ``ARVALID`` to ``o_irq`` must be at
       most 33,205 (85% of 1,024 MACs per cycle) for INT8 and are printed for
       ``W4``.
   * - ``top_dw_perf``
     - The 3x3 stride-2 pad-1 depthwise layer on 56x56x64 with the same
       traffic. At most 980 cycles (45% of peak), a known failure. The R
       channel's busy fraction is printed.
   * - ``top_fc_perf``, ``top_fc_bw``
     - ``FC`` 512 to 512 at ``N = 256`` (at most 81,920 cycles, 80% of
       peak) and 1024 to 1024 at ``N = 16`` (R beats in at least 90% of the
       cycles), with the mapper's folding and the same traffic.

The ``top_field`` tests check that every output sums its receptive field
exactly once across all folds. Every ifmap entry of a channel below ``C`` is
one, every weight of a channel below ``M`` and ``C`` is one, and the
parameters give ``mult`` 1, ``shift`` 0 and a common ``bias``, so that
``y = acc + bias``. The testbench counts, from the layer shape alone, the
taps of each output that fall inside the image (times ``C`` for ``CONV``),
and picks the bias that centres the counts in the INT8 range. A pass added
twice, a pass left out or a tap from the wrong row moves the count. Pooled
layers pool the counts as "Arithmetic" prescribes. An ``FC`` position ``n``
of product ``b`` holds ones in its first ``C - (n + b) mod 4`` channels, so
positions of one tile differ.

Fully connected layers
~~~~~~~~~~~~~~~~~~~~~~

Each of the ``B`` products has its own ifmap, weights, output and residual
at the matrix strides of words 29 to 31, and positions carry random gaps of
4 to 36 bytes, up to 64 bytes between products. Gap bytes are random and the
channels from ``C`` up are zero. Before a layer of at most 2^20 MACs runs,
the testbench sums its products from the AXI memory with its own reading of
the layouts and compares every raw sum with the model's (``bz_model_acc``),
so a layout read differently fails before the block is involved.

An ``FC`` folding is bent to ``ce = 1`` with half the pairs per vertical
pass, to ``p4 = 1`` and 8 columns when ``M4`` is above 8, to width tiles of
a third of ``N``, or to ``WSTREAM`` with half the pairs per pass, width
tiles of half of ``N`` and a ring of the largest pass plus one slot (at
least three), and kept only if ``bz_model_check_desc`` accepts it. Every
``FC`` record is printed with the mapper's time estimate.

Random chains
~~~~~~~~~~~~~

The ``top_random`` tests aim at faults in the buffer, sequencer, feeder and
DMA handshakes that fixed shapes miss because their regions, traffic and
layer order never change. The chains draw from their own generator, seeded
from ``+chain_seed`` or else ``+seed``. A test runs ``+chains`` chains (six
on the full build, thirty on the reduced one), or more until every kind has
run. A chain is four to eight descriptors, each doorbell written as soon as
a slot is free or after a pause of up to 400 cycles.

* Every layer kind comes once before any comes twice: convolution, strided,
  large kernel, pointwise, depthwise, pooled, residual, 4-bit, ``FC``
  (sometimes 4-bit, residual or ``WSTREAM``) and batched ``FC``.
* One layer in three reads the output of the layer before and carries
  ``BARRIER``, other layers get ``BARRIER`` one time in four, and a fence
  goes between layers one time in five.
* Foldings are bent at random, and the GLB regions are placed again at
  random sizes, order and gaps, one in four on a bank boundary, kept only if
  ``bz_model_check_desc`` accepts them.
* The memory gets a new latency (1 to 120 cycles), ready deassertion and R
  gaps (0 to 30%) and interleaving with every descriptor.

After every chain the outputs, records and counters are compared, and the
AXI trace is checked against the order rules. Records are written in ring
order, no layer presents a write before every earlier write is acknowledged,
and a layer with ``BARRIER`` or after a fence presents no tensor read before
the last write response of every earlier layer. The test fails if a kind, a
link, a barrier, a fence or a random placement is missing.

Corner cases and resets
~~~~~~~~~~~~~~~~~~~~~~~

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
     - ``top_err_weight``, ``top_axi_error``
   * - abort during psum drain
     - ``top_abort_drain``, ``top_abort_phases``
   * - ring wrap with back-to-back dependent layers
     - ``top_ring_wrap``

The block has one reset, ``rst_n``, which is also the AXI reset, and the
memory model resets with it. ``top_reset``, ``top_reset_kinds`` and
``top_reset_states`` assert it in nine states between them, most with
transfers outstanding, and start an APB access in the first cycle after it.

Errors, abort, ring and reset
-----------------------------

The tests of ``dv/top/err.mk`` run in ``bz_tb_top_err_env`` on the full build
with random latency, ready deassertion and R gaps. The AXI memory logs every
handshake with the cycle in which the request was first presented. It can
hold ``ARREADY`` or ``AWREADY`` low for an address range, hold ``WREADY`` low
from a given beat, hold the R data or the B response of a range, accept one
write burst at a time, and delay an error response. The tests check the
order rules on the log, so they see only what crosses the ports.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``top_err_desc``, ``top_err_ifmap``, ``top_err_weight``,
       ``top_err_param``, ``top_err_residual``, ``top_err_output``,
       ``top_err_record``
     - Three layers with writes answered 150 to 300 cycles late. The middle
       layer's access of that kind gets SLVERR in the first round and DECERR
       in the second, on the last part of the tensor and then all of it. We
       check the first layer's record and output (acknowledged before the
       failing record), the failing record (none, and the head unchanged,
       for descriptor and record errors), ``ERR_INFO``, ``ERR_INDEX`` and
       ``ERR_ADDR`` of a failing burst, ``HALTED``, ``ERROR``, and no record
       or write of the third layer before the failing layer's last write
       response. Later than the cycle after the first error response (beat
       one of its burst for a read), no tensor AR, no AW other than the first
       layer's and the records, and no strobed beat of the failing or third
       layer may be first presented (interface specification, "Errors").
       ``RESUME`` runs the rest. In ``top_err_weight`` the first layer must
       still be storing at the error.
   * - ``top_err_wstrb``
     - As ``top_err_output`` with dense rows, the error on the first output
       burst while the next waits with ``WREADY`` low. Bursts accepted before
       the error must have all their beats, at least one must be presented
       after it with zero strobes, and every byte of the failing output span
       must hold its old value or the model's.
   * - ``top_err_late_write``
     - Layer N's last output burst gets SLVERR 2,000 cycles after its data.
       Layer N+1 must have finished its loads 1,000 cycles earlier and
       presented no AW or W beat before the error, and N+1 and N+2 run
       after ``RESUME``.
   * - ``top_err_two_layers``, ``top_err_storm``
     - Layer A fails on every output write and the next layer B (no
       ``BARRIER``) on every ifmap read, with A's responses held so that
       either error comes first. The oldest layer A gets the record and
       ``ERR_ADDR`` of its first error (interface specification, "Errors"),
       B and C get no record, each layer meets the stop bounds from its own
       first error, A's output span holds old or model bytes, and B and C run
       after ``RESUME``. ``top_err_storm`` uses
       single-beat commands on both engines (24 stores of A, 192 loads of B,
       then twice ``FC`` layers of one position per width tile).
   * - ``top_rready_low``
     - A's 30 one-beat stores have their responses held, B's 64 one-beat
       group loads get DECERR with their data held. When B has presented no
       new group read for 64 cycles, B's data is released, and A's responses
       in the next cycle. The checks of ``top_err_two_layers``, and at least
       one cycle each of ``RVALID`` without ``RREADY`` and ``BVALID`` without
       ``BREADY`` (see "Full report queue").
   * - ``top_err_alone``
     - The rounds of ``top_err_ifmap``, ``top_err_weight``,
       ``top_err_param``, ``top_err_residual`` and ``top_err_output`` on the
       whole tensor, with responses after 4 to 60 cycles, ``BARRIER`` on the
       failing layer and one write burst at a time. No tensor write may be
       outstanding at the first error response of a read, only the failing
       burst at that of a write, and the failing output span must hold old
       or model bytes.
   * - ``top_err_overlap``
     - A descriptor fetch error while the first layer's writes are held, or
       a record write error held until the third layer has a write accepted.
       A tensor write must be outstanding at the error, the head must stay
       at the middle descriptor with no later record, the error registers
       must give the descriptor or record address, the third layer must not
       write before the middle layer's last response and its output span
       must hold old or model bytes, and ``RESUME`` must fetch the middle
       descriptor again.
   * - ``top_abort_random``, ``top_abort_drain``, ``top_abort_record``,
       ``top_abort_wstrb``
     - Aborts at six points of two layers, while an output address is held
       (it must stay valid) with psums draining over three vertical passes
       and while a weight read is held, while a record address or response
       is held (the record must complete and the head pass it), and while an
       output burst waits with ``WREADY`` low (beats after the bound must
       carry zero strobes and the output span hold old or model bytes).
   * - ``top_abort_phases``
     - Aborts in a descriptor fetch, in tensor loads, at six points of a
       quiet compute window, with an output address held, in an output burst
       and with a record held. After every abort ``DRAM_RD`` and ``DRAM_WR``
       must equal 32 bytes per R and W handshake, and after a fetch abort no
       tensor request may appear and ``GLB``, ``ARRAY``, ``RF`` and ``MACS``
       must be zero.
   * - ``top_abort_read_error``, ``top_abort_write_error``,
       ``top_abort_fetch_error``, ``top_abort_record_error``
     - An error response released so that its handshake falls a set number
       of cycles from the ``PREADY`` of a ``CTRL`` write of ``ABORT``: the
       failing R beat of a weight read, the B response of the first output
       burst, the last R beat of a descriptor fetch or the B response of a
       record write, at two and one cycles before, in and one cycle after
       the completion cycle, on two layer shapes with ``SLVERR`` and
       ``DECERR``. The fetch test adds a prefetched descriptor behind a layer
       whose writes are still outstanding. The bench fails a case whose
       handshake missed its cycle. ``IRQ_STATUS``, ``STATUS``, ``RING_HEAD``
       and the error registers must be as specified (unchanged where the
       error is ignored), no record may be written for the aborted layer,
       and ``RESUME`` must run it again and a clean layer against the model.
   * - ``top_resume_lock``
     - A write to each of ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE``,
       ``REC_BASE_LO`` and ``REC_BASE_HI`` with its setup phase right after
       the completion cycle of a ``CTRL`` write, and one, two and three idle
       cycles later, each case from reset. The ``CTRL`` write is ``RESUME``
       after a halt at an illegal descriptor with the next layer published,
       or ``ENABLE`` from disabled with one layer published. The engine is
       busy from that write on, so every write must get ``PSLVERR`` and
       leave the ring registers and the tail unchanged, and the published
       layer must then be the only descriptor fetched, from the old ring,
       with its record, output and counters against the model. The bench
       fails a case whose setup phase missed its cycle. As control, each
       register written while halted must be accepted, with head and tail
       cleared by a ring base or size write, and a layer must then run after
       ``RESUME``.
   * - ``top_ring_wrap``
     - Eleven descriptors on a four-slot ring, a chain of ``BARRIER`` layers
       with a fence every third slot, doorbells written as soon as a slot is
       free. Records in ring order, and each chained layer's first ifmap read
       presented after the previous layer's last output write response (a
       barrier does not wait for the record, as "Command processing" defines
       completion), with five doorbells or more while ``STATUS.BUSY``.
   * - ``top_reset_kinds``, ``top_reset_states``
     - Reset in a fetch, loads, compute, stores and a record write, with an
       abort waiting, while halted with ``o_irq`` high, and in the first
       access cycle of an APB write. A ``RING_TAIL`` write starts in the
       first cycle after reset. Registers at reset values, ``o_irq`` low,
       nothing outstanding, no request before ``ENABLE``, the first request
       the fetch of slot 0 at address 0, and the cut APB write abandoned.
   * - ``top_illegal_rules``
     - 107 descriptors that break every reserved field, dimension, folding,
       scratchpad, region and overlap rule, seven of them ``FC`` or
       ``WSTREAM`` layers folded by the mapper and then broken, some with two
       broken rules, and a legal layer whose unused psum and residual fields
       are out of range. The detail of ``bz_model_check_desc`` must be in the
       record and in ``ERR_INFO``, and every rule reported at least once. A
       variant that the model finds legal for the layers drawn is made again
       from newly drawn layers, up to 20 draws, after which the test fails,
       so all 107 are run. The test prints how many were checked and how
       many were drawn again.

After every abort we check:

* ``ABORT_DONE`` within 50,000 cycles, with nothing outstanding in the
  memory, ``STATUS`` reading ``HALTED`` only and no AXI request for 100
  cycles.
* No tensor AR or AW and no strobed tensor W beat first presented after
  ``a + 3``, with ``a`` the cycle in which ``PREADY`` of the abort write is
  high (interface specification, "Abort"). A fetch or record write may come
  later only while an earlier address of its channel was waiting in
  ``a + 3``.
* Records and outputs of the layers behind the head and no record of the
  others, a doorbell while halted starting nothing, and ``RESUME`` rerunning
  the aborted layers with correct output.

Full report queue
~~~~~~~~~~~~~~~~~

Both DMA engines write their error reports into one queue of four entries,
one report per tensor command at its first error response and at most one
per engine and cycle, and the queue sends one report a cycle to ``bz_cmd``
(DMA note, "Errors"). The queue grows only in cycles in which both engines
report, and ``RREADY`` and ``BREADY`` fall once fewer than two entries would
be free. The writes in flight belong to one layer, no new tensor read follows
a read error, and ``bz_cmd`` flushes as soon as the oldest failing layer has
reported, so the queue can fill only when failing write responses of one
layer meet failing one-beat loads of the next within a few cycles of the
first report. In ``top_rready_low`` the memory releases both streams itself,
so the meeting point depends only on the delay inside the block from the
reports to the flush.

We measured the margin on seed 1 with a probe copy of the bench that took
the gap between the two releases as a plusarg. ``RREADY`` and ``BREADY``
both fell with a response waiting for every gap from B's first failing beat
six cycles before A's first failing response to four after it (-6 and -4
to 4). At eight before only ``BREADY`` fell, and at 5, 6, 8 and 10 after
neither did. The test's gap of one cycle before leaves about five cycles on
either side.

Results
-------

The last clean-checkout ``.ci/run`` on the RTL of this release, with an
empty ``HOME``, had lint and ``make elab`` clean, and ``make -j4 lint test
elab`` gave 163 passed, 0 failed, with the known failures ``pe_straddle``,
``top_conv_ce2_s7`` and ``top_dw_perf``. ``make mutants`` then killed 68 of
68 rows, and the whole run took 37 minutes beside one layout. The
performance figures below come from the same run.

=================================  ======  ====================================
Test                               Target  Measured
=================================  ======  ====================================
``make test-top_conv_perf``        85%     31,205 cycles, 90.4% of 1,024 MACs
                                           per cycle
``make test-top_w4_perf``          none    21,513 cycles, 65.6% of 2,048 MACs
                                           per cycle
``make test-top_fc_perf``          80%     72,713 cycles, 90.1% of 1,024 MACs
                                           per cycle
``make test-top_fc_bw``            90%     R channel 90.6% busy (33,798 beats
                                           in 37,320 cycles)
``make test-top_dw_perf``          45%     9,902 cycles, 4.5% of 1,024 MACs per
                                           cycle, R channel 70.7% busy
``make test-top_dma_unaligned``    0.95    0.998 R beats per cycle (2,898 beats
                                           in 2,903 cycles)
=================================  ======  ====================================

The mapper's time estimate is within 1.2% of the measured window at batch
256 and 6.6% low at batch 16, where the layer is bound by the weight stream
and the estimate assumes one R beat per cycle. We have not checked whether an
estimate at the measured channel rate would change the chosen folding.

These results of single tests on seed 1 were recorded on the RTL of this
release with the present benches.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top_abort_phases``
     - Both fetch aborts left ``DRAM_RD`` at 256 (eight descriptor beats) and
       ``GLB``, ``ARRAY``, ``RF`` and ``MACS`` at zero. ``MACS`` after the six
       aborts in the 726-cycle compute window read 87,360, 195,200, 300,928,
       403,328, 516,288 and 589,824 against 196,608 per vertical pass, so the
       aborts fell in all three passes and the last after the array had
       finished.
   * - ``top_reset_states``
     - The abort waited with one read held, and the cut APB write left
       ``IRQ_ENABLE`` at zero.
   * - ``top_rready_low``
     - Ten group loads of B were held, B's first failing beat came one cycle
       before A's first failing response, and ``RREADY`` and ``BREADY`` were
       each low for three cycles with a response waiting.
   * - ``top_err_alone``
     - In all ten rounds no tensor write was outstanding at a read error and
       only the failing burst at a write error, and no byte of the failing
       output spans was written. A probe copy without ``BARRIER`` and without
       the one-write memory failed that check in five rounds (2 to 16 writes
       outstanding).
   * - ``top_err_overlap``
     - 2 and 17 tensor writes were outstanding at the fetch errors. The record
       responses were held for 5,050 and 5,021 cycles, the third layer
       presented no write until they came, and then wrote 32 and 8 bytes of
       its own output before the block halted.
   * - ``top_fc_activation``
     - The clamps moved 243 of 360, 134 of 318, 516 of 720, 61 of 144 and 65
       of 120 outputs. A probe copy with no clamp on the first layer failed.

The counters of a layer that fails with an AXI error or is aborted depend on
timing and are not compared, apart from the ``DRAM_RD`` and ``DRAM_WR``
checks of ``top_abort_phases``.

Coverage
--------

``make coverage`` builds every Verilator unit test of ``dv/*/test.mk`` and
the top-level subset ``COV_TOP_TESTS`` in ``build/cov`` with
``--coverage-line`` and ``--coverage-user``, and runs them with the plusargs
and seeds of ``make test``. ``scripts/coverage_report.py`` merges their data
files and prints the figures of every folder of ``rtl``, the covergroup bins
and the misses (also in ``build/cov/report/missed.txt``). The target fails
when a run fails or leaves no data file, and on any data line it cannot
parse, but not on coverage below the aim.

A line is a source line with at least one Verilator line point, covered when
one of them was hit. A branch is one arm of an ``if``, ``else if``, ``else``
or ``case`` item, including the implicit ``else``, and copies of an arm in
generate loops and instances count once. Unit and top-level runs add to the
same figures. The aim is 95% of lines and 90% of branches in every folder.

The top-level subset is every test of ``dv/top/err.mk``, the layer,
register, reset, illegal-descriptor, cross and receptive-field tests,
``top_dma_unaligned``, ``top_fc_activation``, ``top_fc_bw`` and
``top_random_s1``. Left out, to keep the instrumented runs short, are
``top_conv_one``, ``top_conv_large``, ``top_fc_wide``, ``top_fc_b2b``,
``top_random_s2``, ``top_enable_pause``, ``top_net_layers``,
``top_soak_random``, the other performance runs and the reduced build. Known
failures are filtered out, so ``pe_straddle`` does not run.

Toggle coverage would instrument every register of the 256 PEs, so the
coverage module puts a rise and a fall cover point on every bit of every
``bz_top`` port instead. Verilator 5.052 folds the points of a generate loop
into one, so the data only tells whether some bit of a port rose and some
bit fell.

Code coverage
~~~~~~~~~~~~~

The figures come from one complete call of ``make coverage COV_VL_JOBS=2
COV_RUN_JOBS=3`` on commit ``a1ee542``, which has the abort cut in
``bz_cmd`` and ``bz_dma``, the fetch address queue of ``bz_cmd``, the
``BUSY`` of a ``RESUME`` that starts a fetch and the registered idle of
``bz_arr``. It ran the 76 Verilator unit tests and the 57
top-level tests of ``COV_TOP_TESTS``, every run passed, the report parsed
all 133 data files, and the call passed.

=================  =========================  ========================
Folder             Lines                      Branches
=================  =========================  ========================
``rtl/arr``        42 of 57 (73.7%)           10 of 10 (100.0%)
``rtl/cmd``        749 of 752 (99.6%)         313 of 316 (99.1%)
``rtl/csr``        201 of 201 (100.0%)        57 of 57 (100.0%)
``rtl/dma``        563 of 563 (100.0%)        204 of 204 (100.0%)
``rtl/feed``       401 of 401 (100.0%)        116 of 116 (100.0%)
``rtl/glb``        127 of 129 (98.4%)         30 of 30 (100.0%)
``rtl/lib``        125 of 125 (100.0%)        44 of 44 (100.0%)
``rtl/noc``        282 of 285 (98.9%)         81 of 85 (95.3%)
``rtl/pe``         323 of 323 (100.0%)        97 of 97 (100.0%)
``rtl/ppu``        862 of 862 (100.0%)        250 of 250 (100.0%)
``rtl/ram``        15 of 16 (93.8%)           8 of 9 (88.9%)
``rtl/seq``        833 of 843 (98.8%)         338 of 350 (96.6%)
all of ``rtl``     4523 of 4557 (99.3%)       1548 of 1568 (98.7%)
=================  =========================  ========================

``rtl/pkg`` and ``rtl/top`` hold no procedural code and carry no line point.
The run missed the same 34 lines and 20 branches as the one before it on
commit ``bcf2e59``, and no miss is new. The files changed since then
(``bz_arr.sv``, ``bz_cmd.sv``, ``bz_cmd_fetch.sv``, ``bz_dma.sv`` and the
SECDED encoder and decoder) have no miss. Every miss is listed below with
its reason.

.. list-table::
   :header-rows: 1

   * - Place
     - Reason
   * - ``rtl/arr/bz_arr_count.sv`` lines 16 to 20, 22, 25 to 32 and 34
     - The bodies of ``level_size`` and ``level_count``, constant functions
       that size the adder tree. Verilator evaluates them during
       elaboration, so their points never count. Every line that runs in
       simulation is covered.
   * - ``rtl/ram/model/fakeregfile_64x64.sv`` line 34 and the ``if`` arm at
       line 30
     - Unreachable through the wrapper. They scramble a read of the word
       being written in the same cycle, which ``bz_ram_rf_64x64`` asserts
       never happens, and the assertion is on in every run.
   * - ``rtl/cmd/bz_cmd_check.sv`` line 304 (``default`` of the result
       write)
     - Unreachable. The arithmetic unit is started only in the arithmetic
       states, and the state moves on when it finishes.
   * - ``rtl/cmd/bz_cmd_check.sv`` line 537, ``rtl/cmd/bz_cmd_record.sv``
       line 66, ``rtl/seq/bz_seq.sv`` line 193, ``rtl/seq/bz_seq_load.sv``
       line 257, ``rtl/seq/bz_seq_pass.sv`` line 215,
       ``rtl/seq/bz_seq_walk.sv`` line 181 (``default`` of a state case)
     - Unreachable. The state register is reset to its idle state and only
       ever loaded with named states.
   * - ``rtl/glb/bz_glb.sv`` lines 31 and 32 (``ordered_pair``)
     - Unreachable at run time. The function is called only in generate
       conditions.
   * - ``rtl/seq/bz_seq_tile.sv`` lines 62 to 65 (``times_u``) and
       ``rtl/noc/bz_noc.sv`` lines 206 to 209 (``stride_phase``)
     - Executed but not counted. The arms cover strides 2, 3 and 4 and the
       ``default`` stride 1, which runs in every stride-1 layer
       (``tb_bz_seq`` draws ``U`` from 1 to 4 and checks the rows that rest
       on ``times_u``). Verilator 5.052 drops the counter of a ``case`` arm
       that ends in ``return``. The generated C++ of both benches registers
       these points and never increments them, and a small probe got
       increments only in a function that assigns a variable in each arm.
       The RTL is not changed for coverage.
   * - ``rtl/seq/bz_seq_load.sv`` implicit ``else`` of the ``if`` at line
       233
     - Unreachable given a premise that is argued and asserted but not
       proved. The arm waits when the parameter load is not accepted in the
       first cycle of ``LD_PARAM``, which ``make formal-seq-param`` proves
       never happens when no load is offered at the layer start (formal
       proofs note, "Sequencer"). A layer is accepted only after the last
       store of the previous one, which waits for the PPU, the feeder's
       commands and so every load. ``tb_bz_seq`` asserts the premise
       (``a_loads_taken_at_accept``).
   * - ``rtl/seq/bz_seq_pass.sv`` line 264 (``if`` arm at 263)
     - Unreachable for a legal layer. The pass steps to a further width tile
       only while ``tile_w`` is below ``F``, but rule 5 (``FOLD``) sets
       ``tile_w = F`` for convolutions, and ``FC`` has ``F = 1``.
   * - ``rtl/seq/bz_seq_pass.sv`` implicit ``else`` of the ``if`` at line
       210
     - Unreachable, proved by ``make formal-seq-mark``. A mark finds at most
       three marks queued, which ``make formal-seq-mark_reach`` shows
       reached, and ``tb_bz_seq`` asserts ``a_mark_never_waits``.
   * - ``rtl/seq/bz_seq_ring.sv`` line 86 (``if`` arm at 85)
     - Unreachable for a legal layer. A ring of 32 slots is the whole buffer
       of 32 banks, and an ``FC`` layer also needs regions that rule 8
       (``OVERLAP``) keeps apart from the ring.

No file with a miss has changed since commit ``bcf2e59``. The reasons for
``times_u``, ``stride_phase``, the parameter load and the mark wait were
worked out on that RTL. The other reasons were written for an earlier RTL
with the same misses, and on the present RTL we checked only that each line
is the construct its reason names.

Functional coverage
~~~~~~~~~~~~~~~~~~~

``dv/top/bz_tb_top_cov.sv`` is bound into ``tb_bz_top`` in the coverage
build only and looks at nothing but the ports. It keeps every descriptor
fetched with ``OKAY`` beats and the ring and record bases written over APB.
When a record is written with status ``OK``, the layer of its slot is
sampled. The groups are:

* ``cg_conv``: weight width, stride, kernel class (2 to 3, 4 to 7, 8 to 11)
  and padding class (none, below the stride, at or above it) of ``CONV``
  layers above 1x1, crossed. ``cg_pointwise`` crosses weight width and
  stride of 1x1 layers, and ``cg_depthwise`` stride, kernel class (1
  included) and padding of ``DWCONV`` layers.
* ``cg_fc`` and ``cg_pool``: weight width of ``FC`` layers, single or
  batched, and kind, window and stride of pooled layers.
* ``cg_layer``: per layer kind, the residual add, the activation read from
  the clamp (none, ReLU, ReLU6 at 0 to 96, any other), channel counts that
  are not a multiple of four, and the folding worked out from the descriptor
  (several vertical or horizontal passes crossed with the kind, a pass over
  two output-channel blocks, several row tiles, several ``FC`` width tiles,
  ``WSTREAM``, a depthwise pass over several channel groups).
* ``cg_error``: access kind crossed with the response and with whether other
  tensor writes were outstanding at the first error response. A tensor
  error is taken from the failing record and put in the region whose base is
  the highest at or below its address. An error record that matches no error
  response fails the report.
* ``cg_stop``: aborts and resets by the oldest transfer outstanding (record
  write, store, load, fetch), or compute or idle with nothing outstanding,
  and whether another APB access was in progress.
* ``cg_illegal``: the detail of every ``ILLEGAL`` record.
* ``cg_ring_wrap``: a layer whose predecessor in ring order sits at the same
  or a later slot, crossed by a dependence on that layer's output and by
  ``BARRIER``, with whether a ``FENCE`` lay between them.
* ``cg_read_latency``, ``cg_backpressure`` (a valid held without ready on
  each channel) and ``cg_outstanding`` (read bursts in flight).

The module pairs the n-th W burst with the n-th AW, and a record for a slot
whose descriptor was never fetched fails the run. At the end of a run it
prints the number of layers it sampled and of unmatched error records, and
the report fails when either line is missing, the second is not zero, or for
the tests of ``COV_LAYER_TESTS`` the sampled count differs from the count the
test prints. In the complete run no error record went unmatched, and the
counts were:

========================  ===================  ===========================
Test                      Sampled by module    Printed by the test
========================  ===================  ===========================
``top_conv_shapes``       20                   20
``top_conv_strided``      24                   24
``top_conv_pointwise``    22                   22
``top_conv_w4``           23                   23
``top_residual``          21                   21
``top_fc_shapes``         20                   20
``top_conv_crosses``      70                   70
``top_dwconv_crosses``    35                   35
``top_random_s1``         27                   27 (not compared)
``top_dwconv``            24                   22 and two directed layers
``top_conv_pool``         22                   21 and one directed layer
========================  ===================  ===========================

The complete run on commit ``a1ee542`` hit 316 of the 341 bins of all
coverpoints and crosses.

=====================  ==================================================
Group                  Bins hit
=====================  ==================================================
``cg_backpressure``    channel 5 of 5
``cg_conv``            kernel 3 of 3, pad 3 of 3, stride 4 of 4, weight 2
                       of 2, cross 62 of 72
``cg_depthwise``       kernel 4 of 4, pad 3 of 3, stride 4 of 4, cross 35
                       of 48
``cg_error``           access 7 of 7, response 2 of 2, writes 2 of 2, cross
                       26 of 28
``cg_fc``              batched 2 of 2, weight 2 of 2, cross 4 of 4
``cg_illegal``         rule 8 of 8
``cg_layer``           every coverpoint (20 bins) and cross (50 bins)
``cg_outstanding``     reads 3 of 3
``cg_pointwise``       stride 4 of 4, weight 2 of 2, cross 8 of 8
``cg_pool``            kind 2 of 2, stride 2 of 2, window 2 of 2, cross 8
                       of 8
``cg_read_latency``    latency 5 of 5
``cg_ring_wrap``       barrier 2 of 2, dependent 2 of 2, fence 2 of 2, cross
                       4 of 4
``cg_stop``            APB 2 of 2, cause 2 of 2, phase 6 of 6, cross 12 of
                       12
port toggles           34 of 48 ports, not among the 341 bins
=====================  ==================================================

The ReLU6 and clip bins of ``FC`` layers are hit by ``top_fc_activation``
alone, and the ``R`` and ``B`` backpressure bins by ``top_rready_low`` alone.

``top_err_alone`` and ``top_err_overlap`` were written for eleven of the
13 ``cg_error`` crosses that the run on commit ``bcf2e59`` missed, and this
is the first complete run with them. Only ``top_err_alone`` hit ``ifmap``,
``param``, ``residual`` and ``weight`` with either response and ``ofmap``
with ``decerr``, each with no write outstanding (``_x_none``).
``top_err_overlap`` hit ``descriptor`` with either response while writes
were outstanding (``_x_busy``), and so did ``top_abort_fetch_error``.

The 25 bins left are the same as in the earlier runs, and no miss is new.

* Unreachable, because pads must be smaller than the kernel, so a 1x1
  kernel has none: ``cg_depthwise.x_layer.u1_x_k1_x_above``,
  ``u2_x_k1_x_above``, ``u2_x_k1_x_below``, ``u3_x_k1_x_above``,
  ``u3_x_k1_x_below``, ``u4_x_k1_x_above`` and ``u4_x_k1_x_below``.
* Unreachable for the same reason, because with a kernel of at most 3 no pad
  reaches a stride of 3 or 4: ``cg_conv.x_layer.int8_x_u3_x_k2_3_x_above``,
  ``int8_x_u4_x_k2_3_x_above``, ``w4_x_u3_x_k2_3_x_above`` and
  ``w4_x_u4_x_k2_3_x_above``, and ``cg_depthwise.x_layer.u3_x_k2_3_x_above``
  and ``u4_x_k2_3_x_above``.
* Unreachable, because with a stride of 1 no pad lies below the stride:
  ``cg_conv.x_layer.int8_x_u1_x_k2_3_x_below``, ``int8_x_u1_x_k4_7_x_below``,
  ``int8_x_u1_x_k8_11_x_below``, ``w4_x_u1_x_k2_3_x_below``,
  ``w4_x_u1_x_k4_7_x_below`` and ``w4_x_u1_x_k8_11_x_below``, and
  ``cg_depthwise.x_layer.u1_x_k1_x_below``, ``u1_x_k2_3_x_below``,
  ``u1_x_k4_7_x_below`` and ``u1_x_k8_11_x_below``.
* Unreachable, because a record is written once every write of its layer and
  the earlier layers is acknowledged, and a later layer's first write waits
  for every earlier write ("Command processing"), which we read as including
  records and which the block follows. In ``top_err_overlap`` the third
  layer presented no write while the record response was held:
  ``cg_error.x_error.record_x_decerr_x_busy`` and
  ``record_x_slverr_x_busy``.
* Ports constant by "AXI usage" (INCR, 32-byte size, zero ``LOCK``,
  ``CACHE``, ``PROT`` and ``QOS``, write ID 0), with no rising or no falling
  bit: ``arburst``, ``arcache``, ``arlock``, ``arprot``, ``arqos``,
  ``arsize``, ``awburst``, ``awcache``, ``awid``, ``awlock``, ``awprot``,
  ``awqos``, ``awsize`` and ``bid``.

Further seeds
-------------

``make regress SEEDS=<n>`` runs every seeded unit and top-level test on seeds
1001 to 1000 + n (``REGRESS_FIRST`` moves the start) and lists the failed
runs with their seeds. ``REGRESS_SET=unit`` or ``top`` narrows it to one side.
The seed goes to ``+seed`` and ``+verilator+seed`` ahead of the test's own
plusargs, so that it replaces a fixed seed. Known failures run and are
tagged. The five performance tests are left out, and so are
``dma_random_s2``, ``feed_random_s7`` and ``ppu_random_s5``, which differ
from another test only in their seed. A failing run is repeated with
``make regress REGRESS_TESTS=<test> REGRESS_FIRST=<seed> SEEDS=1``.

``make regress REGRESS_SET=unit SEEDS=20`` made 1,500 runs of 75 unit tests
on an earlier RTL (commit ``9ed26a6``, before the last changes to ``bz_dma``,
``bz_seq`` and ``bz_ppu``). 46 failed, 20 of them the known ``pe_straddle``
and the other 26 on faults of the benches, since fixed. Every other unit test
passed on all 20 seeds.

.. list-table::
   :header-rows: 1

   * - Tests and failing seeds
     - Fault of the bench and rerun
   * - ``arr_count_16``, ``arr_count_idle`` (1001, 1010, 1014, 1019)
     - The latency was found from a chance match of a sum. Every sum is now
       checked at the latency the network on chip note states, and the four seeds pass.
   * - ``dma_random_s1``, ``dma_random_s2`` (1002)
     - "3 error reports, expected 2" in the two-layer phase. The second
       store of the failing layer is now placed apart from the first (DMA
       note), and ``dma_random_s1``, ``dma_random_s3`` and ``dma_small_s1``
       pass on seeds 1001 to 1010.
   * - ``formal_glb_sim`` (ten seeds)
     - Too few ordered pairs, a check on the amount of stimulus. The run is
       now 80,000 cycles, and seeds 1001 to 1020 pass.
   * - ``pe_fc_head`` (1001, 1015, 1020), ``pe_rate`` (1013)
     - A random hold of ``i_ps_ready`` ran on into a rate list. Rate lists
       now cancel the hold and fail if the ready is low, and the nine PE
       tests other than ``pe_straddle`` pass on seeds 1001 to 1020 (180 runs
       on the present bench).
   * - ``seq_wstream_small`` (1010, 1019)
     - No streamed pass was kept whole from an unaligned base. Every third
       streamed layer now is, and the 16 sequencer tests pass on seeds 1001
       to 1020 (320 runs).

We made 1,140 runs of the 57 seeded top-level tests of that time on seeds
1001 to 1020, on the RTL of this release (commit ``7ba69f0``) in a clean
clone, with ``BZ_TIMEOUT=2400`` and the runs named longest first, which
``make regress REGRESS_SET=top SEEDS=20 -j3`` now does by itself (checked
with ``make -n``, not with a full run). The longest run took 442 seconds.
``top_rready_low`` then had a stimulus that never lowered ``RREADY`` with a
beat waiting, and was a known failure.

=========================================  =====  =====  ==========
Tests                                      Tests  Runs   Failed
=========================================  =====  =====  ==========
``test.mk``, full build                    33     660    0
``test.mk``, reduced build                 3      60     0
``err.mk`` except ``top_rready_low``       20     400    0
``top_rready_low``, earlier stimulus       1      20     20 (known)
=========================================  =====  =====  ==========

Every test other than ``top_regs`` wrote a different log on at least 19 of
its 20 seeds. Two benches changed after that run and three tests were added,
and these were run on seeds 1001 to 1020 on their own:

* ``top_regs`` with its seeded writes passed with 20 different checksums
  (``make regress REGRESS_TESTS=top_regs SEEDS=20``).
* ``top_rready_low`` with its present stimulus, ``top_fc_activation``,
  ``top_err_alone`` and ``top_err_overlap`` passed in all 80 runs of
  ``make -j3 regress REGRESS_TESTS="top_rready_low top_err_alone
  top_err_overlap top_fc_activation" SEEDS=20``. On every seed
  ``top_rready_low`` held ``RREADY`` and ``BREADY`` low for three cycles
  each with a response waiting, ``top_err_alone`` had no write outstanding
  at its 160 read errors and only the failing burst at its 40 write errors,
  ``top_err_overlap`` had 2 to 17 writes outstanding at its fetch errors,
  and every ``top_fc_activation`` layer had at least 26 outputs below and 15
  above its bounds before the clamp.

The testbench files shared by the other 55 tests (memory model, environment
and error environment) also changed after the 1,140-run call, to add these
tests, and those tests were not run on further seeds again.

On the present RTL and testbench of the release (before the soak tests were
added), ``make regress REGRESS_SET=top`` on seeds 3001 to 3003 made 180 runs
of 60 tests with no failure. ``top_random_s1`` ran on seeds 4001 to 4035
(1,113 layers) and failed once, on seed 4005, on the slow layer that
``top_conv_ce2_s7`` reduces. ``top_random_small_s1`` passed on seeds 4001 to
4004 and 4006 to 4035 (5,468 layers), ``top_soak_random`` on seeds 1 and
5001 to 5008, and ``top_enable_pause`` on seeds 1 and 5001 to 5005.


The runs above predate the abort cut in ``bz_cmd`` and ``bz_dma``, the fetch
address queue of ``bz_cmd``, the ``BUSY`` of a ``RESUME`` that starts a fetch
and the registered idle of ``bz_arr``. On commit ``a1ee542``, which has them,
``make -j3 regress REGRESS_SET=top SEEDS=1 BZ_TIMEOUT=2400`` made 68 runs of
the 68 seeded top-level tests on seed 1001 in 8 minutes. Every run passed
except the known failure ``top_conv_ce2_s7``, which stopped as it does in
``make test``, with no AXI beat for 200,000 cycles. The longest run,
``top_fc_wide``, took 176 seconds. The same command on the RTL of this
release, with the registered flush of ``bz_arr`` and the row stage's output
register, made 71 runs of the 71 seeded top-level tests on seed 1001 in
about 11 minutes, and again every run passed except ``top_conv_ce2_s7``.
Seeds 1002 and up and the unit tests have not been run on this RTL.

The woven tests were run on the RTL of commit ``4687bb3``, whose row stage
offers configurations, halves and beats to its PEs from registers with one
flag per PE. ``make regress-runs REGRESS_LIST="top_conv_woven
top_conv_woven_small" SEEDS=5`` passed all ten runs, and seed 1 of each
passed in ``make test``. On the full build the slowest of the ten layers of
a run took 5,033 to 32,034 cycles, and no layer hung. On an earlier commit
of the same row stage the reduced build with ``+max_window=12 +layers=60``
on seed 7, which adds ``ce`` 2 in word order at ``S ce`` of 12, passed as
well. Word order with ``ce`` 2 at ``S ce`` of 12 has not been run on the
full build.
