// Round-robin arbiter whose priority moves past the winner on accept.
module bz_rr_arb #(
    parameter int N = 4,
    localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_accept,
    output logic [        N-1:0] o_grant,
    output logic [IDX_WIDTH-1:0] o_grant_idx
);

  logic [N-1:0] mask_r;  // requesters above the last winner
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // GRANT
  assign masked_req   = i_req & mask_r;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = i_req & (~i_req + 1'b1);
  assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      o_grant_idx |= o_grant[i] ? IDX_WIDTH'(i) : '0;
    end
  end

  // PRIORITY POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_r <= '1;
    end else if (i_accept && o_grant != '0) begin
      mask_r <= ~(o_grant | (o_grant - 1'b1));
    end
  end

  // ASSERTIONS
  // Each property is one clocked expression with the reset folded in, so
  // that the formal flow reads the same assertions as the simulator.
`ifndef SYNTHESIS
  localparam int WAIT_WIDTH = $clog2(N + 1) + 1;

  logic [N-1:0][WAIT_WIDTH-1:0] wait_r;

  // Count accepted grants that go elsewhere while a request is held.
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !i_req[i] || (o_grant[i] && i_accept)) begin
        wait_r[i] <= '0;
      end else if (i_accept && !o_grant[i]) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) !rst_n || (o_grant & (o_grant - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || (o_grant & ~i_req) == '0);

  a_grant_work_conserving :
  assert property (@(posedge clk) !rst_n || (i_req != '0) == (o_grant != '0));

  a_accept_needs_grant :
  assert property (@(posedge clk) !rst_n || !i_accept || o_grant != '0);

  a_grant_idx_matches :
  assert property (@(posedge clk) !rst_n || o_grant == '0 || o_grant[o_grant_idx]);

  for (genvar g = 0; g < N; g++) begin : gen_fairness
    a_granted_within_n :
    assert property (@(posedge clk) !rst_n || wait_r[g] < WAIT_WIDTH'(N));
  end
`endif

endmodule
