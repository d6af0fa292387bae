// Unaligned-tensor and error-storm tests of the top-level testbench.
class bz_tb_top_dma_env extends bz_tb_top_field_env;

  // One R beat per cycle while a tensor load streams
  localparam real LOAD_RATE_TARGET = 0.95;
  localparam int STORM_ROUNDS = 3;
  localparam int PAIR_QUIET = 64;  // cycles without a new read of B before the paired release

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_dma_unaligned": test_dma_unaligned();
      "top_err_storm": test_err_storm();
      "top_err_two_layers": test_err_two_layers();
      "top_rready_low": test_rready_low();
      default: super.run_test(name);
    endcase
  endtask

  // TOP_DMA_UNALIGNED
  // Every tensor of the layer starts on an odd byte, with rows packed so
  // that neighbouring rows share a beat. Reads return after 8 cycles with no
  // gaps, so the DMA alone sets the load rate. The ifmap is one tile of
  // 2,400 beats, several times the read buffer, so the rate is that of the
  // load path and not of the buffer filling. A second layer has odd row
  // strides with gaps between rows under the specification's traffic.
  task test_dma_unaligned();
    bz_tb_layer layer;
    shape_t shape;
    real rate;

    ring_program(2);
    store.set_traffic(8, 8, 0, 0, 1'b0);
    dense = 1'b1;
    base_offsets = '{5, 13, 2, 27, 9};
    shape = conv_shape(64, 8, 40, 30, 3, 1, 1);
    shape.residual = 1'b1;
    shape.tile_h = 40;
    layer = make_layer("unaligned packed", shape, FLAG_IRQ, 0, 0, 0, 0, 0, CLAMP_NONE);
    dense = 1'b0;
    check_offsets(layer, '{5, 13, 2, 27, 9});
    show_layer(layer, shape, passes_of(layer.desc));
    ring_put(layer);
    vif.stream_beats = 0;
    vif.stream_cycles = 0;
    vif.load_watch = 1'b1;
    run_queued(watchdog_cycles, layer.name);
    vif.load_watch = 1'b0;
    expect_irq(32'h1 << IRQ_DONE, layer.name);
    rate = vif.stream_cycles > 0 ? real'(vif.stream_beats) / real'(vif.stream_cycles) : 0.0;
    $display("%s: %0d tensor R beats in %0d streaming cycles, %0.3f beats per cycle", layer.name,
             vif.stream_beats, vif.stream_cycles, rate);
    `BZ_CHECK(rate >= LOAD_RATE_TARGET, $sformatf(
                                            "%s: load rate %0.3f beats per cycle is below %0.2f",
                                            layer.name, rate, LOAD_RATE_TARGET))

    store.set_traffic(200, 200, 10, 10, 1'b1);
    base_offsets = '{31, 7, 17, 3, 22};
    shape = conv_shape(12, 8, 11, 9, 3, 1, 1);
    shape.residual = 1'b1;
    if_row_stride_preset = 4 * 9 + 7;
    out_row_stride_preset = 4 * 9 + 13;
    layer = make_layer("unaligned strided", shape, FLAG_IRQ, 0, 0, 0, 0, 0, CLAMP_NONE);
    if_row_stride_preset = 0;
    out_row_stride_preset = 0;
    check_offsets(layer, '{31, 7, 17, 3, 22});
    show_layer(layer, shape, passes_of(layer.desc));
    ring_put(layer);
    run_queued(watchdog_cycles, layer.name);
    expect_irq(32'h1 << IRQ_DONE, layer.name);
  endtask

  // Offsets within the 32-byte beat of ifmap, weights, parameters, residual and output
  function void check_offsets(bz_tb_layer layer, int offsets[5]);
    int words[5];
    words = '{W_IFMAP_ADDR, W_WEIGHT_ADDR, W_PARAM_ADDR, W_RESID_ADDR, W_OUT_ADDR};
    foreach (words[i])
      `BZ_CHECK(int'(layer.desc[words[i]] % 32) == offsets[i], $sformatf(
                "%s: descriptor word %0d is %h, expected offset %0d",
                layer.name,
                words[i],
                layer.desc[words[i]],
                offsets[i]
                ))
  endfunction

  // TWO FAILING LAYERS
  // Layer A stores while layer B loads. Every write of A and every read of
  // B's ifmap gets an error response, and B has no BARRIER. A's write
  // responses are held until the chosen moment, so the order of the two
  // failures is set:
  //   load_first: B's first read error returns, then A's writes are answered
  //   otherwise:  B has presented a read, then A's writes are answered while
  //               B's reads wait out a long latency
  // A is the oldest failing layer whichever failed first, so A's record and
  // the error registers carry A's first error response, B and C write no
  // record, head stops after A and RESUME runs B and C as on a fresh block.
  // The caller builds A and B after setting the traffic. A release_wait or
  // read_latency of zero or more replaces the cycles between the chosen point
  // and the release or the read latency of the round. With any_read, a read
  // of any tensor of B counts as B's first read, B's tensors being
  // allocated after its ifmap. With paired the data of B's ifmap reads is
  // held as well, and once B has stopped presenting new ones B's read data
  // is released, and A's responses one cycle later.
  task two_failures(string what, bz_tb_layer a, bz_tb_layer b, bit load_first,
                    int release_wait = -1, int read_latency = -1, bit any_read = 1'b0,
                    bit paired = 1'b0);
    bz_tb_layer first;
    bz_tb_layer c;
    bz_tb_layer rerun [$];
    longint unsigned a_low, a_high, b_low, b_high, write_error, read_error;
    bit halted;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    longint unsigned addr;

    store.read_latency = read_latency >= 0 ? read_latency : load_first ? 20 : 400;
    ring_program(3);
    faults.events.delete();
    first = make_conv({what, " first"}, conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    c = make_conv({what, " C"}, conv_shape(12, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    put(first);
    put(a);
    put(b);
    put(c);

    a_low = a.out_addr;
    a_high = a.span_high - longint'(GUARD_BYTES);
    b_low = ifmap_addr_of(b);
    b_high = b_low +
        (b.fc ? longint'(b.f) * longint'(b.desc[W_IF_BATCH_STRIDE]) : ifmap_bytes_of(b));
    store.add_error(a_low, a_high, AXI_RESP_SLVERR, 1'b1);
    store.add_error(b_low, b_high, AXI_RESP_DECERR, 1'b0);
    a.has_output = 1'b0;
    a.record[0]  = {6'h0, AXI_RESP_SLVERR, 8'd3, 16'(a.slot)};
    a.error_low  = a_low & ~(BURST_BLOCK - 1);
    a.error_high = a_high;
    faults.hold_responses(a_low & ~longint'(31), a_high);
    if (paired) faults.hold_read_data(b_low & ~longint'(31), b_high);
    doorbell();

    // Release A's responses at the chosen point
    if (paired) release_paired(what, b_low & ~longint'(31), b_high);
    else release_at(what, b_low, b_high, b.span_high, load_first, release_wait, any_read);

    wait_status(STATUS_HALTED, ERROR_LIMIT, what);
    repeat (8) @(posedge vif.clk);
    write_error = first_write_error_in(a_low, a_high);
    read_error  = first_read_error_in(b_low, b_high);
    $display("%s: A's first write error in cycle %0d, B's first read error in cycle %0d", what,
             write_error, read_error);
    `BZ_CHECK(write_error != 0, $sformatf("%s: no write of A was answered with an error", what))
    if (load_first) begin
      `BZ_CHECK(read_error != 0 && read_error < write_error,
                $sformatf("%s: B's read error did not come first", what))
    end else begin
      `BZ_CHECK(read_error == 0 || write_error < read_error, $sformatf(
                "%s: A's write error did not come first", what))
    end

    // The record and the registers carry A's first error response
    reg_expect(REG_RING_HEAD, a.slot + 1, {what, " RING_HEAD"});
    check_error_report(a, 3, AXI_RESP_SLVERR, 1'b1, 1'b1, first_write_error_addr(a_low, a_high),
                       what);
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    addr = {high, low};
    `BZ_CHECK(in_span(addr, a_low & ~longint'(31), a_high),
                  $sformatf("%s: ERR_ADDR %h is not an address of A's output", what, addr))
    check_completed(a.slot + 1);
    check_record_order(first, a);
    check_no_record(b);
    check_no_record(c);
    check_write_order(a, b);
    if (load_first) void'(check_stopped(a, b, c, read_error, {what, " after B's error"}));
    void'(check_stopped(first, a, b, write_error, {what, " after A's error"}));
    check_partial_output(a, what);
    expect_irq(32'h1 << IRQ_ERROR, what);
    counters_clear();

    store.clear_errors();
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("%s: halted after RESUME", what))
    expect_irq(32'h1 << IRQ_DONE, {what, " after RESUME"});
    check_queued();
    rerun.push_back(b);
    rerun.push_back(c);
    predict_rerun(rerun, what);
    $display("%s: %0d read error beats returned", what, store.errors_returned);
  endtask

  // A's responses go once B has presented a read, or got a read error
  task release_at(string what, longint unsigned b_low, longint unsigned b_high,
                  longint unsigned b_span_high, bit load_first, int release_wait, bit any_read);
    longint unsigned start;
    start = vif.cycle;
    while (vif.cycle - start < ERROR_LIMIT) begin
      if (load_first ? first_read_error_in(
              b_low, b_high
          ) != 0 : first_event(
              EV_AR, b_low, any_read ? b_span_high : b_high
          ) != 0)
        break;
      @(posedge vif.clk);
    end
    `BZ_CHECK(vif.cycle - start < ERROR_LIMIT,
              $sformatf("%s: B never %s while A's write responses were held", what,
                        load_first ? "got a read error" : "presented a read"))
    repeat (release_wait >= 0 ? release_wait : load_first ? 32 : 4) @(posedge vif.clk);
    $display("%s: A's write responses held for %0d cycles, %0d writes outstanding", what,
             faults.b_held_cycles, store.writes_outstanding);
    faults.release_holds();
  endtask

  // B's read data goes once its ifmap reads have stopped coming, and A's
  // responses one cycle later, so the two streams of errors start together.
  task release_paired(string what, longint unsigned b_low, longint unsigned b_high);
    longint unsigned start;
    longint unsigned last_change;
    int reads;
    start = vif.cycle;
    last_change = vif.cycle;
    reads = 0;
    while (vif.cycle - start < ERROR_LIMIT && (reads == 0 || vif.cycle - last_change < PAIR_QUIET))
    begin
      int count;
      @(posedge vif.clk);
      count = 0;
      foreach (faults.events[i])
      if (faults.events[i].kind == EV_AR && in_span(faults.events[i].addr, b_low, b_high)) count++;
      if (count != reads) begin
        reads = count;
        last_change = vif.cycle;
      end
    end
    `BZ_CHECK(reads > 0, $sformatf("%s: B presented no ifmap read while its data was held", what))
    $display("%s: %0d ifmap reads of B held, %0d writes of A outstanding", what, reads,
             store.writes_outstanding);
    faults.hold_r = 1'b0;
    @(posedge vif.clk);
    faults.hold_b = 1'b0;
  endtask

  function longint unsigned first_read_error_in(longint unsigned low, longint unsigned high);
    foreach (faults.events[i])
    if (faults.events[i].kind == EV_R && faults.events[i].resp != 0 && in_span(
            faults.events[i].addr, low & ~longint'(31), high
        ))
      return faults.events[i].first_cycle;
    return 0;
  endfunction

  function longint unsigned first_write_error_addr(longint unsigned low, longint unsigned high);
    foreach (faults.events[i])
    if (faults.events[i].kind == EV_B && faults.events[i].resp != 0 && in_span(
            faults.events[i].addr, low & ~longint'(31), high
        ))
      return faults.events[i].addr;
    return 0;
  endfunction

  function longint unsigned first_write_error_in(longint unsigned low, longint unsigned high);
    foreach (faults.events[i])
    if (faults.events[i].kind == EV_B && faults.events[i].resp != 0 && in_span(
            faults.events[i].addr, low & ~longint'(31), high
        ))
      return faults.events[i].cycle;
    return 0;
  endfunction

  // TOP_ERR_TWO_LAYERS
  task test_err_two_layers();
    for (int round = 0; round < 2; round++) begin
      bz_tb_layer a;
      bz_tb_layer b;
      string what;
      what = round == 0 ? "load error first" : "store error first";
      random_traffic(40);
      a = make_conv({what, " A"}, conv_shape(8, 12, 9, 9, 3, 1, 1), 0, 4);
      b = make_conv({what, " B"}, conv_shape(12, 8, 9, 9, 3, 1, 1), 0, 0);
      two_failures(what, a, b, round == 0);
    end
  endtask

  // TOP_RREADY_LOW
  // A's 30 output rows are one-beat store commands with their write
  // responses held. B has 64 channel groups, so its first tile leaves as 64
  // one-beat group loads, every one of them failing, and the memory holds
  // their data. Once B presents no new group read, B's group data is
  // released, and A's responses one cycle later, so that the failing
  // responses of both engines come one a cycle each from then on. The report
  // queue takes two reports a cycle and sends one, and must hold RREADY and
  // BREADY low with a response waiting and raise them again. It can fill
  // only in the cycles around A's first report, before the flush that
  // bz_cmd starts for it, so the memory sets the start of both streams and
  // the DMA's and sequencer's latency does not.
  task test_rready_low();
    localparam int LATENCY = 20;
    localparam int GROUPS = 64;
    bz_tb_layer a;
    bz_tb_layer b;
    shape_t shape;
    longint unsigned r_waits;
    longint unsigned b_waits;
    longint unsigned held_cycle;
    longint unsigned resumed_cycle;
    longint unsigned write_error;
    longint unsigned read_error;
    bit watching;
    int read_errors;
    int write_errors;

    store.set_traffic(LATENCY, 4, 0, 0, 1'b0);
    dense = 1'b1;
    out_row_stride_preset = 64;
    base_offsets = '{0, 0, 0, 0};
    shape = conv_shape(4, 4, 30, 8, 1, 1, 0);
    shape.tile_h = 1;
    a = make_conv("rready A", shape, 0, 0);
    out_row_stride_preset = 0;
    base_offsets = '{0, 0, 0, 0, 0};
    shape = conv_shape(4 * GROUPS, 4, 8, 8, 1, 1, 0);
    shape.tile_h = 1;
    shape.residual = 1'b1;
    b = make_conv("rready B", shape, 0, 0);
    dense = 1'b0;
    base_offsets.delete();
    `BZ_CHECK(passes_of(a.desc).tiles == 30 && passes_of(b.desc).tiles == 8,
                  $sformatf("rready: %0d and %0d tiles, expected one per output row", passes_of(
                            a.desc).tiles, passes_of(b.desc).tiles))

    // First cycle with a beat refused, and the next R handshake
    held_cycle = 0;
    resumed_cycle = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge vif.clk);
        if (held_cycle == 0 && vif.rvalid && !vif.rready) held_cycle = vif.cycle;
        if (held_cycle != 0 && resumed_cycle == 0 && vif.rvalid && vif.rready)
          resumed_cycle = vif.cycle;
      end
    join_none

    r_waits = vif.r_waits;
    b_waits = vif.b_waits;
    two_failures("rready", a, b, 1'b1, -1, LATENCY, 1'b0, 1'b1);
    watching = 1'b0;

    read_errors = 0;
    write_errors = 0;
    foreach (faults.events[i])
      if ((faults.events[i].kind == EV_R || faults.events[i].kind == EV_B) &&
          faults.events[i].resp != 0) begin
        if (faults.events[i].kind == EV_R) read_errors++;
        else write_errors++;
        $display(
            "rready: %s error response at %h in cycle %0d", faults.events[i].kind.name(),
            faults.events[i].addr,
            faults.events[i].kind == EV_R ? faults.events[i].first_cycle : faults.events[i].cycle);
      end
    write_error = first_write_error_in(a.out_addr, a.span_high - longint'(GUARD_BYTES));
    read_error  = first_read_error_in(ifmap_addr_of(b), ifmap_addr_of(b) + ifmap_bytes_of(b));
    $display("rready: %0d failing read bursts and %0d failing write responses", read_errors,
             write_errors);
    $display("rready: B's first failing group beat %0d cycles before A's first failing response",
             longint'(write_error) - longint'(read_error));
    $display("rready: %0d cycles with RVALID and not RREADY, %0d with BVALID and not BREADY",
             vif.r_waits - r_waits, vif.b_waits - b_waits);
    $display("rready: first beat refused in cycle %0d, next R handshake in cycle %0d", held_cycle,
             resumed_cycle);
    `BZ_CHECK(vif.r_waits > r_waits, "rready: RREADY never low with a beat waiting")
    `BZ_CHECK(vif.b_waits > b_waits, "rready: BREADY never low with a response waiting")
    `BZ_CHECK(resumed_cycle > held_cycle, "rready: no R handshake after RREADY fell")
  endtask

  // TOP_ERR_STORM
  // Both engines get error responses on many single-beat commands at once:
  // A's held write responses are released into the stream of B's read
  // errors. In the first round every output row of A and every ifmap row of
  // B is a single-beat burst (rows of 16 bytes, 64 bytes apart). In the
  // others A and B are FC layers of one position per width tile, so every
  // load and store command of them is one beat. A's 24 or 28 write bursts
  // stay below the 32 that can be outstanding, so A's store ends while its
  // responses are held.
  task test_err_storm();
    for (int round = 0; round < STORM_ROUNDS; round++) begin
      bz_tb_layer a;
      bz_tb_layer b;
      string what;
      what = $sformatf("storm %0d", round);
      random_traffic(40);
      if (round == 0) begin
        // Rows of 16 bytes from byte 8 of a beat stay inside it
        out_row_stride_preset = 64;
        base_offsets = '{0, 0, 0, 8};
        a = make_conv({what, " A"}, conv_shape(8, 8, 12, 4, 3, 1, 1), 0, 0);
        out_row_stride_preset = 0;
        if_row_stride_preset = 64;
        base_offsets = '{8};
        b = make_conv({what, " B"}, conv_shape(64, 8, 12, 4, 3, 1, 1), 0, 0);
        if_row_stride_preset = 0;
        base_offsets.delete();
      end else begin
        fc_fold_t preset;
        preset = '{default: 0};
        preset.tile_w = 1;
        a = make_fc({what, " A"}, fc_shape(8, 8, 28, 1), 0, 0, preset);
        b = make_fc({what, " B"}, fc_shape(8 * round, 8, 64, 1), 0, 0, preset);
        `BZ_CHECK(fc_passes_of(a.desc).width_tiles == 28 && fc_passes_of(b.desc).width_tiles == 64,
                  $sformatf("%s: FC layers not cut into single positions", what))
      end
      two_failures(what, a, b, 1'b1);
    end
  endtask

endclass
