// Shift-add multiplier for products taken once per layer or once per tile.
module bz_seq_mul #(
    parameter int A_WIDTH = 40,
    parameter int B_WIDTH = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_start,
    input  logic [A_WIDTH-1:0] i_a,
    input  logic [B_WIDTH-1:0] i_b,
    output logic               o_busy,
    output logic [A_WIDTH-1:0] o_product
);

  logic [A_WIDTH-1:0] multiplicand_r;
  logic [B_WIDTH-1:0] multiplier_r;
  logic [A_WIDTH-1:0] acc_r;

  // The run ends as soon as no multiplier bit is left, so small operands
  // finish in a few cycles.
  assign o_busy    = (multiplier_r != '0);
  assign o_product = acc_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multiplier_r <= '0;
    end else if (i_start) begin
      multiplier_r <= i_b;
    end else begin
      multiplier_r <= multiplier_r >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (i_start) begin
      multiplicand_r <= i_a;
      acc_r          <= '0;
    end else if (o_busy) begin
      multiplicand_r <= multiplicand_r << 1;
      if (multiplier_r[0]) begin
        acc_r <= acc_r + multiplicand_r;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !o_busy);
`endif

endmodule
