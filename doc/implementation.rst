Implementation
==============

We synthesize and lay out the block with the stock OpenROAD-flow-scripts
(ORFS) flow on the ASAP7 PDK. One design configuration (``syn/config.mk``)
and one constraints file (``syn/constraints.sdc``) serve every unit, block
and parent and the top level. The design is chosen with ``BZ_DESIGN`` (the
name of its top module) and its size with ``BZ_SIZE``. ``FLOW_HOME`` must
point to the ORFS ``flow`` folder, and every output goes to ``syn`` under the
build folder.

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

Every top module gets all four parameters, and a unit that does not declare
one ignores it. ``bz_dma``, ``bz_feed`` and ``bz_pe`` have no size parameter,
so their RTL is the same at both sizes.

Flow settings
-------------

- The RTL is read by the slang front end, with ``SYNTHESIS`` defined and
  assertions ignored. The macro models in ``rtl/ram/model`` are not read, so
  ``fakeram7_256x256`` and ``fakeregfile_64x64`` are black boxes taken from
  their LEF and Liberty views. The GDS merge accepts the macros without a
  layout.
- ``SYNTH_ARGS`` is ``-noabc`` and ``ADDER_MAP_FILE`` is empty. ABC still maps
  the logic once, after flip-flop mapping.
- Synthesis is timed at the slow corner (``WC``), and every stage from
  floorplan on at both corners (``WC`` and ``BC``). Each corner reads the
  PDK's NLDM libraries and the two macro libraries.
- The floorplan has a core utilization of 40% and a placement density of
  0.60. Macros get a 2 um halo, with the exceptions under "Layout".
- The flow refuses an inferred memory above 4,096 bits, so a larger array
  must sit behind a ``bz_ram_*`` wrapper. Yosys also infers a memory from an
  unpacked array of registers, so such arrays count against the limit even
  though they map to flip-flops.
- A design reads the packages, ``rtl/lib``, ``rtl/ram`` and its own folder
  (``bz_arr`` also ``rtl/noc`` and ``rtl/pe``, a block the folder of its
  unit, ``bz_top`` every folder). ORFS runs a design again only when a file it
  reads is newer than its netlist.
- The ORFS runs get two cores (``SYN_CORES``), and the synthesis targets run
  one design at a time even under ``make -j``.

Constraints
-----------

``clk`` has a period of 1,876 ps (533 MHz). Every other input and output is
constrained against ``clk`` with separate minimum and maximum delays. There
are no timing exceptions.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
   * - inputs, ``rst_n`` included
     - 30% of the period (563 ps)
     - 20 ps
   * - outputs
     - 30% of the period (563 ps)
     - -20 ps

Every delay is taken from the arrival of the clock at one flip-flop of the
design (``-reference_pin``), which stands for the clock of the neighbouring
unit. Under ideal clocks that is the clock edge itself. From clock tree
synthesis on it is the design's own insertion delay at the corner being
timed, so at each corner an input is launched and an output captured as
late as the design's own registers are clocked. The flow reads one SDC for
both corners, so a fixed latency could only be right at one of them. The SDC
takes the first flip-flop that OpenSTA lists, and the canonical SDC of
synthesis names it for every later stage.

The maximum delays leave the SoC side 30% of the period for its logic and
wires. The minimum delays hold the two sides of a connection between units
to one figure. A sending design's outputs must not change until 20 ps after
its clock arrives, and a receiving design assumes that its inputs hold that
long after its own clock arrives. With equal clock trees on both sides, what
one unit is held to is exactly what the next one assumes, at each corner.
The 20 ps is a clock-to-output time, which the PDK's flip-flops exceed at the
fast corner (about 30 ps), so a registered output needs no hold buffers and
an input needs them only where it reaches a register with less delay than
the register's hold time.

The premise is that the top level balances the clock pins of its units,
each loaded by the unit's own tree, so that their flip-flops are clocked
together. The skew that a top-level tree leaves between two units eats into
the clock-to-output time of the sending unit, and only a layout of the top
level can confirm it. ``bz_top`` holds only its units, so its ports keep the
ideal edge.

Hierarchical synthesis
----------------------

Flat, the full-size block is over six million cells, so ``make synth`` builds
it unit by unit:

#. every unit of ``bz_top`` and the PE are synthesized alone;
#. ``bz_arr`` is synthesized with ``bz_pe`` as a black box;
#. ``bz_top`` is synthesized with all its units as black boxes, which leaves
   only wiring;
#. each design is timed with OpenSTA against the timing models of its black
   boxes and then written out as a timing model itself
   (``write_timing_model``).

slang elaborates every instance into a module of its own, so only a black
box maps a unit once. Yosys writes the black box's parameters onto each
instance, and the OpenSTA netlist reader refuses them, so timing reads a copy
of the netlist without them (``timing.v``). A timing model holds the setup
and hold checks of every port, the clock-to-output delays and any
combinational arc from an input, so the paths between units are timed
through the units' own logic.

``syn/timing.tcl`` lists the worst paths overall, the worst
register-to-register paths, every failing path and, for every unit output
that an arc reaches, the worst path through it and the number of arcs it
crosses. ``syn/summary.sh`` prints each design's own cells, its cells with
the black boxes counted in full, and its worst slack. ``make synth
BZ_SIZE=small`` builds the reduced block the same way, and ``make synth
BZ_DESIGN=<unit>`` builds one unit and the units below it.

Results
-------

Slacks are in ps at the slow corner before placement, and cells include the
macros. The figures are from ``make synth`` on the RTL and constraints of
this release, except those of ``bz_arr`` and ``bz_top``, which are from the
row stage before its output register (Network on chip note, "Row stage").
``make synth`` has not been run since that change. Under ideal clocks the port delays are taken from the clock
edge itself ("Constraints").

.. list-table:: Full size, ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Register to register
     - Worst path
   * - ``bz_pe``
     - 24,814
     - +695
     - +695
     - weight macro read data to the product register of ``u_mac``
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
     - +396
     - +687
     - ``i_ppu_hold`` to the psum-out slice
   * - ``bz_dma``
     - 66,562
     - +533
     - +627
     - a realigner queue pointer to ``o_glb_load_req``
   * - ``bz_feed``
     - 26,020
     - +538
     - +538
     - ``u_ifmap`` command register to ``u_ifmap.addr_r``
   * - ``bz_seq``
     - 51,240
     - +311
     - +498
     - a register to ``o_ifmap_cmd_valid``
   * - ``bz_cmd``
     - 29,858
     - +337
     - +686
     - ``i_ctrl`` (ring base) to the fetch address register
   * - ``bz_csr``
     - 6,687
     - +588
     - +1,044
     - ``rst_n`` to ``o_apb_pready``
   * - ``bz_top``
     - 9 of its own, 7,244,068 with the units
     - +332
     - +523
     - ``rst_n`` through ``u_glb`` ``o_req_ready`` to ``u_ppu``
       ``i_glb_wr_ready``

``bz_ppu`` has the least margin, between two registers of its intake. In the
worst path of that earlier ``bz_arr`` the column-tag match of a row stage
drove ``i_if_valid`` of the 16 PEs of the row, the path that the output
register removes.

No design infers a memory above 4,096 bits, and every inferred memory maps
to flip-flops. The macros are the 32 ``fakeram7_256x256`` of ``bz_glb`` and
``fakeregfile_64x64`` elsewhere (one in each PE, 28 in ``bz_feed``, 50 in
``bz_dma`` and 44 in ``bz_ppu``). No module outside ``rtl/ram`` names one.

Paths between units
~~~~~~~~~~~~~~~~~~~

The whole block is 7,244,068 cells, its worst slack is +332 ps and no path
fails. No path crosses the combinational arcs of two units. A unit output
that has an arc from an input can join a path of the unit that drives it to
a path of the unit it drives. Every such output is listed below with the
worst top-level path through it.

.. list-table:: Paths through unit outputs with an arc, ``make synth``
   :header-rows: 1

   * - Outputs
     - Into
     - Worst slack
   * - ``bz_glb`` ``o_req_ready``
     - the eight requesters
     - +332 (PPU write) to +825 (psum read)
   * - ``bz_dma`` ``o_load_ready``, ``o_store_ready``
     - ``u_seq``
     - +1,031, +700
   * - ``bz_dma`` AXI valids and readies
     - ports
     - +579 to +682
   * - ``bz_dma`` ``o_glb_load_valid``, ``o_glb_store_valid``
     - ``u_glb``
     - +863, +1,002
   * - ``bz_dma`` ``o_desc_req_ready``, ``o_rec_ready``
     - ``u_cmd``
     - +908, +1,131
   * - ``bz_seq`` ``o_layer_ready``
     - ``u_cmd``
     - +949
   * - ``bz_ppu`` ``o_psum_ready``, ``o_cmd_ready``
     - ``u_noc``, ``u_seq``
     - +829, +875
   * - ``bz_csr`` ``o_apb_pready``, ``o_irq``
     - ports
     - +588
   * - ``bz_cmd`` ``o_abort``
     - ``u_dma``
     - +1,599

Every one of these paths starts at ``rst_n``, except those through
``o_layer_ready``, ``o_cmd_ready`` and ``o_abort``, which start at
registers. ``o_layer_ready`` starts at a register of ``bz_seq`` or, through
``i_flush``, at the control state register of ``bz_cmd``, and ``o_abort``
at the abort bit of ``bz_csr``. ``bz_glb`` registers ``o_req_ready`` behind
a two-entry request skid per port, so no path runs from a requester through
the bank arbiters and back. The input readies of ``bz_noc`` and the command
readies of ``bz_feed`` are registers, so those two units have no arc. Timing
is before placement, so wires will take more from every path above.

Layout
------

``make pnr`` lays out the reduced build design by design, in the order of
``PNR_UNITS`` in ``syn/syn.mk``. Every design is synthesized first, and one
of 40,000 cells or more is not laid out and counts as a failure. ``bz_dma``
(65,844 cells) and ``bz_ppu`` (83,548 cells, ``make synth BZ_DESIGN=<unit>
BZ_SIZE=small``) are over the limit, and ``bz_arr`` holds 16 PEs of 24,814
cells each and four row stages of about 11,000, so these three are laid out
as parents of blocks:

- ``bz_csr``, ``bz_cmd``, ``bz_glb``, ``bz_feed``, ``bz_noc`` and ``bz_seq``
  are laid out as units.
- ``bz_dma`` is the parent of ``bz_dma_rd_data`` (the load realigner, no
  macro) and ``bz_dma_wr`` (the write engine and its 12 queue macros). The
  read buffer keeps its 33 register-file macros in the parent, where M6 and
  M7 pass over them, because inside a block a wire can cross a macro only
  on M5.
- ``bz_arr`` is the parent of 16 abstracts of one ``bz_pe`` layout and four
  abstracts of one ``bz_noc_row`` layout, which takes its row number from a
  port. The flush registers, the chain links between PEs and the event
  counters are laid out in the parent and timed with the blocks as they
  are.
- ``bz_ppu`` is the parent of eight abstracts of one ``bz_ppu_lane`` layout
  (a requantization lane) and of ``bz_ppu_pool`` (the pooling engine and its
  six column-queue macros). The parent is the element path.

The list is ``bz_csr bz_cmd bz_dma_rd_data bz_dma_wr bz_dma bz_glb bz_feed
bz_noc bz_pe bz_noc_row bz_arr bz_seq bz_ppu_lane bz_ppu_pool bz_ppu``, every block
ahead of its parent, and ``make pnr PNR_UNITS="<designs>"`` runs part of it.

Blocks and parents
~~~~~~~~~~~~~~~~~~

The layout of a parent places the abstracts of its blocks as macros, in the
way of the ORFS hierarchical flow. A block may sit anywhere below its
parent, as ``bz_dma_rd_data`` sits inside ``bz_dma_rd``.

- ``make pnr`` sets ``BZ_BLOCK`` for a block. Its power grid ends on M5 pins,
  as the PDK's block strategy does, and it routes no higher than M5, so the
  parent can run its M6 stripes and its own wires over it (``syn/pdn.tcl``).
  The register-file macros inside a block get a grid that drops vias from
  the M5 stripes to their M4 pins.
- After sign-off, ORFS's ``generate_abstract`` writes the block's LEF view
  and one timing model per corner from the routed database and its
  extracted parasitics. It runs even when the block fails sign-off, so the parent can
  still be laid out and the block's failure stays on the list.
- ``make pnr`` sets ``BZ_BLOCKS`` for a parent. Its synthesis takes the
  blocks as black boxes from the RTL, and ``syn/blocks.tcl`` removes the
  parameters that slang puts on each block instance, because the OpenROAD
  netlist reader refuses them. From floorplan on the parent reads the
  blocks' LEF views and their timing models at each corner, so its paths run
  through the blocks' own port timing, and the GDS merge takes the blocks'
  layouts. The parent keeps the standard grid and connects its M6 stripes to
  the blocks' M5 pins.
- A parent is synthesized and laid out in the flow variant ``small_blocks``,
  so its netlist with black boxes never replaces the flat one of ``make synth
  BZ_SIZE=small``. A parent whose block has no abstract fails.

A block is signed off with the same SDC as a unit, so its port budgets stand
in for the rest of its unit. The parent's grid was checked on a trial
floorplan of ``bz_ppu`` with the lanes as blocks, where each lane got 98 vias
per supply net from the M6 stripes to its M5 pins.

``make synth-blocks BZ_DESIGN=<unit>`` runs the synthesis of ``make pnr``
for the blocks of a unit and for the unit with them as black boxes, and times
each netlist at the slow corner before placement. The blocks are timed
against the SDC and the parent against models written from the blocks'
netlists.

.. list-table:: Blocks of ``bz_dma``, ``make synth-blocks BZ_DESIGN=bz_dma``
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

The worst path of the load realigner starts at ``i_cmd``, which in
``bz_dma`` comes from a flip-flop, far earlier than its port budget.

``make synth-modules BZ_DESIGN=bz_ppu BZ_SIZE=small`` keeps every module and
gives the requantization lane 4,353 cells, the pooling engine
(``bz_ppu_pool``, ``bz_ppu_pool_window`` and six macros) 27,118 cells and the
element path (``bz_ppu``, ``bz_ppu_intake``, ``bz_ppu_param``,
``bz_ppu_pack``, ``bz_ppu_queue``, ``bz_ppu_fc``, ``bz_ppu_finish`` and 30
macros) 31,422 cells. A kept module is not optimized across its ports, so
these figures are above those of a flat run.

Per-design settings
~~~~~~~~~~~~~~~~~~~

``syn/config.mk`` sets these exceptions to the common settings:

.. list-table::
   :header-rows: 1

   * - Designs
     - Setting
     - Reason
   * - every block but ``bz_dma_wr`` and ``bz_ppu_pool``
     - global route allowed to end congested (``-allow_congestion``)
     - Under the M5 ceiling the pins of facing macros can only leave through
       the channel between them, and the detailed router, whose DRC count is
       part of the sign-off, can resolve the congestion.
   * - ``bz_dma_wr``, ``bz_ppu_pool``, ``bz_dma``
     - macro halo of 6 um at the sides and 2 um at the ends, global route
       fails on the first overflow
     - A channel between two facing pin edges with 2 um halos holds about
       145 tracks for some 210 wires, and the incremental routes after
       repair do not accept congestion. The read-buffer macros of ``bz_dma``
       have the same pin edge.
   * - ``bz_glb``, ``bz_pe``
     - hold repair with a 10 ps margin (``HOLD_SLACK_MARGIN``)
     - The write data of the bank RAMs and of the PE's weight memory reaches
       the macros' inputs with little more than their hold time. The flow
       repairs hold only before detailed routing, and with no margin the
       final parasitics left -5.9 ps (``bz_glb``) and -2.9 ps (``bz_pe``) at
       ``BC``.
   * - ``bz_feed``
     - the tie cells of synthesis are kept (``SKIP_REPAIR_TIE_FANOUT``)
     - One tie cell per constant load piles up in the single free cell rows
       between the halos of its 28 macros, and legalization failed there.
   * - every parent
     - core utilization of 60% (45% for ``bz_dma`` and ``bz_arr``, below),
       the clock port fixed at the middle of the bottom edge (``syn/io_clock.tcl``), macros kept 10 um inside the
       core (``BZ_MACRO_FENCE``, ``syn/macro_fence.tcl``)
     - At 40% a parent's die is mostly empty and its clock tree long
       (``bz_arr`` came to 619 um a side). With no fence the macro placer
       set macros against the top edge of the core, and the hold buffers of
       the input ports there could not be legalized in clock tree synthesis
       (DPL-0036).
   * - ``bz_dma``
     - core utilization of 45%
     - At 60% its global route overflowed on M6 and M7, the only layers
       that cross its blocks and its read-buffer macros.
   * - ``bz_arr``
     - macro halo of 10 um on every side of the PE and row-stage
       abstracts, core utilization of 45%
     - With 2 um halos the global route overflowed by 22,846 around the PEs
       at 14% use overall. At 60% the PEs with 10 um halos took 91% of the
       core and the macro placer found no solution (MPL-0040).
   * - ``bz_arr``
     - clock tree synthesis clusters the clock pins of the abstracts in
       pairs within 50 um (``CTS_ARGS``)
     - By default the PE clock pins were clustered in groups of up to four
       within 192 um, and a trial tree on the placed parent reached them
       after 559 ps to 1,314 ps. In pairs within 50 um the spread was
       591 ps to 943 ps.
   * - every design
     - detailed placement window of 100 um (``DETAIL_PLACEMENT_ARGS``)
     - Cells that global placement leaves inside a row of macro halos can be
       further from a free site than the default window of about 27 um.

The legalization inside clock tree synthesis keeps the default window. The
kept tie-high cell of ``bz_feed`` drives a static net of 1,794 terminals
across the die, on which the flow runs no noise analysis.

Sign-off
~~~~~~~~

``syn/signoff.tcl`` reads the final database with propagated clocks and its
extracted parasitics, and passes a design when:

- every signal net with two or more pins has routing,
- the detailed router's report and its metrics both give no DRC violation
  (a missing report or metric fails),
- setup and hold slack are not negative at ``WC`` or at ``BC``.

It also prints the design's cells (fill and tap cells not counted) and die
area. At the end ``syn/pnr_summary.sh`` prints a line per design from those
logs, with the sum of the ORFS stage times as its run time, and a missing log
or line fails ``make pnr``.

Layout results
~~~~~~~~~~~~~~

Cells are those of the final netlist, with the hold buffers. Slacks are the
worst at each corner from ``syn/signoff.tcl``. Every run used the RTL and
the port delays of this release. The designs not listed did not pass
("Misses").

.. list-table:: Reduced build, ``make pnr``
   :header-rows: 1

   * - Design
     - Cells
     - Die area
     - Unrouted nets
     - DRC violations
     - Setup and hold at WC
     - Setup and hold at BC
     - Result
   * - ``bz_csr``
     - 7,137
     - 2,712 um2
     - 0 of 7,422
     - 0
     - +443.8 ps, +40.9 ps
     - +685.9 ps, +26.1 ps
     - pass
   * - ``bz_cmd``
     - 30,552
     - 10,830 um2
     - 0 of 31,164
     - 0
     - +145.4 ps, +34.6 ps
     - +656.6 ps, +24.9 ps
     - pass
   * - ``bz_dma_rd_data`` (block)
     - 21,349
     - 6,803 um2
     - 0 of 21,624
     - 0
     - +106.0 ps, +59.9 ps
     - +462.8 ps, +36.8 ps
     - pass
   * - ``bz_dma_wr`` (block)
     - 26,866
     - 15,987 um2
     - 0 of 27,830
     - 0
     - +198.9 ps, +49.8 ps
     - +572.9 ps, +4.8 ps
     - pass
   * - ``bz_feed``
     - 28,730
     - 24,591 um2
     - 0 of 31,641
     - 0
     - +193.5 ps, +38.6 ps
     - +792.5 ps, +11.5 ps
     - pass
   * - ``bz_noc``
     - 39,707
     - 13,546 um2
     - 0 of 40,387
     - 0
     - +409.6 ps, +31.8 ps
     - +850.7 ps, +20.3 ps
     - pass
   * - ``bz_pe`` (block)
     - 24,272
     - 9,187 um2
     - 0 of 24,326
     - 0
     - +326.5 ps, +39.8 ps
     - +848.4 ps, +7.7 ps
     - pass, second attempt
   * - ``bz_noc_row`` (block)
     - 11,111
     - 4,069 um2
     - 0 of 11,494
     - 0
     - +426.8 ps, +31.8 ps
     - +914.7 ps, +26.3 ps
     - pass
   * - ``bz_seq``
     - 39,186
     - 13,878 um2
     - 0 of 39,609
     - 0
     - +208.4 ps, +39.9 ps
     - +661.9 ps, +26.0 ps
     - pass
   * - ``bz_ppu_lane`` (block)
     - 4,283
     - 1,522 um2
     - 0 of 4,340
     - 0
     - +202.7 ps, +7.7 ps
     - +798.0 ps, +14.5 ps
     - pass
   * - ``bz_ppu_pool`` (block)
     - 24,326
     - 11,779 um2
     - 0 of 24,699
     - 0
     - +256.5 ps, +25.9 ps
     - +809.6 ps, +4.8 ps
     - pass

Sign-off prints the clock latency of each design's tree, from which the
port delays are taken. ``bz_csr`` reaches its flip-flops after 119 ps to
149 ps at ``WC`` and 64 ps to 82 ps at ``BC``, and ``bz_cmd`` after 204 ps
to 235 ps and 121 ps to 142 ps. The reference is one of those flip-flops,
so an input of ``bz_cmd`` is launched about 100 ps earlier at ``BC`` than
at ``WC``, as the tree of a neighbouring unit of the same size would launch
it.

The first layout of ``bz_pe`` under these delays repaired hold with no
margin. The repair after global routing found no violation, and after
detailed routing ten paths from ``i_flt_data`` to the write-data pins of the
weight macro were left between -2.9 ps and -2.3 ps at ``BC``. The second
attempt, in the table, repairs hold with the 10 ps margin of "Per-design
settings" from clock tree synthesis on (140 hold buffers there against 79)
and passes.

Misses
~~~~~~

``bz_arr`` misses setup after two attempts under these port delays, the
first attempt of ``bz_dma`` did not get through global routing, the first
attempt of ``bz_glb`` was stopped unfinished in detailed routing, and
``bz_ppu`` has not been laid out under them. The first attempt of ``bz_seq``
was stopped unfinished in detailed routing as well, and its second is in
the table.

- The second attempt of ``bz_arr`` places 16 PE and four row-stage
  abstracts beside 1,870 cells of its own, packed to 45% on a core of
  363,240 um2. Its global route ended with no overflow at 11% use. The
  worst setup slack at ``WC`` was -241.3 ps after clock tree synthesis and
  -322.8 ps after global routing and repair, on 15 endpoints, every one the
  ``rst_n`` pin of a PE. The input is launched 563 ps after the parent's own
  flip-flops are clocked, and clock tree synthesis delays those to 977 ps
  with a chain of buffers to match the PEs' inner trees, while the tree
  reaches the PE's clock pin after 602 ps. The wire across the die takes
  about 800 ps more, and the PE's timing model asks for 384 ps of setup at
  that pin for its own reset tree. Detailed routing with four threads had
  reached 22.7 GB at 20% of its first iteration, near the memory of the
  machine, and was stopped there.
- The first attempt of ``bz_arr`` had the row stages inside the parent and
  its PEs at 2 um halos on a core packed to 60%. Its global route overflowed
  by 22,846 (GRT-0116), and its worst setup path after clock tree
  synthesis, -442.2 ps, ran from a row stage's ifmap queue through the ID
  compare into ``i_if_valid`` of a PE. Since then the row stages offer from
  registers and are blocks of their own, and the flush is registered once
  per row (Network on chip note, "Row stage" and "Flush and idle"), which
  removed that path and the path from ``i_flush`` into the PEs.
- The first attempt of ``bz_glb`` (34,586 cells before placement) had
  +297.0 ps of setup slack at ``WC`` after global routing and one hold path
  at -5.4 ps at ``BC``, from a write-data register to the write-data pin of
  a bank macro, which the hold repair after detailed routing would have to
  close. Its detailed route peaked at 17.7 GB with four threads and was
  stopped in its third iteration with 2,521 violations left.
- The first attempt of ``bz_dma``, packed to 45%, had +54.3 ps at ``WC``
  after clock tree synthesis, and its global route still overflowed after 25
  of its 30 congestion iterations, where the run was stopped unfinished. Its
  read-buffer macros now keep 6 um at their pin edges, which no layout has
  tried yet.

Layout runs
~~~~~~~~~~~

``make pnr`` runs the designs one after another, and we start parts of the
list side by side with ``PNR_UNITS`` on a machine of 23 GB. Detailed routing
takes the most memory, and a detailed route that peaks above 12 GB is run
with no other route beside it. These are ``bz_noc`` (13.7 GB with six
threads), ``bz_seq`` (13.3 GB), ``bz_feed`` (14.5 GB), ``bz_ppu`` (18.7 GB
with four threads) and ``bz_glb`` (20.8 GB with six threads). The other
recorded peaks are 10.9 GB for ``bz_dma_wr``, 10.7 GB for ``bz_cmd``,
9.5 GB for ``bz_ppu_pool``, 8.4 GB for ``bz_pe``, 7.5 GB for
``bz_dma_rd_data`` and 2.7 GB for ``bz_csr``. The detailed route of the
``bz_arr`` parent passed 22.7 GB with four threads before it was a fifth
done ("Misses"). With two threads on two cores the whole flow, synthesis to
sign-off, took 12 minutes for ``bz_csr``, 7 for ``bz_ppu_lane`` and 52 for
``bz_pe``, and with four threads from global routing on 23 minutes for
``bz_noc_row``, 44 for ``bz_seq`` and 52 for ``bz_feed``, whose detailed
route peaked at 13.5 GB. On eight cores, with two threads up to
clock tree synthesis, four from global routing on and two designs routed
side by side, it took 49 minutes for ``bz_dma_rd_data``, 69 for
``bz_dma_wr``, 55 for ``bz_cmd`` and 57 for ``bz_ppu_pool``, of which the
detailed route took 38, 52, 41 and 44. ``bz_noc`` with six threads from
global routing on took 36 minutes, 21 of them in detailed routing.

Gate-level simulation
---------------------

``make gls`` runs outside CI, after ``make pnr``. It takes the final netlist
of one laid-out design of the reduced build (``GLS_UNIT``, ``bz_csr`` by
default, ``bz_pe`` or ``bz_cmd``) and simulates it in Icarus Verilog with the
PDK's standard-cell Verilog models against the unit's own testbench.
``GLS_NETLIST`` names another netlist of the same unit, for instance the
synthesized ``1_2_yosys.v`` or a copy of a layout made elsewhere. The models
keep the state of every flop in a user-defined primitive, which starts
unknown, so every flop of the netlist starts at X. Icarus runs them without
delays, the clock tree included, so a capture race between flops on
different clock buffers would show as a failing check.

- The module of the netlist is renamed, and a shell under the unit's name
  (``dv/csr/gls_bz_csr.sv``, ``dv/pe/gls_bz_pe.sv``, ``dv/cmd/gls_bz_cmd.sv``)
  instantiates it in place of the RTL. From the first clock edge with
  ``rst_n`` low, the shell requires the control outputs to be known at every
  edge and the data outputs whenever they are valid, because the
  testbenches' compares let unknown bits pass.
- The shells share one checker (``dv/lib/bz_gls_check.sv``). It counts the
  edges and stops the run half a cycle after the first edge with an unknown
  output, so that a shell can print its outputs on that edge first.
- The run passes when the testbench prints its pass line, no check fails,
  vvp reports no run-time error and the checker reports no edge with an
  unknown output. vvp carries on after some errors, so its messages are
  looked for too.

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
     - the three valids, ``o_flush``, ``o_abort`` and the fields
       ``ring_head``, ``busy``, ``halted``, ``aborting``, ``ev_done``,
       ``ev_error``, ``ev_abort_done`` and ``err_valid`` of ``o_status``
     - ``o_desc_req_addr``, ``o_rec_addr`` with ``o_rec_data`` and
       ``o_layer`` while their valids are high, and the error fields of
       ``o_status`` while ``err_valid`` is high

The testbenches are those that the unit tests run in Verilator, written so
that Icarus compiles them (case lists in place of ``inside``, fixed arrays
and per-field queues in place of queues of classes and structures).
``tb_bz_csr`` runs with the reduced parameters and seed 5, as ``csr_small``
does. ``tb_bz_pe`` runs in random mode at row 5 with seed 2, as
``pe_random_row`` does, but with 400 passes in place of 1,500.
``tb_bz_cmd`` runs with the reduced parameters and seed 9, as ``cmd_small``
does, with all 90 episodes. Icarus draws other numbers from a seed than
Verilator, so the stimulus is not that of the Verilator tests.

Accumulators of ``bz_pe``
~~~~~~~~~~~~~~~~~~~~~~~~~

The accumulators of ``bz_pe`` (``u_mac.acc_r``) have no reset. The RTL adds
``product_first_r ? '0 : acc_r[l]`` to the product, so the first sum of a
group does not depend on ``acc_r``, but the synthesized adder spreads that
mask over several gates. For bit 26 the flop input holds
``OAI21x1(acc_r[26], !product_valid_r, NAND2x1(product_first_r,
acc_r[26]))``, which is 1 for either value of ``acc_r[26]`` when both flags
are high, but X in three-valued evaluation. With every flop at X the first
chain word therefore has unknown bits. The design is not at fault, because a
flop in silicon powers up at 0 or 1 and either value gives the right sum.

The shell therefore forces the 128 accumulator flops to seeded random bits
(``+gls_seed``, 1 by default) until the negedge after the first accumulate
edge, when every lane of ``acc_r`` is written, and then releases them
(``+gls_strict`` leaves them at X). Every other flop starts at X.
``make gls`` lists the forced bits from the netlist
(``GLS_HELD_bz_pe`` in ``syn/gls.mk``). A design that added ``acc_r``
without the first flag would add the random bits to its first sum and fail
the testbench's compare, but no run with such a planted fault was made. The
synthesized netlist gives the same result with ``+gls_seed=7``.

Gate-level results
~~~~~~~~~~~~~~~~~~

.. list-table:: ``make gls``, reduced build
   :header-rows: 1

   * - Unit and netlist
     - Edges after reset
     - Testbench
     - Result
   * - ``bz_csr``, synthesized (``1_2_yosys.v``) and after layout
       (``6_final.v``), each
     - 167,614, none with an unknown output
     - pass, 4,371 accesses, 3,025 read completions checked
     - pass
   * - ``bz_pe``, synthesized and after its layout as a unit, each with the
       accumulators held
     - 100,338, none with an unknown output
     - pass, 6,225 chain words and the event totals checked
     - pass
   * - ``bz_pe``, either netlist, ``+gls_strict``
     - 21, then ``o_ps_data`` unknown
     - stopped by the shell
     - fail
   * - ``bz_cmd``, after layout
     - 160,639, none with an unknown output
     - pass, 1,038 records, 239 FC hand-offs, 67 aborts around a timed
       error and 80 ring register writes around a start checked, 5,443
       edges with valid data
     - pass

Before the first reset edge the control outputs are unknown in every run,
as they must be with every flop at X. The ``bz_csr`` and ``bz_cmd`` netlists
after layout are those of "Layout results", and the synthesized ``bz_csr``
netlist is that of the same RTL. The synthesized ``bz_cmd`` netlist of the
present RTL has not been simulated. The laid-out ``bz_pe`` netlist is that
of its earlier layout as a unit, and the netlist of its layout as a block of
``bz_arr`` has not been simulated. The synthesized ``bz_pe`` run was made
with an earlier shell that had the same checks but not the shared
checker. A run takes 4 minutes for ``bz_csr``, 12 to 13 minutes for
``bz_cmd`` and 13 to 17 minutes for ``bz_pe`` on a loaded machine.

Top-level netlist
~~~~~~~~~~~~~~~~~

``make gls-top-reset`` and ``make gls-top-sim`` take the netlists of ``make
synth BZ_SIZE=small``: ``bz_top`` and ``bz_arr`` with their black boxes and
every unit alone, with the black-box parameters stripped. The runs below
were made on commit ``a1ee542``, whose netlists together are 760,077 cells,
104,097 of them flops, and 134 macros on their models in ``rtl/ram/model``.

- ``gls-top-reset`` runs the netlist in Icarus Verilog with every flop at X,
  an idle AXI slave and APB reads of ``ID``, ``CONFIG``, ``STATUS`` and
  ``IRQ_STATUS`` from the first cycle after reset
  (``dv/top/gls_tb_bz_top.sv``). It passes: the AXI valids and readies,
  ``PREADY``, ``PSLVERR`` and ``o_irq`` are known on all 507 edges after
  reset, no transfer starts and the reads return their specified values
  (compile 81 s, run 127 s).
- ``gls-top-sim`` builds each unit's netlist as a Verilator library, because
  the flat netlist was still being elaborated after 20 minutes at 5 GB, and
  links them under ``tb_bz_top``. Verilator runs the PDK's flop primitive
  with blocking assignments, so a value passed through two flops in one edge
  and the test stalled. The build therefore takes ``dv/top/gls_dff.v``, a
  nonblocking model of ``DFFHQx4_ASAP7_75t_R``, the only flop of the
  netlist. ``top_smoke`` passes (576 output bytes, record and six counters
  equal to the model, build 922 s, run 1 s). ``top_random_small_s1`` (169
  layers, seed 3) passed on the netlist of an earlier RTL, before the abort
  cut, and has not been run on the netlist of this commit.
