// Random chains of mixed layers under random traffic and buffer placement.

// One descriptor of a chain and the DRAM ranges its layer reads
class bz_tb_chain_step;
  bz_tb_layer      layer;
  shape_t          shape;
  string           kind;
  bit              fence;
  bit              ordered;  // BARRIER, or the first layer after a fence
  bit              linked;  // reads the output of the layer before
  longint unsigned read_low                                              [$];
  longint unsigned read_high                                             [$];
endclass

class bz_tb_top_random_env extends bz_tb_top_err_env;

  localparam int CHAIN_RING_LOG2 = 3;  // eight slots, so a chain never reuses a slot
  localparam int MAX_CHAIN = 8;
  localparam int PLACE_ATTEMPTS = 8;

  typedef enum int {
    KIND_CONV,
    KIND_STRIDED,
    KIND_LARGE,
    KIND_POINTWISE,
    KIND_DEPTHWISE,
    KIND_POOL,
    KIND_RESIDUAL,
    KIND_W4,
    KIND_FC,
    KIND_BATCHED,
    KIND_COUNT
  } kind_e;

  localparam string KIND_NAMES[KIND_COUNT] = '{
      "conv",
      "strided",
      "large",
      "pointwise",
      "depthwise",
      "pooled",
      "residual",
      "w4",
      "fc",
      "batched"
  };

  typedef struct {
    int kinds[KIND_COUNT];
    int layers;
    int linked;
    int barriers;
    int fences;
    int scattered;
    int shared_banks;  // layers with two regions in one bank
    int overlapping;  // layers with a region on a word of the layer before
    int double_buffered;
    int streamed;
  } random_cover_t;

  kind_e kind_queue[$];
  random_cover_t tally;

  // Shape range knobs, raised only by the soak tests
  int extra_channels = 0;
  int extra_size = 0;
  int max_pad = 4;
  int max_products = 4;

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_random_s1", "top_random_s2", "top_random_small_s1", "top_random_small_s2": test_random();
      default: super.run_test(name);
    endcase
  endtask

  // SHAPES
  // Chain generator, seeded from +chain_seed or else +seed
  longint unsigned chain_state;

  function int pick(int low, int high);
    if (high <= low) return low;
    chain_state ^= chain_state << 13;
    chain_state ^= chain_state >> 7;
    chain_state ^= chain_state << 17;
    return low + int'((chain_state >> 16) % longint'(high - low + 1));
  endfunction

  function bit one_in(int count);
    return pick(0, count - 1) == 0;
  endfunction

  function void shuffle_ints(ref int values[$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int j;
      int kept;
      j = pick(0, i);
      kept = values[i];
      values[i] = values[j];
      values[j] = kept;
    end
  endfunction

  function int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  // Every kind once in random order, then again
  function kind_e next_kind();
    if (kind_queue.size() == 0) begin
      int kinds[$];
      for (int kind = 0; kind < KIND_COUNT; kind++) kinds.push_back(kind);
      shuffle_ints(kinds);
      foreach (kinds[i]) kind_queue.push_back(kind_e'(kinds[i]));
    end
    return kind_queue.pop_front();
  endfunction

  function bit small_build();
    return glb_banks <= 4;
  endfunction

  // Channels, kernel, stride and pads of a convolution kind, on an image
  // that gives at least one output row and column.
  function shape_t random_conv(kind_e kind);
    shape_t shape;
    int channels, size;
    channels = (small_build() ? 12 : 40) + extra_channels;
    size = (small_build() ? 10 : 20) + extra_size;
    shape = blank_shape(kind == KIND_DEPTHWISE ? OP_DWCONV : OP_CONV);
    case (kind)
      KIND_STRIDED: begin
        shape.r = pick(2, 7);
        shape.s = one_in(3) ? pick(2, 7) : shape.r;
        shape.u = pick(2, 4);
      end
      KIND_LARGE: begin
        shape.r = pick(6, 11);
        shape.s = pick(6, 11);
        shape.u = pick(1, 4);
        size += 6;
      end
      KIND_POINTWISE: begin
        shape.r = 1;
        shape.s = 1;
        shape.u = pick(1, 2);
      end
      default: begin
        shape.r = pick(1, 5);
        shape.s = one_in(4) ? pick(1, 5) : shape.r;
        shape.u = pick(1, 2);
      end
    endcase
    shape.c = pick(1, channels);
    shape.m = kind == KIND_DEPTHWISE ? shape.c : pick(1, channels);
    shape.pad_top = pick(0, min_int(shape.r - 1, max_pad));
    shape.pad_bottom = pick(0, min_int(shape.r - 1, max_pad));
    shape.pad_left = pick(0, min_int(shape.s - 1, max_pad));
    shape.pad_right = pick(0, min_int(shape.s - 1, max_pad));
    shape.h = pick(max_int(1, shape.r - shape.pad_top - shape.pad_bottom), size);
    shape.w = pick(max_int(1, shape.s - shape.pad_left - shape.pad_right), size + 4);
    shape.w4 = kind == KIND_W4;
    shape.residual = kind == KIND_RESIDUAL;
    return shape;
  endfunction

  function int out_rows(shape_t shape);
    return (shape.h + shape.pad_top + shape.pad_bottom - shape.r) / shape.u + 1;
  endfunction

  function int out_cols(shape_t shape);
    return (shape.w + shape.pad_left + shape.pad_right - shape.s) / shape.u + 1;
  endfunction

  // A pooled convolution, depthwise or with 4-bit weights at times, and
  // sometimes a preset tile height that puts windows on the seams
  function bit add_pooling(inout shape_t shape);
    int window, pad, pooled_rows;
    window = pick(2, 3);
    pad = pick(0, 1);
    if (out_rows(shape) < window - 2 * pad || out_cols(shape) < window - 2 * pad) return 1'b0;
    shape = with_pool(shape, window, pick(1, 2), pad, 1'(pick(0, 1)));
    pooled_rows = pooled_size(out_rows(shape), shape);
    if (pooled_rows < 1 || pooled_size(out_cols(shape), shape) < 1) return 1'b0;
    if (one_in(3)) shape.tile_h = pick(1, pooled_rows);
    return 1'b1;
  endfunction

  function shape_t random_fc(bit batched);
    shape_t shape;
    int channels, outputs, positions, products;
    channels = pick(1, (small_build() ? 64 : 320) + 4 * extra_channels);
    outputs = pick(1, (small_build() ? 40 : 160) + 4 * extra_channels);
    positions = batched ? pick(1, 12) : pick(1, 40 + 4 * extra_size);
    products = batched ? pick(2, max_products) : 1;
    shape = fc_shape(channels, outputs, positions, products);
    shape.w4 = one_in(3);
    shape.residual = one_in(4);
    shape.wstream = one_in(4);
    return shape;
  endfunction

  // The mapper must find a folding before the layer builder runs
  function bit mappable(shape_t shape);
    desc_t desc;
    return map_shape(shape, desc);
  endfunction

  // The mapper's descriptor for a shape, with dense strides and no addresses
  function bit map_shape(shape_t shape, output desc_t desc);
    foreach (desc[i]) desc[i] = 0;
    desc[W_OPCODE] = shape.opcode | (shape.w4 ? FLAG_W4 : 0) | (shape.residual ? FLAG_RESIDUAL : 0) |
        (shape.wstream ? FLAG_WSTREAM : 0) | (shape.pool_window != 0 ? FLAG_POOL : 0);
    desc[W_CHANNELS] = {16'(shape.m), 16'(shape.c)};
    desc[W_IMAGE] = {16'(shape.w), 16'(shape.h)};
    desc[W_KERNEL] = {5'h00, 3'(shape.u), 4'(shape.s), 4'(shape.r), 16'(shape.n)};
    desc[W_PADS] = {
      8'h00,
      1'(shape.pool_avg),
      1'(shape.pool_pad),
      2'(shape.pool_stride),
      4'(shape.pool_window),
      4'(shape.pad_right),
      4'(shape.pad_left),
      4'(shape.pad_bottom),
      4'(shape.pad_top)
    };
    desc[W_TILE] = {16'(shape.tile_w), 16'(shape.tile_h)};
    desc[W_CLAMP] = 32'(shape.batch - 1) << 16;
    return bz_model_map_desc(desc) == 0;
  endfunction

  // Pooling follows a plain, depthwise or 4-bit convolution
  function kind_e pooled_base();
    case (pick(
        0, 2
    ))
      0: return KIND_DEPTHWISE;
      1: return KIND_W4;
      default: return KIND_CONV;
    endcase
  endfunction

  // The padded image holds the kernel at least once
  function bit fits_image(shape_t shape);
    return shape.h + shape.pad_top + shape.pad_bottom >= shape.r &&
        shape.w + shape.pad_left + shape.pad_right >= shape.s;
  endfunction

  // A shape of the kind, on the output of the layer before when linked
  function shape_t shape_of_kind(kind_e kind, bz_tb_chain_step previous, bit linked);
    for (int attempt = 0; attempt < 50; attempt++) begin
      shape_t shape;
      if (kind == KIND_FC || kind == KIND_BATCHED) begin
        shape = random_fc(kind == KIND_BATCHED && !linked);
        if (linked) begin
          shape.c = previous.shape.m;
          shape.n = previous.shape.n;
        end
      end else begin
        shape = random_conv(kind == KIND_POOL ? pooled_base() : kind);
        if (linked) begin
          shape.c = previous.shape.m;
          if (shape.opcode == OP_DWCONV) shape.m = shape.c;
          shape.h = previous.layer.e;
          shape.w = previous.layer.f;
          if (!fits_image(shape)) continue;
        end
        if (kind == KIND_POOL && !add_pooling(shape)) continue;
      end
      if (mappable(shape)) return shape;
    end
    return blank_shape(OP_CONV);
  endfunction

  // GLB PLACEMENT
  // Places the regions in random order with random gaps, each at least at
  // its minimum size. Ifmap and output tile buffers are doubled at random
  // or grown by less than a buffer, the residual follows the output, and a
  // weight ring keeps its slots and starts on a bank. Most placements stay
  // in the low part of the buffer, so consecutive layers overlap and
  // regions share banks. The placement is kept only if the model finds it
  // legal.
  function bit scatter_regions(inout desc_t desc);
    int size[REGIONS];
    int capacity;
    bit ring;
    ring = (desc[W_OPCODE] & FLAG_WSTREAM) != 0;
    if (field(desc[W_OPCODE], 0, 8) == OP_FC)
      fc_region_sizes(desc, ring ? region_size(desc, RG_WEIGHT) / BANK_WORDS : 0, size);
    else conv_region_sizes(desc, size);
    capacity = glb_banks * BANK_WORDS;

    for (int attempt = 0; attempt < PLACE_ATTEMPTS; attempt++) begin
      desc_t trial;
      int words[REGIONS];
      int order[$];
      int out_copies, spare, next;
      bit fits;
      trial = desc;
      words = size;
      out_copies = attempt < PLACE_ATTEMPTS / 2 ? pick(1, 2) : 1;
      if (attempt < PLACE_ATTEMPTS / 2) begin
        words[RG_IFMAP] *= pick(1, 2);
        if (words[RG_IFMAP] == size[RG_IFMAP] && size[RG_IFMAP] > 1 && one_in(3))
          words[RG_IFMAP] += pick(1, size[RG_IFMAP] - 1);
      end
      words[RG_OUT] *= out_copies;
      words[RG_RESID] *= out_copies;

      spare = 0;
      for (int region = 0; region < REGIONS; region++) begin
        spare += words[region];
        if (words[region] > 0) order.push_back(region);
        else trial[W_REGION+region] = 0;
      end
      if (spare > capacity) continue;
      spare = one_in(4) ? capacity - spare : pick(0, min_int(capacity - spare, spare + BANK_WORDS));
      shuffle_ints(order);

      next = 0;
      fits = 1'b1;
      foreach (order[n]) begin
        int region;
        int gap;
        region = order[n];
        gap = one_in(2) ? 0 : pick(0, spare / (order.size() - n));
        next += gap;
        spare -= gap;
        if ((ring && region == RG_WEIGHT) || one_in(4)) begin
          int aligned;
          aligned = ceil_div(next, BANK_WORDS) * BANK_WORDS;
          spare -= aligned - next;
          next = aligned;
        end
        trial[W_REGION+region] = {16'(words[region]), 16'(next)};
        next += words[region];
      end
      fits = next <= capacity;
      if (fits && bz_model_check_desc(trial) == 0) begin
        desc = trial;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int minimum_output(input desc_t desc);
    int size[REGIONS];
    if (field(desc[W_OPCODE], 0, 8) == OP_FC) fc_region_sizes(desc, 0, size);
    else conv_region_sizes(desc, size);
    return size[RG_OUT];
  endfunction

  // A region of the layer on a word of the other
  function bit overlaps(input desc_t desc, input desc_t other);
    for (int region = 0; region < REGIONS; region++) begin
      int base;
      int words;
      base  = region_base(other, region);
      words = region_size(other, region);
      if (words != 0 && regions_overlap(desc, base, words)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Two regions of the layer in one bank
  function bit shares_bank(input desc_t desc);
    for (int a = 0; a < REGIONS; a++)
    for (int b = a + 1; b < REGIONS; b++) begin
      if (region_size(desc, a) == 0 || region_size(desc, b) == 0) continue;
      if ((region_base(
              desc, a
          ) + region_size(
              desc, a
          ) - 1) / BANK_WORDS == region_base(
              desc, b
          ) / BANK_WORDS || (region_base(
              desc, b
          ) + region_size(
              desc, b
          ) - 1) / BANK_WORDS == region_base(
              desc, a
          ) / BANK_WORDS)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function void show_regions(bz_tb_layer layer);
    string line;
    line = $sformatf("%s: regions", layer.name);
    for (int region = 0; region < REGIONS; region++)
    if (region_size(layer.desc, region) != 0)
      line = {
        line,
        $sformatf(
            " %0d:%0d+%0d", region, region_base(layer.desc, region), region_size(layer.desc, region)
        )
      };
    $display("%s", line);
  endfunction

  // DRAM RANGES READ BY A LAYER
  function void add_reads(bz_tb_chain_step step);
    desc_t desc;
    longint unsigned ifmap, weights, params, residual, ifmap_bytes, out_bytes;
    int m4, c4, n, b1;
    desc = step.layer.desc;
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    n = int'(field(desc[W_KERNEL], 0, 16));
    b1 = int'(field(desc[W_CLAMP], 16, 12));
    ifmap = {24'h0, desc[W_ADDR_HI][7:0], desc[W_IFMAP_ADDR]};
    weights = step.layer.weight_addr;
    params = {24'h0, desc[W_ADDR_HI][23:16], desc[W_PARAM_ADDR]};
    residual = {24'h0, desc[W_ADDR_HI][31:24], desc[W_RESID_ADDR]};
    if (step.layer.fc) begin
      ifmap_bytes = longint'(b1) * longint'(desc[W_IF_MAT_STRIDE]) +
          longint'(n) * longint'(desc[W_IF_BATCH_STRIDE]);
      out_bytes = longint'(b1) * longint'(desc[W_OUT_MAT_STRIDE]) +
          longint'(n) * longint'(desc[W_OUT_BATCH_STRIDE]);
    end else begin
      ifmap_bytes = longint'(c4) * longint'(desc[W_IF_GROUP_STRIDE]);
      out_bytes   = longint'(m4) * longint'(desc[W_OUT_GROUP_STRIDE]);
    end
    step.read_low  = '{ifmap & ~64'd31, weights & ~64'd31, params & ~64'd31};
    step.read_high = '{ifmap + ifmap_bytes, weights + step.layer.weight_bytes, params + 32 * m4};
    if ((desc[W_OPCODE] & FLAG_RESIDUAL) != 0) begin
      step.read_low.push_back(residual & ~64'd31);
      step.read_high.push_back(residual + out_bytes);
    end
  endfunction

  // First cycle in which a tensor read of the layer was presented
  function longint unsigned first_read(bz_tb_chain_step step);
    foreach (faults.events[i]) begin
      if (faults.events[i].kind != EV_AR || faults.events[i].id != AXI_ID_TENSOR) continue;
      foreach (step.read_low[k])
      if (in_span(faults.events[i].addr, step.read_low[k], step.read_high[k]))
        return faults.events[i].first_cycle;
    end
    return 0;
  endfunction

  // ORDER RULES
  // Records in ring order, every layer's first write after the last write
  // response of every earlier layer, and a layer with BARRIER or after a
  // fence reading nothing before every earlier layer completed.
  function void check_chain_order(bz_tb_chain_step steps[$]);
    longint unsigned completed;
    completed = 0;
    foreach (steps[k]) begin
      if (k > 0) check_record_order(steps[k-1].layer, steps[k].layer);
      if (steps[k].fence) continue;
      if (steps[k].ordered) begin
        longint unsigned started;
        started = first_read(steps[k]);
        `BZ_CHECK(started != 0, $sformatf("%s: no tensor read seen", steps[k].layer.name))
        `BZ_CHECK(
            started > completed,
            $sformatf(
                "%s: tensor read presented in cycle %0d, before the last earlier write response in cycle %0d",
                steps[k].layer.name, started, completed))
      end
      for (int j = 0; j < k; j++)
      if (!steps[j].fence) check_write_order(steps[j].layer, steps[k].layer);
      begin
        longint unsigned acked;
        acked = last_event(EV_B, steps[k].layer.span_low, steps[k].layer.span_high);
        `BZ_CHECK(acked != 0, $sformatf("%s: no output write acknowledged", steps[k].layer.name))
        if (acked > completed) completed = acked;
      end
    end
  endfunction

  // CHAINS
  function void chain_traffic();
    store.set_traffic(pick(1, 120), pick(1, 120), pick(0, 30), pick(0, 30), 1'(pick(0, 1)));
  endfunction

  function bz_tb_chain_step make_step(string name, kind_e kind, bz_tb_chain_step previous,
                                      bit after_fence, bit last);
    bz_tb_chain_step step;
    bz_tb_layer source;
    bit linked;
    bit fc;
    int unsigned flags;
    int bend;
    int out_words;
    step = new();
    fc = kind == KIND_FC || kind == KIND_BATCHED;
    linked = previous != null && one_in(3) && previous.layer.fc == fc &&
        (!fc || previous.shape.batch == 1);
    step.shape = shape_of_kind(kind, previous, linked);
    if (step.shape.c == 0) begin
      linked = 1'b0;
      step.shape = shape_of_kind(kind, previous, 1'b0);
    end
    step.kind = KIND_NAMES[kind];
    step.linked = linked;
    flags = (last || one_in(4)) ? FLAG_IRQ : 0;
    if (linked || one_in(4)) flags |= FLAG_BARRIER;
    step.ordered = (flags & FLAG_BARRIER) != 0 || after_fence;

    bend = fc ? pick(0, FC_BENDS - 1) : pick(0, 5);
    source = linked ? previous.layer : null;
    if (fc)
      step.layer = make_fc(
          name,
          step.shape,
          flags,
          bend,
          '{default: 0},
          0,
          1'b0,
          1'b1,
          0,
          linked ? source.out_addr : 0,
          linked ? source.out_row_stride : 0
      );
    else if (linked)
      step.layer = make_layer(
          name,
          step.shape,
          flags,
          bend,
          source.out_addr,
          source.out_row_stride,
          source.out_group_stride
      );
    else step.layer = make_layer(name, step.shape, flags, bend);

    if (scatter_regions(step.layer.desc)) tally.scattered++;
    else $display("%s: no random placement found, the builder's placement kept", name);
    if (fc) show_fc(step.layer, step.shape);
    else show_layer(step.layer, step.shape, passes_of(step.layer.desc));
    show_regions(step.layer);
    add_reads(step);

    tally.layers++;
    tally.kinds[kind]++;
    tally.linked += int'(linked);
    if (previous != null) tally.overlapping += int'(overlaps(step.layer.desc, previous.layer.desc));
    tally.barriers += int'((flags & FLAG_BARRIER) != 0);
    tally.shared_banks += int'(shares_bank(step.layer.desc));
    out_words = region_size(step.layer.desc, RG_OUT);
    tally.double_buffered += int'(out_words >= 2 * minimum_output(step.layer.desc));
    tally.streamed += int'((step.layer.desc[W_OPCODE] & FLAG_WSTREAM) != 0);
    return step;
  endfunction

  // Puts one chain into the ring a descriptor at a time, each doorbell as
  // soon as a slot is free or after a random pause, then checks every
  // output, record, order rule and counter.
  task run_chain(int index, int length);
    bz_tb_chain_step steps[$];
    bz_tb_chain_step previous;
    bit after_fence;
    bit halted;
    string what;

    what  = $sformatf("chain %0d", index);
    dense = one_in(4);
    chain_traffic();
    faults.events.delete();
    previous = null;
    after_fence = 1'b0;
    for (int k = 0; k < length; k++) begin
      bz_tb_chain_step step;
      if (k > 0 && k < length - 1 && one_in(6)) begin
        step = new();
        step.layer = make_fence(one_in(2));
        step.layer.name = $sformatf("%s fence %0d", what, k);
        step.fence = 1'b1;
        after_fence = 1'b1;
        tally.fences++;
      end else begin
        step = make_step($sformatf("%s.%0d", what, k), next_kind(), previous, after_fence,
                         k == length - 1);
        previous = step;
        after_fence = 1'b0;
      end
      steps.push_back(step);
      wait_room(watchdog_cycles);
      put(step.layer);
      chain_traffic();
      doorbell();
      if (one_in(3)) repeat (pick(1, 400)) @(posedge vif.clk);
    end

    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, $sformatf("%s: engine halted", what))
    check_queued();
    check_counters(what);
    counters_clear();
    expect_irq(32'h1 << IRQ_DONE, what);
    check_chain_order(steps);
  endtask

  // TOP_RANDOM
  // The seed picks shapes, foldings, placements and traffic, so each
  // registered test runs its own fixed set of chains. Chains are added until
  // every kind has run.
  task test_random();
    int unsigned chain_seed;
    int chains;
    if (!$value$plusargs("chain_seed=%d", chain_seed))
      if (!$value$plusargs("seed=%d", chain_seed)) chain_seed = 1;
    if (!$value$plusargs("chains=%d", chains)) chains = 3;
    chain_state = 64'h9e37_79b9_7f4a_7c15 * (longint'(chain_seed) + 1);
    tally = '{default: 0};
    ring_program(CHAIN_RING_LOG2);
    for (int index = 0; index < chains || tally.layers < KIND_COUNT; index++)
      run_chain(index, pick(4, MAX_CHAIN));

    $display(
        "random cover: %0d layers, %0d linked, %0d with BARRIER, %0d fences, %0d placed at random, %0d sharing a bank, %0d overlapping the layer before, %0d double-buffered outputs, %0d streamed",
        tally.layers, tally.linked, tally.barriers, tally.fences, tally.scattered,
        tally.shared_banks, tally.overlapping, tally.double_buffered, tally.streamed);
    for (int kind = 0; kind < KIND_COUNT; kind++)
      $display("random cover: %0d %s layers", tally.kinds[kind], KIND_NAMES[kind]);
    `BZ_CHECK(tally.layers >= KIND_COUNT, "random: fewer layers than kinds")
    `BZ_CHECK(
        tally.scattered > 0 && tally.linked > 0 && tally.barriers > 0 && tally.fences > 0 && tally.shared_banks > 0 && tally.overlapping > 0,
        "random: a chain cover point was not hit")
  endtask

endclass
