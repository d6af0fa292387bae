// Woven convolution passes under random AXI latency and backpressure.
class bz_tb_top_woven_env extends bz_tb_top_lock_env;

  localparam int WOVEN_RING_LOG2 = 3;
  localparam int MAX_BATCH = 3;
  localparam int MAPPER_TRIES = 8;  // mapper shapes drawn before a folding is preset
  localparam int ORDERS = 2;

  // One class of woven pass: ce, weight width and feeder order
  typedef struct {
    int ce;
    bit w4;
    bit word_order;
  } woven_class_t;

  typedef struct {
    int layers;
    int from_mapper;
    int preset;
    int strides[5];
  } woven_cover_t;

  woven_class_t woven_classes[$];
  int class_hits[$];  // layers of each class
  woven_cover_t woven_tally;
  int retune_round = 0;  // a retune thread stops once this moves on
  int retunes = 0;
  longint unsigned slowest = 0;  // record cycles of the slowest layer
  int max_window = 8;  // largest S ce, +max_window raises it

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_conv_woven", "top_conv_woven_small": test_conv_woven();
      default: super.run_test(name);
    endcase
  endtask

  // FEEDER ORDER
  // A woven pass goes out in block order when p4 (S + 7 - 16 / ce) <= 16
  // and in word order otherwise.
  function int order_spread(int ce, int s);
    return s + 7 - 16 / ce;
  endfunction

  function bit word_order_of(desc_t desc);
    int p4, ce, s;
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    s  = int'(field(desc[W_KERNEL], 20, 4));
    return ce > 1 && p4 * order_spread(ce, s) > 16;
  endfunction

  function bit in_class(desc_t desc, woven_class_t target);
    return int'(field(desc[W_FOLD], 4, 4)) == target.ce && word_order_of(desc) == target.word_order;
  endfunction

  function string class_name(woven_class_t target);
    string weights;
    string order;
    weights = "INT8";
    order   = "block order";
    if (target.w4) weights = "W4";
    if (target.word_order) order = "word order";
    return $sformatf("ce %0d %s, %s", target.ce, weights, order);
  endfunction

  function woven_class_t class_of(desc_t desc);
    woven_class_t found;
    found.ce = int'(field(desc[W_FOLD], 4, 4));
    found.w4 = (desc[W_OPCODE] & FLAG_W4) != 0;
    found.word_order = word_order_of(desc);
    return found;
  endfunction

  // Kernel widths and p4 that give a class: S ce within max_window, rule
  // SPAD and the 512-byte weight block, and the order rule. Word order needs
  // p4 (S + 7 - 16 / ce) > 16, which with ce 2 needs S ce of 12 or more and
  // 4-bit weights, so at the default of 8 only ce 4 and 8 have word-order
  // classes.
  function void class_foldings(woven_class_t target, output int widths[$], output int p4s[$]);
    widths.delete();
    p4s.delete();
    for (int width = 1; width * target.ce <= max_window; width++)
    for (int p4 = 1; p4 <= 4; p4++) begin
      int block_bytes;
      block_bytes = 4 * p4 * width * target.ce * (target.w4 ? 2 : 4);
      if (block_bytes > 512 || target.ce * (width - 1) + 4 > 16) continue;
      if ((p4 * order_spread(target.ce, width) > 16) != target.word_order) continue;
      widths.push_back(width);
      p4s.push_back(p4);
    end
  endfunction

  function void list_classes();
    woven_classes.delete();
    class_hits.delete();
    for (int order = 0; order < ORDERS; order++)
    for (int ce = 2; ce <= 8; ce *= 2)
    for (int w4 = 0; w4 < 2; w4++) begin
      woven_class_t target;
      int widths[$];
      int p4s[$];
      target = '{ce, 1'(w4), 1'(order)};
      class_foldings(target, widths, p4s);
      if (widths.size() == 0) continue;
      woven_classes.push_back(target);
      class_hits.push_back(0);
    end
  endfunction

  // SHAPES
  // Random channels, kernel, stride and image for a class. C4 is a multiple
  // of ce, S and p4 are one of the class's foldings, and enough output
  // channels are drawn for p4.
  function shape_t woven_shape(woven_class_t target, int u, output int p4);
    shape_t shape;
    int widths[$];
    int p4s[$];
    int choice, c4_max;
    shape = blank_shape(OP_CONV);
    class_foldings(target, widths, p4s);
    choice = pick(0, widths.size() - 1);
    shape.s = widths[choice];
    p4 = p4s[choice];

    c4_max = small_build() ? max_int(1, 4 / target.ce) : max_int(2, 12 / target.ce);
    shape.c = 4 * target.ce * pick(1, c4_max) - pick(0, 3);
    shape.m = 4 * pick(p4, small_build() ? 6 : 8) - pick(0, 3);
    shape.r = pick(1, 5);
    shape.u = u;
    shape.pad_top = pick(0, min_int(shape.r - 1, 2));
    shape.pad_bottom = pick(0, min_int(shape.r - 1, 2));
    shape.pad_left = pick(0, min_int(shape.s - 1, 2));
    shape.pad_right = pick(0, min_int(shape.s - 1, 2));
    shape.h = max_int(1, shape.r - shape.pad_top - shape.pad_bottom + u * pick(0, 4));
    shape.w = max_int(1, shape.s - shape.pad_left - shape.pad_right + u * pick(5, 16));
    shape.w4 = target.w4;
    return shape;
  endfunction

  // Draws shapes until the mapper itself folds one into the class, and
  // otherwise presets p4 and ce on the last shape that the legality check
  // accepts. Returns the folding mode for the layer builder, 0 for the
  // mapper's folding and 6 for the preset, or -1 when nothing fits.
  function int woven_fold(woven_class_t target, int u, output shape_t shape);
    for (int attempt = 0; attempt < 4 * MAPPER_TRIES; attempt++) begin
      desc_t desc;
      int p4, c4, pairs;
      shape = woven_shape(target, u, p4);
      if (!map_shape(shape, desc)) continue;
      if (attempt < MAPPER_TRIES && !target.word_order) begin
        if (in_class(desc, target)) return 0;
        continue;
      end
      c4 = ceil_div(shape.c, 4);
      pairs = c4 / target.ce * shape.r;
      fold_preset = '{p4, target.ce, min_int(array_rows, pairs), 0};
      bend_folding(desc, 6, 0);
      if (bz_model_check_desc(desc) == 0 && in_class(desc, target)) return 6;
    end
    return -1;
  endfunction

  // TRAFFIC
  // Latency and backpressure drawn per batch and again every few hundred
  // to few thousand cycles while it runs.
  function void woven_traffic();
    store.set_traffic(pick(1, 150), pick(1, 150), pick(0, 40), pick(0, 40), 1'(pick(0, 1)));
  endfunction

  task retune(int round);
    while (round == retune_round) begin
      repeat (pick(200, 3000)) @(posedge vif.clk);
      if (round != retune_round) break;
      woven_traffic();
      retunes++;
    end
  endtask

  // BATCHES
  task run_woven_batch(bz_tb_layer layers[$], string what);
    bit halted;
    int round;
    woven_traffic();
    round = ++retune_round;
    fork
      retune(round);
    join_none
    foreach (layers[i]) put(layers[i]);
    doorbell();
    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    retune_round++;
    `BZ_CHECK(!halted, $sformatf("%s: engine halted", what))
    check_queued();
    foreach (layers[i]) show_time(layers[i]);
    check_counters(what);
    counters_clear();
    expect_irq(32'h1 << IRQ_DONE, what);
  endtask

  // Record time against the mapper's estimate, reported only
  function void show_time(bz_tb_layer layer);
    longint unsigned cycles;
    longint unsigned estimate;
    cycles = {
      store.read_word(record_addr_of(layer) + 20), store.read_word(record_addr_of(layer) + 16)
    };
    estimate = bz_model_cycles(layer.desc);
    if (cycles > slowest) slowest = cycles;
    $display("%s: record %0d cycles, mapper's estimate %0d cycles", layer.name, cycles, estimate);
  endfunction

  function void count_layer(bz_tb_layer layer, shape_t shape, int mode);
    woven_class_t found;
    found = class_of(layer.desc);
    woven_tally.layers++;
    woven_tally.from_mapper += int'(mode == 0);
    woven_tally.preset += int'(mode == 6);
    woven_tally.strides[shape.u]++;
    foreach (woven_classes[i])
    if (woven_classes[i].ce == found.ce && woven_classes[i].w4 == found.w4 &&
          woven_classes[i].word_order == found.word_order)
      class_hits[i]++;
  endfunction

  // TOP_CONV_WOVEN
  // Every class once per round in random order, strides taken in turn from
  // a shuffled 1 to 4, and the layers put into the ring in batches of one to
  // MAX_BATCH. +layers sets the count, at least one round.
  task test_conv_woven();
    int unsigned woven_seed;
    int layer_count, index;
    int strides[$];
    woven_class_t pending[$];
    bz_tb_layer batch[$];

    if (!$value$plusargs("seed=%d", woven_seed)) woven_seed = 1;
    chain_state = 64'h9e37_79b9_7f4a_7c15 * (longint'(woven_seed) + 7);
    if ($value$plusargs("max_window=%d", max_window)) $display("woven: S ce up to %0d", max_window);
    list_classes();
    if (!$value$plusargs("layers=%d", layer_count)) layer_count = woven_classes.size();
    layer_count = max_int(layer_count, woven_classes.size());
    woven_tally = '{default: 0};
    dense = 1'b1;
    ring_program(WOVEN_RING_LOG2);

    index = 0;
    while (index < layer_count) begin
      int size;
      size = min_int(pick(1, MAX_BATCH), layer_count - index);
      batch.delete();
      for (int k = 0; k < size; k++) begin
        bz_tb_layer layer;
        shape_t shape;
        woven_class_t target;
        int mode;
        int u;
        string name;
        if (pending.size() == 0) begin
          int picks[$];
          foreach (woven_classes[i]) picks.push_back(i);
          shuffle_ints(picks);
          foreach (picks[i]) pending.push_back(woven_classes[picks[i]]);
        end
        if (strides.size() == 0) begin
          strides = '{1, 2, 3, 4};
          shuffle_ints(strides);
        end
        target = pending.pop_front();
        u = strides.pop_front();
        name = $sformatf("woven %0d", index);
        mode = woven_fold(target, u, shape);
        `BZ_CHECK(mode >= 0, $sformatf("%s: no legal shape found for %s", name, class_name(target)))
        if (mode < 0) return;
        layer = make_layer(name, shape, size == k + 1 ? FLAG_IRQ : 0, mode);
        show_layer(layer, shape, passes_of(layer.desc));
        $display("%s: %s, S ce %0d, folding %s", name, class_name(class_of(layer.desc)),
                 shape.s * int'(field(layer.desc[W_FOLD], 4, 4)), mode == 0 ? "mapper" : "preset");
        count_layer(layer, shape, mode);
        batch.push_back(layer);
        index++;
      end
      run_woven_batch(batch, $sformatf("woven batch to %0d", index - 1));
    end

    $display(
        "woven cover: %0d layers, %0d folded by the mapper, %0d preset, %0d traffic changes, slowest layer %0d cycles",
        woven_tally.layers, woven_tally.from_mapper, woven_tally.preset, retunes, slowest);
    foreach (woven_classes[i]) begin
      $display("woven cover: %0d layers of %s", class_hits[i], class_name(woven_classes[i]));
      `BZ_CHECK(class_hits[i] > 0, $sformatf("woven: no layer of %s", class_name(woven_classes[i])))
    end
    for (int u = 1; u <= 4; u++) begin
      $display("woven cover: %0d layers at stride %0d", woven_tally.strides[u], u);
      `BZ_CHECK(woven_tally.strides[u] > 0, $sformatf("woven: no layer at stride %0d", u))
    end
    `BZ_CHECK(woven_tally.from_mapper > 0, "woven: no layer folded by the mapper")
  endtask

endclass
