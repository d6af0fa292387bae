// Error fields of the command unit's status stay clear until an error is reported.
module bz_cmd_err_info_check
  import bz_pkg::*;
  import bz_desc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic      [7:0] i_err_status,
    input logic      [7:0] i_err_detail,
    input axi_resp_e       i_err_resp
);

  // Every error report sets the status together with the other fields, so a
  // clear status with a detail or response left over is a stale error.
  a_clear_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_err_status == ST_OK |-> i_err_detail == ILL_NONE && i_err_resp == AXI_RESP_OKAY);

endmodule

bind bz_cmd bz_cmd_err_info_check u_err_info_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_err_status(o_status.err_status),
    .i_err_detail(o_status.err_detail),
    .i_err_resp  (o_status.err_resp)
);
