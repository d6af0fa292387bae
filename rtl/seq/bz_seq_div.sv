// Restoring divider, one quotient bit per cycle.
module bz_seq_div #(
    parameter int WIDTH = 16,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_start,
    input  logic [WIDTH-1:0] i_dividend,
    input  logic [WIDTH-1:0] i_divisor,
    output logic             o_busy,
    output logic [WIDTH-1:0] o_quotient,
    output logic [WIDTH-1:0] o_remainder
);

  logic [COUNT_WIDTH-1:0] count_r;
  logic [      WIDTH-1:0] quotient_r;
  logic [      WIDTH-1:0] remainder_r;
  logic [      WIDTH-1:0] divisor_r;
  logic [        WIDTH:0] partial;
  logic [        WIDTH:0] difference;

  assign o_busy      = (count_r != '0);
  assign o_quotient  = quotient_r;
  assign o_remainder = remainder_r;

  assign partial     = {remainder_r, quotient_r[WIDTH-1]};
  assign difference  = partial - {1'b0, divisor_r};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
    end else if (i_start) begin
      count_r <= COUNT_WIDTH'(WIDTH);
    end else if (o_busy) begin
      count_r <= count_r - 1'b1;
    end
  end

  // COMPARE AND SUBTRACT
  always_ff @(posedge clk) begin
    if (i_start) begin
      quotient_r  <= i_dividend;
      remainder_r <= '0;
      divisor_r   <= i_divisor;
    end else if (o_busy) begin
      if (!difference[WIDTH]) begin
        remainder_r <= difference[WIDTH-1:0];
        quotient_r  <= {quotient_r[WIDTH-2:0], 1'b1};
      end else begin
        remainder_r <= partial[WIDTH-1:0];
        quotient_r  <= {quotient_r[WIDTH-2:0], 1'b0};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !o_busy);

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> i_divisor != '0);
`endif

endmodule
