// The event sum stays zero until an event arrives.
module bz_arr_count_idle_check #(
    parameter int COUNT = 256,
    parameter int IN_W  = 4,
    parameter int OUT_W = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [COUNT-1:0][IN_W-1:0] i_value,
    input logic [OUT_W-1:0]           i_sum
);

  logic seen_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_r <= 1'b0;
    end else if (i_value != '0) begin
      seen_r <= 1'b1;
    end
  end

  // Every level is registered, so an event reaches the sum after seen_r is set.
  a_zero_before_events :
  assert property (@(posedge clk) disable iff (!rst_n) !seen_r |-> i_sum == '0);

endmodule

bind bz_arr_count bz_arr_count_idle_check #(
    .COUNT(COUNT),
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_idle_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .i_value(i_value),
    .i_sum  (o_sum)
);
