// A PE reports stall cycles only after it has taken a pass configuration.
module bz_pe_stall_check (
    input logic clk,
    input logic rst_n,
    input logic i_cfg_valid,
    input logic i_cfg_ready,
    input logic i_ev_stall
);

  logic configured_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      configured_r <= 1'b0;
    end else if (i_cfg_valid && i_cfg_ready) begin
      configured_r <= 1'b1;
    end
  end

  // The stall event is registered, so it follows the configuration by at
  // least two cycles and configured_r is already set.
  a_stall_after_config :
  assert property (@(posedge clk) disable iff (!rst_n) i_ev_stall |-> configured_r);

endmodule

bind bz_pe bz_pe_stall_check u_stall_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_cfg_valid(i_cfg_valid),
    .i_cfg_ready(o_cfg_ready),
    .i_ev_stall (o_ev_stall)
);
