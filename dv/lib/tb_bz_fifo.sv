// Random traffic test of bz_fifo or bz_fifo_rf against a reference queue.
`include "bz_tb_util.svh"

module tb_bz_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter bit RF = 1'b0  // the register-file FIFO instead of the flop one
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  if (RF) begin : gen_rf
    bz_fifo_rf #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end else begin : gen_flop
    bz_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_fifo", CYCLES + 1000)

  // STIMULUS AND REFERENCE
  logic [WIDTH-1:0] model[$];
  int errors;
  int cycle;
  int pushes;
  int pops;
  int full_cycles;
  int both_cycles;
  int resets;
  int push_percent;
  int pop_percent;
  logic [WIDTH-1:0] expected;

  initial begin
    `BZ_SEED
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    both_cycles = 0;
    resets = 0;
    push_percent = 50;
    pop_percent = 50;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Compare against the state before this edge.
      if (rst_n) begin
        `BZ_CHECK(count == COUNT_WIDTH'(model.size()), $sformatf("count %0d, expected %0d", count,
                                                                 model.size()))
        `BZ_CHECK(in_ready == (model.size() < DEPTH), "o_ready does not match fill level")
        `BZ_CHECK(out_valid == (model.size() > 0), "o_valid does not match fill level")

        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
        end

        if (out_valid && out_ready) begin
          expected = model.pop_front();
          `BZ_CHECK(out_data == expected, $sformatf("data %h, expected %h", out_data, expected))
          pops++;
        end

        if (model.size() == DEPTH) full_cycles++;
        if (in_valid && in_ready && out_valid && out_ready) both_cycles++;
      end else begin
        model.delete();
      end

      // Change the traffic mix now and then to reach both full and empty.
      if ($urandom_range(0, 199) == 0) begin
        push_percent = $urandom_range(0, 100);
        pop_percent  = $urandom_range(0, 100);
      end

      rst_n <= !(cycle < 4 || $urandom_range(0, 2999) == 0);
      if (!rst_n && cycle >= 4) resets++;

      if (!in_valid || in_ready || $urandom_range(0, 9) == 0) begin
        in_valid <= ($urandom_range(1, 100) <= push_percent);
        in_data  <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
      end
      out_ready <= ($urandom_range(1, 100) <= pop_percent);
    end

    $display("pushes %0d pops %0d full cycles %0d push-and-pop cycles %0d resets %0d", pushes,
             pops, full_cycles, both_cycles, resets);
    `BZ_CHECK(pops > CYCLES / 10, "too little traffic")
    `BZ_CHECK(full_cycles > 0, "FIFO never filled")
    `BZ_CHECK(DEPTH == 1 || both_cycles > 0, "no cycle with push and pop together")
    `BZ_CHECK(resets > 0, "no reset under traffic")
    `BZ_FINISH("tb_bz_fifo")
  end

endmodule
