// Iterative shift-add multiplier and restoring divider for the layer check.
module bz_cmd_muldiv #(
    parameter int A_W = 18,
    parameter int B_W = 12,
    parameter int DIV_W = 12,
    localparam int PRODUCT_W = A_W + B_W,
    localparam int STEP_W = $clog2(DIV_W + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 i_start,
    input  logic                 i_divide,
    input  logic [      A_W-1:0] i_a,         // multiplicand or dividend
    input  logic [      B_W-1:0] i_b,         // multiplier or divisor
    output logic                 o_busy,
    output logic                 o_done,
    output logic [PRODUCT_W-1:0] o_result,    // product or quotient
    output logic [      B_W-1:0] o_remainder
);

  logic                 busy_r;
  logic                 done_r;
  logic                 divide_r;
  logic [PRODUCT_W-1:0] acc_r;
  logic [PRODUCT_W-1:0] addend_r;
  logic [      B_W-1:0] multiplier_r;
  logic [    DIV_W-1:0] dividend_r;
  logic [      B_W-1:0] divisor_r;
  logic [      B_W-1:0] remainder_r;
  logic [   STEP_W-1:0] steps_r;

  // DIVIDE STEP
  logic [        B_W:0] partial;
  logic                 fits;

  assign partial = {remainder_r, dividend_r[DIV_W-1]};
  assign fits = partial >= {1'b0, divisor_r};

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
      divide_r     <= 1'b0;
      acc_r        <= '0;
      addend_r     <= '0;
      multiplier_r <= '0;
      dividend_r   <= '0;
      divisor_r    <= '0;
      remainder_r  <= '0;
      steps_r      <= '0;
    end else begin
      done_r <= 1'b0;

      if (i_start) begin
        busy_r       <= 1'b1;
        divide_r     <= i_divide;
        acc_r        <= '0;
        addend_r     <= PRODUCT_W'(i_a);
        multiplier_r <= i_b;
        dividend_r   <= DIV_W'(i_a);
        divisor_r    <= i_b;
        remainder_r  <= '0;
        steps_r      <= STEP_W'(DIV_W);
      end else if (busy_r && divide_r) begin
        remainder_r <= fits ? B_W'(partial - {1'b0, divisor_r}) : B_W'(partial);
        acc_r       <= {acc_r[PRODUCT_W-2:0], fits};
        dividend_r  <= {dividend_r[DIV_W-2:0], 1'b0};
        steps_r     <= steps_r - 1'b1;
        if (steps_r == STEP_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end else if (busy_r) begin
        // The loop ends at the highest set bit of the multiplier.
        if (multiplier_r[0]) begin
          acc_r <= acc_r + addend_r;
        end
        addend_r     <= {addend_r[PRODUCT_W-2:0], 1'b0};
        multiplier_r <= multiplier_r >> 1;
        if (multiplier_r[B_W-1:1] == '0) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  assign o_busy      = busy_r;
  assign o_done      = done_r;
  assign o_result    = acc_r;
  assign o_remainder = remainder_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !busy_r);

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) i_start && i_divide |-> i_b != '0);

  a_dividend_fits :
  assert property (@(posedge clk) disable iff (!rst_n) i_start && i_divide |-> (i_a >> DIV_W) == '0);

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done_r |-> !busy_r && $past(busy_r));
`endif

endmodule
