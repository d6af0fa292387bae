// Fully connected and batched matrix multiply tests of the top-level testbench.
class bz_tb_top_fc extends bz_tb_top_base;

  localparam int FC_BENDS = 5;
  localparam int UNUSED_STRIDE = 32'h0bad_0100;  // FC ignores row and group strides

  // FC LAYER BUILDER
  // Maps an FC layer of shape.batch products with the model's mapper, then
  // applies a bend or a preset folding, writes the products' tensors at
  // their own matrix strides and fills the output area with the same random
  // bytes in both images. Products share one weight matrix when asked. A
  // given ifmap address, with its position stride, reads an earlier layer's
  // output of one product.
  function bz_tb_layer make_fc(string name, shape_t shape, int unsigned flags, int bend,
                               fc_fold_t preset = '{default: 0}, int glb_start = 0,
                               bit shared_weights = 1'b0, bit legal = 1'b1, int unsigned clamp = 0,
                               longint unsigned given_ifmap = 0, int given_batch_stride = 0);
    bz_tb_layer layer;
    desc_t desc;
    desc_t mapped;
    fc_passes_t passes;
    int c4, m4, p4, ce, status, if_batch, out_batch;
    longint unsigned if_mat, out_mat, weight_mat, matrix_bytes;
    longint unsigned ifmap_addr, weight_addr, param_addr, resid_addr, out_addr, out_bytes;
    bit nibbles;

    if (shape.w4) flags |= FLAG_W4;
    if (shape.residual) flags |= FLAG_RESIDUAL;
    nibbles = (flags & FLAG_W4) != 0;
    layer = new();
    layer.name = name;
    c4 = ceil_div(shape.c, 4);
    m4 = ceil_div(shape.m, 4);

    // Position and product strides, sometimes with gaps
    if_batch = 4 * c4 + (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
    if (given_ifmap != 0) if_batch = given_batch_stride;
    out_batch = 4 * m4 + (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
    if_mat = longint'(shape.n * if_batch + (dense ? 0 : 32 * $urandom_range(0, 2)));
    out_mat = longint'(shape.n * out_batch + (dense ? 0 : 32 * $urandom_range(0, 1)));

    foreach (desc[i]) desc[i] = 0;
    desc[W_OPCODE] = OP_FC | flags | (shape.wstream ? FLAG_WSTREAM : 0);
    desc[W_CHANNELS] = {16'(shape.m), 16'(shape.c)};
    desc[W_IMAGE] = {16'd1, 16'd1};
    desc[W_OUTPUT] = {16'd1, 16'd1};
    desc[W_KERNEL] = {5'h00, 3'd1, 4'd1, 4'd1, 16'(shape.n)};
    desc[W_TILE] = {16'(preset.tile_w != 0 ? preset.tile_w : shape.tile_w), 16'd0};
    desc[W_CLAMP] = clamp != 0 ? clamp : $urandom_range(0, 3) == 0 ? CLAMP_RELU : CLAMP_NONE;
    desc[W_CLAMP] = with_field(desc[W_CLAMP], 16, 12, shape.batch - 1);
    desc[W_IF_BATCH_STRIDE] = if_batch;
    desc[W_OUT_BATCH_STRIDE] = out_batch;
    desc[W_IF_MAT_STRIDE] = if_mat[31:0];
    desc[W_OUT_MAT_STRIDE] = out_mat[31:0];
    if (!dense && $urandom_range(0, 1) == 0) begin
      desc[W_IF_ROW_STRIDE] = UNUSED_STRIDE;
      desc[W_IF_GROUP_STRIDE] = UNUSED_STRIDE + 32'h40;
      desc[W_OUT_ROW_STRIDE] = UNUSED_STRIDE + 32'h80;
      desc[W_OUT_GROUP_STRIDE] = UNUSED_STRIDE + 32'hc0;
    end
    status = bz_model_map_desc(desc);
    `BZ_CHECK(status == 0, $sformatf("%s: the mapper finds no folding", name))
    `BZ_CHECK(field(desc[W_OPCODE], 0, 8) == OP_FC, $sformatf(
              "%s: the mapper returns opcode %0d", name, field(desc[W_OPCODE], 0, 8)))
    mapped = desc;

    // Folding
    if (preset.p4 != 0 || preset.ce != 0 || preset.rows != 0 || preset.cols != 0 ||
        preset.tile_w != 0 || preset.slots != 0) begin
      apply_fc_fold(desc, preset, glb_start);
    end else if (bend != 0) begin
      if (!bend_fc(desc, bend) || bz_model_check_desc(desc) != 0) begin
        $display("%s: FC bend %0d not possible or refused, mapper folding kept", name, bend);
        desc = mapped;
      end
    end else if (glb_start != 0) begin
      passes = fc_passes_of(desc);
      if (!place_fc_regions(
              desc, glb_banks, glb_start, passes.slots
          ) || bz_model_check_desc(
              desc
          ) != 0)
        desc = mapped;
    end

    // Tensor addresses
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    passes = fc_passes_of(desc);
    matrix_bytes = longint'(32 * passes.block_words * passes.blocks * passes.pairs);
    weight_mat = shared_weights ? 0 : matrix_bytes + (dense ? 0 : 4 * $urandom_range(0, 8));
    desc[W_WEIGHT_MAT_STRIDE] = weight_mat[31:0];
    out_bytes = longint'(shape.batch - 1) * out_mat + longint'(shape.n * out_batch);
    ifmap_addr = given_ifmap != 0 ? given_ifmap :
        allocate(longint'(shape.batch - 1) * if_mat + longint'(shape.n * if_batch));
    layer.weight_bytes = longint'(shape.batch - 1) * weight_mat + matrix_bytes;
    weight_addr = allocate(layer.weight_bytes);
    param_addr = allocate(longint'(32 * m4));
    resid_addr = (flags & FLAG_RESIDUAL) != 0 ? allocate(out_bytes) : 0;
    out_addr = allocate(out_bytes);
    desc[W_IFMAP_ADDR] = ifmap_addr[31:0];
    desc[W_WEIGHT_ADDR] = weight_addr[31:0];
    desc[W_PARAM_ADDR] = param_addr[31:0];
    desc[W_RESID_ADDR] = resid_addr[31:0];
    desc[W_OUT_ADDR] = out_addr[31:0];
    desc[W_ADDR_HI] = {resid_addr[39:32], param_addr[39:32], weight_addr[39:32], ifmap_addr[39:32]};
    desc[W_OUT_ADDR_HI] = {24'h0, out_addr[39:32]};
    status = bz_model_check_desc(desc);
    if (legal)
      `BZ_CHECK(status == 0, $sformatf("%s: descriptor illegal (detail %0d)", name, status))

    // Ifmap runs of 4 C4 bytes, zero from channel C up, random bytes between them
    if (given_ifmap == 0) begin
      for (
          longint unsigned addr = ifmap_addr;
          addr < ifmap_addr + longint'(shape.batch - 1) * if_mat + longint'(shape.n * if_batch);
          addr++
      )
      put_byte(addr, int'($urandom));
      for (int b = 0; b < shape.batch; b++)
      for (int n = 0; n < shape.n; n++)
      for (int k = 0; k < 4 * c4; k++) begin
        longint unsigned addr;
        addr = ifmap_addr + longint'(b) * if_mat + longint'(n * if_batch + k);
        if (unit_fill) put_byte(addr, k < unit_channels(shape.c, b, n) ? 1 : 0);
        else if (k >= shape.c) put_byte(addr, 0);
      end
    end

    // Weights, the CONV blocks with R = S = 1 for each product
    for (int b = 0; b < (shared_weights ? 1 : shape.batch); b++)
    put_weights(shape, weight_addr + longint'(b) * weight_mat, p4, ce, passes.block_words, nibbles);

    // Parameters; the shift keeps typical sums inside the INT8 range
    if (unit_fill) put_unit_parameters(param_addr, m4);
    else
      for (int m = 0; m < 4 * m4; m++) begin
        int shift;
        shift = 20 + $clog2(shape.c) / 2 + $urandom_range(0, 2) - (nibbles ? 4 : 0);
        put_word(param_addr + longint'(8 * m), $urandom_range(0, 8191) - 4096);
        put_word(param_addr + longint'(8 * m + 4), {
                 8'h00, 8'(shift), 16'($urandom_range(8192, 65535))});
      end

    if (resid_addr != 0)
      for (longint unsigned addr = resid_addr; addr < resid_addr + out_bytes; addr++)
      put_byte(addr, int'($urandom));

    // Output area and its surroundings
    layer.span_low  = out_addr - longint'(GUARD_BYTES);
    layer.span_high = out_addr + out_bytes + longint'(GUARD_BYTES);
    for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++)
    put_byte(addr, int'($urandom));

    layer.desc = desc;
    layer.fc = 1'b1;
    layer.out_addr = out_addr;
    layer.out_mat_stride = out_mat;
    layer.out_row_stride = out_batch;
    layer.out_group_stride = out_batch;
    layer.m4 = m4;
    layer.e = shape.batch;
    layer.f = shape.n;
    layer.has_output = legal;
    layer.weight_addr = weight_addr;
    return layer;
  endfunction

  // Sets the non-zero fields of a preset folding and places the regions at
  // their minimum sizes, the weights as a ring of preset.slots banks when
  // that is not zero.
  function void apply_fc_fold(inout desc_t desc, input fc_fold_t preset, input int glb_start);
    if (preset.p4 != 0) desc[W_FOLD] = with_field(desc[W_FOLD], 0, 3, preset.p4);
    if (preset.ce != 0) desc[W_FOLD] = with_field(desc[W_FOLD], 4, 4, preset.ce);
    if (preset.rows != 0) desc[W_FOLD] = with_field(desc[W_FOLD], 8, 5, preset.rows);
    if (preset.cols != 0) desc[W_FOLD] = with_field(desc[W_FOLD], 16, 5, preset.cols);
    if (preset.tile_w != 0) desc[W_TILE] = with_field(desc[W_TILE], 16, 16, preset.tile_w);
    `BZ_CHECK(place_fc_regions(desc, glb_banks, glb_start, preset.slots), $sformatf(
              "FC regions of the preset folding do not fit from word %0d", glb_start))
  endfunction

  // Folding changes that the mapper does not choose for small layers:
  //   1: at least two vertical passes
  //   2: at least two horizontal passes
  //   3: at least two width tiles
  //   4: streamed weights in a ring of the largest pass plus one slot, at
  //      least three, with several passes and width tiles where the shape
  //      allows
  function bit bend_fc(inout desc_t desc, input int mode);
    int c4, m4, n, p4, ce, rows, cols, tile_w, slots;
    fc_passes_t passes;
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    n = int'(field(desc[W_KERNEL], 0, 16));
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    rows = int'(field(desc[W_FOLD], 8, 5));
    cols = int'(field(desc[W_FOLD], 16, 5));
    tile_w = int'(field(desc[W_TILE], 16, 16));
    slots = 0;
    case (mode)
      1: begin
        if (c4 < 2) return 1'b0;
        ce   = 1;
        rows = min_int(array_rows, ceil_div(c4, 2));
      end
      2: begin
        // A pass must end on a whole output word (cols p4 a multiple of 8)
        if (m4 <= 8) return 1'b0;
        p4   = 1;
        cols = 8;
      end
      3: begin
        if (n < 2) return 1'b0;
        if (ceil_div(n, tile_w) == 1) tile_w = n >= 3 ? ceil_div(n, 3) : 1;
      end
      4: begin
        if (c4 / ce >= 2) rows = ceil_div(c4 / ce, 2);
        if (n >= 2 && ceil_div(n, tile_w) == 1) tile_w = ceil_div(n, 2);
        slots = 3;
      end
      default: ;
    endcase
    desc[W_FOLD] = with_field(desc[W_FOLD], 0, 3, p4);
    desc[W_FOLD] = with_field(desc[W_FOLD], 4, 4, ce);
    desc[W_FOLD] = with_field(desc[W_FOLD], 8, 5, rows);
    desc[W_FOLD] = with_field(desc[W_FOLD], 16, 5, cols);
    desc[W_TILE] = with_field(desc[W_TILE], 16, 16, tile_w);
    // A ring keeps its size when the bent pass still fits it
    passes = fc_passes_of(desc);
    if (mode == 4 || passes.slots > 0) begin
      slots = ceil_div(passes.pass_words, BANK_WORDS) + 1;
      if (slots < 3) slots = 3;
      if (passes.slots > slots) slots = passes.slots;
    end
    return place_fc_regions(desc, glb_banks, 0, slots);
  endfunction

  // RAW SUMS
  // Recomputes the sums of a small FC layer from the AXI memory with the
  // layouts of the specification and compares them with the model's sums of
  // the layer it ran last, so a layout that the testbench and the model read
  // differently is caught before the block runs.
  localparam longint unsigned SUM_CHECK_MACS = 64'd1 << 20;

  function int signed_byte(byte unsigned value);
    return value >= 128 ? int'(value) - 256 : int'(value);
  endfunction

  function int weight_of(input desc_t desc, int product, int m, int c);
    longint unsigned base, block;
    int p4, ce, pairs, block_words, group, byte_index, value;
    bit nibbles;
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    pairs = pairs_of(desc);
    block_words = weight_block_words(desc);
    nibbles = (desc[W_OPCODE] & FLAG_W4) != 0;
    base = {field(desc[W_ADDR_HI], 8, 8), desc[W_WEIGHT_ADDR]};
    base += longint'(product) * longint'(desc[W_WEIGHT_MAT_STRIDE]);
    group = c / 4;
    block = base + longint'(32 * block_words * ((m / (4 * p4)) * pairs + group / ce));
    if (nibbles) begin
      byte_index = ((((m % (4 * p4)) / 4) * ce + group % ce) * 2 + (c % 4) / 2) * 4 + m % 4;
      value = int'(store.read_byte(block + longint'(byte_index)));
      value = c % 2 == 0 ? value & 15 : value >> 4;
      return value >= 8 ? value - 16 : value;
    end
    byte_index = ((((m % (4 * p4)) / 4) * ce + group % ce) * 4 + c % 4) * 4 + m % 4;
    return signed_byte(store.read_byte(block + longint'(byte_index)));
  endfunction

  function void check_fc_sums(bz_tb_layer layer);
    desc_t desc;
    longint unsigned ifmap;
    int c, m, n, batch, mismatches;
    desc = layer.desc;
    c = int'(field(desc[W_CHANNELS], 0, 16));
    m = int'(field(desc[W_CHANNELS], 16, 16));
    n = int'(field(desc[W_KERNEL], 0, 16));
    batch = int'(field(desc[W_CLAMP], 16, 12)) + 1;
    if (longint'(c) * longint'(m) * longint'(n) * longint'(batch) > SUM_CHECK_MACS) return;
    ifmap = {field(desc[W_ADDR_HI], 0, 8), desc[W_IFMAP_ADDR]};
    mismatches = 0;
    for (int b = 0; b < batch; b++)
    for (int position = 0; position < n; position++) begin
      longint unsigned row;
      int inputs[];
      row = ifmap + longint'(b) * longint'(desc[W_IF_MAT_STRIDE]) +
          longint'(position) * longint'(desc[W_IF_BATCH_STRIDE]);
      inputs = new[c];
      foreach (inputs[k]) inputs[k] = signed_byte(store.read_byte(row + longint'(k)));
      for (int channel = 0; channel < m; channel++) begin
        int sum;
        int expected;
        sum = 0;
        for (int k = 0; k < c; k++) sum += inputs[k] * weight_of(desc, b, channel, k);
        expected = bz_model_acc(b * n + position, channel, 0, 0);
        if (sum != expected && mismatches++ < MAX_REPORTED)
          $display(
              "FAIL %s: product %0d position %0d channel %0d sums to %0d, model %0d",
              layer.name,
              b,
              position,
              channel,
              sum,
              expected
          );
      end
    end
    `BZ_CHECK(mismatches == 0, $sformatf(
              "%s: %0d raw sums differ from the model", layer.name, mismatches))
  endfunction

  // Writes the layer into the ring, which runs the model on it, and checks
  // the model's sums of a small layer.
  task ring_put_fc(bz_tb_layer layer);
    ring_put(layer);
    if (layer.has_output) check_fc_sums(layer);
  endtask

  function shape_t fc_shape(int c, int m, int n, int batch);
    shape_t shape;
    shape = blank_shape(OP_FC);
    shape.c = c;
    shape.m = m;
    shape.r = 1;
    shape.s = 1;
    shape.h = 1;
    shape.w = 1;
    shape.n = n;
    shape.batch = batch;
    return shape;
  endfunction

  function void show_fc(bz_tb_layer layer, shape_t shape);
    fc_passes_t passes;
    string modes;
    string ring;
    passes = fc_passes_of(layer.desc);
    modes  = "";
    ring   = "";
    if ((layer.desc[W_OPCODE] & FLAG_W4) != 0) modes = {modes, ", W4"};
    if ((layer.desc[W_OPCODE] & FLAG_RESIDUAL) != 0) modes = {modes, ", residual"};
    if (passes.slots != 0)
      ring = $sformatf(
          ", WSTREAM ring of %0d slots, largest pass %0d words", passes.slots, passes.pass_words
      );
    $display(
        "%s: FC C %0d M %0d N %0d B %0d%s, p4 %0d ce %0d rows %0d cols %0d tile_w %0d, passes %0d x %0d x %0d width tiles%s",
        layer.name, shape.c, shape.m, shape.n, shape.batch, modes, field(layer.desc[W_FOLD], 0, 3),
        field(layer.desc[W_FOLD], 4, 4), field(layer.desc[W_FOLD], 8, 5), field(layer.desc[W_FOLD],
                                                                                16, 5), field(
        layer.desc[W_TILE], 16, 16), passes.vertical, passes.horizontal, passes.width_tiles, ring);
  endfunction

  function void count_fc(inout fc_cover_t hits, input bz_tb_layer layer, input shape_t shape);
    fc_passes_t passes;
    passes = fc_passes_of(layer.desc);
    hits.layers++;
    hits.vertical += int'(passes.vertical > 1);
    hits.horizontal += int'(passes.horizontal > 1);
    hits.width_tiles += int'(passes.width_tiles > 1);
    hits.streamed += int'(passes.slots > 0);
    hits.batched += int'(shape.batch > 1);
    hits.nibbles += int'((layer.desc[W_OPCODE] & FLAG_W4) != 0);
    hits.odd_channels += int'(shape.c % 4 != 0 || shape.m % 4 != 0);
  endfunction

  // TOP_FC_SHAPES
  // The model's FC shapes in batches of one to four under random traffic.
  // Every fifth keeps the mapper's folding and the others are bent. Shapes
  // marked wstream or with a tile_w keep those before the bend.
  task test_fc_shapes();
    shape_t shapes[$];
    fc_cover_t hits;
    int index;
    hits = '{default: 0};
    read_cases("dv/tests/cases/fc_shapes.json", OP_FC, shapes);
    ring_program(3);
    index = 0;
    while (index < shapes.size()) begin
      int batch;
      batch = $urandom_range(1, 4);
      store.set_traffic($urandom_range(1, 60), $urandom_range(1, 60), $urandom_range(0, 25),
                        $urandom_range(0, 25), 1'($urandom_range(0, 1)));
      for (int k = 0; k < batch && index < shapes.size(); k++) begin
        bz_tb_layer layer;
        bit last;
        last = k == batch - 1 || index == shapes.size() - 1;
        layer = make_fc(
            $sformatf(
                "fc_shapes %0d", index
            ),
            shapes[index],
            last ? FLAG_IRQ : 0,
            index % FC_BENDS,
            '{default: 0},
            0,
            index % 2 == 1
        );
        show_fc(layer, shapes[index]);
        count_fc(hits, layer, shapes[index]);
        ring_put_fc(layer);
        index++;
      end
      run_queued(watchdog_cycles, "fc_shapes");
      expect_irq(32'h1 << IRQ_DONE, "fc_shapes batch");
    end
    show_fc_cover("fc_shapes", hits);
    `BZ_CHECK(
        hits.vertical > 0 && hits.horizontal > 0 && hits.width_tiles > 0 && hits.streamed > 0 && hits.batched > 0 && hits.nibbles > 0 && hits.odd_channels > 0,
        "a folding cover point of top_fc_shapes was not hit")
  endtask

  function void show_fc_cover(string what, fc_cover_t hits);
    $display(
        "%s cover: %0d layers, %0d with several vertical passes, %0d several horizontal, %0d several width tiles, %0d streamed, %0d batched, %0d 4-bit, %0d odd channel counts",
        what, hits.layers, hits.vertical, hits.horizontal, hits.width_tiles, hits.streamed,
        hits.batched, hits.nibbles, hits.odd_channels);
  endfunction

  // Outputs moved by each bound of the clamp, from the model's sums of the
  // layer it ran last and its requantization without the clamp. A layer
  // whose clamp bounds no output, or leaves one bound unused, fails.
  function void check_clamps(bz_tb_layer layer);
    desc_t desc;
    longint unsigned params;
    int m, n, batch, low, high, below, above;
    desc = layer.desc;
    m = int'(field(desc[W_CHANNELS], 16, 16));
    n = int'(field(desc[W_KERNEL], 0, 16));
    batch = int'(field(desc[W_CLAMP], 16, 12)) + 1;
    low = int'(signed'(8'(field(desc[W_CLAMP], 0, 8))));
    high = int'(signed'(8'(field(desc[W_CLAMP], 8, 8))));
    params = {field(desc[W_ADDR_HI], 16, 8), desc[W_PARAM_ADDR]};
    `BZ_CHECK((desc[W_OPCODE] & FLAG_RESIDUAL) == 0, $sformatf(
              "%s: the clamp count leaves out the residual add", layer.name))
    below = 0;
    above = 0;
    for (int b = 0; b < batch; b++)
    for (int position = 0; position < n; position++)
    for (int channel = 0; channel < m; channel++) begin
      longint unsigned record;
      int bias;
      int mult;
      int shift;
      int value;
      record = params + longint'(8 * channel);
      bias   = int'(store.read_word(record));
      mult   = int'(store.read_word(record + 4) & 32'hffff);
      shift  = int'(store.read_byte(record + 6));
      value  = bz_model_requant(bz_model_acc(b * n + position, channel, 0, 0), bias, mult, shift);
      if (value < low) below++;
      if (value > high) above++;
    end
    $display("%s: clamp %0d to %0d moves %0d outputs up and %0d down of %0d", layer.name, low,
             high, below, above, batch * n * m);
    `BZ_CHECK(below > 0 && above > 0, $sformatf(
              "%s: clamp %0d to %0d moves %0d outputs up and %0d down, expected some of each",
              layer.name,
              low,
              high,
              below,
              above
              ))
  endfunction

  // Runs a list of FC layers as one batch and checks them.
  task run_fc_list(string what, bz_tb_layer layers[$], shape_t shapes[$], bit clamped = 1'b0);
    foreach (layers[i]) begin
      show_fc(layers[i], shapes[i]);
      ring_put_fc(layers[i]);
      if (clamped) check_clamps(layers[i]);
    end
    run_queued(watchdog_cycles, what);
    expect_irq(32'h1 << IRQ_DONE, what);
  endtask

  // TOP_FC_DIRECTED
  // Batch 1, channel counts that are not multiples of four, 4-bit weights,
  // and batched products with their own strides and weights, first small,
  // then at the sizes of the model's directed case file.
  task test_fc_directed();
    bz_tb_layer layers[$];
    shape_t shapes[$];
    shape_t shape;

    ring_program(3);
    store.set_traffic(30, 40, 10, 10, 1'b1);

    // Single positions
    shapes.push_back(fc_shape(200, 100, 1, 1));
    shapes.push_back(fc_shape(1024, 64, 1, 1));
    shapes.push_back(fc_shape(3, 1, 1, 1));
    foreach (shapes[i]) layers.push_back(make_fc($sformatf("fc batch1 %0d", i), shapes[i], 0, 0));
    layers[$].desc[W_OPCODE] |= FLAG_IRQ;
    run_fc_list("fc batch1", layers, shapes);
    foreach (layers[i])
      `BZ_CHECK(fc_passes_of(layers[i].desc).width_tiles == 1, $sformatf(
                "%s: a single position in several width tiles", layers[i].name))

    // Odd channel counts, the last one bent to several vertical and width passes
    layers.delete();
    shapes.delete();
    shapes.push_back(fc_shape(37, 53, 6, 1));
    shapes.push_back(fc_shape(5, 7, 9, 1));
    shapes.push_back(fc_shape(70, 35, 11, 1));
    layers.push_back(make_fc("fc odd 0", shapes[0], 0, 0));
    layers.push_back(make_fc("fc odd 1", shapes[1], 0, 3));
    layers.push_back(make_fc("fc odd 2", shapes[2], FLAG_IRQ, 1));
    run_fc_list("fc odd", layers, shapes);

    // 4-bit weights
    layers.delete();
    shapes.delete();
    shapes.push_back(fc_shape(96, 40, 9, 1));
    shapes.push_back(fc_shape(61, 30, 4, 3));
    foreach (shapes[i]) shapes[i].w4 = 1'b1;
    layers.push_back(make_fc("fc w4 0", shapes[0], 0, 0));
    layers.push_back(make_fc("fc w4 1", shapes[1], FLAG_IRQ, 0));
    run_fc_list("fc w4", layers, shapes);

    // Batched products with gaps between positions and products, one set
    // with its own weights and residual, one sharing its weights
    layers.delete();
    shapes.delete();
    shape = fc_shape(64, 48, 5, 6);
    shape.residual = 1'b1;
    shapes.push_back(shape);
    shapes.push_back(fc_shape(40, 24, 3, 5));
    layers.push_back(make_fc("fc batched 0", shapes[0], 0, 0, '{default: 0}, 0, 1'b0));
    layers.push_back(make_fc("fc batched 1", shapes[1], FLAG_IRQ, 0, '{default: 0}, 0, 1'b1));
    foreach (layers[i])
      `BZ_CHECK(
          layers[i].desc[W_IF_MAT_STRIDE] != 0 && (i == 1 ||
                layers[i].desc[W_WEIGHT_MAT_STRIDE] != 0),
          $sformatf("%s: a matrix stride is zero", layers[i].name))
    run_fc_list("fc batched", layers, shapes);

    // The model's directed layers at size, apart from the target and wide
    // layers that have tests of their own
    layers.delete();
    read_shapes("dv/tests/cases/fc_directed.json", OP_FC, shapes);
    `BZ_CHECK(shapes.size() > 0, "no shapes in fc_directed.json")
    shapes = shapes.find(x) with (x.n < 256 && !(x.c == 1024 && x.m == 1024));
    foreach (shapes[i])
      layers.push_back(
          make_fc(
          $sformatf("fc model case %0d", i), shapes[i], i == shapes.size() - 1 ? FLAG_IRQ : 0, 0));
    run_fc_list("fc model cases", layers, shapes);
  endtask

  // TOP_FC_WIDE
  // 1024 to 1024 at batch 256. The weights are four times the buffer, so
  // they must stream, and the psums of 256 positions need width tiles.
  task test_fc_wide();
    bz_tb_layer layers[$];
    shape_t shapes[$];
    fc_passes_t passes;

    dense = 1'b1;
    ring_program(1);
    store.set_traffic(20, 20, 5, 5, 1'b1);
    shapes.push_back(fc_shape(1024, 1024, 256, 1));
    layers.push_back(make_fc("fc wide", shapes[0], FLAG_IRQ, 0));
    passes = fc_passes_of(layers[0].desc);
    `BZ_CHECK(passes.slots >= 3 && passes.width_tiles > 1,
              $sformatf("fc wide: the mapper gives %0d ring slots and %0d width tiles",
                        passes.slots, passes.width_tiles))
    run_fc_list("fc wide", layers, shapes);
  endtask

  // TOP_FC_RING
  // Design review case D1 on a three-slot ring. Blocks of 4 words
  // (p4 1, ce 8), 16 columns and 8 rows make a pass of 512 words, the
  // largest that three slots accept. Its two vertical passes and two width
  // tiles wrap the ring. With 9 rows the pass needs four slots and the
  // layer check must refuse it.
  task test_fc_ring();
    bz_tb_layer largest;
    bz_tb_layer refused;
    bz_tb_layer after;
    shape_t shape;
    fc_passes_t passes;
    bit halted;
    int detail;

    ring_program(2);
    store.set_traffic(40, 40, 10, 10, 1'b1);
    shape   = fc_shape(512, 64, 8, 1);
    largest = make_fc("fc ring largest", shape, 0, 0, '{1, 8, 8, 16, 4, 3});
    passes  = fc_passes_of(largest.desc);
    `BZ_CHECK(passes.pass_words == 2 * BANK_WORDS && passes.slots == 3 && passes.vertical == 2,
              $sformatf("fc ring largest: pass of %0d words on %0d slots, %0d vertical passes",
                        passes.pass_words, passes.slots, passes.vertical))
    refused = make_fc("fc ring refused", shape, 0, 0, '{1, 8, 9, 16, 4, 3}, 0, 1'b0, 1'b0);
    detail  = bz_model_check_desc(refused.desc);
    `BZ_CHECK(detail == 7,
              $sformatf("fc ring refused: model reports detail %0d, expected 7 REGION", detail))
    after = make_fc("fc ring after", fc_shape(64, 32, 5, 2), FLAG_IRQ, 4);
    show_fc(largest, shape);
    show_fc(refused, shape);

    ring_put_fc(largest);
    ring_put_fc(refused);
    ring_put_fc(after);
    doorbell();

    wait_head((refused.slot + 1) % ring_slots(), watchdog_cycles, halted);
    repeat (4) @(posedge vif.clk);
    reg_expect(REG_RING_HEAD, (refused.slot + 1) % ring_slots(), "fc ring refused head");
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "fc ring refused STATUS");
    reg_expect(REG_ERR_INFO, {14'h0, 2'b00, 8'(detail), 8'h01}, "fc ring refused ERR_INFO");
    reg_expect(REG_ERR_INDEX, refused.slot, "fc ring refused ERR_INDEX");
    check_completed((refused.slot + 1) % ring_slots());
    expect_irq(32'h1 << IRQ_ERROR, "fc ring refused");
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));

    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "fc ring: engine halted after RESUME")
    expect_irq(32'h1 << IRQ_DONE, "fc ring after");
    check_queued();
    check_counters("fc ring", 1'b1);
  endtask

  // TOP_FC_B2B
  // A convolution, a streamed FC layer whose ring covers the convolution's
  // output region, and a convolution whose regions cover the ring, without
  // barriers.
  task test_fc_b2b();
    bz_tb_layer first;
    bz_tb_layer streamed;
    bz_tb_layer third;
    shape_t shape;
    bit halted;
    int ring_base;
    int ring_size;
    int out_bank;

    ring_program(2);
    store.set_traffic(30, 60, 10, 10, 1'b1);
    first = make_conv("fc b2b conv", conv_shape(16, 24, 12, 12, 3, 1, 1), 0, 0);
    out_bank = region_base(first.desc, RG_OUT) / BANK_WORDS * BANK_WORDS;
    shape = fc_shape(256, 96, 12, 2);
    streamed = make_fc("fc b2b streamed", shape, 0, 0, '{1, 8, 4, 8, 6, 3}, out_bank);
    ring_base = region_base(streamed.desc, RG_WEIGHT);
    ring_size = region_size(streamed.desc, RG_WEIGHT);
    show_fc(streamed, shape);
    `BZ_CHECK(regions_overlap(streamed.desc, region_base(first.desc, RG_OUT), region_size(
                              first.desc, RG_OUT)) && (streamed.desc[W_OPCODE] & FLAG_WSTREAM) != 0,
                  "fc b2b: the ring misses the convolution's output region")
    third = make_conv("fc b2b conv after", conv_shape(12, 16, 10, 11, 3, 1, 1), FLAG_IRQ, 0, 0, 0,
                      0, ring_base);
    `BZ_CHECK(regions_overlap(third.desc, ring_base, ring_size),
                  "fc b2b: the last convolution's regions miss the ring")

    ring_put(first);
    ring_put_fc(streamed);
    ring_put(third);
    doorbell();
    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "fc b2b: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "fc b2b");
    check_queued();
    check_counters("fc b2b");
  endtask

  // FC TARGETS
  // One layer with the mapper's folding under the traffic of the targets.
  task measure_fc(string what, shape_t shape, output longint unsigned cycles,
                  output longint unsigned r_beats);
    bz_tb_layer layer;
    dense = 1'b1;
    store.set_traffic(200, 200, 10, 0, 1'b1);
    ring_program(1);
    layer = make_fc(what, shape, FLAG_IRQ, 0);
    show_fc(layer, shape);
    run_measured(layer, cycles, r_beats);
    show_estimate(layer, cycles, "fetch to interrupt");
  endtask

  // TOP_FC_BW
  task test_fc_bw();
    longint unsigned cycles;
    longint unsigned r_beats;
    real busy;
    measure_fc("fc_bw", fc_shape(1024, 1024, 16, 1), cycles, r_beats);
    busy = cycles > 0 ? real'(r_beats) / real'(cycles) : 0.0;
    $display("fc_bw: %0d R beats in %0d cycles from descriptor fetch to interrupt, %0.1f%% busy",
             r_beats, cycles, 100.0 * busy);
    `BZ_CHECK(busy >= 0.90,
              $sformatf("fc_bw: the read channel is %0.1f%% busy, below the target of 90%%",
                        100.0 * busy))
  endtask

  // TOP_FC_PERF
  task test_fc_perf();
    longint unsigned cycles;
    longint unsigned r_beats;
    real fraction;
    measure_fc("fc_perf", fc_shape(512, 512, 256, 1), cycles, r_beats);
    fraction = cycles > 0 ? real'(512 * 512 * 256) / (real'(cycles) * 1024.0) : 0.0;
    $display(
        "fc_perf: %0d cycles from descriptor fetch to interrupt, %0.1f%% of 1024 MACs per cycle",
        cycles, 100.0 * fraction);
    `BZ_CHECK(fraction >= 0.80,
              $sformatf(
                  "fc_perf: %0.1f%% of peak is below the target of 80%% (at most 81,920 cycles)",
                  100.0 * fraction))
  endtask

  function new(virtual bz_tb_top_if top_if, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_if, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_fc_shapes": test_fc_shapes();
      "top_fc_directed": test_fc_directed();
      "top_fc_wide": test_fc_wide();
      "top_fc_ring": test_fc_ring();
      "top_fc_b2b": test_fc_b2b();
      "top_fc_bw": test_fc_bw();
      "top_fc_perf": test_fc_perf();
      default: super.run_test(name);
    endcase
  endtask

endclass
