// Sparse AXI4 slave memory with programmable latency, backpressure and error ranges.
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
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_RESP_W-1:0] resp;
    longint unsigned due;
  } write_resp_t;

  // STATE
  bz_tb_axi_store store = new();
  read_burst_t reads[$];
  write_burst_t write_bursts[$];
  write_beat_t write_beats[$];
  write_resp_t write_resps[$];
  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  longint unsigned locked_serial;
  bit locked;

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

  function automatic bit chance(int pct);
    return pct > 0 && $urandom_range(0, 99) < pct;
  endfunction

  // READ DATA SELECTION
  // A burst may send only when it is due and no older burst of its ID is
  // still in the queue, so data of one ID stays in order.
  function automatic int pick_read();
    bit [(1<<AXI_ID_W)-1:0] seen;
    int candidates[$];
    seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].due <= cycle) begin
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

  // CLOCKED BEHAVIOUR
  always @(posedge clk) begin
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
      store.reads_outstanding = 0;
      store.writes_outstanding = 0;
    end else begin
      cycle++;

      // Address and data handshakes
      if (i_arvalid && arready_s) begin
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
      end
      if (i_awvalid && awready_s) begin
        write_burst_t burst;
        burst.id   = i_awid;
        burst.addr = longint'(i_awaddr);
        burst.len  = int'(i_awlen);
        burst.beat = 0;
        burst.resp = store.response_of(burst.addr, burst.len, 1'b1);
        write_bursts.push_back(burst);
        store.writes_outstanding++;
      end
      if (i_wvalid && wready_s) begin
        write_beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        write_beats.push_back(beat);
        store.w_beats++;
      end

      // R handshake
      if (rvalid_s && i_rready) begin
        int index;
        index = find_read(rserial_s);
        store.r_beats++;
        if (index >= 0) begin
          reads[index].beat++;
          locked = !store.r_interleave;
          locked_serial = rserial_s;
          if (rlast_s) begin
            reads.delete(index);
            store.reads_outstanding--;
            locked = 1'b0;
          end
        end
        rvalid_s = 1'b0;
      end

      // B handshake
      if (bvalid_s && i_bready) begin
        void'(write_resps.pop_front());
        store.writes_outstanding--;
        bvalid_s = 1'b0;
      end

      // Commit write beats in AW order
      while (write_bursts.size() > 0 && write_beats.size() > 0) begin
        write_beat_t beat;
        longint unsigned key;
        beat = write_beats.pop_front();
        key  = (write_bursts[0].addr >> LINE_SHIFT) + longint'(write_bursts[0].beat);
        if (write_bursts[0].resp == 0) store.write_line(key, beat.data, beat.strb);
        if (write_bursts[0].beat == write_bursts[0].len || beat.last) begin
          write_resp_t response;
          response.id   = write_bursts[0].id;
          response.resp = write_bursts[0].resp;
          response.due  = cycle + longint'(store.write_latency);
          write_resps.push_back(response);
          void'(write_bursts.pop_front());
        end else begin
          write_bursts[0].beat++;
        end
      end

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

      // Next B
      if (!bvalid_s && write_resps.size() > 0 && write_resps[0].due <= cycle) begin
        bvalid_s = 1'b1;
        bid_s = write_resps[0].id;
        bresp_s = write_resps[0].resp;
      end

      // Ready outputs
      arready_s = reads.size() < MAX_READS && !chance(store.ar_stall_pct);
      awready_s = !chance(store.aw_stall_pct);
      wready_s  = !chance(store.w_stall_pct);
    end

    o_arready <= arready_s;
    o_awready <= awready_s;
    o_wready <= wready_s;
    o_rvalid <= rvalid_s;
    o_rid <= rid_s;
    o_rdata <= rdata_s;
    o_rresp <= rresp_s;
    o_rlast <= rlast_s;
    o_bvalid <= bvalid_s;
    o_bid <= bid_s;
    o_bresp <= bresp_s;
  end

endmodule
