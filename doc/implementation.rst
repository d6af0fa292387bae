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
- Macros get a 2 um halo. The GDS merge accepts the macros without a layout.
- The flow refuses an inferred memory above 4,096 bits. Arrays larger than
  that must sit behind a ``bz_ram_*`` wrapper. Yosys also infers a memory from
  an unpacked array of registers, so such arrays count against the limit
  even though they map to flip-flops.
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
     - 563 ps (30%)
     - 94 ps (5%)
   * - outputs
     - 563 ps (30%)
     - 94 ps (5%)

The maximum delays leave the SoC side 30% of the period for its own logic and
wires. The minimum delays stand for a clock-to-output time and a short wire
outside the block. There are no timing exceptions.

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

Slacks are in ps at the slow corner before placement, with the port budgets
above. Cells include the macros. ``make synth`` runs
``make synth BZ_DESIGN=<unit>`` for every unit, so one run gives every figure
of the full-size table. The rows below were measured one unit at a time with
``make synth BZ_DESIGN=<unit>``. ``bz_seq``, ``bz_feed``, ``bz_dma`` and
``bz_ppu`` were run on the RTL that has the ``FC`` datapath, and the other
units on the RTL just before it, which differs from it in none of their
sources or types. ``bz_arr`` was not run again in the time available, and
its row is from the earlier run, whose PE figures the new ``bz_pe`` run
repeats exactly.

.. list-table:: Full size, ``make synth BZ_DESIGN=<unit>``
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
     - weight scratchpad macro to ``u_mac.product_r``
   * - ``bz_arr``
     - 292,047 with 256 PE black boxes, 6,644,175 with the PEs
     - +331
     - +331
     - row-stage register to ``u_pe.i_if_valid``
   * - ``bz_glb``
     - 199,139
     - +122
     - +947
     - ``rst_n`` to ``o_req_ready``
   * - ``bz_ppu``
     - 135,827
     - +155
     - +155
     - element intake register to ``u_intake.ready_r``
   * - ``bz_dma``
     - 70,592
     - +457
     - +686
     - ``rst_n`` to ``o_store_ready``
   * - ``bz_noc``
     - 126,668
     - +493
     - +707
     - ``i_col_out_valid`` to ``u_psum_out`` ready
   * - ``bz_seq``
     - 38,865
     - +450
     - +591
     - command register to ``o_ppu_cmd_valid``
   * - ``bz_feed``
     - 67,917
     - +333
     - +429
     - ``i_glb_if_rvalid`` to the read-return store of ``u_ifmap.u_pipe``
   * - ``bz_cmd``
     - 29,211
     - +213
     - +609
     - ``i_rec_done`` to ``head_rec_addr_r``
   * - ``bz_csr``
     - 6,687
     - +588
     - +1,044
     - ``rst_n`` to ``o_apb_pready``

``bz_arr`` without its PEs is the 16 row stages and the event counters. In
its worst path the column-tag match of a row stage drives ``i_if_valid`` of
the 16 PEs of the row, and the PE needs that input early because its window
count is updated from it. The path meets timing before wires, but it has the
largest fan-out of any path between registers in the array.

The ``bz_glb`` ready is combinational from ``rst_n``, ``i_req_valid`` and the
request address through the bank arbiters (628 ps inside the unit). Its
requesters drive the request from registers, as the GLB note requires, but
their own use of the ready in the same cycle does not fit at the top level
(below).

``bz_ppu`` now meets timing at full size. Its worst path is between
registers in the element intake (+155 ps to ``u_intake.ready_r``). The
residual add from the GLB read data, which missed by 29 ps on the RTL just
before the ``FC`` datapath, is no longer among the failing paths.

``bz_seq`` now meets timing. The layer quantities come from the legality
check with the layer, and the ifmap command queue that missed by 52 ps
before is loaded with 591 ps to spare. The worst register path of
``bz_cmd`` is in the record age counters (+609 ps), and the check adds no
path of its own near the limit.

The reduced build (``make synth BZ_SIZE=small``) was not run on this RTL.
``bz_dma``, ``bz_feed`` and ``bz_pe`` have no size parameter, so their
full-size netlists are also their reduced ones. ``bz_dma`` (70,592 cells)
and ``bz_feed`` (67,917 cells) are therefore above 40,000 cells in the
reduced build, because neither scales with the array. The reduced figures
of the other units are not measured.

Paths between units
-------------------

``make synth`` times ``bz_top`` against the units' models. This run was not
repeated on the RTL of the table above, so the figures of this section are
from the earlier RTL, before the changes to ``bz_cmd``, ``bz_seq``,
``bz_ppu``, ``bz_dma`` and ``bz_feed``. ``bz_glb`` has not changed since,
and its ready is still combinational. The whole block was
7,340,739 cells with a worst slack of -437 ps and a total negative slack
of -3,347 ps over 18 failing endpoints. Every failing path runs through the
combinational ready of ``bz_glb``: a requester's register drives the
request, the bank arbiter decides the ready, and the requester uses the
ready in the same cycle.

.. list-table:: Failing paths through ``bz_glb`` ready, ``make synth``
   :header-rows: 1

   * - Through
     - Into
     - Slack
   * - ``o_req_ready[7]`` (PPU write), ``u_ppu`` ``o_done``
     - ``u_seq`` ``i_ppu_done``
     - -437
   * - ``o_req_ready[2]`` (feed ifmap)
     - ``u_feed``
     - -293
   * - ``o_req_ready[7]``, ``u_ppu`` ``o_pool_done``
     - ``u_seq`` ``i_ppu_pool_done``
     - -252
   * - ``o_req_ready[5]`` (psum write)
     - ``u_noc``
     - -223
   * - ``o_req_ready[1]`` (DMA store)
     - ``u_dma``
     - -220
   * - ``o_req_ready[6]`` (PPU read)
     - ``u_ppu``
     - -219
   * - ``o_req_ready[3]`` (feed filter)
     - ``u_feed``
     - -147
   * - ``o_req_ready[4]`` (psum read)
     - ``u_noc``
     - -94
   * - ``o_req_ready[0]`` (DMA load)
     - ``u_dma``
     - -32

The first and third rows are chains through two units. The units alone, in
the runs of the table above and each with the 563-ps budgets on both ports,
show these combinational paths from an input to an output:

- ``bz_glb``: ``rst_n``, ``i_req_valid`` and ``i_req`` to ``o_req_ready``
  (+122 ps);
- ``bz_dma``: ``rst_n`` to the gated valid and ready outputs (+457 ps to
  ``o_store_ready``), which the reset rule of the interface needs;
- ``bz_noc``: ``i_flush`` to ``o_psum_cmd_ready`` (+597 ps),
  ``o_ifmap_ready`` (+646 ps) and ``o_filter_ready`` (+673 ps). The row
  valids do not depend on the row readies;
- ``bz_feed``: ``i_flush`` to ``o_filter_cmd_ready`` and
  ``o_ifmap_cmd_ready`` (+597 ps);
- ``bz_seq``: ``i_flush`` to every command valid and to ``o_layer_ready``
  (+591 ps to ``o_ppu_cmd_valid``);
- ``bz_ppu``: ``rst_n`` to ``o_psum_ready`` (+628 ps) and to ``o_cmd_ready``
  (+631 ps). ``o_done`` and ``o_pool_done`` no longer depend on
  ``i_glb_wr_ready`` in the same cycle.

Timing is before placement, so wires will take more from every path above.

Layout
------

The reduced build is still far above 40,000 cells, so ``make pnr`` lays it
out unit by unit (``PNR_UNITS``). ``syn/signoff.tcl`` reads the final
database and its extracted parasitics and passes a unit when:

- every signal net with two or more pins has routing,
- the detailed router reports no DRC violation,
- setup and hold slack are not negative at ``WC`` or at ``BC``.

Each unit is synthesized first, and a unit of 40,000 cells or more is not
laid out and counts as a failure, so ``make pnr`` fails until every unit in
the list is below the limit. ``bz_arr`` is not in the list, because its 16
PEs are far past the limit. Its PE is laid out on its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Die area
     - Unrouted nets
     - DRC violations
     - Setup and hold at WC
     - Setup and hold at BC
     - Result
   * - ``bz_csr``
     - 7,616
     - 2,712 um2
     - 0
     - 0
     - +582 ps, +19 ps
     - +671 ps, +48 ps
     - pass

The ``bz_csr`` run took 31 minutes on three cores, 19 of them in detailed
routing, and peaked at 3.3 GB. The other units have not been laid out yet.
