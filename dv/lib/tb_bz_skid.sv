// Random traffic and throughput test of bz_skid against a reference queue.
`include "bz_tb_util.svh"

module tb_bz_skid;

  localparam int WIDTH = 24;
  localparam int CYCLES = 40000;
  localparam int STREAM_CYCLES = 200;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  bz_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_skid", CYCLES + STREAM_CYCLES + 1000)

  // STIMULUS AND REFERENCE
  logic [WIDTH-1:0] model[$];
  int errors;
  int cycle;
  int pops;
  int stream_pops;
  int resets;
  int push_percent;
  int pop_percent;
  logic first_after_reset;
  logic [WIDTH-1:0] expected;

  task automatic step(input logic streaming);
    @(posedge clk);

    if (rst_n) begin
      // The ready register is cleared by reset and rises one cycle later.
      `BZ_CHECK(in_ready == (model.size() < 2 && !first_after_reset),
                "o_ready does not match fill level")
      `BZ_CHECK(out_valid == (model.size() > 0), "o_valid does not match fill level")

      if (in_valid && in_ready) model.push_back(in_data);

      if (out_valid && out_ready) begin
        expected = model.pop_front();
        `BZ_CHECK(out_data == expected, $sformatf("data %h, expected %h", out_data, expected))
        pops++;
        if (streaming) stream_pops++;
      end
      first_after_reset = 1'b0;
    end else begin
      model.delete();
      first_after_reset = 1'b1;
    end
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    pops = 0;
    stream_pops = 0;
    resets = 0;
    push_percent = 50;
    pop_percent = 50;
    first_after_reset = 1'b1;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;

    // Random traffic with resets
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      step(1'b0);

      if ($urandom_range(0, 199) == 0) begin
        push_percent = $urandom_range(0, 100);
        pop_percent  = $urandom_range(0, 100);
      end

      rst_n <= !(cycle < 4 || $urandom_range(0, 2999) == 0);
      if (!rst_n && cycle >= 4) resets++;

      if (!in_valid || in_ready || $urandom_range(0, 9) == 0) begin
        in_valid <= ($urandom_range(1, 100) <= push_percent);
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= ($urandom_range(1, 100) <= pop_percent);
    end

    // Full-rate stream
    rst_n <= 1'b1;
    in_valid <= 1'b1;
    out_ready <= 1'b1;
    for (cycle = 0; cycle < STREAM_CYCLES; cycle++) begin
      step(cycle >= 10);
      in_data <= WIDTH'($urandom);
    end

    $display("pops %0d, stream pops %0d of %0d, resets %0d", pops, stream_pops, STREAM_CYCLES - 10,
             resets);
    `BZ_CHECK(stream_pops == STREAM_CYCLES - 10, "slice does not sustain one word per cycle")
    `BZ_CHECK(pops > CYCLES / 10, "too little traffic")
    `BZ_CHECK(resets > 0, "no reset under traffic")
    `BZ_FINISH("tb_bz_skid")
  end

endmodule
