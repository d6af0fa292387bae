// Single-port 256x256 RAM on the ASAP7 fakeram7_256x256 macro.
module bz_ram_sp_256x256 (
    input  logic         clk,
    input  logic         i_ce,
    input  logic         i_we,
    input  logic [  7:0] i_addr,
    input  logic [255:0] i_wdata,
    output logic [255:0] o_rdata
);

  fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (i_ce),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) !$isunknown(i_ce) && (!i_ce || !$isunknown({i_we, i_addr})));
`endif

endmodule
