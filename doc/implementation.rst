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
ignores it.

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
  that must sit behind a ``bz_ram_*`` wrapper.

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

Before placement we time with ideal clocks and ideal input drivers, so the
unbuffered reset net does not show up as a slow path. ``syn/timing.tcl``
lists the worst paths overall, the worst register-to-register paths and the
combinational paths from inputs to outputs. The last list matters at the top
level, where such a path adds to the paths of the unit on the other side.

Full-size synthesis
-------------------

``make synth`` synthesizes ``bz_top`` at full size with ``bz_pe`` as a
separate module that is mapped once. Flat, the array alone would be over six
million cells. The slang front end elaborates every instance into a module of
its own, so marking ``bz_pe`` to be kept would still map 256 copies. We
therefore read the top with ``bz_pe`` as a black box and synthesize the PE on
its own from the same configuration. The two netlists together form the
hierarchical netlist (``build/syn/bz_top_full.v``). The PE is timed alone and
written out as a timing model (``write_timing_model``), and the top level is
timed against that model.

``make synth`` stops at the memory check today, because ``bz_ppu`` at full
size infers a 27,648-bit and a 16,384-bit memory that are not macros. We ran
the rest of the flow with the limit raised
(``make synth SYNTH_MEMORY_MAX_BITS=1048576``).

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Worst slack at WC
     - Register to register
   * - ``bz_pe``
     - 24,800 (one macro)
     - +419 ps
     - +682 ps
   * - ``bz_top`` without the PEs
     - not finished
     - not finished
     - not finished

The top-level run reached technology mapping after 13 minutes with 661,047
generic gates (the PEs excluded), a peak of 2.6 GB in Yosys and 1.2 GB in
ABC. ABC had not finished after a further 25 minutes, when this note was
written, so the top level has no cell count or slack yet.

Per-unit synthesis
------------------

``make synth BZ_DESIGN=<unit> BZ_SIZE=small`` gives each unit's cell count and
slow-corner slack before placement. Cells include the macros. Slacks are in
ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst slack
     - Register to register
     - Worst path
   * - ``bz_csr``
     - 6,941
     - 0
     - +609
     - +1,040
     - i_count_glb to inc_r
   * - ``bz_cmd``
     - 25,906
     - 0
     - +362
     - +720
     - i_ctrl to u_fetch.fetch_addr_r
   * - ``bz_dma``
     - 107,888
     - 32
     - +254
     - +714
     - i_rec_valid to o_store_ready
   * - ``bz_dma_rd``
     - 51,085
     - 32
     - +380
     - +880
     - i_flush to o_load_ready
   * - ``bz_dma_wr``
     - 54,793
     - 0
     - +243
     - +761
     - i_rec_valid to o_store_ready
   * - ``bz_feed``
     - 50,414
     - 0
     - +403
     - +535
     - i_glb_if_ready to u_ifmap.addr_r
   * - ``bz_glb``
     - 27,231
     - 4
     - +351
     - +1,198
     - i_req_valid to o_req_ready
   * - ``bz_noc``
     - 37,980
     - 0
     - +563
     - +963
     - i_row_filter_ready to o_row_filter_valid
   * - ``bz_pe``
     - 24,800
     - 1
     - +419
     - +682
     - i_cfg to chain_words_r
   * - ``bz_ppu``
     - 127,487
     - 0
     - +82
     - +491
     - i_psum to col_q_r and col_x_r
   * - ``bz_seq``
     - 40,717
     - 0
     - +464
     - +607
     - register to o_ppu_cmd_valid

Every unit meets 1,876 ps before placement. We note the following:

- ``bz_ppu`` stops at the memory check. Its command slots (``cmd_r``, two
  entries of 3,456 bits) and the parameter store in ``bz_ppu_param``
  (``store_r``) are inferred as memories above 4,096 bits. The figures above
  come from a run with the limit raised to 8,192 bits
  (``SYNTH_MEMORY_MAX_BITS=8192``) and only serve to size the unit.
- ``bz_ppu`` has the least margin. The column counters ``col_x_r`` and
  ``col_q_r`` are updated from ``i_psum`` in the cycle it arrives, which
  leaves 82 ps before any wire delay.
- ``bz_dma``, ``bz_feed``, ``bz_ppu`` and ``bz_seq`` are above 40,000 cells
  in the reduced build, because none of them scales with the array.
- Several units have combinational paths from inputs to outputs
  (``bz_glb`` from ``i_req_valid`` to ``o_req_ready``, ``bz_noc`` from
  ``i_row_filter_ready`` to ``o_row_filter_valid``, ``bz_dma`` from
  ``i_rec_valid`` to ``o_store_ready`` and from ``i_flush`` to
  ``o_load_ready``, ``bz_csr`` from ``rst_n`` to ``o_apb_pready``).

Layout
------

The reduced build is still far above 40,000 cells, so ``make pnr`` lays it
out unit by unit (``PNR_UNITS``). ``syn/signoff.tcl`` reads the final
database and its extracted parasitics and passes a unit when:

- every signal net with two or more pins has routing,
- the detailed router reports no DRC violation,
- setup and hold slack are not negative at ``WC`` or at ``BC``.

Each unit is synthesized first, and a unit of 40,000 cells or more is not
laid out and counts as a failure. Today that holds for ``bz_dma``,
``bz_feed``, ``bz_ppu`` and ``bz_seq``, so ``make pnr`` fails until they are
made smaller or split. ``bz_arr`` is not in the list, because its 16 PEs are
far past the limit. Its PE is laid out on its own.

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
