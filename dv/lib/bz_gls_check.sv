// Unknown-output check shared by the gate-level shells.
module bz_gls_check #(
    parameter UNIT = "unit"
) (
    input logic clk,
    input logic rst_n,
    input logic i_control_unknown,
    input logic i_data_valid,
    input logic i_data_unknown
);

  // The flops of a netlist start unknown. From the first clock edge with
  // rst_n low on, the control outputs must be known at every edge and the
  // data outputs whenever they are valid. The shell gates i_data_unknown with
  // its own valids. reset_seen is set with a nonblocking write, so that a
  // shell that prints its outputs on a failing edge sees the same edges.
  logic reset_seen;
  logic failed;
  int   edges_checked;
  int   valid_edges;
  int   unknown_before_reset;
  int   unknown_edges;

  initial begin
    reset_seen = 1'b0;
    failed = 1'b0;
    edges_checked = 0;
    valid_edges = 0;
    unknown_before_reset = 0;
    unknown_edges = 0;
  end

  always @(posedge clk) begin
    if (!reset_seen) begin
      if (i_control_unknown) begin
        unknown_before_reset++;
      end
      reset_seen <= rst_n === 1'b0;
    end else begin
      edges_checked++;
      if (i_data_valid === 1'b1) begin
        valid_edges++;
      end
      if (i_control_unknown || i_data_unknown) begin
        unknown_edges++;
        failed = 1'b1;
        $display("FAIL at %0t: unknown output of the %0s netlist", $time, UNIT);
      end
    end
  end

  // The run stops half a cycle later, so the shell's own report of the edge
  // gets printed too.
  always @(negedge clk) begin
    if (failed) begin
      $fatal(1);
    end
  end

  final begin
    $display("gate level: %0d edges with known outputs after reset, %0d edges with unknown outputs",
             edges_checked, unknown_edges);
    $display("gate level: %0d edges with valid data outputs", valid_edges);
    $display("gate level: %0d edges with unknown control outputs before the first reset edge",
             unknown_before_reset);
  end

endmodule
