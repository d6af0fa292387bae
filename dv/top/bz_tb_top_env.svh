// Mode, counter and performance tests of the top-level testbench.
class bz_tb_top_env extends bz_tb_top_fc;

  localparam int unsigned CLAMP_CLIP = 32'h0000_46d8;  // -40 to 70
  localparam int KERNEL_CLASS_TOP[4] = '{1, 3, 7, 11};  // largest R or S of each class
  localparam int SEEDED_WRITES = 24;  // random register writes of top_regs

  int unsigned clamp_cycle[$];  // clamps taken in turn by run_batches when not empty

  // TOP_REGS
  task test_regs();
    logic [APB_DATA_W-1:0] data;
    logic [APB_ADDR_W-1:0] read_only[$];
    logic [APB_ADDR_W-1:0] unlisted[$];
    logic [APB_DATA_W-1:0] config_value;

    reset_with_access(3, "top_regs");
    config_value = {8'(ppu_lanes), 8'(glb_banks), 8'(array_cols), 8'(array_rows)};

    // Reset values
    reg_expect(REG_ID, BZ_ID_VALUE, "reset");
    reg_expect(REG_CONFIG, config_value, "reset");
    reg_expect(REG_CTRL, 0, "reset");
    reg_expect(REG_STATUS, 0, "reset");
    reg_expect(REG_RING_BASE_LO, 0, "reset");
    reg_expect(REG_RING_BASE_HI, 0, "reset");
    reg_expect(REG_RING_SIZE, 1, "reset");
    reg_expect(REG_RING_TAIL, 0, "reset");
    reg_expect(REG_RING_HEAD, 0, "reset");
    reg_expect(REG_REC_BASE_LO, 0, "reset");
    reg_expect(REG_REC_BASE_HI, 0, "reset");
    reg_expect(REG_IRQ_STATUS, 0, "reset");
    reg_expect(REG_IRQ_ENABLE, 0, "reset");
    reg_expect(REG_ERR_INFO, 0, "reset");
    reg_expect(REG_ERR_INDEX, 0, "reset");
    reg_expect(REG_ERR_ADDR_LO, 0, "reset");
    reg_expect(REG_ERR_ADDR_HI, 0, "reset");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(8 * i), 0, $sformatf("reset CNT_LO[%0d]", i));
      reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(8 * i + 4), 0, $sformatf("reset CNT_HI[%0d]", i));
    end
    `BZ_CHECK(!vif.irq, "o_irq high after reset")

    // Read-write fields and unused bits
    reg_write(REG_RING_BASE_LO, '1);
    reg_expect(REG_RING_BASE_LO, 32'hffff_ff80, "RING_BASE_LO");
    reg_write(REG_RING_BASE_HI, '1);
    reg_expect(REG_RING_BASE_HI, 32'hff, "RING_BASE_HI");
    reg_write(REG_REC_BASE_LO, '1);
    reg_expect(REG_REC_BASE_LO, 32'hffff_ffe0, "REC_BASE_LO");
    reg_write(REG_REC_BASE_HI, 32'h1234_5678);
    reg_expect(REG_REC_BASE_HI, 32'h78, "REC_BASE_HI");
    reg_write(REG_IRQ_ENABLE, '1);
    reg_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 0);
    reg_write(REG_RING_SIZE, 0);
    reg_expect(REG_RING_SIZE, 1, "RING_SIZE below the range");
    reg_write(REG_RING_SIZE, 31);
    reg_expect(REG_RING_SIZE, 15, "RING_SIZE above the range");
    reg_write(REG_RING_SIZE, 32'hffff_ffe7);
    reg_expect(REG_RING_SIZE, 7, "RING_SIZE unused bits");
    reg_write(REG_RING_TAIL, 32'hffff_1234);
    reg_expect(REG_RING_TAIL, 32'h1234, "RING_TAIL");

    // Seeded writes to the read-write registers, read back in random order
    begin
      logic [APB_ADDR_W-1:0] addresses[7];
      logic [APB_DATA_W-1:0] expected [7];
      logic [APB_DATA_W-1:0] checksum;
      addresses = '{
          REG_RING_BASE_LO,
          REG_RING_BASE_HI,
          REG_RING_SIZE,
          REG_RING_TAIL,
          REG_REC_BASE_LO,
          REG_REC_BASE_HI,
          REG_IRQ_ENABLE
      };
      expected = '{32'hffff_ff80, 32'hff, 7, 32'h1234, 32'hffff_ffe0, 32'h78, 0};
      checksum = 0;
      repeat (SEEDED_WRITES) begin
        int pick;
        pick = $urandom_range(0, 6);
        data = $urandom();
        checksum = {checksum[APB_DATA_W-2:0], checksum[APB_DATA_W-1]} ^ data;
        reg_write(addresses[pick], data);
        case (addresses[pick])
          REG_RING_BASE_LO: expected[pick] = data & 32'hffff_ff80;
          REG_RING_BASE_HI, REG_REC_BASE_HI: expected[pick] = data & 32'hff;
          REG_RING_SIZE:
          expected[pick] = data[4:0] == 5'd0 ? 1 : data[4:0] > 5'd15 ? 15 : 32'(data[4:0]);
          REG_RING_TAIL: expected[pick] = data & 32'hffff;
          REG_REC_BASE_LO: expected[pick] = data & 32'hffff_ffe0;
          default: expected[pick] = data & 32'h7;
        endcase

        // A ring base or size write clears head and tail
        if (addresses[pick] inside {REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE})
          expected[3] = 0;
        if ($urandom_range(0, 2) == 0) begin
          int check;
          check = $urandom_range(0, 6);
          reg_expect(addresses[check], expected[check], "seeded read-write register");
        end
      end
      foreach (addresses[i]) reg_expect(addresses[i], expected[i], "seeded read-write register");
      reg_expect(REG_RING_HEAD, 0, "RING_HEAD after seeded writes");
      $display("top_regs: %0d seeded register writes, data checksum %08h", SEEDED_WRITES, checksum);
      reg_write(REG_IRQ_ENABLE, 0);
    end

    // With head equal to tail, ENABLE starts no fetch
    reg_write(REG_RING_TAIL, 0);
    reg_write(REG_CTRL, 32'h1 << CTRL_ENABLE);
    reg_expect(REG_CTRL, 32'h1, "CTRL.ENABLE");
    reg_write(REG_CTRL, 0);
    reg_expect(REG_CTRL, 0, "CTRL cleared");

    // A ring base or size write clears head and tail
    reg_write(REG_RING_TAIL, 3);
    reg_write(REG_RING_BASE_LO, 32'h0000_1000);
    reg_expect(REG_RING_TAIL, 0, "tail after a ring base write");
    reg_write(REG_RING_TAIL, 2);
    reg_write(REG_RING_SIZE, 4);
    reg_expect(REG_RING_TAIL, 0, "tail after a ring size write");
    reg_expect(REG_RING_HEAD, 0, "head after a ring size write");

    // Partial strobes change nothing
    reg_write(REG_RING_BASE_LO, 32'h0000_2000);
    reg_write(REG_RING_BASE_LO, 32'h0000_4000, 1'b1, 4'b0111);
    reg_write(REG_RING_BASE_LO, 32'h0000_4000, 1'b1, 4'b0000);
    reg_expect(REG_RING_BASE_LO, 32'h0000_2000, "RING_BASE_LO after partial strobes");
    reg_write(REG_IRQ_ENABLE, 32'h7, 1'b1, 4'b1110);
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a partial strobe");

    // Read-only registers
    read_only = '{
        REG_ID,
        REG_CONFIG,
        REG_STATUS,
        REG_RING_HEAD,
        REG_ERR_INFO,
        REG_ERR_INDEX,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI,
        REG_COUNTER_BASE,
        12'h14c
    };
    foreach (read_only[i]) reg_write(read_only[i], '1, 1'b1);
    reg_expect(REG_ID, BZ_ID_VALUE, "ID after a write");
    reg_expect(REG_CONFIG, config_value, "CONFIG after a write");
    reg_expect(REG_STATUS, 0, "STATUS after a write");
    reg_expect(REG_RING_HEAD, 0, "RING_HEAD after a write");
    reg_expect(REG_ERR_INFO, 0, "ERR_INFO after a write");
    reg_expect(REG_COUNTER_BASE, 0, "CNT_LO[0] after a write");

    // Addresses that are not listed
    unlisted = '{12'h02c, 12'h038, 12'h03c, 12'h050, 12'h0fc, 12'h150, 12'h800, 12'hffc};
    foreach (unlisted[i]) begin
      reg_read(unlisted[i], data, 1'b1);
      reg_write(unlisted[i], '1, 1'b1);
    end

    // Abort while idle, W1C and the interrupt mask
    reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    repeat (4) @(posedge vif.clk);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE, "ABORT_DONE after an idle abort");
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "HALTED after an idle abort");
    reg_expect(REG_CTRL, 0, "CTRL.ABORT reads zero");
    `BZ_CHECK(!vif.irq, "o_irq high with IRQ_ENABLE zero")
    reg_write(REG_IRQ_ENABLE, 32'h3);
    repeat (2) @(posedge vif.clk);
    `BZ_CHECK(!vif.irq, "o_irq high with ABORT_DONE masked")
    reg_write(REG_IRQ_ENABLE, 32'h7);
    repeat (2) @(posedge vif.clk);
    `BZ_CHECK(vif.irq, "o_irq low with ABORT_DONE enabled")
    reg_write(REG_IRQ_STATUS, 32'h3);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE, "W1C of other bits");
    expect_irq(32'h1 << IRQ_ABORT_DONE, "idle abort");
    reg_write(REG_CTRL, 32'h1 << CTRL_RESUME);
    repeat (4) @(posedge vif.clk);
    reg_expect(REG_STATUS, 0, "STATUS after RESUME");
    reg_write(REG_CTRL, 32'h1 << CTRL_RESUME);
    reg_expect(REG_STATUS, 0, "RESUME while not halted");
    reg_write(REG_CTRL, 32'h1 << CTRL_CNT_CLEAR);
    reg_expect(REG_CTRL, 0, "CTRL.CNT_CLEAR reads zero");

    // Another reset, then the registers are back at their reset values
    reset_with_access(2, "second reset");
    reg_expect(REG_RING_BASE_LO, 0, "RING_BASE_LO after reset");
    reg_expect(REG_RING_SIZE, 1, "RING_SIZE after reset");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  endtask

  // TOP_CONV_ONE
  task test_conv_one();
    bz_tb_layer layer;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    bit halted;

    ring_program(2);
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_CNT_CLEAR));
    bz_model_counter_clear();
    layer = make_conv("conv_one", conv_shape(8, 8, 8, 8, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();

    // Ring registers are locked while busy
    reg_read(REG_STATUS, status);
    `BZ_CHECK(status[STATUS_BUSY], "STATUS.BUSY clear after the doorbell")
    if (status[STATUS_BUSY]) begin
      reg_write(REG_RING_BASE_LO, 32'h0000_8000, 1'b1);
      reg_write(REG_RING_SIZE, 5, 1'b1);
      reg_write(REG_REC_BASE_LO, 32'h0000_8000, 1'b1);
      reg_expect(REG_RING_SIZE, 2, "RING_SIZE after a write while busy");
    end

    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "conv_one: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "conv_one");
    reg_expect(REG_STATUS, 0, "STATUS after the layer");
    check_queued();
    check_counters("conv_one");
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * CNT_CYCLES), low);
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * CNT_CYCLES + 4), high);
    `BZ_CHECK({high, low} > 0, "CYCLES counter zero after a layer")
  endtask

  // LAYER BATCHES
  // Runs a list of layers in batches of one to four under random traffic
  // per batch. Every fifth layer keeps the mapper's folding and the others
  // are bent, with the cases hit added to the cover counts.
  task run_batches(string what, shape_t shapes[$], int unsigned flags, inout cover_t hits,
                   input int unsigned clamp = 0);
    int index = 0;
    while (index < shapes.size()) begin
      int batch;
      batch = $urandom_range(1, 4);
      store.set_traffic($urandom_range(1, 60), $urandom_range(1, 60), $urandom_range(0, 25),
                        $urandom_range(0, 25), 1'($urandom_range(0, 1)));
      for (int k = 0; k < batch && index < shapes.size(); k++) begin
        bz_tb_layer layer;
        passes_t passes;
        bit last;
        last = k == batch - 1 || index == shapes.size() - 1;
        if (clamp_cycle.size() > 0) clamp = clamp_cycle[index%clamp_cycle.size()];
        layer = make_layer(
            $sformatf(
                "%s %0d", what, index
            ),
            shapes[index],
            flags | (last ? FLAG_IRQ : 0),
            index % 5,
            0,
            0,
            0,
            0,
            clamp
        );
        passes = passes_of(layer.desc);
        show_layer(layer, shapes[index], passes);
        hits.layers++;
        hits.vertical += int'(passes.vertical > 1);
        hits.horizontal += int'(passes.horizontal > 1);
        hits.wraps += int'(passes.wrap);
        hits.tiled += int'(passes.tiles > 1);
        hits.odd_channels += int'(shapes[index].c % 4 != 0 || shapes[index].m % 4 != 0);
        ring_put(layer);
        index++;
      end
      run_queued(watchdog_cycles, what);
      expect_irq(32'h1 << IRQ_DONE, {what, " batch"});
    end
  endtask

  function void show_layer(bz_tb_layer layer, shape_t shape, passes_t passes);
    $display(
        "%s: %s C %0d M %0d H %0d W %0d R %0d S %0d U %0d pads %0d %0d %0d %0d%s, p4 %0d ce %0d rows %0d cols %0d tile_h %0d, passes %0d x %0d%s",
        layer.name, shape.opcode == OP_DWCONV ? "DWCONV" : "CONV", shape.c, shape.m, shape.h,
        shape.w, shape.r, shape.s, shape.u, shape.pad_top, shape.pad_bottom, shape.pad_left,
        shape.pad_right, shape.pool_window != 0 ? $sformatf
        (", pool %0d/%0d/%0d%s", shape.pool_window, shape.pool_stride, shape.pool_pad,
         shape.pool_avg != 0 ? " avg" : " max") : "", field(layer.desc[W_FOLD], 0, 3), field(
        layer.desc[W_FOLD], 4, 4), field(layer.desc[W_FOLD], 8, 5), field(layer.desc[W_FOLD], 16, 5
        ), field(layer.desc[W_TILE], 0, 16), passes.vertical, passes.horizontal,
        passes.wrap ? ", wraps" : "");
  endfunction

  function void show_cover(string what, cover_t hits);
    $display(
        "%s cover: %0d layers, %0d with several vertical passes, %0d several horizontal, %0d wrapping, %0d tiled, %0d odd channel counts",
        what, hits.layers, hits.vertical, hits.horizontal, hits.wraps, hits.tiled,
        hits.odd_channels);
  endfunction

  // TOP_CONV_SHAPES
  task test_conv_shapes();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/conv_shapes.json", OP_CONV, shapes);
    ring_program(3);
    run_batches("conv_shapes", shapes, 0, hits);
    show_cover("conv_shapes", hits);
    `BZ_CHECK(
        hits.vertical > 0 && hits.horizontal > 0 && hits.wraps > 0 && hits.tiled > 0 && hits.odd_channels > 0,
        "a folding cover point of top_conv_shapes was not hit")
  endtask

  // TOP_CONV_B2B
  task test_conv_b2b();
    bz_tb_layer first;
    bz_tb_layer second;
    bz_tb_layer dependent;
    bz_tb_layer others[$];
    bit halted;
    int out_base;
    int out_size;

    ring_program(2);
    first = make_conv("b2b first", conv_shape(8, 12, 10, 10, 3, 1, 1), 0, 0);
    out_base = region_base(first.desc, RG_OUT);
    out_size = region_size(first.desc, RG_OUT);
    second = make_conv("b2b second", conv_shape(12, 8, 9, 11, 3, 1, 1), 0, 0, 0, 0, 0, out_base);
    `BZ_CHECK(regions_overlap(second.desc, out_base, out_size),
                  "b2b: second layer's GLB regions miss the first layer's output region")
    dependent = make_conv(
        "b2b dependent",
        conv_shape(
            12, 8, first.e, first.f, 3, 1, 1
        ),
        FLAG_BARRIER,
        0,
        first.out_addr,
        first.out_row_stride,
        first.out_group_stride
    );

    // Three layers fill the ring, then more wrap around it
    ring_put(first);
    ring_put(second);
    ring_put(dependent);
    doorbell();
    others.push_back(make_fence(1'b1));
    others.push_back(make_conv("b2b fourth", conv_shape(4, 4, 6, 6, 1, 1, 0), 0, 2));
    others.push_back(make_conv("b2b fifth", conv_shape(6, 7, 7, 5, 2, 1, 0), 0, 0));
    others.push_back(make_conv("b2b sixth", conv_shape(16, 8, 6, 6, 3, 1, 1), FLAG_IRQ, 1));
    foreach (others[i]) begin
      wait_room(watchdog_cycles);
      ring_put(others[i]);
      doorbell();
    end
    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "b2b: engine halted")
    check_queued();
    check_counters("b2b");
    `BZ_CHECK(vif.irq, "b2b: o_irq low at the end")
    reg_write(REG_IRQ_STATUS, '1);
  endtask

  // TOP_RESET
  task test_reset();
    bz_tb_layer layer;
    bz_tb_layer busy[$];
    longint unsigned start;
    bit hit;
    bit halted;

    store.set_traffic(40, 80, 10, 10, 1'b1);
    ring_program(2);
    busy.push_back(make_conv("reset first", conv_shape(16, 16, 14, 14, 3, 1, 1), 0, 0));
    busy.push_back(make_conv("reset second", conv_shape(16, 16, 14, 14, 3, 1, 1), 0, 0));
    foreach (busy[i]) ring_put(busy[i]);
    doorbell();

    // Reset once reads and writes are both outstanding
    start = vif.cycle;
    hit   = 1'b0;
    while (vif.cycle - start < watchdog_cycles / 2) begin
      @(negedge vif.clk);
      if (store.reads_outstanding > 0 && store.writes_outstanding > 0) begin
        hit = 1'b1;
        break;
      end
    end
    `BZ_CHECK(hit, "reads and writes never outstanding together before the reset")
    $display("reset at cycle %0d with %0d reads and %0d writes outstanding", vif.cycle,
             store.reads_outstanding, store.writes_outstanding);
    reset_with_access(5, "reset in traffic");
    queued.delete();
    `BZ_CHECK(store.reads_outstanding == 0 && store.writes_outstanding == 0,
              "memory model kept transactions over reset")
    reg_expect(REG_STATUS, 0, "STATUS after reset in traffic");
    reg_expect(REG_RING_HEAD, 0, "RING_HEAD after reset in traffic");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset in traffic");
    begin
      longint unsigned address_cycles;
      address_cycles = vif.address_cycles;
      repeat (100) @(posedge vif.clk);
      `BZ_CHECK(vif.address_cycles == address_cycles,
                "AXI traffic started after reset without ENABLE")
    end

    // A clean layer
    store.set_traffic(10, 10, 10, 10, 1'b1);
    ring_program(2);
    layer = make_conv("after reset", conv_shape(8, 12, 9, 9, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();
    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "after reset: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "after reset");
    check_queued();
    check_counters("after reset");
  endtask

  // TOP_ILLEGAL
  // One descriptor per legality rule, each broken from a legal mapped layer.
  task test_illegal();
    bz_tb_layer first;
    bz_tb_layer final_layer;
    bz_tb_layer base;
    bz_tb_layer bad[$];
    bit halted;

    ring_program(4);
    first = make_conv("before", conv_shape(8, 8, 6, 6, 3, 1, 1), 0, 0);
    base = make_conv("base", conv_shape(32, 8, 6, 6, 3, 1, 1), 0, 0);
    final_layer = make_conv("after", conv_shape(8, 4, 7, 7, 3, 1, 1), FLAG_IRQ, 0);

    for (int rule = 1; rule <= 8; rule++) begin
      bz_tb_layer layer;
      int detail;
      layer = new();
      layer.name = $sformatf("illegal rule %0d", rule);
      layer.desc = base.desc;
      layer.has_output = 1'b0;
      case (rule)
        1: layer.desc[W_OPCODE] = with_field(layer.desc[W_OPCODE], 0, 8, 32'h05);
        2: layer.desc[W_KERNEL] |= 32'h1 << 31;
        3: layer.desc[W_KERNEL] = with_field(layer.desc[W_KERNEL], 0, 16, 2);
        4: layer.desc[W_OUTPUT] += 1;
        5: layer.desc[W_FOLD] = with_field(layer.desc[W_FOLD], 0, 3, 5);
        6: layer.desc[W_FOLD] = with_field(layer.desc[W_FOLD], 4, 4, 8);
        7:
        layer.desc[W_REGION+RG_OUT] =
            with_field(layer.desc[W_REGION+RG_OUT], 0, 16, glb_banks * BANK_WORDS - 1);
        8:
        layer.desc[W_REGION+RG_OUT] =
            with_field(layer.desc[W_REGION+RG_OUT], 0, 16, region_base(layer.desc, RG_WEIGHT));
        default: ;
      endcase
      detail = bz_model_check_desc(layer.desc);
      `BZ_CHECK(detail == rule, $sformatf("%s: model reports detail %0d", layer.name, detail))
      bad.push_back(layer);
    end

    ring_put(first);
    foreach (bad[i]) ring_put(bad[i]);
    ring_put(final_layer);
    doorbell();

    foreach (bad[i]) begin
      wait_head((bad[i].slot + 1) % ring_slots(), watchdog_cycles, halted);
      repeat (4) @(posedge vif.clk);
      reg_expect(REG_RING_HEAD, (bad[i].slot + 1) % ring_slots(), {bad[i].name, " head"});
      reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, {bad[i].name, " STATUS"});
      reg_expect(REG_ERR_INFO, {14'h0, 2'b00, 8'(i + 1), 8'h01}, {bad[i].name, " ERR_INFO"});
      reg_expect(REG_ERR_INDEX, bad[i].slot, {bad[i].name, " ERR_INDEX"});
      check_completed((bad[i].slot + 1) % ring_slots());
      expect_irq(32'h1 << IRQ_ERROR, bad[i].name);
      reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    end

    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "illegal: engine halted after the last RESUME")
    expect_irq(32'h1 << IRQ_DONE, "layer after the illegal descriptors");
    check_queued();
    check_counters("illegal", 1'b1);
  endtask

  // PERFORMANCE
  // Runs one layer alone with 200-cycle read latency, B 200 cycles after the
  // last beat and 10% of cycles with ARREADY, AWREADY and WREADY low, and
  // returns the cycles from the first descriptor ARVALID to o_irq.
  task measure_layer(string what, shape_t shape, int unsigned flags, longint unsigned macs,
                     int peak, output longint unsigned cycles, output real fraction);
    bz_tb_layer layer;
    longint unsigned r_beats;

    dense = 1'b1;
    store.set_traffic(200, 200, 10, 0, 1'b1);
    ring_program(1);
    layer = make_layer(what, shape, flags | FLAG_IRQ, 0);
    show_layer(layer, shape, passes_of(layer.desc));
    run_measured(layer, cycles, r_beats);
    fraction = cycles > 0 ? real'(macs) / (real'(cycles) * real'(peak)) : 0.0;
    $display("%s: %0d cycles from descriptor fetch to interrupt, %0.1f%% of %0d MACs per cycle",
             what, cycles, 100.0 * fraction, peak);
    $display("%s: R channel busy in %0.1f%% of those cycles (%0d beats)", what,
             cycles > 0 ? 100.0 * real'(r_beats) / real'(cycles) : 0.0, r_beats);
  endtask

  // TOP_CONV_PERF
  task test_conv_perf();
    longint unsigned cycles;
    real fraction;
    measure_layer("conv_perf", conv_shape(64, 64, 28, 28, 3, 1, 1), 0, 64 * 64 * 9 * 28 * 28, 1024,
                  cycles, fraction);
    `BZ_CHECK(fraction >= 0.85,
              $sformatf(
                  "conv_perf: %0.1f%% of peak is below the target of 85%% (at most 33,205 cycles)",
                  100.0 * fraction))
  endtask

  // TOP_DW_PERF
  // The port bounds this layer at about 6.8% of peak, far below its target.
  task test_dw_perf();
    longint unsigned cycles;
    real fraction;
    measure_layer("dw_perf", depthwise_shape(64, 56, 56, 3, 2, 1), 0, 64 * 9 * 28 * 28, 1024,
                  cycles, fraction);
    `BZ_CHECK(fraction >= 0.45,
              $sformatf("dw_perf: %0.1f%% of peak is below the target of 45%% (at most 980 cycles)",
                        100.0 * fraction))
  endtask

  // TOP_W4_PERF
  task test_w4_perf();
    longint unsigned cycles;
    real fraction;
    measure_layer("w4_perf", conv_shape(64, 64, 28, 28, 3, 1, 1), FLAG_W4, 64 * 64 * 9 * 28 * 28,
                  2048, cycles, fraction);
  endtask

  // TOP_CONV_STRIDED
  task test_conv_strided();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/conv_strided.json", OP_CONV, shapes);

    // Padding larger than the stride, odd channel counts
    shapes.push_back(conv_shape(5, 7, 9, 11, 3, 1, 2));
    shapes.push_back(conv_shape(6, 9, 13, 14, 5, 2, 3));
    shapes.push_back(conv_shape(3, 10, 15, 17, 7, 3, 4));
    shapes.push_back(shape_of(7, 6, 12, 13, 5, 4, 2, 3, 1, 0, 3));
    ring_program(3);
    run_batches("conv_strided", shapes, 0, hits);
    show_cover("conv_strided", hits);
    `BZ_CHECK(hits.odd_channels > 0, "conv_strided: no odd channel count")
  endtask

  // TOP_CONV_LARGE
  // The 11x11 stride-4 kernel on 227 columns is the first layer of AlexNet
  // cut to three output rows.
  task test_conv_large();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/conv_large.json", OP_CONV, shapes);
    shapes.push_back(conv_shape(3, 6, 19, 227, 11, 4, 0));
    shapes.push_back(conv_shape(4, 8, 14, 20, 11, 1, 5));
    shapes.push_back(shape_of(5, 7, 12, 16, 7, 3, 1, 3, 3, 1, 1));
    ring_program(3);
    run_batches("conv_large", shapes, 0, hits);
    show_cover("conv_large", hits);
  endtask

  // TOP_CONV_POINTWISE
  task test_conv_pointwise();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/conv_pointwise.json", OP_CONV, shapes);
    shapes.push_back(conv_shape(7, 5, 9, 9, 1, 1, 0));
    shapes.push_back(conv_shape(13, 10, 11, 12, 1, 2, 0));
    ring_program(3);
    run_batches("conv_pointwise", shapes, 0, hits);
    show_cover("conv_pointwise", hits);
  endtask

  // TOP_CONV_W4
  task test_conv_w4();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/conv_w4.json", OP_CONV, shapes);
    shapes.push_back(conv_shape(6, 9, 10, 11, 3, 1, 1));
    shapes.push_back(conv_shape(16, 8, 13, 13, 5, 2, 2));
    shapes.push_back(conv_shape(10, 7, 8, 9, 1, 1, 0));
    ring_program(3);
    run_batches("conv_w4", shapes, FLAG_W4, hits);
    show_cover("conv_w4", hits);
  endtask

  // TOP_DWCONV
  // On 7x7 and 14x14 with 64 channels a horizontal pass holds jobs of
  // several channel groups, and the job list wraps from one group to the next.
  task test_dwconv();
    shape_t shapes  [$];
    shape_t wrapping[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/dwconv.json", OP_DWCONV, shapes);
    shapes.push_back(depthwise_shape(6, 9, 10, 3, 1, 1));
    shapes.push_back(depthwise_shape(10, 12, 11, 5, 2, 3));
    ring_program(3);
    run_batches("dwconv", shapes, 0, hits);
    show_cover("dwconv", hits);

    wrapping.push_back(depthwise_shape(64, 7, 7, 3, 1, 1));
    wrapping.push_back(depthwise_shape(64, 14, 14, 3, 1, 1));
    foreach (wrapping[i]) begin
      bz_tb_layer layer;
      int groups;
      layer = make_layer($sformatf("dwconv wrap %0d", i), wrapping[i], FLAG_IRQ, 5);
      show_layer(layer, wrapping[i], passes_of(layer.desc));
      groups = ceil_div(
          int'(field(
              layer.desc[W_FOLD], 16, 5
          )),
          min_int(
              int'(field(layer.desc[W_TILE], 0, 16)), wrapping[i].h)
      );
      `BZ_CHECK(groups >= 2 && passes_of(layer.desc).wrap, $sformatf(
                "%s: a pass does not hold several channel groups", layer.name))
      ring_put(layer);
      run_queued(watchdog_cycles, layer.name);
      expect_irq(32'h1 << IRQ_DONE, layer.name);
    end
  endtask

  // TOP_CONV_POOL
  // The model's pooled shapes, a pooled layer with ReLU6, and 2x2 stride-1
  // average pooling with tiles that put windows on the seams.
  task test_conv_pool();
    shape_t shapes[$];
    cover_t hits;
    shape_t seam;
    bz_tb_layer layer;
    hits = '{default: 0};
    read_cases("dv/tests/cases/pool_shapes.json", OP_CONV, shapes);
    ring_program(3);
    run_batches("conv_pool", shapes, 0, hits);
    shapes.delete();
    shapes.push_back(with_pool(conv_shape(8, 12, 12, 14, 3, 1, 1), 3, 2, 1, 1'b0));
    run_batches("conv_pool relu6", shapes, 0, hits, CLAMP_RELU6);
    show_cover("conv_pool", hits);

    seam = with_pool(conv_shape(6, 8, 20, 18, 3, 1, 1), 2, 1, 0, 1'b1);
    seam.tile_h = 5;
    layer = make_layer("conv_pool seam", seam, FLAG_IRQ, 0);
    check_tile(layer, seam);
    show_layer(layer, seam, passes_of(layer.desc));
    ring_put(layer);
    run_queued(watchdog_cycles, layer.name);
    expect_irq(32'h1 << IRQ_DONE, layer.name);
  endtask

  function void check_tile(bz_tb_layer layer, shape_t shape);
    `BZ_CHECK(
        int'(field(layer.desc[W_TILE], 0, 16)) == shape.tile_h, $sformatf(
        "%s: tile_h %0d, requested %0d", layer.name, field(layer.desc[W_TILE], 0, 16), shape.tile_h
        ))
  endfunction

  // TOP_POOL_D2
  // A 7x7 stride-2 convolution tiled at eight rows, then 3x3 stride-2 pad-1
  // max pooling: pooled tiles of four rows, each window of a seam inside one
  // tile.
  task test_pool_d2();
    shape_t shape;
    bz_tb_layer layer;
    shape = with_pool(conv_shape(3, 8, 64, 40, 7, 2, 3), 3, 2, 1, 1'b0);
    shape.tile_h = 4;
    ring_program(1);
    layer = make_layer("pool_d2", shape, FLAG_IRQ, 0);
    check_tile(layer, shape);
    show_layer(layer, shape, passes_of(layer.desc));
    ring_put(layer);
    run_queued(watchdog_cycles, "pool_d2");
    expect_irq(32'h1 << IRQ_DONE, "pool_d2");
  endtask

  // STRIDE, KERNEL AND PADDING CROSSES
  // Kernel class 0 is 1x1, then 2 to 3, 4 to 7 and 8 to 11 by the larger of
  // R and S. Padding class 0 has no pad, 1 a largest pad below the stride and
  // 2 one at or above it. Pads are below the kernel, which rules out some.
  function int kernel_class(shape_t shape);
    int size;
    size = shape.r > shape.s ? shape.r : shape.s;
    for (int k = 0; k < 4; k++) if (size <= KERNEL_CLASS_TOP[k]) return k;
    return 3;
  endfunction

  function int pad_class(shape_t shape);
    int pad;
    pad = shape.pad_top;
    if (shape.pad_bottom > pad) pad = shape.pad_bottom;
    if (shape.pad_left > pad) pad = shape.pad_left;
    if (shape.pad_right > pad) pad = shape.pad_right;
    return pad == 0 ? 0 : pad < shape.u ? 1 : 2;
  endfunction

  function bit cross_reachable(int u, int kernel, int pad);
    if (pad == 1) return u > 1 && kernel > 0;
    if (pad == 2) return u < KERNEL_CLASS_TOP[kernel];
    return 1'b1;
  endfunction

  // Every reachable cross of the weight widths given must be in the list.
  function void check_crosses(string what, shape_t shapes[$], int widths, bit pointwise);
    int seen[int];
    int missing;
    foreach (shapes[i])
    seen[1000*int'(shapes[i].w4)+100*shapes[i].u+10*kernel_class(shapes[i])+pad_class(shapes[i])]++;
    missing = 0;
    for (int w4 = 0; w4 < widths; w4++)
    for (int u = 1; u <= 4; u++)
    for (int kernel = pointwise ? 0 : 1; kernel < 4; kernel++)
    for (int pad = 0; pad < 3; pad++)
    if (cross_reachable(
            u, kernel, pad
        ) && !seen.exists(
            1000 * w4 + 100 * u + 10 * kernel + pad
        )) begin
      $display("FAIL %s: no layer with W4 %0d, stride %0d, kernel class %0d and padding class %0d",
               what, w4, u, kernel, pad);
      missing++;
    end
    `BZ_CHECK(missing == 0, $sformatf("%s: %0d crosses missing", what, missing))
    $display("%s: %0d layers over %0d crosses", what, shapes.size(), seen.size());
  endfunction

  // TOP_CONV_CROSSES
  task test_conv_crosses();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_shapes("dv/tests/cases/conv_crosses.json", OP_CONV, shapes);
    check_crosses("conv_crosses", shapes, 2, 1'b1);
    clamp_cycle = '{CLAMP_NONE, CLAMP_RELU, CLAMP_RELU6, CLAMP_CLIP};
    ring_program(3);
    run_batches("conv_crosses", shapes, 0, hits);
    clamp_cycle.delete();
    show_cover("conv_crosses", hits);
  endtask

  // TOP_DWCONV_CROSSES
  task test_dwconv_crosses();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_shapes("dv/tests/cases/dwconv_crosses.json", OP_DWCONV, shapes);
    check_crosses("dwconv_crosses", shapes, 1, 1'b1);
    clamp_cycle = '{CLAMP_RELU6, CLAMP_CLIP, CLAMP_NONE, CLAMP_RELU};
    ring_program(3);
    run_batches("dwconv_crosses", shapes, 0, hits);
    clamp_cycle.delete();
    show_cover("dwconv_crosses", hits);
  endtask

  // TOP_FC_ACTIVATION
  // ReLU6 and clip on single and batched FC layers, one 4-bit
  task test_fc_activation();
    bz_tb_layer layers[$];
    shape_t shapes[$];
    int unsigned clamps[$];
    ring_program(3);
    clamps = '{CLAMP_RELU6, CLAMP_CLIP, CLAMP_RELU6, CLAMP_CLIP, CLAMP_CLIP};
    shapes.push_back(fc_shape(96, 40, 9, 1));
    shapes.push_back(fc_shape(37, 53, 6, 1));
    shapes.push_back(fc_shape(64, 48, 5, 3));
    shapes.push_back(fc_shape(40, 24, 3, 2));
    shapes.push_back(fc_shape(61, 30, 4, 1));
    shapes[4].w4 = 1'b1;
    foreach (shapes[i]) begin
      string name;
      name = $sformatf("fc activation %0d", i);
      layers.push_back(make_fc(name, shapes[i], 0, 0, '{default: 0}, 0, 1'b0, 1'b1, clamps[i]));
    end
    layers[$].desc[W_OPCODE] |= FLAG_IRQ;
    run_fc_list("fc activation", layers, shapes, 1'b1);
  endtask

  // TOP_RESIDUAL
  task test_residual();
    shape_t shapes[$];
    cover_t hits;
    hits = '{default: 0};
    read_cases("dv/tests/cases/residual_shapes.json", OP_CONV, shapes);
    shapes.push_back(conv_shape(16, 16, 14, 14, 3, 1, 1));
    ring_program(3);
    run_batches("residual", shapes, FLAG_RESIDUAL, hits);
    show_cover("residual", hits);
  endtask

  // TOP_AXI_ERROR
  // SLVERR on every weight read of the middle layer. Its read address is the
  // DMA's choice, so the record address is only checked against the range.
  task test_axi_error();
    bz_tb_layer first;
    bz_tb_layer failing;
    bz_tb_layer next;
    bit halted;
    longint unsigned predicted[NUM_COUNTERS];
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    longint unsigned addr;

    ring_program(2);
    first = make_conv("error first", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    failing = make_conv("error failing", conv_shape(8, 12, 9, 9, 3, 1, 1), 0, 0);
    next = make_conv("error next", conv_shape(12, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    store.add_error(failing.weight_addr, failing.weight_addr + failing.weight_bytes,
                    AXI_RESP_SLVERR, 1'b0);
    ring_put(first);
    ring_put(failing);
    ring_put(next);

    // The failing layer's record carries the error and no output is compared
    failing.has_output = 1'b0;
    failing.record[0]  = {6'h0, AXI_RESP_SLVERR, 8'h02, 16'(failing.slot)};
    failing.record[1]  = 32'h0000_0001;
    failing.error_low  = failing.weight_addr;
    failing.error_high = failing.weight_addr + failing.weight_bytes;
    doorbell();

    wait_head(2, watchdog_cycles, halted);
    repeat (8) @(posedge vif.clk);
    reg_expect(REG_RING_HEAD, 2, "head after the read error");
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "STATUS after the read error");
    reg_expect(REG_ERR_INFO, {14'h0, AXI_RESP_SLVERR, 8'h00, 8'h02},
               "ERR_INFO after the read error");
    reg_expect(REG_ERR_INDEX, 1, "ERR_INDEX after the read error");
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    addr = {high, low};
    `BZ_CHECK(addr >= failing.error_low && addr < failing.error_high,
              $sformatf("ERR_ADDR %h outside the error range", addr))
    check_completed(2);
    expect_irq(32'h1 << IRQ_ERROR, "read error");

    // The next layer runs as on a fresh block. The counters of the failing
    // layer depend on timing, so only the next layer's are compared.
    store.clear_errors();
    counters_clear();
    counted_descriptors = 1;
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(3, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "read error: engine halted after RESUME")
    expect_irq(32'h1 << IRQ_DONE, "layer after the read error");
    check_queued();
    bz_model_predict(next.desc, predicted);
    check_counts("layer after the read error", predicted, 1'b1);
  endtask

  // TOP_SMOKE
  task test_smoke();
    bz_tb_layer layer;
    bit halted;

    ring_program(1);
    layer = make_conv("smoke", conv_shape(6, 8, 8, 7, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();
    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "smoke: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "smoke");
    check_queued();
    check_counters("smoke");
  endtask

  function new(virtual bz_tb_top_if top_if, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_if, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  // The error tests of a derived environment are dispatched by overriding
  // this task, and the FC tests of the parent class by its own.
  virtual task run_test(string name);
    case (name)
      "top_regs": test_regs();
      "top_conv_one": test_conv_one();
      "top_conv_shapes": test_conv_shapes();
      "top_conv_b2b": test_conv_b2b();
      "top_reset": test_reset();
      "top_illegal": test_illegal();
      "top_conv_perf": test_conv_perf();
      "top_smoke": test_smoke();
      "top_axi_error": test_axi_error();
      "top_conv_strided": test_conv_strided();
      "top_conv_large": test_conv_large();
      "top_conv_pointwise": test_conv_pointwise();
      "top_conv_w4": test_conv_w4();
      "top_dwconv": test_dwconv();
      "top_conv_pool": test_conv_pool();
      "top_pool_d2": test_pool_d2();
      "top_residual": test_residual();
      "top_conv_crosses": test_conv_crosses();
      "top_dwconv_crosses": test_dwconv_crosses();
      "top_dw_perf": test_dw_perf();
      "top_w4_perf": test_w4_perf();
      "top_fc_activation": test_fc_activation();
      default: super.run_test(name);
    endcase
  endtask

endclass
