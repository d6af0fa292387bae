// Runs layers through bz_top from descriptor to interrupt against the reference model.
`include "bz_tb_util.svh"

// Addresses are 64-bit testbench integers mixed with 32-bit offsets.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

module tb_bz_top
  import bz_pkg::*;
  import bz_csr_pkg::*;
  import bz_tb_top_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32,
    parameter int PPU_LANES  = 32
);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT PORTS
  logic [   AXI_ID_W-1:0] awid;
  logic [ AXI_ADDR_W-1:0] awaddr;
  logic [  AXI_LEN_W-1:0] awlen;
  logic [ AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic                   awlock;
  logic [            3:0] awcache;
  logic [            2:0] awprot;
  logic [            3:0] awqos;
  logic                   awvalid;
  logic                   awready;
  logic [ AXI_DATA_W-1:0] wdata;
  logic [ AXI_STRB_W-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic [   AXI_ID_W-1:0] bid;
  logic [ AXI_RESP_W-1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [   AXI_ID_W-1:0] arid;
  logic [ AXI_ADDR_W-1:0] araddr;
  logic [  AXI_LEN_W-1:0] arlen;
  logic [ AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic                   arlock;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic [            3:0] arqos;
  logic                   arvalid;
  logic                   arready;
  logic [   AXI_ID_W-1:0] rid;
  logic [ AXI_DATA_W-1:0] rdata;
  logic [ AXI_RESP_W-1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [ APB_STRB_W-1:0] pstrb;
  logic [            2:0] pprot;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  bz_top #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS),
      .PPU_LANES (PPU_LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq)
  );

  // MEMORY AND CHECKERS
  bz_tb_axi_mem mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready)
  );

  bz_tb_axi_check axi_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  bz_tb_apb_master apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_rst_n_nxt(top_if.rst_n_nxt),
      .o_psel     (psel),
      .o_penable  (penable),
      .o_pwrite   (pwrite),
      .o_paddr    (paddr),
      .o_pwdata   (pwdata),
      .o_pstrb    (pstrb),
      .o_pprot    (pprot),
      .i_prdata   (prdata),
      .i_pready   (pready),
      .i_pslverr  (pslverr)
  );

  bz_tb_apb_check apb_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  bz_tb_top_if top_if (
      .clk    (clk),
      .rst_n  (rst_n),
      .irq    (irq),
      .psel   (psel),
      .penable(penable),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .awvalid(awvalid),
      .bvalid (bvalid),
      .bready (bready),
      .rvalid (rvalid),
      .rready (rready),
      .rlast  (rlast),
      .rid    (rid)
  );

  always @(posedge clk) rst_n <= top_if.rst_n_nxt;

  // WATCHDOG
  longint unsigned watchdog_cycles;
  string test_name;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    wait (top_if.cycle == watchdog_cycles);
    $display("FAIL %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    $fatal(1);
  end

  // MAIN
  initial begin
    bz_tb_top_soak_env env;
    int errors;
    int unsigned seed;
    `BZ_SEED

    // $urandom(seed) reseeds the simulator's shared generator, but the test
    // classes draw from this process's own one, so it is seeded here as well.
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_conv_one";
    apb.port.vif = top_if;
    env = new(top_if, mem.store, apb.port, ARRAY_ROWS, ARRAY_COLS, GLB_BANKS, PPU_LANES);
    env.run(test_name, watchdog_cycles);
    errors = env.errors + axi_check.wlast_errors + apb.port.hangs;
    `BZ_FINISH(test_name)
  end

  // RESET CHECKS
  // The interrupt is a register, so it may still be high in the first cycle of reset.
  logic in_reset_r = 1'b0;

  always @(posedge clk) in_reset_r <= !rst_n;

  assert property (@(posedge clk) !rst_n && in_reset_r |-> !irq)
  else $error("o_irq high in reset");

endmodule
