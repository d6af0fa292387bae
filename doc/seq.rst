Sequencer
=========

``bz_seq`` takes one checked layer at a time from ``bz_cmd`` and turns it into
the command streams of the datapath: DMA loads and stores, filter and ifmap
pass commands for ``bz_feed``, psum commands for ``bz_noc`` and PPU commands
for ``bz_ppu``. It follows the loop nest and the pair and job order of
"Mapping and passes" in ``interface.rst`` and never looks at tensor data. The
port list is the ``bz_seq`` table in ``microarchitecture.rst``. It runs
``CONV`` and ``DWCONV`` layers with ``RESIDUAL`` or ``POOL``, and ``FC``
layers and batched matrix multiplies with resident or streamed weights
(``WSTREAM``) and ``RESIDUAL``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bz_seq``
     - layer handshake, completion counters, mark and ring-load queues,
       ``o_idle``
   * - ``bz_seq_queue``
     - filter, ifmap, psum and PPU command queues and their release gates
   * - ``bz_seq_pass``
     - loop nest, loop counters, tile buffers, load counts, tile end marks
   * - ``bz_seq_walk``
     - tile walker: tile and product counters, the tile window, the products
       of a tile one after the other, and a two-entry queue of tiles for the
       pass generator
   * - ``bz_seq_build``
     - walk over the array index that builds a pass, row intervals, ring
       position, the commands of the pass
   * - ``bz_seq_load``
     - load sequence, tile buffer reuse, stores, a register slice from which
       the load command leaves
   * - ``bz_seq_tile``
     - convolution rows, pooled rows and stored ifmap rows of one tile, seven
       pipeline stages
   * - ``bz_seq_mul``
     - shift-add multiplier for the products of a tile
   * - ``bz_seq_ring``
     - slot ring of streamed weights: full flags, free slots, loads in
       flight

A layer arrives with the quantities that the legality check derived from it
(``bz_layer_derived_t``). One cycle after acceptance the pass generator and
the load unit start together. They share the tile walker ("Tiles") and
otherwise run independently, and the layer ends when its last store command
is accepted. ``o_layer_ready`` rises in the next
cycle, so the next layer's loads overlap the store of the previous one.

Storage is sized for the build. The pass builder keeps row and column
configurations for ``ARRAY_ROWS`` and ``ARRAY_COLS`` only and leaves the
other rows and columns of every command zero, so synthesis removes their
flops in the builder and in the queues behind it. The slot ring has
``GLB_BANKS`` slots. A PPU queue entry keeps the pass or the pooling half of
the command, whichever its kind names. The load unit takes the DRAM bases of
the tensors as the layer is accepted, so the layer register keeps none of
them. The reduced build (4x4 array, 4 banks) of ``bz_seq`` is 38,960 cells
with a worst slack of +393.8 ps in ``make synth BZ_DESIGN=bz_seq
BZ_SIZE=small``.

Derived quantities
------------------

``bz_cmd_check`` forms these with its one multiplier and divider while it
checks the descriptor, and they travel with the layer (see the legality
check in ``cmd.rst``). There are no multiply or divide operators on signals
anywhere in the sequencer. Products of a tile are formed by ``bz_seq_mul``
when the tile starts.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Formed by
   * - ``C4``, ``M4``, ``ipitch``, ``opitch``
     - as in ``interface.rst``
     - add and shift
   * - ``G``
     - ``C4 / ce``, 1 for ``DWCONV``
     - divider
   * - ``MB``
     - ``ceil(M4 / p4)``
     - divider
   * - ``P``, ``Bw``
     - ``G R``, ``ceil(p4 S ce / 2)`` (``/ 4`` with 4-bit weights, ``ceil(S
       / 8)`` for ``DWCONV``)
     - multiplier
   * - block stride, pass stride
     - ``P Bw``, ``rows Bw`` words
     - multiplier
   * - vertical passes
     - ``ceil(P / rows)``
     - divider
   * - ``npos``, ifmap words
     - ``(F - 1) U + S``, ``ceil(npos ce / 8)``
     - shift and add
   * - ``crows``, ``Ep``, ``Fp``, ``ppitch``
     - ``tile_h``, or ``(tile_h - 1) pool_stride + pool_window`` with
       ``POOL``, and the pooled shape of ``interface.rst``
     - add and shift, the pooling stride is 1 or 2
   * - ifmap buffer
     - ``C4 min(H, (crows - 1) U + R) ipitch``
     - multiplier
   * - convolution part, output buffer
     - ``M4 crows opitch``, plus ``M4 tile_h ppitch`` with ``POOL``
     - multiplier
   * - double buffering
     - ifmap, output and residual region at least twice their buffer (the
       residual buffer is the convolution part)
     - compare
   * - tile step
     - ``tile_h`` times the output row stride
     - multiplier

Passes
------

The generator walks tiles, horizontal passes, width tiles and vertical passes
with wrapping counters. A pair iterator ``(g, r)`` runs r-minor and restarts
at each horizontal pass. A job iterator ``(e, b)`` runs e-minor. It is saved
at the start of a horizontal pass and restored for each of its vertical
passes. ``CONV`` layers have ``tile_w = F`` and therefore one width tile.

A pass is built by a walk over the array index ``i``, one step per cycle. Step
``i`` takes pair ``i`` into ``rows_cfg`` and job ``i`` into the column
configuration and the filter column blocks. The PPU gets the output word,
row, block base and first group of column 0 only and expands the other
columns itself. The walk stops on the step after which neither a pair nor a job is left. All
addresses are kept as running sums:

* the ifmap pair base steps by ``ce`` times the tile's group pitch per
  channel group pair;
* the weight block base steps by ``P Bw`` per output-channel block, and the
  pass offset by ``rows Bw`` per vertical pass;
* the output address steps by ``opitch`` per output row and by ``p4`` times
  the tile's output group pitch per block.

A pass takes ``max(rows, cols) + 4`` cycles to build, which is 20 cycles for
a full array. Every stream has a two-entry command queue, so the next pass
waits in the queue while the current one computes, and only passes shorter
than that show the pass change.

All four commands of a pass enter their queues in the same cycle, and the PPU
command only for the last vertical pass. The queues then drain independently.

Tiles
~~~~~

``bz_seq_tile`` turns the first row ``p0`` of a tile (``k tile_h``) into its
convolution rows ``e0`` and ``Et``, the padded row ``e0 U``, the stored rows
``y_lo`` to ``y_hi`` and the end flag, in seven stages. Without ``POOL`` the
tile rows are convolution rows. With ``POOL`` they are pooled rows, and the
convolution rows follow "Streamed regions and pooled tiles" in
``interface.rst``, so neighbouring tiles share rows and compute them twice.

The window sits in the tile walker ``bz_seq_walk`` together with the tile,
``p0`` and product counters and one ``bz_seq_mul``. There is one walker for
the layer. The load unit starts it for each tile, as its loads need the
tile's stored rows first, and the walker runs the window and then one
multiplication per step:

#. the group pitch, ``rows_in ipitch``;
#. the DRAM offset of the tile's first stored row, ``y_lo`` times the row
   stride (the batch stride for ``FC``);
#. the output group pitch, ``Et opitch`` (``crows opitch`` with ``POOL``,
   which comes with the layer);
#. the pooled group pitch, ``q ppitch``, zero without ``POOL``.

The load unit reads the rows and the first two products from the walker's
registers until it starts the next tile. The finished tile is also pushed
into a two-entry queue, from which the pass generator takes the same tiles
in the same order. The generator works from the queue head until the tile's
end mark is taken, and forms the pair step, the group pitch times ``ce``, by
a shift. The load unit starts a tile only when the queue has room.

Both sides visit every tile of every product once and in loop-nest order,
so one walk serves them. The load unit is usually ahead. It starts tile
``t + 1`` as soon as the loads of tile ``t`` are issued, before it waits for
a free tile buffer, so the tile is normally in the queue before the
generator needs it and the generator does not wait for the walk at a tile
change. The
generator can also be ahead, when the loads of a tile wait for DMA room, late
weight blocks or ring slots. It then waits at the tile for the load unit,
whose loads the passes of that tile would wait for anyway. The two sides
cannot wait on each other in a loop. The load unit needs the generator only
to free a queue entry, which happens at the end of a tile whose loads have
all been issued, and with ``WSTREAM`` for the ring loads of a tile that the
generator has already taken.

Pooled tiles
~~~~~~~~~~~~

With ``POOL`` every output tile buffer holds the convolution part, ``M4``
groups of ``crows`` rows, followed by the pooled part. The passes write the
convolution part with a group pitch of ``crows opitch`` for every tile, and
after the last pass of the tile the generator pushes one pooling command
into the PPU queue. It reads the ``Et`` convolution rows of the tile and
writes its ``q`` pooled rows with a group pitch of ``q ppitch``, so the store
reads the pooled part as one run of rows. ``top_pad`` is set for tile 0 when
``pool_pad`` is 1. The store of a pooled tile waits for ``i_ppu_pool_done``
of that tile and moves ``4 Fp`` bytes per pooled row to the output address
plus ``k tile_h`` output rows.

Depthwise passes
~~~~~~~~~~~~~~~~

A ``DWCONV`` layer runs through the same walk with ``G = 1``, so the pairs are
the ``R`` filter rows and every row configuration has ``g = 0``. The blocks
are the ``C4`` channel groups. The job iterator also keeps the group's offset
in the tile buffer, stepping by one group pitch per block, and the walk takes
``dg``, ``g_lo``, ``g_hi`` and the ifmap base from the jobs instead of the
pairs. A weight block is ``ceil(S / 8)`` words. The loads, the release
counts and the rest of the walk are shared with ``CONV``, except that the
weights are one load and each channel group gets its own rows (below).

Padded rows of a pass
~~~~~~~~~~~~~~~~~~~~~

The ifmap command names the padded rows to send as at most two intervals. Let
``r_min`` and ``r_max`` be the smallest and largest filter row of the pass,
``e_a`` and ``e_b`` the output rows of its first and last job, ``e0`` and
``Et`` the first row and the row count of the tile.

* If the jobs stay in one block, the interval is ``[e_a U + r_min, e_b U +
  r_max]``.
* If they span three or more blocks, or two blocks with ``e_b + 1 >= e_a``,
  the interval is the whole tile, ``[e0 U + r_min, (e0 + Et - 1) U + r_max]``.
* Otherwise the low interval is ``[e0 U + r_min, e_b U + r_max]`` and the high
  interval ``[e_a U + r_min, (e0 + Et - 1) U + r_max]``. They are merged into
  one when the low interval reaches the row before the high one.

Every row that a PE of the pass reads is sent, no row is sent twice, and the
interval 0 is the lower one. Rows with filter rows between ``r_min`` and
``r_max`` that no pair of the pass uses, and rows between jobs when ``U`` is
larger than ``R``, are sent although no PE takes them. The feeder reads each
sent row of each pair group from ``g_lo`` to ``g_hi``, so the ``GLB`` counter
depends on this rule.

A ``DWCONV`` pass gives each channel group only the rows of its own jobs.
The first group's jobs start at ``e_a``, the last group's end at ``e_b``, and
every group in between holds the whole tile. The command carries this in the
same two intervals with another meaning:

* interval 0 is ``[e_a U + r_min, e_b U + r_max]``;
* interval 1 is the whole tile, ``[e0 U + r_min, (e0 + Et - 1) U + r_max]``;
* group ``g`` starts at ``h_lo[0]`` if it is ``g_lo`` and at ``h_lo[1]``
  otherwise, and ends at ``h_hi[0]`` if it is ``g_hi`` and at ``h_hi[1]``
  otherwise.

A group that is cut between two passes sends the rows that both halves use
in both passes. Before this rule every group of a pass got the rows of the
whole pass, which for a pass over two groups sent most of the tile to each.

Ifmap buffer layout
~~~~~~~~~~~~~~~~~~~

A tile buffer holds the ``C4`` stored groups one after the other, each with
the tile's own stored rows, so the group pitch is the tile's stored rows times
``ipitch``. The first and last tiles, clipped to the image, have fewer rows
than ``min(H, (tile_h - 1) U + R)``. Stored group ``g ce + c`` of pair group
``g`` is at ``base + ((g - g_lo) ce + c) group_pitch``, where ``base`` is the
buffer plus ``g_lo ce`` group pitches.

Command fields
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Field
     - Value
   * - filter
     - ``mb_lo``, ``blocks``
     - first block of the pass, blocks spanned by its jobs
   * - filter
     - ``addr``, ``block_stride``
     - weight base ``+ Bw (mb_lo P + v rows)``, ``P Bw``
   * - ifmap
     - ``pass``
     - ``f = F``, ``npos``, ``rows`` and ``cols`` of the pass, ``head_zero`` for ``v = 0``
   * - ifmap
     - ``npos_ce``, ``u_ce``, ``s_ce``, ``f_p4``
     - the pass products, formed by shifts (``ce`` is a power of two) and
       one small add, so no PE multiplies them
   * - ifmap
     - ``h_first``, ``h_data_lo``, ``h_data_hi``
     - padded rows of the first and last stored row of the tile
   * - psum
     - ``rd_en``, ``rd_base``
     - ``v > 0``, psum buffer ``(v - 1) mod 2``
   * - psum
     - ``wr_en``, ``wr_base``, ``to_ppu``
     - ``v < VP - 1``, psum buffer ``v mod 2``, ``v = VP - 1``
   * - psum
     - ``words``
     - ``F p4``
   * - PPU pass
     - ``out_addr``, ``out_block``
     - output buffer ``+ b p4 gp + (e - e0) opitch`` and ``+ b p4 gp`` for
       the job of column 0
   * - PPU pass
     - ``e_first``, ``rows``, ``group_first``
     - ``e - e0`` and ``b p4`` of column 0, ``Et``
   * - PPU pass
     - ``group_pitch`` (``gp``), ``row_pitch``, ``param_base``
     - ``Et opitch`` (``crows opitch`` with ``POOL``), ``opitch``, parameter
       region base
   * - PPU pass
     - ``residual``, ``res_offset``
     - the flag, residual tile buffer minus output tile buffer
   * - PPU pool
     - ``src_base``, ``src_group_pitch``, ``src_rows``
     - output tile buffer, ``crows opitch``, ``Et``
   * - PPU pool
     - ``dst_base``, ``dst_group_pitch``, ``dst_rows``
     - output tile buffer ``+ M4 crows opitch``, ``q ppitch``, ``q``

Fully connected layers
----------------------

An ``FC`` layer runs through the same generator. A width tile takes the
place of the output-row tile, so ``bz_seq_tile`` is given ``N`` as the image
and the output rows, ``tile_w`` as the tile height and unit stride and
kernel. Its ``e0`` is then the first position of the tile and ``Et`` its
``Nt`` positions. Every block has one job (``E = 1``), and pairs are the
channel group pairs ``g`` (``R = 1``). Around the tile loop sits the product
loop of a batched layer, ``b`` from 0 to ``B1``. Tiles are counted over the
whole layer, so tile buffers alternate across products as they do across
tiles.

The FC commands differ from convolution as follows.

.. list-table::
   :header-rows: 1

   * - Command
     - Field
     - Value
   * - ifmap
     - ``interleaved``, ``base``, ``pitch``
     - 1, ifmap tile buffer, ``ipitch_fc``
   * - ifmap
     - ``pass.f``, ``pass.npos``, ``npos_ce``, ``words``
     - ``Nt``, ``Nt``, ``Nt ce``, ``ceil(Nt ce / 8)``
   * - ifmap
     - ``group_pitch``, ``h_*``, column ``e``
     - zero, interval 1 empty
   * - psum
     - ``words``
     - ``Nt p4``
   * - PPU pass
     - ``out_addr``, ``out_block``
     - output tile buffer ``+ group_first / 8``
   * - PPU pass
     - ``rows``, ``e_first``, ``row_pitch``, ``group_pitch``
     - 1, 0, ``opitch_fc``, 0

An FC layer loads its parameters, then for every product its resident
weights (one load) and for every width tile its ifmap (``Nt`` runs of ``4
C4`` bytes at the batch stride) and residual (``Nt`` runs of ``4 M4``
bytes). Product ``b`` reads its tensors at ``b`` times the matrix strides,
which the load and store units add as running sums when a product ends. The
weights of product ``b + 1`` overwrite those of ``b``, so their load waits
until every tile of the earlier products has been stored. The generator
counts the loads of this order in a running sum, one step per tile, and
gives each command the count it needs. A tile store moves ``Nt`` runs of
``4 M4`` bytes.

Streamed weights
----------------

With ``WSTREAM`` the weights region is a ring of ``S_ring`` slots of 256
words (``ring_slots`` from the legality check). Each pass gets its own load
of its blocks, laid out ``[blocks][rows][Bw]`` from the slot after the
previous pass's last one. The generator forms the pass size from the walk
with adds only (a step that takes a row adds ``c Bw``, one that takes a
column adds ``r Bw``), and with it the pass's slot count and the next
pass's first slot. It pushes the pass's load request into a two-entry
queue together with the pass commands, and the filter command carries the
ring bounds, ``block_stride = rows Bw`` and the pass's first ring word.

The load unit issues, for every width tile, its ifmap, its residual and
then the weight loads of the tile's passes in pass order. A pass's weights
go out in pieces of whole blocks. A piece builder in ``bz_seq_load`` adds
one block per cycle until the piece reaches into a slot past the one it
starts in, or takes the pass's last block, and then issues the piece as one
DMA transfer (``cnt1`` blocks of ``rows Bw`` words). For each piece it
gives the ring three counts, from the piece's start and end word in the
pass (shifts of ``floor`` and ``ceil`` by 256 only):

.. list-table::
   :header-rows: 1

   * - Count
     - Value
     - Use
   * - allocated slots
     - ``ceil(end) - ceil(start)``
     - slots the piece starts to write, taken at issue
   * - filled slots
     - ``floor(end) - floor(start)``, for the last piece ``ceil(end) - floor(start)``
     - slots marked full when the piece lands
   * - counted
     - set on the piece that fills the pass's first slot
     - the completion that the load count sees for the pass

Contiguous blocks (``rows = P``) from a weights address that is not a
multiple of 32 bytes stay one piece, because a cut run would read its shared
beat twice and the DRAM count would change.

The ring (``bz_seq_ring``):

* takes a piece's new slots at issue, only when that many are free. Every
  load of a streaming layer is tracked in an eight-entry queue, so the ring
  knows which completion fills which slots, and the load unit holds a load
  while the queue is full;
* marks slots full in ring order as pieces land;
* frees, one per cycle, every slot of the oldest pass before the slot that
  the feeder reports for the block it reads, never the pass's last one;
* empties the rest of the oldest pass on the feeder's last-read pulse
  (``i_filter_pass_read``).

The load count sees a streamed pass when its first slot is full, so its
filter command is released then. The feeder reads the pass block by block
and holds each read until its slot is full, so the DMA and the feeder work
on the same pass one slot apart. Loads complete in order, so every later
count (the next tile's ifmap and residual) still waits for all pieces before
it. An assertion checks that the pass's first slot is full at release. The
weights are loaded again for every width tile.

Loads and stores
----------------

Loads are issued in the order the passes consume them:

#. the parameters, one load;
#. the weights of the blocks that the first horizontal pass uses (block 0,
   and block 1 when the pass has more jobs than tile 0 has rows), one load per
   block, or all weights in one load for ``DWCONV``;
#. the ifmap of tile 0, one load per stored group, then with ``RESIDUAL``
   its residual rows, one load;
#. the weights of the other blocks, one load per block;
#. the ifmap of each later tile, split into groups as tile 0 is, and its
   residual rows.

A split is only made where every piece starts on a 32-byte DRAM boundary,
because then the pieces read exactly the beats of the unsplit transfer of
"DRAM transfers". The weights are split when their address is aligned, tile 0
when the ifmap address and the group stride are. Otherwise the weights, or
tile 0, are one load. Every load row starts with ``4 pad_left`` zero bytes.

A later tile's groups start ``y_lo`` row strides into each group. The tile
holds fewer rows than the image, so no run continues from one group into
the next, and the pieces again read the beats of the unsplit transfer. With
split tiles the first pass of a tile waits only for its own groups, so it
can start while the DMA still loads the rest of the tile.

Depthwise weights are never split. A depthwise pass over all columns holds
several channel groups, so the second pass of tile 0 already needs a block
past the early ones, and late blocks load only after the whole of tile 0.
The weights of a depthwise layer are a few words per group (48 words for a
3x3 kernel on 64 channels), so one load ahead of tile 0 costs less than
that wait.

``o_load_done`` pulses in order, so the sequencer counts them. Each filter and
ifmap command carries the count it needs, worked out from the list above and
the blocks and stored groups it reads, and waits at the head of its queue
until the count is reached. A PPU command needs the parameters, and with
``RESIDUAL`` the residual rows of its tile. The first pass
therefore starts once its own weight blocks and groups have landed, not the
whole layer. For the 3x3 layer of the conv target with one tile, ``p = 16``
and 16 rows, that is about 900 beats instead of 2,700.

An unsplit load still lands step by step, one ``cnt2`` iteration after the
other: block by block for the weights and group by group for tile 0. The
sequencer counts the ``i_load_part`` pulses of the oldest load that is not
done and clears the count with every ``o_load_done``. A filter command of an
unsplit weight load also carries the steps it needs (its last block plus
one), and so does an ifmap command of an unsplit tile 0 (its last stored
group plus one). Such a command goes as soon as every load before its own is
done and the count has reached its steps, so an unaligned layer starts as
early as an aligned one without reading a shared beat twice. The pulse is
specified for ``bz_dma`` as one per landed step of a load, in order, the last
one at the latest with the load's completion. ``bz_top`` ties the input low
until the DMA drives it, and the sequencer then waits for whole loads as
before.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Reused when
   * - ifmap and residual tile buffers
     - every PPU command of the tile that last held it is done (``i_ppu_done``),
       and the tile is stored
   * - output tile buffer
     - the store of the tile that last held it has read its last word
       (``i_store_read_done``)

With two buffers in a region, tiles alternate between them and the next
tile's load runs during the current tile's passes. With one buffer the load of
tile ``t + 1`` waits for tile ``t``, and the PPU command of tile ``t + 1``
waits for the store of tile ``t``.

A tile is stored once every PPU command up to its end mark is done. The store
moves ``M4`` groups of ``Et`` rows of ``4 F`` bytes from the output buffer to
the output address plus ``e0`` output rows, and the last one of the layer
carries ``last``. A residual tile load moves the same rows from the residual
address into the residual buffer, which has the layout of the output
buffer. Before the first load of a layer the sequencer waits until
every store command it has issued has read its last GLB word.

Flush
-----

``i_flush`` clears the sequencer like a reset: the layer, the generator and
load states, the command queues and every counter. ``o_layer_ready`` is low
while it is high. The command valids do not see ``i_flush``. In the cycle it
rises they still show the queue heads, and a command taken then is dropped
by its receiver, because every receiver flushes in the same cycle. From the
next cycle the queues are empty. The load and store commands leave from
registers and behave the same way. ``o_idle`` is high when no layer is
active, every queue is empty and every issued store has been read and
completed.

``i_flush`` is not registered where it enters, and it still gates
``o_layer_ready``. ``bz_cmd`` withdraws an offered layer only at the end of
the first flush cycle and would count a handshake in that cycle as a
dispatch, while the next layer must be taken in the first cycle after the
flush, so the ready has to follow ``i_flush`` in the same cycle at both
ends.

Depthwise rate
--------------

The layer of the depthwise target (3x3, stride 2, padding 1 on 56x56x64)
takes 9,902 cycles from descriptor fetch to interrupt in ``make
test-top_dw_perf`` (200-cycle read latency, 10% backpressure), 4.5% of peak,
and the R channel carries a beat in 70.7% of them (6,998 beats). The
reference model folds the layer on 3 rows and 15 columns with tiles of 5
rows, so every pass holds exactly three whole channel groups. The passes move
one ifmap word per cycle, which the depthwise targeting of the network on
chip note allows.

Every pass takes 270 cycles, its 264 ifmap words at one per cycle and its
header. The feed needs 7,936 words and 34 headers for the layer, about 8,140
cycles, against 6,998 R beats, so with this folding the R channel can be at
most about 86% busy however well the loads overlap. Each row is 57 positions
in 8 bus words while its DRAM row is 7 beats, and neighbouring tiles share a
row. These feed figures come from one run on seed 1 with a monitor bound
into ``bz_top``, which is not part of the project, on an RTL whose feeder
and mapper are those of this release.

Verification
------------

``tb_bz_seq`` draws random legal ``CONV`` and ``DWCONV`` layers (kernels 1 to
11, strides 1 to 4, padding, channel counts that are not a multiple of four,
INT8 and 4-bit weights, every ``ce`` that passes the scratchpad rule, any
``rows``, ``cols`` and ``tile_h``, ``RESIDUAL`` and ``POOL`` on request,
shuffled regions with single and double buffers, aligned and unaligned
tensors) and runs them back to back. Behavioural responders complete loads,
store reads and stores after random delays in order, report the steps of the
oldest load one at a time with the last one at its completion, take commands
with random ready, pulse ``i_ppu_done`` only after every command of the pass has
been taken and ``i_ppu_pool_done`` only after every earlier PPU command. The
testbench checks:

* every command against its own enumeration of the passes from "Mapping and
  passes", in loop-nest order, with every pair and job of a tile covered
  exactly once;
* that every GLB word a feeder, PPU or store command reads is where a
  completed load, or a landed step of one, or a PPU command of the same tile
  put it, by inverting the
  load's chunk arithmetic, and that no load or PPU command overwrites data
  still in use. This covers the residual word of every output word and the
  convolution rows that a pooling command reads;
* the pooled tile rows, ``top_pad`` and the pooled shape against its own
  derivation from "Streamed regions and pooled tiles";
* the DMA fields against the tensor layouts, the DRAM beats of the loads
  against the transfer list of "DRAM transfers", the GLB handover, the store
  order and the next layer's acceptance within three cycles of the last store.

For ``FC`` layers the same checks follow the FC rows of the specification:
every position a row reads, every output word and residual word of a pass,
the product strides of every load and store, and the rule that a product's
weights replace the previous product's only after its tiles are stored.
With ``WSTREAM`` the testbench plays the feeder. It reads a streamed pass
one block per random step, only once ``o_ring_full`` shows every slot of the
block, reports the block's slot, and sends the last-read pulse after the
last block. It keeps its own ring with the pass that holds each slot and
checks that every piece has the cut described above and lands on slots
that no pass holds, that every word the feeder reads, taken modulo the
ring, was written by a completed load of its own pass, and that the pass's
first slot holds its weights when the filter command is released. The
summary counts pieces, passes kept whole from an unaligned base and slots
freed before their pass ends, and the test fails if a streamed run of ten
or more layers never reaches one of them. Free draws give these cases too
rarely (a pass is kept whole only when it holds every channel group pair, which
the 4x4 array seldom allows), so every third streamed layer is drawn with
``P`` at most the array rows, ``rows`` at least ``P`` and an unaligned weight
base, and the next one, where the array holds a pass of two slots, with an
aligned base and passes whose blocks cross a slot before their last block.
Five one-line faults in the FC and ring
logic (the product stride of the ifmap, the jobs per block, the gate on a
product's weights, the free-slot test and the ring wrap of the pass
position) and two in the load counts were each run on the fixed seed of
``seq_fc`` or ``seq_wstream`` and all failed it.

The concurrent assertions cover the command handshakes, queue bounds, counter
ranges, the pass count against ``ceil(P / rows)``, psum ping-pong parity,
completion counts, the store after the PPU, the ring's slot counts, that a
ring load fills only empty slots and a pass read empties only full ones,
and that a streamed filter command starts on a full slot.
The unit testbench adds that a tile mark never waits and that no load is
offered when a layer is accepted.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
     - Result
   * - ``seq_conv``
     - 80 layers, ready 70%, delays up to 40 cycles. Fails unless some pass
       reads the landed steps of a load before the load completes
     - passes, 2,725 GLB words read on steps
   * - ``seq_conv_busy``
     - 40 layers, ready 30%, delays up to 200 cycles
     - passes
   * - ``seq_rate``
     - 6 layers, always ready, no delays, full rows and columns, at most 20
       cycles per pass on average
     - passes, 13.1 cycles per pass
   * - ``seq_target``
     - the conv target layer twice, 21 passes each
     - passes
   * - ``seq_flush``
     - flush in mid-layer, the next layer offered in the first cycle after
       it
     - passes
   * - ``seq_reset``
     - reset in mid-layer, the next layer offered in the first cycle after
       it
     - passes
   * - ``seq_small``
     - 60 layers on a 4x4 array with 4 banks
     - passes
   * - ``seq_dw``
     - 60 layers, 60% of them ``DWCONV``, the rest ``CONV``. The first two are
       the layer of the depthwise target with tiles of 14 and 7 rows, whose
       passes cover two and three or more channel groups. Every group's rows
       are checked against its own jobs, and the run fails without passes over
       two and over three groups, or without a pass that reads the landed
       steps of a load
     - passes, 1,036 depthwise passes (819 over one group, 171 over two, 46
       over three or more), 623 GLB words read on steps
   * - ``seq_dw_small``
     - 40 layers, 60% ``DWCONV``, on a 4x4 array with 4 banks
     - passes
   * - ``seq_pool``
     - 60 layers, 60% with ``POOL`` (every window, stride, padding and mode
       drawn), 20% ``DWCONV``
     - passes
   * - ``seq_resid``
     - 60 layers, 60% with ``RESIDUAL``, 20% ``DWCONV``
     - passes
   * - ``seq_fc``
     - 60 layers, 70% ``FC`` (a third batched with 2 to 4 products, ``N``
       of 1 in a fifth, any ``C`` and ``M``, 4-bit weights in a quarter),
       30% with ``RESIDUAL``
     - passes
   * - ``seq_fc_small``
     - 40 layers as ``seq_fc`` on a 4x4 array with 4 banks
     - passes
   * - ``seq_wstream``
     - 50 ``FC`` layers, 70% with ``WSTREAM`` on rings from the smallest
       legal size to two slots more, every third streamed layer with its
       passes kept whole and the next with its passes split
     - passes
   * - ``seq_wstream_small``
     - 40 layers as ``seq_wstream`` on a 4x4 array with 4 banks
     - passes
   * - ``seq_ring_d1``
     - the largest pass a ring of three slots takes (two slots, 1024 to 64
       channels, ``p4 = 4``, ``ce = 8``, 16 rows, 2 columns, 20 positions in
       tiles of 8), four times, between convolutions whose regions overlap
       the ring
     - passes

Seeds 1001 to 1020 of every test in the table were run on this RTL, each
seed given ahead of the test's own arguments as ``make regress`` gives it
(``+seed=N +verilator+seed+N``). All 320 runs passed, among them seeds 1010
and 1019 of ``seq_wstream_small``, which had failed the stimulus check of
kept passes before the streamed shapes were drawn in turn. ``make regress``
itself was not run.

Beyond these, 40 seeds of each ``CONV`` mode on the full-size build and 30
seeds on the reduced build were run by hand and passed. To check the
testbench, about twenty one-line faults were put into the RTL by hand during
development, each run on four seeds. Every fault that changes a command or
its release failed at least one of the four runs. The faults that survived
only moved the end of a walk, the choice of early weight blocks or the
merging of two row intervals, which changes timing or sends the same rows in
another split. For ``DWCONV``, ``POOL`` and ``RESIDUAL`` eight one-line
faults (the depthwise group tag and ifmap base, the residual offset, order
and release count, ``top_pad``, the pooled row end and the store's wait for
the pooling command) were each run on the fixed seed of its test and all
failed it.

Limits
------

* A product's resident weights load only after every earlier tile is
  stored, so the next product does not overlap the last tile of the one
  before.
* With ``WSTREAM`` the next tile's ifmap load waits behind the ring loads of
  the current tile, which wait for free slots. The pass generator waits for
  the same point before it takes the next tile from the walker.
* The load unit issues at most one load command every two cycles.
* 4-bit weights only change ``Bw`` and the ``w4`` bit of the pass, and the
  testbench draws them in a quarter of its layers.
* The weights and tile 0 are split into one load per block and per group
  only when every piece starts on a 32-byte DRAM boundary. Otherwise the
  first pass waits for the whole weight load and the whole first tile until
  ``bz_dma`` reports the steps of a load. With a single tile, as in the conv
  target layer, that is the whole ifmap.
* ``bz_ppu`` must neither read parameters nor write output for a group at or
  above ``M4``. The last block of a layer whose ``M4`` is not a multiple of
  ``p4`` names such groups, and their words would fall past the output tile
  buffer.
