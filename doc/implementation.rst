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
above. Cells include the macros. A unit's own figures come from
``make synth BZ_DESIGN=<unit>``, which ``make synth`` runs for every unit.

.. list-table:: Full size, ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Register to register
     - Worst path
   * - ``bz_csr``
     - 6,687
     - +588
     - +1,044
     - ``rst_n`` to ``o_apb_pready``
   * - ``bz_cmd``
     - 26,234
     - +349
     - +743
     - ``i_ctrl`` to ``u_fetch.fetch_addr_r``
   * - ``bz_dma``
     - 107,578
     - +231
     - +721
     - ``i_flush`` to ``o_load_ready``
   * - ``bz_glb``
     - 197,209
     - +67
     - +936
     - ``rst_n`` and ``i_req`` to ``o_req_ready``
   * - ``bz_feed``
     - 51,171
     - +612
     - +612
     - ``u_ifmap.u_cmd_queue`` to ``u_ifmap.start_off_r``
   * - ``bz_noc``
     - 127,894
     - +424
     - +703
     - ``i_row_filter_ready`` to ``o_row_filter_valid``
   * - ``bz_seq``
     - 40,939
     - +454
     - +582
     - register to ``o_filter_cmd_valid``
   * - ``bz_ppu``
     - not finished
     - not finished
     - not finished
     -
   * - ``bz_pe``
     - 24,800
     - +419
     - +682
     - ``i_cfg`` to ``chain_words_r``
   * - ``bz_arr`` with 256 PE models
     - 289,118
     - +203
     - +203
     - row stage to ``u_pe.i_if_valid``

``bz_arr`` holds 288,862 cells of its own (the 16 row stages and the event
counters) and the 256 PEs, so the array is 6,637,662 cells in all.
``bz_glb`` at full size infers its per-bank write-data registers as a memory
of 8,192 bits, so its figures come from a run with the limit raised
(``SYNTH_MEMORY_MAX_BITS=8192``). The registers are flip-flops either way.

In ``bz_arr`` the worst path runs from a register of a row stage through the
column-tag match of ``o_pe_if_valid`` (947 ps) into the PE, whose
``i_if_valid`` has a setup time of 726 ps in the PE's model. It meets timing
with 203 ps before wires, and it fans out to the 16 PEs of the row.

The reduced build has not been measured again on this RTL.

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
