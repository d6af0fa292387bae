Network on chip
===============

The NoC carries filter and ifmap words from ``bz_feed`` to the PEs and psum
chain words between the GLB and the array columns. ``bz_noc`` holds the two
global stages and the two psum engines. ``bz_noc_row`` is the row stage, and
``bz_arr`` places one per array row next to the PEs of that row.

Every hop is a valid and ready handshake with a registered ready. A receiver
sets its ready from its occupancy after the current cycle, so a high ready
means room for one transfer. Between ``bz_noc`` and the row stages in
``bz_arr`` the valids are registered as well (see below), so no path runs
from an input of ``bz_noc`` to one of its outputs. A row stage offers each
half or beat to its PEs from an output register with one pending flag per
target PE, as the global stages offer words to the row stages, so no path
runs from the row stage's queues or from a PE's ready into a PE.

Global stages
-------------

Each global stage is a two-entry queue. The target set of a word is computed
when the word enters the queue and is stored with it, which keeps the compare
logic off the output path.

* Filter data goes to the row stage named by ``row_tag``. A tag past the last
  row matches nothing and the word is dropped.
* Ifmap data goes to every row stage in use whose channel group equals
  ``row_tag``. In depthwise mode it goes to every row stage in use whose
  filter row ``r_i`` equals the padded row ``col_row`` modulo ``U``.
* Configuration words and markers go to every row stage.

The head word is offered to every target row stage that has not yet taken
it, and a row stage takes it in any cycle in which its own ready is high. A
register of sent flags records the rows that have taken it, and the word
leaves once the last target takes it, in the same cycle when every target is
ready. The row valids are therefore the head valid, the stored targets and
the sent flags, all registers, and the row readies only reach the sent flags
and the queue pointers. Taking a word row by row never delays a row stage
compared with taking it in one cycle, and the bus still moves one word per
cycle when the targets are ready.

We send data only to rows below ``rows``, because the other rows have no PE
that can take it. The row groups are a shadow copy. The stage keeps pending
copies of ``mode``, ``rows``, ``U`` and every row's ``g`` and ``r`` from the
``CFG_PASS`` and ``CFG_ROWS`` words it accepts, and commits them when it
accepts the marker, with each ``r`` reduced modulo ``U``.
The copy therefore follows the stream order, and a data word is matched
against the groups that the row stages will hold when it reaches them, however
far apart the stages are in time.

The depthwise rule matters for the bus rate. A row stage spends one cycle on
a word that none of its PEs takes and two on a word that one of them takes,
because a PE port is half a word wide. A depthwise word of row ``h`` can only
match PE ``(i, j)`` with ``h = e_j U + r_i``, so a row whose ``r_i`` differs
from ``h`` modulo ``U`` never takes it. With ``U = 2`` and ``R = 3`` every
channel group sends eleven rows per word of a five-row tile, and a row stage
that got all of them matched five and dropped six, 16 cycles per 11 words.
With the rule it gets six of them and needs 11 cycles, so the bus keeps one
word per cycle. The residue modulo 3 is taken from the sum of the base-4
digits of ``h``. At ``U = 1`` every word still goes to every row, and a row
stage that matches most of them bounds the bus at about half a word per
cycle.

Row stage
---------

The row stage has a two-entry queue per bus and works on the head word.

.. list-table::
   :header-rows: 1

   * - Head word
     - Action
   * - ``NOC_CFG``
     - updates the pending configuration and is popped at once
   * - ``NOC_MARK``
     - commits the pending values and offers every PE of the row its
       configuration
   * - ``NOC_DATA``
     - offered to the matching PEs in halves (ifmap) or beats (filter), or
       dropped when no PE matches

Each bus has an output register between the head word and the PEs. It holds
one set of configurations, one ifmap half or one filter beat, with a pending
flag for each PE that is to take it. The valid of a PE is its pending flag,
and the data the PE sees leave registers and stay stable while any flag is
set. A PE takes the offer in any cycle in which its ready is high, which
clears its flag. The register is loaded from the head word in a cycle when
no flag is set or when every set flag clears, so the PEs of a row can take
one half or beat per cycle while they are ready, one cycle after the head
word reaches the front of the queue.

The targets of a half or beat are the PEs whose committed IDs match the head
word when it is loaded. A marker sets the flag of every PE of the row, and
the next half, beat or marker waits until every PE has taken its
configuration. A PE therefore receives its configuration before any data word
of the pass, and every PE of the row gets a configuration on every marker,
including PEs that are not in use. Configuration words and data words that
match no PE do not wait, because they leave the output register alone.

.. list-table::
   :header-rows: 1

   * - Field
     - Ifmap configuration of PE ``(i, j)``
   * - ``active``
     - ``i < rows`` and ``j < cols``
   * - ``through``
     - ``i >= rows`` and ``j < cols``
   * - ``tail``
     - ``i == rows - 1`` and ``j < cols``

The filter configuration has ``active`` set when bit ``i`` of ``rows`` and bit
``j`` of ``cols`` are set in ``bz_filter_cfg_t``, and ``words`` from the same
word. A filter data word goes to the active PEs of its row whose ``mb`` equals
``col_tag``, as four 64-bit beats, low beat first.

An ifmap data word goes, as two 128-bit halves with the low half first, to
every active PE whose column ID equals ``{col_grp, col_row}``. The column ID
is ``{dg_j, e_j U + r_i}`` in depthwise mode and ``{0, e_j U + r_i}``
otherwise, and the row must also match ``g_i`` outside depthwise mode. The
products ``e_j U`` are formed with shifts and adds of the pending values when
the marker is taken, so the data path only compares registers.

A row stage drains one filter word in four cycles and one ifmap word in two,
which is why the feeder rotates filter words over at least four rows and
spreads ifmap words over rows.

Psum-in engine
--------------

The engine takes the commands of ``bz_psum_cmd_t`` in order and, for a command
with ``rd_en``, reads ``ceil(words / 2)`` GLB words per column in use. Word
``k`` of column ``j`` is at ``rd_base + k cols + j``. Each column keeps its
own address register, which starts at ``rd_base + j`` and steps by ``cols``,
so no multiply is needed.

A round-robin arbiter picks one column per cycle among those that are
eligible:

* the column has words left in the command,
* a slot of its two-pair head buffer is free and not yet reserved,
* the interlock allows the read.

The slot is reserved at issue, because the GLB returns the data
``GLB_RD_LATENCY`` cycles after the handshake with no backpressure. A tag line
of the same length carries the column and the pair flag to the returning data.
The head buffer then hands the column its low chain word and, for a full pair,
its high word. The last pair of an odd word count holds only the low word.

The interlock keeps a signed count of commands this engine has started minus
commands the psum-out engine has finished. At one or less the out engine is
past the previous pass, and reads are free. At two the out engine is still
writing the previous pass, and word ``k`` of column ``j`` is read only when
the out engine has written more than ``k`` words of that column. Above two the
engine waits. Because the psum buffers alternate between passes, pass ``v +
1`` reads exactly what pass ``v`` wrote.

Psum-out engine
---------------

Each column tail feeds a four-word buffer. A column offers a pair to the
round-robin arbiter when it holds two words, or one word that is the last of
an odd count. The winner goes through a register slice to the GLB write port
at ``wr_base + k cols + j``, or to ``bz_ppu`` as ``bz_psum_word_t`` with its
column and pair flag. When ``to_ppu`` is set the pairs go to the PPU even if
``wr_en`` is also set. A command with neither drops its pairs.

The engine works on one command at a time. A column's ready is low once it
has taken its ``words`` chain words, and the command ends when every column in
use has had all its pairs accepted downstream. The chain words of the next
pass wait in the PEs for that short gap.

``bz_ppu`` can hold single columns of a pass that goes to the PPU
(``i_ppu_hold``, one bit per column, from PPU registers), so that no fully
connected column runs too far ahead of the others. A held column takes part
in no arbitration, and the output slice may still pass the two words it
already holds. Writes to the GLB ignore the hold.

Both engines take a command only when both command queues have room, so they
see the same sequence of passes.

Flush and idle
--------------

``i_flush`` clears every queue, configuration and counter of the NoC at the
next clock edge. The readies of the filter, ifmap and psum command inputs are
the full flags of their queues and do not see ``i_flush`` or ``rst_n``. A
word or command offered while either is asserted is dropped, because its
sender is flushed or reset in the same cycle. GLB reads already issued still
return, and the tag line marks them to be discarded. ``o_idle`` of
``bz_noc`` is high when both global queues, both command queues, the psum
buffers and the slices are empty and no read is outstanding.

``bz_noc_row`` reports ``o_idle`` when both of its input queues are empty and
no pending flag of its output registers is set.
The committed IDs of the last pass are not work.

``bz_arr`` registers ``i_flush`` once per row, and each copy drives the row
stage and the PEs of its row. The port then ends at these flops in the
parent, and no path runs from it across the array into the synchronous
clears of the PEs. The array therefore clears one edge later than the units
around it. A flush that is high in cycle ``t`` empties every PE and row stage
at the end of cycle ``t + 1``, and a word that the array takes in cycle ``t``
is dropped with them.

Nothing is lost in the cycle after the port's flush falls, while the rows
still clear, because no word crosses the ports of ``bz_arr`` in that cycle:

- The row valids of ``bz_noc`` are the head flags of its two global stages,
  masked by the sent flags, and the psum chain inputs are the head flags of
  the column buffers of ``bz_noc_psum_in``. All of them are flops
  (``bz_fifo``) whose clear wins over a push, so every row and chain valid
  is low in the cycle after the flush.
- The column readies of ``bz_noc_psum_out`` are flops that the flush clears,
  and they stay low until the engine has taken a new psum command, which is
  two cycles after the flush at the earliest. The command processor also holds
  ``o_flush`` for at least two cycles, so the array is already empty when the
  flush falls.

An assertion of ``bz_arr`` checks that no filter, ifmap or psum input valid
is high while its rows clear.

``bz_arr`` also registers the ``o_idle`` of every PE and row stage and drives
its own ``o_idle`` from a flop, so no path runs from a PE across the array to
the port. The flop is set in a cycle when either of these held:

- the row flush was high in the cycle before, because it empties every PE
  and row stage at the next edge;
- no filter, ifmap or psum input valid was high in the cycle before, and in
  the cycle before that either the row flush was high, or every PE and row
  stage was idle and no such valid was high.

A PE or row stage that is idle starts work only by taking a word at these
inputs, and the inputs from the PE above in a psum chain stay low while that
PE is idle. The registered ``o_idle`` is therefore high only while every PE
and row stage is idle, and it falls no later than their combined idle does.
Outside a flush it rises up to two cycles later. After ``i_flush`` rises in
cycle ``t`` it is high from cycle ``t + 2``. The command processor reads it
only from the third cycle of a flush (command processor note, "Errors and
abort"), which is cycle ``t + 2``, so a flush takes as long as before.

Array
-----

``bz_arr`` connects the psum chains from the column heads (row 0) to the
column tails (row ``ARRAY_ROWS - 1``) and sums the PE events in four pipelined
adder trees (``bz_arr_count``) that add four values per node and register
every level. A tree of ``n`` inputs has the fewest levels that fan-in
four allows, ceil(log4 ``n``) and at least one, so its sum lags the events by
that many cycles. Its assertions check the sum against the plain sum of the
inputs that many cycles earlier, and zero before then. Chain words leaving the array add 16 bytes each to the array
count.

Verification
------------

The NoC has three testbenches in ``dv/noc``. Each checks every delivery
against expectations that the testbench computes from the configuration, and
each runs with the RTL assertions on.

* ``tb_bz_noc_mcast`` drives ``bz_noc`` and the row stages with random passes
  (rows, columns, ``g_i``, ``r_i``, ``e_j``, ``dg_j``, ``U``, depthwise on and
  off, filter masks and blocks) and words that match no PE. Every PE is a
  stand-in with a registered ready and a random drain rate. The scoreboard
  keeps a queue per PE and port, so a word that reaches a wrong PE, a word
  that is lost or duplicated, and a word that arrives before its pass
  configuration all fail. It also measures the bus rates below.
* ``tb_bz_noc_row`` drives one row stage alone, at 16 and at 4 columns and
  on several rows, with random passes and data words whose tags match chosen
  PEs or miss them by one field. Its model applies every accepted word in
  stream order and queues the configurations, halves and beats of each PE with
  the pass they belong to. Each PE port keeps a credit with a random return
  rate, single ports stall for up to 1,000 cycles, and some phases keep every
  port ready. Between clock edges the testbench flips the PE readies and the
  input valids and fails if a PE valid, offered data, an input ready or
  ``o_idle`` follows them. It also fails if an offer changes before it is
  taken, if ``o_idle`` is high while a PE valid is high, in the cycle after a
  word is taken or with a delivery still due, and if anything of the old
  stream arrives after a flush or reset. The first pass after a flush may
  leave out configuration words, because the flush clears the pending values.
* ``tb_bz_noc_psum`` runs groups of vertical passes through the psum engines
  with a GLB model of fixed latency and random readies, and a model of each
  column that adds a random contribution per pass. The final sums at the PPU,
  every GLB write and every psum-in word are checked, so a read that overtakes
  its write returns stale data and fails. In its random phase every column's PPU hold
  toggles at random, and a held column may deliver at most the two words of
  the output slice until its hold drops.
* ``tb_bz_arr_count`` compares the adder tree with a plain sum of random
  events for 256, 16 and 5 inputs.
* ``tb_bz_arr_idle`` (in ``dv/arr``) drives a 2 x 2 array with random data
  words that match no PE, psum words that stay in the head PEs, and random
  flushes and resets. Like the senders in ``bz_noc``, it offers no word in
  the cycle after a flush. It expects ``o_idle`` low in the cycle after any
  word is taken and while a psum word is held, high in the cycle after a
  reset and in the second cycle after a flush, and high once no valid has
  been high for four cycles and no psum word is held. A word taken in the
  cycle of a flush counts as work until the rows clear it.

Both NoC testbenches also flush and reset the NoC in mid-traffic and then
check that it is idle and that the next pass is delivered exactly. They run at
16 x 16 and at 4 x 4. ``tb_bz_noc_mcast`` also checks the ``o_idle`` of every
row stage: low in the cycle after the stage takes a word, high once the
traffic has drained and right after a flush or reset. It fails if no
multicast ifmap word is ever taken by some rows while others are full, so the
row-by-row take of the global stage is exercised (64 cycles at 4 x 4 on
seed 3).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Requirement
     - Result (seed 1, 16 x 16)
   * - Filter bus, words rotating over four rows
     - 1 word per cycle
     - 256 words in 256 cycles
   * - Filter bus in fully connected order (word, block, row), one block per
       column, every row in use
     - 1 word per cycle
     - 1,024 words in 1,024 cycles
   * - Ifmap bus, words alternating over two rows
     - 1 word per cycle
     - 256 words in 256 cycles
   * - Ifmap bus, depthwise pass of the depthwise target (``U = 2``, three
       rows, 15 columns of five output rows per group, eleven rows per group
       in feeder order)
     - 1 word per cycle
     - 264 words in 264 cycles
   * - Row stage at full readiness, ifmap words for four PEs each
     - 2 cycles per word
     - 64 words in 128 cycles
   * - Row stage at full readiness, ifmap words that no PE takes
     - 1 cycle per word
     - 64 words in 64 cycles
   * - Row stage at full readiness, filter words for every PE
     - 4 cycles per word
     - 64 words in 256 cycles
   * - Psum-in
     - 2 column words per cycle
     - 1.99 words per cycle
   * - Psum-out
     - 2 column words per cycle
     - 1.99 words per cycle
