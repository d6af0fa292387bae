// Error, abort, ring and reset tests of the top-level testbench.

// AXI TRACE
typedef enum int {
  EV_AR,
  EV_R,   // last beat of a read burst
  EV_AW,
  EV_W,   // one write beat, with the address of its burst
  EV_B
} bz_tb_axi_event_e;

typedef struct {
  bz_tb_axi_event_e      kind;
  longint unsigned       cycle;        // handshake
  longint unsigned       first_cycle;  // AR, AW and W: first cycle presented; R: first beat
  longint unsigned       addr;         // burst address
  int                    len;          // W: beat index in the burst
  logic [AXI_ID_W-1:0]   id;
  logic [AXI_RESP_W-1:0] resp;
  bit                    strobed;      // W: some strobe bit set
} bz_tb_axi_event_t;

// Memory contents and knobs, plus held addresses, late error responses and a
// log of every handshake.
class bz_tb_axi_fault_store extends bz_tb_axi_store;
  longint unsigned now = 0;  // clock edges since time zero
  bz_tb_axi_event_t events[$];

  // AR or AW addresses in a range wait with ready low, W beats of bursts in a
  // range wait from a given beat on, and R data or B responses of bursts in a
  // range are not returned while the hold is set.
  bit hold_ar = 1'b0;
  bit hold_aw = 1'b0;
  bit hold_w = 1'b0;
  bit hold_r = 1'b0;
  bit hold_b = 1'b0;
  longint unsigned hold_ar_low;
  longint unsigned hold_ar_high;
  longint unsigned hold_aw_low;
  longint unsigned hold_aw_high;
  longint unsigned hold_w_low;
  longint unsigned hold_w_high;
  int hold_w_beat;
  longint unsigned hold_r_low;
  longint unsigned hold_r_high;
  longint unsigned hold_b_low;
  longint unsigned hold_b_high;
  // Edge, counted as now, from which a held R burst or B response goes out.
  // Zero keeps it held until the hold is released.
  longint unsigned release_r_edge = 0;
  longint unsigned release_b_edge = 0;
  int ar_held_cycles = 0;
  int aw_held_cycles = 0;
  int w_held_cycles = 0;
  int b_held_cycles = 0;

  int error_delay = 0;  // extra cycles before an error B response
  bit one_write = 1'b0;  // AWREADY low while a write burst is outstanding

  // Outstanding transactions by kind
  int desc_reads = 0;
  int tensor_reads = 0;
  int watched_writes = 0;  // writes outstanding inside the watched range
  int early_beats = 0;  // W beats waiting for their address
  int tensor_reads_done = 0;  // tensor read bursts completed
  int writes_started = 0;  // write addresses accepted
  longint unsigned watch_low = 0;
  longint unsigned watch_high = 0;

  function void log(bz_tb_axi_event_e kind, longint unsigned first_cycle, longint unsigned addr,
                    int len, logic [AXI_ID_W-1:0] id, logic [AXI_RESP_W-1:0] resp, bit strobed,
                    longint unsigned cycle = 0);
    bz_tb_axi_event_t event_entry;
    event_entry.kind = kind;
    event_entry.cycle = cycle != 0 ? cycle : now;
    event_entry.first_cycle = first_cycle;
    event_entry.addr = addr;
    event_entry.len = len;
    event_entry.id = id;
    event_entry.resp = resp;
    event_entry.strobed = strobed;
    events.push_back(event_entry);
  endfunction

  function bit watched(longint unsigned addr);
    return addr >= watch_low && addr < watch_high;
  endfunction

  function void hold_reads(longint unsigned low, longint unsigned high);
    hold_ar_low = low;
    hold_ar_high = high;
    ar_held_cycles = 0;
    hold_ar = 1'b1;
  endfunction

  function void hold_writes(longint unsigned low, longint unsigned high);
    hold_aw_low = low;
    hold_aw_high = high;
    aw_held_cycles = 0;
    hold_aw = 1'b1;
  endfunction

  function void hold_beats(longint unsigned low, longint unsigned high, int beat);
    hold_w_low = low;
    hold_w_high = high;
    hold_w_beat = beat;
    w_held_cycles = 0;
    hold_w = 1'b1;
  endfunction

  function void hold_read_data(longint unsigned low, longint unsigned high);
    hold_r_low = low;
    hold_r_high = high;
    hold_r = 1'b1;
  endfunction

  function void hold_responses(longint unsigned low, longint unsigned high);
    hold_b_low = low;
    hold_b_high = high;
    b_held_cycles = 0;
    hold_b = 1'b1;
  endfunction

  function void release_holds();
    hold_ar = 1'b0;
    hold_aw = 1'b0;
    hold_w = 1'b0;
    hold_r = 1'b0;
    hold_b = 1'b0;
    release_r_edge = 0;
    release_b_edge = 0;
  endfunction
endclass

class bz_tb_top_err_env extends bz_tb_top_env;

  localparam int ABORT_BOUND = 3;  // from the PREADY cycle of the abort write to the last tensor request
  localparam int ERROR_BOUND = 1;  // from the handshake of the first error response to the last new request
  localparam int HOLD_CYCLES = 24;  // a held request waits this long after the abort
  localparam int RECORD_HOLD = 5000;  // record response held after the next layer's ifmap load
  localparam longint unsigned RECORD_END = RECORD_ADDR + 64'h1_0000;
  localparam longint unsigned BURST_BLOCK = 512;  // bursts never leave a 512-byte block
  localparam longint unsigned ERROR_LIMIT = 100_000;
  localparam int DETAIL_FOLD = 5;  // record detail of the FOLD legality rule
  localparam int ILLEGAL_DRAWS = 20;  // draws of one illegal variant before the test fails

  typedef enum int {
    ACCESS_DESC,
    ACCESS_IFMAP,
    ACCESS_WEIGHT,
    ACCESS_PARAM,
    ACCESS_RESIDUAL,
    ACCESS_OUTPUT,
    ACCESS_RECORD
  } access_e;

  typedef enum int {
    ABORT_AT_OFFSET,
    ABORT_BOTH_OUTSTANDING,
    ABORT_AR_HELD,
    ABORT_AW_HELD,
    ABORT_RECORD_AW_HELD,
    ABORT_RECORD_B_HELD,
    ABORT_W_HELD,
    ABORT_FETCHING,
    ABORT_FETCH_HELD,
    ABORT_LOADING,
    ABORT_QUIET
  } abort_e;

  bz_tb_axi_fault_store faults;
  bit abort_counts = 1'b0;  // compare DRAM_RD and DRAM_WR with the bus after every abort
  int quiet_loads = 0;  // tensor read bursts of the first layer before ABORT_QUIET counts
  int unsigned blank[int];  // record slot words before the run, by ring order
  byte unsigned prefill[longint unsigned];  // output span bytes before the run, by address

  function new(virtual bz_tb_top_if top_vif, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    super.new(top_vif, axi_store, apb_port, rows, cols, banks, lanes);
    if (!$cast(faults, axi_store)) $fatal(1, "the AXI memory keeps no trace");
  endfunction

  virtual task run_test(string name);
    case (name)
      "top_err_desc": test_error_kind(ACCESS_DESC);
      "top_err_ifmap": test_error_kind(ACCESS_IFMAP);
      "top_err_weight": test_error_kind(ACCESS_WEIGHT);
      "top_err_param": test_error_kind(ACCESS_PARAM);
      "top_err_residual": test_error_kind(ACCESS_RESIDUAL);
      "top_err_output": test_error_kind(ACCESS_OUTPUT);
      "top_err_record": test_error_kind(ACCESS_RECORD);
      "top_err_late_write": test_late_write();
      "top_err_wstrb": test_error_wstrb();
      "top_err_alone": test_error_alone();
      "top_err_overlap": test_error_overlap();
      "top_abort_random": test_abort_random();
      "top_abort_drain": test_abort_drain();
      "top_abort_record": test_abort_record();
      "top_abort_wstrb": test_abort_wstrb();
      "top_abort_phases": test_abort_phases();
      "top_ring_wrap": test_ring_wrap();
      "top_reset_kinds": test_reset_kinds();
      "top_reset_states": test_reset_states();
      "top_illegal_rules": test_illegal_rules();
      default: super.run_test(name);
    endcase
  endtask

  // TRAFFIC
  function void random_traffic(int max_latency);
    store.set_traffic($urandom_range(4, max_latency), $urandom_range(4, max_latency),
                      $urandom_range(5, 20), $urandom_range(5, 25), 1'($urandom_range(0, 1)));
  endfunction

  // LAYER ADDRESSES
  function longint unsigned ifmap_addr_of(bz_tb_layer layer);
    return {24'h0, layer.desc[W_ADDR_HI][7:0], layer.desc[W_IFMAP_ADDR]};
  endfunction

  function longint unsigned ifmap_bytes_of(bz_tb_layer layer);
    return longint'(ceil_div(int'(field(layer.desc[W_CHANNELS], 0, 16)), 4)) *
        longint'(layer.desc[W_IF_GROUP_STRIDE]);
  endfunction

  function longint unsigned param_addr_of(bz_tb_layer layer);
    return {24'h0, layer.desc[W_ADDR_HI][23:16], layer.desc[W_PARAM_ADDR]};
  endfunction

  function longint unsigned resid_addr_of(bz_tb_layer layer);
    return {24'h0, layer.desc[W_ADDR_HI][31:24], layer.desc[W_RESID_ADDR]};
  endfunction

  function longint unsigned record_addr_of(bz_tb_layer layer);
    return RECORD_ADDR + longint'(32 * layer.slot);
  endfunction

  // RING WITH RECORD SNAPSHOTS
  task put(bz_tb_layer layer);
    ring_put(layer);
    for (int i = 0; i < RECORD_WORDS; i++)
      blank[RECORD_WORDS*layer.order+i] = store.read_word(record_addr_of(layer) + longint'(4 * i));
    if (layer.has_output)
      for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++)
        prefill[addr] = store.read_byte(addr);
  endtask

  // A stopped layer leaves in its output span only bytes of its own output,
  // so every byte holds its value from before the run or the model's.
  function void check_partial_output(bz_tb_layer layer, string what);
    int written;
    int mismatches;
    written = 0;
    mismatches = 0;
    for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++) begin
      byte unsigned got;
      byte unsigned old;
      int expected;
      got = store.read_byte(addr);
      old = prefill[addr];
      expected = bz_model_mem_read(longint'(addr));
      if (got != old) written++;
      if (got != old && int'(got) != expected) begin
        if (mismatches < MAX_REPORTED)
          $display(
              "FAIL %s: byte %h (%s) is %02h, neither %02h from before nor %02h",
              what,
              addr,
              position(
                  layer, addr
              ),
              got,
              old,
              expected
          );
        mismatches++;
      end
    end
    `BZ_CHECK(mismatches == 0, $sformatf(
              "%s: %0d bytes of %s hold neither their old value nor the output",
              what,
              mismatches,
              layer.name
              ))
    $display("%s: %0d of %0d bytes of %s written before the stop", what, written,
             layer.span_high - layer.span_low, layer.name);
  endfunction

  function void check_no_record(bz_tb_layer layer);
    for (int i = 0; i < RECORD_WORDS; i++)
      `BZ_CHECK(store.read_word(record_addr_of(layer) + longint'(4 * i)
                ) == blank[RECORD_WORDS*layer.order+i], $sformatf(
                "%s: record slot %0d written", layer.name, layer.slot))
  endfunction

  // TRACE QUERIES
  function bit in_span(longint unsigned addr, longint unsigned low, longint unsigned high);
    return addr >= low && addr < high;
  endfunction

  // Last handshake of a kind inside a range, zero when there is none
  function longint unsigned last_event(bz_tb_axi_event_e kind, longint unsigned low,
                                       longint unsigned high);
    longint unsigned cycle;
    cycle = 0;
    foreach (faults.events[i])
    if (faults.events[i].kind == kind && in_span(faults.events[i].addr, low, high))
      cycle = faults.events[i].cycle;
    return cycle;
  endfunction

  // First handshake of a kind inside a range, zero when there is none
  function longint unsigned first_event(bz_tb_axi_event_e kind, longint unsigned low,
                                        longint unsigned high);
    foreach (faults.events[i])
    if (faults.events[i].kind == kind && in_span(faults.events[i].addr, low, high))
      return faults.events[i].cycle;
    return 0;
  endfunction

  // First cycle in which a request of a kind inside a range was presented
  function longint unsigned first_presented(bz_tb_axi_event_e kind, longint unsigned low,
                                            longint unsigned high);
    foreach (faults.events[i])
    if (faults.events[i].kind == kind && in_span(faults.events[i].addr, low, high))
      return faults.events[i].first_cycle;
    return 0;
  endfunction

  function bit error_burst(longint unsigned addr, bit on_write);
    foreach (faults.events[i])
    if (faults.events[i].kind == (on_write ? EV_B : EV_R) && faults.events[i].resp != 0 &&
        faults.events[i].addr == addr)
      return 1'b1;
    return 1'b0;
  endfunction

  // Handshake of the first error response. A read burst is logged at its
  // last beat, and every beat of it carries the error, so its first beat is
  // the one that counts.
  function longint unsigned first_error(bit on_write);
    longint unsigned cycle;
    cycle = 0;
    foreach (faults.events[i])
    if (faults.events[i].kind == (on_write ? EV_B : EV_R) && faults.events[i].resp != 0) begin
      longint unsigned handshake;
      handshake = on_write ? faults.events[i].cycle : faults.events[i].first_cycle;
      if (cycle == 0 || handshake < cycle) cycle = handshake;
    end
    return cycle;
  endfunction

  // A layer's first write waits until every write of the earlier layer is acknowledged.
  function void check_write_order(bz_tb_layer earlier, bz_tb_layer later);
    check_writes_after(later, last_event(EV_B, earlier.span_low, earlier.span_high), {
                       "the last write of ", earlier.name});
  endfunction

  function void check_writes_after(bz_tb_layer later, longint unsigned acked, string earlier);
    foreach (faults.events[i]) begin
      bz_tb_axi_event_t entry;
      entry = faults.events[i];
      if ((entry.kind == EV_AW || entry.kind == EV_W) && in_span(
              entry.addr, later.span_low, later.span_high
          ))
        `BZ_CHECK(entry.cycle > acked, $sformatf(
                  "%s: write at %h in cycle %0d before %s was acknowledged in cycle %0d",
                  later.name,
                  entry.addr,
                  entry.cycle,
                  earlier,
                  acked
                  ))
    end
  endfunction

  // Later than the cycle after the first error response, no tensor read is
  // presented, only the earlier layer's writes and records start, and the
  // failing and later layers' beats carry no strobe.
  function int check_stopped(bz_tb_layer earlier, bz_tb_layer failing, bz_tb_layer later,
                             longint unsigned error_cycle, string what);
    int quiet_beats;
    quiet_beats = 0;
    foreach (faults.events[i]) begin
      bz_tb_axi_event_t entry;
      bit stopped;
      entry = faults.events[i];
      if (entry.first_cycle <= error_cycle + ERROR_BOUND) continue;
      stopped = in_span(entry.addr, failing.span_low, failing.span_high) ||
          in_span(entry.addr, later.span_low, later.span_high);
      case (entry.kind)
        EV_AR:
        `BZ_CHECK(entry.id != AXI_ID_TENSOR, $sformatf(
                  "%s: tensor read at %h presented in cycle %0d after the error in %0d",
                  what,
                  entry.addr,
                  entry.first_cycle,
                  error_cycle
                  ))
        EV_AW:
        `BZ_CHECK(in_span(entry.addr, earlier.span_low, earlier.span_high) || in_span(
                  entry.addr, RECORD_ADDR, RECORD_END), $sformatf(
                  "%s: write at %h presented in cycle %0d after the error in %0d",
                  what,
                  entry.addr,
                  entry.first_cycle,
                  error_cycle
                  ))
        EV_W:
        if (stopped) begin
          quiet_beats++;
          `BZ_CHECK(!entry.strobed,
                    $sformatf("%s: beat at %h presented in cycle %0d after the error has strobes",
                              what, entry.addr, entry.first_cycle))
        end
        default: ;
      endcase
    end
    $display("%s: %0d beats of stopped layers after the error, all checked for zero strobes", what,
             quiet_beats);
    return quiet_beats;
  endfunction

  // A descriptor fetch or record write started by the abort may be presented
  // later, behind an address that waits on its channel at the bound. Tensor
  // requests may not.
  function bit behind_waiting(bz_tb_axi_event_t entry, longint unsigned bound);
    if (entry.kind == EV_AR && entry.id != AXI_ID_DESC) return 1'b0;
    if (entry.kind == EV_AW && !in_span(entry.addr, RECORD_ADDR, RECORD_END)) return 1'b0;
    foreach (faults.events[i])
    if (faults.events[i].kind == entry.kind && faults.events[i].first_cycle <= bound &&
        faults.events[i].cycle >= bound)
      return 1'b1;
    return 1'b0;
  endfunction

  // Every write burst of a range accepted by the bound and still sending
  // beats after it has exactly its beats, and those first presented after
  // the bound have zero strobes. Returns the number of such bursts.
  function int check_started_bursts(longint unsigned low, longint unsigned high,
                                    longint unsigned bound, string what);
    int straddling;
    straddling = 0;
    foreach (faults.events[i]) begin
      bz_tb_axi_event_t burst;
      int beats;
      int late;
      int strobed_late;
      burst = faults.events[i];
      if (burst.kind != EV_AW || !in_span(burst.addr, low, high) || burst.cycle > bound) continue;
      beats = 0;
      late = 0;
      strobed_late = 0;
      for (int k = i + 1; k < faults.events.size() && beats <= burst.len; k++) begin
        if (faults.events[k].kind != EV_W || faults.events[k].addr != burst.addr) continue;
        if (faults.events[k].len != beats) break;
        beats++;
        if (faults.events[k].first_cycle > bound) begin
          late++;
          strobed_late += int'(faults.events[k].strobed);
        end
      end
      `BZ_CHECK(beats == burst.len + 1, $sformatf(
                "%s: burst at %h accepted in cycle %0d has %0d of its %0d beats",
                what,
                burst.addr,
                burst.cycle,
                beats,
                burst.len + 1
                ))
      if (late == 0) continue;
      straddling++;
      `BZ_CHECK(strobed_late == 0, $sformatf(
                "%s: burst at %h has %0d strobed beats first presented after cycle %0d",
                what,
                burst.addr,
                strobed_late,
                bound
                ))
      $display("%s: burst at %h, %0d of %0d beats first presented after cycle %0d", what,
               burst.addr, late, burst.len + 1, bound);
    end
    return straddling;
  endfunction

  // The earlier layer's record is acknowledged before the later one's is presented.
  function void check_record_order(bz_tb_layer earlier, bz_tb_layer later);
    longint unsigned done;
    longint unsigned started;
    done = last_event(EV_B, record_addr_of(earlier), record_addr_of(earlier) + 32);
    started = first_event(EV_AW, record_addr_of(later), record_addr_of(later) + 32);
    `BZ_CHECK(done != 0, $sformatf("%s: no record write acknowledged", earlier.name))
    if (started != 0)
      `BZ_CHECK(done < started, $sformatf(
                "%s: record presented in cycle %0d before %s's record ended in cycle %0d",
                later.name,
                started,
                earlier.name,
                done
                ))
  endfunction

  // STATUS POLLING
  // A wait that runs out prints the state of the ports and the last handshakes.
  task dump_state(string what);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] head;
    int first;
    reg_read(REG_STATUS, status);
    reg_read(REG_RING_HEAD, head);
    $display("%s: STATUS %h, RING_HEAD %0d, %0d reads and %0d writes outstanding, %0d early beats",
             what, status, head, store.reads_outstanding, store.writes_outstanding,
             faults.early_beats);
    first = faults.events.size() > 16 ? faults.events.size() - 16 : 0;
    for (int i = first; i < faults.events.size(); i++)
      $display(
          "  %s at %h len %0d resp %0d in cycle %0d",
          faults.events[i].kind.name(),
          faults.events[i].addr,
          faults.events[i].len,
          faults.events[i].resp,
          faults.events[i].cycle
      );
  endtask

  task wait_status(int index, longint unsigned limit, string what);
    logic [APB_DATA_W-1:0] status;
    longint unsigned start;
    start = vif.cycle;
    forever begin
      reg_read(REG_STATUS, status);
      if (status[index]) break;
      if (vif.cycle - start > limit) begin
        `BZ_CHECK(0, $sformatf("%s: STATUS bit %0d never set", what, index))
        dump_state(what);
        break;
      end
      repeat (16) @(posedge vif.clk);
    end
  endtask

  task wait_irq_status(int index, longint unsigned limit, string what);
    logic [APB_DATA_W-1:0] status;
    longint unsigned start;
    start = vif.cycle;
    forever begin
      reg_read(REG_IRQ_STATUS, status);
      if (status[index]) break;
      if (vif.cycle - start > limit) begin
        `BZ_CHECK(0, $sformatf("%s: IRQ_STATUS bit %0d never set", what, index))
        dump_state(what);
        break;
      end
      repeat (8) @(posedge vif.clk);
    end
  endtask

  task wait_cycles_until_idle(int cycles, string what);
    longint unsigned address_cycles;
    address_cycles = vif.address_cycles;
    repeat (cycles) @(posedge vif.clk);
    `BZ_CHECK(vif.address_cycles == address_cycles,
              $sformatf("%s: AXI address presented while the engine should be idle", what))
  endtask

  // ERROR REPORT
  // Error registers and, for a layer error, the record. The failing address
  // must be the address of a burst that got the error response.
  task check_error_report(bz_tb_layer failing, int status, logic [AXI_RESP_W-1:0] resp,
                          bit on_write, bit has_record, longint unsigned exact_addr, string what);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    longint unsigned addr;
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, {what, " STATUS"});
    reg_expect(REG_ERR_INFO, {14'h0, resp, 8'h00, 8'(status)}, {what, " ERR_INFO"});
    reg_expect(REG_ERR_INDEX, failing.slot, {what, " ERR_INDEX"});
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    addr = {high, low};
    `BZ_CHECK(error_burst(addr, on_write),
                  $sformatf("%s: ERR_ADDR %h is not the address of a burst answered with an error",
                            what, addr))
    if (exact_addr != 0)
      `BZ_CHECK(addr == exact_addr, $sformatf("%s: ERR_ADDR %h, expected %h", what, addr, exact_addr
                ))
    if (has_record) begin
      longint unsigned recorded;
      recorded = (longint'(store.read_word(record_addr_of(failing) + 12) & 32'hff) << 32) |
          longint'(store.read_word(record_addr_of(failing) + 8));
      `BZ_CHECK(recorded == addr, $sformatf("%s: record address %h, ERR_ADDR %h", what, recorded,
                                            addr))
    end
  endtask

  // Tensor writes accepted and not yet answered before a cycle, records left out
  function int tensor_writes_before(longint unsigned cycle);
    int count;
    count = 0;
    foreach (faults.events[i]) begin
      if (faults.events[i].cycle >= cycle || in_span(
              faults.events[i].addr, RECORD_ADDR, RECORD_END
          ))
        continue;
      if (faults.events[i].kind == EV_AW) count++;
      if (faults.events[i].kind == EV_B) count--;
    end
    return count;
  endfunction

  // SLVERR AND DECERR ON EACH KIND OF ACCESS
  // Three layers: the middle one gets the error response, the first must
  // complete first and the third runs after RESUME. Writes are slow so that
  // the first layer still drains while the failing one loads. With
  // hold_started the error hits the failing layer's first output burst while
  // a later burst of that layer waits in its data phase. With alone the
  // failing layer has BARRIER, so it starts once the first layer's writes are
  // acknowledged, and its own writes go one at a time, so no other tensor
  // write is outstanding at its first error response.
  task error_round(access_e kind, logic [AXI_RESP_W-1:0] resp, bit whole_range,
                   bit hold_started = 1'b0, bit alone = 1'b0);
    bz_tb_layer first;
    bz_tb_layer failing;
    bz_tb_layer next;
    bz_tb_layer rerun[$];
    longint unsigned low;
    longint unsigned high;
    longint unsigned exact;
    bit on_write;
    bit layer_error;
    bit halted;
    int status;
    int head;
    int quiet_beats;
    shape_t failing_shape;
    string what;

    quiet_beats = 0;
    what = $sformatf("%s %s", kind.name(), resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR");
    if (hold_started) what = {what, " with a started burst"};
    if (alone) what = {what, " alone"};
    random_traffic(60);
    if (!alone) store.write_latency = $urandom_range(150, 300);
    ring_program(2);
    faults.events.delete();
    first = make_conv({what, " first"}, conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    failing_shape = conv_shape(8, 12, 9, 9, 3, 1, 1);
    failing_shape.residual = kind == ACCESS_RESIDUAL;
    // Dense rows give output bursts of several beats, so the held one has beats left
    dense = hold_started;
    failing = make_conv({what, " failing"}, failing_shape, alone ? FLAG_BARRIER : 0, 4);
    dense = 1'b0;
    next = make_conv({what, " next"}, conv_shape(12, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    put(first);
    put(failing);
    put(next);

    // Error range
    on_write = kind == ACCESS_OUTPUT || kind == ACCESS_RECORD;
    layer_error = kind != ACCESS_DESC && kind != ACCESS_RECORD;
    status = on_write ? 3 : 2;
    exact = 0;
    case (kind)
      ACCESS_DESC: begin
        low   = RING_ADDR + longint'(128 * failing.slot);
        high  = low + 128;
        exact = low;
      end
      ACCESS_IFMAP: begin
        low  = ifmap_addr_of(failing);
        high = low + ifmap_bytes_of(failing);
      end
      ACCESS_WEIGHT: begin
        // Mid-layer: the first weight bursts succeed
        high = failing.weight_addr + failing.weight_bytes;
        low  = whole_range ? failing.weight_addr :
            failing.weight_addr + ((failing.weight_bytes / 2) & ~longint'(31));
      end
      ACCESS_PARAM: begin
        low  = param_addr_of(failing);
        high = low + longint'(32 * failing.m4);
      end
      ACCESS_RESIDUAL: begin
        high = resid_addr_of(failing) + longint'(failing.m4 * failing.out_group_stride);
        low  = whole_range ? resid_addr_of(failing) : high - longint'(failing.out_group_stride);
      end
      ACCESS_OUTPUT: begin
        // The last output group, so the layer has stored part of its output
        high = failing.out_addr + longint'(failing.m4 * failing.out_group_stride);
        low  = whole_range ? failing.out_addr : high - longint'(failing.out_group_stride);
        if (hold_started) begin
          low  = failing.out_addr;
          high = low + 4;
          faults.hold_beats((low & ~longint'(31)) + 32, failing.span_high, 1);
        end
      end
      default: begin
        low   = record_addr_of(failing);
        high  = low + 32;
        exact = low;
      end
    endcase
    store.add_error(low, high, resp, on_write);
    if (layer_error) begin
      failing.has_output = 1'b0;
      failing.record[0]  = {6'h0, resp, 8'(status), 16'(failing.slot)};
      failing.error_low  = low & ~(BURST_BLOCK - 1);
      failing.error_high = high;
    end
    faults.one_write = alone;
    doorbell();

    // Held beats go on once the error response is in
    if (hold_started) begin
      longint unsigned start;
      start = vif.cycle;
      while ((first_error(
          1'b1
      ) == 0 || faults.w_held_cycles < 8) && vif.cycle - start < ERROR_LIMIT)
      @(posedge vif.clk);
      `BZ_CHECK(faults.w_held_cycles >= 8 && first_error(1'b1) != 0,
                    $sformatf(
                        "%s: no burst of the failing layer waited in its data phase at the error",
                        what))
      repeat (HOLD_CYCLES) @(posedge vif.clk);
      $display("%s: a started burst held for %0d cycles", what, faults.w_held_cycles);
      faults.release_holds();
    end

    // Halt after the first layer completes
    wait_status(STATUS_HALTED, ERROR_LIMIT, what);
    repeat (8) @(posedge vif.clk);
    faults.one_write = 1'b0;
    head = layer_error ? failing.slot + 1 : failing.slot;
    reg_expect(REG_RING_HEAD, head, {what, " RING_HEAD"});
    check_error_report(failing, status, resp, on_write, layer_error, exact, what);
    check_completed(head);
    if (layer_error) check_record_order(first, failing);
    else
      `BZ_CHECK(last_event(EV_B, record_addr_of(first), record_addr_of(first) + 32) != 0, $sformatf(
                "%s: the first layer's record was not written", what))
    check_no_record(next);
    check_write_order(failing, next);
    if (layer_error) begin
      quiet_beats = check_stopped(first, failing, next, first_error(on_write), what);
      if (kind == ACCESS_RESIDUAL || hold_started || alone) check_partial_output(failing, what);
    end
    if (alone) begin
      int outstanding;
      outstanding = tensor_writes_before(first_error(on_write));
      $display("%s: %0d tensor writes outstanding at the first error response", what, outstanding);
      `BZ_CHECK(outstanding == int'(on_write),
                $sformatf(
                    "%s: %0d tensor writes outstanding at the first error response, expected %0d",
                    what, outstanding, int'(on_write)))
    end
    if (hold_started) begin
      int straddling;
      straddling = check_started_bursts(failing.span_low, failing.span_high,
                                        first_error(1'b1) + ERROR_BOUND, what);
      `BZ_CHECK(quiet_beats > 0 && straddling > 0,
                $sformatf("%s: no started burst sent beats after the error", what))
    end
    expect_irq(32'h1 << IRQ_ERROR, what);
    counters_clear();

    // The first layer was still storing when the failing one got its error
    if (kind == ACCESS_WEIGHT && !alone) begin
      longint unsigned error_cycle;
      error_cycle = first_error(1'b0);
      `BZ_CHECK(last_event(EV_B, first.span_low, first.span_high) > error_cycle,
                    $sformatf(
                        "%s: the first layer's writes were all acknowledged before the read error",
                        what))
    end

    // RESUME continues after a layer error and refetches after the others
    store.clear_errors();
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("%s: halted after RESUME", what))
    expect_irq(32'h1 << IRQ_DONE, {what, " after RESUME"});
    check_queued();
    if (!layer_error) rerun.push_back(failing);
    rerun.push_back(next);
    predict_rerun(rerun, what);
    $display("%s: %0d error responses returned", what, store.errors_returned);
  endtask

  // Counters of the layers that run after RESUME, cleared at the halt
  task predict_rerun(bz_tb_layer layers[$], string what);
    longint unsigned total[NUM_COUNTERS];
    foreach (total[i]) total[i] = 0;
    foreach (layers[k]) begin
      longint unsigned counts[NUM_COUNTERS];
      bz_model_predict(layers[k].desc, counts);
      foreach (total[i]) total[i] += counts[i];
    end
    counted_descriptors = layers.size();
    check_counts({what, " after RESUME"}, total, 1'b1);
  endtask

  task test_error_kind(access_e kind);
    error_round(kind, AXI_RESP_SLVERR, 1'b0);
    error_round(kind, AXI_RESP_DECERR, 1'b1);
  endtask

  // Every tensor kind with both responses, no other tensor write outstanding
  task test_error_alone();
    access_e kinds[5];
    kinds = '{ACCESS_IFMAP, ACCESS_WEIGHT, ACCESS_PARAM, ACCESS_RESIDUAL, ACCESS_OUTPUT};
    foreach (kinds[i]) begin
      error_round(kinds[i], AXI_RESP_SLVERR, 1'b1, 1'b0, 1'b1);
      error_round(kinds[i], AXI_RESP_DECERR, 1'b1, 1'b0, 1'b1);
    end
  endtask

  // DESCRIPTOR AND RECORD ERRORS UNDER STORES
  // The fetch of the middle descriptor fails while the first layer stores,
  // because its doorbell is written only once the first layer has a write
  // outstanding, whose responses are then held until the error is in. Or
  // the middle layer's record write fails, with its response held until the
  // third layer has had time to load and compute. The third layer's first
  // write waits for every write of the earlier layers, the record included,
  // so it must present none before the record response. Either way the
  // engine halts with head at the middle descriptor and no record of it, and
  // RESUME fetches it again.
  task overlap_round(access_e kind, logic [AXI_RESP_W-1:0] resp);
    bz_tb_layer first;
    bz_tb_layer failing;
    bz_tb_layer next;
    bz_tb_layer rerun[$];
    longint unsigned low;
    longint unsigned high;
    longint unsigned start;
    bit on_write;
    bit halted;
    int outstanding;
    string what;

    what =
        $sformatf("%s %s under stores", kind.name(), resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR");
    on_write = kind == ACCESS_RECORD;
    random_traffic(40);
    ring_program(2);
    faults.events.delete();
    first = make_conv({what, " first"}, conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    failing = make_conv({what, " failing"}, conv_shape(8, 12, 9, 9, 3, 1, 1), 0, 0);
    next = make_conv({what, " next"}, conv_shape(12, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    put(first);
    put(failing);
    put(next);
    low  = on_write ? record_addr_of(failing) : RING_ADDR + longint'(128 * failing.slot);
    high = low + (on_write ? 32 : 128);
    store.add_error(low, high, resp, on_write);

    // Hold the responses until the error comes under a tensor write
    start = vif.cycle;
    if (on_write) begin
      faults.hold_responses(low, high);
      doorbell();
      while ((faults.b_held_cycles == 0 || last_event(
          EV_R, ifmap_addr_of(next), ifmap_addr_of(next) + ifmap_bytes_of(next)
      ) == 0) && vif.cycle - start < ERROR_LIMIT)
      @(posedge vif.clk);
      repeat (RECORD_HOLD) @(posedge vif.clk);
      `BZ_CHECK(first_event(EV_AW, next.span_low, next.span_high) == 0 && first_event(
                    EV_W, next.span_low, next.span_high) == 0,
                    $sformatf("%s: the third layer wrote while the record response was held", what))
    end else begin
      faults.hold_responses(first.span_low, first.span_high);
      reg_write(REG_RING_TAIL, failing.slot);
      while (first_event(
          EV_AW, first.span_low, first.span_high
      ) == 0 && vif.cycle - start < ERROR_LIMIT)
      @(posedge vif.clk);
      doorbell();
      while (first_error(1'b0) == 0 && vif.cycle - start < ERROR_LIMIT) @(posedge vif.clk);
    end
    `BZ_CHECK(vif.cycle - start < ERROR_LIMIT,
              $sformatf("%s: no %s while the responses were held", what,
                        on_write ? "ifmap load of the third layer" : "fetch error"))
    $display("%s: responses held for %0d cycles", what, faults.b_held_cycles);
    faults.release_holds();

    wait_status(STATUS_HALTED, ERROR_LIMIT, what);
    repeat (8) @(posedge vif.clk);
    outstanding = tensor_writes_before(first_error(on_write));
    $display("%s: %0d tensor writes outstanding at the error response", what, outstanding);
    `BZ_CHECK((outstanding > 0) != on_write,
              $sformatf("%s: %0d tensor writes outstanding at the error response", what,
                        outstanding))
    reg_expect(REG_RING_HEAD, failing.slot, {what, " RING_HEAD"});
    check_error_report(failing, on_write ? 3 : 2, resp, on_write, 1'b0, low, what);
    check_completed(failing.slot);
    check_no_record(failing);
    check_no_record(next);
    check_write_order(failing, next);
    if (on_write) begin
      check_writes_after(next, first_error(1'b1), "the record write");
      check_partial_output(next, what);
    end
    expect_irq(32'h1 << IRQ_ERROR, what);
    counters_clear();

    store.clear_errors();
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("%s: halted after RESUME", what))
    expect_irq(32'h1 << IRQ_DONE, {what, " after RESUME"});
    check_queued();
    rerun.push_back(failing);
    rerun.push_back(next);
    predict_rerun(rerun, what);
  endtask

  task test_error_overlap();
    overlap_round(ACCESS_DESC, AXI_RESP_SLVERR);
    overlap_round(ACCESS_DESC, AXI_RESP_DECERR);
    overlap_round(ACCESS_RECORD, AXI_RESP_SLVERR);
    overlap_round(ACCESS_RECORD, AXI_RESP_DECERR);
  endtask

  task test_error_wstrb();
    error_round(ACCESS_OUTPUT, AXI_RESP_SLVERR, 1'b0, 1'b1);
    error_round(ACCESS_OUTPUT, AXI_RESP_DECERR, 1'b0, 1'b1);
  endtask

  // LATE WRITE ERROR
  // The burst with the last output entry of layer N gets SLVERR 2,000 cycles late. Layer N+1
  // has loaded and computed by then and must not have written anything.
  task test_late_write();
    bz_tb_layer failing;
    bz_tb_layer waiting;
    bz_tb_layer last;
    bz_tb_layer rerun[$];
    longint unsigned low;
    longint unsigned high;
    longint unsigned error_cycle;
    longint unsigned loaded;
    bit halted;

    random_traffic(40);
    faults.error_delay = 2000;
    ring_program(2);
    faults.events.delete();
    failing = make_conv("late N", conv_shape(8, 8, 10, 10, 3, 1, 1), 0, 0);
    waiting = make_conv("late N+1", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    last = make_conv("late N+2", conv_shape(12, 8, 6, 6, 3, 1, 1), FLAG_IRQ, 0);
    put(failing);
    put(waiting);
    put(last);
    low = failing.out_addr + longint'((failing.m4 - 1) * failing.out_group_stride +
                                      (failing.e - 1) * failing.out_row_stride + 4 * (failing.f - 1));
    high = low + 4;
    store.add_error(low, high, AXI_RESP_SLVERR, 1'b1);
    failing.has_output = 1'b0;
    failing.record[0]  = {6'h0, AXI_RESP_SLVERR, 8'd3, 16'(failing.slot)};
    failing.error_low  = low & ~(BURST_BLOCK - 1);
    failing.error_high = high;
    doorbell();

    wait_status(STATUS_HALTED, ERROR_LIMIT, "late write");
    repeat (8) @(posedge vif.clk);
    reg_expect(REG_RING_HEAD, waiting.slot, "late write RING_HEAD");
    check_error_report(failing, 3, AXI_RESP_SLVERR, 1'b1, 1'b1, 0, "late write");
    check_completed(waiting.slot);
    check_no_record(waiting);
    check_no_record(last);

    // N+1 loaded well before the error and wrote nothing before it
    error_cycle = first_error(1'b1);
    loaded = last_event(EV_R, waiting.weight_addr, waiting.weight_addr + waiting.weight_bytes);
    if (last_event(
            EV_R, ifmap_addr_of(waiting), ifmap_addr_of(waiting) + ifmap_bytes_of(waiting)
        ) > loaded)
      loaded = last_event(
          EV_R, ifmap_addr_of(waiting), ifmap_addr_of(waiting) + ifmap_bytes_of(waiting)
      );
    $display("late write: N+1 loaded in cycle %0d, error response in cycle %0d", loaded,
             error_cycle);
    `BZ_CHECK(loaded != 0 && loaded + 1000 < error_cycle,
              "late write: N+1 had not loaded 1,000 cycles before the error response")
    check_write_order(failing, waiting);
    void'(check_stopped(failing, failing, waiting, error_cycle, "late write"));
    expect_irq(32'h1 << IRQ_ERROR, "late write");
    counters_clear();

    faults.error_delay = 0;
    store.clear_errors();
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, "late write: halted after RESUME")
    expect_irq(32'h1 << IRQ_DONE, "late write after RESUME");
    check_queued();
    rerun.push_back(waiting);
    rerun.push_back(last);
    predict_rerun(rerun, "late write");
  endtask

  // ABORT
  // Every tensor beat first presented after the abort has zero strobes, no
  // burst starts after it, and nothing is outstanding when ABORT_DONE is set.
  task check_abort(bz_tb_layer layers[$], longint unsigned abort_cycle, string what,
                   output int head, output int quiet_beats);
    logic [APB_DATA_W-1:0] value;
    quiet_beats = 0;
    wait_irq_status(IRQ_ABORT_DONE, 50_000, what);
    `BZ_CHECK(
        store.reads_outstanding == 0 && store.writes_outstanding == 0 && faults.early_beats == 0,
        $sformatf("%s: %0d reads, %0d writes and %0d beats outstanding at ABORT_DONE", what,
                  store.reads_outstanding, store.writes_outstanding, faults.early_beats))
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, {what, " STATUS"});
    reg_read(REG_RING_HEAD, value);
    head = int'(value);
    wait_cycles_until_idle(100, what);

    foreach (faults.events[i]) begin
      bz_tb_axi_event_t entry;
      entry = faults.events[i];
      if (entry.first_cycle <= abort_cycle + ABORT_BOUND) continue;
      case (entry.kind)
        EV_AR, EV_AW:
        `BZ_CHECK(behind_waiting(entry, abort_cycle + ABORT_BOUND), $sformatf(
                  "%s: %s burst at %h presented in cycle %0d after the abort in %0d",
                  what,
                  entry.kind.name(),
                  entry.addr,
                  entry.first_cycle,
                  abort_cycle
                  ))
        EV_W:
        if (!in_span(entry.addr, RECORD_ADDR, RECORD_END)) begin
          quiet_beats++;
          `BZ_CHECK(!entry.strobed,
                    $sformatf(
                        "%s: tensor beat at %h presented in cycle %0d after the abort has strobes",
                        what, entry.addr, entry.first_cycle))
        end
        default: ;
      endcase
    end
    $display("%s: %0d tensor beats after the abort, all checked for zero strobes", what,
             quiet_beats);

    // Completed layers are intact, aborted ones wrote no record
    foreach (layers[i]) begin
      if (layers[i].order < head) begin
        check_record(layers[i]);
        check_output(layers[i]);
      end else begin
        check_no_record(layers[i]);
      end
    end
    expect_irq(32'h1 << IRQ_ABORT_DONE, what);
  endtask

  // Reprograms the ring, rings the doorbell while halted, then RESUME runs
  // the layers that were aborted.
  task rerun_after_abort(bz_tb_layer layers[$], int head, string what);
    bit halted;
    queued.delete();
    ring_program(2);
    foreach (layers[i]) if (layers[i].order >= head) put(layers[i]);
    if (ring_tail == 0) begin
      reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
      return;
    end
    faults.events.delete();
    doorbell();
    wait_cycles_until_idle(100, {what, " doorbell while halted"});
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("%s: halted after RESUME", what))
    check_queued();
    check_counters({what, " rerun"});
  endtask

  // The abort write, and the cycle numbered as in the AXI trace in which its
  // PREADY was high. The access is watched at the falling edge, after the
  // master has taken PREADY at the rising one.
  task abort_write(output longint unsigned pready_cycle);
    int posted;
    posted = apb.completed;
    fork
      reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_ABORT));
    join_none
    do @(negedge vif.clk); while (apb.completed == posted);
    pready_cycle = faults.now;
    wait fork;
  endtask

  // One abort of two back-to-back layers, triggered by time, by a held
  // request, by the bus state or by a quiet bus. ABORT_QUIET aborts from
  // offset cycles after the first layer's quiet_loads read bursts on, in a
  // cycle with nothing outstanding and before any write.
  task abort_round(abort_e trigger, int offset, bz_tb_layer layers[$], string what);
    longint unsigned start;
    longint unsigned loaded;
    longint unsigned abort_cycle;
    longint unsigned r_beats;
    longint unsigned w_beats;
    int head;
    int reads;
    int writes;
    int quiet_beats;

    queued.delete();
    ring_program(2);
    r_beats = store.r_beats;
    w_beats = store.w_beats;
    faults.release_holds();
    faults.tensor_reads_done = 0;
    faults.writes_started = 0;
    foreach (layers[i]) put(layers[i]);
    case (trigger)
      ABORT_FETCH_HELD: faults.hold_reads(RING_ADDR, RING_ADDR + longint'(128 * ring_slots()));
      ABORT_AR_HELD: faults.hold_reads(layers[1].weight_addr, layers[1].weight_addr + 64'h1000);
      ABORT_AW_HELD: faults.hold_writes(layers[0].span_low, layers[0].span_high);
      ABORT_RECORD_AW_HELD:
      faults.hold_writes(record_addr_of(layers[0]), record_addr_of(layers[0]) + 32);
      ABORT_RECORD_B_HELD:
      faults.hold_responses(record_addr_of(layers[0]), record_addr_of(layers[0]) + 32);
      ABORT_W_HELD: faults.hold_beats(layers[0].span_low, layers[0].span_high, offset);
      default: ;
    endcase
    faults.events.delete();
    doorbell();

    // Wait for the trigger
    start  = vif.cycle;
    loaded = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.cycle - start > ERROR_LIMIT) begin
        `BZ_CHECK(0, $sformatf("%s: abort trigger never reached", what))
        break;
      end
      if (loaded == 0 && faults.tensor_reads_done >= quiet_loads) loaded = vif.cycle;
      case (trigger)
        ABORT_AT_OFFSET: if (vif.cycle - start >= longint'(offset)) break;
        ABORT_BOTH_OUTSTANDING:
        if (store.reads_outstanding > 0 && store.writes_outstanding > 0) break;
        ABORT_FETCHING:
        if (faults.desc_reads > 0 && faults.tensor_reads == 0 && store.writes_outstanding == 0)
          break;
        ABORT_LOADING: if (faults.tensor_reads >= 2 && store.writes_outstanding == 0) break;
        ABORT_QUIET:
        if (loaded != 0 && vif.cycle - loaded >= longint'(offset) && faults.writes_started == 0 &&
            store.reads_outstanding == 0 && store.writes_outstanding == 0)
          break;
        ABORT_AR_HELD, ABORT_FETCH_HELD: if (faults.ar_held_cycles >= 8) break;
        ABORT_AW_HELD, ABORT_RECORD_AW_HELD: if (faults.aw_held_cycles >= 8) break;
        ABORT_W_HELD: if (faults.w_held_cycles >= 8) break;
        default: if (faults.b_held_cycles >= 8) break;
      endcase
    end
    reads  = store.reads_outstanding;
    writes = store.writes_outstanding;
    abort_write(abort_cycle);
    $display("%s: abort in cycle %0d with %0d reads and %0d writes outstanding", what,
             vif.cycle - start, reads, writes);
    if (trigger inside {ABORT_AR_HELD, ABORT_FETCH_HELD, ABORT_AW_HELD, ABORT_RECORD_AW_HELD,
                        ABORT_RECORD_B_HELD, ABORT_W_HELD}) begin
      repeat (HOLD_CYCLES) @(posedge vif.clk);
      faults.release_holds();
    end
    check_abort(layers, abort_cycle, what, head, quiet_beats);
    if (abort_counts)
      check_bus_counters(what, r_beats, w_beats, trigger inside {ABORT_FETCHING, ABORT_FETCH_HELD});
    if (trigger == ABORT_W_HELD) begin
      int straddling;
      straddling = check_started_bursts(layers[0].span_low, layers[0].span_high,
                                        abort_cycle + ABORT_BOUND, what);
      `BZ_CHECK(quiet_beats > 0 && straddling > 0,
                $sformatf("%s: no started burst sent beats after the abort", what))
      check_partial_output(layers[0], what);
    end
    if (trigger == ABORT_RECORD_AW_HELD || trigger == ABORT_RECORD_B_HELD)
      `BZ_CHECK(head == 1, $sformatf(
                "%s: head %0d after the record in flight, expected 1", what, head))
    rerun_after_abort(layers, head, what);
  endtask

  // DRAM_RD and DRAM_WR count 32 per R and W handshake, whatever the engine
  // did with the beat. With no descriptor back before the abort, no layer
  // started, so nothing reached the buffer or the array either.
  task check_bus_counters(string what, longint unsigned r_beats, longint unsigned w_beats,
                          bit before_any_layer);
    longint unsigned value[NUM_COUNTERS];
    string line;
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(i, value[i]);
    `BZ_CHECK(value[CNT_DRAM_RD] == 32 * (store.r_beats - r_beats),
              $sformatf("%s: DRAM_RD is %0d after the abort, %0d R beats on the bus", what,
                        value[CNT_DRAM_RD], store.r_beats - r_beats))
    `BZ_CHECK(value[CNT_DRAM_WR] == 32 * (store.w_beats - w_beats),
              $sformatf("%s: DRAM_WR is %0d after the abort, %0d W beats on the bus", what,
                        value[CNT_DRAM_WR], store.w_beats - w_beats))
    if (before_any_layer) begin
      foreach (faults.events[i])
        `BZ_CHECK(
            (faults.events[i].kind == EV_AR || faults.events[i].kind == EV_R) &&
                  faults.events[i].id == AXI_ID_DESC,
            $sformatf(
            "%s: %s at %h although no descriptor had arrived",
            what,
            faults.events[i].kind.name(),
            faults.events[i].addr
            ))
      for (int i = CNT_GLB; i <= CNT_MACS; i++)
        `BZ_CHECK(value[i] == 0, $sformatf(
                  "%s: counter %s is %0d with no layer started", what, COUNTER_NAMES[i], value[i]))
    end
    line = $sformatf("%s counters after the abort:", what);
    for (int i = 0; i < NUM_COUNTERS; i++)
      line = {line, $sformatf(" %s %0d", COUNTER_NAMES[i], value[i])};
    $display("%s", line);
  endtask

  function void abort_layers(string what, shape_t shape, int fold_mode,
                             output bz_tb_layer layers[$]);
    layers.delete();
    layers.push_back(make_conv({what, " A"}, shape, 0, fold_mode));
    layers.push_back(make_conv({what, " B"}, shape, 0, 0));
  endfunction

  // Aborts spread over the run of two layers, each with its own jitter
  task test_abort_random();
    bz_tb_layer layers[$];
    longint unsigned start;
    longint unsigned duration;
    bit halted;

    random_traffic(60);
    abort_layers("reference", conv_shape(16, 16, 12, 12, 3, 1, 1), 4, layers);
    ring_program(2);
    foreach (layers[i]) put(layers[i]);
    start = vif.cycle;
    doorbell();
    wait_head(2, ERROR_LIMIT, halted);
    duration = vif.cycle - start;
    check_queued();
    $display("abort random: two layers take %0d cycles", duration);

    for (int k = 0; k < 6; k++) begin
      int offset;
      string what;
      what   = $sformatf("abort %0d", k);
      offset = int'(duration) * (2 * k + 1) / 12 + $urandom_range(0, int'(duration) / 12);
      random_traffic(60);
      abort_layers(what, conv_shape(16, 16, 12, 12, 3, 1, 1), 4, layers);
      abort_round(ABORT_AT_OFFSET, offset, layers, what);
    end

    // Slow write responses, so the second layer loads while the first stores
    random_traffic(60);
    store.write_latency = 200;
    abort_layers("abort with reads and writes", conv_shape(16, 16, 12, 12, 3, 1, 1), 0, layers);
    abort_round(ABORT_BOTH_OUTSTANDING, 0, layers, "abort with reads and writes");
  endtask

  // Abort while the first tile's output address is held, so the next tile
  // computes and its psums drain through the buffer; then while a weight read
  // of the second layer is held.
  task test_abort_drain();
    bz_tb_layer layers[$];
    random_traffic(40);
    abort_layers("drain", conv_shape(64, 16, 12, 12, 3, 1, 1), 4, layers);
    `BZ_CHECK(passes_of(layers[0].desc).vertical > 1 && passes_of(layers[0].desc).tiles > 1,
                  "drain: the layer has a single vertical pass or a single tile")
    abort_round(ABORT_AW_HELD, 0, layers, "abort in drain");
    random_traffic(40);
    abort_layers("held read", conv_shape(16, 16, 10, 10, 3, 1, 1), 0, layers);
    abort_round(ABORT_AR_HELD, 0, layers, "abort with a held read");
  endtask

  // Abort while the first layer's record address is held, then while its
  // response is held. The record completes and head passes it.
  task test_abort_record();
    bz_tb_layer layers[$];
    random_traffic(40);
    abort_layers("record address", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_RECORD_AW_HELD, 0, layers, "abort with a held record address");
    random_traffic(40);
    abort_layers("record response", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_RECORD_B_HELD, 0, layers, "abort with a held record response");
  endtask

  // Abort while a started output burst waits in its data phase, from its
  // second beat and then from a later one. The rest of the burst must go
  // out with zero strobes.
  task test_abort_wstrb();
    bz_tb_layer layers[$];
    random_traffic(40);
    abort_layers("held beat 1", conv_shape(16, 16, 12, 12, 3, 1, 1), 0, layers);
    abort_round(ABORT_W_HELD, 1, layers, "abort with a held second beat");
    // Dense rows so that a tile of one group is a burst of several beats
    random_traffic(40);
    dense = 1'b1;
    abort_layers("held beat 3", conv_shape(16, 24, 12, 12, 3, 1, 1), 4, layers);
    dense = 1'b0;
    abort_round(ABORT_W_HELD, 3, layers, "abort with a held fourth beat");
  endtask

  // ABORT IN EVERY PHASE
  // One abort in each phase of a layer: descriptor fetch in flight and held,
  // tensor loads, compute, psum drain between vertical passes, store and
  // record write. After each abort the access counters on the bus are
  // compared, then the ring is reprogrammed and the aborted layers run clean.
  task test_abort_phases();
    bz_tb_layer layers[$];
    passes_t passes;
    longint unsigned window;
    longint unsigned last_read;
    longint unsigned first_write;
    bit halted;

    abort_counts = 1'b1;

    // Descriptor fetch
    random_traffic(40);
    store.read_latency = 300;
    abort_layers("fetch", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_FETCHING, 0, layers, "abort in a descriptor fetch");
    random_traffic(40);
    abort_layers("held fetch", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_FETCH_HELD, 0, layers, "abort with a held descriptor fetch");

    // Tensor loads, before any output
    random_traffic(40);
    store.read_latency = 300;
    abort_layers("load", conv_shape(16, 16, 10, 10, 3, 1, 1), 0, layers);
    abort_round(ABORT_LOADING, 0, layers, "abort in tensor loads");

    // Compute and psum drain: one tile, one horizontal pass and three
    // vertical passes, so the bus is quiet from the last load to the first
    // store. A reference run with the same layout and steady traffic
    // measures that window and counts the loads before it.
    drain_layers("drain reference", layers);
    passes = passes_of(layers[0].desc);
    `BZ_CHECK(
        passes.vertical == 3 && passes.horizontal == 1 && passes.tiles == 1,
        $sformatf(
            "drain reference: %0d vertical, %0d horizontal passes and %0d tiles, expected 3, 1 and 1",
            passes.vertical, passes.horizontal, passes.tiles))
    queued.delete();
    ring_program(2);
    faults.events.delete();
    foreach (layers[i]) put(layers[i]);
    doorbell();
    wait_head(2, ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, "drain reference: halted")
    check_queued();
    check_counters("drain reference");
    first_write = first_event(EV_AW, layers[0].span_low, layers[0].span_high);
    last_read   = 0;
    quiet_loads = 0;
    foreach (faults.events[i])
      if (faults.events[i].kind == EV_R && faults.events[i].id == AXI_ID_TENSOR &&
        faults.events[i].cycle < first_write) begin
        quiet_loads++;
        if (faults.events[i].cycle > last_read) last_read = faults.events[i].cycle;
      end
    window = first_write > last_read ? first_write - last_read : 0;
    $display("drain reference: %0d quiet cycles from the last of %0d loads to the first store",
             window, quiet_loads);
    `BZ_CHECK(window >= 96, "drain reference: the compute window is too short to aim at")

    // Aborts spread over the window. The MACS count printed after each one
    // shows the vertical pass it fell in, and a count that stops between two
    // aborts marks the drain of a pass.
    for (int k = 1; k <= 6; k++) begin
      string what;
      what = $sformatf("abort at %0d twelfths of the compute window", 2 * k - 1);
      drain_layers(what, layers);
      abort_round(ABORT_QUIET, int'(window * longint'(2 * k - 1) / 12), layers, what);
    end

    // Store and record write
    random_traffic(40);
    abort_layers("store", conv_shape(16, 16, 12, 12, 3, 1, 1), 0, layers);
    abort_round(ABORT_AW_HELD, 0, layers, "abort with a held output address");
    random_traffic(40);
    abort_layers("store beat", conv_shape(16, 16, 12, 12, 3, 1, 1), 0, layers);
    abort_round(ABORT_W_HELD, 1, layers, "abort in an output burst");
    random_traffic(40);
    abort_layers("record", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_RECORD_AW_HELD, 0, layers, "abort with a held record address");
    random_traffic(40);
    abort_layers("record response", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, layers);
    abort_round(ABORT_RECORD_B_HELD, 0, layers, "abort with a held record response");
    abort_counts = 1'b0;
  endtask

  // Two 64-to-16 layers on dense rows at aligned bases, with steady traffic,
  // so every run of them has the same bursts and nearly the same timing
  task drain_layers(string what, output bz_tb_layer layers[$]);
    store.set_traffic(20, 20, 0, 0, 1'b0);
    dense = 1'b1;
    base_offsets = '{0, 0, 0, 0, 0, 0, 0, 0};
    abort_layers(what, conv_shape(64, 16, 8, 8, 3, 1, 1), 0, layers);
    dense = 1'b0;
    base_offsets.delete();
  endtask

  // RING WRAP
  // A chain of dependent layers over a four-slot ring, each reading the one
  // before, with a fence every third descriptor and every doorbell written
  // while the engine is busy.
  task test_ring_wrap();
    bz_tb_layer chain[$];
    bz_tb_layer fences[$];
    bz_tb_layer previous;
    int busy_doorbells;
    int slots_seen[$];
    int expected_slots[$];
    bit halted;

    random_traffic(60);
    ring_program(2);
    faults.events.delete();
    busy_doorbells = 0;
    previous = make_conv("wrap 0", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    chain.push_back(previous);
    put(previous);
    expected_slots.push_back(previous.slot);
    doorbell();

    for (int k = 1; k < 11; k++) begin
      logic [APB_DATA_W-1:0] status;
      bz_tb_layer layer;
      bit after_fence;
      after_fence = k % 3 == 1 && k > 1;
      if (k % 3 == 0) begin
        layer = make_fence(1'b0);
        fences.push_back(layer);
      end else begin
        layer = make_conv(
            $sformatf(
                "wrap %0d", k
            ),
            conv_shape(
                8, 8, 8, 8, 3, 1, 1
            ),
            (after_fence ? 0 : FLAG_BARRIER) | (k == 10 ? FLAG_IRQ : 0),
            k % 5,
            previous.out_addr,
            previous.out_row_stride,
            previous.out_group_stride
        );
        chain.push_back(layer);
        previous = layer;
      end
      wait_room(ERROR_LIMIT);
      put(layer);
      expected_slots.push_back(layer.slot);
      reg_read(REG_STATUS, status);
      busy_doorbells += int'(status[STATUS_BUSY]);
      doorbell();
    end
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, "ring wrap: engine halted")
    check_queued();
    check_counters("ring wrap");
    expect_irq(32'h1 << IRQ_DONE, "ring wrap");

    // Records in ring order, and every read of a BARRIER layer presented after
    // its predecessor's last output write response. Its record may still be
    // on AXI, because a layer completes before its record is written.
    foreach (faults.events[i]) begin
      if (!in_span(faults.events[i].addr, RECORD_ADDR, RECORD_END)) continue;
      if (faults.events[i].kind == EV_AW)
        slots_seen.push_back(int'((faults.events[i].addr - RECORD_ADDR) / 32));
    end
    `BZ_CHECK(slots_seen.size() == expected_slots.size(),
              $sformatf("ring wrap: %0d records written, expected %0d", slots_seen.size(),
                        expected_slots.size()))
    foreach (slots_seen[i])
      if (i < expected_slots.size())
        `BZ_CHECK(slots_seen[i] == expected_slots[i], $sformatf(
                  "ring wrap: record %0d written to slot %0d, expected %0d",
                  i,
                  slots_seen[i],
                  expected_slots[i]
                  ))
    for (int k = 1; k < chain.size(); k++) begin
      longint unsigned stored;
      longint unsigned presented;
      stored = last_event(EV_B, chain[k-1].span_low, chain[k-1].span_high);
      presented = first_presented(EV_AR, ifmap_addr_of(chain[k]),
                                  ifmap_addr_of(chain[k]) + ifmap_bytes_of(chain[k]));
      `BZ_CHECK(presented > stored, $sformatf(
                "%s: ifmap read presented in cycle %0d before the last output write response of %s in cycle %0d",
                chain[k].name,
                presented,
                chain[k-1].name,
                stored
                ))
    end
    $display("ring wrap: %0d layers, %0d fences, %0d of 10 doorbells while busy", chain.size(),
             fences.size(), busy_doorbells);
    `BZ_CHECK(busy_doorbells >= 5, "ring wrap: fewer than five doorbells while busy")
  endtask

  // RESET IN MID-TRAFFIC
  // After each reset the registers are at their reset values, so a layer
  // placed at ring slot 0 of address 0 runs with only a tail write, whose
  // setup phase is in the first cycle after reset, and ENABLE. Besides the
  // traffic kinds, reset also comes while an abort waits on a held read,
  // while the engine is halted with its interrupt high, and in the access
  // phase of an APB write during loads.
  task reset_round(string kind);
    bz_tb_layer busy;
    bz_tb_layer probe;
    longint unsigned start;
    longint unsigned idle_since;
    longint unsigned enable_cycle;
    bit hit;
    bit halted;

    random_traffic(40);
    store.read_latency  = kind == "fetch" ? 200 : store.read_latency;
    store.write_latency = kind == "store" || kind == "record" ? 150 : store.write_latency;
    ring_program(2);
    faults.watch_low = RECORD_ADDR;
    faults.watch_high = RECORD_END;
    busy = make_conv({"reset ", kind}, conv_shape(32, 32, 12, 12, 3, 1, 1), 0, 0);
    if (kind == "halted") begin
      busy.desc[W_OPCODE] = with_field(busy.desc[W_OPCODE], 0, 8, 32'h05);
      busy.has_output = 1'b0;
    end
    if (kind == "abort") faults.hold_reads(busy.weight_addr, busy.weight_addr + busy.weight_bytes);
    put(busy);
    faults.events.delete();
    faults.tensor_reads_done = 0;
    faults.writes_started = 0;
    doorbell();

    start = vif.cycle;
    idle_since = vif.cycle;
    hit = 1'b0;
    while (!hit && vif.cycle - start < ERROR_LIMIT) begin
      @(posedge vif.clk);
      if (store.reads_outstanding != 0 || store.writes_outstanding != 0) idle_since = vif.cycle;
      case (kind)
        "fetch": hit = faults.desc_reads > 0 && vif.cycle - start > 20;
        "compute":
        hit = faults.tensor_reads_done > 0 && faults.writes_started == 0 &&
            vif.cycle - idle_since > 64;
        "store": hit = store.writes_outstanding - faults.watched_writes > 2;
        "load", "apb": hit = faults.tensor_reads > 4;
        "abort": hit = faults.ar_held_cycles >= 8;
        "halted": hit = vif.irq;
        default: hit = faults.watched_writes > 0;
      endcase
    end
    `BZ_CHECK(hit, $sformatf("reset %s: the traffic never reached that point", kind))
    $display("reset %s: in cycle %0d with %0d reads and %0d writes outstanding", kind,
             vif.cycle - start, store.reads_outstanding, store.writes_outstanding);
    if (kind == "halted") reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "reset halted STATUS");

    // The held read keeps the abort from completing
    if (kind == "abort") begin
      longint unsigned pready_cycle;
      logic [APB_DATA_W-1:0] status;
      abort_write(pready_cycle);
      repeat (8) @(posedge vif.clk);
      reg_read(REG_STATUS, status);
      `BZ_CHECK(status[STATUS_ABORTING] && status[STATUS_BUSY],
                $sformatf("reset abort: STATUS %h before the reset, expected BUSY and ABORTING",
                          status))
    end

    // Probe layer at slot 0 of a ring at address 0, records at address 0
    probe = make_conv({"probe after ", kind}, conv_shape(8, 4, 6, 6, 3, 1, 1), FLAG_IRQ, 0);
    for (int i = 0; i < DESC_WORDS; i++) store.write_word(longint'(4 * i), probe.desc[i]);
    probe.slot  = 0;
    probe.order = 0;

    reset_first_cycle(REG_RING_TAIL, 1, kind, kind == "apb");
    faults.release_holds();
    queued.delete();
    `BZ_CHECK(store.reads_outstanding == 0 && store.writes_outstanding == 0,
              $sformatf("reset %s: memory kept transactions over reset", kind))
    reg_expect(REG_RING_TAIL, 1, {"reset ", kind, " RING_TAIL"});
    reg_expect(REG_STATUS, 0, {"reset ", kind, " STATUS"});
    reg_expect(REG_RING_HEAD, 0, {"reset ", kind, " RING_HEAD"});
    reg_expect(REG_IRQ_STATUS, 0, {"reset ", kind, " IRQ_STATUS"});
    reg_expect(REG_CTRL, 0, {"reset ", kind, " CTRL"});
    reg_expect(REG_RING_BASE_LO, 0, {"reset ", kind, " RING_BASE_LO"});
    reg_expect(REG_REC_BASE_LO, 0, {"reset ", kind, " REC_BASE_LO"});
    reg_expect(REG_ERR_INFO, 0, {"reset ", kind, " ERR_INFO"});
    reg_expect(REG_IRQ_ENABLE, 0, {"reset ", kind, " IRQ_ENABLE"});
    `BZ_CHECK(!vif.irq, $sformatf("reset %s: o_irq high after reset", kind))
    wait_cycles_until_idle(32, {"reset ", kind, " before ENABLE"});

    faults.events.delete();
    counters_clear();
    `BZ_CHECK(bz_model_run_desc(probe.desc, 0, probe.record) == 0, "probe not run by the model")
    counted_descriptors = 1;
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_DONE);
    reg_write(REG_CTRL, 32'h1 << CTRL_ENABLE);
    enable_cycle = faults.now;
    wait_head(1, ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, $sformatf("probe after %s: halted", kind))
    `BZ_CHECK(
        faults.events.size() > 0 && faults.events[0].kind == EV_AR && faults.events[0].addr == 0 && faults.events[0].id == AXI_ID_DESC,
        $sformatf("probe after %s: the first AXI transfer is not the fetch of slot 0", kind))
    if (faults.events.size() > 0)
      $display(
          "probe after %s: fetch presented %0d cycles after ENABLE",
          kind,
          faults.events[0].first_cycle - enable_cycle
      );
    for (int i = 0; i < RECORD_WORDS; i++) begin
      int unsigned word;
      word = store.read_word(longint'(4 * i));
      if (i == 4 || i == 5) continue;
      `BZ_CHECK(word == probe.record[i], $sformatf(
                "probe after %s: record word %0d is %h, expected %h", kind, i, word, probe.record[i]
                ))
    end
    check_output(probe);
    check_counters({"probe after ", kind});
    expect_irq(32'h1 << IRQ_DONE, {"probe after ", kind});
  endtask

  // With in_access, reset falls in the first access cycle of an IRQ_ENABLE
  // write, so the write must be cut off and leave nothing behind.
  task reset_first_cycle(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, string what,
                         input bit in_access = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    bit aborted;
    aborted = 1'b0;
    if (in_access) begin
      fork
        apb.access(1'b1, REG_IRQ_ENABLE, 32'h7, '1, unused, slverr, aborted);
      join_none
      do @(negedge vif.clk); while (!(vif.psel && !vif.penable));
    end else begin
      @(negedge vif.clk);
    end
    vif.rst_n_nxt = 1'b0;
    repeat (5) @(negedge vif.clk);
    fork
      reg_write(addr, data);
    join_none
    @(negedge vif.clk);
    vif.rst_n_nxt = 1'b1;
    wait fork;
    `BZ_CHECK(vif.first_setup_seen, $sformatf("reset %s: no APB setup phase in the first cycle",
                                              what))
    if (in_access)
      `BZ_CHECK(aborted, $sformatf("reset %s: the APB write cut by reset completed", what))
  endtask

  task test_reset_kinds();
    string kinds[$];
    kinds = '{"fetch", "load", "compute", "store", "record"};
    foreach (kinds[i]) reset_round(kinds[i]);
  endtask

  task test_reset_states();
    string kinds[$];
    kinds = '{"abort", "halted", "apb"};
    foreach (kinds[i]) reset_round(kinds[i]);
  endtask

  // ILLEGAL DESCRIPTORS
  // An FC layer of c to m channels over n positions, folded by the mapper
  function desc_t fc_desc(int c, int m, int n);
    desc_t d;
    foreach (d[i]) d[i] = 0;
    d[W_OPCODE] = OP_FC;
    d[W_CHANNELS] = {16'(m), 16'(c)};
    d[W_IMAGE] = 32'h0001_0001;
    d[W_OUTPUT] = 32'h0001_0001;
    d[W_KERNEL] = {5'h00, 3'd1, 4'd1, 4'd1, 16'(n)};
    d[W_CLAMP] = CLAMP_NONE;
    `BZ_CHECK(bz_model_map_desc(d) == 0, $sformatf(
              "FC %0d to %0d: the mapper finds no folding", c, m))
    return d;
  endfunction

  // Variants of legal layers that break each rule, several conditions per
  // rule and pairs of rules for the order. The expected detail is the model's.
  function void illegal_variants(bz_tb_layer base, bz_tb_layer narrow, bz_tb_layer folded,
                                 output desc_t variants[$]);
    desc_t d;
    int unsigned opcodes[$];
    int reserved_word[$];
    int reserved_bit[$];
    int regions[$];
    desc_t fc;
    desc_t fc_wide;
    int capacity;
    int e;
    int f;
    capacity = glb_banks * BANK_WORDS;
    e = int'(field(base.desc[W_OUTPUT], 0, 16));
    f = int'(field(base.desc[W_OUTPUT], 16, 16));
    variants.delete();

    // OPCODE
    opcodes = '{32'h00, 32'h04, 32'h0e, 32'h10, 32'h81, 32'hff};
    foreach (opcodes[i]) begin
      d = base.desc;
      d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, opcodes[i]);
      variants.push_back(d);
    end

    // RESERVED: one bit of every reserved field, and fences with other fields
    reserved_word = '{0, 0, 0, 0, 4, 4, 5, 5, 6, 6, 6, 6, 8, 8, 15, 15, 29, 30, 31};
    reserved_bit  = '{8, 15, 22, 31, 27, 31, 24, 31, 3, 13, 21, 31, 16, 31, 8, 31, 0, 17, 31};
    foreach (reserved_word[i]) begin
      d = base.desc;
      d[reserved_word[i]] |= 32'h1 << reserved_bit[i];
      variants.push_back(d);
    end
    foreach (d[i]) d[i] = 0;
    d[W_OPCODE] = 32'h0f | FLAG_BARRIER;
    variants.push_back(d);
    d[W_OPCODE] = 32'h0f | (32'h1 << 18);
    variants.push_back(d);
    d[W_OPCODE]   = 32'h0f;
    d[W_CHANNELS] = 32'h1;
    variants.push_back(d);
    d[W_CHANNELS] = 0;
    d[31] = 32'h8000_0000;
    variants.push_back(d);

    // DIM
    for (int n = 0; n < 22; n++) begin
      d = base.desc;
      case (n)
        0: d[W_CHANNELS] = with_field(d[W_CHANNELS], 0, 16, 0);
        1: d[W_CHANNELS] = with_field(d[W_CHANNELS], 0, 16, 4097);
        2: d[W_CHANNELS] = with_field(d[W_CHANNELS], 16, 16, 0);
        3: d[W_CHANNELS] = with_field(d[W_CHANNELS], 16, 16, 4097);
        4: d[W_IMAGE] = with_field(d[W_IMAGE], 0, 16, 0);
        5: d[W_IMAGE] = with_field(d[W_IMAGE], 0, 16, 2049);
        6: d[W_IMAGE] = with_field(d[W_IMAGE], 16, 16, 0);
        7: d[W_IMAGE] = with_field(d[W_IMAGE], 16, 16, 2049);
        8: d[W_KERNEL] = with_field(d[W_KERNEL], 0, 16, 0);
        9: d[W_KERNEL] = with_field(d[W_KERNEL], 0, 16, 2);
        10: d[W_KERNEL] = with_field(d[W_KERNEL], 16, 4, 12);
        11: d[W_KERNEL] = with_field(d[W_KERNEL], 20, 4, 0);
        12: d[W_KERNEL] = with_field(d[W_KERNEL], 24, 3, 0);
        13: d[W_KERNEL] = with_field(d[W_KERNEL], 24, 3, 5);
        14: d[W_PADS] = with_field(d[W_PADS], 0, 4, 8);
        15: d[W_PADS] = with_field(d[W_PADS], 4, 4, 3);
        16: d[W_PADS] = with_field(d[W_PADS], 12, 4, 3);
        17: d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h02);
        18: begin
          d[W_OPCODE]   = with_field(d[W_OPCODE], 0, 8, 32'h02) | (32'h1 << 18);
          d[W_CHANNELS] = with_field(d[W_CHANNELS], 16, 16, field(d[W_CHANNELS], 0, 16));
        end
        19: d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h03);
        20: d[W_OPCODE] |= FLAG_POOL;
        default: d[W_OPCODE] |= 32'h1 << 21;
      endcase
      variants.push_back(d);
    end

    // SHAPE
    for (int n = 0; n < 6; n++) begin
      d = base.desc;
      case (n)
        0: d[W_OUTPUT] = with_field(d[W_OUTPUT], 0, 16, e + 1);
        1: d[W_OUTPUT] = with_field(d[W_OUTPUT], 0, 16, e - 1);
        2: d[W_OUTPUT] = with_field(d[W_OUTPUT], 16, 16, f + 1);
        3: d[W_OUTPUT] = with_field(d[W_OUTPUT], 16, 16, f - 1);
        4: d[W_KERNEL] = with_field(d[W_KERNEL], 24, 3, 2);
        default: begin
          d[W_IMAGE] = with_field(d[W_IMAGE], 0, 16, 1);
          d[W_PADS]  = with_field(d[W_PADS], 0, 8, 8'h10);
        end
      endcase
      variants.push_back(d);
    end

    // FOLD
    for (int n = 0; n < 16; n++) begin
      d = base.desc;
      case (n)
        0:  d[W_FOLD] = with_field(d[W_FOLD], 0, 3, 0);
        1:  d[W_FOLD] = with_field(d[W_FOLD], 0, 3, 5);
        2:  d[W_FOLD] = with_field(d[W_FOLD], 4, 4, 0);
        3:  d[W_FOLD] = with_field(d[W_FOLD], 4, 4, 3);
        4:  d[W_FOLD] = with_field(d[W_FOLD], 4, 4, 15);
        5:  d[W_FOLD] = with_field(d[W_FOLD], 8, 5, 0);
        6:  d[W_FOLD] = with_field(d[W_FOLD], 8, 5, array_rows + 1);
        7:  d[W_FOLD] = with_field(d[W_FOLD], 16, 5, 0);
        8:  d[W_FOLD] = with_field(d[W_FOLD], 16, 5, array_cols + 1);
        9:  d[W_TILE] = with_field(d[W_TILE], 0, 16, 0);
        10: d[W_TILE] = with_field(d[W_TILE], 0, 16, e + 1);
        11: d[W_TILE] = with_field(d[W_TILE], 16, 16, f + 1);
        12: begin
          // ce of 4 does not divide the two groups of the narrow layer
          d = narrow.desc;
          d[W_FOLD] = with_field(d[W_FOLD], 4, 4, 4);
        end
        13: begin
          d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h02);
          d[W_CHANNELS] = with_field(d[W_CHANNELS], 16, 16, field(d[W_CHANNELS], 0, 16));
          d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 2), 4, 4, 1);
        end
        14: begin
          d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h02);
          d[W_CHANNELS] = with_field(d[W_CHANNELS], 16, 16, field(d[W_CHANNELS], 0, 16));
          d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 1), 4, 4, 2);
        end
        default: begin
          // Fully connected with a width tile above the batch
          d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h03);
          d[W_IMAGE]  = 32'h0001_0001;
          d[W_OUTPUT] = 32'h0001_0001;
          d[W_KERNEL] = 32'h0111_0004;
          d[W_PADS]   = 0;
          d[W_TILE]   = 32'h0005_0001;
        end
      endcase
      variants.push_back(d);
    end

    // SPAD
    d = base.desc;
    d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 4), 4, 4, 4);
    variants.push_back(d);
    d = base.desc;
    d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 1), 4, 4, 8);
    variants.push_back(d);
    d = base.desc;
    d[W_OPCODE] |= 32'h1 << 18;
    d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 4), 4, 4, 8);
    variants.push_back(d);

    // REGION: too small and past the buffer, for every region in use
    // Ifmap and output regions may hold two buffers, so half their size is below the minimum.
    regions = '{RG_IFMAP, RG_WEIGHT, RG_PARAM, RG_OUT, RG_PSUM0, RG_PSUM1};
    foreach (regions[i]) begin
      int region;
      int words;
      region = regions[i];
      d = folded.desc;
      words = region_size(d, region);
      d[W_REGION+region] = with_field(
          d[W_REGION+region],
          16,
          16,
          region == RG_IFMAP || region == RG_OUT ? words / 2 - 1 : words - 1
      );
      variants.push_back(d);
      d = folded.desc;
      d[W_REGION+region] = with_field(d[W_REGION+region], 0, 16, capacity - words + 1);
      variants.push_back(d);
    end
    d = base.desc;
    d[W_FOLD] = with_field(d[W_FOLD], 8, 5, 1);
    variants.push_back(d);

    // OVERLAP
    d = folded.desc;
    d[W_REGION+RG_OUT] = with_field(d[W_REGION+RG_OUT], 0, 16, region_base(d, RG_WEIGHT));
    variants.push_back(d);
    d = folded.desc;
    d[W_REGION+RG_IFMAP] = with_field(d[W_REGION+RG_IFMAP], 0, 16, region_base(d, RG_PARAM));
    variants.push_back(d);
    d = folded.desc;
    d[W_REGION+RG_PSUM1] = with_field(d[W_REGION+RG_PSUM1], 0, 16, region_base(d, RG_PSUM0) + 1);
    variants.push_back(d);
    d = folded.desc;
    d[W_REGION+RG_PARAM] = with_field(d[W_REGION+RG_PARAM], 0, 16,
                                      region_base(d, RG_OUT) + region_size(d, RG_OUT) - 1);
    variants.push_back(d);

    // FC rules, on FC layers that the mapper folds and the check passes
    fc = fc_desc(64, 64, 8);
    fc_wide = fc_desc(512, 256, 16);
    if (bz_model_check_desc(fc) != 0 || bz_model_check_desc(fc_wide) != 0)
      $display(
          "illegal: an FC base layer is refused by the model, details %0d and %0d",
          bz_model_check_desc(
              fc
          ),
          bz_model_check_desc(
              fc_wide
          )
      );
    d = fc;
    d[W_CLAMP] |= 32'h1 << 28;
    variants.push_back(d);
    d = fc;
    d[W_KERNEL] = with_field(d[W_KERNEL], 16, 4, 3);
    variants.push_back(d);
    d = fc;
    d[W_TILE] = with_field(d[W_TILE], 0, 16, 2);
    variants.push_back(d);
    d = fc;
    d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 1), 16, 5, 3);
    variants.push_back(d);
    d = fc;
    d[W_REGION+RG_IFMAP] =
        with_field(d[W_REGION+RG_IFMAP], 16, 16, region_size(d, RG_IFMAP) / 2 - 1);
    variants.push_back(d);
    d = fc;
    d[W_OPCODE] |= FLAG_WSTREAM;
    d[W_REGION+RG_WEIGHT] = with_field(d[W_REGION+RG_WEIGHT], 16, 16, 2 * BANK_WORDS);
    variants.push_back(d);

    // A streamed ring one slot short of the largest pass plus one
    d = fc_wide;
    d[W_OPCODE] |= FLAG_WSTREAM;
    d[W_FOLD] = {11'h0, 5'd16, 3'h0, 5'd16, 4'd8, 1'b0, 3'd4};
    foreach (d[i]) if (i >= W_REGION && i < W_REGION + REGIONS) d[i] = 0;
    d[W_TILE] = {16'd16, 16'd1};
    d[W_REGION+RG_WEIGHT] = {16'(16 * BANK_WORDS), 16'h0};
    d[W_REGION+RG_PARAM] = {16'd64, 16'(16 * BANK_WORDS)};
    d[W_REGION+RG_IFMAP] = {16'd256, 16'(17 * BANK_WORDS)};
    d[W_REGION+RG_OUT] = {16'd128, 16'(18 * BANK_WORDS)};
    variants.push_back(d);

    // Two rules broken at once, the earlier one reported
    d = base.desc;
    d[W_OPCODE] = with_field(d[W_OPCODE], 0, 8, 32'h07) | (32'h1 << 31);
    variants.push_back(d);
    d = base.desc;
    d[29] = 1;
    d[W_CHANNELS] = 0;
    variants.push_back(d);
    d = base.desc;
    d[W_KERNEL] = with_field(d[W_KERNEL], 24, 3, 0);
    d[W_OUTPUT] += 1;
    variants.push_back(d);
    d = base.desc;
    d[W_OUTPUT] += 1;
    d[W_FOLD] = with_field(d[W_FOLD], 0, 3, 0);
    variants.push_back(d);
    d = base.desc;
    d[W_FOLD] = with_field(d[W_FOLD], 0, 3, 0);
    d[W_FOLD] = with_field(d[W_FOLD], 4, 4, 8);
    variants.push_back(d);
    d = base.desc;
    d[W_FOLD] = with_field(with_field(d[W_FOLD], 0, 3, 4), 4, 4, 4);
    d[W_REGION+RG_OUT] = with_field(d[W_REGION+RG_OUT], 0, 16, capacity);
    variants.push_back(d);
    d = folded.desc;
    d[W_REGION+RG_OUT] = with_field(d[W_REGION+RG_OUT], 16, 16, 0);
    d[W_REGION+RG_IFMAP] = with_field(d[W_REGION+RG_IFMAP], 0, 16, region_base(d, RG_PARAM));
    variants.push_back(d);
  endfunction

  // The window shapes that the SPAD rule admits with ce of 3, 5 or 7, where a
  // position straddles a 4-entry part. C4 is a multiple of ce, so only the ce
  // set of the FOLD rule refuses them.
  function void straddle_variants(output desc_t variants[$]);
    int shapes[3][2] = '{'{3, 5}, '{5, 3}, '{7, 2}};
    variants.delete();
    foreach (shapes[i]) begin
      bz_tb_layer layer;
      desc_t d;
      int ce;
      int s;
      int p4;
      ce = shapes[i][0];
      s = shapes[i][1];
      layer =
          make_conv($sformatf("straddle ce %0d", ce), conv_shape(4 * ce, 8, 8, 8, s, 1, 0), 0, 0);
      `BZ_CHECK(bz_model_check_desc(layer.desc) == 0, $sformatf(
                "straddle ce %0d: the mapped layer is refused", ce))
      d = layer.desc;
      d[W_FOLD] = with_field(d[W_FOLD], 4, 4, ce);
      p4 = int'(field(d[W_FOLD], 0, 3));
      `BZ_CHECK(ce * (s - 1) + 4 <= 16 && s * ce <= 16 && 4 * p4 * s * ce <= 512, $sformatf(
                "straddle ce %0d: S %0d p4 %0d breaks the SPAD rule", ce, s, p4))
      `BZ_CHECK(
          bz_model_check_desc(d) == DETAIL_FOLD, $sformatf(
          "straddle ce %0d: model reports detail %0d, expected FOLD", ce, bz_model_check_desc(d)))
      variants.push_back(d);
    end
  endfunction

  // Layers that the illegal variants are made from
  function void variant_bases(output bz_tb_layer base, output bz_tb_layer narrow,
                              output bz_tb_layer folded);
    base   = make_conv("illegal base", conv_shape(32, 8, 6, 6, 3, 1, 1), 0, 0);
    narrow = make_conv("illegal narrow", conv_shape(8, 8, 6, 6, 3, 1, 1), 0, 0);
    folded = make_conv("illegal folded", conv_shape(32, 8, 6, 6, 3, 1, 1), 0, 1);
    `BZ_CHECK(passes_of(folded.desc).vertical > 1, "illegal: folded base has one vertical pass")
  endfunction

  // A variant that the model finds legal is drawn again from fresh bases, at
  // the same place in the list, until it is illegal. Returns the number of
  // variants drawn again.
  function int draw_illegal(ref desc_t variants[$]);
    int redrawn;
    redrawn = 0;
    foreach (variants[i]) begin
      int draws;
      int detail;
      draws  = 1;
      detail = bz_model_check_desc(variants[i]);
      while (detail == 0 && draws < ILLEGAL_DRAWS) begin
        bz_tb_layer base;
        bz_tb_layer narrow;
        bz_tb_layer folded;
        desc_t drawn[$];
        variant_bases(base, narrow, folded);
        illegal_variants(base, narrow, folded, drawn);
        `BZ_CHECK(drawn.size() == variants.size(), $sformatf(
                  "illegal: %0d variants drawn, %0d before", drawn.size(), variants.size()))
        variants[i] = drawn[i];
        detail = bz_model_check_desc(variants[i]);
        draws++;
      end
      if (detail == 0) begin
        $display("FAIL at %0t: illegal variant %0d is legal in the model after %0d draws", $time,
                 i, draws);
        $fatal(1);
      end
      if (draws > 1) begin
        $display("illegal variant %0d drawn %0d times", i, draws);
        redrawn++;
      end
    end
    return redrawn;
  endfunction

  task test_illegal_rules();
    bz_tb_layer base;
    bz_tb_layer narrow;
    bz_tb_layer folded;
    bz_tb_layer junk;
    bz_tb_layer final_layer;
    desc_t variants[$];
    desc_t straddles[$];
    int first_straddle;
    int straddle_put;
    int checked;
    int redrawn;
    int hits[9];
    int index;
    bit first_batch;
    bit halted;

    random_traffic(40);
    store.write_latency = 200;
    first_batch = 1'b1;
    ring_program(4);
    faults.events.delete();
    variant_bases(base, narrow, folded);
    illegal_variants(base, narrow, folded, variants);
    redrawn = draw_illegal(variants);
    straddle_variants(straddles);
    first_straddle = variants.size();
    foreach (straddles[i]) variants.push_back(straddles[i]);
    straddle_put = 0;
    checked = 0;
    foreach (hits[i]) hits[i] = 0;

    // Regions a layer does not use may hold anything
    junk = make_conv("unused regions", conv_shape(8, 8, 6, 6, 3, 1, 1), 0, 0);
    if (passes_of(junk.desc).vertical == 1) begin
      junk.desc[W_REGION+RG_PSUM0] = 32'hffff_ffff;
      junk.desc[W_REGION+RG_PSUM1] = {16'h1, 16'(region_base(junk.desc, RG_WEIGHT))};
    end
    junk.desc[W_REGION+RG_RESID] = {16'hffff, 16'h0};
    `BZ_CHECK(bz_model_check_desc(junk.desc) == 0, "unused regions: the model refuses the layer")
    put(base);
    put(junk);
    doorbell();

    index = 0;
    while (index < variants.size()) begin
      bz_tb_layer batch[$];
      for (int k = 0; k < 6 && index < variants.size(); index++) begin
        bz_tb_layer layer;
        int detail;
        detail = bz_model_check_desc(variants[index]);
        layer = new();
        layer.name = $sformatf("illegal variant %0d (detail %0d)", index, detail);
        if (index >= first_straddle)
          layer.name = $sformatf(
              "straddle variant ce %0d (detail %0d)", field(variants[index][W_FOLD], 4, 4), detail
          );
        layer.desc = variants[index];
        layer.has_output = 1'b0;
        wait_room(ERROR_LIMIT);
        put(layer);
        `BZ_CHECK(layer.status == 1 && int'(field(layer.record[1], 8, 8)) == detail, $sformatf(
                  "%s: model record %h %h", layer.name, layer.record[0], layer.record[1]))
        hits[detail]++;
        if (index >= first_straddle) straddle_put++;
        else checked++;
        batch.push_back(layer);
        k++;
      end
      doorbell();
      foreach (batch[i]) begin
        int detail;
        detail = int'(field(batch[i].record[1], 8, 8));
        wait_status(STATUS_HALTED, ERROR_LIMIT, batch[i].name);
        reg_expect(REG_RING_HEAD, (batch[i].slot + 1) % ring_slots(), {batch[i].name, " head"});
        reg_expect(REG_ERR_INFO, {16'h0, 8'(detail), 8'h01}, {batch[i].name, " ERR_INFO"});
        reg_expect(REG_ERR_INDEX, batch[i].slot, {batch[i].name, " ERR_INDEX"});
        check_completed((batch[i].slot + 1) % ring_slots());
        expect_irq(32'h1 << IRQ_ERROR, batch[i].name);

        // The first illegal record waits for the layers before it
        if (first_batch && i == 0) check_record_order(junk, batch[0]);
        reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
        repeat (2) @(posedge vif.clk);
      end
      first_batch = 1'b0;
    end

    final_layer = make_conv("after illegal", conv_shape(8, 4, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    wait_room(ERROR_LIMIT);
    put(final_layer);
    doorbell();
    wait_head(ring_tail % ring_slots(), ERROR_LIMIT, halted);
    `BZ_CHECK(!halted, "illegal: halted at the final layer")
    expect_irq(32'h1 << IRQ_DONE, "after the illegal descriptors");
    check_queued();
    check_counters("illegal", 1'b1);

    $display("illegal: %0d descriptors, by detail %p", variants.size(), hits);
    $display("illegal: %0d of %0d random variants checked, %0d of them drawn again", checked,
             first_straddle, redrawn);
    `BZ_CHECK(checked == first_straddle, $sformatf("illegal: %0d of %0d random variants run",
                                                   checked, first_straddle))
    for (int rule = 1; rule <= 8; rule++)
      `BZ_CHECK(hits[rule] > 0, $sformatf("illegal: no descriptor breaks rule %0d first", rule))
    `BZ_CHECK(straddle_put == straddles.size() && straddles.size() == 3,
              $sformatf("illegal: %0d of 3 straddle descriptors run", straddle_put))
  endtask

endclass
