// Two-port 64x64 register file on the ASAP7 fakeregfile_64x64 macro.
module bz_ram_rf_64x64 #(
    parameter bit WRITE_MASK = 1'b0  // write only the bits set in i_wmask
) (
    input logic clk,
    input logic i_wen,
    input logic [5:0] i_waddr,
    input logic [63:0] i_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] i_wmask,  // unused without WRITE_MASK
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_ren,
    input logic [5:0] i_raddr,
    output logic [63:0] o_rdata
);

  logic [63:0] mask;

  // The mask pins are tied high without WRITE_MASK, so no mask logic is
  // driven into the macro.
  assign mask = WRITE_MASK ? i_wmask : '1;

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (i_ren),
      .wen_in   (i_wen),
      .raddr_in (i_raddr),
      .waddr_in (i_waddr),
      .wdata_in (i_wdata),
      .wmask_in (mask),
      .rdata_out(o_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) !$isunknown({i_ren, i_wen}));

  // Before the first clock edge the enables still hold the power-up values
  // of the flops that drive them, and a write then lands during reset, so
  // the address check starts at the second edge.
  a_no_read_during_write :
  assert property (@(posedge clk) 1'b1 |=> !(i_ren && i_wen && i_raddr == i_waddr));
`endif

endmodule
