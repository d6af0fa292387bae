// Random traffic, flush, reset and throughput test of bz_skid or bz_slice against a reference queue.
`include "bz_tb_util.svh"

module tb_bz_skid_slice #(
    parameter bit SLICE = 1'b0  // bz_slice with its flush, else bz_skid
);

  localparam int WIDTH = 24;
  localparam int CYCLES = 40000;
  localparam int STREAM_CYCLES = 200;
  localparam int DEPTH = SLICE ? 1 : 2;
  localparam int STREAM_INTERVAL = SLICE ? 2 : 1;  // cycles per entry at full rate
  localparam string NAME = SLICE ? "tb_bz_slice" : "tb_bz_skid";

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  if (SLICE) begin : gen_slice
    bz_slice #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_flush(flush),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
  end else begin : gen_skid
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
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG(NAME, CYCLES + STREAM_CYCLES + 1000)

  // STIMULUS AND REFERENCE
  logic [WIDTH-1:0] model[$];
  int errors;
  int cycle;
  int pops;
  int stream_pops;
  int resets;
  int flushes;
  int flush_drops;
  int push_percent;
  int pop_percent;
  logic first_after_reset;
  logic [WIDTH-1:0] expected;

  task automatic step(input logic streaming);
    @(posedge clk);

    if (rst_n) begin
      // The ready register is cleared by reset and rises one cycle later.
      `BZ_CHECK(in_ready == (model.size() < DEPTH && !first_after_reset),
                "o_ready does not match the fill level")
      `BZ_CHECK(out_valid == (model.size() != 0), "o_valid does not match the fill level")

      if (out_valid && out_ready) begin
        expected = model.pop_front();
        `BZ_CHECK(out_data == expected, $sformatf("data %h, expected %h", out_data, expected))
        pops++;
        if (streaming) stream_pops++;
      end

      if (flush) begin
        if (in_valid && in_ready) flush_drops++;
        model.delete();
      end else if (in_valid && in_ready) begin
        model.push_back(in_data);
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
    flushes = 0;
    flush_drops = 0;
    push_percent = 50;
    pop_percent = 50;
    first_after_reset = 1'b1;
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;

    // Random traffic with flushes and resets
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      step(1'b0);

      if ($urandom_range(0, 199) == 0) begin
        push_percent = $urandom_range(0, 100);
        pop_percent  = $urandom_range(0, 100);
      end

      rst_n <= !(cycle < 4 || $urandom_range(0, 2999) == 0);
      if (!rst_n && cycle >= 4) resets++;
      if (SLICE) begin
        flush <= $urandom_range(0, 299) == 0;
        if (flush) flushes++;
      end

      if (!in_valid || in_ready || $urandom_range(0, 9) == 0) begin
        in_valid <= ($urandom_range(1, 100) <= push_percent);
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= ($urandom_range(1, 100) <= pop_percent);
    end

    // Full-rate stream
    rst_n <= 1'b1;
    flush <= 1'b0;
    in_valid <= 1'b1;
    out_ready <= 1'b1;
    for (cycle = 0; cycle < STREAM_CYCLES; cycle++) begin
      step(cycle >= 10);
      in_data <= WIDTH'($urandom);
    end

    $display("pops %0d, stream pops %0d of %0d, resets %0d, flushes %0d, dropped in flush %0d",
             pops, stream_pops, STREAM_CYCLES - 10, resets, flushes, flush_drops);
    `BZ_CHECK(stream_pops == (STREAM_CYCLES - 10) / STREAM_INTERVAL, $sformatf(
              "%0d entries in the stream, expected one every %0d cycles", stream_pops,
              STREAM_INTERVAL))
    `BZ_CHECK(pops > CYCLES / 10, "too little traffic")
    `BZ_CHECK(resets > 0, "no reset under traffic")
    if (SLICE) `BZ_CHECK(flush_drops > 0, "no entry offered during a flush")
    `BZ_FINISH(NAME)
  end

endmodule
