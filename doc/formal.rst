Formal proofs
=============

``make formal`` runs SymbiYosys on harnesses in ``dv/formal``. A harness
instantiates the RTL as it ships, drives its inputs freely, constrains them
only by the rules that the connected units follow by specification, and
checks immediate assertions, the form that Yosys takes. The RTL is read with
``SYNTHESIS`` defined, so its own concurrent assertions stay out of the
proofs. Internal signals are read by hierarchical reference, never changed.

Every proof task is one make target ``formal-<proof>-<task>``. A proof task
passes only when sby reports a proof (k-induction here). A bounded task
passes only when its bounded model check finds no counterexample, its cover
task passes, and its depth is more than the cycle by which its harness
asserts that every run has ended (see "DMA beats"). A failed or undecided
task and a task that runs past ``FORMAL_TIMEOUT`` (1,800 s) fail the target.
``make formal`` runs them all and the three harness simulations.

Tracked requests and words
--------------------------

Each property is checked on a free choice of one request, word or beat, not
on all of them at once. The harness picks it with a free input at its
handshake and then follows it with small counters. Because the choice is
free, a proof over the tracked item covers every item.

Data words are tracked by marks in bits that the design only moves. A marked
word carries a one in bit 0 (first word) or bit 1 (second word) of every
unit it is delivered in, and the unit index above them. Every other data word
carries neither mark. The NoC stages and the DMA never look into
tensor data, so a marked word stands for any word.

Global buffer
-------------

``bz_glb_formal`` drives all eight ports. The requester rules of the buffer
note are the only constraints: addresses in range, writes only on the three
writer ports, and a refused request held with the same write flag and address
unless ``i_flush`` is high. Write data is free and the bank macros are black
boxes with free read data, because no property depends on data.

.. list-table::
   :header-rows: 1

   * - Target
     - Property
     - Size
     - Method
   * - ``formal-glb-order``
     - Two requests of different ports to one word, one of them a write, are
       granted in handshake order. A grant reaches its bank with the
       request's word and write flag. No grant without a request, at most
       two requests per port.
     - 8 ports, 8 banks
     - k-induction, depth 4
   * - ``formal-glb-arb``
     - A request that ``bz_rr_arb`` keeps seeing is granted before eight
       other grants are accepted.
     - the arbiter alone, 8 requesters
     - k-induction, depth 2
   * - ``formal-glb-age``
     - A head that its bank's arbiter refused asks again in the next cycle,
       and the arbiter accepts a grant in every cycle with a request. While
       a tracked request waits, some request that was there before it, or
       the tracked request itself, is a head that asks its arbiter.
     - 8 ports, 8 banks
     - k-induction, depth 2
   * - ``formal-glb-count``
     - With the progress step as an assumption, every request is granted
       within 128 cycles of its handshake.
     - 8 ports, 8 banks
     - k-induction, depth 4

The bound of the buffer note is proved in three parts. The progress step
says that while a tracked request waits, a request that was ahead of it, or
the tracked request itself, is granted in every eight cycles. It is split
into the arbiter's fairness and the age order of the request skids:

* ``formal-glb-age`` gives, in every cycle, a head ``h`` that asks its
  arbiter and is the tracked request or arrived before it. The head keeps
  asking until it is granted, and its arbiter accepts a grant in every
  cycle, so every cycle in which ``h`` waits is a grant to another head.
* ``formal-glb-arb`` shows that the arbiter grants a request it keeps seeing
  before it accepts eight other grants. So ``h`` is granted within eight
  cycles, unless another request ahead of the tracked one is granted first.
  Either grant is progress.

This composition is an argument of this note and not a proof task of its
own. The eight-cycle progress also runs as a sequence property in the
harness simulation below.

The counting step (``formal-glb-count``) is arithmetic on the harness
counters. At most 15 requests are ahead of a new one (two per other port
and one in its own port), so 16 spells of at most eight cycles give 128
cycles. It assumes the progress step and the request counts that the order
task proves. That is sound because none of the other tasks assumes anything
of the counting task, and the arbiter task assumes only that its request is
held, which the age task proves.

The age task keeps its own arrival order of the sixteen skid entries, a bit
per pair of entries that is set while both are held and one arrived first.
Its invariants make the step inductive: the order is strict and transitive,
every same-word wait and the younger entry of each port follow it, and the
requests that the harness counts ahead of the tracked one are the entries
before it. A set of entries under a strict order has a first one, which
waits for nothing and is its port's head. The task also proves the skid
invariants that the order task proves, so it assumes nothing.

The tasks cover 8 ports and 32 banks for these reasons. Ports are fixed at
eight by the buffer package, and every task but the arbiter's runs all
eight. Eight banks give every partition of the eight port heads into banks,
and the banks' arbiters are identical and independent, so every pattern of
contention at 32 banks appears at 8 up to a renaming of banks. The bank
count changes nothing else in the ordering logic, which compares whole word
addresses. The arbiter task takes any request pattern of its eight inputs
and any accept, which covers the instance of every bank. Its depth of 2 is
an induction depth, not a bound on the run.

The order task is made inductive by invariants on the request skids (count,
ready flag, head and tail), on the tracked entries (address, write flag and
place behind the requests ahead) and on the wait flag between the two tracked
entries.

Multicast
---------

The multicast proof is split at the bus between the global stage and a row
stage. Both sides check the same tracked-word properties:

* a word is delivered only where its IDs match, and every unit of it once, in
  order;
* a later tracked word is not delivered while the earlier one is still owed;
* nothing is owed once the stages hold no word.

.. list-table::
   :header-rows: 1

   * - Target
     - From, to
     - Size
     - Method
   * - ``formal-noc-global_ifmap``
     - feeder to one row stage, ifmap bus
     - 2 rows
     - k-induction, depth 2
   * - ``formal-noc-global_filter``
     - feeder to one row stage, filter bus
     - 2 rows
     - k-induction, depth 2
   * - ``formal-noc-row_ifmap``
     - row stage input to one PE, ifmap bus
     - any row index, 2 columns
     - k-induction, depth 2
   * - ``formal-noc-row_filter``
     - row stage input to one PE, filter bus
     - any row index, 2 columns
     - k-induction, depth 2

The feeder and the global stage may send any sequence of configuration
words, markers and data words with any field values, of the three defined
kinds, and a word is held while it is refused. These sender rules and the
trackers of both buses sit in one module, ``bz_noc_formal_source``, which
all three NoC harnesses use. Row and column IDs are thus
programmed freely, in convolution and depthwise mode. Every PE ready is free,
so any backpressure pattern is covered, and flush and reset may come in any
cycle. The harness keeps its own copy of the tracked PE's IDs (or of the
tracked row's route) from the words in stream order, committed at each
marker, and computes the expected targets from the specification's matching
rules in the NoC note.

The global-stage proof tracks any word, control words included, to one row.
It shows that the row receives exactly the control words and the data words
of its route (rows in use and matching group, or in depthwise mode the rows
in use whose filter row equals the padded row modulo the stride, and the
filter row tag), once and in order. The harness computes the residue with a
modulo of its own, not with the digit sums of the stage, and takes strides
of 1 to 4 only, as the legality rules allow. The row-stage
proof takes that stream and shows that the tracked PE receives exactly the
matching data words. Together they give the delivery from the feeder to a PE:
a row sees every control word in feeder order, and data words it does not
receive change no IDs, so its IDs at each word are those of the feeder
stream, and the route condition is part of the PE's match.

The row-stage invariants say that the stage's pending and committed IDs,
advanced over the words in its queue, equal the harness copy, and that a
tracked word in the queue expects what the IDs in force at the head give it.
The global-stage invariants tie the shadow IDs to the harness route and each
queued word's stored targets to its tracker.

The row index of the row stage is free, and the global stage routes by row
index alone, so two rows show a tracked row with a neighbour that holds the
bus word back. Columns of a row stage are identical and are joined only by the
AND of their readies, which two columns exercise. Columns 8 to 15 take their
IDs from the second column word, which a two-column row does not use, so that
path is covered by simulation only.

The end-to-end harness ``bz_noc_formal`` joins the global stage and two row
stages of a 2 x 2 array. It is not proved, but it runs in simulation.

Sequencer
---------

At the end of every tile ``bz_seq_pass`` offers a tile mark to the four-entry
mark queue of ``bz_seq`` and waits in ``ST_MARK`` while the queue is full.
The store side takes a mark once the PPU has finished its tile, and a PPU
command of tile ``t`` leaves its two-entry queue only while ``t`` less the
store reads is below ``out_buffers`` (2 with a double output buffer, else
1). We prove that the wait never happens, so the mark is always taken in
its first cycle.

``bz_seq_pass_formal`` instantiates ``bz_seq_pass`` (with ``bz_seq_build``),
``bz_seq_queue`` and the mark queue as ``bz_seq`` connects them, at full size
(16 x 16 array, the counter widths of ``bz_seq``). The layer, its derived
counts, the walker's tile and valid, every command ready, the load counts and
the ring ready are free in every cycle. The store side is played by two free
inputs. One takes the oldest mark in any cycle. The other ends a store read
in any cycle in which fewer reads than taken marks have ended, so the read
count never passes the marks taken, as in ``bz_seq``. The other rules are:

* reset in the first cycle;
* a layer starts only while the pass generator is idle and every command
  queue and the mark queue are empty, because ``bz_seq`` accepts the next
  layer only after the last store of the previous one;
* the read count is cleared at the start. ``bz_seq`` clears it at the
  handover, a few cycles later, but the walker gives the layer no tile
  before the handover, so no PPU command waits on the count in between.

The harness reads the tiles of the PPU queue from its slots and states the
argument as invariants, with ``T`` the pass generator's tile and ``s`` the
store reads:

* the marks queued are ``T`` less the marks taken, and ``s`` is at most the
  marks taken;
* every tile before ``T`` had a PPU command before its mark, and the tile
  reaches ``ST_MARK`` only after one of its own (``last_vpass`` changes only
  in ``ST_SPAN``, so the push before ``ST_NEXT`` carried it);
* the newest queued command is of tile ``T``, or of ``T - 1`` before tile
  ``T`` has pushed one, and the two queued commands are at most one tile
  apart;
* the oldest queued tile is at most two tiles ahead of ``s``, and with the
  queue empty ``T`` is at most one tile ahead of ``s`` (two before tile
  ``T`` has pushed a command).

At the mark of tile ``T`` the queue therefore holds only tiles ``T - 1`` and
``T``, ``s`` is at least ``T - 3``, and at most three marks wait. The flags of
both queues are asserted too, because the RTL's own assertions are left out
of the proof.

The parameter load of ``bz_seq_load`` is the first load of a layer. The
load unit enters ``LD_PARAM`` from ``LD_IDLE`` through ``LD_HANDOVER``, and
it waits there only if its output slice still holds a load or the slot ring
has no room to track one. ``bz_seq_load_formal`` instantiates
``bz_seq_load`` and ``bz_seq_ring`` as ``bz_seq`` connects them, at 32
banks, with every other input free. Its one rule beyond reset is that a
layer starts only while the load unit is idle and offers no load. That rule
is the premise that the DMA has taken every load of the previous layer
before ``bz_seq`` accepts the next one. It is argued in the verification
note ("Code coverage"), asserted in ``tb_bz_seq``, and not proved. The
invariants say that the slice's ready is the inverse of its valid out of
reset, that the slice and the ring's in-flight queue are empty in
``LD_HANDOVER`` and ``LD_PARAM``, and that ``LD_RING`` returns only to a
state that ``next_tile`` names.

.. list-table::
   :header-rows: 1

   * - Target
     - Property
     - Size
     - Method
   * - ``formal-seq-mark``
     - A mark offered by ``bz_seq_pass`` is taken in the same cycle, with the
       invariants above.
     - 16 x 16, full counter widths
     - k-induction, depth 4
   * - ``formal-seq-mark_reach``
     - A mark arrives with three marks queued and the PPU queue full, so the
       bound is tight. An sby cover task took 80 s to reach step 16, so
       this task asserts the opposite and passes only on the counterexample
       of ``abc bmc3`` for that assertion.
     - the same
     - bounded model check, depth 45
   * - ``formal-seq-param``
     - The parameter load is accepted in the first cycle of ``LD_PARAM``,
       given the start rule above.
     - 32 banks
     - k-induction, depth 4

The three targets were run alone, one after the other, at a load average
near 12, and not in a whole ``make formal`` call. ``formal-seq-mark``
passed in 5 s, ``formal-seq-mark_reach`` in 23 s with its assertion failing
in step 37, and ``formal-seq-param`` in 2 s.

The simulation form of the mark property is ``a_mark_never_waits`` in
``tb_bz_seq``, which every sequencer unit test runs, and the premise of the
parameter-load proof is ``a_loads_taken_at_accept`` there.

We ran each harness once against a fault as well, by hand with ``abc
bmc3`` and outside ``make formal-mutants``:

* with the PPU release gate of ``bz_seq_queue`` widened from two tiles to
  three in a copy of the RTL, the mark harness failed in step 28 on the
  invariant of the empty PPU queue. With its invariants taken out, it found
  a mark waiting in step 46, and that reduced harness passed 56 steps on
  the unchanged RTL;
* without its start rule, the parameter-load harness failed in step 7 on
  the invariant of the slice, and with its invariants taken out it found
  the parameter load waiting in step 8, behind the previous layer's load.

The simulation form was tried on copies of the RTL as well. With a
two-entry mark queue ``seq_conv`` failed ``a_mark_never_waits``. With a
three-entry queue ``seq_conv`` and ``seq_conv_busy`` passed, so the unit
tests never offer a mark while three wait, and only the reach task shows
that case. With the release gate widened to three tiles, the four unit
tests run on it (``seq_conv``, ``seq_conv_busy``, ``seq_pool`` and
``seq_fc``) failed on their checks of the output buffers before any mark
waited.

DMA beats
---------

``bz_dma_formal`` wraps the whole ``bz_dma`` at the smallest size at which
transfers collide, set by the parameters of the shipped RTL: two tensor reads
in flight (``MAX_READS``), a read buffer of 16 beats (``RBUF_DEPTH``, its
least legal depth) and two write bursts in flight (``MAX_WRITES``). Commands
are single rows of one or two whole beats, so a load is one two-beat burst,
or two one-beat bursts where it crosses a 512-byte block, and two loads put
two bursts in flight.

The harness plays the units around the DMA by these rules:

* The AXI slave returns the bursts of one ID in order with ``RLAST`` on the
  last beat and lets the two IDs interleave. It answers a write only after
  its address and last data beat, and holds a refused beat or response.
  Responses are OKAY, SLVERR or DECERR, chosen freely.
* The GLB store port returns read data in order, at least four cycles after
  the handshake, and reads issued before a flush still return.
* ``ARREADY``, ``AWREADY``, ``WREADY``, both GLB readies and the cycles in
  which an R beat, a write response or a GLB return is presented are free
  within the rules above. A cycle in which any of them holds a transfer back
  (a request not taken, or an open burst, a due write response or a due GLB
  read with nothing presented) is a held cycle. A run may have up to
  ``STALLS`` held cycles before cycle ``STALL_UNTIL``, in any pattern and on
  any number of channels at once. From then on the slave and the buffer
  answer every request as soon as the rules allow.
* Commands are rows from beat-aligned addresses in the first 4 KiB page into
  whole GLB words, so beat ``k`` of a load is GLB word ``glb_addr + k`` and
  GLB word ``k`` of a store is its beat ``k``. A row there meets the 512-byte
  and 4 KiB burst limits as in any other page. A run has at most the loads
  and the descriptor fetch (read tasks) or the stores (write tasks) that the
  table of settings below gives, of one layer tag, on disjoint DRAM bytes
  and GLB words. The record port is idle, and the command valids of the
  engine that a task does not use are tied low, so that engine folds away.
* Data words are zero except for their mark bit. No unit looks into tensor
  data, and tying the other bits off lets the data paths fold away.
* A run starts with one reset cycle, cycle 0. In cycles 1 to 3 command
  starts and the flush are free. From cycle 4 on no new command starts, and
  a refused one is held until it is taken. A flush then comes only after an
  error report, as ``bz_cmd`` sends one, and at the latest ``FLUSH_WAIT``
  cycles after it.

A session is the time between flushes. The harness follows the commands of
each session, and the responses to transfers cut by a flush belong to no
layer of the session. It checks these properties:

.. list-table::
   :header-rows: 1

   * - Target
     - Property
   * - ``formal-dma-read``
     - A tracked tensor R beat is written to the GLB at most once, only at
       its word, and only if neither it nor an earlier beat of its load had
       an error response. A good beat is written by the time its load is
       done.
   * - ``formal-dma-write``
     - A tracked GLB word read for a store becomes at most one W beat with
       its strobes set, after the word returned. Until an error response of
       the layer it is the W beat at its place in the order of the session,
       every W beat of the session's stores has all its strobes, and the
       word has left by the time its store is done.
   * - both
     - No tensor read burst, no write burst and no W beat with a strobe set
       is presented for the first time after the cycle after the layer's
       first error response, read or write. By cycle ``DONE_BY`` the DMA is
       idle and no command, AXI transaction, GLB read or error report is
       outstanding, so every write burst whose address was presented got all
       its beats, with zero strobes after an error.

A W beat that was presented before a flush stays valid, with its data and
strobes, until it is accepted ("Errors" in the interface specification), so
it can be accepted after the flush. The harness marks a W beat that is
presented while its trackers restart, keeps the mark until the beat is
accepted, and leaves that beat out of the new session. It also asserts that
a refused W beat is presented again unchanged, so the beat it leaves out is
the one presented before the flush. The other beats of bursts that a flush
cut carry zero strobes. The DMA takes no store from the flush until it is
quiet (the DMA note, "Flush and reset"), so they come before the next
session's first store, and a beat of a cut burst counted in the new session
would fail the strobe check.

The harness runs in two settings of its stall rule, each a pair of read and
write tasks in ``dma.sby``:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Commands
     - Held cycles
     - ``FLUSH_WAIT``
     - ``DONE_BY``
     - Depth
     - Engine
   * - ``read``, ``write``
     - two loads and a descriptor fetch, or two stores
     - any, in cycles 1 to 3 only (``STALL_UNTIL`` 4)
     - 8
     - 36
     - 37
     - ``abc bmc3``
   * - ``read_stall``, ``write_stall``
     - one load and a descriptor fetch, or one store
     - up to 5, in any cycle
     - 2
     - 31
     - 32
     - ``abc bmc3``

``make formal-dma-read`` and ``make formal-dma-write`` run the first pair.
The stall tasks free the readies in every cycle, so backpressure can come at
any point of a transfer. They are the targets ``make formal-dma-read_stall``
and ``make formal-dma-write_stall`` and are not part of ``make formal`` (see
"Backpressure in every cycle").

These checks are bounded model checks, not proofs. A bounded task passes
only under three conditions, which ``make formal-dma-<task>`` checks:

* It runs at the smallest size at which transfers collide, two reads in
  flight and two-beat bursts, set as parameters of the shipped RTL.
* Its depth is at least the longest sequence that the harness can produce,
  from reset through the last response of the last transfer. The harness
  asserts that every run has ended by cycle ``DONE_BY``, and the same run
  checks that assertion, so a depth of ``DONE_BY + 1`` cycles holds every
  run. The make target fails when the depth is not above ``DONE_BY``.
* Its cover task (``<task>_cover`` in ``dma.sby``) reaches the tracked event
  within that depth, so the check is not vacuous.

The value of ``DONE_BY`` for the first pair comes from the longest path we
traced, a run of two stores. The second store is offered in cycle 3, the
last free cycle, and taken in cycle 4. Its GLB word is read in cycle 8, after
the first store's words, and returns four cycles later, in cycle 12. Its W
beat leaves in cycle 15 and its write response comes in cycle 16. An error on
that response is reported two cycles later, the flush may wait eight cycles
more, and the DMA needs a few cycles after the flush to become quiet, which
ends the run near cycle 30. We set ``DONE_BY`` to 36 for margin, and the
assertion, not the estimate, is what the target relies on. The read side,
with two loads and a descriptor fetch, passes the same assertion. An earlier
run with ``DONE_BY`` at 18, and the flush in the cycle after the report,
failed it on the write side with an error report still in flight.

The covers and the cycles at which ``make formal-dma-<side>`` first reached
them:

.. list-table::
   :header-rows: 1

   * - Task
     - Cover
     - Cycle
   * - ``read_cover``
     - a two-beat tensor burst is accepted on AR while another is open
     - 6
   * - ``read_cover``
     - the tracked beat is written to the GLB while both loads are held
     - 9
   * - ``read_cover``
     - the tracked beat is written to the GLB while two tensor bursts are
       open
     - 10
   * - ``write_cover``
     - a two-beat write burst is accepted on AW while another is open
     - 6
   * - ``write_cover``
     - the tracked word leaves on W while two write bursts are open
     - 11
   * - ``write_cover``
     - the tracked word leaves on W while both stores are held
     - 11

The cover of a tracked beat accepted on R while two tensor bursts are open
was added for the stall setting. It is also a cover of ``read_cover``, where
it has not been run.

Backpressure in every cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stall tasks let the slave and the buffer hold back any transfer in any
cycle of the run. Their runs are smaller than those of the first pair, so
that the check reaches the end of every run:

* A run has one load and a descriptor fetch, or one store, of one or two
  beats. A row that crosses a 512-byte block is two one-beat bursts, so two
  tensor bursts or two write bursts are still in flight at once.
* A run has up to five held cycles. One held cycle can hold back every
  channel at once. With one store, five is the least number at which a W
  beat with its strobes can be held across a flush. The W beat that follows
  the failing burst is presented by the cycle of that burst's error
  response, the flush comes at the earliest three cycles after the
  response, and the beat must still wait in the cycle after the flush to
  reach the next session. With four held cycles the cover of this case was
  not reached in steps 0 to 17.
* The flush comes at most two cycles after the error report.

Two loads or two stores under late backpressure, and a flush three to eight
cycles after the report under late backpressure, are therefore left to
``formal_dma_sim``. The first pair has two commands of each kind and the
long flush wait, with held cycles in cycles 1 to 3 only.

The longest traced run of the first pair ends near cycle 30 with two stores
and a flush eight cycles after the report. One store ends a few cycles
earlier, because its GLB reads do not wait behind those of another store,
and the shorter flush wait takes six cycles off. Each held cycle can delay
the rest of a run by about one cycle, which puts the end near cycle 26. We
set ``DONE_BY`` to 31 for margin, and the run-end assertion checks it at
depth 32.

We chose this setting from runs of the write task in which the time per
frame grew from frame 12 on. These are the seconds that frames 12 to 15
took, with two stores and the first pair's flush wait unless the row says
otherwise:

.. list-table::
   :header-rows: 1

   * - Setting
     - Engine
     - Frames 12 to 15
   * - 8 held cycles, ``DONE_BY`` 44, before the fix
     - ``abc bmc3``
     - 8, 16, 28, 57
   * - 8 held cycles, ``DONE_BY`` 44
     - ``smtbmc bitwuzla``
     - 32, 48, 97, stopped
   * - 2 held cycles, ``DONE_BY`` 38
     - ``smtbmc bitwuzla``
     - 30, 50, 55, 92
   * - 2 held cycles, flush wait 2, ``DONE_BY`` 32
     - ``smtbmc bitwuzla``
     - 22, 42, 59, 95
   * - 2 held cycles, flush wait 2, commands in cycles 1 and 2 only,
       ``DONE_BY`` 31
     - ``smtbmc bitwuzla``
     - 13, 20, 34, 62
   * - 2 held cycles, flush wait 2, one store, ``DONE_BY`` 28
     - ``smtbmc bitwuzla``
     - 11, 13, 30, 44
   * - 2 held cycles, flush wait 2, one store, ``DONE_BY`` 28
     - ``smtbmc yices``
     - 6, 23, 37, 60
   * - 4 held cycles, flush wait 2, one store, ``DONE_BY`` 30
     - ``abc bmc3``
     - 1, 3, 6, 12
   * - 5 held cycles, flush wait 2, one store, ``DONE_BY`` 31
     - ``abc bmc3``
     - 1, 2, 6, 11

The number of held cycles changed the time per frame little, the number of
commands and the flush wait changed it most, and ``abc bmc3`` was about
three times as fast as the SMT engines. With one store the frames after
the store's transfers took a few seconds each with ``abc bmc3``, and the
last frame, which holds the run-end assertion, five to seven minutes. The
first row is the failed run described below and the last two ran to their
end. We stopped the others once the trend was clear, except the third and
sixth rows, which the memory guard of the shared machine stopped. It also
stopped a first run of the final setting in its last frame, which we then
ran again.

``make formal-dma-write_stall`` passes in this setting: ``abc bmc3`` found
no counterexample in 32 frames (719 s), every run ended by cycle 31, and
``write_stall_cover`` reached every cover (561 s).

``make formal-dma-read_stall`` has not passed. In its one run in this
setting ``abc bmc3`` found no counterexample in frames 0 to 18 of 32, and
frames 15 to 18 took 22, 58, 97 and 157 s. We stopped it after 540 s, while
frame 19 was running, to run its cover task in the time left. The read side
has the four beats of the descriptor fetch on the R channel besides the
load, so its transfers end later than those of a store and its frames keep
growing for longer. A check that reaches frame 32 in this setting is still
to be run.

Before the fix, ``write_stall`` (then with two stores, eight held cycles
and ``DONE_BY`` 44) found no counterexample in frames 0 to 17 and failed in
frame 18. The counterexample was a fault of the harness, not of the DMA:

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Observed
   * - Two stores of two beats, each from beat 15 of the page, so each is
       two one-beat bursts. The first write response, in cycle 12, is
       SLVERR. The W beat of the first store's second burst, which carries
       the tracked word, is presented in cycle 13 with all strobes. WREADY
       is low in cycles 13 to 17, the flush comes in cycle 16, and the beat
       is accepted in cycle 18.
     - The beat was first presented in the cycle after the error response,
       which the error bound allows, so it must stay valid with its strobes
       until it is accepted. It belongs to the session before the flush.
     - The harness restarted its trackers with the flush and counted the
       beat as a W beat of the new session that carries the tracked word,
       so the assertions that a word leaves once and at its own beat
       failed.

The harness now leaves such a beat out of the new session (see "DMA
beats"), and ``write_stall_cover`` reaches a strobed W beat accepted after
it was held across a flush.

The cover tasks of the stall setting have the covers below, and the steps
at which the make target first reached them:

.. list-table::
   :header-rows: 1

   * - Task
     - Cover
     - Step
   * - ``write_stall_cover``
     - the tracked word is read from the GLB in the cycle after the store
       port's ready was held low
     - 5
   * - ``write_stall_cover``
     - an AW is accepted after ``AWREADY`` was held low, while another
       burst is open
     - 7
   * - ``write_stall_cover``
     - the tracked word leaves on W while two write bursts are open
     - 11
   * - ``write_stall_cover``
     - the tracked word leaves after all five held cycles of the budget
     - 11
   * - ``write_stall_cover``
     - the tracked word leaves as the last beat of its burst after ``WREADY``
       was held low
     - 12
   * - ``write_stall_cover``
     - a write response is taken after the slave held it back, with two
       bursts open
     - 13
   * - ``write_stall_cover``
     - a W beat with its strobes set is accepted in the session after the
       flush that it was held across
     - 17
   * - ``read_stall_cover``
     - the tracked beat is accepted on R while two tensor bursts are open
     - 7
   * - ``read_stall_cover``
     - a tensor AR is accepted after ``ARREADY`` was held low, while another
       tensor burst is open
     - 7
   * - ``read_stall_cover``
     - the last beat of a two-beat tensor burst is accepted after the slave
       held an R beat back between its beats
     - 7
   * - ``read_stall_cover``
     - the tracked beat is written to the GLB in the cycle after its ready
       was held low
     - 10
   * - ``read_stall_cover``
     - the tracked beat is written after all five held cycles of the budget
     - 10
   * - ``read_stall_cover``
     - the tracked beat, the last beat of a two-beat burst that the slave
       held back after its first beat, is written to the GLB
     - 11

``read_stall_cover`` was run with ``sby`` alone (121 s), because the make
target runs a cover task only after its check passes.

The harness leaves out the record port, resets after cycle 0 (the DMA
testbench resets under traffic), rows of several chunks, unaligned bases,
``glb_offset``, ``pack1`` and rings, more than one layer tag, and the full
sizes of 32 reads and 512 beats. Those are covered by the DMA testbench in
simulation only.

Simulation of the harnesses
---------------------------

The properties are also written as concurrent SVA in the harnesses and run
in Verilator under random stimulus that keeps the same rules. The stimulus
checks the harness assumptions as assertions. The arbiter's fairness runs in
every simulation that contains ``bz_rr_arb``, as its own
``a_granted_within_n``.

.. list-table::
   :header-rows: 1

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
     - 3,000 runs of 48 cycles, up to 8 held cycles in any cycle
     - pass, 1,180 tracked beats written, 1,205 tracked words sent, 201 read
       and 110 write error responses, 1,078 runs that spent the whole
       budget, 278 tracked beats written and 264 tracked words sent after a
       held ready, every run ended by cycle 35, no strobed W beat held
       across a flush

``formal_dma_sim`` runs both engines in one run, with two loads, two stores
and a descriptor fetch, which the proof splits into two tasks. Its stall
rule is wider than that of the stall tasks, with up to eight held cycles in
any cycle and the flush up to eight cycles after the report, together with
error responses. Each run draws
its own stall rate, so some runs spend the budget early and others spread
it over the run. The harness checks its rules at the clock edge there, and
its testbench resets it at the start of every run. Seeds 2 to 9, run on the
same build, also passed, and their longest run ended by cycle 37. The row
above is from seed 1 on the final harness. Its random stimulus did not hold
a strobed W beat across a flush in any run, so that case is reached only by
``write_stall_cover``.

Results
-------

Wall-clock times are as each target printed them on the shared machine. The
GLB and NoC rows and the whole-target time are from one ``make formal`` run,
while other jobs kept the load average near 24 on eight cores. A k-induction
task runs its base case and its induction step on two cores, and a bounded
DMA target runs its check and then its cover task.

The DMA rows are from the final harness, one target at a time, the stall
targets with ``FORMAL_TIMEOUT`` at 2,700 s. ``formal-dma-write`` and the
stall targets ran at a load average near 13, and ``formal-dma-read`` beside
the sign-off of two layouts (every run ended by cycle 36, covers reached).

The stall targets are not in ``FORMAL_PROOFS``, so ``make formal`` does not
run them, and its time does not include them. The whole target took 1,608 s
for the proofs and a few seconds for the three simulations, whose builds
already existed. That is over the ten minutes that CI aims at, so ``make
formal`` runs outside CI.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - ``formal-glb-arb``
     - pass
     - 2 s
   * - ``formal-glb-order``
     - pass
     - 9 s
   * - ``formal-glb-age``
     - pass
     - 92 s
   * - ``formal-glb-count``
     - pass
     - 15 s
   * - ``formal-noc-global_ifmap``
     - pass
     - 3 s
   * - ``formal-noc-global_filter``
     - pass
     - 2 s
   * - ``formal-noc-row_ifmap``
     - pass
     - 12 s
   * - ``formal-noc-row_filter``
     - pass
     - 3 s
   * - ``formal-dma-read``
     - pass, bounded to depth 37, covers reached
     - 414 s
   * - ``formal-dma-write``
     - pass, bounded to depth 37, covers reached
     - 316 s
   * - ``formal-dma-read_stall``
     - not finished, stopped in frame 19 of 32, no counterexample in frames
       0 to 18
     - 540 s
   * - ``formal-dma-write_stall``
     - pass, bounded to depth 32, covers reached
     - 1,282 s

Each proof also fails on a deliberate fault in a copy of the RTL
(``make formal-mutants``, listed in the mutation note). All eight faults
were caught in one run of 392 s. After the stall rule was added,
``make formal-mutant-dma_wr_word_kept`` was caught again, in step 12. The
row ``dma_rd_error_forgotten`` now names line 279 of ``bz_dma_rd_data.sv``,
where the line moved and now reads ``plan_r.cmd_first``, and
``make formal-mutant-dma_rd_error_forgotten`` was caught by the read task. Both DMA faults were caught again on the
final harness, by the read and write tasks.
