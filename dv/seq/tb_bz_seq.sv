`include "bz_tb_util.svh"

// Testbench arithmetic is done in int and longint on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// Class members read through handles are reported as unused.
/* verilator lint_off UNUSEDSIGNAL */

module tb_bz_seq
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_dma_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32
);

  `include "bz_seq_model.svh"

  localparam int GLB_WORDS = GLB_BANKS * GLB_BANK_WORDS;
  // A pass whose blocks cross a slot before the last one, with 16-word blocks
  localparam bit SPLIT_FITS = (ARRAY_COLS - 1) * ARRAY_ROWS * 16 >= GLB_BANK_WORDS;
  localparam int MAX_LAYERS = 400;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int STALL_LIMIT = 20_000;

  typedef enum int {
    LOAD_PARAM,
    LOAD_WEIGHT,
    LOAD_IFMAP,
    LOAD_RESID
  } load_kind_e;

  // A load seen at the DMA port.
  class SeqLoad;
    SeqLayer layer;
    load_kind_e kind;
    int tile;
    int product;
    SeqPass pass;  // streamed weights of this pass
    bz_dma_cmd_t cmd;
    bit done;
    int parts_done;  // steps (cnt2 iterations) reported landed
  endclass

  typedef struct {
    int cycle;
    int id;
  } event_t;

  logic                               clk;
  logic                               rst_n;
  logic                               layer_valid;
  logic                               layer_ready;
  bz_layer_t                          layer;
  logic                               load_valid;
  logic                               load_ready;
  bz_dma_cmd_t                        load_cmd;
  logic                               load_done;
  logic                               load_part;
  logic                               store_valid;
  logic                               store_ready;
  bz_dma_cmd_t                        store_cmd;
  logic                               store_read_done;
  logic                               store_done;
  logic                               filter_valid;
  logic                               filter_ready;
  bz_filter_cmd_t                     filter_cmd;
  logic                               ifmap_valid;
  logic                               ifmap_ready;
  bz_ifmap_cmd_t                      ifmap_cmd;
  logic                               psum_valid;
  logic                               psum_ready;
  bz_psum_cmd_t                       psum_cmd;
  logic                               ppu_valid;
  logic                               ppu_ready;
  bz_ppu_cmd_t                        ppu_cmd;
  logic                               ppu_done;
  logic                               pool_done;
  logic                               pass_read;
  logic           [GLB_MAX_BANKS-1:0] ring_full;
  logic                               ring_read_valid;
  logic           [ SLOT_INDEX_W-1:0] ring_read_slot;
  logic                               flush;
  logic                               idle;

  bz_seq #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_layer_valid     (layer_valid),
      .o_layer_ready     (layer_ready),
      .i_layer           (layer),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready),
      .o_load_cmd        (load_cmd),
      .i_load_done       (load_done),
      .i_load_part       (load_part),
      .o_store_valid     (store_valid),
      .i_store_ready     (store_ready),
      .o_store_cmd       (store_cmd),
      .i_store_read_done (store_read_done),
      .i_store_done      (store_done),
      .o_filter_cmd_valid(filter_valid),
      .i_filter_cmd_ready(filter_ready),
      .o_filter_cmd      (filter_cmd),
      .o_ifmap_cmd_valid (ifmap_valid),
      .i_ifmap_cmd_ready (ifmap_ready),
      .o_ifmap_cmd       (ifmap_cmd),
      .o_psum_cmd_valid  (psum_valid),
      .i_psum_cmd_ready  (psum_ready),
      .o_psum_cmd        (psum_cmd),
      .o_ppu_cmd_valid   (ppu_valid),
      .i_ppu_cmd_ready   (ppu_ready),
      .o_ppu_cmd         (ppu_cmd),
      .i_ppu_done        (ppu_done),
      .i_ppu_pool_done   (pool_done),
      .i_filter_pass_read(pass_read),
      .o_ring_full       (ring_full),
      .i_ring_read_valid (ring_read_valid),
      .i_ring_read_slot  (ring_read_slot),
      .i_flush           (flush),
      .o_idle            (idle)
  );

  // LEGALITY CHECK
  // The check derives the quantities that travel with the layer, as in
  // bz_cmd. It has its own reset, so the sequencer's resets leave it alone.
  logic              check_rst_n;
  logic              check_start;
  bz_desc_t          check_desc;
  logic              check_busy;
  logic              check_done;
  logic              check_legal;
  illegal_e          check_detail;
  bz_layer_derived_t check_derived;

  bz_cmd_check #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS)
  ) u_check (
      .clk      (clk),
      .rst_n    (check_rst_n),
      .i_start  (check_start),
      .i_cancel (1'b0),
      .i_desc   (check_desc),
      .o_busy   (check_busy),
      .o_done   (check_done),
      .o_legal  (check_legal),
      .o_detail (check_detail),
      .o_derived(check_derived)
  );

  // Runs the check on a drawn layer and compares what it derives with the
  // testbench's own derivation.
  task automatic derive_layer(SeqLayer l);
    bz_layer_derived_t q;
    string where = $sformatf("layer %0d check", l.index);
    check_desc  <= l.d;
    check_start <= 1'b1;
    @(posedge clk);
    check_start <= 1'b0;
    while (!check_done) @(posedge clk);
    l.derive();
    `BZ_CHECK(check_legal, $sformatf("%s finds the drawn layer illegal, detail %0d", where,
                                     check_detail))
    q = check_derived;
    l.derived = q;
    if (l.fc()) begin
      compare_fc_derived(l, q, where);
      return;
    end
    `BZ_CHECK(
        int'(q.c4) == l.c4 && int'(q.m4) == l.m4 && int'(q.groups) == l.groups && int'(q.blocks) == l.blocks && int'(q.pairs) == l.pairs && int'(q.vpasses) == l.vpasses && int'(q.block_words) == l.block_words,
        {where, " folding counts"})
    `BZ_CHECK(
        int'(q.block_stride) == l.pairs * l.block_words && int'(q.vpass_stride) == l.d.rows * l.block_words && int'(q.ipitch) == l.ipitch && int'(q.opitch) == l.opitch && int'(q.npos) == l.npos && int'(q.if_words) == l.if_words,
        {where, " strides and pitches"})
    `BZ_CHECK(
        int'(q.ibuf_size) == l.ibuf_size && int'(q.obuf_size) == l.obuf_size && int'(q.conv_size) == l.conv_size && int'(q.conv_pitch) == l.crows * l.opitch && q.idouble == l.idouble && q.odouble == l.odouble && q.rdouble == l.rdouble,
        $sformatf("%s buffers %0d %0d %0d, expected %0d %0d %0d", where, q.ibuf_size, q.obuf_size,
                  q.conv_size, l.ibuf_size, l.obuf_size, l.conv_size))
    `BZ_CHECK(
        int'(q.total_rows) == l.total_rows && int'(q.first_rows) == min2(l.crows, l.d.e
            ) && (!l.pool() || (int'(q.pool_f) == l.pool_f && int'(q.pool_pitch) == l.ppitch)) && longint'(q.out_tile_stride) == longint'(l.d.out_row_stride) * longint'(l.d.tile_h),
            {where, " tiles"})
  endtask

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_seq", WATCHDOG_CYCLES)

  // RUN SETTINGS
  int errors;
  int cycle;
  int num_layers;
  int ready_percent;
  int max_delay;
  bit rate_mode;
  bit flush_mode;
  bit reset_mode;
  bit target_mode;
  bit dw_target_mode;  // the first two layers are the depthwise target layer
  bit d1_mode;
  int dw_percent;  // share of DWCONV layers
  int pool_percent;  // share of layers with POOL
  int resid_percent;  // share of layers with RESIDUAL
  int store_percent;  // store port ready, in percent
  int pool_cmds;
  int disturb_cycle;
  int fc_percent;  // share of FC layers
  int wstream_percent;  // share of FC layers with streamed weights

  // LAYERS AND EXPECTED PASSES
  SeqLayer layers[$];
  SeqPass filter_expect[$];
  SeqPass ifmap_expect[$];
  SeqPass psum_expect[$];
  SeqPass ppu_expect[$];
  SeqLoad loads[$];
  int pass_seq;
  int next_layer;
  int layer_shown_cycle;
  int load_layer;
  int store_layer;
  int filter_accepted;
  int ifmap_accepted;
  int psum_accepted;
  int ppu_accepted;
  int layers_done;
  int last_progress;

  // GLB OWNERSHIP
  // Every GLB word remembers the load that last wrote it and the output
  // tile the PPU wrote into it that no store has read yet.
  int glb_owner[GLB_WORDS];
  int glb_step[GLB_WORDS];  // step of that load that wrote it
  int early_reads;  // words read after their step landed but before their load completed
  int marks_held;  // cycles a tile end mark waits for room in the mark queue
  int marks_queued_max;
  longint out_owner[GLB_WORDS];
  int out_row[longint];
  bit covered[longint];
  int pool_row[longint];

  // RESPONDER QUEUES
  event_t load_events[$];
  event_t read_events[$];
  event_t store_events[$];
  SeqPass ppu_pending[$];
  SeqPass read_pending[$];  // filter commands whose last read is still due
  int ring_block;  // next block of the streamed pass at the head of read_pending
  int ring_passes_seen;
  int ring_split_passes;  // streamed passes over several slots that may be cut
  int streamed_drawn;  // streamed layers drawn so far
  int read_due[$];
  int passes_read;
  int ppu_due[$];
  bz_dma_cmd_t store_cmds[$];
  SeqLayer store_layers[$];
  int store_tiles[$];

  // COVERAGE
  int split_weight_loads;
  int split_ifmap_loads;
  int wide_passes;
  int dw_group_passes[3];  // depthwise passes over one, two, three or more groups
  int ring_pieces;  // weight loads of streamed passes
  int ring_whole;  // streamed passes loaded as one piece from an unaligned base
  int ring_early_frees;  // slots freed before the last read of their pass

  // RATE MEASUREMENT
  int rate_passes;
  int rate_cycles;
  int last_ifmap_cycle;
  SeqPass last_ifmap_pass;

  function automatic longint tile_key(SeqLayer l, int t);
    return longint'(l.index) * 65536 + longint'(t);
  endfunction

  function automatic longint row_key(SeqLayer l, int t, int group, int row);
    return ((tile_key(l, t) * 4096) + longint'(group)) * 4096 + longint'(row);
  endfunction

  function automatic bit in_region(glb_region_t region, int word);
    return word >= int'(region.base) && word < int'(region.base) + int'(region.size);
  endfunction

  // A ring load wraps from the end of its ring to its base.
  function automatic int glb_wrap(bz_dma_cmd_t cmd, int word);
    if (cmd.ring_size == '0) return word;
    return int'(cmd.ring_base) + (word - int'(cmd.ring_base)) % int'(cmd.ring_size);
  endfunction

  function automatic int row_words(bz_dma_cmd_t cmd);
    return ceil_div(int'(cmd.glb_offset) + int'(cmd.len0), GLB_WORD_BYTES);
  endfunction

  function automatic bit tile_finished(SeqLayer l, int t);
    return l.ppu_done[t] == l.hpasses[t];
  endfunction

  // A pooled tile is complete once its pooling command is done as well.
  function automatic bit tile_complete(SeqLayer l, int t);
    return tile_finished(l, t) && (!l.pool() || l.pool_done[t]);
  endfunction

  function automatic bit layer_finished(SeqLayer l);
    for (int t = 0; t < l.tiles; t++) begin
      if (!tile_complete(l, t)) return 0;
    end
    return 1;
  endfunction

  // Owner key of the pooled rows of a tile, apart from its convolution rows.
  function automatic longint pool_key(SeqLayer l, int t);
    return tile_key(l, t) + (longint'(1) << 40);
  endfunction

  // GLB word that holds DRAM byte addr, found by inverting the chunk
  // arithmetic of a load. A chunk start maps to the first word of its row,
  // after the left padding. Returns -1 when no chunk holds bytes bytes there
  // on a word boundary.
  function automatic int glb_word_of(bz_dma_cmd_t cmd, longint addr, int bytes);
    longint offset = addr - longint'(cmd.addr);
    for (int i2 = 0; i2 < int'(cmd.cnt2); i2++) begin
      longint rest = offset - longint'(i2) * longint'(cmd.stride2);
      int i1;
      longint chunk_offset;
      if (rest < 0) continue;
      i1 = (cmd.stride1 == 0) ? 0 : int'(rest / longint'(cmd.stride1));
      if (i1 >= int'(cmd.cnt1)) continue;
      chunk_offset = rest - longint'(i1) * longint'(cmd.stride1);
      if (chunk_offset + bytes > longint'(cmd.len0)) continue;
      if (chunk_offset != 0 && (chunk_offset + longint'(cmd.glb_offset)) % GLB_WORD_BYTES != 0)
        continue;
      return int'(cmd.glb_addr) + (i2 * int'(cmd.cnt1) + i1) * row_words(
          cmd
      ) + int'((chunk_offset + longint'(cmd.glb_offset)) / GLB_WORD_BYTES);
    end
    return -1;
  endfunction

  // Beats of the runs of a transfer, merging chunks that continue the
  // previous one in DRAM.
  function automatic longint run_beats(longint start, longint stop);
    return (stop - 1) / GLB_WORD_BYTES - start / GLB_WORD_BYTES + 1;
  endfunction

  function automatic longint cmd_beats(bz_dma_cmd_t cmd);
    longint beats = 0;
    longint run_start = -1;
    longint run_end = -1;
    for (int i2 = 0; i2 < int'(cmd.cnt2); i2++) begin
      for (int i1 = 0; i1 < int'(cmd.cnt1); i1++) begin
        longint start = longint'(cmd.addr) + longint'(i2) * longint'(cmd.stride2)
                      + longint'(i1) * longint'(cmd.stride1);
        if (start != run_end) begin
          if (run_start >= 0) beats += run_beats(run_start, run_end);
          run_start = start;
        end
        run_end = start + longint'(cmd.len0);
      end
    end
    if (run_start >= 0) beats += run_beats(run_start, run_end);
    return beats;
  endfunction

  // Load beats of a layer from its transfer list: one run of parameters,
  // one of weights and the stored rows of every tile.
  function automatic longint layer_load_beats(SeqLayer l);
    bz_dma_cmd_t rows;
    longint weight_bytes = 32 * longint'(l.block_words) * longint'(l.blocks) * longint'(l.pairs);
    longint beats;
    if (l.fc()) return fc_load_beats(l);
    beats = run_beats(l.param_addr, l.param_addr + 32 * l.m4) +
        run_beats(l.weight_addr, l.weight_addr + weight_bytes);
    for (int t = 0; t < l.tiles; t++) begin
      rows = '0;
      rows.addr = l.ifmap_addr + longint'(l.y_lo[t]) * longint'(l.d.if_row_stride);
      rows.len0 = DMA_LEN_W'(4 * l.d.w);
      rows.cnt1 = DMA_CNT_W'(l.y_hi[t] - l.y_lo[t] + 1);
      rows.stride1 = l.d.if_row_stride;
      rows.cnt2 = DMA_CNT_W'(l.c4);
      rows.stride2 = l.d.if_group_stride;
      beats += cmd_beats(rows);
      if (l.residual()) begin
        rows.addr = l.resid_addr + longint'(l.e0[t]) * longint'(l.d.out_row_stride);
        rows.len0 = DMA_LEN_W'(4 * l.d.f);
        rows.cnt1 = DMA_CNT_W'(l.rows_out[t]);
        rows.stride1 = l.d.out_row_stride;
        rows.cnt2 = DMA_CNT_W'(l.m4);
        rows.stride2 = l.d.out_group_stride;
        beats += cmd_beats(rows);
      end
    end
    return beats;
  endfunction

  function automatic void expect_owner(int word, int load_id, string what);
    `BZ_CHECK(word >= 0 && word < GLB_WORDS, $sformatf(
              "%s reads word %0d outside the GLB", what, word))
    if (word < 0 || word >= GLB_WORDS) return;
    `BZ_CHECK(glb_owner[word] == load_id && load_id >= 0, $sformatf(
              "%s reads word %0d written by load %0d, expected load %0d",
              what,
              word,
              glb_owner[word],
              load_id
              ))
    if (load_id >= 0) begin
      `BZ_CHECK(loads[load_id].done || glb_step[word] < loads[load_id].parts_done,
                $sformatf("%s released before step %0d of load %0d landed", what, glb_step[word],
                          load_id))
      if (!loads[load_id].done) early_reads++;
    end
  endfunction

  // LOADS
  task automatic take_load(bz_dma_cmd_t cmd);
    SeqLoad ld = new();
    SeqLayer l;
    int id = loads.size();
    int words;
    longint weight_bytes;
    glb_region_t region;

    while (load_layer < layers.size() && layers[load_layer].abandoned) load_layer++;
    if (load_layer >= layers.size()) begin
      `BZ_CHECK(0, "load with no layer running")
      return;
    end
    l = layers[load_layer];
    ld.layer = l;
    ld.cmd = cmd;
    ld.done = 0;
    loads.push_back(ld);
    l.load_beats += cmd_beats(cmd);
    `BZ_CHECK(cmd.tag == layer_tag_t'(l.index), $sformatf("load tag %0d for layer %0d", cmd.tag,
                                                          l.index))
    `BZ_CHECK(!cmd.last && !cmd.pack1 && cmd.cnt3 == 1, "load with last, pack1 or cnt3 set")

    // GLB handover
    if (l.param_load < 0 && l.block_load.num() == 0 && l.group_load.num() == 0 && l.index > 0) begin
      SeqLayer previous = layers[l.index-1];
      `BZ_CHECK(previous.abandoned || previous.store_reads == previous.tiles,
                $sformatf("layer %0d loads before layer %0d's stores read the GLB", l.index,
                          previous.index))
    end

    weight_bytes = 32 * longint'(l.block_words) * longint'(l.blocks) * longint'(l.pairs);
    if (l.fc()) begin
      classify_fc_load(l, ld, cmd, id, region);
    end else if (longint'(cmd.addr) == l.param_addr && l.param_load < 0) begin
      ld.kind = LOAD_PARAM;
      l.param_load = id;
      region = l.d.glb_param;
      `BZ_CHECK(int'(cmd.len0) * int'(cmd.cnt1) * int'(cmd.cnt2) == 32 * l.m4,
                "parameter load size")
    end else if (longint'(cmd.addr) >= l.weight_addr
                 && longint'(cmd.addr) < l.weight_addr + weight_bytes) begin
      int block_bytes = 32 * l.block_words;
      ld.kind = LOAD_WEIGHT;
      region  = l.d.glb_weight;
      if (int'(cmd.cnt1) * int'(cmd.cnt2) < l.blocks * l.pairs) split_weight_loads++;
      for (int i2 = 0; i2 < int'(cmd.cnt2); i2++) begin
        for (int i1 = 0; i1 < int'(cmd.cnt1); i1++) begin
          longint start = longint'(cmd.addr) - l.weight_addr + longint'(i2) * longint'(cmd.stride2)
                        + longint'(i1) * longint'(cmd.stride1);
          `BZ_CHECK(start + longint'(cmd.len0) <= weight_bytes, "weight load past the weights")
          for (int offset = 0; offset + block_bytes <= int'(cmd.len0); offset += block_bytes) begin
            if ((start + offset) % block_bytes == 0) begin
              l.block_load[int'((start+offset)/block_bytes)] = id;
            end
          end
        end
      end
    end else if (l.expect_resid) begin
      int t = l.resid_loaded;
      string where = $sformatf("layer %0d tile %0d residual", l.index, t);
      ld.kind = LOAD_RESID;
      ld.tile = t;
      region = l.d.glb_resid;
      l.expect_resid = 0;
      `BZ_CHECK(t < l.tiles, {where, " past the last tile"})
      if (t >= l.tiles) return;
      `BZ_CHECK(
          longint'(cmd.addr) == l.resid_addr + longint'(l.e0[t]) * longint'(l.d.out_row_stride), {
          where, " address"})
      `BZ_CHECK(
          cmd.len0 == DMA_LEN_W'(4 * l.d.f) && int'(cmd.cnt1) == l.rows_out[t] && cmd.stride1 == l.d.out_row_stride && int'(cmd.cnt2) == l.m4 && cmd.stride2 == l.d.out_group_stride && cmd.glb_offset == '0,
          {where, " shape"})
      if (t > 0) begin
        int older = l.rdouble ? t - 2 : t - 1;
        if (older >= 0) begin
          `BZ_CHECK(tile_finished(l, older), $sformatf("%s loaded before tile %0d finished", where,
                                                       older))
        end
      end
      l.resid_load[t] = id;
      l.resid_loaded++;
    end else begin
      int t = l.tiles_loaded;
      int first = l.groups_loaded;
      ld.kind = LOAD_IFMAP;
      ld.tile = t;
      if (int'(cmd.cnt2) < l.c4) split_ifmap_loads++;
      region = l.d.glb_ifmap;
      `BZ_CHECK(t < l.tiles, "ifmap load past the last tile")
      if (t >= l.tiles) return;
      `BZ_CHECK(
          longint'(cmd.addr) == l.ifmap_addr + longint'(l.y_lo[t]) * longint'(l.d.if_row_stride)
                + longint'(first) * longint'(l.d.if_group_stride),
          $sformatf("tile %0d group %0d ifmap address", t, first))
      `BZ_CHECK(cmd.len0 == DMA_LEN_W'(4 * l.d.w), "ifmap row length")
      `BZ_CHECK(int'(cmd.cnt1) == l.y_hi[t] - l.y_lo[t] + 1, $sformatf(
                "tile %0d rows %0d, expected %0d", t, cmd.cnt1, l.y_hi[t] - l.y_lo[t] + 1))
      `BZ_CHECK(cmd.stride1 == l.d.if_row_stride, "ifmap row stride")
      `BZ_CHECK(cmd.cnt2 == 1 || cmd.stride2 == l.d.if_group_stride, "ifmap group stride")
      `BZ_CHECK(first + int'(cmd.cnt2) <= l.c4, "ifmap groups past C4")
      `BZ_CHECK(cmd.glb_offset == 5'(4 * l.d.pad_left), "ifmap left padding")
      `BZ_CHECK(row_words(cmd) == l.ipitch, "ifmap row pitch")
      // A tile may start loading before the previous one finishes only in
      // the other half of a double buffer.
      if (first == 0 && t > 0) begin
        int older = l.idouble ? t - 2 : t - 1;
        if (older >= 0) begin
          `BZ_CHECK(tile_finished(l, older), $sformatf("tile %0d loaded before tile %0d finished",
                                                       t, older))
        end
      end
      for (int g = first; g < first + int'(cmd.cnt2); g++) begin
        l.group_load[longint'(t)*65536+longint'(g)] = id;
      end
      l.groups_loaded += int'(cmd.cnt2);
      if (l.groups_loaded >= l.c4) begin
        l.groups_loaded = 0;
        l.tiles_loaded++;
        l.expect_resid = l.residual();
      end
    end

    // written words
    words = row_words(cmd);
    for (int i2 = 0; i2 < int'(cmd.cnt2); i2++) begin
      for (int i1 = 0; i1 < int'(cmd.cnt1); i1++) begin
        for (int k = 0; k < words; k++) begin
          int word = glb_wrap(cmd, int'(cmd.glb_addr) + (i2 * int'(cmd.cnt1) + i1) * words + k);
          int prev;
          `BZ_CHECK(in_region(region, word), $sformatf(
                    "load %0d writes word %0d outside its region", id, word))
          if (word < 0 || word >= GLB_WORDS) continue;
          prev = glb_owner[word];
          if (prev >= 0) begin
            SeqLoad old = loads[prev];
            if (!old.layer.abandoned) begin
              if ((old.kind == LOAD_IFMAP || old.kind == LOAD_RESID) && old.layer == l) begin
                `BZ_CHECK(tile_finished(l, old.tile),
                              $sformatf("load %0d overwrites word %0d of tile %0d in use", id,
                                        word, old.tile))
              end else if (old.kind == LOAD_WEIGHT && old.layer == l && l.wstream()) begin
                `BZ_CHECK(
                    old.pass != null && (old.pass.read_done || ring_slot_released(old.pass, word)),
                        $sformatf("load %0d overwrites ring word %0d not yet read", id, word))
              end else if (old.kind == LOAD_WEIGHT && old.layer == l && l.fc()) begin
                `BZ_CHECK(ld.kind == LOAD_WEIGHT && ld.product > old.product,
                          $sformatf("load %0d overwrites weight word %0d in use", id, word))
              end else if (old.layer != l) begin
                `BZ_CHECK(layer_finished(old.layer),
                              $sformatf("load %0d overwrites word %0d of running layer %0d", id,
                                        word, old.layer.index))
              end else begin
                `BZ_CHECK(0, $sformatf("load %0d overwrites word %0d of its own layer", id, word))
              end
            end
          end
          `BZ_CHECK(out_owner[word] < 0, $sformatf(
                    "load %0d overwrites word %0d before its store", id, word))
          glb_owner[word] = id;
          glb_step[word]  = i2;
        end
      end
    end
    if (l.fc() ? fc_loads_complete(
            l
        ) : (l.param_load >= 0 && l.block_load.num() == l.blocks * l.pairs &&
             l.tiles_loaded == l.tiles && (!l.residual() || l.resid_loaded == l.tiles))) begin
      load_layer++;
    end
  endtask

  // FILTER COMMANDS
  task automatic check_filter(SeqPass p, bz_filter_cmd_t cmd);
    SeqLayer l = p.layer;
    string where = $sformatf("layer %0d pass %0d filter", l.index, p.seq);
    int blocks_used = p.b[p.jobs-1] - p.b[0] + 1;
    if (l.fc()) begin
      check_filter_fc(p, cmd);
      return;
    end
    `BZ_CHECK(int'(cmd.rows) == p.pairs, {where, " rows"})
    `BZ_CHECK(cmd.cfg.rows == MAX_ROWS'((1 << p.pairs) - 1), {where, " row mask"})
    `BZ_CHECK(cmd.cfg.cols == MAX_COLS'((1 << p.jobs) - 1), {where, " column mask"})
    `BZ_CHECK(int'(cmd.words) == l.block_words && int'(cmd.cfg.words) == l.block_words, {
              where, " block words"})
    for (int j = 0; j < p.jobs; j++) begin
      `BZ_CHECK(int'(cmd.cfg.mb[j]) == p.b[j], $sformatf(
                "%s column %0d block %0d, expected %0d", where, j, cmd.cfg.mb[j], p.b[j]))
    end
    `BZ_CHECK(int'(cmd.mb_lo) == p.b[0] && int'(cmd.blocks) == blocks_used,
              $sformatf("%s blocks %0d+%0d, expected %0d+%0d", where, cmd.mb_lo, cmd.blocks,
                        p.b[0], blocks_used))
    if (blocks_used > 2) wide_passes++;
    for (int bi = 0; bi < blocks_used; bi++) begin
      int block = p.b[0] + bi;
      for (int i = 0; i < p.pairs; i++) begin
        int index = (block * l.groups + p.g[i]) * l.d.r + p.r[i];
        longint offset = 32 * longint'(l.block_words) * longint'(index);
        int load_id = l.block_load.exists(index) ? l.block_load[index] : -1;
        int expected = (load_id < 0) ? -1 : glb_word_of(
            loads[load_id].cmd, l.weight_addr + offset, 32 * l.block_words
        );
        int start = int'(cmd.addr) + bi * int'(cmd.block_stride) + i * int'(cmd.words);
        `BZ_CHECK(start == expected, $sformatf(
                  "%s block %0d row %0d at %0d, expected %0d", where, block, i, start, expected))
        `BZ_CHECK(load_id >= 0, $sformatf(
                  "%s block %0d row %0d released before its load", where, block, i))
        for (int k = 0; k < l.block_words; k++) begin
          expect_owner(start + k, load_id, where);
        end
      end
    end
  endtask

  // IFMAP COMMANDS
  // Interval k of the rows that group g of an ifmap command is sent, as the
  // command encodes it. A depthwise group has one interval.
  function automatic void group_rows(bz_ifmap_cmd_t cmd, bit depthwise, int g, int k, output int lo,
                                     output int hi);
    if (depthwise) begin
      lo = int'(cmd.h_lo[g==int'(cmd.g_lo)?0 : 1]);
      hi = int'(cmd.h_hi[g==int'(cmd.g_hi)?0 : 1]);
      if (k == 1) hi = lo - 1;
    end else begin
      lo = int'(cmd.h_lo[k]);
      hi = int'(cmd.h_hi[k]);
    end
  endfunction

  task automatic check_ifmap(SeqPass p, bz_ifmap_cmd_t cmd);
    SeqLayer l = p.layer;
    string where = $sformatf("layer %0d pass %0d ifmap", l.index, p.seq);
    int t = p.tile;
    int h_min = l.e0[t] * l.d.u;
    int h_max = (l.e0[t] + l.rows_out[t] - 1) * l.d.u + l.d.r - 1;
    int load_id;
    bit two;
    bz_col_cfg_t col;
    if (l.fc()) begin
      check_ifmap_fc(p, cmd);
      return;
    end

    `BZ_CHECK(
        cmd.pass.mode == (l.depthwise() ? PE_MODE_DW : PE_MODE_CONV) && cmd.pass.w4 == l.d.flags.w4,
        {where, " mode"})
    `BZ_CHECK(
        cmd.pass.p4 == l.d.p4 && cmd.pass.ce == l.d.ce && cmd.pass.s == l.d.s && cmd.pass.u == l.d.u,
        {where, " shape"})
    `BZ_CHECK(int'(cmd.pass.f) == l.d.f, {where, " f"})
    `BZ_CHECK(int'(cmd.pass.npos) == l.npos, $sformatf("%s npos %0d, expected %0d", where,
                                                       cmd.pass.npos, l.npos))
    `BZ_CHECK(int'(cmd.pass.rows) == p.pairs && int'(cmd.pass.cols) == p.jobs,
              $sformatf("%s rows %0d cols %0d, expected %0d %0d", where, cmd.pass.rows,
                        cmd.pass.cols, p.pairs, p.jobs))
    `BZ_CHECK(cmd.pass.head_zero == (p.vpass == 0), {where, " head_zero"})
    `BZ_CHECK(
        int'(cmd.pass.npos_ce) == l.npos * l.d.ce && int'(cmd.pass.u_ce) == l.d.u * l.d.ce && int'(cmd.pass.s_ce) == l.d.s * l.d.ce && int'(cmd.pass.f_p4) == l.d.f * l.d.p4,
        $sformatf("%s products %0d %0d %0d %0d, ce %0d npos %0d u %0d s %0d f %0d p4 %0d", where,
                  cmd.pass.npos_ce, cmd.pass.u_ce, cmd.pass.s_ce, cmd.pass.f_p4, l.d.ce, l.npos,
                  l.d.u, l.d.s, l.d.f, l.d.p4))
    `BZ_CHECK(!cmd.interleaved, {where, " interleaved"})
    `BZ_CHECK(int'(cmd.words) == l.if_words, {where, " words"})
    `BZ_CHECK(int'(cmd.pitch) == l.ipitch, {where, " pitch"})
    for (int i = 0; i < p.pairs; i++) begin
      `BZ_CHECK(int'(cmd.rows_cfg[i].g) == p.g[i] && int'(cmd.rows_cfg[i].r) == p.r[i], $sformatf(
                "%s row %0d pair (%0d, %0d), expected (%0d, %0d)",
                where,
                i,
                cmd.rows_cfg[i].g,
                cmd.rows_cfg[i].r,
                p.g[i],
                p.r[i]
                ))
    end
    for (int j = 0; j < p.jobs; j++) begin
      if (j < MAX_COLS / 2) col = cmd.cols_lo[j];
      else col = cmd.cols_hi[j-MAX_COLS/2];
      `BZ_CHECK(
          int'(col.e) == p.e[j] && int'(col.mb) == p.b[j]
                && int'(col.dg) == (l.depthwise() ? p.b[j] : 0),
          $sformatf(
          "%s column %0d job (%0d, %0d), expected (%0d, %0d)",
          where,
          j,
          col.e,
          col.mb,
          p.e[j],
          p.b[j]
          ))
    end

    // stored rows of the tile
    `BZ_CHECK(
        int'(cmd.h_data_lo) == l.y_lo[t] + l.d.pad_top && int'(cmd.h_data_hi) == l.y_hi[t] + l.d.pad_top && cmd.h_first == cmd.h_data_lo,
        $sformatf("%s stored rows %0d..%0d, expected %0d..%0d", where, cmd.h_data_lo,
                  cmd.h_data_hi, l.y_lo[t] + l.d.pad_top, l.y_hi[t] + l.d.pad_top))

    // Rows sent: every needed row, each once, inside the tile window. A
    // convolution sends the command's two intervals to every group. A
    // depthwise group gets exactly the rows of its own jobs, from the
    // smallest filter row of the first job to the largest of the last.
    if (l.depthwise()) begin
      `BZ_CHECK(cmd.g_lo == GROUP_W'(p.b[0]) && cmd.g_hi == GROUP_W'(p.b[p.jobs-1]), {
                where, " group range"})
      for (int g = int'(cmd.g_lo); g <= int'(cmd.g_hi); g++) begin
        int e_lo = -1;
        int e_hi = -1;
        int r_lo = l.d.r;
        int r_hi = -1;
        int lo;
        int hi;
        for (int j = 0; j < p.jobs; j++) begin
          if (p.b[j] != g) continue;
          if (e_lo < 0 || p.e[j] < e_lo) e_lo = p.e[j];
          if (p.e[j] > e_hi) e_hi = p.e[j];
        end
        for (int i = 0; i < p.pairs; i++) begin
          if (p.r[i] < r_lo) r_lo = p.r[i];
          if (p.r[i] > r_hi) r_hi = p.r[i];
        end
        group_rows(cmd, 1'b1, g, 0, lo, hi);
        `BZ_CHECK(e_lo >= 0 && lo == e_lo * l.d.u + r_lo && hi == e_hi * l.d.u + r_hi, $sformatf(
                  "%s group %0d rows %0d..%0d, expected %0d..%0d",
                  where,
                  g,
                  lo,
                  hi,
                  e_lo * l.d.u + r_lo,
                  e_hi * l.d.u + r_hi
                  ))
      end
      dw_group_passes[min2(p.b[p.jobs-1]-p.b[0], 2)]++;
    end else begin
      two = cmd.h_lo[1] <= cmd.h_hi[1];
      `BZ_CHECK(cmd.h_lo[0] <= cmd.h_hi[0], {where, " empty first interval"})
      if (two) begin
        `BZ_CHECK(int'(cmd.h_hi[0]) + 1 < int'(cmd.h_lo[1]), {where, " intervals touch or overlap"})
      end
      for (int i = 0; i < p.pairs; i++) begin
        `BZ_CHECK(p.g[i] >= int'(cmd.g_lo) && p.g[i] <= int'(cmd.g_hi), $sformatf(
                  "%s group %0d outside %0d..%0d", where, p.g[i], cmd.g_lo, cmd.g_hi))
      end
      `BZ_CHECK(cmd.g_lo == GROUP_W'(p.g[0]) && cmd.g_hi == GROUP_W'(p.g[p.pairs-1]), {
                where, " group range"})
    end
    for (int g = int'(cmd.g_lo); g <= int'(cmd.g_hi); g++) begin
      for (int k = 0; k < 2; k++) begin
        int lo;
        int hi;
        group_rows(cmd, l.depthwise(), g, k, lo, hi);
        if (lo > hi) continue;
        `BZ_CHECK(lo >= h_min && hi <= h_max, $sformatf(
                  "%s group %0d interval %0d..%0d outside the tile window %0d..%0d",
                  where,
                  g,
                  lo,
                  hi,
                  h_min,
                  h_max
                  ))
      end
    end
    for (int i = 0; i < p.pairs; i++) begin
      for (int j = 0; j < p.jobs; j++) begin
        int needed = p.e[j] * l.d.u + p.r[i];
        int g = l.depthwise() ? p.b[j] : p.g[i];
        bit sent = 0;
        for (int k = 0; k < 2; k++) begin
          int lo;
          int hi;
          group_rows(cmd, l.depthwise(), g, k, lo, hi);
          if (needed >= lo && needed <= hi) sent = 1;
        end
        `BZ_CHECK(sent, $sformatf("%s padded row %0d of PE (%0d, %0d) not sent", where, needed, i, j
                  ))
      end
    end

    // Every stored row the feeder reads is where the tile's load put it.
    for (int g = int'(cmd.g_lo); g <= int'(cmd.g_hi); g++) begin
      for (int c = 0; c < l.d.ce; c++) begin
        int stored = g * l.d.ce + c;
        longint group_key = longint'(t) * 65536 + longint'(stored);
        load_id = l.group_load.exists(group_key) ? l.group_load[group_key] : -1;
        `BZ_CHECK(load_id >= 0, $sformatf("%s group %0d read before its load", where, stored))
        if (load_id < 0) continue;
        for (int k = 0; k < 2; k++) begin
          int lo;
          int hi;
          group_rows(cmd, l.depthwise(), g, k, lo, hi);
          for (int h = lo; h <= hi; h++) begin
            int y = h - l.d.pad_top;
            int address;
            int expected;
            if (h < int'(cmd.h_data_lo) || h > int'(cmd.h_data_hi)) continue;
            address = int'(cmd.base) + ((g - int'(cmd.g_lo)) * l.d.ce + c) * int'(cmd.group_pitch)
                    + (h - int'(cmd.h_first)) * int'(cmd.pitch);
            expected = glb_word_of(
                loads[load_id].cmd,
                l.ifmap_addr
                                   + longint'(stored) * longint'(l.d.if_group_stride)
                                   + longint'(y) * longint'(l.d.if_row_stride),
                4 * l.d.w
            );
            `BZ_CHECK(address == expected, $sformatf(
                      "%s group %0d row %0d at word %0d, expected %0d",
                      where,
                      stored,
                      y,
                      address,
                      expected
                      ))
            for (int word = 0; word < l.ipitch; word++) begin
              expect_owner(address + word, load_id, where);
            end
          end
        end
      end
    end

    // pair and job coverage of the tile
    for (int i = 0; i < p.pairs; i++) begin
      for (int j = 0; j < p.jobs; j++) begin
        longint key = (tile_key(
            l, t
        ) * 65536 + longint'(p.g[i] * l.d.r + p.r[i])) * 65536 +
            longint'(p.b[j] * l.rows_out[t] + p.e[j] - l.e0[t]);
        `BZ_CHECK(!covered.exists(key), {where, " pair and job covered twice"})
        covered[key] = 1;
      end
    end
  endtask

  // PSUM COMMANDS
  task automatic check_psum(SeqPass p, bz_psum_cmd_t cmd);
    SeqLayer l = p.layer;
    string where = $sformatf("layer %0d pass %0d psum", l.index, p.seq);
    int pair_words = ceil_div(l.tile_f(p.tile) * l.d.p4, 2);
    `BZ_CHECK(cmd.rd_en == (p.vpass > 0), {where, " rd_en"})
    `BZ_CHECK(cmd.wr_en == !p.last, {where, " wr_en"})
    `BZ_CHECK(cmd.to_ppu == p.last, {where, " to_ppu"})
    `BZ_CHECK(int'(cmd.cols) == p.jobs, {where, " cols"})
    `BZ_CHECK(int'(cmd.words) == l.tile_f(p.tile) * l.d.p4, {where, " words"})
    if (cmd.rd_en) begin
      glb_region_t region = (p.vpass % 2 == 1) ? l.d.glb_psum0 : l.d.glb_psum1;
      `BZ_CHECK(cmd.rd_base == region.base[GLB_ADDR_W-1:0], {where, " read buffer"})
      `BZ_CHECK(p.jobs * pair_words <= int'(region.size), {where, " read past the buffer"})
    end
    if (cmd.wr_en) begin
      glb_region_t region = (p.vpass % 2 == 0) ? l.d.glb_psum0 : l.d.glb_psum1;
      `BZ_CHECK(cmd.wr_base == region.base[GLB_ADDR_W-1:0], {where, " write buffer"})
      `BZ_CHECK(p.jobs * pair_words <= int'(region.size), {where, " write past the buffer"})
    end
  endtask

  // PPU COMMANDS
  task automatic check_ppu(SeqPass p, bz_ppu_cmd_t cmd);
    SeqLayer l = p.layer;
    bz_ppu_pass_t pc = cmd.pass;
    string where = $sformatf("layer %0d pass %0d ppu", l.index, p.seq);
    int t = p.tile;
    longint key = tile_key(l, t);
    int row, group, col_addr, block_addr;
    if (l.fc()) begin
      check_ppu_fc(p, cmd);
      return;
    end
    `BZ_CHECK(cmd.kind == PPU_PASS && cmd.pool == '0, {where, " kind"})
    `BZ_CHECK(int'(pc.cols) == p.jobs && pc.p4 == l.d.p4 && int'(pc.f) == l.d.f, {where, " shape"})
    `BZ_CHECK(
        pc.m == l.d.m && pc.clamp_lo == l.d.clamp_lo && pc.clamp_hi == l.d.clamp_hi && pc.residual == l.d.flags.residual,
        {where, " element parameters"})
    `BZ_CHECK(int'(pc.rows) == l.rows_out[t] && int'(pc.row_pitch) == l.opitch, {
              where, " tile rows"})
    `BZ_CHECK(l.param_load >= 0, {where, " before the parameter load"})

    // Columns are expanded as the PPU walks them: the next tile row, or row 0
    // of the next block.
    row = int'(pc.e_first);
    group = int'(pc.group_first);
    col_addr = int'(pc.out_addr);
    block_addr = int'(pc.out_block);
    for (int j = 0; j < p.jobs; j++) begin
      `BZ_CHECK(row == p.e[j] - l.e0[t] && group == p.b[j] * l.d.p4, $sformatf(
                "%s column %0d job (%0d, %0d), expected (%0d, %0d)",
                where,
                j,
                row,
                group,
                p.e[j] - l.e0[t],
                p.b[j] * l.d.p4
                ))
      for (int q = 0; q < l.d.p4; q++) begin
        int out_start = (col_addr + q * int'(pc.group_pitch)) % GLB_WORDS;
        int param_word = (int'(pc.param_base) + group + q) % (1 << GLB_ADDR_W);
        if (group + q >= l.m4) continue;
        if (l.param_load >= 0) begin
          int expected = glb_word_of(loads[l.param_load].cmd, l.param_addr + 32 * (group + q), 32);
          `BZ_CHECK(param_word == expected,
                    $sformatf("%s column %0d parameters of group %0d at %0d, expected %0d", where,
                              j, group + q, param_word, expected))
          expect_owner(param_word, l.param_load, where);
        end
        out_row[row_key(l, t, group+q, p.e[j]-l.e0[t])] = out_start;
        // The residual of an output word sits at res_offset from it.
        if (l.residual()) begin
          int load_id = l.resid_load.exists(t) ? l.resid_load[t] : -1;
          `BZ_CHECK(load_id >= 0, {where, " before the residual load of its tile"})
          if (load_id >= 0) begin
            int res_start = (out_start + int'(pc.res_offset)) % (1 << GLB_ADDR_W);
            int expected = glb_word_of(
                loads[load_id].cmd,
                l.resid_addr + longint'(group + q) * longint'(l.d.out_group_stride)
                    + longint'(p.e[j]) * longint'(l.d.out_row_stride),
                4 * l.d.f
            );
            `BZ_CHECK(res_start == expected,
                      $sformatf("%s column %0d residual of group %0d at %0d, expected %0d", where,
                                j, group + q, res_start, expected))
            for (int x8 = 0; x8 < l.opitch; x8++) begin
              expect_owner(res_start + x8, load_id, where);
            end
          end
        end
        for (int x8 = 0; x8 < l.opitch; x8++) begin
          int word = out_start + x8;
          `BZ_CHECK(in_region(l.d.glb_out, word), $sformatf(
                    "%s writes word %0d outside the output", where, word))
          if (word < 0 || word >= GLB_WORDS) continue;
          `BZ_CHECK(out_owner[word] < 0 || out_owner[word] == key, $sformatf(
                    "%s overwrites word %0d before its store", where, word))
          out_owner[word] = key;
          glb_owner[word] = -1;
        end
      end
      if (row == int'(pc.rows) - 1) begin
        row = 0;
        group += l.d.p4;
        block_addr = (block_addr + l.d.p4 * int'(pc.group_pitch)) % (1 << GLB_ADDR_W);
        col_addr   = block_addr;
      end else begin
        row++;
        col_addr = (col_addr + int'(pc.row_pitch)) % (1 << GLB_ADDR_W);
      end
    end
  endtask

  // POOLING COMMANDS
  // The pooling command reads every convolution row where a pass of the
  // tile wrote it and writes the pooled rows apart from them.
  task automatic check_pool(SeqPass p, bz_ppu_cmd_t cmd);
    SeqLayer l = p.layer;
    bz_ppu_pool_t pc = cmd.pool;
    int t = p.tile;
    string where = $sformatf("layer %0d tile %0d pool", l.index, t);
    longint key = tile_key(l, t);
    longint pkey = pool_key(l, t);
    `BZ_CHECK(cmd.kind == PPU_POOL && cmd.pass == '0, {where, " kind"})
    `BZ_CHECK(
        int'(pc.src_rows) == l.rows_out[t] && int'(pc.f) == l.d.f && int'(pc.dst_rows) == l.pool_rows[t] && int'(pc.dst_f) == l.pool_f && int'(pc.groups) == l.m4 && pc.top_pad == l.top_pad[t],
        $sformatf("%s shape rows %0d/%0d pooled %0d/%0d top_pad %0d/%0d", where, pc.src_rows,
                  l.rows_out[t], pc.dst_rows, l.pool_rows[t], pc.top_pad, l.top_pad[t]))
    `BZ_CHECK(
        int'(pc.window) == l.d.pool_window && pc.stride == l.d.pool_stride && pc.pad == l.d.pool_pad && pc.avg == l.d.pool_avg,
        {where, " window"})
    for (int g = 0; g < l.m4; g++) begin
      for (int i = 0; i < l.rows_out[t]; i++) begin
        longint rk = row_key(l, t, g, i);
        int start = (int'(pc.src_base) + g * int'(pc.src_group_pitch) + i * l.opitch)
                  % (1 << GLB_ADDR_W);
        `BZ_CHECK(out_row.exists(rk) && out_row[rk] == start, $sformatf(
                  "%s reads group %0d row %0d at %0d but no pass wrote it there", where, g, i, start
                  ))
        out_row.delete(rk);
      end
      for (int i = 0; i < l.pool_rows[t]; i++) begin
        int start = (int'(pc.dst_base) + g * int'(pc.dst_group_pitch) + i * l.ppitch)
                  % (1 << GLB_ADDR_W);
        pool_row[row_key(l, t, g, i)] = start;
        for (int x8 = 0; x8 < l.ppitch; x8++) begin
          int word = start + x8;
          `BZ_CHECK(in_region(l.d.glb_out, word), $sformatf(
                    "%s writes word %0d outside the output", where, word))
          if (word < 0 || word >= GLB_WORDS) continue;
          `BZ_CHECK(out_owner[word] < 0 || out_owner[word] == pkey, $sformatf(
                    "%s writes word %0d over data still in use", where, word))
          out_owner[word] = pkey;
          glb_owner[word] = -1;
        end
      end
    end
  endtask

  // STORES
  task automatic take_store(bz_dma_cmd_t cmd);
    SeqLayer l;
    int t;
    string where;
    longint key;
    while (store_layer < layers.size() && layers[store_layer].abandoned) store_layer++;
    if (store_layer >= layers.size()) begin
      `BZ_CHECK(0, "store with no layer running")
      return;
    end
    l = layers[store_layer];
    t = l.stores;
    where = $sformatf("layer %0d tile %0d store", l.index, t);
    // A pooled tile stores its pooled rows only.
    key = l.pool() ? pool_key(l, t) : tile_key(l, t);
    `BZ_CHECK(tile_complete(l, t), {where, " before the PPU finished the tile"})
    `BZ_CHECK(cmd.tag == layer_tag_t'(l.index), {where, " tag"})
    `BZ_CHECK(cmd.last == (t == l.tiles - 1), {where, " last"})
    if (l.fc()) begin
      check_store_fc(l, t, cmd);
    end else begin
      check_store_rows(l, t, cmd, key, where);
    end
    key = tile_key(l, t);

    // every pair and job of the tile exactly once
    for (int k = 0; k < l.pairs; k++) begin
      for (int q = 0; q < l.tile_jobs(t); q++) begin
        longint ck = (key * 65536 + longint'(k)) * 65536 + longint'(q);
        `BZ_CHECK(covered.exists(ck), $sformatf("%s pair %0d job %0d never computed", where, k, q))
        covered.delete(ck);
      end
    end

    l.stores++;
    if (cmd.last) begin
      `BZ_CHECK(l.load_beats == layer_load_beats(l),
                    $sformatf("layer %0d loads %0d DRAM beats, the transfer list gives %0d",
                              l.index, l.load_beats, layer_load_beats(l)))
      l.final_store_cycle = cycle;
      store_layer++;
    end
    store_cmds.push_back(cmd);
    store_layers.push_back(l);
    store_tiles.push_back(t);
  endtask

  // Output rows of a convolution tile, read where the PPU or the pooling
  // command wrote them.
  task automatic check_store_rows(SeqLayer l, int t, bz_dma_cmd_t cmd, longint key, string where);
    `BZ_CHECK(
        longint'(cmd.addr) == l.out_addr + longint'(t * l.d.tile_h) * longint'(l.d.out_row_stride),
        {where, " address"})
    `BZ_CHECK(
        cmd.len0 == DMA_LEN_W'(4 * (l.pool() ? l.pool_f : l.d.f)) && int'(cmd.cnt1) == l.pool_rows[t] && cmd.stride1 == l.d.out_row_stride && int'(cmd.cnt2) == l.m4 && cmd.stride2 == l.d.out_group_stride && cmd.cnt3 == 1,
        {where, " shape"})
    `BZ_CHECK(cmd.glb_offset == '0 && !cmd.pack1, {where, " GLB layout"})
    for (int group = 0; group < l.m4; group++) begin
      for (int row = 0; row < l.pool_rows[t]; row++) begin
        int start = int'(cmd.glb_addr) + (group * l.pool_rows[t] + row) * row_words(cmd);
        longint rk = row_key(l, t, group, row);
        bit written = l.pool() ? pool_row.exists(
            rk
        ) && pool_row[rk] == start : out_row.exists(
            rk
        ) && out_row[rk] == start;
        `BZ_CHECK(written, $sformatf(
                  "%s group %0d row %0d read at %0d but not written there by the PPU",
                  where,
                  group,
                  row,
                  start
                  ))
        if (l.pool()) pool_row.delete(rk);
        else out_row.delete(rk);
        for (int k = 0; k < row_words(cmd); k++) begin
          if (start + k < 0 || start + k >= GLB_WORDS) continue;
          `BZ_CHECK(out_owner[start+k] == key, {where, " reads a word of another tile"})
        end
      end
    end
  endtask

  task automatic finish_store_read();
    bz_dma_cmd_t cmd = store_cmds.pop_front();
    SeqLayer l = store_layers.pop_front();
    int t = store_tiles.pop_front();
    longint key = l.pool() ? pool_key(l, t) : tile_key(l, t);
    for (int i = 0; i < int'(cmd.cnt2) * int'(cmd.cnt1) * row_words(cmd); i++) begin
      int word = int'(cmd.glb_addr) + i;
      if (word >= 0 && word < GLB_WORDS && out_owner[word] == key) out_owner[word] = -1;
    end
    l.store_reads++;
  endtask

  `include "bz_seq_fc_check.svh"

  // DROP EVERYTHING IN FLIGHT
  task automatic abandon_all();
    for (int i = 0; i < next_layer; i++) begin
      if (layers[i].final_store_cycle < 0) layers[i].abandoned = 1;
      layers[i].store_reads = layers[i].tiles;
    end
    filter_expect.delete();
    ifmap_expect.delete();
    psum_expect.delete();
    ppu_expect.delete();
    ppu_pending.delete();
    read_pending.delete();
    read_due.delete();
    ring_block = 0;
    ring_read_valid = 1'b0;
    passes_read = pass_seq;
    ppu_due.delete();
    load_events.delete();
    read_events.delete();
    store_events.delete();
    store_cmds.delete();
    store_layers.delete();
    store_tiles.delete();
    for (int w = 0; w < GLB_WORDS; w++) begin
      glb_owner[w] = -1;
      out_owner[w] = -1;
    end
    load_layer = next_layer;
    store_layer = next_layer;
    filter_accepted = pass_seq;
    ifmap_accepted = pass_seq;
    psum_accepted = pass_seq;
  endtask

  task automatic show_layer();
    bz_layer_t shown;
    shown.tag = layer_tag_t'(next_layer);
    shown.index = ring_index_t'(next_layer);
    shown.derived = layers[next_layer].derived;
    shown.desc = layers[next_layer].d;
    layer <= shown;
    layer_valid <= 1'b1;
    layer_shown_cycle = cycle + 1;
  endtask

  function automatic int delay();
    return rate_mode ? 0 : $urandom % (max_delay + 1);
  endfunction

  function automatic bit coin();
    return rate_mode || ($urandom % 100 < ready_percent);
  endfunction

  // BENCH
  initial begin
    `BZ_SEED
    errors = 0;
    if (!$value$plusargs("layers=%d", num_layers)) num_layers = 24;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("delay=%d", max_delay)) max_delay = 40;
    rate_mode = $test$plusargs("rate");
    target_mode = $test$plusargs("target");
    dw_target_mode = $test$plusargs("dw_target");
    d1_mode = $test$plusargs("ring_d1");
    flush_mode = $test$plusargs("flush");
    reset_mode = $test$plusargs("reset");
    disturb_cycle = -1;
    if (!$value$plusargs("dw=%d", dw_percent)) dw_percent = 0;
    if (!$value$plusargs("fc=%d", fc_percent)) fc_percent = 0;
    if (!$value$plusargs("wstream=%d", wstream_percent)) wstream_percent = 0;
    if (!$value$plusargs("pool=%d", pool_percent)) pool_percent = 0;
    if (!$value$plusargs("resid=%d", resid_percent)) resid_percent = 0;
    if (!$value$plusargs("store_ready=%d", store_percent)) store_percent = ready_percent;

    for (int w = 0; w < GLB_WORDS; w++) begin
      glb_owner[w] = -1;
      out_owner[w] = -1;
    end
    streamed_drawn = 0;
    for (int i = 0; i < num_layers && i < MAX_LAYERS; i++) begin
      automatic SeqLayer l = new(i);
      if (!target_mode && !rate_mode && $urandom % 100 < fc_percent) begin
        automatic bit stream = $urandom % 100 < wstream_percent;
        automatic ring_shape_e shape = RING_FREE;
        // Every third streamed layer keeps its passes whole and the next one
        // splits them, where the array holds a pass of two slots.
        if (stream) begin
          if (streamed_drawn % 3 == 0) shape = RING_WHOLE;
          if (streamed_drawn % 3 == 1 && SPLIT_FITS) shape = RING_SPLIT;
          streamed_drawn++;
        end
        while (!l.draw_fc(
            GLB_WORDS, ARRAY_ROWS, ARRAY_COLS, $urandom % 4 == 0, resid_percent, stream, shape
        )) begin
        end
        layers.push_back(l);
        continue;
      end
      while (!l.draw(
          GLB_WORDS,
          ARRAY_ROWS,
          ARRAY_COLS,
          rate_mode || ($urandom % 4 == 0),
          rate_mode,
          $urandom % 100 < dw_percent,
          pool_percent,
          resid_percent
      )) begin
      end
      if (target_mode) l.target();
      if (dw_target_mode && i < 2) l.dw_target(GLB_WORDS, (i == 0) ? 14 : 7);
      // Every other layer is the D1 ring case, the others convolutions whose
      // regions overlap its ring.
      if (d1_mode && i % 2 == 0) l.ring_d1();
      layers.push_back(l);
    end

    rst_n = 1'b0;
    check_rst_n = 1'b0;
    check_start = 1'b0;
    check_desc = '0;
    repeat (2) @(posedge clk);
    check_rst_n <= 1'b1;
    @(posedge clk);
    foreach (layers[i]) derive_layer(layers[i]);
    flush = 1'b0;
    layer_valid = 1'b0;
    layer = '0;
    load_ready = 1'b0;
    load_done = 1'b0;
    load_part = 1'b0;
    early_reads = 0;
    store_ready = 1'b0;
    store_read_done = 1'b0;
    store_done = 1'b0;
    filter_ready = 1'b0;
    ifmap_ready = 1'b0;
    psum_ready = 1'b0;
    ppu_ready = 1'b0;
    ppu_done = 1'b0;
    pass_read = 1'b0;
    ring_read_valid = 1'b0;
    ring_read_slot = '0;
    ring_block = 0;
    passes_read = 0;
    pool_done = 1'b0;
    next_layer = 0;
    load_layer = 0;
    store_layer = 0;
    pass_seq = 0;
    layers_done = 0;
    filter_accepted = 0;
    ifmap_accepted = 0;
    psum_accepted = 0;
    ppu_accepted = 0;
    rate_passes = 0;
    split_weight_loads = 0;
    split_ifmap_loads = 0;
    wide_passes = 0;
    ring_pieces = 0;
    ring_whole = 0;
    ring_early_frees = 0;
    ring_passes_seen = 0;
    ring_split_passes = 0;
    pool_cmds = 0;
    rate_cycles = 0;
    last_ifmap_cycle = -1;
    last_ifmap_pass = null;
    cycle = 0;
    last_progress = 0;
    layer_shown_cycle = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      @(posedge clk);
      cycle++;
      step();
      if (next_layer >= layers.size() && layers_done == layers.size() - abandoned_count()
          && store_cmds.size() == 0 && store_events.size() == 0 && idle && rst_n && !flush) begin
        break;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        `BZ_CHECK(0, $sformatf("no progress for %0d cycles", STALL_LIMIT))
        break;
      end
    end

    repeat (4) @(posedge clk);
    `BZ_CHECK(idle, "not idle at the end")
    `BZ_CHECK(
        filter_expect.size() == 0 && ifmap_expect.size() == 0 && psum_expect.size() == 0
              && ppu_expect.size() == 0,
        "passes missing at the end")
    $display("layers %0d, passes %0d, cycles %0d", layers.size(), pass_seq, cycle);
    $display("split weight loads %0d, split ifmap loads %0d, passes over three or more blocks %0d",
             split_weight_loads, split_ifmap_loads, wide_passes);
    $display("depthwise layers %0d, pooled layers %0d (%0d pooling commands), residual layers %0d",
             dw_layers(), count_layers(1), pool_cmds, count_layers(2));
    $display("FC layers %0d (%0d batched, %0d streamed)", count_layers(3), count_layers(4),
             count_layers(5));
    $display("depthwise passes over one group %0d, two %0d, three or more %0d", dw_group_passes[0],
             dw_group_passes[1], dw_group_passes[2]);
    $display("GLB words read after their step landed, before their load completed: %0d",
             early_reads);
    $display("cycles a tile mark waited for the output side: %0d, most marks queued %0d",
             marks_held, marks_queued_max);
    if ($test$plusargs("expect_early")) begin
      `BZ_CHECK(early_reads > 0, "no pass started before its load completed")
    end
    if (dw_target_mode) begin
      `BZ_CHECK(dw_group_passes[1] > 0 && dw_group_passes[2] > 0,
                "no depthwise pass over two or over three groups")
    end
    $display(
        "ring pieces %0d, passes kept whole from an unaligned base %0d, slots freed before a pass ends %0d",
        ring_pieces, ring_whole, ring_early_frees);
    if (count_layers(5) >= 10) begin
      `BZ_CHECK(ring_whole > 0, "no streamed pass kept whole from an unaligned base")
    end
    if (ring_split_passes > 0) begin
      `BZ_CHECK(ring_pieces > ring_passes_seen && ring_early_frees > 0,
                "streamed passes of several slots never split or freed a slot early")
    end
    // 48 pairs in 3 vertical passes, 112 jobs in 7 horizontal passes
    if (target_mode) begin
      `BZ_CHECK(pass_seq == 21 * layers.size(), $sformatf("%0d passes for the target layers",
                                                          pass_seq))
    end
    if (flush_mode || reset_mode) begin
      `BZ_CHECK(disturb_cycle >= 0, "no flush or reset happened")
    end
    if (rate_mode) begin
      $display("ifmap command every %0.1f cycles within a tile", real'(rate_cycles) / rate_passes);
      `BZ_CHECK(rate_passes > 0 && rate_cycles <= 20 * rate_passes,
                "pass commands slower than one per 20 cycles")
    end
    `BZ_FINISH("tb_bz_seq")
  end

  function automatic int count_layers(int kind);
    int count = 0;
    foreach (layers[i]) begin
      case (kind)
        1: count += layers[i].pool();
        2: count += layers[i].residual();
        3: count += layers[i].fc();
        4: count += layers[i].fc() && layers[i].products > 1;
        default: count += layers[i].wstream();
      endcase
    end
    return count;
  endfunction

  function automatic int dw_layers();
    int count = 0;
    foreach (layers[i]) count += layers[i].depthwise();
    return count;
  endfunction

  function automatic int abandoned_count();
    int count = 0;
    foreach (layers[i]) count += layers[i].abandoned;
    return count;
  endfunction

  // One cycle of every responder. Samples are the values before the edge,
  // and drives take effect after it.
  task automatic step();
    bit in_reset = !rst_n || flush;

    // The mark queue is probed inside the sequencer, for coverage only
    if (!in_reset && u_dut.gen_mark_valid && !u_dut.gen_mark_ready) marks_held++;
    if (!in_reset && int'(u_dut.mark_count) > marks_queued_max)
      marks_queued_max = int'(u_dut.mark_count);

    // reset or flush in mid-traffic
    if ((flush_mode || reset_mode) && disturb_cycle < 0 && next_layer >= 2 && pass_seq > 0
        && $urandom % 200 == 0) begin
      disturb_cycle = cycle;
    end
    if (disturb_cycle >= 0 && cycle == disturb_cycle) begin
      $display("%s at cycle %0d during layer %0d", reset_mode ? "reset" : "flush", cycle,
               next_layer - 1);
      if (reset_mode) rst_n <= 1'b0;
      else flush <= 1'b1;
      abandon_all();
      layer_valid <= 1'b0;
    end
    // The next layer is offered in the first cycle after the reset or flush.
    if (disturb_cycle >= 0 && cycle == disturb_cycle + 3) begin
      rst_n <= 1'b1;
      flush <= 1'b0;
      last_progress = cycle;
      if (next_layer < layers.size()) show_layer();
    end
    if (disturb_cycle >= 0 && cycle == disturb_cycle + 4) begin
      `BZ_CHECK(idle, "not idle after the flush or reset")
    end
    if (in_reset || (disturb_cycle >= 0 && cycle >= disturb_cycle && cycle < disturb_cycle + 3))
    begin
      load_done <= 1'b0;
      load_part <= 1'b0;
      store_read_done <= 1'b0;
      store_done <= 1'b0;
      ppu_done <= 1'b0;
      pool_done <= 1'b0;
      pass_read <= 1'b0;
      ring_read_valid <= 1'b0;
      return;
    end

    // LAYER HANDSHAKE
    if (layer_valid && layer_ready) begin
      SeqLayer l = layers[next_layer];
      if (disturb_cycle >= 0 && layer_shown_cycle == disturb_cycle + 4) begin
        `BZ_CHECK(cycle == disturb_cycle + 4, "layer not taken in the first cycle after reset")
      end
      if (l.index > 0 && !layers[l.index-1].abandoned) begin
        SeqLayer previous = layers[l.index-1];
        `BZ_CHECK(previous.final_store_cycle >= 0,
                  $sformatf("layer %0d accepted before layer %0d issued its last store", l.index,
                            previous.index))
        if (layer_shown_cycle <= previous.final_store_cycle) begin
          `BZ_CHECK(cycle - previous.final_store_cycle <= 3,
                    $sformatf("layer %0d accepted %0d cycles after the last store", l.index,
                              cycle - previous.final_store_cycle))
        end
      end
      l.derive();
      begin
        SeqPass passes[$];
        enumerate_passes(l, passes, pass_seq);
        foreach (passes[i]) begin
          if (passes[i].pool_cmd) begin
            ppu_expect.push_back(passes[i]);
            continue;
          end
          filter_expect.push_back(passes[i]);
          ifmap_expect.push_back(passes[i]);
          psum_expect.push_back(passes[i]);
          if (passes[i].last) ppu_expect.push_back(passes[i]);
        end
      end
      next_layer++;
      last_progress = cycle;
      layer_valid <= 1'b0;
    end else if (!layer_valid && next_layer < layers.size() && $urandom % 4 == 0) begin
      show_layer();
    end

    // LOADS
    if (load_valid && load_ready) begin
      // Some loads take far longer, so every release gate gets exercised.
      int done_at = cycle + 1 + (($urandom % 8 == 0) ? 10 * delay() : delay());
      if (load_events.size() > 0 && load_events[$].cycle >= done_at)
        done_at = load_events[$].cycle + 1;
      take_load(load_cmd);
      load_events.push_back('{cycle: done_at, id: loads.size() - 1});
      last_progress = cycle;
    end
    // The oldest load reports its steps (cnt2 iterations) one at a time, the
    // last one with its completion, which waits for the others.
    load_done <= 1'b0;
    load_part <= 1'b0;
    if (load_events.size() > 0) begin
      SeqLoad head = loads[load_events[0].id];
      int steps = int'(head.cmd.cnt2);
      if (load_events[0].cycle <= cycle && head.parts_done >= steps - 1) begin
        event_t ev = load_events.pop_front();
        loads[ev.id].done = 1;
        loads[ev.id].parts_done = steps;
        load_done <= 1'b1;
        load_part <= 1'b1;
      end else if (head.parts_done < steps - 1 && $urandom % 2 == 0) begin
        head.parts_done++;
        load_part <= 1'b1;
      end
    end
    load_ready <= coin();

    // FEEDER AND PSUM COMMANDS
    if (filter_valid && filter_ready) begin
      if (filter_expect.size() == 0) begin
        `BZ_CHECK(0, "unexpected filter command")
      end else begin
        SeqPass p = filter_expect.pop_front();
        check_filter(p, filter_cmd);
        read_pending.push_back(p);
        read_due.push_back(cycle + 1 + delay());
      end
      filter_accepted++;
      last_progress = cycle;
    end
    if (ifmap_valid && ifmap_ready) begin
      if (ifmap_expect.size() == 0) begin
        `BZ_CHECK(0, "unexpected ifmap command")
      end else begin
        SeqPass p = ifmap_expect.pop_front();
        check_ifmap(p, ifmap_cmd);
        if (rate_mode && last_ifmap_pass != null && last_ifmap_pass.layer == p.layer
            && last_ifmap_pass.tile == p.tile) begin
          rate_passes++;
          rate_cycles += cycle - last_ifmap_cycle;
        end
        last_ifmap_pass  = p;
        last_ifmap_cycle = cycle;
      end
      ifmap_accepted++;
      last_progress = cycle;
    end
    if (psum_valid && psum_ready) begin
      if (psum_expect.size() == 0) begin
        `BZ_CHECK(0, "unexpected psum command")
      end else begin
        check_psum(psum_expect.pop_front(), psum_cmd);
      end
      psum_accepted++;
      last_progress = cycle;
    end
    // The feeder reports the last weight read of every filter command, in
    // order, and frees the slots of a streamed pass with it.
    // A streamed pass is read block by block from full slots, and the slot
    // of the block being read is reported.
    pass_read <= 1'b0;
    ring_read_valid <= 1'b0;
    if (read_pending.size() > 0 && read_pending[0].layer.wstream()) begin
      bit done;
      read_ring_block(read_pending[0], done);
      if (done) begin
        SeqPass p = read_pending.pop_front();
        void'(read_due.pop_front());
        p.read_done = 1;
        free_ring_pass(p);
        ring_block = 0;
        passes_read++;
        pass_read <= 1'b1;
      end
    end else if (read_pending.size() > 0 && read_due[0] <= cycle) begin
      SeqPass p = read_pending.pop_front();
      void'(read_due.pop_front());
      p.read_done = 1;
      passes_read++;
      pass_read <= 1'b1;
    end
    filter_ready <= coin();
    ifmap_ready  <= coin();
    psum_ready   <= coin();

    // PPU
    // A PPU command completes only after every command of its final pass
    // has been taken, as the array would.
    if (ppu_valid && ppu_ready) begin
      if (ppu_expect.size() == 0) begin
        `BZ_CHECK(0, "unexpected PPU command")
      end else begin
        SeqPass p = ppu_expect.pop_front();
        if (p.pool_cmd) begin
          check_pool(p, ppu_cmd);
          pool_cmds++;
        end else begin
          check_ppu(p, ppu_cmd);
        end
        ppu_pending.push_back(p);
        ppu_due.push_back(cycle + 1 + delay());
      end
      ppu_accepted++;
      last_progress = cycle;
    end
    // A pooling command completes after every pass before it, and the
    // convolution rows of its tile are free from then on.
    ppu_done  <= 1'b0;
    pool_done <= 1'b0;
    if (ppu_pending.size() > 0 && ppu_due[0] <= cycle && ppu_pending[0].pool_cmd) begin
      SeqPass p = ppu_pending.pop_front();
      longint key = tile_key(p.layer, p.tile);
      void'(ppu_due.pop_front());
      p.layer.pool_done[p.tile] = 1;
      for (int w = 0; w < GLB_WORDS; w++) begin
        if (out_owner[w] == key) out_owner[w] = -1;
      end
      pool_done <= 1'b1;
    end else if (ppu_pending.size() > 0 && ppu_due[0] <= cycle
                 && passes_read > ppu_pending[0].seq && ifmap_accepted > ppu_pending[0].seq
                 && psum_accepted > ppu_pending[0].seq) begin
      SeqPass p = ppu_pending.pop_front();
      void'(ppu_due.pop_front());
      p.layer.ppu_done[p.tile]++;
      ppu_done <= 1'b1;
    end
    ppu_ready <= coin();

    // STORES
    if (store_valid && store_ready) begin
      int read_at = cycle + 1 + 3 * delay();
      int done_at;
      if (read_events.size() > 0 && read_events[$].cycle >= read_at)
        read_at = read_events[$].cycle + 1;
      done_at = read_at + 1 + delay();
      if (store_events.size() > 0 && store_events[$].cycle >= done_at)
        done_at = store_events[$].cycle + 1;
      take_store(store_cmd);
      read_events.push_back('{cycle: read_at, id: 0});
      store_events.push_back('{cycle: done_at, id: 0});
      last_progress = cycle;
    end
    store_read_done <= 1'b0;
    if (read_events.size() > 0 && read_events[0].cycle <= cycle) begin
      void'(read_events.pop_front());
      finish_store_read();
      store_read_done <= 1'b1;
    end
    store_done <= 1'b0;
    if (store_events.size() > 0 && store_events[0].cycle <= cycle) begin
      void'(store_events.pop_front());
      store_done <= 1'b1;
      if (store_events.size() == 0) begin
        layers_done = 0;
        foreach (layers[i]) begin
          if (!layers[i].abandoned && layers[i].final_store_cycle >= 0) layers_done++;
        end
      end
    end
    store_ready <= rate_mode || ($urandom % 100 < store_percent);
  endtask

  // SEQUENCER PROPERTIES
  // The mark wait of bz_seq_pass is proved never to happen by the seq-mark
  // proof of make formal, and this is its simulation form. Every load of a
  // layer has been taken by the DMA before the next layer is accepted, so
  // the parameter load never waits in its first cycle.
  a_mark_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      u_dut.gen_mark_valid |-> u_dut.gen_mark_ready);

  a_loads_taken_at_accept :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      layer_valid && layer_ready |-> !load_valid);

endmodule
