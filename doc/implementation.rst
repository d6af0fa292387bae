Implementation
==============

We synthesize and lay out the block with the stock OpenROAD-flow-scripts
(ORFS) flow on the ASAP7 PDK. One design configuration (``syn/config.mk``)
and one constraints file (``syn/constraints.sdc``) serve every unit and the
top level. The design is chosen with ``BZ_DESIGN`` (the name of its top
module) and its size with ``BZ_SIZE``. ``FLOW_HOME`` must point to the ORFS
``flow`` folder. Every output goes to ``build/syn``.

.. list-table::
   :header-rows: 1

   * - ``BZ_SIZE``
     - ``ARRAY_ROWS`` x ``ARRAY_COLS``
     - ``GLB_BANKS``
     - ``PPU_LANES``
   * - ``full``
     - 16 x 16
     - 32 (256 KiB)
     - 32
   * - ``small``
     - 4 x 4
     - 4 (32 KiB)
     - 8

Every top module gets all four parameters. A unit that does not declare one
ignores it. ``bz_dma``, ``bz_feed`` and ``bz_pe`` have no size parameter, so
their netlists are the same at both sizes.

Flow settings
-------------

- The RTL is read by the slang front end, with ``SYNTHESIS`` defined and
  assertions ignored. The behavioural macro models in ``rtl/ram/model`` are
  not read, so ``fakeram7_256x256`` and ``fakeregfile_64x64`` are black boxes
  taken from their LEF and Liberty views.
- ``SYNTH_ARGS`` is ``-noabc`` and ``ADDER_MAP_FILE`` is empty. ABC still maps
  the logic once, after flip-flop mapping.
- Timing uses the slow corner (``WC``) for synthesis, and both corners
  (``WC`` and ``BC``) from floorplan on. Each corner reads the PDK's NLDM
  libraries and the two macro libraries.
- Macros get a 2 um halo, and 6 um at their sides in the blocks
  ``bz_dma_wr`` and ``bz_ppu_pool`` (see "DMA cells"). The GDS merge accepts
  the macros without a layout.
- The flow refuses an inferred memory above 4,096 bits. Arrays larger than
  that must sit behind a ``bz_ram_*`` wrapper. Yosys also infers a memory from
  an unpacked array of registers, so such arrays count against the limit
  even though they map to flip-flops.
- A design reads the packages, ``rtl/lib``, ``rtl/ram`` and its own folder
  (``bz_arr`` also ``rtl/noc`` and ``rtl/pe``, ``bz_top`` every folder). ORFS
  runs a design again only when one of the files it reads is newer than its
  netlist, so an edit inside one unit resynthesizes that unit and ``bz_top``.
  An edit of a package or of ``rtl/lib`` resynthesizes every design.
- ``NUM_CORES`` is 2 (``SYN_CORES``), and the synthesis targets run one
  design at a time even under ``make -j``.

Constraints
-----------

``clk`` has a period of 1,876 ps (533 MHz). Every other input and output is
constrained against ``clk`` with separate minimum and maximum delays.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
   * - inputs, ``rst_n`` included
     - 763 ps (30% + 200 ps)
     - 294 ps (5% + 200 ps)
   * - outputs
     - 363 ps (30% - 200 ps)
     - -106 ps (5% - 200 ps)

The maximum delays leave the SoC side 30% of the period for its own logic and
wires. The minimum delays stand for a clock-to-output time and a short wire
outside the block. There are no timing exceptions.

The port delays are referenced to the ideal clock, while from clock tree
synthesis on the registers behind a port are clocked through the unit's own
tree. We take the neighbouring unit's tree to be as long as this one's, about
200 ps at the slow corner for a unit of 30,000 cells (``bz_csr`` measured 85
to 167 ps, ``bz_cmd`` needed more), so every input is launched 200 ps later and
every output is captured 200 ps later than the ideal clock. After clock tree
synthesis this cancels the unit's own insertion delay. Before it, with ideal
clocks inside the unit, input paths are 200 ps tighter and output paths 200 ps
looser than they will be. Without the shift, the first layout of ``bz_cmd``
failed hold by 158 ps on every descriptor register loaded straight from its
input, and the hold repair stopped at its buffer limit after 6,279 buffers.

The same file constrains a unit synthesized alone. There the port budgets
are only a stand-in for the neighbouring units, so a unit's worst slack is
often a port path. The paths between units are timed at the top level
against the units' own timing models, as described below.

Before placement we time with ideal clocks and ideal input drivers, so the
unbuffered reset net does not show up as a slow path. ``syn/timing.tcl``
lists the worst paths overall, the worst register-to-register paths, the
combinational paths from inputs to outputs and every failing path.

Hierarchical synthesis
----------------------

Flat, the full-size block is over six million cells, and a flat run of the
top without the PEs had not finished technology mapping after 38 minutes.
``make synth`` therefore builds the block unit by unit:

#. every unit of ``bz_top`` and the PE are synthesized alone;
#. ``bz_arr`` is synthesized with ``bz_pe`` as a black box;
#. ``bz_top`` is synthesized with all its units as black boxes, which leaves
   only wiring;
#. each design is timed with OpenSTA against the timing models of its black
   boxes and then written out as a timing model itself
   (``write_timing_model``).

slang elaborates every instance into a module of its own, so a module kept in
a flat run would still be mapped once per instance. Reading the parent with
the unit as a black box maps the unit once. Yosys writes the black box's
parameters onto each instance, and the OpenSTA netlist reader refuses them,
so timing reads a copy of the netlist without them (``timing.v``).

A timing model holds, for every port, the setup and hold checks to the
unit's registers, the clock-to-output delay and any combinational arc from
an input. At the top level the paths between units are therefore timed
through the units' own logic. For every unit output that a combinational arc
reaches, ``syn/timing.tcl`` lists the worst path through it, its slack and the
number of arcs it crosses. A path that crosses two or more arcs is a chain
through several units.

``syn/summary.sh`` prints each design's own cells, its cells with the black
boxes counted in full, and its worst slack. ``make synth`` prints it for the
whole block. ``make synth BZ_SIZE=small`` builds the reduced block the same
way, and ``make synth BZ_DESIGN=<unit>`` builds one unit and the units below
it.

Results
-------

Slacks are in ps at the slow corner before placement. Cells include the
macros. ``make synth`` runs ``make synth BZ_DESIGN=<unit>`` for every unit, so
one run gives every figure of the full-size table. The figures below are
from one such run on commit ``3ebfb3f``, which holds the RTL of this release
with the final ``bz_dma`` and ``bz_seq``, and the port delays of
"Constraints". The run began with ``bz_dma`` and ``bz_seq`` alone and then
ran ``make synth`` for the whole block.

One later change reaches synthesis. The parameter loader of ``bz_ppu`` now
clamps the shift byte of each record at 48 (a compare and a six-bit
multiplexer per lane and column). ``make synth`` was run again on the final
RTL (commit ``e72d601``, whose RTL is that of this release). ORFS found every
other unit's netlist up to date, so it synthesized ``bz_ppu`` again and timed
``bz_top`` against the new model, and the ``bz_ppu`` and ``bz_top`` rows are
from that run. Every other RTL change after ``3ebfb3f`` is an assertion,
which synthesis does not read.

.. list-table:: Full size, ``make synth``, commits ``3ebfb3f`` and ``e72d601``
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Register to register
     - Worst path
   * - ``bz_pe``
     - 24,814
     - +511
     - +695
     - ``i_if_valid`` to the window count of ``u_ifmap``
   * - ``bz_arr``
     - 292,047 with 256 PE black boxes, 6,644,175 with the PEs
     - +331
     - +331
     - row-stage register to ``u_pe.i_if_valid``
   * - ``bz_glb``
     - 182,519
     - +530
     - +805
     - ``rst_n`` to ``o_req_ready``
   * - ``bz_ppu``
     - 108,436
     - +51
     - +51
     - a register of ``u_intake`` to its ``ready_r``
   * - ``bz_noc``
     - 128,571
     - +196
     - +687
     - ``i_ppu_hold`` to the psum-out slice
   * - ``bz_dma``
     - 65,844
     - +333
     - +582
     - ``rst_n`` to ``u_rd.u_afifo``
   * - ``bz_feed``
     - 26,020
     - +369
     - +538
     - ``i_glb_if_ready`` to ``u_ifmap.addr_r``
   * - ``bz_seq``
     - 51,240
     - +143
     - +498
     - ``i_ring_read_slot`` to the ring's full flags
   * - ``bz_cmd``
     - 29,382
     - +11
     - +608
     - ``i_rec_resp`` to ``head_rec_addr_r``
   * - ``bz_csr``
     - 6,687
     - +436
     - +1,044
     - ``i_count_glb`` to ``inc_r``
   * - ``bz_top``
     - 9 of its own, 7,242,874 with the units
     - +132
     - +523
     - ``rst_n`` through ``u_glb`` ``o_req_ready`` to ``u_ppu`` ``i_glb_wr_ready``

``bz_cmd`` has the least margin. Its worst path is the record response
input, which the shifted port delays made 200 ps tighter than in the
previous run (+211 ps then). Its register-to-register paths are unchanged.

``bz_arr`` without its PEs is the 16 row stages and the event counters. In
its worst path the column-tag match of a row stage drives ``i_if_valid`` of
the 16 PEs of the row, and the PE needs that input early because its window
count is updated from it. It has the largest fan-out of any path between
registers in the array.

``bz_glb`` now registers ``o_req_ready`` behind a two-entry request skid per
port. Its only path from an input to an output is ``rst_n`` to the readies,
one gate that the reset rule needs. Its requesters drive the request into
the skid, so no path runs from a requester through the arbiters and back.

Memories
~~~~~~~~

The ORFS memory report (``mem.json``, read by its ``mem_dump.py``) lists every
memory that Yosys infers, and the flow stops on one above 4,096 bits. No
design of the full-size run infers one, and every inferred memory is mapped
to flip-flops. The macro counts below are from the run on ``3ebfb3f``. The
largest inferred memories were read from the previous run and have not been
read again. Every larger
array sits behind a ``bz_ram_*`` wrapper and maps to a macro. No module
outside ``rtl/ram`` names a macro.

.. list-table:: Inferred memories and macros, full size, ``make synth``
   :header-rows: 1

   * - Unit
     - Largest inferred memory
     - Macros
   * - ``bz_cmd``
     - 2 x 1,025 bits
     - none
   * - ``bz_pe``
     - 16 x 128 bits
     - 1 ``fakeregfile_64x64`` (weight scratchpad)
   * - ``bz_seq``
     - 2 x 1,007 bits
     - none
   * - ``bz_ppu``
     - 1 x 832 bits
     - 44 ``fakeregfile_64x64``
   * - ``bz_dma``
     - 512 x 1 bit
     - 50 ``fakeregfile_64x64``
   * - ``bz_noc``
     - 616 bits
     - none
   * - ``bz_feed``
     - 584 bits
     - 28 ``fakeregfile_64x64``
   * - ``bz_arr``
     - 584 bits
     - none of its own, one per PE
   * - ``bz_glb``
     - none
     - 32 ``fakeram7_256x256``
   * - ``bz_csr``
     - none
     - none

Paths between units
-------------------

``make synth`` times ``bz_top`` against the units' models. On ``e72d601`` the
whole block is 7,242,874 cells, its worst slack is +132 ps and no path
fails. The worst path runs from ``rst_n`` through the request ready of
``bz_glb`` into the write port of ``bz_ppu``, and the next one (+143 ps) into
the ifmap feed. No path crosses the combinational arcs of
two units.

A unit output that has a combinational arc from an input can join a path
of the unit that drives it to a path of the unit it drives. Every such
output is listed below with the worst top-level path through it and where
that path starts. A path that starts at a register may start inside the unit
or, through ``i_flush``, at the control state register of ``bz_cmd``.

.. list-table:: Paths through unit outputs with an arc, ``make synth``
   :header-rows: 1

   * - Outputs
     - Into
     - Worst slack
     - Start
   * - ``bz_glb`` ``o_req_ready``
     - the eight requesters
     - +132 (PPU write) to +625 (psum read)
     - ``rst_n``
   * - ``bz_dma`` ``o_load_ready``, ``o_store_ready``
     - ``u_seq``
     - +761, +451
     - ``rst_n``
   * - ``bz_dma`` AXI valids and readies
     - ports
     - +538 to +594
     - ``rst_n``
   * - ``bz_dma`` ``o_glb_load_valid``, ``o_glb_store_valid``
     - ``u_glb``
     - +654, +733
     - ``rst_n``
   * - ``bz_dma`` ``o_desc_req_ready``, ``o_rec_ready``
     - ``u_cmd``
     - +842, +892
     - ``rst_n``
   * - ``bz_seq`` ``o_layer_ready``
     - ``u_cmd``
     - +926
     - register
   * - ``bz_ppu`` ``o_psum_ready``, ``o_cmd_ready``
     - ``u_noc``, ``u_seq``
     - +629, +767
     - ``rst_n``
   * - ``bz_csr`` ``o_apb_pready``, ``o_irq``
     - ports
     - +588
     - ``rst_n``

Alone, with the port budgets on both sides, the units show these arcs:
``rst_n`` to ``o_req_ready`` in ``bz_glb``, ``rst_n`` to the gated valids and
readies in ``bz_dma``, ``rst_n`` to ``o_psum_ready`` and ``i_cmd`` to
``o_cmd_ready`` in ``bz_ppu``, and ``i_flush`` to
``o_layer_ready`` in ``bz_seq``. The command valids of ``bz_seq`` no longer
have an arc. The input readies of ``bz_noc`` and the command readies of
``bz_feed`` are registers, so those two units have none.

``bz_dma`` registers ``i_flush`` at its input, and its record port ready is a
queue flag, so neither ``i_flush`` nor ``i_rec_valid`` reaches an output.

Before the GLB ready was registered, the block
was 7,309,411 cells with a worst slack of -455 ps and a total negative slack
of -2,387 ps over 13 failing endpoints. Eight of them were the ready
inputs of the requesters: a requester drove its request, the bank arbiters
decided the ready, and a requester used the ready in the same cycle. The
worst, -455 ps into ``u_ppu`` ``i_glb_wr_ready``, started at the PPU read
request. The other five were request inputs of ``bz_glb`` driven by that
same late PPU read address (-142 ps at worst). That run also showed the only
chain through two arcs, ``rst_n`` through the gated DMA store valid and the
GLB ready into the PPU (-74 ps). None of these fails with the registered
ready.

In the run with the registered ready the PPU read request still left
``bz_ppu`` about 1,140 ps after the clock, because the read arbiter and the
address multiplexer sat behind the registers, and it ended in the GLB skid
with +515 ps. The arbiter now loads a request register (``ppu.rst``,
"Pooling"), and no path from a PPU request into ``bz_glb`` is among the
paths above.

Timing is before placement, so wires will take more from every path above.

Reduced build
-------------

The reduced build has a 4x4 array, 4 banks and 8 PPU lanes. We synthesize
each unit alone with ``make synth BZ_DESIGN=<unit> BZ_SIZE=small``, one run
at a time. ``bz_ppu`` was measured on its RTL with the changes of "PPU
cells" below, ``bz_dma`` and ``bz_seq`` on the RTL of this release, and
``bz_feed`` on the RTL of the last release. ``bz_noc``, ``bz_glb`` and ``bz_csr`` were measured
on a tree whose RTL of those units differs from this release only in one
assertion of ``bz_glb``. ``bz_pe`` has no size parameter, so its reduced
netlist is its full-size one. ``bz_dma``, ``bz_seq`` and ``bz_feed`` do not
scale with the array parameters either, so their reduced figures equal their
full-size ones.

.. list-table:: Reduced build, ``make synth BZ_DESIGN=<unit> BZ_SIZE=small``
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
   * - ``bz_ppu``
     - 83,548
     - +249
   * - ``bz_dma``
     - 65,844
     - +333
   * - ``bz_seq``
     - 38,960
     - +394
   * - ``bz_noc``
     - 38,171
     - +686
   * - ``bz_glb``
     - 34,586
     - +549
   * - ``bz_feed``
     - 25,577
     - +495
   * - ``bz_pe``
     - 24,814
     - +695
   * - ``bz_csr``
     - 6,941
     - +609

``bz_cmd`` and ``bz_arr`` were not measured in the reduced build. At full
size ``bz_cmd`` has 29,382 cells.

Two units stay above the 40,000 cells of a unit-by-unit layout, and a
third was above it before its final RTL:

- ``bz_ppu`` keeps eight requantization lanes in every build, because the
  psum-out rate of two chain words per cycle needs them. They take 34,824
  cells. Its cells by module and the blocks it could be laid out as are
  below.
- ``bz_dma`` has no size parameter. More than half of its flip-flops hold
  256-bit words that must move at one beat per cycle, in stages of one or
  two entries that a macro's read latency would stall (``dma.rst``, "Size").
- ``bz_seq`` kept each of its four pass commands in a two-entry flip-flop
  queue, and the ifmap queue alone was about 2,000 of its flip-flops, which
  gave 51,969 cells in the reduced build on the last release's RTL.

On the RTL of this release ``make synth BZ_DESIGN=bz_seq BZ_SIZE=small``
gives 38,960 cells (+393.8 ps), under the limit, with one tile walker and
its queues sized from the array parameters. ``bz_dma`` has the same
netlist at both sizes, 65,844 cells in the full-size run and again in
``make synth BZ_DESIGN=bz_dma BZ_SIZE=small`` on the RTL of this release
(worst slack +332.7 ps), and stays over it. It is laid out as blocks (see
"DMA cells").

``bz_feed`` went below the limit when its ifmap blocks moved into eight lane
memories (``feed.rst``, "Size and timing").

``bz_arr`` holds the PEs of the array and is never laid out as a unit. Its PE
is laid out on its own.

PPU cells
~~~~~~~~~

``make synth-modules BZ_DESIGN=bz_ppu BZ_SIZE=small`` runs the synthesis of
``make synth`` with every module kept and prints the cells of each module
instance. A kept module is not optimized across its ports and gets buffers
at them, so its total is above that of the flat run (103,358 against 92,107
before the changes below). The table gives the own cells of each module, the
modules below it not included. A ``fakeregfile_64x64`` macro is one cell,
and the total also counts the tie cells at the macros.

.. list-table:: ``bz_ppu`` by module, reduced build, ``make synth-modules``
   :header-rows: 1

   * - Module
     - Job
     - Before
     - Now
   * - ``bz_ppu_lane``, 8 instances
     - requantization, 4,353 each
     - 34,824
     - 34,824
   * - ``bz_ppu_pool_window``
     - pooling window, average and write stages
     - 17,031
     - 17,044
   * - ``bz_ppu_pool``
     - pooling commands, read sequence, column stage and column queue
     - 12,939
     - 10,068
   * - ``bz_ppu_finish``
     - hold entries, residual add, clamp and write register
     - 15,382
     - 8,099
   * - ``bz_ppu_intake``
     - command slots, column table, psum slice, counters, sideband
     - 7,835
     - 7,826
   * - ``bz_ppu_pack``
     - staging and word assembly
     - 7,189
     - 7,222
   * - ``bz_ppu_queue``
     - write queue control
     - 2,217
     - 2,657
   * - ``bz_ppu_fc``
     - ``FC`` positions and emitter
     - 2,259
     - 1,932
   * - ``bz_ppu``
     - sideband pipe, read and write port sharing
     - 1,966
     - 1,983
   * - ``bz_ppu_param``
     - column walk and parameter loader
     - 1,672
     - 1,673
   * - macros
     - ``fakeregfile_64x64``
     - 26
     - 36
   * - total
     -
     - 103,358
     - 93,392

Two parts held whole GLB words in flip-flops where a macro serves:

- The finishing stage copied each queued word, with its 256 data bits, into
  one of four hold entries, added the residual into any of the four when it
  returned, and read the head and the returning entry through two
  four-way multiplexers of whole words. The hold entries now keep only the
  fields of a word. Its data stays in the write queue, whose fields and data
  sit in separate macros, and a returning residual is written into four
  residual macros. Both are read at the head as it leaves.
- The pooling column queue kept two 322-bit column words in flip-flops. It
  is now a three-entry ``bz_fifo_rf`` in six macros.

The read request register adds 17 cells to ``bz_ppu``. At full size the unit
now has 44 macros, ten more than the memory table above gives for the RTL
before these changes. The rest of the
datapath one GLB word wide does its job at the size it has:

- the pooling window stage keeps four column words of 32 10-bit sums, which
  every window of a pooled word needs, and only its averaging is
  ``PPU_LANES`` wide,
- the pooling column stage combines a whole GLB word per read, at the rate
  of one read per cycle,
- the intake holds two psum words in its slice and one in its stage
  register, and the staging reads two finished words per cycle from eight
  macros.

``bz_ppu`` stays above 40,000 cells. Its submodules could be laid out as
separate blocks, each below the limit, with these sizes from the table:

.. list-table:: Blocks of ``bz_ppu``, reduced build, ``make synth-modules``
   :header-rows: 1

   * - Block
     - Modules
     - Cells
   * - requantization lane
     - ``bz_ppu_lane``, laid out once and placed eight times, as ``bz_pe``
       is in ``bz_arr``
     - 4,353
   * - pooling engine
     - ``bz_ppu_pool``, ``bz_ppu_pool_window`` and six macros
     - 27,118
   * - element path
     - ``bz_ppu``, ``bz_ppu_intake``, ``bz_ppu_param``, ``bz_ppu_pack``,
       ``bz_ppu_queue``, ``bz_ppu_fc``, ``bz_ppu_finish`` and 30 macros
     - 31,422

The pooling engine talks to the rest through the pooling command, the pass
count, one read and one write request and the read data. ``make pnr`` lays
out the lane and the pooling engine as blocks and the element path as their
parent (see "Blocks" under "Layout").

DMA cells
~~~~~~~~~

``make synth-modules BZ_DESIGN=bz_dma BZ_SIZE=small`` gives 67,912 cells for
``bz_dma``, against 65,844 flat. The flow keeps only modules above its
minimum size, so the FIFOs, the error reports and the piece cutters count
with the module that holds them. The cells of a row leave out its macros,
which are counted in the last row with their tie cells.

.. list-table:: ``bz_dma`` by module, reduced build, ``make synth-modules``
   :header-rows: 1

   * - Module
     - Job
     - Cells
     - Flip-flops
     - Macros
   * - ``bz_dma_rd_data``
     - load realigner: piece cutter, merge plan, rotators, accumulator and
       GLB write queue
     - 19,588
     - 1,796
     - 0
   * - ``bz_dma_agen`` of the load pieces
     - walker of the load piece cutter
     - 2,565
     - 170
     - 0
   * - ``bz_dma_rbuf``
     - read buffer, beat error flags and output queue
     - 6,846
     - 563
     - 33
   * - ``bz_dma_rd``
     - load command queue, AR register, bursts in flight, descriptor
       collection, read errors and flush
     - 5,958
     - 1,603
     - 5
   * - ``bz_dma_burst`` and ``bz_dma_agen`` of AR
     - AR walker and burst builder
     - 4,046
     - 492
     - 0
   * - ``bz_dma_wr_data``
     - W realigner: command copies, GLB reads, word queue, piece cutter, beat
       register and beat queue
     - 14,632
     - 1,847
     - 10
   * - two ``bz_dma_agen`` of ``bz_dma_wr_data``
     - walkers of the GLB reads and of the W pieces
     - 5,054
     - 340
     - 0
   * - ``bz_dma_wr``
     - AW register, record intake, W order, W register, B channel and failed
       layers
     - 4,003
     - 914
     - 2
   * - ``bz_dma_burst`` and ``bz_dma_agen`` of AW
     - AW walker and burst builder
     - 3,969
     - 494
     - 0
   * - ``bz_dma``
     - error report queue and counters
     - 1,152
     - 237
     - 0
   * - macros
     - 50 ``fakeregfile_64x64`` and 49 tie cells
     - 99
     -
     - 50
   * - total
     -
     - 67,912
     - 8,456
     - 50

The read engine (``bz_dma_rd`` and everything below it) is 39,078 cells of
this run and holds 38 of the 50 macros. The write engine is 27,682 cells with
12 macros.

A block routes no higher than M5, and the register-file macros block M1 to
M4, so inside a block a wire can cross a macro only on M5. Every pin of the
macro sits on one vertical edge. Where two such edges face each other, all
their wires have to leave along the channel between them, and that is where
``bz_ppu_pool`` failed global routing (see "Results" under "Layout"). The
read engine alone is 38,810 cells, under the limit by 3%, and its read
buffer is 32 macros in eight rows of four. We therefore keep the read buffer
in the parent, where M6 and M7 pass over the macros, and lay out two blocks:

- the load realigner ``bz_dma_rd_data``, which has no macro,
- the write engine ``bz_dma_wr``, whose ports are nearly all ports of
  ``bz_dma``, so the port budgets of the SDC are close to its real ones.

No other split keeps every block free of macros. The load realigner is the
only large module without one that has a single set of parameters, and the
parent without it would be about 43,500 cells. ``bz_dma_wr`` therefore keeps
its 12 queue macros under the M5 ceiling. It gets a macro halo of 6 um at the
sides instead of 2 um (``syn/config.mk``), so that two facing pin edges have
a 12 um channel. By our estimate some 210 wires cross the middle of such a
channel (two edges of 208 pins, half leaving at each end), and 4 um offers
about 145 tracks on M3 and M5 after the global router's derating of 25%,
while 12 um offers about 435. At the core utilization of 40% the wider halo
leaves the standard cells of the block 45% of the area beside the macros,
against 32% with 2 um.

``make synth-blocks BZ_DESIGN=bz_dma`` runs the synthesis of ``make pnr`` for
the two blocks and for ``bz_dma`` with them as black boxes, and times each
netlist at the slow corner before placement. The blocks are timed against
the SDC of the units and the parent against models written from the blocks'
netlists.

.. list-table:: Blocks of ``bz_dma``, reduced build, ``make synth-blocks BZ_DESIGN=bz_dma``
   :header-rows: 1

   * - Design
     - Contents
     - Cells
     - Macros
     - Worst slack (ps)
   * - ``bz_dma_rd_data`` (block)
     - load realigner
     - 22,192
     - 0
     - +141.7
   * - ``bz_dma_wr`` (block)
     - write engine
     - 25,338
     - 12
     - +317.3
   * - ``bz_dma`` (parent)
     - read engine without its realigner, error report queue and the two
       blocks, each counted as one cell
     - 18,162
     - 38
     - +432.0

The three netlists together hold 65,690 cells. The worst path of the load
realigner runs from ``i_cmd`` into its piece cutter. In ``bz_dma`` that
input comes from the flip-flop head of the load command queue, so the
port budget of 763 ps is far later than the real arrival. Every path of
the parent through a block starts at ``rst_n`` or at a register, and the
worst, +513.9 ps, runs from ``rst_n`` through the gated ``o_store_ready`` of
the write engine.

The parent's netlist names ``bz_dma_wr`` as ``u_wr`` and ``bz_dma_rd_data``
as ``u_rd.u_data``, with no parameter on either instance. OpenSTA reads it
with the Verilog reader that OpenROAD uses. We also read it once in OpenROAD
with the two block netlists in place of the abstracts. It linked 65,690
instances and 50 macros without a warning, with 286 signal nets of a single
pin against 289 in the flat netlist. A copy with one parameter put back on
``u_wr`` stopped the reader with a syntax error (STA-0171).

Layout
------

``make pnr`` lays out the reduced build design by design, in the order of
the list ``PNR_UNITS``. Every design is synthesized first, and a design of
40,000 cells or more is not laid out and counts as a failure. ``bz_arr`` is
not in the list, because its 16 PEs are far past the limit. Its PE is laid
out on its own. ``syn/signoff.tcl`` reads the final database and its
extracted parasitics and passes a design when:

- every signal net with two or more pins has routing,
- the detailed router reports no DRC violation,
- setup and hold slack are not negative at ``WC`` or at ``BC``.

It also prints the design's cells (fill and tap cells not counted) and die
area. At the end ``syn/pnr_summary.sh`` prints a line per design from those
logs, with the sum of the ORFS stage times as its run time, and a missing
log or line fails ``make pnr``.

Blocks
~~~~~~

``bz_dma`` and ``bz_ppu`` are over the limit, so each is laid out as three
layouts. Its blocks are laid out first, and the layout of the unit places
their abstracts as macros, in the way the ORFS hierarchical flow places its
blocks. The blocks of ``bz_dma`` are ``bz_dma_rd_data`` and ``bz_dma_wr``
(see "DMA cells"), and those of ``bz_ppu`` are ``bz_ppu_lane`` and
``bz_ppu_pool`` (see "PPU cells"). A block may sit anywhere below its
parent, as ``bz_dma_rd_data`` sits inside ``bz_dma_rd``.

- ``make pnr`` sets ``BZ_BLOCK`` for a block. A block ends its power grid on
  M5 pins, as the PDK's block strategy does, and routes no higher than M5,
  so the parent can run its M6 stripes and its own wires over it
  (``syn/pdn.tcl``). The register-file macros inside a block get a grid that
  drops vias from the M5 stripes to their M4 pins.
- After sign-off, ORFS's ``generate_abstract`` writes the block's LEF view
  and one timing model per corner from the routed database and its
  extracted parasitics. It runs even when the block fails, so the parent
  can still be laid out, and the block's failure stays on the list.
- ``make pnr`` sets ``BZ_BLOCKS`` for the parent. Its synthesis takes the
  blocks as black boxes from the RTL. slang puts every parameter of a block,
  local ones too, on each instance, and the OpenROAD netlist reader refuses
  them, so ``syn/blocks.tcl`` removes them before the netlist is written. From
  floorplan on, the parent reads the blocks' LEF views and their timing
  models at each corner, so its paths run through the blocks' own port
  timing. The parent keeps the standard grid of the units and connects its
  M6 stripes to the blocks' M5 pins.
- The parent is synthesized and laid out in the flow variant
  ``small_blocks``, so its netlist with black boxes never replaces the flat
  one of ``make synth BZ_SIZE=small``.
- A block must come before its parent in the list. A parent whose block has
  no abstract fails.

A block is signed off with the same SDC as a unit, so its port budgets stand
in for the rest of its unit.

We checked the parent's grid on a trial floorplan of ``bz_ppu`` with only the
lanes as blocks. Each lane got 98 vias per supply net from the M6 stripes to
its M5 pins, and no M5 stripe of the parent ran over it. The grid of
``bz_dma`` over its blocks has not been checked in this way.

Results
~~~~~~~

.. list-table:: Reduced build, ``make pnr``
   :header-rows: 1

   * - Design
     - Cells
     - Die area
     - Unrouted nets
     - DRC violations
     - Setup and hold at WC
     - Setup and hold at BC
     - Run time
     - Result
   * - ``bz_csr``
     - 7,148
     - 2,712 um2
     - 0 of 7,427
     - 0
     - +418.8 ps, +94.0 ps
     - +665.2 ps, +18.9 ps
     - 27 min
     - pass
   * - ``bz_pe``
     - 24,122
     - 9,187 um2
     - 0 of 24,180
     - 0
     - +322.5 ps, +63.6 ps
     - +856.8 ps, +11.5 ps
     - 178 min
     - pass
   * - ``bz_ppu_lane``
     - 4,285
     - 1,522 um2
     - 0 of 4,342
     - 0
     - +145.3 ps, +66.9 ps
     - +672.8 ps, +16.1 ps
     - 35 min
     - pass
   * - ``bz_cmd``
     - 29,882
     - 10,612 um2
     - 0 of 30,525
     - 0
     - +200.9 ps, +94.2 ps
     - +715.8 ps, +47.9 ps
     - 94 min
     - pass
   * - ``bz_noc``
     - 39,743
     - 13,546 um2
     - 0 of 40,410
     - 0
     - +439.7 ps, +92.5 ps
     - +828.2 ps, +47.6 ps
     - 195 min
     - pass
   * - ``bz_seq``
     - 39,167
     - 13,878 um2
     - 0 of 39,587
     - 0
     - +173.5 ps, +84.2 ps
     - +640.1 ps, +38.9 ps
     - 161 min
     - pass
   * - ``bz_feed``
     - 31,800
     - 24,591 um2
     - 0 of 34,710
     - 0
     - +168.7 ps, +94.8 ps
     - +787.4 ps, +22.9 ps
     - 85 min
     - pass
   * - ``bz_ppu_pool`` (block)
     - 24,302
     - 11,779 um2
     - 0 of 24,675
     - 0
     - +243.3 ps, +68.5 ps
     - +766.3 ps, +9.8 ps
     - 74 min
     - pass
   * - ``bz_glb``
     - 43,675
     - 40,233 um2
     - 0 of 44,942
     - 0
     - +176.5 ps, +58.3 ps
     - +434.5 ps, -5.9 ps
     - 212 min
     - fail (hold at BC)

Every run used the RTL of this release and the port delays of
"Constraints", with two cores unless said below. Up to eight layouts and the full-size synthesis ran at once
on a machine that was also running simulations, so run times are only a
guide. The ``bz_pe`` figures were printed by ``syn/signoff.tcl`` run again on its
final database, because its layout had started with the earlier script,
which gave the same checks without the cells and the area. Its detailed
router went from 5,958 violations after the first pass to none.
``bz_pe``, ``bz_ppu_lane``, ``bz_cmd`` and ``bz_noc`` were placed before
the placement window of ``syn/config.mk`` was widened, and no cell of any of
them moved more than the default window allows (10.9 um, 0.7 um, 1.2 um and
1.0 um at most). The detailed routing of ``bz_cmd`` and ``bz_noc`` was run
again from their global routes, after the earlier runs had been stopped, on
netlists that their synthesis on the final RTL reproduces byte for byte.
The router of ``bz_noc`` went from 7,219 violations after the first pass to
none after the fifth, in 99 minutes with four threads, and peaked at
12.9 GB. That of ``bz_cmd`` went from 4,791 to none in six passes, in 40
minutes with six threads, and peaked at 10.9 GB. Two earlier starts of the
``bz_cmd`` route were stopped when the two routes together left less than
1 GB of memory free.

``bz_seq`` was placed, given its clock tree and globally routed with the
present config, and detail-routed alone on six threads in 48 minutes. Its
router went from 8,553 violations after the first pass to none after the
sixth and peaked at 13.3 GB. No cell of its placement moved more than
1.1 um.

``bz_feed`` (third attempt, see below) and the pooling block were
detail-routed side by side from the global routes of the table "Blocks up
to global routing" and of the third ``bz_feed`` run. The router of
``bz_feed`` went from 13,130 violations after the first pass to none after
the ninth, in 49 minutes with six threads, and peaked at 14.5 GB. That of
``bz_ppu_pool`` went from 7,934 to none after the seventh, in 45 minutes
with three threads, and peaked at 8.8 GB. The abstract of ``bz_ppu_pool``
(LEF and a timing model per corner) was written after its sign-off. The
cell counts of the table are those of the final netlists, with the hold
buffers of clock tree synthesis, which is why ``bz_feed`` has 31,800 cells
against 26,020 after synthesis.

``bz_glb`` routed every net with no DRC violation, but one hold path at the
fast corner fails sign-off. It was placed, like ``bz_cmd`` and ``bz_noc``,
before the placement window was widened, on a netlist that synthesis of the
final RTL reproduces byte for byte. Its detailed route, resumed from its
global route, went from 15,920 violations after the first pass to none after
the eighth in 63 minutes with six threads, and peaked at
20.6 GB, so it can only run alone on this machine. The worst hold paths
(-5.9 ps to -3.8 ps) all run from ``bank_wdata_r`` to the ``wd_in`` pins of
the RAM macros, the paths on which the hold repair after global routing had
inserted 737 buffers with no margin. For the second attempt
``syn/config.mk`` repairs hold of ``bz_glb`` with a 10 ps margin. A 20 ps
margin ran out of buffers in clock tree synthesis (RSZ-0060, 7,877 hold
buffers). With 10 ps, clock tree synthesis inserted 7,199 hold buffers for
1,996 endpoints (6,788 for 1,892 with none), and global routing ended with
no overflow, 180 more hold buffers, worst setup slack +179.7 ps and worst
hold slack +10.1 ps at BC (``5_global_route.rpt``). Its detailed route has
not been run.

``bz_csr`` was laid out again with ``make pnr PNR_UNITS=bz_csr SYN_CORES=1``
on the present config, from synthesis (6,941 cells) to sign-off in 28
minutes of wall-clock time with one core, beside another route. Its
detailed router went from 1,432 violations after the first pass to none
after the fourth, and peaked at 2.7 GB. Its slacks and die area are those
of the previous release's layout, whose row gave 7,611 cells from a count
that was not made by ``syn/signoff.tcl``. An earlier ``bz_csr`` layout with
the unshifted port delays had passed too
(WC +582 ps and +19 ps, BC +671 ps and +48 ps).

No other design has reached sign-off:

- ``bz_ppu`` has not been laid out. Its two blocks now have abstracts, and
  its synthesis with the lanes as blocks and its floorplan and power grid
  were run as the trial above. The run is
  ``make pnr PNR_UNITS=bz_ppu`` after the blocks.
- The blocks of ``bz_dma`` were placed, given their clock trees and
  globally routed (table below). Their detailed routing and the layout of
  ``bz_dma`` with their abstracts have not been run. The run is
  ``make pnr PNR_UNITS="bz_dma_rd_data bz_dma_wr bz_dma"``.

``bz_ppu_pool`` failed global routing twice with the 2 um halo. The macro
placer had set its six column-queue macros in three columns, and in the
right-hand pair of columns the pin edges of two macros faced the backs of
the other two across a 4 um channel. The first run ended with an overflow
of 107 (GRT-0116), all of it at the upper end of that channel, where the
pins of the upper macro leave. Under the M5 ceiling of a block that channel
is the only way out for those pins. The second run let a block's global
route end congested (``GLOBAL_ROUTE_ARGS`` in ``syn/config.mk``), and its
first route ended with the same overflow, but the incremental route after
the repair of the design does not take that option and stopped on the
congestion (GRT-0232).

The third run gives ``bz_ppu_pool`` the halo of ``bz_dma_wr``, 6 um at the
sides and 2 um at the ends, and its global route no longer accepts
congestion, so an overflow fails the stage at once. Synthesis gave the same
netlist as in the two failed runs, byte for byte. The macro placer kept the
three columns, with 12 um or more in front of each pin edge, and the first
global route was free of overflow after four of its extra iterations. The
three incremental routes of the stage (after the repair of the design, after
the repair of timing and after power recovery) ended without error. Its
figures are in the table below.

.. list-table:: Blocks up to global routing, reduced build
   :header-rows: 1

   * - Block
     - Cells
     - Macros and side halo
     - Die area
     - Cells not legalized
     - After clock tree synthesis
     - After global routing
     - Overflow
   * - ``bz_ppu_pool``
     - 24,555
     - 6, 6 um
     - 11,779 um2
     - 0
     - +265.4 ps, +2.9 ps
     - +206.0 ps, +0.4 ps
     - 0 of 24,856 nets
   * - ``bz_dma_wr``
     - 25,338
     - 12, 6 um
     - 15,987 um2
     - 0
     - +229.8 ps, +0.01 ps
     - +151.4 ps, +2.7 ps
     - 0 of 28,249 nets
   * - ``bz_dma_rd_data``
     - 22,192
     - none
     - 6,803 um2
     - 0
     - +73.3 ps, +50.6 ps
     - +61.7 ps, +51.0 ps
     - 0 of 21,764 nets

These are the ORFS stages of ``make pnr`` for a block (``BZ_BLOCK=1``,
``BZ_SIZE=small``) up to the ORFS target ``grt``, run with one core on the
RTL of this release. Cells are after synthesis and include the macros. The
slacks are setup and hold, each the worst over both corners, from
``4_cts_final.rpt`` and ``5_global_route.rpt``. Every worst setup path is
at ``WC``. A count of zero means that detailed placement and both
legalizations inside clock tree synthesis placed every cell.
``bz_dma_rd_data`` takes the shared ``GLOBAL_ROUTE_ARGS`` of a block, which
accept congestion, and its route still ended without overflow.

The macro placer set 11 of the 12 macros of ``bz_dma_wr`` in a row along
the top edge and a row along the bottom edge. Three pairs of them face pin
edge to pin edge, two across 12 um and one across 14.2 um, which is the
case its halo was chosen for (see "DMA cells"). The first global route was
free of overflow after three extra iterations.

Hold repair added 1 buffer to ``bz_ppu_pool`` in clock tree synthesis and 8
in global routing, where the worst hold path, into a macro's write data,
had -7.0 ps. ``bz_dma_wr`` needed 756 in clock tree synthesis, where 640
endpoints failed hold by up to 55 ps, the worst of them write data and
address inputs of its macros, and 10 in global routing (-12.3 ps at worst).
``bz_dma_rd_data`` needed none. After global routing the hold margin of
``bz_ppu_pool`` is +0.4 ps and that of ``bz_dma_wr`` +2.7 ps, so the
parasitics of the detailed route decide whether they pass.

Detailed routing, sign-off and the abstracts of the two ``bz_dma`` blocks
have not been run. Those of ``bz_ppu_pool`` are in the table "Reduced
build". The clock tree stage of ``bz_ppu_pool`` and the global route of
each block were stopped once when the machine ran short of memory, and each
was run again from its last finished stage.

``bz_feed`` failed twice in placement legalization (DPL-0036). The floorplan
step of ORFS gives every load of a constant its own tie cell. ``bz_feed`` has
2,726 such loads: the 64 write-mask pins of each of its 28 register-file
macros (1,792), 420 constant write-data and address pins of those macros,
and 514 constant bits of its two GLB request outputs. The macro placer covers every
macro and its 2 um halo with a placement blockage and lines the macros up
with nothing but the halos between them, so no tie cell can sit beside the
pin it drives. Both runs had the same macro placement (the logs give the
same checksum). The lane memories formed the top row, and at its left end
the next row of macros lay 4.6 um below, which left one free cell row
between their halos. The tie cells of that corner piled up in it, and all
but one of the failing tie cells of both runs belong to the top row.

- The first run could not place 38 tie cells of lane memory 3 within the
  legalizer's default window of about 27 um.
- The second run widened the window of the detailed placement step to
  100 um (``DETAIL_PLACEMENT_ARGS`` in ``syn/config.mk``), which placed every
  cell, but the legalization inside clock tree synthesis keeps the default
  window and failed on 42 tie cells of lane memories 1, 3 and 5 and of one
  return queue.

We did not try a wider halo, because the blockage grows with it and the
macros stay as close as their halos allow. For the third run ``syn/config.mk`` sets ``SKIP_REPAIR_TIE_FANOUT`` for
``bz_feed`` alone, so the layout keeps the single tie-high and tie-low cells
that synthesis maps. The tie-high cell drives the 1,793 write-mask and data
pins, and the tie-low cell 419 macro pins and the 514 output bits. The ASAP7
tie cells have no load limit in their Liberty view, and a constant net is
not timed, so the resizer leaves both nets unbuffered. The setting acts from
the floorplan on, and the synthesized netlist is the same file byte for
byte as that of the two failed runs.

We ran the third attempt through the ORFS targets that ``make pnr`` calls,
from ``synth`` to ``grt``, with one core and every other setting of
``syn/config.mk`` as for the second run, and its detailed routing and
sign-off afterwards (table "Reduced build"). The tie-high net has 1,794
terminals across the die. It is static, and the flow runs no noise
analysis on it.

.. list-table:: ``bz_feed``, third layout run to global routing
   :header-rows: 1

   * - Stage
     - Result
   * - synthesis
     - 26,020 cells, among them 28 macros and 2 tie cells, the same netlist
       as before
   * - floorplan and macro placement
     - 25,992 standard cells at macro placement (28,716 in the failed
       runs), 2 um halos, lane memories in two rows of four at the top right
   * - placement
     - every cell placed, largest move 43.8 um
   * - clock tree synthesis
     - 162 clock buffers, 4,972 hold buffers for 1,744 endpoints, every cell
       placed by both legalizations, worst setup slack +77.7 ps (WC) and
       worst hold slack 0.0 ps (BC) (``4_cts_final.rpt``)
   * - global routing
     - overflow 0 on every layer, 405,274 um of wire, 15 buffers added by the
       repair after routing, 31,772 movable cells, worst setup slack
       +107.9 ps (WC) and worst hold slack +15.8 ps (BC), no violation
       (``5_global_route.rpt``)

No tie cell moved far in this run. The cells that moved more than the
default window of 27 um are 95 output buffers of the bottom edge, where the
macro placer put a row of macros against the ports. The wider window of the
detailed placement step placed them, so the run depends on it.

Gate-level simulation
---------------------

``make gls`` runs outside CI, after ``make pnr``. It takes the final netlist
of one laid-out unit of the reduced build (``GLS_UNIT``, ``bz_csr`` by
default, ``bz_pe`` or ``bz_cmd``) from
``build/syn/results/asap7/<unit>/small/6_final.v`` and simulates it in Icarus Verilog with the PDK's standard-cell Verilog
models against the unit's own testbench. The models keep the state of every
flop in a user-defined primitive, which starts unknown, so every flop of the
netlist starts at X. Icarus Verilog runs them without delays, the clock
tree included, so a capture race between flops on different clock buffers
would show as a failing check. ``GLS_NETLIST`` names another netlist of the
same unit, for instance the synthesized ``1_2_yosys.v`` or a copy of a
layout made elsewhere.

- The module of the netlist is renamed, and a shell under the unit's name
  (``dv/csr/gls_bz_csr.sv``, ``dv/pe/gls_bz_pe.sv``, ``dv/cmd/gls_bz_cmd.sv``)
  instantiates it in place of the RTL. From the first clock edge with
  ``rst_n`` low, the shell requires the control outputs to be known at every
  edge and the data outputs whenever they are valid, because the
  testbenches' compares let unknown bits pass.
- The shells share one checker (``dv/lib/bz_gls_check.sv``). It counts the
  edges and stops the run half a cycle after the first edge with an unknown
  output, so that the ``bz_pe`` and ``bz_cmd`` shells can print their
  outputs on that edge first.
- The run passes when the testbench prints its pass line, no check fails,
  vvp reports no run-time error and the shell reports no edge with an
  unknown output. vvp carries on after some errors, for instance a string
  compared in a ``case`` statement, so its messages are looked for too.

.. list-table:: Outputs checked by the shells
   :header-rows: 1

   * - Unit
     - At every edge after the first reset edge
     - When valid
   * - ``bz_csr``
     - ``o_apb_pready``, ``o_apb_pslverr``, ``o_ctrl``, ``o_irq``
     - ``o_apb_prdata`` when a read completes
   * - ``bz_pe``
     - every ready, ``o_ps_valid``, ``o_idle`` and the four event outputs
     - ``o_ps_data`` while ``o_ps_valid`` is high
   * - ``bz_cmd``
     - the three valids, ``o_flush`` and the fields ``ring_head``, ``busy``,
       ``halted``, ``aborting``, ``ev_done``, ``ev_error``,
       ``ev_abort_done`` and ``err_valid`` of ``o_status``
     - ``o_desc_req_addr``, ``o_rec_addr`` with ``o_rec_data`` and
       ``o_layer`` while their valids are high, and the error fields of
       ``o_status`` while ``err_valid`` is high

``tb_bz_csr`` runs with the parameters of the reduced build and seed 5, as
in ``csr_small``. Icarus Verilog does not compile ``inside``, output
arguments of functions or queues, so the testbench uses case lists, plain
arrays and loops instead. ``csr_full`` and ``csr_small`` run the same file
in Verilator.

``tb_bz_pe`` runs in random mode at row 5 with seed 2, as ``pe_random_row``
does, but with 400 of its 1,500 passes, so the run takes about half an
hour. Icarus Verilog draws other numbers from the same seed than Verilator,
so the passes are not those of ``pe_random_row``. The testbench is the one
that the ``pe_*`` tests run in Verilator. For Icarus Verilog it keeps the
passes' class handles in fixed arrays, the rows, weights, chain inputs and
expected words of every pass in queues of its package, and the mode in an
``if`` chain.

``tb_bz_cmd`` runs with the parameters of the reduced build and seed 9, as
in ``cmd_small``, with all of its 90 episodes. Icarus Verilog draws other
numbers from the same seed, so the episodes are not those of ``cmd_small``.
Icarus takes no queue of structures, no field select of an array element,
no unpacked function port, no bit or part select after a variable word
index and no ``inside``. The testbench therefore keeps the
descriptor words in a packed array, the ring in one array per field of a
slot and every field of a pending fetch, record or layer in a queue of its
own. vvp crashed on the size of a queue declared in a function, and on a
``return`` from a nested loop that declares its index, because Icarus runs
a block with declarations as a thread of its own. The testbench therefore
uses a counted array there and declares those indices ahead of the loops.
For the same reason a ``continue`` and a ``break`` no longer sit in a
block with declarations, although neither was seen to fail. Icarus has no
``shuffle``, and under ``__ICARUS__`` a loop of its own orders the regions.

Verilator draws a random value once per 32-bit word when it is written
straight into a field of the packed slot that straddles two words, so the
error address of a planned failure is drawn in a function of its own
(``error_addr``). With that, the logs of ``cmd_full``, ``cmd_small`` and
``cmd_err_info`` are the same as before the change, apart from the line
number of ``$finish`` and the run times.

Accumulators of ``bz_pe``
~~~~~~~~~~~~~~~~~~~~~~~~~~

With every flop at X the ``bz_pe`` netlist fails on the first chain word,
where ``o_ps_data`` has unknown bits (``+gls_strict`` added to
``GLS_ARGS_bz_pe``, at 43 ns after 21 edges with known outputs). The X
comes from the accumulators (``u_mac.acc_r``), which have no reset. The
RTL adds ``product_first_r ? '0 : acc_r[l]`` to the product, so the first
sum of a group does not depend on ``acc_r``. The synthesized adder spreads
that mask over several gates. For bit 26 the flop input is an ``AO22x1``
whose second term holds ``OAI21x1(acc_r[26], !product_valid_r,
NAND2x1(product_first_r, acc_r[26]))``. With ``product_valid_r`` and
``product_first_r`` high this is 1 for either value of ``acc_r[26]``, but
three-valued evaluation gives X. The unknown sum is written to the psum
scratchpad and leaves on the chain. The design is not at fault. In silicon
the flops power up at 0 or 1, and either value gives the right sum.

The shell therefore forces the 128 accumulator flops to seeded random bits
(``+gls_seed``, 1 by default) until the negedge after the first accumulate
edge, when every lane of ``acc_r`` is written, and then releases them. Every
other flop starts at X. ``make gls`` lists the forced bits from the netlist
(``GLS_HELD_bz_pe`` in ``syn/gls.mk``). A design that added ``acc_r``
without the first flag would add the random bits to its first sum, and the
testbench's compare would fail. No run with such a planted fault was made.
The synthesized netlist gives the same result with ``+gls_seed=7``, and it
passes the rate mode of ``tb_bz_pe`` (``+mode=rate``, 1,216 chain words at
rows 0 and 7, no off-rate gap).

.. list-table:: ``make gls``, reduced build
   :header-rows: 1

   * - Unit and netlist
     - Edges after reset
     - Testbench
     - Result
   * - ``bz_csr``, synthesized by ``make pnr`` (``1_2_yosys.v``, given as
       ``GLS_NETLIST``)
     - 167,614, none with an unknown output
     - pass, 4,371 accesses
     - pass
   * - ``bz_csr``, after layout (``6_final.v``)
     - 167,614, none with an unknown output
     - pass, 4,371 accesses
     - pass
   * - ``bz_pe``, synthesized (``1_2_yosys.v``), accumulators held
     - 100,338, none with an unknown output
     - pass, 6,225 chain words and the event totals checked
     - pass
   * - ``bz_pe``, after layout (``6_final.v``), accumulators held
     - 100,338, none with an unknown output
     - pass, 6,225 chain words and the event totals checked
     - pass
   * - ``bz_pe``, either netlist, ``+gls_strict``
     - 21, then ``o_ps_data`` unknown
     - stopped by the shell
     - fail
   * - ``bz_cmd``, synthesized (``1_2_yosys.v``)
     - 90,191, none with an unknown output
     - pass, 706 records and 201 FC hand-offs checked
     - pass
   * - ``bz_cmd``, after layout (``6_final.v``)
     - 90,191, none with an unknown output
     - pass, 706 records and 201 FC hand-offs checked
     - pass

Before the first reset edge the control outputs are unknown in every run,
as they must be with every flop at X. Both ``bz_csr`` netlists are those of
its layout on the present config, and both were run with the shared
checker in 4 minutes, on a machine with a load of 10 to 16 on 8 cores. In
each run the data of 3,025 completed reads were checked.

The ``bz_cmd`` netlists are copies of the results of the layout in the
table of "Results" under "Layout", given as ``GLS_NETLIST``. Both runs see
the same stimulus, and in each of them 3,778 edges had a valid request,
record, layer or error report whose data were checked. The run of the
laid-out netlist took 13 minutes and that of the synthesized one 12
minutes. No flop of ``bz_cmd`` had to be held.

Every ``bz_pe`` netlist was a copy given as ``GLS_NETLIST``. The laid-out
one was run again with the shared checker in 17 minutes and gave the same
figures as before, and so did the run with ``+gls_strict``, which printed
the outputs of the failing edge before it stopped. The synthesized one was
not run again, so its row is from the earlier shell, which had the same
checks (13 minutes).
