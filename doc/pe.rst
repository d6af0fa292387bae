Processing element
==================

``bz_pe`` computes one 1-D row primitive per pass. It holds a weight block,
slides a window over one ifmap row and produces ``f * p4`` chain words, one
for each output pixel and group of four output channels. Each chain word is
added to the word arriving from the PE above and passed down the column.

The PE is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bz_pe``
     - pass configuration queue, event counts, instances
   * - ``bz_pe_ctrl``
     - loop counters, issue conditions, chain job for each pass
   * - ``bz_pe_ifmap``
     - ifmap scratchpad (16 entries of 32 bits in flops), arrival and window
   * - ``bz_pe_weight``
     - filter configuration queue, weight loader, ``bz_ram_rf_64x64``
   * - ``bz_pe_mac``
     - four MAC lanes in operand, multiply and accumulate stages
   * - ``bz_pe_chain``
     - psum scratchpad (16 chain words in flops), chain input FIFO, chain adder

Loop and timing
---------------

A pass runs the loop below, one MAC cycle per clock.

.. code-block:: text

   for x in 0 .. f-1              output pixel
     for q in 0 .. p4-1           output-channel group
       for s in 0 .. S-1          tap
         for g in 0 .. ce-1       entry of the position
           for c in 0 .. K-1      channel step of the entry

``K`` is 4 with INT8 weights and 2 with 4-bit weights. In depthwise mode
``K`` is 1 and ``p4`` must be 1. A pixel takes ``T = p4 S ce K`` cycles and a
chain word is finished every ``S ce K`` cycles. The loops carry on from one
pixel, group or pass to the next without a bubble as long as the inputs are
present and the chain is not full.

Each cycle the lanes use the following operands.

.. list-table::
   :header-rows: 1

   * - Mode
     - Activation of lane ``l``
     - Weight of lane ``l``
     - MACs
   * - INT8
     - byte ``c`` of the entry, all lanes
     - byte ``l`` of the 32-bit weight slot
     - 4
   * - 4-bit weights
     - bytes ``2c`` and ``2c + 1`` of the entry
     - low and high nibble of byte ``l``, signed
     - 8
   * - depthwise
     - byte ``l`` of the entry
     - byte ``l`` of the weight slot
     - 4

Pixel ``x`` reads positions ``x U + s``. The entries of a position are ``ce``
consecutive entries of the row, so the entry read is ``s ce + g`` past the
window start. When a pixel ends, the window start moves by ``U ce`` entries.
When the pass ends, it moves to the end of the pass's ``npos ce`` entries.

A fully connected pass is the same loop with ``S = U = 1`` and ``f = npos``,
the positions of the width tile. Its ``ce`` entries per position (up to 8)
fill half of the ifmap scratchpad, so the next position arrives while one
computes. With ``p4 = 2``, ``ce = 8`` and INT8 weights a position takes ``T =
64`` cycles and the block is 256 bytes, so the next pass's weights load into
the other half. ``p4`` of 3 and 4 with ``ce = 8`` fill both halves, and their
passes wait a few cycles at a change for the weights.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - counters, ifmap window read (16:1 mux), weight scratchpad read
   * - operand
     - activation bytes registered, weight word arrives from the macro
   * - multiply
     - two 8x4 products per lane, summed into a 16-bit product
   * - accumulate
     - 32-bit wrapping add, the last sum of a group goes to the psum scratchpad
   * - chain
     - staged word plus chain input into the output register

With INT8 weights the two 8x4 multipliers of a lane take the unsigned low
nibble and the signed high nibble shifted by four, which is one 8x8 product.
With 4-bit weights they take two channels and two signed nibbles. The first
MAC of a group adds to zero instead of the accumulator. A group's sum is in
the psum scratchpad three cycles after its first MAC issues at the earliest,
and on ``o_ps_data`` one cycle later.

Configuration
-------------

``bz_pe_cfg_t`` and ``bz_pe_fcfg_t`` each have a queue of two, the pass in
compute and the next one. The k-th entries of both belong to the same pass.
Both readies are registers. The sequencer forms the products ``npos ce``,
``U ce``, ``S ce`` and ``f p4`` once per pass and sends them in
``bz_pass_cfg_t``, so the 256 PEs hold no multiplier. An assertion compares
each product with its factors when a pass enters the queue.

A pass leaves both queues when its last MAC issues. A pass in which the PE is
not in use (``active`` and ``through`` clear) leaves them at once. A
``through`` pass books ``f p4`` forwarded words with the chain and then
leaves.

Scratchpads
-----------

Weights
~~~~~~~

The weight scratchpad is a 64x64 register file. A block is written in
arrival order, beat ``k`` to word ``base + k``, and read as a stream of 32-bit
slots, one per cycle, slot ``n`` from word ``base + n / 2``. This matches the
block layout, where the four lanes of one cycle are four consecutive bytes.

* A block of at most 256 bytes (``words <= 8``) sits in one half. Small blocks
  alternate between the halves, so the next pass loads while the current one
  computes.
* A larger block takes both halves. Its load waits until the pass in compute
  has issued its last read, and the next block waits for it in turn.
* Beats past the bytes that the pass reads are written but never read.
* A read only goes to a word that is already written, and the word being
  written is never read in the same cycle.

We take the depthwise block as one byte for each lane, tap and entry, byte
``(s ce + g) 4 + l``. The weight region of the interface describes depthwise
blocks as ``p = 4`` blocks and leaves this layout open.

Ifmap
~~~~~

The ifmap scratchpad is a circular FIFO of 16 entries. A half-word of four
entries arrives per cycle. Entries past ``npos ce`` in the last word of a row
are dropped on arrival. ``o_if_ready`` is a register and is high only when
the free space after the current cycle's arrivals and window moves is at
least four entries, so no margin is kept.

The pointers are eight bits wide. When ``U`` is larger than ``S`` the window
start runs ahead of the writes, no entry is held, and entries that arrive
below the window start are written and never read. The next pass's entries
follow directly and are read once the current pass ends.

The FIFO can always take the next half once every position of the window
that has arrived is in use, provided ``ce (S - 1) + 4 <= 16``, ``S ce <= 16``
and ``ce`` is 1, 2, 4 or 8. With ``ce`` of 3, 5, 6 or 7 a half can straddle
two positions. Then the window can hold ``S ce - 1`` entries and still lack
its last one, which needs ``S ce <= 13``. The scratchpad rule of the interface
admits three shapes that break this (``ce`` 3 with ``S`` 5, ``ce`` 5 with
``S`` 3 and ``ce`` 7 with ``S`` 2), and the PE stops on them for good. The
random tests draw only shapes that meet the stricter rule.

Taking the next half is not the same as keeping the rate. When ``S ce`` is
14 or more, the FIFO holds at most one pixel beyond the window in compute,
so a PE takes a half only when it is about to stall, and the other halves of
the same bus word each wait two pixel times. The row stage hands every half
of its head word to one PE before it moves on, so the other PEs of the row
run dry meanwhile. ``make test-top_conv_ce2_s7`` (C 16, M 27, 20x28, 6x7
kernel, ``ce`` 2) is correct in every output and counter but takes 316,432
cycles, about 3% of peak, where a 32-entry FIFO took 16,004 in a trial
build. A 6x6 kernel of the same layer (``S ce`` 12) took 221,943 cycles. A
fix within 16 entries would let the row stage serve a later word for another
PE while one PE waits.

Psum
~~~~

The psum scratchpad holds 16 chain words. A group books a word when its first
MAC issues, so a finished sum always finds room, and the MAC loop stalls when
16 words are booked. The chain frees a word when it sends it.

Chain
-----

Every pass in which the PE is in use or forwards becomes a chain job of
``f p4`` words.

.. list-table::
   :header-rows: 1

   * - PE in the pass
     - Output word
   * - active, row 0 with ``head_zero``
     - own sum, ``i_ps`` is not read
   * - active, otherwise
     - own sum plus the ``i_ps`` word
   * - ``through``
     - the ``i_ps`` word

The chain input is a two-entry FIFO whose ready is the registered full flag.
It is masked by a register that is low in reset and flush, because the FIFO
shows room while it is held in reset. The adder writes the output register
when it is empty or taken, so the column moves one word per cycle.

Flush and reset
---------------

``i_flush`` and ``rst_n`` clear both queues, the ifmap and weight pointers,
the pipeline, the psum scratchpad and the chain. Every ready is low while
either is asserted and rises one cycle after. ``o_idle`` is high when no pass
is queued, nothing is arriving, the pipeline is empty and the chain holds no
word. Scratchpad contents are not cleared.

Events
------

The event outputs are registered and trail their events by one cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Count per cycle
   * - ``o_ev_macs``
     - 4
     - 4 for an issued MAC cycle, 8 with 4-bit weights
   * - ``o_ev_rf_bytes``
     - 7
     - 1, 2 or 4 ifmap bytes plus 4 weight bytes per MAC cycle, 8 per weight beat written, 4 per ifmap entry kept, 16 per chain word staged and 16 per staged word sent
   * - ``o_ev_array_bytes``
     - 6
     - 8 per filter beat, 16 per ifmap half, 16 per chain input word of an active pass
   * - ``o_ev_stall``
     - 1
     - an active pass is queued and its next MAC waits for ifmap entries, a psum word or a chain job

A ``through`` PE is not in use, so the words it forwards are not counted.
Waiting for weights is not counted as a stall.

Verification
------------

The testbench in ``dv/pe`` drives every port of one PE. A reference class
computes the chain words of each pass from the ifmap row, the weight block
and the chain input, using the block layout and arithmetic of the interface.
It fills every byte that the PE must ignore (block padding, row padding) with
random data. Valids have random gaps, and ``i_ps_ready`` has random stalls and
holds of 10 to 80 cycles. Each list also compares the totals of the MAC, RF
and array events with the reference.

The lists of ``pe_rate`` and the second list of ``pe_fc_head`` and
``pe_fc_row`` measure spacing, so they run with no gaps, stalls or holds. A
hold drawn in the list before is cancelled when such a list starts, and the
list fails if ``i_ps_ready`` was low in any of its cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``pe_random_head``
     - 1500 random passes at row 0, with ``head_zero`` set or clear
   * - ``pe_random_row``
     - 1500 random passes at row 5, including ``through`` passes and passes
       in which the PE is not in use
   * - ``pe_interrupt``
     - 40 rounds of flush or reset at a random point, ``o_idle`` right after,
       every ready low in reset, then a clean list from the first cycle after
   * - ``pe_rate``
     - eight passes back to back at row 0 and again at row 7, with every
       input present and no backpressure, chain words exactly ``S ce K``
       cycles apart across pass boundaries
   * - ``pe_shapes_head``, ``pe_shapes_row``
     - ten directed passes at row 0 and at row 9 with random gaps and stalls:
       11x11 stride 4 over 227 positions (INT8, 4-bit and depthwise), 10
       taps at stride 3, woven groups at the scratchpad limits (``ce`` 2 with
       ``S`` 7, ``ce`` 8 with ``S`` 1 and 2, ``ce`` 4), 4-bit weights filling
       the 512-byte block, depthwise stride 2
   * - ``pe_straddle``
     - the three shapes above that straddle positions, expected to fail until
       the legality rule excludes them
   * - ``pe_fc_head``, ``pe_fc_row``
     - fully connected passes at row 0 and at row 6: 48 passes with random
       gaps and stalls (``S = U = 1``, ``f`` 1 to 40, ``p4`` 1 to 4, half of
       them ``ce = 8`` and the rest ``ce`` 1, 2 or 4, INT8 and 4-bit
       weights), then 11 passes with every input present, in which each pass
       must take exactly ``f T`` cycles with ``T = p4 ce K`` and chain words
       must be ``ce K`` cycles apart, also across a pass change between
       blocks of at most 256 bytes

One pass in ten of the random lists is five times as long as the others.
Random shapes cover ``ce`` 1 to 8, ``S`` 1 to 11, ``U`` 1 to 4, ``p4`` 1 to
4, both weight widths and depthwise mode, within the scratchpad rules above.
A random test fails if its list lacks depthwise, 4-bit, whole-scratchpad,
``U > S``, straddling, ``ce`` 8, chain-input or idle passes, or ``through``
passes below row 0.
The assertions at the end of each module check handshake stability, queue and
FIFO bounds, the read and write addresses of the weight scratchpad, reads
that stay inside the loaded block and the arrived window, and the number of
chain words per pass.

The last run with ``BZ_SEED`` 1 gave these results.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Chain words checked
   * - ``pe_random_head``
     - pass
     - 23,513
   * - ``pe_random_row``
     - pass
     - 25,219
   * - ``pe_interrupt``
     - pass
     - 2,451
   * - ``pe_rate``
     - pass, no word off the ``S ce K`` spacing
     - 1,216 (608 at each row)
   * - ``pe_shapes_head``
     - pass
     - 865
   * - ``pe_shapes_row``
     - pass
     - 865
   * - ``pe_straddle``
     - known failure, the PE stops on all three shapes
     - 4 of 18
   * - ``pe_fc_head``
     - pass, no pass off ``f T``, no word off the ``ce K`` spacing, 8 cycles
       in total at changes to or from 384- and 512-byte blocks
     - 3,134
   * - ``pe_fc_row``
     - pass, the same figures
     - 2,590

``make regress`` with ``REGRESS_FIRST=1001``, ``SEEDS=20`` and
``REGRESS_TESTS`` set to the ten PE tests gave these results over seeds 1001
to 1020.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds passed
   * - ``pe_random_head``, ``pe_random_row``, ``pe_stall``
     - 20 of 20 each
   * - ``pe_shapes_head``, ``pe_shapes_row``
     - 20 of 20 each
   * - ``pe_fc_head``, ``pe_fc_row``
     - 20 of 20 each, no word off the ``ce K`` spacing
   * - ``pe_interrupt``
     - 20 of 20
   * - ``pe_rate``
     - 20 of 20, no word off the ``S ce K`` spacing
   * - ``pe_straddle``
     - 0 of 20, the known failure above on every seed
