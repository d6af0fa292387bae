// Two-entry register slice that cuts both the valid and the ready path.
module bz_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic             ready_r;
  logic             push;
  logic             pop;

  assign o_ready = ready_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  assign push    = i_valid && ready_r;
  assign pop     = out_valid_r && i_ready;

  // NEXT STATE
  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;

    if (!out_valid_r || pop) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = push;
        out_data_nxt  = i_data;
      end
    end else if (push) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
      ready_r      <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      ready_r      <= !skid_valid_nxt;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge clk) begin
    if (!out_valid_r || pop) begin
      out_data_r <= out_data_nxt;
    end
    if (push && out_valid_r && !pop) begin
      skid_data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_matches_skid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> ready_r == !skid_valid_r);

  a_skid_implies_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_r |-> out_valid_r);

  logic stalled;
  assign stalled = o_valid && !i_ready;

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> o_valid && $stable(o_data));
`endif

endmodule
