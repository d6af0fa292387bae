`ifndef BZ_SEQ_FC_CHECK_SVH
`define BZ_SEQ_FC_CHECK_SVH

// Checks of FC layers, included in tb_bz_seq. They follow the FC rows of
// "Global buffer", "Mapping and passes", "Ifmap rows of a pass" and "DRAM
// transfers" and use the ownership tables of the bench.

// Derived quantities of an FC layer worked out by the bench, in the fields
// that the legality check fills for FC.
function automatic bz_layer_derived_t fc_derived(SeqLayer l);
  bz_layer_derived_t q = '0;
  q.c4 = LAYER_GROUPS_W'(l.c4);
  q.m4 = LAYER_GROUPS_W'(l.m4);
  q.groups = LAYER_GROUPS_W'(l.groups);
  q.blocks = LAYER_GROUPS_W'(l.blocks);
  q.pairs = LAYER_PAIRS_W'(l.pairs);
  q.vpasses = LAYER_PAIRS_W'(l.vpasses);
  q.block_words = WBLK_WORDS_W'(l.block_words);
  q.block_stride = GLB_SIZE_W'(l.pairs * l.block_words);
  q.vpass_stride = GLB_SIZE_W'(l.d.rows * l.block_words);
  q.ipitch = IMG_W'(l.ipitch);
  q.opitch = IMG_W'(l.opitch);
  q.npos = IMG_W'(l.npos);
  q.if_words = IMG_W'(l.if_words);
  q.ibuf_size = GLB_SIZE_W'(l.ibuf_size);
  q.obuf_size = GLB_SIZE_W'(l.obuf_size);
  q.conv_size = GLB_SIZE_W'(l.conv_size);
  q.conv_pitch = GLB_SIZE_W'(l.opitch);
  q.total_rows = IMG_W'(l.d.n);
  q.first_rows = IMG_W'(l.d.tile_w);
  q.idouble = l.idouble;
  q.odouble = l.odouble;
  q.rdouble = l.rdouble;
  q.out_tile_stride = AXI_ADDR_W'(longint'(l.d.out_batch_stride) * longint'(l.d.tile_w));
  return q;
endfunction

function automatic void compare_fc_derived(SeqLayer l, bz_layer_derived_t q, string where);
  bz_layer_derived_t own = fc_derived(l);
  `BZ_CHECK(
      q.c4 == own.c4 && q.m4 == own.m4 && q.groups == own.groups && q.blocks == own.blocks && q.pairs == own.pairs && q.vpasses == own.vpasses && q.block_words == own.block_words,
      {where, " FC folding counts"})
  `BZ_CHECK(
      q.block_stride == own.block_stride && q.vpass_stride == own.vpass_stride && q.ipitch == own.ipitch && q.opitch == own.opitch,
      {where, " FC strides and pitches"})
  `BZ_CHECK(
      q.ibuf_size == own.ibuf_size && q.obuf_size == own.obuf_size && q.conv_size == own.conv_size && q.idouble == own.idouble && q.odouble == own.odouble && q.rdouble == own.rdouble,
      $sformatf(
      "%s FC buffers %0d %0d %0d, expected %0d %0d %0d",
      where,
      q.ibuf_size,
      q.obuf_size,
      q.conv_size,
      own.ibuf_size,
      own.obuf_size,
      own.conv_size
      ))
  `BZ_CHECK(q.out_tile_stride == own.out_tile_stride, {where, " FC tile stride"})
endfunction

// Load beats of an FC layer from its transfer list.
function automatic longint fc_load_beats(SeqLayer l);
  bz_dma_cmd_t rows;
  longint weight_bytes = 32 * longint'(l.weight_words());
  longint beats = run_beats(l.param_addr, l.param_addr + 32 * l.m4);
  for (int b = 0; b < l.products && !l.wstream(); b++) begin
    beats += run_beats(l.product_weights(b), l.product_weights(b) + weight_bytes);
  end
  for (int t = 0; t < l.tiles; t++) begin
    int b = l.tile_product[t];
    rows = '0;
    rows.addr = l.ifmap_addr + longint'(b) * l.if_mat_stride
              + longint'(l.e0[t]) * longint'(l.d.if_batch_stride);
    rows.len0 = DMA_LEN_W'(4 * l.c4);
    rows.cnt1 = DMA_CNT_W'(l.rows_out[t]);
    rows.stride1 = l.d.if_batch_stride;
    rows.cnt2 = DMA_CNT_W'(1);
    beats += cmd_beats(rows);
    if (l.residual()) begin
      rows.addr = l.resid_addr + longint'(b) * l.out_mat_stride
                + longint'(l.e0[t]) * longint'(l.d.out_batch_stride);
      rows.len0 = DMA_LEN_W'(4 * l.m4);
      rows.stride1 = l.d.out_batch_stride;
      beats += cmd_beats(rows);
    end
    // streamed weights of every pass of the tile
    for (int q0 = 0; q0 < l.blocks && l.wstream(); q0 += l.d.cols) begin
      for (int k0 = 0; k0 < l.pairs; k0 += l.d.rows) begin
        rows = '0;
        rows.addr = l.product_weights(b) + 32 * longint'(l.block_words) * (q0 * l.pairs + k0);
        rows.len0 = DMA_LEN_W'(32 * min2(l.d.rows, l.pairs - k0) * l.block_words);
        rows.cnt1 = DMA_CNT_W'(min2(l.d.cols, l.blocks - q0));
        rows.stride1 = 32 * l.pairs * l.block_words;
        rows.cnt2 = DMA_CNT_W'(1);
        beats += cmd_beats(rows);
      end
    end
  end
  return beats;
endfunction

// Tells the loads of an FC layer apart: parameters, the resident weights
// of each product, then per width tile its ifmap and residual.
task automatic classify_fc_load(SeqLayer l, SeqLoad ld, bz_dma_cmd_t cmd, int id,
                                ref glb_region_t region);
  longint weight_bytes = 32 * longint'(l.weight_words());
  int next_product = l.block_load.num() / (l.blocks * l.pairs);
  if (longint'(cmd.addr) == l.param_addr && l.param_load < 0) begin
    ld.kind = LOAD_PARAM;
    l.param_load = id;
    region = l.d.glb_param;
    `BZ_CHECK(int'(cmd.len0) * int'(cmd.cnt1) * int'(cmd.cnt2) == 32 * l.m4,
              "FC parameter load size")
  end else if (l.wstream() && !l.expect_resid && l.ring_loads_left > 0) begin
    classify_ring_load(l, ld, cmd, id, region);
  end else if (!l.wstream() && !l.expect_resid && next_product < l.products
               && (l.tiles_loaded == next_product * l.product_tiles)
               && longint'(cmd.addr) == l.product_weights(
          next_product
      )) begin
    string where = $sformatf("layer %0d product %0d weights", l.index, next_product);
    ld.kind = LOAD_WEIGHT;
    ld.product = next_product;
    region = l.d.glb_weight;
    `BZ_CHECK(
        int'(cmd.len0) == 32 * l.block_words && int'(cmd.cnt1) == l.pairs && int'(cmd.stride1) == 32 * l.block_words && int'(cmd.cnt2) == l.blocks && int'(cmd.stride2) == 32 * l.pairs * l.block_words,
        {where, " shape"})
    `BZ_CHECK(int'(cmd.glb_addr) == int'(l.d.glb_weight.base), {where, " GLB address"})
    // The weights of the product before must be out of use.
    if (next_product > 0) begin
      for (int t = 0; t < next_product * l.product_tiles; t++) begin
        `BZ_CHECK(tile_finished(l, t), $sformatf("%s loaded before tile %0d finished", where, t))
      end
    end
    for (int k = 0; k < l.blocks * l.pairs; k++) begin
      l.block_load[next_product*l.blocks*l.pairs+k] = id;
    end
  end else if (l.expect_resid) begin
    int t = l.resid_loaded;
    string where = $sformatf("layer %0d tile %0d FC residual", l.index, t);
    ld.kind = LOAD_RESID;
    ld.tile = t;
    region = l.d.glb_resid;
    l.expect_resid = 0;
    `BZ_CHECK(t < l.tiles, {where, " past the last tile"})
    if (t >= l.tiles) return;
    `BZ_CHECK(
        longint'(cmd.addr) == l.resid_addr + longint'(l.tile_product[t]) * l.out_mat_stride + longint'(l.e0[t]) * longint'(l.d.out_batch_stride),
        {where, " address"})
    `BZ_CHECK(
        cmd.len0 == DMA_LEN_W'(4 * l.m4) && int'(cmd.cnt1) == l.rows_out[t] && cmd.stride1 == l.d.out_batch_stride && cmd.cnt2 == 1 && cmd.glb_offset == '0,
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
    l.ring_loads_left = l.wstream() ? l.hpasses[t] * l.vpasses : 0;
  end else begin
    int t = l.tiles_loaded;
    string where = $sformatf("layer %0d tile %0d FC ifmap", l.index, t);
    ld.kind = LOAD_IFMAP;
    ld.tile = t;
    region  = l.d.glb_ifmap;
    `BZ_CHECK(t < l.tiles, {where, " past the last tile"})
    if (t >= l.tiles) return;
    `BZ_CHECK(l.wstream() || l.block_load.num() == (l.tile_product[t] + 1) * l.blocks * l.pairs, {
              where, " before the weights of its product"})
    `BZ_CHECK(l.ring_loads_left == 0, {where, " before the streamed weights of the tile before"})
    `BZ_CHECK(
        longint'(cmd.addr) == l.ifmap_addr + longint'(l.tile_product[t]) * l.if_mat_stride + longint'(l.e0[t]) * longint'(l.d.if_batch_stride),
        $sformatf("%s address %0h", where, cmd.addr))
    `BZ_CHECK(
        cmd.len0 == DMA_LEN_W'(4 * l.c4) && int'(cmd.cnt1) == l.rows_out[t] && cmd.stride1 == l.d.if_batch_stride && cmd.cnt2 == 1 && cmd.glb_offset == '0,
        {where, " shape"})
    `BZ_CHECK(row_words(cmd) == l.ipitch, {where, " position pitch"})
    if (t > 0) begin
      int older = l.idouble ? t - 2 : t - 1;
      if (older >= 0) begin
        `BZ_CHECK(tile_finished(l, older), $sformatf("%s loaded before tile %0d finished", where,
                                                     older))
      end
    end
    l.group_load[longint'(t)*65536] = id;
    l.tiles_loaded++;
    l.expect_resid = l.residual();
    l.ring_loads_left = (l.wstream() && !l.residual()) ? l.hpasses[t] * l.vpasses : 0;
  end
endtask

// A streamed pass's weights: runs of whole blocks from the pass's first
// slot on. Each piece ends in the first slot past its start or with the
// pass's last block, and takes only slots that no pass holds.
task automatic classify_ring_load(SeqLayer l, SeqLoad ld, bz_dma_cmd_t cmd, int id,
                                  ref glb_region_t region);
  SeqPass p;
  string where;
  int product;
  int block_words;
  int start;
  int stop;
  int blocks;
  int ring_words = l.ring_slots * GLB_BANK_WORDS;
  `BZ_CHECK(l.ring_passes.size() > 0, $sformatf("layer %0d ring load with no pass left", l.index))
  if (l.ring_passes.size() == 0) return;
  p = l.ring_passes[0];
  product = l.tile_product[p.tile];
  where = $sformatf("layer %0d pass %0d ring load at block %0d", l.index, p.seq, p.ring_blocks);
  ld.kind = LOAD_WEIGHT;
  ld.pass = p;
  ld.product = product;
  ld.tile = p.tile;
  region = l.d.glb_weight;
  block_words = p.pairs * l.block_words;
  blocks = int'(cmd.cnt1);
  start = p.ring_blocks * block_words;
  stop = start + blocks * block_words;
  `BZ_CHECK(blocks > 0 && p.ring_blocks + blocks <= p.jobs,
            $sformatf("%s takes %0d blocks of %0d", where, blocks, p.jobs - p.ring_blocks))
  `BZ_CHECK(longint'(cmd.addr) == l.product_weights(product
                ) + 32 * longint'(l.block_words) * ((p.b[0] + p.ring_blocks) * l.pairs + p.g[0]),
                $sformatf("%s address %0h", where, cmd.addr))
  `BZ_CHECK(
      int'(cmd.len0) == 32 * block_words && int'(cmd.stride1) == 32 * l.pairs * l.block_words && cmd.cnt2 == 1 && cmd.glb_offset == '0,
      {where, " shape"})
  `BZ_CHECK(
      int'(cmd.glb_addr) == int'(l.d.glb_weight.base) + (GLB_BANK_WORDS * p.slot + start) % ring_words && int'(cmd.ring_base) == int'(l.d.glb_weight.base) && int'(cmd.ring_size) == int'(l.d.glb_weight.size),
      $sformatf("%s at %0d in ring %0d+%0d, expected slot %0d word %0d", where, cmd.glb_addr,
                cmd.ring_base, cmd.ring_size, p.slot, start))
  // Contiguous blocks from an unaligned base stay one piece.
  ring_pieces++;
  if (start == 0) ring_passes_seen++;
  if (l.product_weights(product) % 32 != 0 && p.pairs == l.pairs) begin
    `BZ_CHECK(start == 0 && blocks == p.jobs, {where, " splits a run from an unaligned base"})
    ring_whole++;
  end else begin
    if (start == 0 && p.slots > 1) ring_split_passes++;
    `BZ_CHECK(p.ring_blocks + blocks == p.jobs || stop / GLB_BANK_WORDS > start / GLB_BANK_WORDS, {
              where, " ends inside its first slot"})
    `BZ_CHECK((stop - block_words) / GLB_BANK_WORDS == start / GLB_BANK_WORDS, {
              where, " runs past the first block that leaves its first slot"})
  end
  for (int k = p.slots_taken; k < ceil_div(stop, GLB_BANK_WORDS); k++) begin
    int slot = (p.slot + k) % l.ring_slots;
    `BZ_CHECK(l.slot_pass[slot] < 0, $sformatf(
              "%s into slot %0d held by pass %0d", where, slot, l.slot_pass[slot]))
    l.slot_pass[slot] = p.seq;
  end
  p.slots_taken = ceil_div(stop, GLB_BANK_WORDS);
  p.ring_blocks += blocks;
  p.ring_load = id;
  if (p.ring_blocks >= p.jobs) begin
    `BZ_CHECK(p.slots_taken == p.slots, $sformatf("%s fills %0d slots, expected %0d", where,
                                                  p.slots_taken, p.slots))
    void'(l.ring_passes.pop_front());
    l.ring_loads_left--;
  end
endtask

// Frees the slots of a pass that lie before slot k of the pass.
function automatic void release_ring_slots(SeqPass p, int upto);
  SeqLayer l = p.layer;
  if (upto < p.slots) ring_early_frees += (upto > p.slots_released) ? upto - p.slots_released : 0;
  for (int k = p.slots_released; k < upto; k++) begin
    int slot = (p.slot + k) % l.ring_slots;
    `BZ_CHECK(l.slot_pass[slot] == p.seq, $sformatf(
              "layer %0d pass %0d read from slot %0d that holds pass %0d",
              l.index,
              p.seq,
              slot,
              l.slot_pass[slot]
              ))
    l.slot_pass[slot] = -1;
  end
  if (upto > p.slots_released) p.slots_released = upto;
endfunction

// The feeder's last read of a streamed pass empties the rest of its slots.
function automatic void free_ring_pass(SeqPass p);
  release_ring_slots(p, p.slots);
endfunction

function automatic bit ring_slot_released(SeqPass p, int word);
  SeqLayer l = p.layer;
  int ring_words = l.ring_slots * GLB_BANK_WORDS;
  int offset = (word - int'(l.d.glb_weight.base) - GLB_BANK_WORDS * p.slot + ring_words)
             % ring_words;
  return offset / GLB_BANK_WORDS < p.slots_released;
endfunction

// The feeder model reads a streamed pass one block per step. A block is
// read only when the sequencer shows every slot it touches as full, and
// then every word must hold the pass's own weights from a completed load.
// The slots before the block being read are freed. Returns 1 once the last
// block has been read.
task automatic read_ring_block(SeqPass p, output bit done);
  SeqLayer l = p.layer;
  int block_words = p.pairs * l.block_words;
  int ring_words = l.ring_slots * GLB_BANK_WORDS;
  int start = ring_block * block_words;
  int stop = start + block_words;
  int base = int'(l.d.glb_weight.base);
  string where = $sformatf("layer %0d pass %0d ring read of block %0d", l.index, p.seq, ring_block);
  bit ready = 1;
  release_ring_slots(p, start / GLB_BANK_WORDS);
  ring_read_valid <= 1'b1;
  ring_read_slot  <= SLOT_INDEX_W'((p.slot + start / GLB_BANK_WORDS) % l.ring_slots);
  for (int k = start / GLB_BANK_WORDS; k <= (stop - 1) / GLB_BANK_WORDS; k++) begin
    if (!ring_full[(p.slot+k)%l.ring_slots]) ready = 0;
  end
  done = 0;
  if (!ready || !coin()) return;
  for (int w = start; w < stop; w++) begin
    int word = base + (GLB_BANK_WORDS * p.slot + w) % ring_words;
    int owner = glb_owner[word];
    `BZ_CHECK(owner >= 0 && loads[owner].pass == p && loads[owner].done, $sformatf(
              "%s finds word %0d from load %0d", where, word, owner))
  end
  ring_block++;
  done = ring_block >= p.jobs;
endtask

function automatic bit fc_loads_complete(SeqLayer l);
  bit weights = l.wstream() ? (l.ring_passes.size() == 0 && l.ring_loads_left == 0) :
      (l.block_load.num() == l.products * l.blocks * l.pairs);
  return l.param_load >= 0 && weights && l.tiles_loaded == l.tiles
      && (!l.residual() || l.resid_loaded == l.tiles);
endfunction

// FILTER
task automatic check_filter_fc(SeqPass p, bz_filter_cmd_t cmd);
  SeqLayer l = p.layer;
  string where = $sformatf("layer %0d pass %0d FC filter", l.index, p.seq);
  int product = l.tile_product[p.tile];
  `BZ_CHECK(int'(cmd.rows) == p.pairs, {where, " rows"})
  `BZ_CHECK(cmd.cfg.rows == MAX_ROWS'((1 << p.pairs) - 1), {where, " row mask"})
  `BZ_CHECK(cmd.cfg.cols == MAX_COLS'((1 << p.jobs) - 1), {where, " column mask"})
  `BZ_CHECK(int'(cmd.words) == l.block_words && int'(cmd.cfg.words) == l.block_words, {
            where, " block words"})
  `BZ_CHECK(int'(cmd.mb_lo) == p.b[0] && int'(cmd.blocks) == p.jobs,
            $sformatf("%s blocks %0d+%0d, expected %0d+%0d", where, cmd.mb_lo, cmd.blocks, p.b[0],
                      p.jobs))
  `BZ_CHECK(cmd.ring == l.wstream(), {where, " ring flag"})
  if (l.wstream()) begin
    check_filter_ring(p, cmd);
    return;
  end
  for (int j = 0; j < p.jobs; j++) begin
    `BZ_CHECK(int'(cmd.cfg.mb[j]) == p.b[j], $sformatf("%s column %0d block", where, j))
    for (int i = 0; i < p.pairs; i++) begin
      int index = p.b[j] * l.groups + p.g[i];
      int key = product * l.blocks * l.pairs + index;
      int load_id = l.block_load.exists(key) ? l.block_load[key] : -1;
      int expected = (load_id < 0) ? -1 : glb_word_of(
          loads[load_id].cmd,
          l.product_weights(
              product
          ) + 32 * longint'(l.block_words) * longint'(index),
          32 * l.block_words
      );
      int start = int'(cmd.addr) + j * int'(cmd.block_stride) + i * int'(cmd.words);
      `BZ_CHECK(start == expected, $sformatf(
                "%s block %0d row %0d at %0d, expected %0d", where, p.b[j], i, start, expected))
      `BZ_CHECK(load_id >= 0, $sformatf(
                "%s block %0d row %0d released before its load", where, p.b[j], i))
      for (int k = 0; k < l.block_words; k++) begin
        expect_owner(start + k, load_id, where);
      end
    end
  end
endtask

// Every word a streamed pass reads, taken modulo the ring, holds its own
// weights from a completed ring load.
task automatic check_filter_ring(SeqPass p, bz_filter_cmd_t cmd);
  SeqLayer l = p.layer;
  string where = $sformatf("layer %0d pass %0d ring filter", l.index, p.seq);
  int ring_words = l.ring_slots * GLB_BANK_WORDS;
  int base = int'(l.d.glb_weight.base);
  for (int j = 0; j < p.jobs; j++) begin
    `BZ_CHECK(int'(cmd.cfg.mb[j]) == p.b[j], $sformatf("%s column %0d block", where, j))
  end
  `BZ_CHECK(int'(cmd.ring_base) == base && int'(cmd.ring_slots) == l.ring_slots, {where,
                                                                                  " ring bounds"})
  `BZ_CHECK(int'(cmd.addr) == base + GLB_BANK_WORDS * p.slot,
            $sformatf("%s starts at %0d, expected slot %0d", where, cmd.addr, p.slot))
  `BZ_CHECK(int'(cmd.block_stride) == p.pairs * l.block_words, {where, " block stride"})
  // The pass's first slot must have landed. The feeder model checks the
  // words as it reads them.
  `BZ_CHECK(p.ring_load >= 0, {where, " released before its ring load was issued"})
  if (p.ring_load < 0) return;
  for (int w = 0; w < min2(GLB_BANK_WORDS, p.jobs * p.pairs * l.block_words); w++) begin
    int owner = glb_owner[base+(GLB_BANK_WORDS*p.slot+w)%ring_words];
    `BZ_CHECK(owner >= 0 && loads[owner].pass == p && loads[owner].done, $sformatf(
              "%s released with word %0d of its first slot from load %0d", where, w, owner))
  end
endtask

// IFMAP
task automatic check_ifmap_fc(SeqPass p, bz_ifmap_cmd_t cmd);
  SeqLayer l = p.layer;
  string where = $sformatf("layer %0d pass %0d FC ifmap", l.index, p.seq);
  int t = p.tile;
  int nt = l.rows_out[t];
  int product = l.tile_product[t];
  longint gk = longint'(t) * 65536;
  int load_id = l.group_load.exists(gk) ? l.group_load[gk] : -1;
  bz_col_cfg_t col;
  `BZ_CHECK(cmd.pass.mode == PE_MODE_CONV && cmd.pass.w4 == l.d.flags.w4, {where, " mode"})
  `BZ_CHECK(cmd.pass.p4 == l.d.p4 && cmd.pass.ce == l.d.ce && cmd.pass.s == 1 && cmd.pass.u == 1, {
            where, " shape"})
  `BZ_CHECK(int'(cmd.pass.f) == nt && int'(cmd.pass.npos) == nt,
            $sformatf("%s f %0d npos %0d, expected %0d", where, cmd.pass.f, cmd.pass.npos, nt))
  `BZ_CHECK(int'(cmd.pass.rows) == p.pairs && int'(cmd.pass.cols) == p.jobs, {where,
                                                                              " rows and columns"})
  `BZ_CHECK(cmd.pass.head_zero == (p.vpass == 0), {where, " head_zero"})
  `BZ_CHECK(
      int'(cmd.pass.npos_ce) == nt * l.d.ce && int'(cmd.pass.u_ce) == l.d.ce && int'(cmd.pass.s_ce) == l.d.ce && int'(cmd.pass.f_p4) == nt * l.d.p4,
      {where, " products"})
  `BZ_CHECK(cmd.interleaved, {where, " layout flag"})
  `BZ_CHECK(int'(cmd.words) == ceil_div(nt * l.d.ce, 8),
                $sformatf("%s words %0d, expected %0d", where, cmd.words, ceil_div(nt * l.d.ce, 8)))
  `BZ_CHECK(int'(cmd.pitch) == l.ipitch, {where, " pitch"})
  `BZ_CHECK(int'(cmd.g_lo) == p.g[0] && int'(cmd.g_hi) == p.g[p.pairs-1], {where, " group range"})
  for (int i = 0; i < p.pairs; i++) begin
    `BZ_CHECK(int'(cmd.rows_cfg[i].g) == p.g[i] && cmd.rows_cfg[i].r == '0, $sformatf(
              "%s row %0d pair %0d, expected %0d", where, i, cmd.rows_cfg[i].g, p.g[i]))
  end
  for (int j = 0; j < p.jobs; j++) begin
    if (j < MAX_COLS / 2) col = cmd.cols_lo[j];
    else col = cmd.cols_hi[j-MAX_COLS/2];
    `BZ_CHECK(col.e == '0 && int'(col.mb) == p.b[j] && col.dg == '0, $sformatf(
              "%s column %0d job (%0d, %0d), expected (0, %0d)", where, j, col.e, col.mb, p.b[j]))
  end

  // Every position the feeder reads for each row is where the tile's load
  // put it.
  `BZ_CHECK(load_id >= 0, {where, " before its tile was loaded"})
  if (load_id >= 0) begin
    for (int n = 0; n < nt; n++) begin
      int position = int'(cmd.base) + n * int'(cmd.pitch);
      int expected = glb_word_of(
          loads[load_id].cmd,
          l.ifmap_addr + longint'(product) * l.if_mat_stride
              + longint'(l.e0[t] + n) * longint'(l.d.if_batch_stride),
          4 * l.c4
      );
      `BZ_CHECK(position == expected, $sformatf(
                "%s position %0d at %0d, expected %0d", where, n, position, expected))
      for (int i = 0; i < p.pairs; i++) begin
        expect_owner(position + (p.g[i] * l.d.ce) / 8, load_id, where);
      end
    end
  end

  for (int i = 0; i < p.pairs; i++) begin
    for (int j = 0; j < p.jobs; j++) begin
      longint key = (tile_key(l, t) * 65536 + longint'(p.g[i])) * 65536 + longint'(p.b[j]);
      `BZ_CHECK(!covered.exists(key), {where, " pair and job covered twice"})
      covered[key] = 1;
    end
  end
endtask

// PPU
// Column j holds block b_a + j, so the pass covers groups b_a p4 up to
// (b_a + jobs) p4 - 1, and writes output words of those groups below M4.
task automatic check_ppu_fc(SeqPass p, bz_ppu_cmd_t cmd);
  SeqLayer l = p.layer;
  bz_ppu_pass_t pc = cmd.pass;
  string where = $sformatf("layer %0d pass %0d FC ppu", l.index, p.seq);
  int t = p.tile;
  int nt = l.rows_out[t];
  int product = l.tile_product[t];
  longint key = tile_key(l, t);
  int group_first = p.b[0] * l.d.p4;
  int group_end = min2(l.m4, (p.b[p.jobs-1] + 1) * l.d.p4);
  `BZ_CHECK(cmd.kind == PPU_PASS && cmd.pool == '0, {where, " kind"})
  `BZ_CHECK(int'(pc.cols) == p.jobs && pc.p4 == l.d.p4 && int'(pc.f) == nt, {where, " shape"})
  `BZ_CHECK(int'(pc.rows) == 1 && pc.e_first == '0 && int'(pc.row_pitch) == l.opitch, {
            where, " positions"})
  `BZ_CHECK(int'(pc.group_first) == group_first, {where, " first group"})
  `BZ_CHECK(
      pc.m == l.d.m && pc.clamp_lo == l.d.clamp_lo && pc.clamp_hi == l.d.clamp_hi && pc.residual == l.d.flags.residual,
      {where, " element parameters"})
  `BZ_CHECK(l.param_load >= 0, {where, " before the parameter load"})
  for (int group = group_first; group < group_end; group++) begin
    int param_word = (int'(pc.param_base) + group) % (1 << GLB_ADDR_W);
    if (l.param_load >= 0) begin
      int expected = glb_word_of(loads[l.param_load].cmd, l.param_addr + 32 * group, 32);
      `BZ_CHECK(param_word == expected, $sformatf("%s parameters of group %0d at %0d, expected %0d",
                                                  where, group, param_word, expected))
      expect_owner(param_word, l.param_load, where);
    end
  end
  for (int n = 0; n < nt; n++) begin
    for (int w = group_first / 8; w * 8 < group_end; w++) begin
      int word = (int'(pc.out_addr) + n * int'(pc.row_pitch) + w - group_first / 8)
               % (1 << GLB_ADDR_W);
      `BZ_CHECK(in_region(l.d.glb_out, word), $sformatf(
                "%s writes word %0d outside the output", where, word))
      if (word < 0 || word >= GLB_WORDS) continue;
      `BZ_CHECK(out_owner[word] < 0 || out_owner[word] == key, $sformatf(
                "%s overwrites word %0d before its store", where, word))
      out_owner[word] = key;
      glb_owner[word] = -1;
      out_row[row_key(l, t, w, n)] = word;
      if (l.residual()) begin
        int load_id = l.resid_load.exists(t) ? l.resid_load[t] : -1;
        `BZ_CHECK(load_id >= 0, {where, " before the residual load of its tile"})
        if (load_id >= 0) begin
          int res_word = (word + int'(pc.res_offset)) % (1 << GLB_ADDR_W);
          int expected = glb_word_of(
              loads[load_id].cmd,
              l.resid_addr + longint'(product) * l.out_mat_stride
                  + longint'(l.e0[t] + n) * longint'(l.d.out_batch_stride) + 32 * w,
              min2(
                  32, 4 * l.m4 - 32 * w)
          );
          `BZ_CHECK(res_word == expected,
                    $sformatf("%s residual of position %0d word %0d at %0d, expected %0d", where,
                              n, w, res_word, expected))
          expect_owner(res_word, load_id, where);
        end
      end
    end
  end
endtask

// STORE
task automatic check_store_fc(SeqLayer l, int t, bz_dma_cmd_t cmd);
  string where = $sformatf("layer %0d tile %0d FC store", l.index, t);
  longint key = tile_key(l, t);
  int product = l.tile_product[t];
  `BZ_CHECK(
      longint'(cmd.addr) == l.out_addr + longint'(product) * l.out_mat_stride + longint'(l.e0[t]) * longint'(l.d.out_batch_stride),
      {where, " address"})
  `BZ_CHECK(
      cmd.len0 == DMA_LEN_W'(4 * l.m4) && int'(cmd.cnt1) == l.rows_out[t] && cmd.stride1 == l.d.out_batch_stride && cmd.cnt2 == 1 && cmd.cnt3 == 1,
      {where, " shape"})
  `BZ_CHECK(cmd.glb_offset == '0 && !cmd.pack1, {where, " GLB layout"})
  for (int n = 0; n < l.rows_out[t]; n++) begin
    for (int w = 0; w < l.opitch; w++) begin
      int word = int'(cmd.glb_addr) + n * row_words(cmd) + w;
      longint rk = row_key(l, t, w, n);
      `BZ_CHECK(
          out_row.exists(rk) && out_row[rk] == word, $sformatf(
          "%s position %0d word %0d read at %0d but not written there by the PPU", where, n, w, word
          ))
      out_row.delete(rk);
      if (word >= 0 && word < GLB_WORDS) begin
        `BZ_CHECK(out_owner[word] == key, {where, " reads a word of another tile"})
      end
    end
  end
endtask

`endif
