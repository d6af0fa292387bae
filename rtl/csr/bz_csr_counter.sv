// 64-bit event counter whose upper half takes the carry one cycle late.
module bz_csr_counter #(
    parameter int INC_W = 18
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [     31:0] o_lo,
    output logic [     31:0] o_hi,
    output logic             o_carry
);

  logic [31:0] lo_r;
  logic [31:0] hi_r;
  logic        carry_r;
  logic [32:0] lo_sum;

  assign lo_sum = {1'b0, lo_r} + 33'(i_inc);

  // The true value is {hi + carry, lo}. Readers add the pending carry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo_r    <= '0;
      hi_r    <= '0;
      carry_r <= 1'b0;
    end else if (i_clear) begin
      lo_r    <= '0;
      hi_r    <= '0;
      carry_r <= 1'b0;
    end else begin
      lo_r    <= lo_sum[31:0];
      hi_r    <= hi_r + 32'(carry_r);
      carry_r <= lo_sum[32];
    end
  end

  assign o_lo    = lo_r;
  assign o_hi    = hi_r;
  assign o_carry = carry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_double_carry :
  assert property (@(posedge clk) disable iff (!rst_n) carry_r |-> !lo_sum[32]);
`endif

endmodule
