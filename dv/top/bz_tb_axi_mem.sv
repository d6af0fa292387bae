// Sparse AXI4 slave memory with programmable latency, backpressure, error ranges and holds.
// The model updates its queues in place at the clock edge and drives the ports with nonblocking copies.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */

module bz_tb_axi_mem
  import bz_pkg::*;
  import bz_tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WRITE ADDRESS
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic                  i_awvalid,
    output logic                  o_awready,

    // WRITE DATA
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,

    // WRITE RESPONSE
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [AXI_RESP_W-1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready,

    // READ ADDRESS
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic                  i_arvalid,
    output logic                  o_arready,

    // READ DATA
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [AXI_RESP_W-1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready
);

  localparam int LINE_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam int MAX_READS = 64;  // accepted read bursts before ARREADY stays low

  typedef struct {
    longint unsigned serial;
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned due;
    logic [AXI_RESP_W-1:0] resp;
    longint unsigned first_beat;  // handshake of the first R beat
  } read_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int len;
    int beat;
    logic [AXI_RESP_W-1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
    longint unsigned cycle;
    longint unsigned first_cycle;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_RESP_W-1:0] resp;
    longint unsigned addr;
    longint unsigned due;
  } write_resp_t;

  // STATE
  bz_tb_axi_fault_store store = new();
  read_burst_t reads[$];
  write_burst_t write_bursts[$];
  write_beat_t write_beats[$];
  write_resp_t write_resps[$];
  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  longint unsigned locked_serial;
  bit locked;

  // First cycle of the address or beat waiting on each channel
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  longint unsigned ar_first;
  longint unsigned aw_first;
  longint unsigned w_first;

  // Output state, copied to the ports with nonblocking assignments
  logic arready_s;
  logic awready_s;
  logic wready_s;
  logic rvalid_s;
  logic [AXI_ID_W-1:0] rid_s;
  logic [AXI_DATA_W-1:0] rdata_s;
  logic [AXI_RESP_W-1:0] rresp_s;
  logic rlast_s;
  longint unsigned rserial_s;
  logic bvalid_s;
  logic [AXI_ID_W-1:0] bid_s;
  logic [AXI_RESP_W-1:0] bresp_s;

  // Held address ranges, copied from the store at every edge
  logic arready_q;
  logic awready_q;
  logic hold_ar_q;
  logic hold_aw_q;
  logic [AXI_ADDR_W-1:0] hold_ar_low_q;
  logic [AXI_ADDR_W-1:0] hold_ar_high_q;
  logic [AXI_ADDR_W-1:0] hold_aw_low_q;
  logic [AXI_ADDR_W-1:0] hold_aw_high_q;
  logic ar_held;
  logic aw_held;
  bit w_held = 1'b0;  // WREADY of this cycle is low for a held burst

  // A held address keeps its ready low, which a slave may decide from the address.
  assign ar_held   = hold_ar_q && i_araddr >= hold_ar_low_q && i_araddr < hold_ar_high_q;
  assign aw_held   = hold_aw_q && i_awaddr >= hold_aw_low_q && i_awaddr < hold_aw_high_q;
  assign o_arready = arready_q && !ar_held;
  assign o_awready = awready_q && !aw_held;

  function automatic bit chance(int pct);
    return pct > 0 && $urandom_range(0, 99) < pct;
  endfunction

  function automatic bit r_held(longint unsigned addr);
    return store.hold_r && addr >= store.hold_r_low && addr < store.hold_r_high &&
        (store.release_r_edge == 0 || store.now < store.release_r_edge);
  endfunction

  // READ DATA SELECTION
  // A burst may send only when it is due and no older burst of its ID is
  // still in the queue, so data of one ID stays in order.
  function automatic int pick_read();
    bit [(1<<AXI_ID_W)-1:0] seen;
    int candidates[$];
    seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].due <= cycle && !r_held(reads[i].addr)) begin
        if (locked && reads[i].serial == locked_serial) return i;
        candidates.push_back(i);
      end
      seen[reads[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    if (store.r_interleave) return candidates[$urandom_range(0, candidates.size()-1)];
    if (locked) return -1;
    return candidates[0];
  endfunction

  function automatic int find_read(longint unsigned wanted);
    foreach (reads[i]) if (reads[i].serial == wanted) return i;
    return -1;
  endfunction

  // The next beat belongs to the oldest open burst once its address is in.
  function automatic bit w_hold_next();
    return store.hold_w && write_bursts.size() > 0 && write_bursts[0].beat >= store.hold_w_beat &&
        write_bursts[0].addr >= store.hold_w_low && write_bursts[0].addr < store.hold_w_high;
  endfunction

  function automatic bit b_held(longint unsigned addr);
    return store.hold_b && addr >= store.hold_b_low && addr < store.hold_b_high &&
        (store.release_b_edge == 0 || store.now < store.release_b_edge);
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
    store.now++;
    if (!rst_n) begin
      reads.delete();
      write_bursts.delete();
      write_beats.delete();
      write_resps.delete();
      locked = 1'b0;
      arready_s = 1'b0;
      awready_s = 1'b0;
      wready_s = 1'b0;
      rvalid_s = 1'b0;
      rlast_s = 1'b0;
      rid_s = '0;
      rresp_s = '0;
      rdata_s = '0;
      bvalid_s = 1'b0;
      bid_s = '0;
      bresp_s = '0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      w_held = 1'b0;
      store.reads_outstanding = 0;
      store.writes_outstanding = 0;
      store.desc_reads = 0;
      store.tensor_reads = 0;
      store.watched_writes = 0;
      store.early_beats = 0;
      store.tensor_reads_done = 0;
      store.writes_started = 0;
    end else begin
      cycle++;

      // Cycles an address or a beat has waited
      if (i_arvalid && !ar_waiting) ar_first = store.now;
      if (i_awvalid && !aw_waiting) aw_first = store.now;
      if (i_wvalid && !w_waiting) w_first = store.now;
      ar_waiting = i_arvalid && !o_arready;
      aw_waiting = i_awvalid && !o_awready;
      w_waiting  = i_wvalid && !o_wready;
      if (i_arvalid && ar_held) store.ar_held_cycles++;
      if (i_awvalid && aw_held) store.aw_held_cycles++;
      if (i_wvalid && w_held) store.w_held_cycles++;

      // Address and data handshakes
      if (i_arvalid && o_arready) begin
        read_burst_t burst;
        burst.serial = serial++;
        burst.id = i_arid;
        burst.addr = longint'(i_araddr);
        burst.len = int'(i_arlen);
        burst.beat = 0;
        burst.due = cycle + longint'(store.read_latency);
        burst.resp = store.response_of(burst.addr, burst.len, 1'b0);
        reads.push_back(burst);
        store.reads_outstanding++;
        if (i_arid == AXI_ID_DESC) store.desc_reads++;
        else store.tensor_reads++;
        store.log(EV_AR, ar_first, burst.addr, burst.len, i_arid, '0, 1'b0);
      end
      if (i_awvalid && o_awready) begin
        write_burst_t burst;
        burst.id   = i_awid;
        burst.addr = longint'(i_awaddr);
        burst.len  = int'(i_awlen);
        burst.beat = 0;
        burst.resp = store.response_of(burst.addr, burst.len, 1'b1);
        write_bursts.push_back(burst);
        store.writes_outstanding++;
        if (store.watched(burst.addr)) store.watched_writes++;
        store.writes_started++;
        store.log(EV_AW, aw_first, burst.addr, burst.len, i_awid, '0, 1'b0);
      end
      if (i_wvalid && o_wready) begin
        write_beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        beat.cycle = store.now;
        beat.first_cycle = w_first;
        write_beats.push_back(beat);
        store.w_beats++;
      end

      // R handshake
      if (rvalid_s && i_rready) begin
        int index;
        index = find_read(rserial_s);
        store.r_beats++;
        if (index >= 0) begin
          if (reads[index].beat == 0) reads[index].first_beat = store.now;
          reads[index].beat++;
          locked = !store.r_interleave;
          locked_serial = rserial_s;
          if (rlast_s) begin
            store.log(EV_R, reads[index].first_beat, reads[index].addr, reads[index].len,
                      reads[index].id, reads[index].resp, 1'b0);
            if (reads[index].id == AXI_ID_DESC) begin
              store.desc_reads--;
            end else begin
              store.tensor_reads--;
              store.tensor_reads_done++;
            end
            reads.delete(index);
            store.reads_outstanding--;
            locked = 1'b0;
          end
        end
        rvalid_s = 1'b0;
      end

      // B handshake
      if (bvalid_s && i_bready) begin
        write_resp_t response;
        response = write_resps.pop_front();
        store.writes_outstanding--;
        if (store.watched(response.addr)) store.watched_writes--;
        store.log(EV_B, store.now, response.addr, 0, response.id, response.resp, 1'b0);
        bvalid_s = 1'b0;
      end

      // Commit write beats in AW order
      while (write_bursts.size() > 0 && write_beats.size() > 0) begin
        write_beat_t beat;
        longint unsigned key;
        beat = write_beats.pop_front();
        key  = (write_bursts[0].addr >> LINE_SHIFT) + longint'(write_bursts[0].beat);
        if (write_bursts[0].resp == 0) store.write_line(key, beat.data, beat.strb);
        store.log(EV_W, beat.first_cycle, write_bursts[0].addr, write_bursts[0].beat,
                  write_bursts[0].id, '0, beat.strb != 0, beat.cycle);
        if (write_bursts[0].beat == write_bursts[0].len || beat.last) begin
          write_resp_t response;
          response.id = write_bursts[0].id;
          response.resp = write_bursts[0].resp;
          response.addr = write_bursts[0].addr;
          response.due = cycle + longint'(store.write_latency) +
              (response.resp != 0 ? longint'(store.error_delay) : 0);
          write_resps.push_back(response);
          void'(write_bursts.pop_front());
        end else begin
          write_bursts[0].beat++;
        end
      end
      store.early_beats = write_beats.size();

      // Next R beat
      if (!rvalid_s && !chance(store.r_gap_pct)) begin
        int index;
        index = pick_read();
        if (index >= 0) begin
          rvalid_s = 1'b1;
          rid_s = reads[index].id;
          rdata_s =
              store.read_line((reads[index].addr >> LINE_SHIFT) + longint'(reads[index].beat));
          rresp_s = reads[index].resp;
          rlast_s = reads[index].beat == reads[index].len;
          rserial_s = reads[index].serial;
          if (reads[index].resp != 0) store.errors_returned++;
        end
      end

      // Next B, unless it is held
      if (!bvalid_s && write_resps.size() > 0 && write_resps[0].due <= cycle) begin
        if (b_held(write_resps[0].addr)) begin
          store.b_held_cycles++;
        end else begin
          bvalid_s = 1'b1;
          bid_s = write_resps[0].id;
          bresp_s = write_resps[0].resp;
        end
      end

      // Ready outputs
      arready_s = reads.size() < MAX_READS && !chance(store.ar_stall_pct);
      awready_s = !chance(store.aw_stall_pct) && !(store.one_write && store.writes_outstanding > 0);
      w_held = w_hold_next();
      wready_s = !chance(store.w_stall_pct) && !w_held;
    end

    arready_q <= arready_s;
    awready_q <= awready_s;
    o_wready <= wready_s;
    o_rvalid <= rvalid_s;
    o_rid <= rid_s;
    o_rdata <= rdata_s;
    o_rresp <= rresp_s;
    o_rlast <= rlast_s;
    o_bvalid <= bvalid_s;
    o_bid <= bid_s;
    o_bresp <= bresp_s;
    hold_ar_q <= store.hold_ar;
    hold_aw_q <= store.hold_aw;
    hold_ar_low_q <= AXI_ADDR_W'(store.hold_ar_low);
    hold_ar_high_q <= AXI_ADDR_W'(store.hold_ar_high);
    hold_aw_low_q <= AXI_ADDR_W'(store.hold_aw_low);
    hold_aw_high_q <= AXI_ADDR_W'(store.hold_aw_high);
  end

endmodule
