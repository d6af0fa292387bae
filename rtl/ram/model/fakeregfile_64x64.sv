// Behavioural simulation model of the ASAP7 fakeregfile_64x64 macro.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int WORDS = 64;
  localparam int BITS = 64;

  logic [BITS-1:0] mem[WORDS];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the word being written returns scrambled data, as the macro gives no defined result.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) begin
`ifdef SYNTHESIS
        rdata_out <= 'x;
`else
        rdata_out <= {$urandom, $urandom};
`endif
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
