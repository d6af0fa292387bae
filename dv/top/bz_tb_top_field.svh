// Receptive-field tests of the top-level testbench.
class bz_tb_top_field_env extends bz_tb_top_random_env;

  localparam int NO_FOLD[4] = '{0, 0, 0, 0};

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_field_vertical": test_field_vertical();
      "top_field_horizontal": test_field_horizontal();
      "top_field_wrap": test_field_wrap();
      "top_field_tiles": test_field_tiles();
      "top_field_strides": test_field_strides();
      "top_field_depthwise": test_field_depthwise();
      "top_field_fc_width": test_field_fc_width();
      "top_field_pool": test_field_pool();
      default: super.run_test(name);
    endcase
  endtask

  // TAP COUNTS
  // With unit inputs and weights every sum is the number of taps of its
  // receptive field that fall inside the image, times the input channels.
  // These counts come from the layer shape alone.
  function int taps_inside(int position, int stride, int pad, int kernel, int size);
    int count;
    count = 0;
    for (int k = 0; k < kernel; k++) begin
      int index;
      index = position * stride + k - pad;
      if (index >= 0 && index < size) count++;
    end
    return count;
  endfunction

  function int conv_rows(shape_t shape);
    return (shape.h + shape.pad_top + shape.pad_bottom - shape.r) / shape.u + 1;
  endfunction

  function int conv_columns(shape_t shape);
    return (shape.w + shape.pad_left + shape.pad_right - shape.s) / shape.u + 1;
  endfunction

  function int tap_count(shape_t shape, int row, int column);
    int channels;
    channels = shape.opcode == OP_DWCONV ? 1 : shape.c;
    return channels * taps_inside(
        row, shape.u, shape.pad_top, shape.r, shape.h
    ) * taps_inside(
        column, shape.u, shape.pad_left, shape.s, shape.w
    );
  endfunction

  // Centres the counts in the INT8 range, and fails when they span more than it
  function int centre_bias(string what, int low, int high);
    `BZ_CHECK(high - low <= 255, $sformatf(
              "%s: tap counts %0d to %0d do not fit one INT8 range", what, low, high))
    return -(low + high + 1) / 2;
  endfunction

  function int conv_bias(string what, shape_t shape);
    int low, high;
    low  = 1 << 30;
    high = 0;
    for (int row = 0; row < conv_rows(shape); row++)
    for (int column = 0; column < conv_columns(shape); column++) begin
      int count;
      count = tap_count(shape, row, column);
      if (count < low) low = count;
      if (count > high) high = count;
    end
    return centre_bias(what, low, high);
  endfunction

  // Convolution output y of channel m below M, or zero above
  function int unit_output(shape_t shape, int m, int row, int column);
    if (m >= shape.m) return 0;
    return tap_count(shape, row, column) + unit_bias;
  endfunction

  // Average rounded to the nearest integer, ties to even
  function int rounded_average(int sum, int count);
    int quotient;
    int remainder;
    quotient  = sum >= 0 ? sum / count : -((-sum + count - 1) / count);
    remainder = sum - quotient * count;
    if (2 * remainder > count || (2 * remainder == count && quotient % 2 != 0)) quotient++;
    return quotient;
  endfunction

  function int pooled_output(shape_t shape, int m, int row, int column);
    int rows, columns, sum, count, largest;
    rows = conv_rows(shape);
    columns = conv_columns(shape);
    sum = 0;
    count = 0;
    largest = -129;
    for (int i = 0; i < shape.pool_window; i++)
    for (int k = 0; k < shape.pool_window; k++) begin
      int y, x, value;
      y = row * shape.pool_stride - shape.pool_pad + i;
      x = column * shape.pool_stride - shape.pool_pad + k;
      if (y < 0 || y >= rows || x < 0 || x >= columns) continue;
      value = unit_output(shape, m, y, x);
      sum += value;
      count++;
      if (value > largest) largest = value;
    end
    return shape.pool_avg != 0 ? rounded_average(sum, count) : largest;
  endfunction

  // OUTPUT CHECK
  function void check_counts_of(bz_tb_layer layer, shape_t shape);
    int mismatches;
    int checked;
    bit pooled;
    pooled = shape.pool_window != 0;
    mismatches = 0;
    checked = 0;
    for (int m = 0; m < 4 * layer.m4; m++)
    for (int row = 0; row < layer.e; row++)
    for (int column = 0; column < layer.f; column++) begin
      longint unsigned addr;
      int got;
      int expected;
      addr = layer.out_addr + longint'((m / 4) * layer.out_group_stride +
                                       row * layer.out_row_stride + 4 * column + m % 4);
      got = signed_byte(store.read_byte(addr));
      expected = pooled ? pooled_output(shape, m, row, column) : unit_output(shape, m, row, column);
      checked++;
      if (got != expected) begin
        if (mismatches < MAX_REPORTED)
          $display(
              "FAIL %s: channel %0d row %0d column %0d is %0d, the tap count gives %0d",
              layer.name,
              m,
              row,
              column,
              got,
              expected
          );
        mismatches++;
      end
    end
    `BZ_CHECK(mismatches == 0, $sformatf(
              "%s: %0d of %0d outputs differ from their tap counts", layer.name, mismatches, checked
              ))
    $display("%s: %0d outputs equal their tap counts (bias %0d)", layer.name, checked, unit_bias);
  endfunction

  // LAYER RUNS
  // Builds a unit layer with the given folding, checks that the folding has
  // the case under test, runs it alone against the model and the counters,
  // then checks every output against its tap count.
  function bit fold_matches(bz_tb_layer layer, int fold[4]);
    int fields[4];
    fields[0] = int'(field(layer.desc[W_FOLD], 0, 3));
    fields[1] = int'(field(layer.desc[W_FOLD], 4, 4));
    fields[2] = int'(field(layer.desc[W_FOLD], 8, 5));
    fields[3] = int'(field(layer.desc[W_FOLD], 16, 5));
    foreach (fold[i]) if (fold[i] != 0 && fold[i] != fields[i]) return 1'b0;
    return 1'b1;
  endfunction

  function bz_tb_layer unit_layer(string what, shape_t shape, int fold[4]);
    bz_tb_layer layer;
    bit preset;
    preset = fold[0] != 0 || fold[1] != 0 || fold[2] != 0 || fold[3] != 0;
    unit_fill = 1'b1;
    unit_bias = conv_bias(what, shape);
    fold_preset = fold;
    layer = make_layer(what, shape, FLAG_IRQ, preset ? 6 : 0, 0, 0, 0, 0, CLAMP_NONE);
    unit_fill = 1'b0;
    `BZ_CHECK(fold_matches(layer, fold), $sformatf(
              "%s: folding %h is not the requested one", what, layer.desc[W_FOLD]))
    if (shape.tile_h != 0)
      `BZ_CHECK(
          int'(field(layer.desc[W_TILE], 0, 16)) == shape.tile_h, $sformatf(
          "%s: tile_h %0d, requested %0d", what, field(layer.desc[W_TILE], 0, 16), shape.tile_h))
    show_layer(layer, shape, passes_of(layer.desc));
    return layer;
  endfunction

  task run_unit(bz_tb_layer layer, shape_t shape);
    ring_put(layer);
    run_queued(watchdog_cycles, layer.name);
    expect_irq(32'h1 << IRQ_DONE, layer.name);
    check_counts_of(layer, shape);
  endtask

  // Several output groups per pass, so every pass of a tile touches each output
  function int unit_groups(bz_tb_layer layer);
    return ceil_div(
        int'(field(
            layer.desc[W_FOLD], 16, 5
        )),
        min_int(
            int'(field(layer.desc[W_TILE], 0, 16)), layer.e)
    );
  endfunction

  // TOP_FIELD_VERTICAL
  // Pairs folded into several vertical passes, the last one short, so the
  // sums go through both psum buffers.
  task test_field_vertical();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = conv_shape(12, 8, 10, 10, 3, 1, 1);
    layer = unit_layer("field vertical ce1", shape, '{2, 1, 2, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 5, $sformatf("%s: %0d vertical passes, expected 5",
                                                             layer.name, passes_of(layer.desc
                                                             ).vertical))
    run_unit(layer, shape);

    shape = conv_shape(16, 12, 9, 11, 3, 1, 1);
    layer = unit_layer("field vertical ce2", shape, '{1, 2, 4, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 2, $sformatf("%s: %0d vertical passes, expected 2",
                                                             layer.name, passes_of(layer.desc
                                                             ).vertical))
    run_unit(layer, shape);

    shape = conv_shape(8, 8, 8, 9, 3, 1, 1);
    shape.w4 = 1'b1;
    layer = unit_layer("field vertical w4", shape, '{2, 1, 2, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 3, $sformatf("%s: %0d vertical passes, expected 3",
                                                             layer.name, passes_of(layer.desc
                                                             ).vertical))
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_HORIZONTAL
  // Jobs of a tile cut into several horizontal passes on whole blocks
  task test_field_horizontal();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = conv_shape(8, 16, 12, 12, 3, 1, 1);
    shape.tile_h = 12;
    layer = unit_layer("field horizontal", shape, '{1, 0, 0, 6});
    `BZ_CHECK(passes_of(layer.desc).horizontal == 8 && !passes_of(layer.desc).wrap,
                  $sformatf("%s: %0d horizontal passes, expected 8 without a wrap", layer.name,
                            passes_of(layer.desc).horizontal))
    run_unit(layer, shape);

    shape = conv_shape(12, 16, 10, 13, 3, 1, 1);
    shape.w4 = 1'b1;
    shape.tile_h = 10;
    layer = unit_layer("field horizontal w4", shape, '{2, 0, 0, 10});
    `BZ_CHECK(passes_of(layer.desc).horizontal == 2 && !passes_of(layer.desc).wrap,
                  $sformatf("%s: %0d horizontal passes, expected 2 without a wrap", layer.name,
                            passes_of(layer.desc).horizontal))
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_WRAP
  // Horizontal passes that hold the last rows of one output-channel block
  // and the first rows of the next, also together with vertical passes
  task test_field_wrap();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = conv_shape(8, 12, 10, 10, 3, 1, 1);
    shape.tile_h = 10;
    layer = unit_layer("field wrap", shape, '{1, 0, 0, 7});
    `BZ_CHECK(passes_of(layer.desc).wrap, $sformatf("%s: no pass wraps", layer.name))
    run_unit(layer, shape);

    shape = conv_shape(12, 10, 9, 8, 3, 1, 1);
    shape.tile_h = 9;
    layer = unit_layer("field wrap vertical", shape, '{1, 1, 4, 11});
    `BZ_CHECK(passes_of(layer.desc).wrap && passes_of(layer.desc).vertical > 1,
                  $sformatf("%s: no wrapping pass with several vertical passes", layer.name))
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_TILES
  // Output-row tiles whose first and last rows take padding rows
  task test_field_tiles();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = conv_shape(8, 8, 14, 13, 5, 1, 2);
    shape.tile_h = 3;
    layer = unit_layer("field tiles", shape, NO_FOLD);
    `BZ_CHECK(passes_of(layer.desc).tiles == 5, $sformatf("%s: %0d tiles, expected 5", layer.name,
                                                          passes_of(layer.desc).tiles))
    run_unit(layer, shape);

    shape = shape_of(6, 8, 13, 12, 5, 4, 1, 3, 1, 0, 2);
    shape.tile_h = 4;
    layer = unit_layer("field tiles uneven pads", shape, '{1, 0, 3, 0});
    `BZ_CHECK(passes_of(layer.desc).tiles == 4 && passes_of(layer.desc).vertical > 1,
                  $sformatf("%s: %0d tiles and %0d vertical passes", layer.name, passes_of(
                            layer.desc).tiles, passes_of(layer.desc).vertical))
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_STRIDES
  // Strides 2, 3 and 4 with padding, widths that are not a multiple of the
  // stride, tiles and vertical passes
  task test_field_strides();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = conv_shape(8, 8, 15, 14, 3, 2, 1);
    shape.tile_h = 3;
    layer = unit_layer("field stride 2", shape, NO_FOLD);
    run_unit(layer, shape);

    shape = conv_shape(4, 8, 17, 19, 5, 3, 2);
    layer = unit_layer("field stride 3", shape, '{1, 1, 2, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 3, $sformatf("%s: %0d vertical passes, expected 3",
                                                             layer.name, passes_of(layer.desc
                                                             ).vertical))
    run_unit(layer, shape);

    shape = conv_shape(3, 6, 23, 25, 7, 4, 3);
    shape.tile_h = 2;
    layer = unit_layer("field stride 4", shape, '{1, 1, 3, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 3 && passes_of(layer.desc).tiles == 3,
                  $sformatf("%s: %0d vertical passes and %0d tiles", layer.name, passes_of(
                            layer.desc).vertical, passes_of(layer.desc).tiles))
    run_unit(layer, shape);

    shape = conv_shape(2, 4, 21, 23, 11, 4, 5);
    layer = unit_layer("field stride 4 11x11", shape, NO_FOLD);
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_DEPTHWISE
  // Passes that hold jobs of several channel groups, and depthwise filter
  // rows over several vertical passes
  task test_field_depthwise();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = depthwise_shape(64, 7, 7, 3, 1, 1);
    layer = unit_layer("field depthwise groups", shape, '{1, 1, 0, 16});
    `BZ_CHECK(unit_groups(layer) >= 2 && passes_of(layer.desc).wrap,
                  $sformatf("%s: a pass does not hold several channel groups", layer.name))
    run_unit(layer, shape);

    shape = depthwise_shape(24, 15, 15, 3, 2, 1);
    layer = unit_layer("field depthwise stride 2", shape, '{1, 1, 0, 16});
    `BZ_CHECK(unit_groups(layer) >= 2, $sformatf("%s: a pass does not hold several channel groups",
                                                 layer.name))
    run_unit(layer, shape);

    shape = depthwise_shape(10, 13, 12, 5, 2, 2);
    layer = unit_layer("field depthwise vertical", shape, '{1, 1, 2, 0});
    `BZ_CHECK(passes_of(layer.desc).vertical == 3, $sformatf("%s: %0d vertical passes, expected 3",
                                                             layer.name, passes_of(layer.desc
                                                             ).vertical))
    run_unit(layer, shape);
  endtask

  // TOP_FIELD_FC_WIDTH
  // Width tiles, the last one short, with products, vertical passes and
  // streamed weights. A position's sum counts its unit channels.
  function int fc_output(shape_t shape, int product, int position, int m);
    if (m >= shape.m) return 0;
    return unit_channels(shape.c, product, position) + unit_bias;
  endfunction

  function void check_fc_counts(bz_tb_layer layer, shape_t shape);
    int mismatches;
    int checked;
    mismatches = 0;
    checked = 0;
    for (int product = 0; product < shape.batch; product++)
    for (int position = 0; position < shape.n; position++)
    for (int m = 0; m < 4 * layer.m4; m++) begin
      longint unsigned addr;
      int got;
      int expected;
      addr = layer.out_addr + longint'(product) * layer.out_mat_stride +
          longint'(position * layer.out_row_stride + m);
      got = signed_byte(store.read_byte(addr));
      expected = fc_output(shape, product, position, m);
      checked++;
      if (got != expected) begin
        if (mismatches < MAX_REPORTED)
          $display(
              "FAIL %s: product %0d position %0d channel %0d is %0d, the channel count gives %0d",
              layer.name,
              product,
              position,
              m,
              got,
              expected
          );
        mismatches++;
      end
    end
    `BZ_CHECK(
        mismatches == 0, $sformatf(
        "%s: %0d of %0d outputs differ from their channel counts", layer.name, mismatches, checked))
    $display("%s: %0d outputs equal their channel counts (bias %0d)", layer.name, checked,
             unit_bias);
  endfunction

  // Exactly tiles width tiles, or at least two when tiles is zero
  task run_unit_fc(string what, shape_t shape, fc_fold_t preset, int bend, int tiles);
    bz_tb_layer layer;
    fc_passes_t passes;
    unit_fill = 1'b1;
    unit_bias = centre_bias(what, shape.c > 4 ? shape.c - 3 : shape.c, shape.c);
    layer = make_fc(what, shape, FLAG_IRQ, bend, preset, 0, 1'b0, 1'b1, CLAMP_NONE);
    unit_fill = 1'b0;
    passes = fc_passes_of(layer.desc);
    show_fc(layer, shape);
    `BZ_CHECK(tiles > 0 ? passes.width_tiles == tiles : passes.width_tiles >= 2,
              $sformatf("%s: %0d width tiles, expected %0d", what, passes.width_tiles, tiles))
    if (bend == 4) `BZ_CHECK(passes.slots > 0, $sformatf("%s: weights not streamed", what))
    ring_put_fc(layer);
    run_queued(watchdog_cycles, what);
    expect_irq(32'h1 << IRQ_DONE, what);
    check_fc_counts(layer, shape);
  endtask

  task test_field_fc_width();
    fc_fold_t preset;
    ring_program(2);

    preset = '{default: 0};
    preset.tile_w = 16;
    run_unit_fc("field fc width", fc_shape(100, 24, 40, 1), preset, 0, 3);

    preset = '{default: 0};
    preset.ce = 1;
    preset.rows = 3;
    preset.tile_w = 7;
    run_unit_fc("field fc width products", fc_shape(37, 20, 23, 2), preset, 0, 4);

    preset = '{default: 0};
    run_unit_fc("field fc width streamed", fc_shape(64, 40, 30, 1), preset, 4, 0);
  endtask

  // TOP_FIELD_POOL
  // Pooled-row tiles whose windows share convolution rows, so the rows at a
  // seam are computed once for each tile. Average pooling lets every
  // convolution output of a window move the pooled value.
  task test_field_pool();
    bz_tb_layer layer;
    shape_t shape;
    ring_program(2);

    shape = with_pool(conv_shape(8, 8, 16, 16, 3, 1, 1), 3, 2, 1, 1'b1);
    shape.tile_h = 3;
    layer = unit_layer("field pool 3/2/1 average", shape, NO_FOLD);
    check_pool_tiles(layer);
    run_unit(layer, shape);

    shape = with_pool(conv_shape(4, 4, 13, 11, 3, 1, 1), 2, 1, 0, 1'b1);
    shape.tile_h = 4;
    layer = unit_layer("field pool 2/1/0 average", shape, NO_FOLD);
    check_pool_tiles(layer);
    run_unit(layer, shape);

    shape = with_pool(conv_shape(6, 8, 15, 12, 3, 2, 1), 3, 2, 1, 1'b0);
    shape.tile_h = 1;
    layer = unit_layer("field pool 3/2/1 max", shape, NO_FOLD);
    check_pool_tiles(layer);
    run_unit(layer, shape);
  endtask

  // Several tiles, and the windows reach past their stride, so tiles share rows
  function void check_pool_tiles(bz_tb_layer layer);
    int window, stride;
    window = int'(field(layer.desc[W_PADS], 16, 4));
    stride = int'(field(layer.desc[W_PADS], 20, 2));
    `BZ_CHECK(tile_count(layer.desc) >= 2 && window > stride, $sformatf(
              "%s: %0d tiles with window %0d and stride %0d share no row",
              layer.name,
              tile_count(
                  layer.desc
              ),
              window,
              stride
              ))
  endfunction

endclass
