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
     - command slice and word sequence of the filter stream
   * - ``bz_feed_ifmap``
     - command slice, interval offsets and word sequence of the ifmap stream
   * - ``bz_feed_pipe``
     - order queue, return queue, gather and block registers, output queue and
       credits, one instance per stream

A generator issues one item per cycle. An item is a configuration word, a
marker, a zero word or a GLB read. Every item enters an order queue of 8
entries, in issue order, and leaves it at the head: a read together with its
GLB data, any other item at once. The GLB
returns the reads of one port in order, one per cycle at most, but after a
delay that depends on the bank traffic. A return that finds its read at the
head is used in the same cycle. One that arrives while a zero word or marker
still waits ahead of its read goes into a return queue, which never holds
more returns than the order queue holds reads. The output queue drives the
NoC port and has 16 entries on the filter stream and 24 on the ifmap
stream.

We reserve an output queue entry when an item is issued, because the GLB
data cannot be held back. The credit counter holds the number of entries
reserved between issue and pop, and an item is issued only while enough are
free and the order queue has room.

Both streams have a return queue, so their header words and marker enter
the order queue behind the last items of the previous pass and take their
data from the command register when they reach the head. The next pass
therefore starts without waiting for the return path. On the filter stream
this used to cost one GLB read latency at every pass change, because its
header went straight into the output queue and had to wait until the order
queue was empty.

The order, return and output queues are ``bz_fifo_rf`` instances that keep
their entries in ``fakeregfile_64x64`` macros behind ``bz_ram_rf_64x64``. Their
head is the macro read port (``FLOP_HEAD = 0``), which is read in every cycle
at the address of the next head, so the queues hold no data in flops. An
entry shows two cycles after its push. The GLB returns no read earlier, so a
read always reaches the head of the order queue before its data arrives. A
return that arrives while older data sits unseen in the return queue waits
behind it.

Each generator holds one command in a one-entry slice (``bz_slice``), so no
read multiplexer lies between the command and the sequence logic. The
slice's ready is a register, and neither ``i_flush`` nor the generator
reaches it combinationally. A slice is emptied by the last item of the pass
once the header word that reads it has left the order queue (the marker on
the ifmap stream, the configuration word on the filter stream). The
generator sees the departure one cycle later, so an ifmap pass whose last
item issues less than three cycles after its marker, or a filter pass of a
single read, waits for it. The slice takes the next command in the cycle
after it is emptied, so every pass change has one idle issue slot.

Filter stream
-------------

For each command we send the ``NOC_CFG`` word with ``bz_filter_cfg_t`` in its
low bits, a ``NOC_MARK`` word, then the weight words. For resident weights the
loops are word ``k`` outermost, then block ``b`` from 0 to ``blocks - 1``,
then array row ``i``, so consecutive words go to different rows. Word ``(k, b, i)`` is read at ``addr +
b * block_stride + i * words + k`` and tagged ``row_tag = i``, ``col_tag =
mb_lo + b``. We keep three addresses in registers: word ``k`` of row 0 (in
block 0, or in the current block of a streamed pass), row 0 of the current
block (at word ``k``, or at word 0 of a streamed pass), and the read address.
The read address steps by ``words`` per row, a new block adds
``block_stride`` to the block address, and a new word adds one to the word
address, so every step is a single add.

Streamed weights (``ring`` set) live in a ring of ``ring_slots`` banks at
``ring_base``, and every address is taken modulo the ring. The sequencer
gives ``addr`` inside the ring and ``block_stride = rows words``. A step is at
most 256 words while the ring holds at least 768, so when a sum reaches the
ring end one subtraction of the ring size brings it back. Without ``ring``
addresses wrap at the top of the buffer as before.

A streamed pass is read block by block: block ``b`` outermost, then word
``k``, then row ``i``. Each block is then a contiguous run of the ring, the
slots of the pass are read in ring order, and every PE still receives its own
words in the same order, because a PE belongs to one block and one row. The
sequencer can therefore hand a pass over as soon as its first slot is full.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_ring_full[s]``
     - slot ``s`` of the ring (counted from ``ring_base``) holds its data.
       The sequencer must keep it set while the feeder may read the slot.
   * - ``o_ring_read_valid``
     - a streamed pass is being read
   * - ``o_ring_read_slot``
     - slot of the first word of the block being read. Every read of the
       pass below this block has been granted.
   * - ``o_filter_pass_read``
     - one-cycle pulse in the cycle after the GLB takes the last read of a
       command, one per command and in command order

A streamed read issues only while the flag of its slot is set. The flag of
the next read address is registered each cycle, so ``i_ring_full`` reaches
no output, and a read that enters a new slot whose flag is already set does
not wait. The sequencer frees the slots below ``o_ring_read_slot`` while the
pass runs and the rest of the pass on ``o_filter_pass_read``, which it
ignores for resident weights. Reads of one port are served in order, so a
DMA write that the sequencer lets into a freed slot cannot overtake the
read.

Ifmap stream
------------

For each command we send ``CFG_PASS``, ``CFG_ROWS``, ``CFG_COLS_LO`` and
``CFG_COLS_HI`` as ``NOC_CFG`` words, a ``NOC_MARK`` word, then the rows in
position-block order:

* word ``k`` from 0 to ``words - 1``, outermost;
* pair ``g`` from ``g_lo`` to ``g_hi``;
* interval 0, then interval 1, skipping an interval with ``h_hi < h_lo``;
* padded row ``h`` through the interval.

A depthwise command gives each group one interval of its own instead (see
"Depthwise passes" in ``seq.rst``). Group ``g`` runs from ``h_lo[0]`` if it
is ``g_lo`` and from ``h_lo[1]`` otherwise, to ``h_hi[0]`` if it is ``g_hi``
and to ``h_hi[1]`` otherwise. The two start offsets serve these starts
unchanged.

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
stored group ``g ce + (8 k + e) mod ce``. Stored word ``j`` of the ``ce`` groups therefore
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
ce = c`` of every bus word of the block. The block is assembled in eight
lane memories of 32-bit entries (one ``fakeregfile_64x64`` each), and entry
``e`` of bus word ``m`` is kept in lane ``(e + m) mod 8`` at address ``m``.
Position ``p`` of read ``c`` belongs to word ``p / (8 / ce)`` and entry ``c +
(p mod (8 / ce)) ce``, and with this placement the eight positions of one
read fall into eight different lanes for ``ce`` of 2, 4 and 8, so every
lane takes one write per read. After the last read the bus words are read
back one per cycle, all lanes at the address of the word, and rotated into
place. Each lane has two halves that take alternate blocks, so the next row
writes while the last one drains.

The last block of a row holds only ``words - j ce`` bus words, but it still
reads every group. A row outside the data range, or a block past the stored
row, runs through the same ``ce`` slots with zero data and no read.

Each stored word is read once per row of the pass, and the stream sustains
one bus word per issue slot. The block reserves its queue entries with its
reads. Its first word reaches the output queue two cycles after its last
read, which the 24 entries of the ifmap output queue cover. An item that
pushes on its own waits at the head of the order queue while words of a
block are still to come, and the header of the next pass waits for them as
well. Rows of a block are ``ce`` items apart at the head, so a new block
never completes before the last one has started its final read.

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
   * - ``ce = 1``, depthwise
     - ``min(words, pitch)``
   * - fully connected
     - ``npos``
   * - woven, block order
     - ``ce min(ceil(npos / 8), pitch)``
   * - woven, word order
     - ``ce min(words, ce pitch)``

Because ``ce`` is a power of two, the positions of a bus word never straddle
two stored words of a group. An assertion flags any other ``ce``.

Fully connected rows
~~~~~~~~~~~~~~~~~~~~

With ``interleaved = 1`` the tile buffer holds positions, ``[tile_w][pitch]``
with ``pitch = ipitch_fc``, and ``g_lo`` to ``g_hi`` are the pairs of the
pass's rows. Row ``g`` gets ``ce`` entries of every one of the ``npos``
positions of the tile, so bus word ``k`` holds positions ``k 8 / ce`` to ``k 8
/ ce + 8 / ce - 1`` and the last word is padded with zero entries. The loops
are:

* bus word ``k`` from 0 to ``words - 1``, outermost;
* pair ``g`` from ``g_lo`` to ``g_hi``;
* position slot ``j`` of the word, up to ``8 / ce`` reads, stopping at the
  last position of the tile.

Read ``(k, g, j)`` goes to word ``base + n pitch + (g ce) / 8`` for position
``n = k 8 / ce + j``, and its entries from ``(g ce) mod 8`` onwards belong to
the pair. Since ``ce`` divides 8 and the pair's entries start on a multiple
of ``ce``, they never straddle two stored words. The return path puts read
``j`` into entries ``j ce`` to ``j ce + ce - 1`` of a gather register and
pushes the word with the last read. The first read of a word clears the
other entries, which pads the last word. Data words carry ``row_tag = g`` and
zero column tags.

The address is again built from registers stepped by adders: the position
offset ``n pitch`` steps by ``pitch`` per read and restarts from the first
position of the word for the next pair, the pair base steps by one word when
the pair's first entry ``(g ce) mod 8`` wraps past 8, and a new bus word adds
``pitch 8 / ce`` to the word's position offset. ``(g_lo ce) / 8`` and
``(g_lo ce) mod 8`` are shifts, registered while the configuration words go
out.

A pass reads exactly ``npos`` words per row. With ``ce = 8`` every read is a
bus word and the stream runs at one word per cycle, and with smaller ``ce``
at one word per ``8 / ce`` cycles.

Flush and reset
---------------

``i_flush`` acts as a synchronous clear of both streams. It empties the command
slices, the order, return and output queues and the credits in one cycle. A
command offered while ``i_flush`` is high is dropped, even when its ready is
high, because the sequencer is flushed in the same cycle. The command readies
are low during reset and in the first cycle after it, and high in the first
cycle after a flush. GLB data of reads issued before the flush, including a read
accepted in the flush cycle, still arrives. Each stream counts the reads
that have not returned, turns that count into a count of stale returns at
the flush and drops that many returns. A GLB request that was waiting for a
grant is withdrawn by the flush, so ``bz_glb`` must tolerate a request that
drops without a handshake in that case. ``o_idle`` is high when both command
slices are empty and no item is in the order or output queues.

Size and timing
---------------

``bz_feed`` has no size parameter, so its reduced netlist is its full one.
Its cells, macros and worst slack from ``make synth`` are in the
implementation note, "Results", and its layout in "Layout results" there.

The unit keeps its queues and block storage in register-file macros. The
order, return and output queues are ``fakeregfile_64x64`` macros read at the
macro read port, so they need no flop heads. The block and drain registers
of block order live in the eight lane memories described under block order,
because as flops (3,840 of them, with their scatter multiplexers) they kept
the unit above the 40,000 cells of a unit-by-unit layout. The filter stream
never gathers, and synthesis does not see that through a macro, so the
filter pipe ties those fields after its order queue.

Most of the remaining flops are the two command slices (the ifmap command
alone is 985 bits, 829 of them configuration words that go out once per
pass) and the gather register of word order and fully connected words. The
macros are poorly filled: the queues use 16 or 24 of the 64 words of each
macro, and the lanes 16 words of 32 bits.

Verification
------------

``tb_bz_feed`` drives random filter and ifmap commands into the unit, with a
behavioural GLB that holds random data and refuses a port on random cycles,
never more than eight in a row. It returns the reads of each port in order,
each 3 to 7 cycles after its handshake (exactly 3 in the rate phases), so
returns come in bursts and behind waiting zero words. The testbench builds
the expected word sequence of every command on its own from the command
fields, including tags, zero words, woven entries, the choice between block
and word order, fully connected rows and ring addresses, and compares every
word taken by a randomly stalling sink. It also counts the reads on the ifmap
port and compares them, after each phase, with the read table above, and it
requires ``o_filter_pass_read`` exactly in the cycle after the last filter
read of every command and in no other cycle. Woven commands draw ``p4`` from
1 to 4 and ``S`` within the scratchpad rules, so both orders occur. A third
of the filter commands use a ring of 3 to 8 banks, some ending at the top of
the buffer, with start addresses close to the ring end. The slot flags rise
at random and clear on the pass-read pulse. The testbench requires every
streamed read to find its flag set and, for passes that leave a slot of the
ring unused, never to lie below the reported slot in ring order.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Contents
   * - ``feed_random``
     - 1
     - 400 random pass pairs, flush in traffic with commands offered in
       the flush cycle, reset in traffic with a command offered from the
       first cycle after reset, rate check, filter pass change check, fully
       connected rate check
   * - ``feed_random_s7``
     - 7
     - the same sequence on another seed

The rate check queues 40 pass pairs with an always-ready GLB and sink. It
requires the filter stream to deliver one word per issue slot, and the ifmap
stream one word per issue slot, where a woven word in word order takes ``ce``
slots, a row of a block takes ``ce`` slots, a fully connected word takes one
slot per position, and a pass in block order adds the drain of its last
block, whose first word leaves the lanes two cycles after the block's last
read. Every pass adds one slot for reloading the command slice. An ifmap
pass with fewer than three slots after its marker is counted as three, and a
filter pass of one read as two reads. The ifmap window opens on a header
word and closes on a read, so it is allowed ``GLB_RD_LATENCY`` slots once.
The filter pass change check then queues 40 pass pairs whose filter passes
have one to three rows, one or two blocks and one word per block, as in a
depthwise layer, and requires the same filter bound, which has no
``GLB_RD_LATENCY`` term. The fully connected rate check then
queues 40 ifmap commands with ``ce = 8`` and up to 16 rows, where every bus
word is one read. Its figures include the five header words and the reload
slot of each pass, so the data words leave at one per cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Filter rate
     - Ifmap rate
     - Short filter passes
     - Fully connected ifmap rate, ``ce = 8``
   * - ``feed_random``
     - pass
     - 9,739 words in 9,779 cycles, 9,779 issue slots
     - 1,847 words in 2,261 cycles, 2,279 issue slots
     - 203 words in 244 cycles, 245 issue slots
     - 5,093 words in 5,135 cycles, 5,138 issue slots
   * - ``feed_random_s7``
     - pass
     - 7,694 words in 7,734 cycles, 7,734 issue slots
     - 2,303 words in 4,949 cycles, 4,963 issue slots
     - 195 words in 242 cycles, 242 issue slots
     - 6,113 words in 6,155 cycles, 6,158 issue slots

With the header of a filter pass in the order queue, the filter rate check
is met with no slack, and the short passes of the pass change check show that
no pass change waits for a GLB read.

Each test also fails if one of its corner cases is never reached: several
blocks in a filter pass, woven words in word order, words sent in block
order, a block shorter than ``ce`` words, fully connected words, fully
connected words with fewer positions than the bus word holds, pairs that
start inside a stored word, ring addresses that wrap, pass-read pulses,
depthwise rows, padding rows, words past the stored row, empty intervals,
and depthwise groups that start or run through the tile interval.
Run a test with ``make test-<name>``.
