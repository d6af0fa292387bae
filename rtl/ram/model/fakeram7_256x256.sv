// Behavioural simulation model of the ASAP7 fakeram7_256x256 macro.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int WORDS = 256;
  localparam int BITS = 256;

  logic [BITS-1:0] mem[WORDS];

  // Read data is scrambled on a write cycle, so a reader that relies on it fails its checks.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
`ifdef SYNTHESIS
      rd_out <= 'x;
`else
      rd_out <= {8{$urandom}};
`endif
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
