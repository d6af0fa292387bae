// Error responses timed at the port against the completion cycle of an abort write.
class bz_tb_top_abort_env extends bz_tb_top_soak_env;

  localparam int PREADY_DELAY = 4;  // from the falling edge that queues an APB write to its PREADY cycle
  localparam int SETTLE_CYCLES = 32;  // a held response waits at least this long before its release
  localparam longint unsigned TIMED_LIMIT = 100_000;
  localparam int DESC_LAST_BEAT = 4 * DESC_WORDS / (AXI_DATA_W / 8) - 1;  // of a descriptor fetch

  typedef enum int {
    TIMED_READ,   // first weight burst of the layer
    TIMED_WRITE,  // output burst with the layer's first output byte
    TIMED_FETCH,  // fetch of the layer's descriptor
    TIMED_RECORD  // write of the layer's completion record
  } timed_e;

  typedef struct {
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] index;
    longint unsigned addr;
  } err_regs_t;

  int timed_cases = 0;
  string differing[$];  // cases with a check that failed

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_abort_read_error": test_timed(TIMED_READ);
      "top_abort_write_error": test_timed(TIMED_WRITE);
      "top_abort_fetch_error": test_timed(TIMED_FETCH);
      "top_abort_record_error": test_timed(TIMED_RECORD);
      default: super.run_test(name);
    endcase
  endtask

  // REGISTERS
  task read_err_regs(output err_regs_t regs);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    reg_read(REG_ERR_INFO, regs.info);
    reg_read(REG_ERR_INDEX, regs.index);
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    regs.addr = {high, low};
  endtask

  function string compare(string name, longint unsigned value, longint unsigned expected);
    if (value == expected) return "";
    return $sformatf(" %s %h (expected %h)", name, value, expected);
  endfunction

  function string offset_text(int offset);
    if (offset == 0) return "a";
    return $sformatf("a%s%0d", offset < 0 ? " - " : " + ", offset < 0 ? -offset : offset);
  endfunction

  // TIMING
  // Waits until the held response is due and nothing else is on its
  // channel, and with also_b until a B response is held as well.
  task wait_held(bit on_write, longint unsigned low, longint unsigned high, string what,
                 bit also_b = 1'b0);
    longint unsigned start;
    int quiet;
    start = vif.cycle;
    quiet = 0;
    forever begin
      @(negedge vif.clk);
      if (on_write) begin
        if (faults.b_held_cycles >= SETTLE_CYCLES) break;
      end else begin
        quiet = first_event(EV_AR, low, high) != 0 && !vif.rvalid ? quiet + 1 : 0;
        if (quiet >= SETTLE_CYCLES && (!also_b || faults.b_held_cycles >= SETTLE_CYCLES)) break;
      end
      if (vif.cycle - start > TIMED_LIMIT) begin
        `BZ_CHECK(0, $sformatf("%s: the held response was never due", what))
        dump_state(what);
        break;
      end
    end
  endtask

  // Queues the abort write with the APB master idle, so that its PREADY
  // falls PREADY_DELAY edges later, and releases the held response so that
  // its handshake lands offset cycles from that PREADY. The memory presents
  // a released response at the release edge, so the handshake is one edge
  // later while the ready input is high. A release more than two cycles
  // ahead of PREADY is set first and the write queued after it.
  task timed_abort(bit on_write, int offset, output longint unsigned planned,
                   output longint unsigned pready_cycle);
    int posted;
    int lead;
    lead = offset < -2 ? -offset - 2 : 0;
    do @(negedge vif.clk); while (apb.requests.size() != 0 || vif.psel);
    posted  = apb.completed;
    planned = faults.now + longint'(lead + PREADY_DELAY);
    if (on_write) faults.release_b_edge = planned + longint'(offset) - 1;
    else faults.release_r_edge = planned + longint'(offset) - 1;
    repeat (lead) @(negedge vif.clk);
    fork
      reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_ABORT));
    join_none
    do @(negedge vif.clk); while (apb.completed == posted);
    pready_cycle = faults.now;
    wait fork;
  endtask

  // Handshake of the first error response inside a range, its first beat
  // and its burst address, zero when there is none. A tensor read counts
  // from its first beat and a descriptor fetch from its last.
  function longint unsigned error_handshake(timed_e kind, longint unsigned low,
                                            longint unsigned high, output longint unsigned first,
                                            output longint unsigned addr);
    bit on_write;
    on_write = kind == TIMED_WRITE || kind == TIMED_RECORD;
    addr = 0;
    first = 0;
    foreach (faults.events[i])
    if (faults.events[i].kind == (on_write ? EV_B : EV_R) && faults.events[i].resp != 0 && in_span(
            faults.events[i].addr, low, high
        )) begin
      addr  = faults.events[i].addr;
      first = on_write ? faults.events[i].cycle : faults.events[i].first_cycle;
      return kind == TIMED_READ ? first : faults.events[i].cycle;
    end
    return 0;
  endfunction

  // After the bound no tensor burst starts and no tensor beat has a strobe.
  // A descriptor fetch or record write may still follow one that waited at
  // the bound.
  function void check_quiet(longint unsigned bound, string what);
    foreach (faults.events[i]) begin
      bz_tb_axi_event_t entry;
      entry = faults.events[i];
      if (entry.first_cycle <= bound) continue;
      case (entry.kind)
        EV_AR, EV_AW:
        `BZ_CHECK(behind_waiting(entry, bound), $sformatf(
                  "%s: %s burst at %h presented in cycle %0d, after cycle %0d",
                  what,
                  entry.kind.name(),
                  entry.addr,
                  entry.first_cycle,
                  bound
                  ))
        EV_W:
        if (!in_span(entry.addr, RECORD_ADDR, RECORD_END))
          `BZ_CHECK(!entry.strobed, $sformatf(
                    "%s: tensor beat at %h presented in cycle %0d, after cycle %0d, has strobes",
                    what,
                    entry.addr,
                    entry.first_cycle,
                    bound
                    ))
        default: ;
      endcase
    end
  endfunction

  // ONE CASE
  // One layer with FLAG_IRQ gets the error response, released so that its
  // handshake is offset cycles from the PREADY of CTRL = ABORT | ENABLE. A
  // response in or before that cycle is reported with the abort: ERROR and
  // ABORT_DONE, the error registers loaded, no record and head at the
  // layer. A later one is dropped with the aborted layer, except a record
  // write error, which is reported whenever it comes. A clean layer is then
  // queued, and RESUME runs the aborted layer again and the clean one.
  //
  // With ahead set a storing layer is queued first and its write responses
  // are held until the abort write has completed, so the timed fetch is a
  // prefetch behind a layer that is still running. Head then stays at the
  // storing layer, and RESUME runs both.
  task timed_round(timed_e kind, logic [AXI_RESP_W-1:0] resp, int offset, shape_t shape,
                   string label, bit ahead = 1'b0);
    bz_tb_layer storing;
    bz_tb_layer layer;
    bz_tb_layer clean;
    bz_tb_layer rerun[$];
    err_regs_t previous;
    err_regs_t after;
    longint unsigned low;
    longint unsigned high;
    longint unsigned hold_low;
    longint unsigned planned;
    longint unsigned abort_cycle;
    longint unsigned handshake;
    longint unsigned first_beat;
    longint unsigned failing_addr;
    longint unsigned bound;
    logic [APB_DATA_W-1:0] irq_status;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] expected_irq;
    err_regs_t expected;
    bit on_write;
    bit tensor;
    bit reported;
    bit halted;
    int errors_before;
    int release_offset;
    string what;
    string diffs;

    if (ahead) label = {label, " behind a storing layer"};
    what = $sformatf(
        "%s, %s, %s, error at %s",
        kind.name(),
        label,
        resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR",
        offset_text(
            offset
        )
    );
    errors_before = errors;
    on_write = kind == TIMED_WRITE || kind == TIMED_RECORD;
    tensor = kind == TIMED_READ || kind == TIMED_WRITE;
    reported = kind == TIMED_RECORD || offset <= 0;
    release_offset = kind == TIMED_FETCH ? offset - DESC_LAST_BEAT : offset;

    // Layer and held response
    store.set_traffic(4, 4, 0, 0, 1'b0);
    faults.release_holds();
    faults.events.delete();
    read_err_regs(previous);
    if (ahead) begin
      storing = make_conv({what, " storing"}, conv_shape(8, 8, 7, 7, 3, 1, 1), 0, 0);
      put(storing);
      faults.hold_responses(storing.span_low, storing.span_high);
    end
    layer = make_layer({what, " layer"}, shape, FLAG_IRQ, 0);
    put(layer);
    case (kind)
      TIMED_READ: begin
        low = layer.weight_addr;
        high = low + 1;
        hold_low = low & ~longint'(31);
      end
      TIMED_WRITE: begin
        low = layer.out_addr;
        high = low + 1;
        hold_low = low & ~longint'(31);
      end
      TIMED_FETCH: begin
        low = RING_ADDR + longint'(128 * layer.slot);
        high = low + 128;
        hold_low = low;
      end
      default: begin
        low = record_addr_of(layer);
        high = low + 32;
        hold_low = low;
      end
    endcase
    store.add_error(low, high, resp, on_write);
    if (on_write) faults.hold_responses(hold_low, high);
    else faults.hold_read_data(hold_low, high);
    doorbell();

    // Abort against the release
    wait_held(on_write, hold_low, high, what, ahead);
    timed_abort(on_write, release_offset, planned, abort_cycle);
    if (ahead) begin
      `BZ_CHECK(store.writes_outstanding > 0,
                $sformatf("%s: no write of the storing layer outstanding at the abort", what))
      faults.release_b_edge = faults.now + 1;
    end
    wait_irq_status(IRQ_ABORT_DONE, TIMED_LIMIT, what);
    `BZ_CHECK(
        store.reads_outstanding == 0 && store.writes_outstanding == 0 && faults.early_beats == 0,
        $sformatf("%s: %0d reads, %0d writes and %0d beats outstanding at ABORT_DONE", what,
                  store.reads_outstanding, store.writes_outstanding, faults.early_beats))
    handshake = error_handshake(kind, hold_low, high, first_beat, failing_addr);
    $display("%s: abort PREADY in cycle %0d, error response handshake in cycle %0d", what,
             abort_cycle, handshake);
    `BZ_CHECK(abort_cycle == planned,
              $sformatf("%s: PREADY of the abort write in cycle %0d, planned for %0d", what,
                        abort_cycle, planned))
    `BZ_CHECK(handshake != 0 && longint'(handshake) - longint'(abort_cycle) == longint'(offset),
              $sformatf(
                  "%s: error response handshake in cycle %0d, PREADY in %0d, offset %0d wanted",
                  what, handshake, abort_cycle, offset))
    `BZ_CHECK(first_error(on_write) == first_beat,
                  $sformatf("%s: an error response in cycle %0d before the timed one", what,
                            first_error(on_write)))
    if (kind == TIMED_READ) begin
      int earlier;
      earlier = 0;
      foreach (faults.events[i])
      if (faults.events[i].kind == EV_AR && faults.events[i].id == AXI_ID_TENSOR &&
          faults.events[i].cycle < first_event(
              EV_AR, hold_low, high
          ))
        earlier++;
      $display("%s: tensor read burst %0d of the layer, at %h, has the error", what, earlier + 1,
               failing_addr);
    end
    if (kind == TIMED_FETCH || kind == TIMED_RECORD)
      `BZ_CHECK(failing_addr == low, $sformatf(
                "%s: failing burst at %h, expected %h", what, failing_addr, low))

    // Registers
    expected_irq = 32'h1 << IRQ_ABORT_DONE;
    expected = previous;
    if (reported) begin
      expected_irq |= 32'h1 << IRQ_ERROR;
      expected.info  = {14'h0, resp, 8'h00, on_write ? 8'd3 : 8'd2};
      expected.index = layer.slot;
      expected.addr  = failing_addr;
    end
    reg_read(REG_IRQ_STATUS, irq_status);
    reg_read(REG_STATUS, status);
    reg_read(REG_RING_HEAD, head);
    read_err_regs(after);
    diffs = {
      compare("IRQ_STATUS", irq_status, expected_irq),
      compare("STATUS", status, 32'h1 << STATUS_HALTED),
      compare("RING_HEAD", head, ahead ? storing.slot : layer.slot),
      compare("ERR_INFO", after.info, expected.info),
      compare("ERR_INDEX", after.index, expected.index),
      compare("ERR_ADDR", after.addr, expected.addr)
    };
    `BZ_CHECK(diffs == "", {what, ":", diffs})
    `BZ_CHECK(vif.irq, $sformatf("%s: o_irq low", what))

    // Memory and bus
    if (ahead) check_no_record(storing);
    check_no_record(layer);
    bound = tensor && reported ? abort_cycle + longint'(offset) + ERROR_BOUND :
        abort_cycle + ABORT_BOUND;
    check_quiet(bound, what);
    if (tensor) begin
      void'(check_started_bursts(layer.span_low, layer.span_high, bound, what));
      check_partial_output(layer, what);
    end

    reg_write(REG_IRQ_STATUS, 32'h7);
    @(posedge vif.clk);
    @(posedge vif.clk);
    `BZ_CHECK(!vif.irq, $sformatf("%s: o_irq high after the clearing write", what))
    counters_clear();
    store.clear_errors();
    faults.release_holds();

    // A head past the layer has already been reported, so only the clean
    // layer is then expected to run.
    if (ahead && int'(head) == storing.slot) begin
      rerun.push_back(storing);
      rerun.push_back(layer);
    end else if (int'(head) == layer.slot) begin
      rerun.push_back(layer);
    end else begin
      void'(queued.pop_front());
    end
    clean = make_conv({what, " clean"}, conv_shape(8, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    put(clean);
    rerun.push_back(clean);
    faults.events.delete();
    doorbell();
    wait_cycles_until_idle(100, {what, " doorbell while halted"});
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), TIMED_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("%s: halted after RESUME", what))
    expect_irq(32'h1 << IRQ_DONE, {what, " after RESUME"});
    check_queued();
    predict_rerun(rerun, what);

    timed_cases++;
    if (errors != errors_before) differing.push_back(what);
    $display("%s: %s", what, errors == errors_before ? "as specified" : $sformatf
             ("%0d checks differ", errors - errors_before));
  endtask

  // TESTS
  // The offset is the error handshake cycle minus the PREADY cycle, and the
  // handshake of a descriptor fetch is that of its last beat. The example
  // layer of 4 to 8 channels on a 9x10 input with a 4x2 kernel at stride 3
  // and 4-bit weights takes the offsets in rising order, then an 8 to 12
  // channel 3x3 layer in falling order. SLVERR and DECERR alternate from case
  // to case, so every offset gets both, and an error report always differs
  // from the one the registers held before. The fetch test then times a
  // prefetch behind a storing layer at a - 1 and a.
  task test_timed(timed_e kind);
    shape_t example;
    shape_t other;
    int offsets[$];
    int count;
    example = shape_of(4, 8, 9, 10, 4, 2, 3, 0, 0, 0, 0);
    example.w4 = 1'b1;
    other = conv_shape(8, 12, 9, 9, 3, 1, 1);
    offsets = '{-2, -1, 0, 1};
    count = offsets.size();
    store.set_traffic(4, 4, 0, 0, 1'b0);
    ring_program(3);
    for (int k = 0; k < 2 * count; k++)
      timed_round(kind, k % 2 == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                  k < count ? offsets[k] : offsets[2*count-1-k], k < count ? example : other,
                  k < count ? "example layer" : "3x3 layer");
    if (kind == TIMED_FETCH) begin
      timed_round(kind, AXI_RESP_SLVERR, -1, example, "example layer", 1'b1);
      timed_round(kind, AXI_RESP_DECERR, 0, other, "3x3 layer", 1'b1);
    end
    $display("%s: %0d of %0d cases as specified", kind.name(), timed_cases - differing.size(),
             timed_cases);
    foreach (differing[i]) $display("  differs: %s", differing[i]);
  endtask

endclass
