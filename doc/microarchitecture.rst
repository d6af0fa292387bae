Microarchitecture
=================

This note fixes the connections between the units of ``bz_top`` and the
protocol on each of them. The types are in ``rtl/pkg``. What software and the
testbench see at the block's ports is in ``interface.rst``.

Conventions
-----------

Every stream between units is a valid and ready handshake. A transfer happens
in a cycle where both are high. Valid never depends combinationally on ready,
and once raised it stays high with stable data until the transfer.

Inside the array and the NoC every ready is a register. A receiver computes
its ready for the next cycle from its state after the current cycle's
transfers, so a high ready always means room for one more transfer, and no
margin is kept. The global stages of ``bz_noc`` offer a word to each target
row stage from registers, and a row stage offers each half or beat to its
target PEs the same way. Each target takes the offer when its own ready is
high, so no valid depends on a ready.

Every unit that holds layer state has ``i_flush`` and ``o_idle``. While
``i_flush`` is high the unit drops its queued work and in-flight data, accepts
no new commands and keeps any AXI transfer already started legal. ``o_idle``
is high when the unit holds no work of any layer. A GLB request that is
still waiting for its grant may be withdrawn while ``i_flush`` is high.
``bz_arr`` registers its flush and so applies it one cycle after its port
(network on chip note, "Flush and idle").

Unit connections
----------------

.. code-block:: text

   APB --- bz_csr <--> bz_cmd --> bz_seq --+--> bz_dma <--> AXI
                         ^                 |      ^  |
                         +---- bz_dma -----+      |  v
                                           |    bz_glb (8 ports)
                                           +--> bz_feed --> bz_noc --> bz_arr
                                           +--> bz_noc (psum)    <--  (psum)
                                           +--> bz_ppu <-- bz_noc

GLB ports
---------

``bz_glb`` has eight requester ports, numbered as ``glb_port_e``. A port
presents ``bz_glb_req_t`` with valid. The port's ready is a register that is
high while the port's two-entry request skid has room, so it does not depend
on the request and can be high without one. A request that is not taken is
held until it is taken, unless ``i_flush`` is high. Read data returns on
``o_rvalid`` and ``o_rdata`` at least ``GLB_RD_LATENCY + 1`` cycles after the
handshake, in request order, with no backpressure, so a reader reserves room
for the data before it requests and pairs each return with its request by
order. Each bank grants one request per cycle in round-robin order. The
grant bounds and the order of accesses of two ports to one word are in the
buffer note.

.. list-table::
   :header-rows: 1

   * - Port
     - Owner
     - Access
   * - ``GLB_PORT_LOAD``
     - ``bz_dma`` read engine
     - write
   * - ``GLB_PORT_STORE``
     - ``bz_dma`` write engine
     - read
   * - ``GLB_PORT_IFMAP``
     - ``bz_feed``
     - read
   * - ``GLB_PORT_FILTER``
     - ``bz_feed``
     - read
   * - ``GLB_PORT_PSUM_RD``
     - ``bz_noc`` psum-in engine
     - read
   * - ``GLB_PORT_PSUM_WR``
     - ``bz_noc`` psum-out engine
     - write
   * - ``GLB_PORT_PPU_RD``
     - ``bz_ppu``
     - read
   * - ``GLB_PORT_PPU_WR``
     - ``bz_ppu``
     - write

Layer flow
----------

``bz_cmd`` hands each checked layer descriptor to ``bz_seq`` as
``bz_layer_t`` with a two-bit tag that counts layers. ``bz_seq`` turns it into
DMA load and store commands, filter and ifmap pass commands for ``bz_feed``,
psum commands for ``bz_noc`` and PPU commands for ``bz_ppu``. The last store
command of a layer carries ``last``. ``bz_dma`` pulses ``o_layer_wr_done``
with the tag when that command and every write before it are acknowledged,
and ``bz_cmd`` then writes the completion record.

Before the first load of a layer, ``bz_seq`` waits until the store engine has
read the last GLB word of every store command of the previous layer
(``i_store_read_done``), so one layer owns the GLB at a time. The write engine
holds the first AW burst of a layer until every write of earlier layers is
acknowledged.

DMA commands
------------

``bz_dma_cmd_t`` describes a 4-D transfer. The DRAM side is ``cnt3 x cnt2 x
cnt1`` chunks of ``len0`` bytes at ``addr + i3*stride3 + i2*stride2 +
i1*stride1``, at any byte alignment. Chunks that are contiguous in DRAM are
merged into bursts of up to 16 beats that never cross 4 KiB. The GLB side is a
run of rows of whole words starting at ``glb_addr``. Without ``pack1`` every
chunk starts a new row, with ``pack1`` the ``cnt1`` chunks of one ``(i2, i3)``
share one row. A load row starts with ``glb_offset`` zero bytes and is filled
with zeros to the word boundary. Store rows are read from word boundaries.

Load commands complete in order with an ``o_load_done`` pulse once every word
is written to the GLB. Store commands pulse ``o_store_read_done`` once their
last GLB word is read and ``o_store_done`` once every burst is acknowledged,
both in order. An error response on a tensor burst is reported once on
``o_err`` with the command's tag and the burst address.

The descriptor port reads the 128 bytes of one descriptor as one 4-beat burst
with ID 0 and returns them in one cycle with the worst response of the four
beats. The record port writes one 32-byte beat in order with the tensor
writes and pulses ``o_rec_done`` with its response. ``bz_cmd`` requests a
descriptor only when it has room for it.

NoC
---

The feeder sends two streams.

* Filter bus: for each vertical pass one ``NOC_CFG`` word carrying
  ``bz_filter_cfg_t``, one ``NOC_MARK`` word, then the weight words. Weight
  word ``k`` of every block of the pass is sent before word ``k + 1`` of any
  block, rows in order, so consecutive words go to different rows.
* Ifmap bus: for each pass four ``NOC_CFG`` words (``CFG_PASS``,
  ``CFG_ROWS``, ``CFG_COLS_LO``, ``CFG_COLS_HI``), one ``NOC_MARK`` word, then
  the rows of the pass in position-block order. Word ``k`` of every row is
  sent before word ``k + 1`` of any row. A woven pass in block order sends
  the ``ce`` words ``j ce`` to ``j ce + ce - 1`` of a row together, and block
  ``j`` of every row before block ``j + 1`` of any row (``feed.rst``).

``bz_noc`` holds the global stage of each bus. The global ifmap stage keeps a
copy of every row's channel group and sends a data word to every row stage
whose group equals ``row_tag`` (every row stage in depthwise mode). Filter
data goes to the row stage ``row_tag``. Configuration and marker words go to
every row stage.

``bz_noc_row`` is the row stage, one per array row inside ``bz_arr``. It
commits configuration words at the marker and then hands each PE of its row a
``bz_pe_cfg_t`` (ifmap bus) or ``bz_pe_fcfg_t`` (filter bus). It delivers an
ifmap data word as two 128-bit halves, low half first, to every PE whose
column ID equals the word's column tag, and a filter data word as four 64-bit
beats to every PE in use whose block equals ``col_tag``. The column ID of PE
``(i, j)`` is ``(dg_j, e_j * U + r_i)`` in depthwise mode and ``(0, e_j * U +
r_i)`` otherwise. Every active PE receives exactly one ifmap row per pass.

PE
--

A PE runs its passes in the order of the configurations it receives. The
``k``-th ifmap configuration and the ``k``-th filter configuration belong to
the same pass. A PE in use gets ``words * 4`` filter beats and ``2 *
ceil(npos * ce / 8)`` ifmap halves per pass, and drops the entries past
``npos * ce``. With blocks of at most 256 bytes the two halves of the weight
scratchpad alternate between passes, so the weights of pass ``k + 1`` load
while pass ``k`` computes.

Each PE in use sends ``f * p4`` chain words per pass, in the order of output
pixel then output-channel group. It adds its own sums to the word from the PE
above. A head PE (row 0) adds zero when ``head_zero`` is set and otherwise
takes the word from the column's psum-in. A PE below the tail (``through``)
forwards ``f * p4`` words from above unchanged, so every column's output leaves
row ``ARRAY_ROWS - 1``.

Psum paths
----------

``bz_noc`` holds two engines driven by ``bz_psum_cmd_t``. The psum-in engine
reads the pairs of chain words of every column in use from ``rd_base + k *
cols + j`` and delivers them to the column heads. The psum-out engine pairs
the words leaving each column and writes them to ``wr_base + k * cols + j``,
or, in the final vertical pass, sends them to ``bz_ppu`` as
``bz_psum_word_t``. A read of pass ``v + 1`` is issued only after the write of
the same word in pass ``v``, compared by count per column.

PPU
---

``bz_ppu`` takes one ``bz_ppu_cmd_t`` per horizontal pass and, on pooled
layers, one pooling command after the last pass of each tile. A pass command
carries bases and strides, and the PPU expands the addresses of each column
itself. It reads the parameter words of the pass's output groups, applies the
arithmetic of ``interface.rst`` to every sum, adds the residual word read from
the GLB where the layer has ``RESIDUAL``, and writes the INT8 results as whole
GLB words, eight pixels of one output row each. It pulses ``o_done`` once the
last word of a pass command is written.

A pooling command runs in its own pipeline over the finished convolution rows
of the tile in the output region and writes the pooled rows behind them, so
the column tails keep draining while a tile is pooled. ``o_pool_done`` pulses
when the last pooled word of the tile is written, and the sequencer starts the
tile's store only then. ``ppu.rst`` describes both paths.

Unit ports
----------

Clock and reset (``clk``, ``rst_n``) are on every unit. Arrays of ports are
packed, index 0 lowest.

.. list-table:: ``bz_csr``
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr``, ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - in
     - APB
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - APB
   * - ``o_ctrl``
     - out
     - ``bz_ctrl_t``
   * - ``i_status``
     - in
     - ``bz_cmd_status_t``
   * - ``i_count_dma``, ``i_count_glb``, ``i_count_arr``
     - in
     - ``bz_count_inc_t``
   * - ``o_irq``
     - out
     - level

.. list-table:: ``bz_cmd``
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_ctrl`` / ``o_status``
     - in / out
     - ``bz_ctrl_t`` / ``bz_cmd_status_t``
   * - ``o_desc_req_valid``, ``i_desc_req_ready``, ``o_desc_req_addr``
     - out, in, out
     - 40-bit address
   * - ``i_desc_valid``, ``i_desc_data``, ``i_desc_resp``
     - in
     - ``bz_desc_t``, ``axi_resp_e``
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec_addr``, ``o_rec_data``
     - out, in, out, out
     - ``bz_record_t``
   * - ``i_rec_done``, ``i_rec_resp``
     - in
     - pulse, ``axi_resp_e``
   * - ``o_layer_valid``, ``i_layer_ready``, ``o_layer``
     - out, in, out
     - ``bz_layer_t``
   * - ``i_layer_wr_done``, ``i_layer_wr_done_tag``
     - in
     - pulse, ``layer_tag_t``
   * - ``i_dma_err_valid``, ``i_dma_err``
     - in
     - ``bz_dma_err_t``
   * - ``o_flush``, ``i_idle``
     - out, in
     - ``i_idle`` is ``[5:0]``, the ``o_idle`` of ``bz_dma``, ``bz_seq``, ``bz_feed``, ``bz_noc``, ``bz_arr`` and ``bz_ppu`` from bit 0 up
   * - ``o_abort``
     - out
     - level, to ``i_abort`` of ``bz_dma``

.. list-table:: ``bz_dma``
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - AXI4 master, as ``bz_top``
   * - ``i_desc_req_valid``, ``o_desc_req_ready``, ``i_desc_req_addr``, ``o_desc_valid``, ``o_desc_data``, ``o_desc_resp``
     - 
     - descriptor port
   * - ``i_rec_valid``, ``o_rec_ready``, ``i_rec_addr``, ``i_rec_data``, ``o_rec_done``, ``o_rec_resp``
     - 
     - record port
   * - ``i_load_valid``, ``o_load_ready``, ``i_load_cmd``, ``o_load_done``, ``o_load_part``
     - 
     - ``bz_dma_cmd_t``
   * - ``i_store_valid``, ``o_store_ready``, ``i_store_cmd``, ``o_store_read_done``, ``o_store_done``
     - 
     - ``bz_dma_cmd_t``
   * - ``o_layer_wr_done``, ``o_layer_wr_done_tag``
     - out
     - pulse, ``layer_tag_t``
   * - ``o_err_valid``, ``o_err``
     - out
     - ``bz_dma_err_t``
   * - ``o_glb_load_valid``, ``i_glb_load_ready``, ``o_glb_load_req``
     - 
     - GLB load port
   * - ``o_glb_store_valid``, ``i_glb_store_ready``, ``o_glb_store_req``, ``i_glb_store_rvalid``, ``i_glb_store_rdata``
     - 
     - GLB store port
   * - ``i_flush``, ``i_abort``, ``o_idle``, ``o_count``
     - 
     - 

.. list-table:: ``bz_glb`` (parameter ``GLB_BANKS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_flush``
     - in
     - 
   * - ``i_req_valid``, ``o_req_ready``
     - in, out
     - ``[GLB_PORTS-1:0]``
   * - ``i_req``
     - in
     - ``bz_glb_req_t [GLB_PORTS-1:0]``
   * - ``o_rvalid``, ``o_rdata``
     - out
     - ``[GLB_PORTS-1:0]``, ``glb_word_t [GLB_PORTS-1:0]``
   * - ``o_count``
     - out
     - ``bz_count_inc_t``

.. list-table:: ``bz_feed``
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_filter_cmd_valid``, ``o_filter_cmd_ready``, ``i_filter_cmd``
     - 
     - ``bz_filter_cmd_t``
   * - ``i_ifmap_cmd_valid``, ``o_ifmap_cmd_ready``, ``i_ifmap_cmd``
     - 
     - ``bz_ifmap_cmd_t``
   * - ``o_glb_if_valid``, ``i_glb_if_ready``, ``o_glb_if_req``, ``i_glb_if_rvalid``, ``i_glb_if_rdata``
     - 
     - GLB ifmap port
   * - ``o_glb_flt_valid``, ``i_glb_flt_ready``, ``o_glb_flt_req``, ``i_glb_flt_rvalid``, ``i_glb_flt_rdata``
     - 
     - GLB filter port
   * - ``o_filter_valid``, ``i_filter_ready``, ``o_filter``
     - 
     - ``bz_filter_word_t``
   * - ``o_ifmap_valid``, ``i_ifmap_ready``, ``o_ifmap``
     - 
     - ``bz_ifmap_word_t``
   * - ``o_filter_pass_read``
     - out
     - pulse in the cycle after the GLB takes the last read of a filter command
   * - ``i_ring_full``
     - in
     - ``[GLB_MAX_BANKS-1:0]``, full flag of each slot of the streamed-weight ring
   * - ``o_ring_read_valid``, ``o_ring_read_slot``
     - out
     - ``[GLB_BANK_IDX_W-1:0]``, slot of the block a streamed pass is reading
   * - ``i_flush``, ``o_idle``
     - 
     - 

.. list-table:: ``bz_noc`` (parameters ``ARRAY_ROWS``, ``ARRAY_COLS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_filter_valid``, ``o_filter_ready``, ``i_filter``
     - 
     - from ``bz_feed``
   * - ``i_ifmap_valid``, ``o_ifmap_ready``, ``i_ifmap``
     - 
     - from ``bz_feed``
   * - ``o_row_filter_valid``, ``i_row_filter_ready``, ``o_row_filter``
     - 
     - ``[ARRAY_ROWS-1:0]``, one shared ``bz_filter_word_t``
   * - ``o_row_ifmap_valid``, ``i_row_ifmap_ready``, ``o_row_ifmap``
     - 
     - ``[ARRAY_ROWS-1:0]``, one shared ``bz_ifmap_word_t``
   * - ``o_col_psum_valid``, ``i_col_psum_ready``, ``o_col_psum``
     - 
     - ``[ARRAY_COLS-1:0]``, ``lane_word_t [ARRAY_COLS-1:0]``, to column heads
   * - ``i_col_out_valid``, ``o_col_out_ready``, ``i_col_out``
     - 
     - ``[ARRAY_COLS-1:0]``, ``lane_word_t [ARRAY_COLS-1:0]``, from column tails
   * - ``i_psum_cmd_valid``, ``o_psum_cmd_ready``, ``i_psum_cmd``
     - 
     - ``bz_psum_cmd_t``
   * - ``o_glb_prd_valid``, ``i_glb_prd_ready``, ``o_glb_prd_req``, ``i_glb_prd_rvalid``, ``i_glb_prd_rdata``
     - 
     - GLB psum read port
   * - ``o_glb_pwr_valid``, ``i_glb_pwr_ready``, ``o_glb_pwr_req``
     - 
     - GLB psum write port
   * - ``o_ppu_valid``, ``i_ppu_ready``, ``o_ppu``
     - 
     - ``bz_psum_word_t``
   * - ``i_ppu_hold``
     - in
     - ``[ARRAY_COLS-1:0]``, columns the PPU holds back in a pass to the PPU
   * - ``i_flush``, ``o_idle``
     - 
     - 

.. list-table:: ``bz_arr`` (parameters ``ARRAY_ROWS``, ``ARRAY_COLS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_row_filter_valid``, ``o_row_filter_ready``, ``i_row_filter``
     - 
     - as ``bz_noc``
   * - ``i_row_ifmap_valid``, ``o_row_ifmap_ready``, ``i_row_ifmap``
     - 
     - as ``bz_noc``
   * - ``i_col_psum_valid``, ``o_col_psum_ready``, ``i_col_psum``
     - 
     - as ``bz_noc``
   * - ``o_col_out_valid``, ``i_col_out_ready``, ``o_col_out``
     - 
     - as ``bz_noc``
   * - ``i_flush``, ``o_idle``, ``o_count``
     - 
     - 

.. list-table:: ``bz_noc_row`` (parameter ``ARRAY_COLS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_row``
     - in
     - ``[ROW_IDX_W-1:0]``, constant
   * - ``i_ifmap_valid``, ``o_ifmap_ready``, ``i_ifmap``
     - 
     - ``bz_ifmap_word_t``
   * - ``i_filter_valid``, ``o_filter_ready``, ``i_filter``
     - 
     - ``bz_filter_word_t``
   * - ``o_pe_cfg_valid``, ``i_pe_cfg_ready``, ``o_pe_cfg``
     - 
     - ``[ARRAY_COLS-1:0]``, ``bz_pe_cfg_t [ARRAY_COLS-1:0]``
   * - ``o_pe_if_valid``, ``i_pe_if_ready``, ``o_pe_if_data``
     - 
     - ``[ARRAY_COLS-1:0]``, one shared ``ifmap_half_t``
   * - ``o_pe_fcfg_valid``, ``i_pe_fcfg_ready``, ``o_pe_fcfg``
     - 
     - ``[ARRAY_COLS-1:0]``, ``bz_pe_fcfg_t [ARRAY_COLS-1:0]``
   * - ``o_pe_flt_valid``, ``i_pe_flt_ready``, ``o_pe_flt_data``
     - 
     - ``[ARRAY_COLS-1:0]``, one shared ``filter_beat_t``
   * - ``i_flush``, ``o_idle``
     - in, out
     - ``o_idle`` high when both input queues are empty and no offer is pending

.. list-table:: ``bz_pe``
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_row``, ``i_col``
     - in
     - constant position
   * - ``i_cfg_valid``, ``o_cfg_ready``, ``i_cfg``
     - 
     - ``bz_pe_cfg_t``
   * - ``i_if_valid``, ``o_if_ready``, ``i_if_data``
     - 
     - ``ifmap_half_t``
   * - ``i_fcfg_valid``, ``o_fcfg_ready``, ``i_fcfg``
     - 
     - ``bz_pe_fcfg_t``
   * - ``i_flt_valid``, ``o_flt_ready``, ``i_flt_data``
     - 
     - ``filter_beat_t``
   * - ``i_ps_valid``, ``o_ps_ready``, ``i_ps_data``
     - 
     - ``lane_word_t`` from above or psum-in
   * - ``o_ps_valid``, ``i_ps_ready``, ``o_ps_data``
     - 
     - ``lane_word_t`` down the column
   * - ``i_flush``, ``o_idle``
     - 
     - 
   * - ``o_ev_macs``, ``o_ev_rf_bytes``, ``o_ev_array_bytes``, ``o_ev_stall``
     - out
     - per-cycle events, summed by ``bz_arr``

.. list-table:: ``bz_seq`` (parameters ``ARRAY_ROWS``, ``ARRAY_COLS``, ``GLB_BANKS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_layer_valid``, ``o_layer_ready``, ``i_layer``
     - 
     - ``bz_layer_t``
   * - ``o_load_valid``, ``i_load_ready``, ``o_load_cmd``, ``i_load_done``
     - 
     - to ``bz_dma``
   * - ``o_store_valid``, ``i_store_ready``, ``o_store_cmd``, ``i_store_read_done``, ``i_store_done``
     - 
     - to ``bz_dma``
   * - ``o_filter_cmd_valid``, ``i_filter_cmd_ready``, ``o_filter_cmd``
     - 
     - to ``bz_feed``
   * - ``o_ifmap_cmd_valid``, ``i_ifmap_cmd_ready``, ``o_ifmap_cmd``
     - 
     - to ``bz_feed``
   * - ``o_psum_cmd_valid``, ``i_psum_cmd_ready``, ``o_psum_cmd``
     - 
     - to ``bz_noc``
   * - ``o_ppu_cmd_valid``, ``i_ppu_cmd_ready``, ``o_ppu_cmd``, ``i_ppu_done``, ``i_ppu_pool_done``
     - 
     - to ``bz_ppu``
   * - ``i_flush``, ``o_idle``
     - 
     - 

.. list-table:: ``bz_ppu`` (parameters ``PPU_LANES``, ``ARRAY_COLS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``i_cmd_valid``, ``o_cmd_ready``, ``i_cmd``, ``o_done``, ``o_pool_done``
     - 
     - ``bz_ppu_cmd_t``, pass and pooling commands
   * - ``i_psum_valid``, ``o_psum_ready``, ``i_psum``
     - 
     - ``bz_psum_word_t`` from ``bz_noc``
   * - ``o_glb_rd_valid``, ``i_glb_rd_ready``, ``o_glb_rd_req``, ``i_glb_rd_rvalid``, ``i_glb_rd_rdata``
     - 
     - GLB PPU read port
   * - ``o_glb_wr_valid``, ``i_glb_wr_ready``, ``o_glb_wr_req``
     - 
     - GLB PPU write port
   * - ``i_flush``, ``o_idle``
     - 
     - 
