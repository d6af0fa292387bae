Post-processing unit
====================

``bz_ppu`` takes the final sums of each horizontal pass from the psum-out
engine, requantizes every element to INT8, adds the residual, clamps and
writes whole output words to the GLB. A convolution word holds eight pixels
of one output row and group, and an ``FC`` word holds eight groups of one
position. When a layer pools, the PPU also pools each finished output tile
into the pooled part of the tile buffer, in a pipeline of its own that runs
alongside the element path. The arithmetic is the one in
the "Arithmetic" section of ``interface.rst``, and the GLB layout of the
output, residual and pooled tiles is in its "Global buffer" table.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bz_ppu``
     - eight element lanes and their sideband, read and write port sharing
   * - ``bz_ppu_intake``
     - command slots, column table, psum register slice, per-column sum
       counters, write credits, ``FC`` column hold, output and staging
       addresses
   * - ``bz_ppu_param``
     - column walk, parameter loader and the parameter store in
       ``fakeregfile_64x64`` macros
   * - ``bz_ppu_lane``
     - five-stage requantization of one element (steps 1 to 4)
   * - ``bz_ppu_pack``
     - output word staging in masked ``fakeregfile_64x64`` macros and word
       assembly
   * - ``bz_ppu_fc``
     - ``FC`` position counters and the word emitter
   * - ``bz_ppu_queue``
     - write queue of 128 words in ``fakeregfile_64x64`` macros, with the
       fields and the data of a word in separate macros
   * - ``bz_ppu_finish``
     - residual read, residual macros, add, clamp and channel mask (steps 5
       to 7)
   * - ``bz_ppu_pool``
     - pooling commands, read sequence and column stage
   * - ``bz_ppu_pool_window``
     - window stage, average and pooled word write

The element path is eight lanes wide, which is two chain words, so one psum
word is taken per cycle. ``PPU_LANES`` must be at least eight. The pooling
engine reads one GLB word (eight entries of four channels) per cycle and
pools ``PPU_LANES`` elements per cycle, so a pooled word takes one cycle at
full size and four in the reduced build. ``ARRAY_COLS`` sizes the per-column
state, and the reduced build sets it to 4.

Commands
--------

``bz_ppu_cmd_t`` carries either a pass (``PPU_PASS``) or a pooled tile
(``PPU_POOL``). Commands are taken in order. ``o_cmd_ready`` depends only on
flops, ``rst_n`` and the command kind. A pass goes into one of two
slots, and a pooled tile goes to the pooling engine, which holds one waiting
command besides the one it runs.

A pass does not list its columns. Column 0 has the job ``(e_first,
group_first)`` and the address ``out_addr``, and each further column takes
the next tile row, or row 0 of the next block after the last row of the tile:

* next row: address plus ``row_pitch``,
* next block: ``out_block`` plus ``p4 group_pitch``, group plus ``p4``.

An ``FC`` pass sets ``fc`` and ``rows = 1``, so column ``j`` holds groups
``group_first + j p4`` onwards. Its ``out_addr`` is the word of position 0
that holds ``group_first``, and ``row_pitch`` is the number of words per
position (``opitch_fc``). ``out_block`` and ``group_pitch`` are not used.

The parameter loader walks the columns one per cycle in this way, with one
adder per step. For every column it writes the output address, the residual
address (output address plus ``res_offset``), the first group and the number
of groups below ``M4`` into the column table, and it reads the parameter word
``param_base + group`` of each of those groups. The next pass's walk and
parameter load run while the current pass's sums flow, so they are hidden
when the current pass takes more than ``cols`` plus the number of parameter
words cycles.

A slot is released when the last output word of its pass has been written,
which is also when ``o_done`` pulses. A slot that has taken every sum but is
still draining its writes accepts no more sums.

Sum order and counters
----------------------

The words of column ``j`` arrive in ``(x, q)`` order, pixel outer and group
inner, and a psum word carries two consecutive chain words of one column. The
columns interleave in any order, so each column keeps its own pixel and group
counters. The counters of the first chain word give the second by one step,
and the pass ends when every column below ``cols`` has sent its last chain
word ``(f - 1, p4 - 1)``.

Element pipeline
----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - slice
     - psum word register, taken only while the current pass has its
       parameters
   * - S0
     - intake, column counters, parameter store read
   * - S1
     - output address, channel mask, lane inputs
   * - L1
     - ``t = acc + bias``, wrapping to 32 bits
   * - L2
     - two 16 x 16 partial products of ``t * mult``
   * - L3
     - 48-bit product
   * - L4
     - arithmetic shift by ``shift`` and the round bit
   * - L5
     - round and saturate to INT8
   * - pack
     - staging write, read of a finished word
   * - pack + 1
     - word assembly, residual address, queue push
   * - hold
     - residual read, residual word into the residual macros on return
   * - clamp
     - clamp, channel and row-end zeros into the write register

The rounding takes the floor of ``u / 2^shift`` from the arithmetic shift and
adds one when the bit below the result is set and either a lower bit or the
result's own low bit is set. This is round half to even for both signs.

The parameter store keeps the four 8-byte records of a parameter word as they
are in the GLB, one record per macro, at address ``(slot, column, group)``.
The two chain words of a psum word read different entries, so the store has
two copies, each written with every record. At full size an entry address has
7 bits and each copy is two macros deep, 16 macros in all. The reduced build
uses 8.

Output words
------------

Chain word ``(x, q)`` of column ``j`` is the 4-byte entry ``x mod 8`` of the
output word at the column's address plus ``q group_pitch + x / 8``. The GLB
macros have no write mask, so each ``(j, q)`` collects its entries in the
staging macros and the word is written when entry 7 arrives or at ``x = f -
1``.

The staging uses eight macros with a bit write mask, in two banks of four.
Group ``q`` uses bank ``q mod 2`` at address ``(j, q / 2, w mod 2)``, where
``w`` is the word's index in the row, so each ``(j, q)`` has one buffer for
even and one for odd words. Entry ``e`` is the half ``e mod 2`` of macro
``(e / 2 + q) mod 4``. With these rules the two chain words of a psum word
never need one write port for two addresses:

* groups ``q`` and ``q + 1`` use different banks,
* with ``p4 = 3``, groups 2 and 0 share bank 0, and the rotation by ``q``
  puts entries ``e`` and ``e + 1`` in different macros,
* with ``p4 = 1`` both chain words write one word, with one masked write
  when they share a macro.

An entry whose word finishes in the same cycle is not stored. The finishing
chain word reads the word's bank, and a cycle later the stored entries meet
the forwarded ones. Two words that finish in one cycle are in different
banks, except when one of them holds a single entry, which needs no read.
The even and odd buffers let the next word of a ``(j, q)`` start while the
finished one is read.

Two words can finish in one cycle, so the queue takes two pushes, into two
banks of macros that alternate by entry. The fields of a word (addresses,
flags and masks) and its data sit in separate macros. The finishing stage
reads the fields when it takes the word into a hold entry and the data when
the word leaves (see below), so a word counts against the queue until it
leaves. A psum word is accepted only when the queue has room for every word
that it can finish, counting the words still in the pipeline, and the
pipeline itself never stalls.

The queue is 128 words deep because of the row ends. With ``p4 = 4`` and all
16 columns ending a row of 65 pixels together, each ``(j, q)`` finishes a
word at pixel 63 and another at pixel 64, which is 128 words in about 64 psum
words. The port takes one word per cycle, so about 64 words wait. A 16-word
queue stalled the intake in that case. Rows of fewer than eight pixels can
finish more than one word per psum word on average, and those layers run
below the psum-out rate.

When ``M4`` is not a multiple of ``p4``, the last block names groups at or
above ``M4``. Their chain words go through the lanes but write nothing. A
pass can therefore end on a psum word that writes nothing, and its last psum
word then queues a done marker instead of a word. The marker passes the
finishing stage without a GLB request and pulses ``o_done``. Every column end
that writes nothing reserves a queue entry for the marker, and the entry is
returned a cycle later unless that psum word ended the pass.

FC output words
---------------

Output word ``w`` of position ``n`` holds groups ``8 w`` to ``8 w + 7`` and is
written at ``out_addr + n row_pitch + w - group_first / 8``. The legality
check makes ``group_first`` a multiple of 8 or the pass the only one of the
layer, so every word is complete within one pass. Groups at or above ``M4``
are written as zero.

FC words are staged per position in the same eight macros. We keep ``P = 16``
positions, which fill the macro depth at full size with eight words per
position. Position ``n`` uses bank ``n mod 2`` at
address ``(n / 2 mod P / 2, w - group_first / 8)`` with no rotation, and
group ``g`` is entry ``g mod 8``. The two chain words of a psum word are
either adjacent groups of one position, so adjacent entries in different
macros or in the two halves of one macro, or one group of two consecutive
positions, which are in different banks.

A column has finished position ``n`` when its chain word of group ``p4 - 1``
reaches the staging. A counter per staged position counts these, and the
position is complete when every column of the pass has finished it. Each
column sends its positions in order, so positions complete in order, at most
two per cycle. The emitter then reads the complete positions one word per
cycle and queues each word while the write queue has room. The word that
holds group ``M4 - 1`` gets the fill of that group, and its channel mask
applies to that entry only (``zero_fill``).

Columns of an ``FC`` pass run the same positions nearly in step, because
every PE of an array row takes the same ifmap words, but a column can lead
the others through the chain staging of its PEs and the psum-out
arbitration. The intake cannot refuse one column's word without blocking the
others behind it in the psum-out slice, so the lead is bounded at the source.
The intake holds column ``j`` (``o_psum_hold[j]``, a flop) while the position
of its next chain word is more than ``P - 8`` positions ahead of the oldest
position not yet emitted, and the psum-out engine does not grant a held
column of a PPU pass. The margin covers the words that can be past the grant
and not yet counted:

* at most two psum words in the psum-out slice and two in the intake's
  register slice,
* four psum words are eight chain words, which are eight positions at
  ``p4 = 1``.

So no chain word is ever ``P`` or more positions ahead of the oldest
position not yet emitted, which ``a_fc_lead_within_staging`` checks. The
column that holds the oldest position is never held, so the hold cannot
deadlock, and the intake also stops taking sums while two complete positions
wait for the emitter. The hold is 0 for convolution passes.

A pass starts only after the ``FC`` pass before it has been emitted, so the
staging never holds two passes. This costs the pipeline depth plus the words
of the last position, at most 15 cycles, once per ``FC`` pass.

Residual and clamp
------------------

The finishing stage takes the fields of the queued words in order into four
hold entries, while the entries and the read in flight leave room, not
counting this cycle's departure so that the write port's ready stays out of
the queue's field read. A scan pointer walks the entries in order, and for a
word of a pass with ``residual`` set it reads the residual word at the
residual address. The data returns at least ``GLB_RD_LATENCY`` cycles after
the read. Every read carries its hold entry through that latency, and the
returning word is written into four residual macros at the address of its
entry. The head leaves once it has been scanned and, for a residual word,
two cycles after its data returns, when the word is at the residual macros'
read port.

The queue's data macros and the residual macros are read in every cycle at
the head that follows this cycle's departure, so the head's data and residual
are at the read ports whenever it leaves. The two are added byte by byte with
saturation on the way into the write register, the sum is clamped to
``[clamp_lo, clamp_hi]``, and the channels at or above ``m`` and the entries
past the row end are zeroed. The departure depends on the GLB write ready,
which therefore reaches the read address of these macros. The ready comes
from a register in the GLB.

Without a residual the stage moves one word per cycle. With a residual an
entry is held for its scan, the read request register, the read latency and
two more cycles, so four entries keep about one word every two cycles at the
minimum latency. That is more than the element path produces, one word per
four psum words, except in rows of fewer than eight pixels. The result waits
in the write register for the port, and ``o_done`` pulses in the cycle after
the last word of a pass is written, so the GLB ready does not reach
``bz_seq`` through this unit.

Pooling
-------

A pooled-tile command starts once every pass taken before it has pulsed
``o_done``. The engine then reads the convolution tile and writes the pooled
tile in group, pooled row and word order.

* Read sequence. For every group, pooled row ``i`` and word ``w`` of a
  convolution row, the window rows ``i stride - top_pad + t`` are read one
  per cycle. A row above the tile or at or past ``src_rows`` is padding and
  takes its cycle without a read. Every window holds a row of the tile, so
  each read carries whether it is the first and the last row read of its
  word, and padding rows leave nothing behind.
* Column stage. The window rows of one word are combined per element, as the
  maximum or as a 10-bit sum, and the number of rows read is kept. The result
  goes into a three-entry queue in ``fakeregfile_64x64`` macros
  (``bz_fifo_rf`` with its head at the read port), and reads are started only
  while it has room. An entry shows at the head two cycles after its push,
  and the third entry covers that cycle.
* Window stage. Four slots hold the column words ``v stride - 1`` to ``v
  stride + 2`` of output word ``v``, padding outside the row. The window of
  output entry ``k`` is slot columns ``k stride - pad + 8`` onwards, and
  columns past ``f`` are left out. One output word of eight entries is made
  per cycle once its slots are full.
* Average. The window sum ``s`` and count ``n`` (rows times columns, 1, 2,
  3, 4, 6 or 9) give the quotient of ``|s|`` by a shift and at most two
  divisions by three, each a chain of 2-bit remainders over the 11 bits of
  ``|s|``. The first step takes one stage and the second, needed for 9
  only, the next one. The remainder decides the rounding, half to even, and
  the sign is restored.
* Lanes. The window and average stages handle ``PPU_LANES`` elements, so a
  pooled word leaves in ``32 / PPU_LANES`` chunks and is collected in the
  write register.
* Write stage. The pooled word waits in a register for the write port.

The element path has the write port first, so the column tails do not wait
for pooling, except that a pooled word once presented keeps the port until
the GLB takes it. Parameter, residual and pooling reads share the read port
in round-robin order. The winner moves into a request register whenever the
register is empty or the GLB takes its request in that cycle, so the read
request leaves the unit from flops at one read per cycle and costs one cycle
of latency. Both ports hold every request unchanged until its handshake
(``a_write_request_held``, ``a_read_request_held``).

GLB reads return in request order, at least ``GLB_RD_LATENCY`` cycles after
the handshake but not at a fixed time. A queue of reader numbers, pushed at
each read handshake and popped by each return, routes the data, and every
reader queues its own tags (parameter entry, hold entry, pooling step) the
same way. Reads in flight at ``i_flush`` still return after it. A counter of
reads in flight, cleared only by reset, gives the number of returns to drop
after a flush. ``o_pool_done`` pulses in the cycle after the last pooled
word of a tile has been written.

GLB accesses
------------

The reference model predicts the ``GLB`` counter from this list.

.. list-table::
   :header-rows: 1

   * - Command
     - Accesses
   * - pass
     - for every column and group below ``M4``: one parameter read, ``ceil(f
       / 8)`` output writes, and with ``residual`` as many residual reads
   * - ``FC`` pass
     - for every column and group below ``M4``: one parameter read. For every
       word ``w`` that holds a group of the pass below ``M4``: ``f`` output
       writes, and with ``residual`` as many residual reads
   * - pooled tile
     - for every group, pooled row and window row inside ``0`` to
       ``src_rows - 1``: ``ceil(f / 8)`` reads, and ``groups dst_rows
       ceil(dst_f / 8)`` writes

Flush and reset
---------------

``i_flush`` clears the psum slice, slots, counters, column holds, pipeline
valids, loader, queue, ``FC`` counters, finishing stage and pooling engine in
one cycle.
``o_cmd_ready`` and ``o_psum_ready`` are low while ``rst_n`` is low. They do
not depend on ``i_flush``, which would chain the flush through this unit
into the readies of its neighbours, so a command or psum word offered in the
cycle of ``i_flush`` can see its ready high and is dropped by both sides.
The macros are not cleared, because every output word is built only from
entries written for it. Reads issued before the flush return
and are ignored. ``o_idle`` is high when no slot holds a pass, the loader
has no read in flight, the finishing stage is empty and the pooling engine
holds no command.

Size and timing
---------------

We measure the reduced build (``ARRAY_COLS = 4``, ``PPU_LANES = 8``) with
``make synth BZ_DESIGN=bz_ppu BZ_SIZE=small``, which maps it to ASAP7 and
times it at the slow corner before placement with a 1,876 ps clock. The run
passes the flow's memory check, so no inferred memory is above 4,096 bits in
this build. The full-size unit is in the implementation note, "Results".

.. list-table::
   :header-rows: 1

   * - Figure
     - Reduced build
     - Budget
   * - cells, with the ``fakeregfile_64x64`` macros
     - 83,548
     - 40,000
   * - ``fakeregfile_64x64`` macros
     - 36
     -
   * - worst slack
     - +248.5 ps, sideband to the write mask of a staging macro
     - +150 ps
   * - input to output
     - ``i_cmd`` (``kind``) to ``o_cmd_ready``, ``rst_n`` to ``o_psum_ready``
     - no path from ``i_flush`` or a GLB ready

The blocks the unit is laid out as are in the implementation note, "Blocks
and parents". The unit stays above the budget, because the eight
requantization lanes alone take 34,824 cells and are needed in every build
for one psum word per cycle.

Verification
------------

``tb_bz_ppu`` builds random tiles as the sequencer walks them: a tile is the
set of passes that covers every job of an output tile (random ``cols`` per
pass, so columns wrap over tile rows and blocks), followed by a pooled-tile
command when the tile pools. Parameters include shifts of 0, 47 and small
shifts with unit multipliers that give exact halves, multipliers of 0, 1 and
65535, sums near both int32 limits, random clamps and ``m`` values that zero
part of the channels. A third of the tiles that do not pool read a random
residual tile. One tile in ten has a pass whose groups all lie at or above
``M4``. Some pooled tiles are written straight into the buffer by the
testbench, while nothing else is open, and pooled without passes before them.

A quarter of the random tiles are ``FC`` width tiles: random ``p4``, either
``cols`` with ``cols p4`` a multiple of 8 and ``M`` up to 160, or one pass
that holds every block, 1 to 40 positions, and a residual on a third of them.
Sum words are handed to the unit by a model of the psum-out engine. It
grants a word into a two-entry slice only while the slice holds at most one
word, draws the column at the grant, and never grants a column whose
``o_psum_hold`` bit is set. Convolution columns are drawn at random. An
``FC`` column is drawn among those within 6 positions of the slowest open
column, and half the time the column furthest ahead goes on, so columns lead
each other as they do in the array. With ``+ignore_hold`` the model grants
held columns, and the ``FC`` lead phase below then fails on
``a_fc_lead_within_staging`` (seed 3, reduced build), which shows that the
check can fail.

The testbench model is written from the arithmetic rules with 64-bit
integers and explicit remainders, and it pools from its own copy of the
expected tile bytes with a plain division, so no value comes from the
design. Every GLB write is compared with the model's word for that address.
Every read must be one the model expects: a parameter read of the oldest
pass with reads due, or a residual or pooling read, each exactly once, and
every expected read must have happened when the traffic drains. ``o_done``
must follow the last word of its pass and ``o_pool_done`` the last pooled
word of its tile. A tile buffer is not reused while its pooling is open and
a residual tile not while a pass reads it, as the sequencer guarantees.

The run has these phases, with the GLB ports refusing a quarter of the cycles
at random (at most eight in a row) unless stated:

* 60 random tiles,
* a sweep of every window, stride, padding and mode, six tiles each,
* a flush in mid-traffic, a command and its first psum word offered in the
  first cycle after the flush, and 8 clean tiles,
* a reset in mid-traffic, a command and its first psum word offered in the
  first cycle after reset, and 8 clean tiles,
* 10 ``FC`` tiles of 24 to 40 positions in which the model always grants the
  column furthest ahead that is not held, with no gaps in the sums, so that
  columns run into the hold. The phase fails if no grant was ever refused by
  the hold,
* a rate check of six passes with every column in use, ``p4 = 4``, rows of 64
  to 72 pixels, every column ending its row in the same cycles, and no
  backpressure. It requires one psum word per cycle from the first accepted
  word to the last.

Each test also fails if a corner case of the model is never reached: shift 0
and 47, ties rounded down and up, saturation both ways, both clamps, zeroed
channels, groups past ``M4``, a column cut by ``M4``, a pass with no real
word, a job wrap within a pass, residual sums saturating both ways and in
range, a padded first window, a window below the tile, a padded right
column, average ties both ways, negative averages, a tile pooled after its
passes, each of the 16 pooling modes, ``FC`` passes in both folding forms,
an ``FC`` word cut by ``M4``, zeroed ``FC`` channels, an ``FC`` column three
or more positions ahead, an ``FC`` column held at the bound, an ``FC`` residual and an ``FC`` tile after a
convolution tile.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Build
     - Rate phase
   * - ``ppu_random``
     - 1
     - 16 columns, 32 lanes
     - 12,896 psum words in 12,896 cycles
   * - ``ppu_random_s5``
     - 5
     - 16 columns, 32 lanes
     - 12,896 psum words in 12,896 cycles
   * - ``ppu_small``
     - 3
     - ``ARRAY_COLS = 4``, 8 lanes
     - 3,248 psum words in 3,248 cycles

Run a test with ``make test-<name>``.
