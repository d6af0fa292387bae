// One-entry register slice with a registered ready, for a command held while it runs.
module bz_slice #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_flush,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             valid_r;
  logic             valid_nxt;
  logic             ready_r;
  logic [WIDTH-1:0] data_r;
  logic             push;
  logic             pop;

  assign o_ready   = ready_r;
  assign o_valid   = valid_r;
  assign o_data    = data_r;

  assign push      = i_valid && ready_r;
  assign pop       = valid_r && i_ready;

  // Flush empties the slice and drops an entry offered in the same cycle,
  // because the sender is flushed with it. The ready stays a plain register
  // so that neither flush nor the receiver reaches it combinationally.
  assign valid_nxt = !i_flush && (push || (valid_r && !pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      ready_r <= !valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> ready_r == !valid_r);

  a_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> !valid_r);

  logic stalled;
  assign stalled = o_valid && !i_ready;

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled && !i_flush |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
