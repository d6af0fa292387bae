// Soak tests: wider random chains under bursty traffic, APB traffic beside running layers, paused fetching and a small network.
class bz_tb_top_soak_env extends bz_tb_top_dma_env;

  localparam int PAUSE_HOLD = 3000;  // cycles a paused engine must stay still

  bit storm_on = 1'b0;
  bit probe_on = 1'b0;
  int storm_phases = 0;
  int probes = 0;

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_soak_random": test_soak_random();
      "top_enable_pause": test_enable_pause();
      "top_net_layers": test_net_layers();
      "top_conv_ce2_s7": test_conv_ce2_s7();
      default: super.run_test(name);
    endcase
  endtask

  // TRAFFIC STORMS
  // Changes latency and backpressure every few cycles to a few thousand, so
  // bursts in flight see different latencies and readies stay low for long
  // stretches. The read latency is taken at the AR handshake, so one ID
  // still returns in order.
  task traffic_storm();
    while (storm_on) begin
      case ($urandom_range(
          0, 4
      ))
        0: store.set_traffic($urandom_range(0, 4), $urandom_range(0, 4), 0, 0, 1'($urandom));
        1:
        store.set_traffic($urandom_range(200, 900), $urandom_range(100, 700), $urandom_range(0, 20),
                          $urandom_range(0, 20), 1'($urandom));
        2:
        store.set_traffic($urandom_range(1, 100), $urandom_range(1, 100), $urandom_range(60, 95),
                          $urandom_range(50, 90), 1'($urandom));
        3: begin
          store.set_traffic($urandom_range(1, 300), $urandom_range(1, 300), 0, 0, 1'($urandom));
          store.ar_stall_pct = $urandom_range(0, 1) * 97;
          store.aw_stall_pct = $urandom_range(0, 1) * 97;
          store.w_stall_pct = $urandom_range(0, 1) * 97;
          store.r_gap_pct = $urandom_range(0, 1) * 97;
        end
        default:
        store.set_traffic($urandom_range(0, 600), $urandom_range(0, 600), $urandom_range(0, 95),
                          $urandom_range(0, 95), 1'($urandom));
      endcase
      storm_phases++;
      repeat ($urandom_range(1, 3000)) @(posedge vif.clk);
    end
  endtask

  // APB PROBES
  // Register accesses between the ring writes and polls of the test, each
  // with a value that does not depend on the timing of the layers. Counters
  // are left alone, because a CNT_LO read latches the CNT_HI that the
  // counter check reads.
  task apb_probe(bit pausing);
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] config_value;
    config_value = {8'(ppu_lanes), 8'(glb_banks), 8'(array_cols), 8'(array_rows)};
    case ($urandom_range(
        0, 13
    ))
      0: reg_expect(REG_ID, BZ_ID_VALUE, "probe");
      1: reg_expect(REG_CONFIG, config_value, "probe");
      2: begin
        reg_read(REG_CTRL, data);
        `BZ_CHECK(data[31:1] == 0 && (pausing || data[CTRL_ENABLE]), $sformatf(
                  "probe: CTRL reads %h", data))
      end
      3: begin
        reg_read(REG_STATUS, data);
        `BZ_CHECK(data[31:1] == 0, $sformatf("probe: STATUS reads %h", data))
      end
      4: reg_expect(REG_RING_SIZE, ring_log2, "probe");
      5: begin
        reg_read(REG_RING_HEAD, data);
        `BZ_CHECK(data < ring_slots(), $sformatf("probe: RING_HEAD reads %h", data))
      end
      6: begin
        reg_read(REG_RING_TAIL, data);
        `BZ_CHECK(data < ring_slots(), $sformatf("probe: RING_TAIL reads %h", data))
      end
      7: begin
        reg_read(REG_IRQ_STATUS, data);
        `BZ_CHECK((data & ~(32'h1 << IRQ_DONE)) == 0, $sformatf("probe: IRQ_STATUS reads %h", data))
      end
      8: begin
        reg_write(REG_IRQ_ENABLE, 32'h7);
        reg_expect(REG_IRQ_ENABLE, 32'h7, "probe");
      end
      9: begin
        reg_write(REG_IRQ_ENABLE, 32'h0, 1'b1, 4'b0111);
        reg_expect(REG_IRQ_ENABLE, 32'h7, "probe after a partial strobe");
      end
      10: begin
        reg_write(REG_STATUS, 32'h0, 1'b1);
        reg_read(12'h02c, data, 1'b1);
      end
      11: begin
        reg_expect(REG_RING_BASE_LO, RING_ADDR[31:0], "probe");
        reg_expect(REG_REC_BASE_HI, {24'h0, RECORD_ADDR[39:32]}, "probe");
      end
      12:
      reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * $urandom_range(0, NUM_COUNTERS - 1) + 4), data);
      default: begin
        reg_expect(REG_ERR_INFO, 0, "probe");
        reg_expect(REG_ERR_ADDR_LO, 0, "probe");
      end
    endcase
    probes++;
  endtask

  task apb_prober(bit pausing);
    while (probe_on) begin
      repeat ($urandom_range(1, 400)) @(posedge vif.clk);
      if (probe_on) apb_probe(pausing);
    end
  endtask

  // TOP_SOAK_RANDOM
  // The chains of top_random with wider shapes, pads up to 7 and up to
  // eight products, under traffic storms and APB probes.
  task test_soak_random();
    int unsigned chain_seed;
    int chains;
    if (!$value$plusargs("chain_seed=%d", chain_seed))
      if (!$value$plusargs("seed=%d", chain_seed)) chain_seed = 1;
    if (!$value$plusargs("chains=%d", chains)) chains = 3;
    chain_state = 64'h5bd1_e995_2545_f491 * (longint'(chain_seed) + 1);
    extra_channels = small_build() ? 8 : 24;
    extra_size = small_build() ? 6 : 12;
    max_pad = 7;
    max_products = 8;
    tally = '{default: 0};
    ring_program(pick(3, 4));

    storm_on = 1'b1;
    probe_on = 1'b1;
    fork
      traffic_storm();
      apb_prober(1'b0);
    join_none
    for (int index = 0; index < chains || tally.layers < KIND_COUNT; index++)
      run_chain(index, pick(4, MAX_CHAIN));
    storm_on = 1'b0;
    probe_on = 1'b0;
    wait fork;

    $display("soak cover: %0d layers, %0d linked, %0d streamed, %0d traffic phases, %0d APB probes",
             tally.layers, tally.linked, tally.streamed, storm_phases, probes);
    for (int kind = 0; kind < KIND_COUNT; kind++)
      $display("soak cover: %0d %s layers", tally.kinds[kind], KIND_NAMES[kind]);
    `BZ_CHECK(tally.layers >= KIND_COUNT && storm_phases > 0 && probes > 0,
              "soak: a cover point was not hit")
  endtask

  // TOP_ENABLE_PAUSE
  // Puts a whole chain into the ring and rings once, then clears ENABLE at
  // random points. The engine must run exactly the descriptors it fetched,
  // go idle and stay idle until ENABLE is set again. Descriptors fetched are
  // counted from the descriptor beats on R since the chain was put, four
  // per descriptor.
  task pause_fetching(string what, int first_order, longint unsigned first_beats, output int left);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] held;
    longint unsigned start;
    longint unsigned beats;
    int completed;

    reg_read(REG_RING_HEAD, head);
    completed = (int'(head) - first_order % ring_slots() + ring_slots()) % ring_slots();
    reg_write(REG_CTRL, 32'h0);
    start = vif.cycle;
    do begin
      repeat (POLL_CYCLES) @(posedge vif.clk);
      reg_read(REG_STATUS, status);
    end while (status[STATUS_BUSY] && vif.cycle - start < watchdog_cycles / 2);
    `BZ_CHECK(!status[STATUS_BUSY], $sformatf("%s: BUSY after ENABLE was cleared", what))
    `BZ_CHECK(!status[STATUS_HALTED], $sformatf("%s: HALTED while paused", what))

    reg_read(REG_RING_HEAD, head);
    beats = vif.desc_beats;
    $display("%s: %0d descriptors completed after ENABLE was cleared", what,
             (int'(head) - first_order % ring_slots() + ring_slots()) % ring_slots() - completed);
    completed = (int'(head) - first_order % ring_slots() + ring_slots()) % ring_slots();
    left = ring_tail - first_order - completed;
    `BZ_CHECK(beats - first_beats == 4 * longint'(completed),
              $sformatf("%s: idle with %0d descriptors completed and %0d descriptor beats read",
                        what, completed, beats - first_beats))
    repeat (PAUSE_HOLD) @(posedge vif.clk);
    reg_read(REG_RING_HEAD, held);
    reg_read(REG_STATUS, status);
    `BZ_CHECK(held == head && vif.desc_beats == beats && !status[STATUS_BUSY],
              $sformatf("%s: head %0d to %0d, %0d descriptor beats and STATUS %h while paused",
                        what, head, held, vif.desc_beats - beats, status))
    check_completed(int'(held));
    reg_write(REG_CTRL, 32'h1 << CTRL_ENABLE);
  endtask

  task test_enable_pause();
    int unsigned chain_seed;
    int chains;
    int paused_short;
    if (!$value$plusargs("chain_seed=%d", chain_seed))
      if (!$value$plusargs("seed=%d", chain_seed)) chain_seed = 1;
    if (!$value$plusargs("chains=%d", chains)) chains = 4;
    chain_state = 64'h2545_f491_4f6c_dd1d * (longint'(chain_seed) + 1);
    tally = '{default: 0};
    paused_short = 0;
    ring_program(4);
    probe_on = 1'b1;
    fork
      apb_prober(1'b1);
    join_none

    for (int index = 0; index < chains || tally.layers < KIND_COUNT; index++) begin
      bz_tb_chain_step steps[$];
      bz_tb_chain_step previous;
      string what;
      bit halted;
      int length;
      int first_order;
      int pauses;
      longint unsigned first_beats;
      what   = $sformatf("chain %0d", index);
      length = pick(4, MAX_CHAIN);
      dense  = one_in(4);
      chain_traffic();
      faults.events.delete();
      previous = null;
      first_order = ring_tail;
      first_beats = vif.desc_beats;
      for (int k = 0; k < length; k++) begin
        bz_tb_chain_step step;
        step =
            make_step($sformatf("%s.%0d", what, k), next_kind(), previous, 1'b0, k == length - 1);
        previous = step;
        steps.push_back(step);
        put(step.layer);
      end
      doorbell();

      // The first pause comes early, so descriptors are left behind it
      pauses = pick(1, 3);
      for (int pause = 0; pause < pauses; pause++) begin
        int left;
        repeat (pause == 0 ? pick(0, 400) : pick(0, 4000)) @(posedge vif.clk);
        pause_fetching($sformatf("%s pause %0d", what, pause), first_order, first_beats, left);
        paused_short += int'(left > 0);
      end

      wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
      `BZ_CHECK(!halted, $sformatf("%s: engine halted", what))
      check_queued();
      check_counters(what);
      counters_clear();
      expect_irq(32'h1 << IRQ_DONE, what);
      check_chain_order(steps);
    end
    probe_on = 1'b0;
    wait fork;

    $display("pause cover: %0d layers, %0d pauses with descriptors left, %0d APB probes",
             tally.layers, paused_short, probes);
    `BZ_CHECK(paused_short > 0, "pause: no pause left descriptors behind")
  endtask

  // TOP_NET_LAYERS
  // A small network in one ring, each layer reading the output of the one
  // before: a 7x7 stride-2 stem with 3x3 max pooling on a 64x64 RGB image,
  // a depthwise and a pointwise layer, a strided 4-bit layer, a residual
  // layer, a channel-doubling layer and a 1x1 layer with 2x2 average
  // pooling. Two classifier layers follow on their own inputs.
  task test_net_layers();
    shape_t shapes[$];
    bz_tb_layer previous;
    bit halted;

    shapes.push_back(with_pool(conv_shape(3, 24, 64, 64, 7, 2, 3), 3, 2, 1, 1'b0));
    shapes.push_back(depthwise_shape(24, 16, 16, 3, 1, 1));
    shapes.push_back(conv_shape(24, 48, 16, 16, 1, 1, 0));
    shapes.push_back(conv_shape(48, 64, 16, 16, 3, 2, 1));
    shapes[$].w4 = 1;
    shapes.push_back(conv_shape(64, 64, 8, 8, 3, 1, 1));
    shapes[$].residual = 1;
    shapes.push_back(conv_shape(64, 128, 8, 8, 3, 1, 1));
    shapes.push_back(with_pool(conv_shape(128, 96, 8, 8, 1, 1, 0), 2, 2, 0, 1'b1));

    ring_program(4);
    store.set_traffic(120, 60, 10, 10, 1'b1);
    storm_on = 1'b1;
    fork
      traffic_storm();
    join_none
    previous = null;
    foreach (shapes[i]) begin
      bz_tb_layer layer;
      string name;
      name = $sformatf("net %0d", i);
      if (previous == null) layer = make_layer(name, shapes[i], 0, 0);
      else
        layer = make_layer(
            name,
            shapes[i],
            FLAG_BARRIER,
            0,
            previous.out_addr,
            previous.out_row_stride,
            previous.out_group_stride
        );
      show_layer(layer, shapes[i], passes_of(layer.desc));
      put(layer);
      previous = layer;
    end
    begin
      shape_t classifier;
      bz_tb_layer layer;
      classifier = fc_shape(1024, 250, 1, 1);
      layer = make_fc("net fc", classifier, 0, 0);
      show_fc(layer, classifier);
      put(layer);
      classifier = fc_shape(384, 100, 3, 12);
      classifier.w4 = 1;
      layer = make_fc("net batched fc", classifier, FLAG_IRQ, 0);
      show_fc(layer, classifier);
      put(layer);
    end
    doorbell();
    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    storm_on = 1'b0;
    wait fork;
    `BZ_CHECK(!halted, "net: engine halted")
    check_queued();
    check_counters("net");
    expect_irq(32'h1 << IRQ_DONE, "net");
  endtask

  // TOP_CONV_CE2_S7
  // A convolution that hung in top_random_s1 on seed 4005, run with the
  // mapper's folding, which is ce 2 on a 7-tap row, the largest S that rule
  // SPAD allows with ce 2. To reduce a case, plusargs replace the shape, the
  // folding and the buffer regions, and +runs repeats it under the traffic
  // settings of top_random:
  // +shape=C,M,H,W,R,S,U,top,bottom,left,right +fold=p4,ce,rows,cols,tile_h
  // +regions=ifmap_base,ifmap_size,weight_base,weight_size,param_base,param_size,out_base,out_size
  // A zero fold field keeps the mapper's choice.
  task test_conv_ce2_s7();
    int v[11];
    int fold[5];
    int region[8];
    int runs;
    int unsigned runs_seed;
    bit given;
    string text;
    shape_t shape;
    v = '{16, 27, 20, 28, 6, 7, 1, 2, 3, 4, 1};
    fold = '{0, 0, 0, 0, 0};
    region = '{0, 0, 0, 0, 0, 0, 0, 0};
    given = 1'b0;
    if ($value$plusargs("shape=%s", text)) begin
      void'($sscanf(
          text,
          "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10]
      ));
      given = 1'b1;
    end
    if ($value$plusargs("fold=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d,%d,%d", fold[0], fold[1], fold[2], fold[3], fold[4]));
      given = 1'b1;
    end
    if ($value$plusargs("regions=%s", text))
      void'($sscanf(
          text,
          "%d,%d,%d,%d,%d,%d,%d,%d",
          region[0],
          region[1],
          region[2],
          region[3],
          region[4],
          region[5],
          region[6],
          region[7]
      ));
    if (!$value$plusargs("runs=%d", runs)) runs = 1;
    if (!$value$plusargs("seed=%d", runs_seed)) runs_seed = 1;
    chain_state = 64'h9e37_79b9_7f4a_7c15 * (longint'(runs_seed) + 1);
    shape = shape_of(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10]);
    shape.tile_h = fold[4];
    fold_preset = '{fold[0], fold[1], fold[2], fold[3]};
    ring_program(3);

    for (int run = 0; run < runs; run++) begin
      bz_tb_layer layer;
      bit halted;
      string what;
      what  = $sformatf("ce2_s7 %0d", run);
      layer = make_layer(what, shape, FLAG_IRQ, 6);
      if (region[1] != 0) begin
        foreach (layer.desc[i]) if (i >= W_REGION && i < W_REGION + REGIONS) layer.desc[i] = 0;
        layer.desc[W_REGION+RG_IFMAP] = {16'(region[1]), 16'(region[0])};
        layer.desc[W_REGION+RG_WEIGHT] = {16'(region[3]), 16'(region[2])};
        layer.desc[W_REGION+RG_PARAM] = {16'(region[5]), 16'(region[4])};
        layer.desc[W_REGION+RG_OUT] = {16'(region[7]), 16'(region[6])};
        `BZ_CHECK(bz_model_check_desc(layer.desc) == 0, $sformatf(
                                                            "%s: regions refused (detail %0d)",
                                                            what, bz_model_check_desc(layer.desc)))
      end
      show_layer(layer, shape, passes_of(layer.desc));
      show_regions(layer);
      if (!given)
        `BZ_CHECK(field(layer.desc[W_FOLD], 4, 4) == 2, $sformatf(
                  "%s: the mapper chose ce %0d, not 2", what, field(layer.desc[W_FOLD], 4, 4)))
      if (run == 0) store.set_traffic(8, 8, 10, 10, 1'b1);
      else chain_traffic();
      $display("%s: read latency %0d, write latency %0d, stall %0d%%, gap %0d%%, interleave %0d",
               what, store.read_latency, store.write_latency, store.ar_stall_pct, store.r_gap_pct,
               store.r_interleave);
      put(layer);
      doorbell();
      wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
      `BZ_CHECK(!halted, $sformatf("%s: engine halted", what))
      check_queued();
      check_counters(what);
      counters_clear();
      expect_irq(32'h1 << IRQ_DONE, what);
    end
  endtask

endclass
