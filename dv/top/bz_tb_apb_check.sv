// APB4 protocol checks on the register port of bz_top.
// The reset history starts from a declared value.
/* verilator lint_off PROCASSINIT */

module bz_tb_apb_check
  import bz_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr
);

  logic in_reset_r = 1'b0;

  always @(posedge clk) in_reset_r <= !rst_n;

  // MASTER
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access phase");
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable &&
                   $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("APB request changed during wait state");

  // SLAVE
  // Every access takes exactly one wait state.
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else $error("PREADY in the first access cycle");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |-> ##2 pready)
  else $error("no PREADY in the second access cycle");
  assert property (@(posedge clk) !rst_n && in_reset_r |-> !pready)
  else $error("PREADY in reset");
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("APB response unknown");

endmodule
