// AXI4 protocol checks on the master port of bz_top and on the memory model.
`include "bz_tb_axi.svh"

// Burst bookkeeping is procedural and starts from declared values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module bz_tb_axi_check
  import bz_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    `BZ_TB_AXI_INPUTS
);

  localparam int LINE_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam int PAGE_LINES = AXI_BOUNDARY_BYTES * 8 / AXI_DATA_W;

  // OUTSTANDING TRANSACTIONS
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int aw_beats[$];  // beats of each accepted AW not yet matched with its data
  int w_bursts[$];  // beats of each finished W burst not yet matched with its AW
  int w_count = 0;
  int wlast_errors = 0;
  logic in_reset_r = 1'b0;

  always @(posedge clk) begin
    in_reset_r <= !rst_n;
    if (!rst_n) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
      aw_beats.delete();
      w_bursts.delete();
      w_count = 0;
    end else begin
      reads_outstanding <= reads_outstanding + int'(arvalid && arready) -
          int'(rvalid && rready && rlast);
      writes_outstanding <= writes_outstanding + int'(awvalid && awready) - int'(bvalid && bready);

      // WLAST against the burst length, with data allowed ahead of its address
      if (awvalid && awready) aw_beats.push_back(int'(awlen) + 1);
      if (wvalid && wready) begin
        w_count++;
        if (wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_beats.size() > 0 && w_bursts.size() > 0) begin
        int expected;
        int seen;
        expected = aw_beats.pop_front();
        seen = w_bursts.pop_front();
        if (expected != seen) begin
          wlast_errors++;
          $error("WLAST after %0d beats of a %0d-beat burst", seen, expected);
        end
      end
      if (aw_beats.size() > 0 && w_count >= aw_beats[0]) begin
        wlast_errors++;
        $error("no WLAST on beat %0d of a %0d-beat burst", w_count, aw_beats[0]);
        w_count = 0;
        void'(aw_beats.pop_front());
      end
    end
  end

  // NOTHING IN RESET
  // Reset is synchronous, so outputs are checked from the second reset cycle on.
  assert property (@(posedge clk) !rst_n && in_reset_r |->
                   !arvalid && !awvalid && !wvalid && !rready && !bready)
  else $error("AXI master output active in reset");
  assert property (@(posedge clk) !rst_n && in_reset_r |->
                   !arready && !awready && !wready && !rvalid && !bvalid)
  else $error("AXI memory output active in reset");

  // READ ADDRESS
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("AR changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> arlen < AXI_LEN_W'(AXI_MAX_BEATS) && arsize == AXI_SIZE_32B &&
                   arburst == AXI_BURST_INCR && !arlock && arcache == 0 && arprot == 0 &&
                   arqos == 0 && (arid == AXI_ID_DESC || arid == AXI_ID_TENSOR))
  else $error("AR fields: id %0d len %0d size %0d burst %0d", arid, arlen, arsize, arburst);
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> int'(araddr[11:LINE_SHIFT]) + int'(arlen) < PAGE_LINES)
  else $error("AR at %h with %0d beats crosses 4 KiB", araddr, arlen + 1);

  // WRITE ADDRESS
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("AW changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awlen < AXI_LEN_W'(AXI_MAX_BEATS) && awsize == AXI_SIZE_32B &&
                   awburst == AXI_BURST_INCR && !awlock && awcache == 0 && awprot == 0 &&
                   awqos == 0 && awid == AXI_ID_WRITE)
  else $error("AW fields: id %0d len %0d size %0d burst %0d", awid, awlen, awsize, awburst);
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> int'(awaddr[11:LINE_SHIFT]) + int'(awlen) < PAGE_LINES)
  else $error("AW at %h with %0d beats crosses 4 KiB", awaddr, awlen + 1);

  // WRITE DATA
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed before WREADY");

  // RESPONSES
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("R changed before RREADY");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("B changed before BREADY");
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> reads_outstanding > 0)
  else $error("R handshake with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> writes_outstanding > 0)
  else $error("B handshake with no write outstanding");

  // An address handshake in the same cycle counts as outstanding.
  assert property (@(posedge clk) disable iff (!rst_n)
                   rready |-> reads_outstanding > 0 || (arvalid && arready))
  else $error("RREADY with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
                   bready |-> writes_outstanding > 0 || (awvalid && awready))
  else $error("BREADY with no write outstanding");

  // KNOWN VALUES
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else $error("AXI valid or ready unknown");

endmodule
