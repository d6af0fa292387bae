Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show. A second reading of the plan added cases D1 to D4, the design of fully
connected layers added D5, the changes for the block's timing and error stops
added D6 to D8, the lossless error reports added D9 and D10, and the
further-seed runs added D11 and D12. Each row gives the failing case, its
severity, the fix that the architecture and the interface specification now
carry, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Fully connected 384 to 256 at batch 256 needs two vertical passes whose psums fill the whole buffer, so no legal folding exists.
     - high
     - An output-width (batch) tile in the loop nest, row-major ``[N][C]`` inputs and ``ce`` up to 8.
     - ``top_fc_wide`` (1024 to 1024 at batch 256 with streamed weights and six width tiles, every byte and counter checked) and ``top_fc_perf`` (the batch-256 target); ``seq_fc``, ``onnx_fc``
   * - R2
     - Depthwise 7x7x64: columns of different channel groups share a column ID, so one group's row reaches all of them.
     - high
     - In depthwise mode the row match is off and the PE column ID includes the job's channel group.
     - ``noc_mcast`` checks depthwise delivery; ``seq_dw`` checks the job's channel group in the column configuration; ``top_dwconv`` runs 7x7x64 and 14x14x64 on all 16 columns, so one pass holds several channel groups
   * - R3
     - A later layer's loads land on banks still holding the previous layer's output tile.
     - high
     - One layer owns the GLB at a time. Loads of the next layer wait until the previous store has read its last word.
     - ``top_conv_b2b``; ``top_random_s1``, ``top_random_s2``, ``top_random_small_s1`` and ``top_random_small_s2`` (chains in which consecutive layers share buffer regions, under barriers and without)
   * - R4
     - Tiled convolution followed by pooling puts pooling windows across tile seams.
     - high
     - Tiles overlap, rows are recomputed, pooling has its own pipeline. Tiles are defined in pooled rows (see D2).
     - ``seq_pool`` (recomputed rows, store after pooling), ``top_conv_pool`` and ``top_pool_d2``
   * - R5
     - A feeder following the DMA into the same bank halves both rates, and whole-buffer handover idles the read channel.
     - high
     - Streamed regions are rings of bank-sized slots with full flags.
     - ``top_fc_bw`` (the batch-16 target, 90.6% against 90%); ``seq_wstream`` (pieces land only in empty slots, reads only from full ones, slots freed before the pass ends); ``feed_random`` (filter reads wrapped in their ring, each waiting for its slot's full flag); ``dma_random_s1`` to ``s3`` (load writes wrapped in their ring)
   * - R6
     - SLVERR on layer N+1's first weight read while layer N drains destroys N's output or its record.
     - high
     - An error stops only the failing layer and later ones. Bursts carry their layer, earlier layers finish first.
     - ``top_axi_error`` (SLVERR on a middle layer's weight read, earlier layer's record first, ``RESUME`` runs the next layer); ``top_err_weight`` checks that the earlier layer is still storing when the error comes, and ``top_err_desc``, ``top_err_ifmap``, ``top_err_param``, ``top_err_output``, ``top_err_record`` and ``top_err_residual`` repeat the case for the other accesses with SLVERR and DECERR; ``top_err_wstrb`` checks that the failing layer's started bursts complete with zero strobes
   * - R7
     - A reset with reads outstanding leaves stale R beats that are taken as the next descriptor.
     - high
     - ``rst_n`` is the AXI reset, the memory resets with the block, ``RREADY`` and ``BREADY`` only while outstanding.
     - ``top_reset``, ``top_reset_kinds`` (reset during a fetch, loads, compute, stores and a record write) and the AXI assertions of the top-level testbench
   * - R8
     - Abort while an address is presented, or during a record write, breaks AXI.
     - medium
     - A presented address stays valid until accepted, a started record completes.
     - ``top_abort_random``, ``top_abort_drain`` (held output and weight addresses) and ``top_abort_record`` (held record address and response), with the AXI assertions on; ``top_abort_wstrb`` (started bursts complete with zero strobes within the bound of the interface specification)
   * - R9
     - A 128-bit ifmap bus needs twice the port's cycles on the depthwise layer.
     - high
     - 256-bit global ifmap stage, 128 bits per cycle from each row stage.
     - ``noc_mcast`` rate check; ``top_dw_perf`` runs the layer (a known failure, see R10)
   * - R10
     - The depthwise target needs the ifmap faster than the AXI port can deliver it.
     - high
     - None possible. Measured as stated and listed as a known issue with its bound of about 6.8%.
     - ``top_dw_perf`` measures the layer from descriptor fetch to completion interrupt, prints the R channel's busy fraction and fails below the target, a known failure in the README; ``seq_dw`` checks the per-group row sets of depthwise passes and ``noc_mcast`` the depthwise bus rate of one word per cycle
   * - R11
     - With 11-tap kernels the ifmap FIFO cannot hold a lookahead block.
     - medium
     - A PE keeps at most ``ce (S - 1)`` entries, and ``ce (S - 1) + 4 <= 16`` is a legality rule.
     - ``pe_random_head`` with ``S`` up to 11; ``top_conv_large`` runs 11x11 stride 4 on 227 columns with 3 input channels and 11x11 stride 1 with pad 5
   * - R12
     - Layout of the reduced build with a 32-lane PPU is far past the router's capacity.
     - high
     - ``make pnr`` runs unit by unit with an 8-lane PPU in the reduced build, and a unit past 40,000 cells is laid out as blocks from the same config and SDC.
     - ``make pnr`` (Implementation, "Layout results"), unit by unit on the 4x4 build from one config and SDC: ``bz_csr``, ``bz_cmd``, ``bz_glb``, ``bz_feed``, ``bz_noc`` and ``bz_seq`` as units, and ``bz_dma`` over ``bz_dma_rd_data`` and ``bz_dma_wr``, ``bz_ppu`` over ``bz_ppu_lane`` and ``bz_ppu_pool`` and ``bz_arr`` over 16 abstracts of one ``bz_pe`` layout as parents of blocks
   * - R13
     - Each 112-byte ifmap row issued as its own burst caps the read channel at 0.62 beats per cycle.
     - medium
     - Rows contiguous in DRAM are merged into 16-beat bursts.
     - ``dma_random_s1`` burst checks
   * - D1
     - A three-slot ring holding less than one pass's rows hangs, because position-block order advances every row together and no slot ever fills.
     - high
     - Ring data is stored in pass order and the layer check requires slots for one pass plus one.
     - ``top_fc_ring`` (a 512-word pass runs on a three-slot ring, a 576-word pass is refused with detail 7); ``seq_ring_d1`` (the three-slot ring loaded in pieces, slots freed before the pass ends); ``cmd_full`` and ``cmd_small`` (largest accepted ring and the first refused); ``model_selftest``
   * - D2
     - 3x3 stride-2 pad-1 pooling on 8-row tiles loses the windows that span a seam, whichever way the overlap is counted.
     - high
     - Tiles are defined in pooled rows, each starting at ``k q stride - pad`` and spanning ``(q - 1) stride + window`` rows.
     - ``top_pool_d2`` (7x7 stride-2 stem, then 3x3 stride-2 pad-1 max pooling on tiles of four pooled rows), ``seq_pool``, ``onnx_post``
   * - D3
     - An 8-tap kernel with ``ce = 2`` fills the 16-entry FIFO and never frees room for a 4-entry part, so the array hangs.
     - high
     - Channel groups are interleaved by position, ``ce (S - 1) + 4 <= 16`` is a legality rule, and ``ce`` must be 1, 2, 4 or 8 so that no position straddles a 4-entry part.
     - ``top_illegal_rules`` (``ce`` of 3 with ``S`` 5, 5 with ``S`` 3 and 7 with ``S`` 2, each dividing ``C4``, refused with status ``ILLEGAL`` and detail 5 ``FOLD``); ``cmd_full`` and ``top_illegal`` (the ``ce (S - 1) + 4 <= 16`` rule, detail 6); ``pe_random_head`` with ``ce = 2``; ``pe_straddle`` runs the three shapes and shows the hang (a known failure)
   * - D4
     - A late SLVERR on layer N's write arrives after layer N+1 has stored its output. Resume reruns N+1 on its own modified data.
     - high
     - A layer's first write waits until every write of earlier layers is acknowledged, so N+1 has written nothing when N fails and reruns cleanly.
     - ``dma_random_s1`` layer write gate; ``top_err_late_write`` (SLVERR returned 2,000 cycles after the last beat of layer N's last output burst)
   * - D5
     - ``FC`` 1024 to 1024 at batch 256 with the horizontal pass outside the width tile: either each ifmap tile is loaded again for every one of the 8 horizontal passes (2 MiB of reads for a 256 KiB input), or the output is stored per horizontal pass as 128-byte pieces of each position, which cannot merge into bursts.
     - medium
     - For ``FC`` the width tile is the outer loop (product, width tile, horizontal pass, vertical pass), so each ifmap tile is loaded once and each output tile is stored once as whole positions. Horizontal passes must fill whole output words (``cols p4`` a multiple of 8, or a single horizontal pass).
     - ``top_fc_wide`` and ``top_fc_shapes`` (DRAM counters exact with width tiles and several horizontal passes); ``seq_fc`` (one ifmap load and one store per width tile)
   * - D6
     - A requester drives a GLB request from its register, the bank arbiter decides the ready, and the requester uses that ready in the same cycle. At full size this chain misses the clock by 437 ps.
     - high
     - The GLB ready is a register. Every port has a two-entry request skid, so a port still issues one request per cycle while its head waits for its bank.
     - ``glb_banks32`` and ``glb_banks4`` (streaming check of one request per cycle per port); ``make synth`` of the whole block; every top-level test runs with the GLB's held-request and grant-bound assertions
   * - D7
     - With request skids, a read of a word accepted after another port's write to it could be granted first, so a requester that counts write handshakes would read stale data.
     - high
     - Accesses of different ports to one word, one of them a write, are granted in handshake order.
     - ``a_same_word_in_order`` in every simulation; ``glb_banks32`` and ``glb_banks4`` (reads right after another port's write)
   * - D8
     - A read error of layer N arrives while layer N-1 is still storing. The command processor's flush waits for N-1's record, so layer N's writes keep carrying data meanwhile.
     - medium
     - The DMA holds back layer N and later layers from the cycle after the error response, and the bound is given in the interface specification ("Errors").
     - ``dma_random_s1`` to ``s3`` (bound check); ``top_err_weight`` and the other ``top_err_*`` tests check the one-cycle bound
   * - D9
     - A read of layer N + 1 gets SLVERR while a write of layer N is still to get its own error response, or the other way round. The specification did not say which layer gets the record, and the two engines' report queues drained in turn rather than in response order, so the record could carry a later error response than the first.
     - high
     - Layer N, the oldest layer with an error response before the halt, always gets the record and the error registers, carrying its own first error response. A read and a write error of one layer in the same cycle count the read first. Later layers write no record and run again after ``RESUME`` (Interface specification, "Errors").
     - ``top_err_two_layers`` (both orders, forced by holding layer N's write responses); ``dma_random_s1`` to ``s3`` (two layers failing before one flush, both reports in response order, layer N's bytes all written, layer N + 1's store never on AW)
   * - D10
     - Both engines fail on many single-beat commands at once. Four report entries per engine overflowed, guarded only by an assertion, and a command number reported once was never cleared, so a failing command 64 commands later was not reported and the DMA stayed stopped.
     - high
     - One report queue for both engines in response order. An engine takes an R or B beat only while the queue has room for two more reports, so ``RREADY`` and ``BREADY`` can be low with a response waiting. The flush clears the last reported command number.
     - ``top_err_storm`` (single-beat transfers on both engines); ``dma_random_s1`` to ``s3`` (storm of 41 failing single-beat bursts with every report checked, command numbers wrapping)
   * - D11
     - A ``BARRIER`` layer follows a layer whose output writes are all acknowledged while its record write is still on AXI. A reading of "every earlier descriptor has completed" that includes the record would hold the barrier layer's first read, and ``RING_HEAD``, which moves only after the record response, suggested that reading.
     - low
     - Completion is the output acknowledged, and the interface note now says that a barrier does not wait for records.
     - ``top_ring_wrap`` (each barrier layer's first read presented after the previous layer's last output write response), seeds 1001 to 1010 in the further-seed runs
   * - D12
     - SLVERR on every beat of a layer's parameter load. The load writes nothing, so the PPU reads stale words of the parameter region, and a shift byte above 48 indexed the lane's product out of range, which gives unknown outputs in simulation and an arbitrary value in gates.
     - medium
     - A shift byte is data, so every value must be defined. The parameter loader clamps it at 48, which gives zero as "Arithmetic" does for every shift from 48 to 255.
     - ``top_err_param`` (seeds 1003 and 1006 failed before the fix); ``ppu_random``; the lane's shift-range assertion in every simulation
