// The psum-in engine is not idle while a column head holds a word.
module bz_noc_psum_in_idle_check #(
    parameter int ARRAY_COLS = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  i_flush,
    input logic [ARRAY_COLS-1:0] i_col_valid,
    input logic                  i_idle
);

  a_busy_while_offered :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) i_col_valid != '0 |-> !i_idle);

  c_offered :
  cover property (@(posedge clk) disable iff (!rst_n || i_flush) i_col_valid != '0);

endmodule

bind bz_noc_psum_in bz_noc_psum_in_idle_check #(
    .ARRAY_COLS(ARRAY_COLS)
) u_idle_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_flush    (i_flush),
    .i_col_valid(o_col_valid),
    .i_idle     (o_idle)
);
