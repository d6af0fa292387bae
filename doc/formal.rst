Formal proofs
=============

``make formal`` runs SymbiYosys on harnesses in ``dv/formal``. A harness
instantiates the RTL as it ships, drives its inputs freely, constrains them
only by the rules that the connected units follow by specification, and
checks immediate assertions, the form that Yosys takes. The RTL is read with
``SYNTHESIS`` defined, so its own concurrent assertions stay out of the
proofs. Internal signals are read by hierarchical reference, never changed.

Every proof task is one make target ``formal-<proof>-<task>``. A task passes
only when sby reports PASS by a proof. A failed or undecided task, a task
that runs past ``FORMAL_TIMEOUT`` (1,800 s), and a bounded check that passes
all fail the target. ``make formal`` runs them all and the two harness
simulations.

Tracked requests and words
--------------------------

Each property is checked on a free choice of one request, word or beat, not
on all of them at once. The harness picks it with a free input at its
handshake and then follows it with small counters. Because the choice is
free, a proof over the tracked item covers every item.

Data words are tracked by marks in bits that the design only moves. A marked
word carries a one in bit 0 (first word) or bit 1 (second word) of every
unit it is delivered in, and the unit index above them. Every other data word
carries neither mark. The NoC stages and the DMA read path never look into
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
   * - ``formal-glb-progress_pdr``
     - While a tracked request waits, a request that was ahead of it, or the
       tracked request itself, is granted in every eight cycles.
     - 8 ports, 2 banks
     - PDR (``abc pdr``)
   * - ``formal-glb-count``
     - With the progress step as an assumption, every request is granted
       within 128 cycles of its handshake.
     - 8 ports, 8 banks
     - k-induction, depth 4

The bound of the buffer note is proved in two steps. The progress step holds
because an entry waits only for older entries, so the oldest request ahead of
the tracked one is free, and a free head is passed over by at most seven
others in its bank's round-robin arbiter. The counting step is arithmetic on
the harness counters. At most 15 requests are ahead of a new one (two per
other port and one in its own port), so 16 spells of at most eight cycles
give 128 cycles. The counting task assumes the progress step and the request
counts that the other two tasks prove, which is sound because neither of them
assumes anything of the counting task.

The order task is made inductive by invariants on the request skids (count,
ready flag, head and tail), on the tracked entries (address, write flag and
place behind the requests ahead) and on the wait flag between the two tracked
entries.

Eight banks give every partition of the eight port heads into banks, and the
banks' arbiters are identical and independent, so every pattern of
contention at 32 banks appears at 8 up to a renaming of banks. The bank count
changes nothing else in the ordering logic, which compares whole word
addresses. The progress step is about a single bank's arbiter, so two banks,
one contended and one elsewhere, cover it.

The progress step does not close yet. The PDR run of
``formal-glb-progress_pdr`` was stopped after about 35 minutes on this
machine without a result. We also wrote the age order of the sixteen entries
as a rank per entry (the number of older entries) with the invariants that
make the step inductive: waits follow rank, the younger entry of a port is
behind its head, and the requests counted ahead of the tracked one are the
entries of lower rank. Its own k-induction (``formal-glb-rank``, depth 2)
did not finish within ten minutes either. A PDR run of the progress step
that assumes these invariants (``formal-glb-progress_ranked``) was stopped
after 15 minutes without a result. Both are kept in ``glb.sby`` for further
work and are not part of ``make formal``. The 128-cycle bound
therefore rests on the counting proof, the assertions of the buffer in
simulation and the harness simulation below. ``make formal`` fails on the
progress step until it closes.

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
kinds, and a word is held while it is refused. Row and column IDs are thus
programmed freely, in convolution and depthwise mode. Every PE ready is free,
so any backpressure pattern is covered, and flush and reset may come in any
cycle. The harness keeps its own copy of the tracked PE's IDs (or of the
tracked row's route) from the words in stream order, committed at each
marker, and computes the expected targets from the specification's matching
rules in the NoC note.

The global-stage proof tracks any word, control words included, to one row.
It shows that the row receives exactly the control words and the data words
of its route (rows in use and matching group, or every row in use in
depthwise mode, and the filter row tag), once and in order. The row-stage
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

DMA beats
---------

``bz_dma_formal`` wraps the whole ``bz_dma`` with an AXI slave model that
returns bursts of one ID in order with ``RLAST`` on the last beat, lets the
two IDs interleave, answers writes only after their address and last data
beat, and holds a refused beat. Loads and stores are single rows of whole
beats from beat-aligned addresses, one of each at a time, so that beat ``k``
of a load is GLB word ``glb_addr + k``. Error responses and flushes are free.

The harness checks a tracked tensor R beat: it is written to the GLB at most
once, only at its word and only if neither it nor an earlier beat of its
load had an error response, and it is written by the time the load is done.
The W side (one GLB read per W beat) is not written yet.

This is a bounded check, not a proof. ``formal-dma-read`` runs BMC to a
depth of 12 cycles from reset with no counterexample, which took about five
minutes. We did not check that a tensor beat can reach the GLB within that
depth, so the check may be vacuous. It is far from 32 reads in flight and
does not cover the design's longest sequence, so the target reports it as a
failure. The DMA beat property set is open. The harness uses the ports of
``bz_dma`` alone, and it also elaborates and passes a four-cycle BMC on the
reworked read and write engines that replace the command and word queues
with ``bz_fifo_rf``.

Simulation of the harnesses
---------------------------

The properties are also written as concurrent SVA in the harnesses and run
in Verilator under random stimulus that keeps the same rules. The stimulus
checks the harness assumptions as assertions.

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
     - pass, 86 ifmap and 74 filter words delivered whole, 70 and 55 ordered
       pairs

The DMA harness has no simulation yet.

Results
-------

Wall-clock times are from one run of each target on the shared machine, as
``make formal-<proof>-<task>`` prints them. A k-induction task runs its base
case and its induction step on two cores. ``make formal`` runs outside CI,
because it does not pass yet.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - ``formal-glb-order``
     - pass
     - 23 s
   * - ``formal-glb-count``
     - pass
     - 12 s
   * - ``formal-glb-progress_pdr``
     - undecided
     - stopped after about 35 minutes
   * - ``formal-noc-global_ifmap``
     - pass
     - 4 s
   * - ``formal-noc-global_filter``
     - pass
     - 4 s
   * - ``formal-noc-row_ifmap``
     - pass
     - 34 s
   * - ``formal-noc-row_filter``
     - pass
     - 7 s
   * - ``formal-dma-read``
     - bounded only, no counterexample to depth 12
     - about 5 minutes

Each proof also fails on a deliberate fault in a copy of the RTL
(``make formal-mutants``, listed in the mutation note).
