// Runs layers through bz_top from descriptor to interrupt against the reference model.
`include "bz_tb_util.svh"
`include "bz_tb_axi.svh"
`include "bz_tb_apb.svh"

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
  `BZ_TB_AXI_SIGNALS(logic [AXI_RESP_W-1:0])
  `BZ_TB_APB_SIGNALS
  logic                   irq;

  bz_top #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS),
      .PPU_LANES (PPU_LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      `BZ_TB_AXI_PORTS,
      `BZ_TB_APB_PORTS,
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

  bz_tb_axi_check axi_check (.*);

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
    bz_tb_top_woven_env env;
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
