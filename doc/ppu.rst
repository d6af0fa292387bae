Post-processing unit
====================

``bz_ppu`` takes the final sums of each horizontal pass from the psum-out
engine, requantizes every element to INT8 and writes whole output words to the
GLB. One ``bz_ppu_cmd_t`` describes one pass. The arithmetic is the one in the
"Arithmetic" section of ``interface.rst``, and the port list is the ``bz_ppu``
table in ``microarchitecture.rst``. Pooling and the residual add are not built
in this release.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bz_ppu``
     - command slots, per-column sum counters, write credits, parameter read
       stage, eight element lanes and their sideband pipeline
   * - ``bz_ppu_param``
     - parameter loader on the PPU read port and the double-buffered
       parameter store
   * - ``bz_ppu_lane``
     - six-stage requantization of one element
   * - ``bz_ppu_pack``
     - staging registers, output word assembly, write queue and output slice

The element path is eight lanes wide, which is two chain words, so one psum
word is taken per cycle. ``PPU_LANES`` must be at least eight. Lanes beyond
eight are kept for the pooling pipeline and are not instantiated yet.

A second parameter, ``ARRAY_COLS`` (16 by default), sizes the per-column state:
column counters, parameter store and staging registers. The reduced build
should set it to 4, which cuts the storage to a quarter.

Commands and parameters
-----------------------

Two command slots alternate. A command is taken into the free slot, its
parameters are loaded into that slot's half of the parameter store, and its
sums are accepted once the load is complete. The next command's parameters
therefore load while the current command's sums flow. A slot is released when
the last output word of its command has been written, which is also when
``o_done`` pulses, so a load never meets a read of the same half. A slot that
has taken every sum but is still draining its writes accepts no more sums.

The loader steps through every column ``j < cols`` and group ``q < p4``, one
entry per cycle. It reads ``param_addr[j] + q`` for the groups below ``M4`` and
writes each returned word to store entry ``(slot, j, q)`` three cycles later. An entry holds the four channel records
of the word: bias (32 bits), multiplier (16 bits) and shift. The shift is kept
in 6 bits because it never exceeds 47. The store is 2 x 16 x 4 entries of 216
bits in flops at full size. It has two registered read ports, one for each
chain word of a psum word.

The parameter load is hidden only when the previous command's sums take longer
than ``cols * p4`` cycles plus a few cycles of handover. A pass with few
columns and short rows can wait for its parameters.

Sum order and counters
----------------------

The words of column ``j`` arrive in ``(x, q)`` order, pixel outer and group
inner, and a psum word carries two consecutive chain words of one column. The
columns interleave in any order, so each column keeps its own pixel and group
counters. The counters of the first chain word give the second by one step,
and the command ends when every column below ``cols`` has sent its last chain
word ``(f - 1, p4 - 1)``. The counters are then cleared for the next command.

Element pipeline
----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - handshake, column counters, parameter store read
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
   * - L6
     - clamp to ``[clamp_lo, clamp_hi]``, zero for channels at or above ``m``
   * - pack
     - staging write, word assembly, write queue push

The rounding takes the floor of ``u / 2^shift`` from the arithmetic shift and
adds one when the bit below the result is set and either a lower bit or the
result's own low bit is set. This is round half to even for both signs. A
shift of zero has no round bit.

Output words
------------

Chain word ``(x, q)`` of column ``j`` is the 4-byte entry ``x mod 8`` of the
output word at ``out_addr[j] + q * group_pitch + x / 8``. The GLB macros have
no write mask, so each ``(j, q)`` collects its entries in a staging register,
``ARRAY_COLS`` x 4 words of 256 bits in all. The word is written when entry 7 arrives or
when ``x = f - 1``, and in the latter case the entries past the row end are
written as zero. The finished word is assembled from the staging register and
the arriving entry in the same cycle, and when both chain words of a psum word
fall into one output word the first one is forwarded to the second.

Two words can finish in one cycle, so the write queue takes two pushes and
hands one word per cycle to a two-entry register slice that drives the write
port. The slice keeps the queue's read multiplexer out of the GLB arbitration
path. A psum word is accepted only when the queue has room for every word that
it can finish, counting the words still in the pipeline. The pipeline itself
never stalls. The queue has 16 entries because with ``p4 = 4`` every column
finishes four words within two psum words at each eighth pixel, and these
bursts overlap when the columns interleave. An 8-entry queue lost cycles in the
rate check of the reduced build.

Groups past M4
--------------

When ``M4 = ceil(m / 4)`` is not a multiple of ``p4``, the last output-channel
block names groups ``group[j] + q >= M4``. Their parameter words can lie past
the end of the parameter array and their output words past the output tile
buffer, so these groups are neither read nor written. When a command is taken,
we store for each column the number of its groups below ``M4``, which is
``min(p4, M4 - group[j])`` and zero when ``group[j] >= M4``. The loader steps
over the other entries without a read, and the intake marks each chain word as
in range or not.

A chain word past ``M4`` still goes through the lanes at full rate, but it
writes no staging entry and finishes no output word. A column can therefore
end, and a command can end, on a psum word that writes nothing. The command's
last psum word then queues a done marker instead of a word. The marker passes
the output slice without a GLB request and pulses ``o_done``, so ``o_done``
still follows the last real write, and a command with no real word completes
too. Every column end that writes nothing reserves a queue entry for the
marker, and the entry is returned one cycle later unless that psum word ended
the command. This keeps the column reduction that finds the command end out
of the credit adder.

Size and timing
---------------

The unit has about 51,000 flops at full size (generic Yosys synthesis) and
19,000 in the reduced build with ``ARRAY_COLS = 4`` (ASAP7 mapping). Most of
them are the parameter store, the staging registers and the write queue. This matters for the unit-by-unit layout, and a single-ported RAM
behind a wrapper could replace the parameter store in a later release.

We mapped ``bz_ppu_lane`` alone to the ASAP7 RVT slow-corner libraries with
Yosys and ABC and timed it with OpenSTA before placement, with an ideal clock
of 1,876 ps. The worst path, through the partial products, arrives at 1,490 ps
against 1,746 ps required (356 ps of slack).

The reduced build of the whole unit (``ARRAY_COLS = 4``, eight lanes) maps to
about 110,500 cells, of which the eight lanes take about 30,000. After OpenROAD
global placement, ``repair_design`` and ``repair_timing`` with the same ideal
clock, setup timing was met with 2.1 ps of slack. The worst path runs from the
pack stage's sideband through the staging write enables. The margin is small,
and a layout run should check it again after clock tree synthesis. The unit is
well above the 40,000-cell budget of a unit-by-unit layout.

Flush and reset
---------------

``i_flush`` clears the slots, counters, pipeline valids, loader and write queue
in one cycle. ``o_cmd_ready`` and ``o_psum_ready`` are low while it is high and
while ``rst_n`` is low. Staging registers are not cleared, because every
output word is built only from entries written for it. Parameter reads issued
before the flush return and are ignored. A pending GLB request is withdrawn.
``o_idle`` is high when no slot holds a command and the loader has no read in
flight.

Verification
------------

``tb_bz_ppu`` generates random commands (1 to 16 columns, ``p4`` 1 to 4, rows
of 1 to 20 pixels) with random parameters and sums. The parameters include
shifts of 0, 47 and small shifts with unit multipliers that give exact
halves, multipliers of 0, 1 and 65535, sums near both int32 limits, random
clamps and ``m`` values that zero part of the channels. The testbench model is
written in SystemVerilog with 64-bit integers and computes the rounding from
an explicit remainder. Every GLB write is compared with the model's word for
that address, and each ``o_done`` must follow the last word of its command.

The output groups of a command are drawn in three ways:

* four commands in ten take any ``m`` up to 256 and any first group per
  column, so some columns run past ``M4`` and some lie wholly above it,
* five in ten place every column on a block boundary ``mb * p4``, half of
  them in the last block, with ``M4`` not a multiple of ``p4`` when ``p4 > 1``,
* one in ten has ``m`` of 1 to 4 and every group at or above ``M4``, so the
  command has no word to read or write.

The model expects no output word and no parameter read for a group at or
above ``M4``. A write with no expected word fails, as does a parameter read
that is not still due for the oldest command with reads due, so a read past
``M4`` or a second read of one word is caught. Each ``o_done`` must also come
after every parameter read of its command.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Contents
   * - ``ppu_random``
     - 1
     - 150 random commands with backpressure on all ports, flush in traffic,
       reset in traffic with a command in the first cycle after reset, rate
       check
   * - ``ppu_random_s5``
     - 5
     - the same sequence on another seed
   * - ``ppu_small``
     - 3
     - the same sequence with ``ARRAY_COLS = 4``

The rate check runs six commands with every column in use and 64 to 72 pixels
with no backpressure, and requires one psum word per cycle from the first
accepted word to the last.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Rate phase
   * - ``ppu_random``
     - fail, rate check only
     - 10,512 psum words in 10,516 cycles
   * - ``ppu_random_s5``
     - pass
     - 8,560 psum words in 8,560 cycles
   * - ``ppu_small``
     - pass
     - 2,536 psum words in 2,536 cycles

The rate check of ``ppu_random`` loses four cycles at the end of a command
with ``p4 = 4``, ``f = 65`` and every group below ``M4``. Each ``(j, q)``
then finishes one word at pixel 63 and another at pixel 64, so the last two
pixels of all 16 columns produce 128 writes in about 64 psum words. The write
port takes one word per cycle and the queue holds 16, so the intake must wait.
A run of six such commands loses 19 cycles. The limit is open, and every other
check of ``ppu_random`` passes.

Each test also counts the model's corner cases and fails if one is never
reached: shift 0, shift 47, ties rounded down and up, saturation high and low,
both clamps, zeroed channels, unsaturated results, a group past ``M4``, a
column cut by ``M4``, a column wholly past it and a command with no real
word. Run a test with ``make
test-<name>``.
