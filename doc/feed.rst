Feeder
======

``bz_feed`` turns the sequencer's filter and ifmap pass commands into the two
NoC streams. Each stream has its own generator, its own GLB read port and its
own return path, and the two never wait on each other. The port list is the
``bz_feed`` table in ``microarchitecture.rst``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bz_feed``
     - wiring of the two streams, ``o_idle``
   * - ``bz_feed_filter``
     - command queue and word sequence of the filter stream
   * - ``bz_feed_ifmap``
     - command queue, interval offsets and word sequence of the ifmap stream
   * - ``bz_feed_pipe``
     - read-latency delay line, output queue and credits, shared by both streams

A generator issues one item per cycle. An item is a configuration word, a
marker, a zero word or a GLB read. Every item enters a delay line of exactly
``GLB_RD_LATENCY`` stages, whether it reads or not, so immediate words stay in
order with the reads around them and no reorder buffer is needed. At the end of
the delay line the read data or the immediate word is pushed into an output
queue that drives the NoC port. The queue has 8 entries on the filter stream
and 12 on the ifmap stream.

The GLB returns data with no backpressure, so we reserve a queue entry when an
item is issued. The credit counter holds the number of entries reserved
between issue and pop, and an item is issued only while enough are free. An
item holds its credit for five cycles with an always-ready NoC, so eight
entries sustain one word per cycle and leave room for short NoC stalls. In
block order (below) the first read of a block holds its credit until the
block's last read returns, up to ``ce + 4`` cycles, which is why the ifmap
queue has 12 entries.

Each generator reads its command directly from a two-entry register slice
(``bz_skid``), whose head sits in a fixed register, so no read multiplexer lies
between the command and the sequence logic. The head is popped by the last
item of the pass, so the next command's first configuration word issues in the
following cycle and passes run back to back.

Filter stream
-------------

For each command we send the ``NOC_CFG`` word with ``bz_filter_cfg_t`` in its
low bits, a ``NOC_MARK`` word, then the weight words. The loops are word ``k``
outermost, then block ``b`` from 0 to ``blocks - 1``, then array row ``i``, so
consecutive words go to different rows. Word ``(k, b, i)`` is read at ``addr +
b * block_stride + i * words + k`` and tagged ``row_tag = i``, ``col_tag =
mb_lo + b``. We keep the base of the current block and the read address in
registers. The address steps by ``words`` per row, a new block adds
``block_stride`` to the block base, and a new word restarts from ``addr + k``.

Ifmap stream
------------

For each command we send ``CFG_PASS``, ``CFG_ROWS``, ``CFG_COLS_LO`` and
``CFG_COLS_HI`` as ``NOC_CFG`` words, a ``NOC_MARK`` word, then the rows in
position-block order:

* word ``k`` from 0 to ``words - 1``, outermost;
* pair ``g`` from ``g_lo`` to ``g_hi``;
* interval 0, then interval 1, skipping an interval with ``h_hi < h_lo``;
* padded row ``h`` through the interval.

A row ``h`` outside ``[h_data_lo, h_data_hi]``, or a word past the stored
row, is sent as a zero word without a GLB read. Data words carry ``row_tag =
g`` and ``col_row = h``. ``col_grp`` is ``g`` in depthwise mode, because the
row stage matches the depthwise job's channel group there, and zero otherwise.
Configuration words and markers carry zero tags.

The read address is ``base + ((g - g_lo) ce + c) group_pitch + (h - h_first)
pitch + kw`` for woven group ``c`` (``ce`` taken as 1 when nothing is woven).
It is kept as four registers that are only stepped by adders:

* the pair base, stepped by ``ce`` times ``group_pitch`` per pair when groups
  are woven (else by ``group_pitch``) and reloaded from ``base`` per word;
* the row offset, stepped by ``pitch`` per row and reloaded from the start
  offset of the interval;
* the group offset ``c * group_pitch``, stepped per read of a woven word;
* the stored word ``kw``, which is ``k`` divided by the woven group count.

The two interval start offsets ``(h_lo[n] - h_first) * pitch`` are the only
products. They are formed once per pass by shifted adds over four cycles, one
4-bit digit per cycle, while the four configuration words go out, and the
marker waits until they are ready. They are taken modulo the buffer size like
every other address. The next address is computed from the next counter values
and registered, so the request address leaves a flop.

Woven channel groups
~~~~~~~~~~~~~~~~~~~~

In convolution mode (``interleaved = 0``) with ``ce`` of 2, 4 or 8 the ``ce``
stored groups ``g ce`` to ``g ce + ce - 1`` of pair ``g`` are woven by
position, so entry ``e`` of bus word ``k`` is position ``(8 k + e) / ce`` of
group ``(8 k + e) mod ce``. Stored word ``j`` of the ``ce`` groups therefore
covers exactly bus words ``j ce`` to ``j ce + ce - 1``, which we call a block.

Block order
^^^^^^^^^^^

A woven pass is normally sent in block order. The loops of the ifmap stream
keep their nesting, but the outermost counter runs over blocks instead of bus
words, and each row gets the whole block at once:

* block ``j`` from 0 to ``ceil(words / ce) - 1``, outermost;
* pair, interval and padded row as above;
* ``ce`` issue slots per row, one read of stored word ``j`` of each group.

Read ``c`` scatters its eight positions into the entries ``e`` with ``e mod
ce = c`` of every bus word of the block, in a gather register in the return
path. The last read completes the block. Its first bus word is pushed at
once and the others go to a drain register that pushes one word per cycle.
The last block of a row holds only ``words - j ce`` bus words, but it still
reads every group. A row outside the data range, or a block past the stored
row, runs through the same ``ce`` slots with zero data and no read, so the
drain of one row is always empty before the next row completes.

Each stored word is read once per row of the pass, and the stream sustains
one bus word per issue slot. The block reserves its queue entries with its
last read, and the first item of the next pass that pushes on arrival waits
until the drain is empty, which costs at most ``ce - 1`` cycles per pass.

Block order changes what the array sees. A PE now takes all ``8 ce`` entries
of a block before the PE below it in the same column gets any of them, where
in word order the lead is one bus word. To accept the last half of the block
the PE must have used all but 12 entries, which means running up to ``S + 7
- 16 / ce`` pixels ahead of the PE below (at ``U = 1``). Their ``p4`` chain
words each wait in its psum scratchpad, or in the psum scratchpad of the
lower PE when the lower row comes first, and the scratchpad holds 16 words.
We therefore use block order only when

``p4 (S + 7 - 16 / ce) <= 16``

and keep word order otherwise. The feeder evaluates the rule while the
configuration words go out and registers it with the interval offsets. For
``ce = 2`` it always holds with INT8 weights, because the weight block limits
``p4 S`` to 16. With ``ce = 4`` it becomes ``p4 (S + 3) <= 16``, which keeps
pointwise layers at any ``p4``, and with ``ce = 8`` it rules out ``p4`` of 3
and 4.

Word order
^^^^^^^^^^

In word order bus word ``k`` holds ``8 / ce`` consecutive positions, which lie
in stored word ``k / ce`` of every group, starting at entry ``(k mod ce) 8 /
ce``. We read that stored word of each group back to back, each read fills
its ``8 / ce`` entries of a gather register, and the last read pushes the
word. Keeping the rest of each stored word for the next bus word would need a
buffer word per row of the pass, so word order reads each stored word ``ce``
times and runs at one bus word per ``ce`` cycles.

GLB reads
^^^^^^^^^

Per sent row inside the data range, with ``words = ceil(npos ce / 8)`` bus
words and ``pitch`` stored words per row:

.. list-table::
   :header-rows: 1

   * - Pass
     - GLB reads per row
   * - ``ce = 1``, depthwise, fully connected
     - ``min(words, pitch)``
   * - woven, block order
     - ``ce min(ceil(npos / 8), pitch)``
   * - woven, word order
     - ``ce min(words, ce pitch)``

With ``interleaved = 1`` (fully connected) the stored row is already in bus
order and is read one word per word. Because ``ce`` is a power of two, the
positions of a bus word never straddle two stored words of a group. An
assertion flags any other ``ce`` in a convolution pass.

Flush and reset
---------------

``i_flush`` acts as a synchronous clear of both streams. It empties the command
queues, the delay lines, the output queues and the credits in one cycle, and
both command ports show ready low while it is high and while ``rst_n`` is low.
The slices raise ready one cycle after reset or flush ends, so a command
offered in the first cycle after reset is taken in the second.
GLB data of reads issued before the flush still arrives and is ignored. A GLB
request that was waiting for a grant is withdrawn by the flush, so ``bz_glb``
must tolerate a request that drops without a handshake in that case. ``o_idle``
is high when both command queues are empty and no item is in the delay lines
or output queues.

Size and timing
---------------

We mapped ``bz_feed`` with Yosys and ABC to the ASAP7 RVT slow-corner
libraries (about 47,600 cells, most of them the command slices, delay lines
and output queues of 256-bit words) and ran OpenROAD global placement,
``repair_design`` and ``repair_timing`` with a 1,876 ps ideal clock. Setup
timing was met with 1.6 ps of slack on the worst path, which runs from the
ifmap command register through the end-of-pass logic to the load enables of
the command slice. The margin is small, and a layout run should check it
again after clock tree synthesis. The unit is above the 40,000-cell budget of
a unit-by-unit layout. These figures predate block order, which adds the
gather and drain registers of a block (about 3,600 flops) and four entries to
the ifmap output queue, and they have not been measured again.

Verification
------------

``tb_bz_feed`` drives random filter and ifmap commands into the unit, with a
behavioural GLB that holds random data, returns reads after exactly three
cycles and refuses a port on random cycles, never more than eight in a row.
The testbench builds the expected word sequence of every command on its own
from the command fields, including tags, zero words, woven entries and the
choice between block and word order, and compares every word taken by a
randomly stalling sink. It also counts the reads on the ifmap port and
compares them, after each phase, with the read table above. Woven commands
draw ``p4`` from 1 to 4 and ``S`` within the scratchpad rules, so both orders
occur.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Contents
   * - ``feed_random``
     - 1
     - 400 random pass pairs, flush in traffic, reset in traffic with a
       command in the first cycle after reset, rate check
   * - ``feed_random_s7``
     - 7
     - the same sequence on another seed

The rate check queues 40 pass pairs with an always-ready GLB and sink. It
requires the filter stream to deliver one word per cycle from its first word
to its last, and the ifmap stream one word per issue slot, where a woven word
in word order takes ``ce`` slots, a row of a block takes ``ce`` slots, and a
pass in block order adds the drain of its last block.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Filter rate
     - Ifmap rate
   * - ``feed_random``
     - pass
     - 10,402 words in 10,402 cycles
     - 2,918 words in 3,075 cycles, 3,075 issue slots
   * - ``feed_random_s7``
     - pass
     - 6,406 words in 6,406 cycles
     - 3,517 words in 5,895 cycles, 5,895 issue slots

Each test also fails if one of its corner cases is never reached: several
blocks in a filter pass, woven words in word order, words sent in block
order, a block shorter than ``ce`` words, fully connected and depthwise rows,
padding rows, words past the stored row and empty intervals. Run a test with
``make test-<name>``.
