Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. A harness
instantiates the RTL as it ships, drives its inputs freely, constrains them
only by the rules that the connected units follow by specification, and
checks immediate assertions, the form that Yosys reads. The RTL is read with
``SYNTHESIS`` defined, so its own concurrent assertions stay out of the
proofs. Internal signals are read by hierarchical reference and never
changed.

Every task is one make target ``formal-<proof>-<task>``. A proof task passes
only when sby reports a proof. A bounded task passes only when its check
finds no counterexample, its cover task ``<task>_cover`` passes, and its
depth is greater than the cycle ``DONE_BY`` by which its harness asserts
that every run has ended. A failed, undecided or timed-out task fails the
target (``FORMAL_TIMEOUT``, 1,800 s by default). ``make formal`` runs every
task of ``FORMAL_PROOFS`` and the three harness simulations. It runs outside
CI because it takes far longer than the ten minutes CI aims at.

Each property is checked on a free choice of one request, word or beat. The
harness picks it with a free input at its handshake and follows it with
small counters, so a proof over the tracked item holds for every item. Data
words are tracked by marks in bits that the design only moves. A marked word
carries a one in bit 0 (first word) or bit 1 (second word), and every other
word carries neither. The NoC stages and the DMA never look into tensor
data, so a marked word stands for any word.

Global buffer
-------------

``bz_glb_formal`` drives all eight ports of ``bz_glb``. Its only
constraints are the requester rules of the buffer note: addresses in range,
writes only on the three writer ports, and a refused request held with the
same write flag and address unless ``i_flush`` is high. Write data is free
and the bank macros are black boxes with free read data, because no
property depends on data. Every task uses ``smtbmc bitwuzla``, and the depth
is the induction length.

.. list-table::
   :header-rows: 1
   :widths: 16 40 12 10 22

   * - Target
     - Property
     - Size
     - Depth
     - Simulation twin
   * - ``formal-glb-order``
     - Two requests of different ports to one word, one of them a write, are
       granted in handshake order. A grant reaches its bank with the
       request's word and write flag. No grant without a request, and at
       most two requests per port.
     - 8 ports, 8 banks
     - 4
     - ``a_second_after_first``, ``a_grant_needs_request`` (the bank check
       has none)
   * - ``formal-glb-arb``
     - A request that ``bz_rr_arb`` keeps seeing is granted before eight
       other grants are accepted.
     - the arbiter, 8 requesters
     - 2
     - ``a_granted_within_n``
   * - ``formal-glb-age``
     - A head that its bank's arbiter refused asks again in the next cycle,
       and an arbiter accepts a grant in every cycle with a request. While a
       tracked request waits, it or a request that arrived before it is a
       head that asks its arbiter.
     - 8 ports, 8 banks
     - 2
     - ``a_refused_asks_again``, ``a_accept_with_request``,
       ``a_head_before_first_asks``, ``a_arrival_order_transitive``
   * - ``formal-glb-count``
     - Given the progress step, every request is granted within 128 cycles
       of its handshake.
     - 8 ports, 8 banks
     - 4
     - ``a_first_granted_within_bound``, ``a_ahead_in_range``

The 128-cycle bound of the buffer note is proved in three parts. The
progress step says that while a tracked request waits, it or a request ahead
of it is granted in every eight cycles. The age task gives, in every cycle,
a head that asks its arbiter and is the tracked request or arrived before
it. That head keeps asking and its arbiter accepts a grant in every cycle,
so the arbiter task grants it within eight cycles unless another request
ahead of the tracked one goes first. Either grant is progress. This
composition is an argument of this note, not a task, and its simulation
form is ``a_progress_within_eight``. The count task then assumes the
progress step and the request counts that the order task proves. At most
15 requests are ahead of a new one (two in every other port, one in its
own), so 16 spells of at most eight cycles give 128. No task assumes
anything of the count task, and the arbiter task assumes only that its
request is held, which the age task proves.

The order task is made inductive by invariants on the request skids and the
tracked entries. The age task keeps its own arrival order of the sixteen
skid entries and proves it strict, transitive and followed by every
same-word wait and by the younger entry of each port. A strict order has a
first entry, which waits for nothing and is its port's head. The age task
proves the skid invariants too, so it assumes nothing.

Eight banks cover the shipped 32 for these reasons. The banks' arbiters are
identical and independent, and eight banks give every partition of the
eight port heads into banks, so every pattern of contention at 32 banks
appears at 8 up to a renaming of banks. The bank count changes nothing else
in the ordering logic, which compares whole word addresses. The arbiter task
takes any request pattern and any accept, which covers every bank's
instance.

Multicast
---------

The multicast proof is split at the bus between the global stage and a row
stage. Both halves check the same properties of a tracked word:

* it is delivered only where its IDs match, to every such unit once and in
  order;
* a later tracked word is not delivered while the earlier one is still owed;
* nothing is owed once the stages hold no word.

The sender may issue any sequence of configuration words, markers and data
words of the three defined kinds with any field values, and holds a refused
word (``bz_noc_formal_source``, shared by every NoC harness). IDs are thus
programmed freely in convolution and depthwise mode, every PE ready is free,
and flush and reset may come in any cycle. The harness keeps its own copy of
the tracked PE's IDs or the tracked row's route, committed at each marker,
and computes the expected targets from the matching rules of the NoC note.
It takes the depthwise residue with a modulo of its own, not with the
stage's digit sums, for strides 1 to 4 as the legality rules allow.

============================== ====================================== ========================= =====
Target                         From, to                               Size                      Depth
============================== ====================================== ========================= =====
``formal-noc-global_ifmap``    feeder to one row stage, ifmap bus     2 rows                    2
``formal-noc-global_filter``   feeder to one row stage, filter bus    2 rows                    2
``formal-noc-row_ifmap``       row stage input to one PE, ifmap bus   any row index, 2 columns  2
``formal-noc-row_filter``      row stage input to one PE, filter bus  any row index, 2 columns  2
============================== ====================================== ========================= =====

All four are k-induction with ``smtbmc bitwuzla``. The global-stage proof
shows that a row receives exactly the control words and the data words of
its route, once and in order (rows in use and matching group, or in
depthwise mode the rows in use whose filter row equals the padded row
modulo the stride). The row-stage proof shows that the tracked PE receives
exactly the matching data words of that stream. Together they give delivery
from feeder to PE, because a row sees every control word in feeder order
and the data words it does not receive change no IDs. The invariants tie
the stages' IDs, advanced over their queues, to the harness copies.

The global stage routes by row index alone and the row index of the row
stage is free, so two rows show a tracked row beside a neighbour that holds
the bus word back. The columns of a row stage are identical and joined only
by the rule that the next offer loads when every flag has cleared, which two
columns exercise. Columns 8 to 15
take their IDs from the second column word, which a two-column row does not
use, so that path is covered in simulation only. The end-to-end harness
``bz_noc_formal`` (global stage and two row stages of a 2 x 2 array) is not
proved and runs in simulation only. The simulation twins are
``a_first_once_in_order``, ``a_second_once_in_order``,
``a_second_after_first`` and ``a_nothing_lost`` of ``bz_noc_formal_track``.

Sequencer
---------

At the end of every tile ``bz_seq_pass`` offers a tile mark to the
four-entry mark queue of ``bz_seq`` and waits in ``ST_MARK`` while the queue
is full. The store side takes a mark once the PPU has finished its tile, and
a PPU command of tile ``t`` leaves its two-entry queue only while ``t`` less
the store reads is below ``out_buffers`` (2 with a double output buffer,
else 1). We prove that the wait never happens.

``bz_seq_pass_formal`` instantiates ``bz_seq_pass`` (with ``bz_seq_build``),
``bz_seq_queue`` and the mark queue as ``bz_seq`` connects them, at full
size (16 x 16 array, the counter widths of ``bz_seq``). The layer and its
derived counts, the walker's tile and valid, every command ready, the load
counts and the ring ready are free in every cycle. One free input takes the
oldest mark in any cycle, and another ends a store read in any cycle in
which fewer reads than taken marks have ended. The other rules are:

* reset in the first cycle;
* a layer starts only while the pass generator is idle and every command
  queue and the mark queue are empty, because ``bz_seq`` accepts the next
  layer only after the last store of the previous one;
* the read count is cleared at the start. ``bz_seq`` clears it a few cycles
  later at the handover, but the walker gives the layer no tile before the
  handover.

With ``T`` the pass generator's tile and ``s`` the store reads, the
invariants tie the queued marks to ``T`` less the marks taken, keep the two
queued PPU commands within one tile of each other and of ``T``, and keep the
oldest queued tile at most two tiles ahead of ``s``. At the mark of tile
``T`` the queue therefore holds only tiles ``T - 1`` and ``T``, ``s`` is at
least ``T - 3``, and at most three marks wait. The flags of both queues are
asserted too, because the RTL's own assertions are left out.

The parameter load of ``bz_seq_load`` is the first load of a layer. The
unit enters ``LD_PARAM`` from ``LD_IDLE`` through ``LD_HANDOVER`` and waits
there only if its output slice still holds a load or the slot ring has no
room to track one. ``bz_seq_load_formal`` instantiates ``bz_seq_load`` and
``bz_seq_ring`` as ``bz_seq`` connects them, at 32 banks, with every other
input free. Its one rule beyond reset is that a layer starts only while the
load unit is idle and offers no load. That rule is the premise that the DMA
has taken every load of the previous layer before ``bz_seq`` accepts the
next one. It is argued in the verification note ("Code coverage") and
asserted in simulation, and it is not proved. The invariants keep the
slice and the ring's in-flight queue empty in ``LD_HANDOVER`` and
``LD_PARAM``.

========================= ================================================ ==============================
Target                    Property                                         Method
========================= ================================================ ==============================
``formal-seq-mark``       a mark offered by ``bz_seq_pass`` is taken in    k-induction, depth 4,
                          the same cycle (16 x 16, full counter widths)    ``smtbmc bitwuzla``
``formal-seq-mark_reach`` a mark arrives with three marks queued and the   bounded, depth 45,
                          PPU queue full (same harness)                    ``abc bmc3``
``formal-seq-param``      the parameter load is accepted in the first      k-induction, depth 4,
                          cycle of ``LD_PARAM`` (32 banks)                 ``smtbmc bitwuzla``
========================= ================================================ ==============================

The reach task shows that the bound of three is tight. It asserts the
opposite and passes only when that assertion, and no other, fails. It is a
search for one trace, not a bound on every run, so its depth of 45 needs
only to pass the step at which the trace is found (step 37). The simulation
twin of the mark property is ``a_mark_never_waits`` in ``tb_bz_seq``, which
every sequencer unit test runs. The parameter-load property has no twin,
and its premise is asserted there as ``a_loads_taken_at_accept``.

DMA beats
---------

``bz_dma_formal`` wraps the whole ``bz_dma`` at the smallest size at which
transfers collide, set by parameters of the shipped RTL: two tensor reads in
flight (``MAX_READS``), a read buffer of 16 beats (``RBUF_DEPTH``, its least
legal depth) and two write bursts in flight (``MAX_WRITES``). Commands are
single rows of one or two whole beats, so a load is one two-beat burst, or
two one-beat bursts where it crosses a 512-byte block.

The harness plays the units around the DMA by these rules:

* The AXI slave returns the bursts of one ID in order with ``RLAST`` on the
  last beat and lets the two IDs interleave. It answers a write only after
  its address and last data beat, and holds a refused beat or response.
  Responses are OKAY, SLVERR or DECERR, chosen freely.
* The GLB store port returns read data in order, at least four cycles after
  the handshake, and reads issued before a flush still return.
* ``ARREADY``, ``AWREADY``, ``WREADY``, both GLB readies and the cycles in
  which an R beat, a write response or a GLB return is presented are free
  within these rules. A cycle that holds any transfer back is a held cycle,
  and a run may have up to ``STALLS`` of them before cycle ``STALL_UNTIL``,
  on any number of channels at once. From then on every request is answered
  as soon as the rules allow.
* Commands are rows from beat-aligned addresses in the first 4 KiB page into
  whole GLB words, so beat ``k`` of a load is GLB word ``glb_addr + k``. A
  run has the commands that the settings below give, of one layer tag, on
  disjoint DRAM bytes and GLB words. The record port is idle, and the
  command valids of the engine a task does not use are tied low.
* Data words are zero except for their mark bit, which lets the data paths
  fold away.
* Cycle 0 is reset. Command starts and the flush are free in cycles 1 to 3.
  From cycle 4 no new command starts and a refused one is held. A flush
  then comes only after an error report, as ``bz_cmd`` sends one, and at
  the latest ``FLUSH_WAIT`` cycles after it.

A session is the time between flushes, and responses to transfers cut by a
flush belong to no layer of the session. The tasks check:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Task
     - Property
     - Simulation twin
   * - read
     - A tracked tensor R beat is written to the GLB at most once, only at
       its word, and only if neither it nor an earlier beat of its load had
       an error response. A good beat is written by the time its load is
       done.
     - ``a_beat_once_at_word``, ``a_beat_by_load_done``
   * - write
     - A tracked GLB word read for a store becomes at most one W beat with
       strobes set, after the word returned. Until an error response of the
       layer it is the W beat at its place in the session's order, every W
       beat of the session's stores has all its strobes, and the word has
       left by the time its store is done.
     - ``a_word_once``, ``a_word_in_order``, ``a_word_at_its_beat``,
       ``a_full_strobes``, ``a_word_by_store_done``
   * - both
     - No tensor read burst, write burst or strobed W beat is presented for
       the first time later than the cycle after the layer's first error
       response, read or write. A refused W beat is presented again
       unchanged. By cycle ``DONE_BY`` no command, AXI transaction, GLB read
       or error report is outstanding, so every write burst whose address
       was presented got all its beats, with zero strobes after an error.
     - ``a_no_read_after_error``, ``a_no_write_after_error``,
       ``a_w_held``, ``a_run_ends``

A W beat presented before a flush stays valid with its data and strobes
until it is accepted ("Errors" in the interface specification), so it can be
accepted after the flush. The harness marks such a beat while its trackers
restart and leaves it out of the new session. The other beats of bursts cut
by a flush carry zero strobes and come before the next session's first
store, because the DMA takes no store from the flush until it is quiet.

The harness runs in two settings, each a pair of read and write tasks in
``dma.sby``. The checks use ``abc bmc3``, except ``read_stall``, and the
cover tasks ``smtbmc bitwuzla``. ``read_stall`` runs on ``smtbmc
bitwuzla`` because ``abc bmc3`` slowed down sharply in frames 15 to 21 of
that task, while bitwuzla cleared them in about 7 minutes.

================================ ================================ ==================== ========== ======= =====
Tasks                            Commands                         Held cycles          FLUSH_WAIT DONE_BY Depth
================================ ================================ ==================== ========== ======= =====
``read``, ``write``              two loads and a descriptor       up to 3, in cycles   8          36      37
                                 fetch, or two stores             1 to 3
``read_stall``, ``write_stall``  one load and a descriptor        up to 5, in any      2          31      32
                                 fetch, or one store              cycle
================================ ================================ ==================== ========== ======= =====

These are bounded model checks, not proofs. The depth holds every run of the
harness, because the harness asserts in the same check that every run has
ended by ``DONE_BY`` (``a_run_ends`` in simulation), and the depth is
``DONE_BY + 1``. The value of ``DONE_BY`` comes from the longest run we
traced, with margin, and the assertion, not the estimate, is what the check
relies on:

* First pair. In a run of two stores the second is taken in cycle 4, its
  GLB word is read in cycle 8 after the first store's words and returns in
  cycle 12, its W beat leaves in cycle 15 and its response comes in cycle
  16. An error on it is reported two cycles later, the flush may wait eight
  cycles more, and the DMA is quiet a few cycles after the flush, near
  cycle 30. ``DONE_BY`` is 36, and the read side passes the same assertion.
* Stall pair. One store ends a few cycles earlier than two, because its GLB
  reads wait behind no other store, and the flush wait of two takes six
  cycles off. Each held cycle can delay the rest of a run by about one
  cycle, which puts the end near cycle 26. ``DONE_BY`` is 31.

The stall runs are kept this small so that the check reaches its last
frame, because the number of commands and the flush wait set the time per
frame far more than the number of held cycles. With one store, five held
cycles is the least number at which a strobed W beat can be held across a
flush. The beat after the failing burst is presented by the cycle of that
burst's error response, the flush comes three cycles after the response at
the earliest, and the beat must still wait in the cycle after the flush.
Two loads or two stores under late backpressure, and a flush three to eight
cycles after the report under late backpressure, are left to
``formal_dma_sim``.

The cover tasks show the tracked event reached at the colliding sizes. In
the first pair, ``read_cover`` reaches the tracked beat accepted on R and
written to the GLB while two tensor bursts are open, written while both
loads are held, and a two-beat tensor burst accepted on AR while another is
open. ``write_cover`` reaches the tracked word leaving on W while two write
bursts are open and while both stores are held, and a two-beat burst
accepted on AW while another is open. ``make formal-dma-read`` and ``make
formal-dma-write`` reach every one. The stall covers were reached at the
steps below, ``read_stall_cover`` with ``sby`` alone (121 s) because the
make target runs a cover task only after its check passes.

* ``read_stall_cover``: the tracked beat accepted on R while two tensor
  bursts are open, a tensor AR accepted after ``ARREADY`` was held low while
  another burst is open, and the last beat of a two-beat burst accepted
  after an R beat was held back between its beats (step 7). The tracked
  beat written to the GLB in the cycle after its ready was held low, and
  after all five held cycles (step 10). The tracked beat, the last of a
  two-beat burst held back after its first beat, written (step 11).
* ``write_stall_cover``: the tracked word read from the GLB in the cycle
  after the store port's ready was held low (step 5). An AW accepted after
  ``AWREADY`` was held low while another burst is open (step 7). The
  tracked word leaving on W while two bursts are open, and after all five
  held cycles (step 11), and as the last beat of its burst after ``WREADY``
  was held low (step 12). A write response taken after the slave held it
  back, with two bursts open (step 13). A strobed W beat accepted in the
  session after the flush that it was held across (step 17).

The harness leaves out the record port, resets after cycle 0, rows of
several chunks, unaligned bases, ``glb_offset``, ``pack1``, rings, more than
one layer tag, and the full sizes of 32 reads and 512 beats. Those are
covered by the DMA testbench in simulation only.

SECDED codec
------------

``bz_secded_enc`` and ``bz_secded_dec`` are the codec of the later SECDED
work and no unit uses them yet. ``bz_secded_formal`` encodes a free data
word and decodes it as encoded, with one inverted position and with two
distinct inverted positions. A fourth decoder takes a free received word of
its own. Positions are free inputs below the codeword width, data bits
first. The harness checks:

* the clean codeword gives its data, a zero syndrome and neither flag;
* one inverted position gives the original data with ``o_corrected`` and
  without ``o_uncorrectable``;
* two inverted positions give ``o_uncorrectable`` without ``o_corrected``;
* for any received word the flags never rise together. With neither flag
  the word is a codeword and its data passes unchanged. With
  ``o_corrected`` the corrected data and its check bits lie at distance one
  from the word. With ``o_uncorrectable`` neither the word nor the word with
  a free probe position inverted is a codeword.

The last property judges the decoder against the encoder's code alone, so
it reaches syndromes of three or more inversions that match no column. The
codec has no state, so a k-induction proof of depth 1 (``smtbmc
bitwuzla``) covers every data word and every choice of positions. Each
target runs its cover task ``<task>_cover`` after the proof and passes only
when both pass. The covers reach a corrected data bit, a corrected check
bit, two inverted data bits, a data and a check bit, two check bits, and an
uncorrectable word with an odd syndrome.

===================== ======= =====
Target                Code    Depth
===================== ======= =====
``formal-secded-w64`` (72,64) 1
``formal-secded-w32`` (39,32) 1
===================== ======= =====

The proofs take the encoder's matrix as given. A matrix that differs from
the column rule of ``bz_secded_pkg`` but still has distinct odd-weight
columns passes them, and ``lib_secded_72_64`` and ``lib_secded_39_32``
catch it against the bench's own matrix.

Simulation of the harnesses
---------------------------

The concurrent SVA twins named above run in Verilator under random stimulus
that keeps the same rules, and the stimulus checks the harness rules as
assertions. The arbiter's fairness also runs in every simulation that
contains ``bz_rr_arb``, as its own ``a_granted_within_n``.
``formal_dma_sim`` runs both DMA engines together (two loads, two stores and
a descriptor fetch), with a wider stall rule than the stall tasks: up to
eight held cycles in any cycle, the flush up to eight cycles after the
report, and a stall rate drawn per run. The GLB, NoC and parameter-load
tasks have no cover task, and the counts below show the tracked GLB and NoC
events reached in simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Test
     - Run
     - Result
   * - ``formal_glb_sim``
     - 8 banks, 40,000 cycles, 16 resets
     - pass, 1,330 tracked grants, 119 ordered pairs, worst wait 25 cycles
   * - ``formal_noc_sim``
     - 2 x 2 array, 60,000 cycles, 150 resets
     - pass, 90 ifmap and 81 filter words delivered whole, 70 and 59 ordered
       pairs
   * - ``formal_dma_sim``
     - 3,000 runs of 48 cycles, seed 1
     - pass, 1,180 tracked beats written and 1,205 tracked words sent (278
       and 264 of them after a held ready), 201 read and 110 write error
       responses, 1,078 runs that spent the whole budget, every run ended by
       cycle 35

Seeds 2 to 9 of ``formal_dma_sim`` also pass, with every run ended by cycle
37. No random run held a strobed W beat across a flush, so that case is
reached only by ``write_stall_cover``.

Planted faults
--------------

Each harness was shown to fail on a fault planted in a copy of ``rtl/``.
``make formal-mutant-<name>`` applies one row of ``dv/formal/mutants.txt``
and runs the proof's assertions as a bounded check from reset to depth 16,
so that a caught fault comes with a trace. ``make formal-mutants`` runs them
all, and every fault was caught in one run of 392 s. The two DMA faults
were caught again on the present harness.

* ``glb_order_read`` makes a same-word wait need two writes (``bz_glb.sv``
  line 123). ``formal-glb-order`` fails, the second request granted first.
* ``glb_fixed_priority`` stops the bank arbiter accepting (line 184).
  ``formal-glb-age`` fails, a bank with a request accepting no grant.
* ``glb_wait_kept`` never clears a same-word wait (line 130).
  ``formal-glb-age`` fails, with no request ahead of the tracked one asking.
* ``glb_arb_keeps_winner`` leaves the ``bz_rr_arb`` pointer on the winner
  (line 37). ``formal-glb-arb`` fails, a held request passed by more grants
  than the bound allows.
* ``noc_dw_group`` makes the row match ignore depthwise mode
  (``bz_noc_row.sv`` line 207). ``formal-noc-row_ifmap`` fails, a depthwise
  word dropped while a later word is delivered.
* ``noc_sent_lost`` makes the global stage forget which rows took a filter
  word (``bz_noc.sv`` line 123). ``formal-noc-global_filter`` fails, a row
  taking one word twice.
* ``dma_rd_error_forgotten`` makes a load forget its earlier error beat
  (``bz_dma_rd_data.sv`` line 279). ``formal-dma-read`` fails, the next beat
  of the load written to the GLB.
* ``dma_wr_word_kept`` puts the store realigner's full-word test off by one
  (``bz_dma_wr_data.sv`` line 383). ``formal-dma-write`` fails, the tracked
  word leaving twice and out of its place.

The sequencer harnesses were run against faults by hand with ``abc bmc3``,
outside ``make formal-mutants``. With the PPU release gate of
``bz_seq_queue`` widened from two tiles to three, the mark harness failed in
step 28, and without its invariants it found a mark waiting in step 46
(the same reduced harness passed 56 steps on the unchanged RTL). Without
its start rule, the parameter-load harness failed in step 7, and without
its invariants it found the parameter load waiting in step 8. In
simulation, ``seq_conv`` fails ``a_mark_never_waits`` with a two-entry mark
queue. With three entries the unit tests pass, so only the reach task shows
three marks waiting.

The SECDED harness was run by hand against five faults in copies of the
codec, outside ``make formal-mutants``. Both proofs and both unit tests
fail when the decoder also takes every odd syndrome as corrected, corrects
only check bit 0 or returns the data uncorrected, and when the data columns
start at weight one. With ties of the column rule going to the highest
value, the proofs pass, because the matrix is still a SECDED code, and both
unit tests fail on the syndromes of single inversions.

Results
-------

Times are wall clock as each target printed them on a shared machine. A
k-induction task runs its base case and its step on two cores, and a bounded
DMA target runs its check and then its cover task.

==================================== ============================================= =======
Target                               Result                                        Time
==================================== ============================================= =======
``formal-glb-arb``                   proof                                         2 s
``formal-glb-order``                 proof                                         9 s
``formal-glb-age``                   proof                                         92 s
``formal-glb-count``                 proof                                         15 s
``formal-noc-global_ifmap``          proof                                         3 s
``formal-noc-global_filter``         proof                                         2 s
``formal-noc-row_ifmap``             proof                                         12 s
``formal-noc-row_filter``            proof                                         3 s
``formal-seq-mark``                  proof                                         5 s
``formal-seq-mark_reach``            bound reached in step 37                      23 s
``formal-seq-param``                 proof, given the start rule                   2 s
``formal-dma-read``                  bounded to depth 37, covers reached           414 s
``formal-dma-write``                 bounded to depth 37, covers reached           316 s
``formal-dma-write_stall``           bounded to depth 32, covers reached           1,282 s
``formal-dma-read_stall``            bounded to depth 32, covers reached           730 s
``formal-secded-w64``                proof, 6 covers reached                       38 s
``formal-secded-w32``                proof, 6 covers reached                       9 s
==================================== ============================================= =======

The GLB and NoC rows come from one ``make formal`` run at a load average
near 24 on eight cores, which predates the sequencer tasks and the present
DMA harness. The sequencer rows were run alone, one after the other, at a
load average near 12. The DMA rows are from the present harness, one target
at a time, the stall targets with ``FORMAL_TIMEOUT`` at 2,700 s.
``formal-dma-write`` and the stall targets ran at a load average near 13,
and ``formal-dma-read`` beside the sign-off of two layouts. The check of
``formal-dma-write_stall`` took 719 s and its cover task 561 s.
``formal-dma-read_stall`` ran alone on one core beside layouts, its check in
617 s of solver time (frames 15 to 21 took 32 to 97 s each) and its cover
task in 106 s.

The SECDED rows were run one after the other at a load average near 24,
each time including its cover task.

No complete ``make formal`` has been run on the present harnesses, so this
note gives no time for the whole target. The thirteen tasks of
``FORMAL_PROOFS`` other than the SECDED ones add up to 898 s in the table
above, and the two SECDED tasks to 47 s. That sum adds times
measured apart and at different loads, leaves out the three harness
simulations, and is not the wall clock of a parallel run.

Not proved
----------

* The stall tasks are not in ``FORMAL_PROOFS``, so ``make formal`` does not
  run them. They take 730 s and 1,282 s.
* The DMA checks are bounded, at two reads and two write bursts in flight
  with single-row commands of one layer. At that size transfers are held
  back only in cycles 1 to 3, and backpressure in any cycle is checked at
  one command only. The other DMA cases listed above run in simulation
  only.
* The parameter-load proof rests on its start rule, which is asserted in
  ``tb_bz_seq`` and not proved.
* NoC columns 8 to 15 and the end-to-end multicast harness are covered in
  simulation only.
* The composition of the GLB progress step is an argument of this note.
* The SECDED proofs take the encoder's matrix as given and hold at the two
  widths in use, (72,64) and (39,32). The column rule is checked by the unit
  tests only.
