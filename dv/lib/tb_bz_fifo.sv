// Random traffic test of bz_fifo or bz_fifo_rf against a reference queue.
`include "bz_tb_util.svh"

module tb_bz_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter bit RF = 1'b0,  // the register-file FIFO instead of the flop one
    parameter bit FLOP_HEAD = 1'b1,  // of the register-file FIFO
    parameter int OUT_DEPTH = 2,  // flop output entries of the register-file FIFO
    parameter int HEADS = 1  // entries shown at once by the register-file FIFO
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;
  localparam int STREAM_CYCLES = 200;
  // An entry shows at the macro head two cycles after its push, else in the next.
  localparam int SHOW_DELAY = (RF && !FLOP_HEAD) ? 2 : 1;
  // With one output entry the next entry shows two cycles after a pop, and
  // so it does after a pop of two.
  localparam bit SLOW_HEAD = RF && FLOP_HEAD && OUT_DEPTH == 1;
  localparam bit LATE_HEAD = SLOW_HEAD || (RF && HEADS == 2);

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic [      HEADS-1:0] out_valid;
  logic [      HEADS-1:0] out_ready;
  logic [HEADS*WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  if (RF) begin : gen_rf
    bz_fifo_rf #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .FLOP_HEAD(FLOP_HEAD),
        .OUT_DEPTH(OUT_DEPTH),
        .HEADS    (HEADS)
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

  `BZ_WATCHDOG("tb_bz_fifo", CYCLES + STREAM_CYCLES + 1000)

  // STIMULUS AND REFERENCE
  logic [WIDTH-1:0] model[$];
  int pushed_at[$];  // cycle of each entry's push
  int stream_pops;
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
  int waiting;  // cycles with an entry held and none shown
  int second_waiting;
  int double_pops;

  initial begin
    `BZ_SEED
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    both_cycles = 0;
    resets = 0;
    waiting = 0;
    second_waiting = 0;
    double_pops = 0;
    push_percent = 50;
    pop_percent = 50;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Compare against the state before this edge.
      if (rst_n) begin
        `BZ_CHECK(count == COUNT_WIDTH'(model.size()), $sformatf("count %0d, expected %0d", count,
                                                                 model.size()))
        `BZ_CHECK(in_ready == (model.size() < DEPTH), "o_ready does not match fill level")
        if (LATE_HEAD) begin
          `BZ_CHECK(!out_valid[0] || model.size() > 0, "o_valid with nothing queued")
          waiting = (model.size() > 0 && !out_valid[0]) ? waiting + 1 : 0;
          `BZ_CHECK(waiting <= 2, "queued entry not shown within two cycles")
        end else begin
          `BZ_CHECK(out_valid[0] == (model.size() > 0 && pushed_at[0] <= cycle - SHOW_DELAY),
                    "o_valid does not match fill level")
        end
        if (HEADS == 2) begin
          `BZ_CHECK(!out_valid[HEADS-1] || model.size() > 1, "second entry shown with one queued")
          // While the head is taken every cycle only one entry can be shown
          second_waiting = (model.size() > 1 && !out_valid[HEADS-1] && !(out_valid[0] && out_ready[0])) ?
              second_waiting + 1 : 0;
          `BZ_CHECK(second_waiting <= 2, "second entry not shown within two idle cycles")
          if (out_valid[HEADS-1] && model.size() > 1) begin
            `BZ_CHECK(out_data[(HEADS-1)*WIDTH+:WIDTH] == model[1],
                      $sformatf("second entry %h, expected %h", out_data[(HEADS-1)*WIDTH+:WIDTH],
                                model[1]))
          end
        end

        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushed_at.push_back(cycle);
          pushes++;
        end

        if (out_valid[0] && out_ready[0]) begin
          void'(pushed_at.pop_front());
          expected = model.pop_front();
          `BZ_CHECK(out_data[WIDTH-1:0] == expected, $sformatf("data %h, expected %h",
                                                               out_data[WIDTH-1:0], expected))
          pops++;
          if (HEADS == 2 && out_valid[HEADS-1] && out_ready[HEADS-1]) begin
            void'(pushed_at.pop_front());
            void'(model.pop_front());
            pops++;
            double_pops++;
          end
        end

        if (model.size() == DEPTH) full_cycles++;
        if (in_valid && in_ready && out_valid[0] && out_ready[0]) both_cycles++;
      end else begin
        model.delete();
        pushed_at.delete();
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
      begin
        logic first_ready;
        first_ready = ($urandom_range(1, 100) <= pop_percent);
        out_ready[0] <= first_ready;
        if (HEADS == 2)
          out_ready[HEADS-1] <= first_ready && ($urandom_range(1, 100) <= pop_percent);
      end
    end

    // Full-rate stream, one entry at a time
    rst_n <= 1'b1;
    in_valid <= 1'b1;
    out_ready <= HEADS'(1);
    stream_pops = 0;
    for (int stream = 0; stream < STREAM_CYCLES; stream++, cycle++) begin
      @(posedge clk);
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushed_at.push_back(cycle);
      end
      if (out_valid[0] && out_ready[0]) begin
        void'(pushed_at.pop_front());
        expected = model.pop_front();
        `BZ_CHECK(out_data[WIDTH-1:0] == expected, $sformatf("data %h, expected %h",
                                                             out_data[WIDTH-1:0], expected))
        if (stream >= 10) stream_pops++;
      end
      in_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end

    $display("pushes %0d pops %0d full cycles %0d push-and-pop cycles %0d resets %0d", pushes,
             pops, full_cycles, both_cycles, resets);
    $display("stream pops %0d of %0d", stream_pops, STREAM_CYCLES - 10);
    // A FIFO whose entries show two cycles after their push needs three of
    // them for the full rate, so at a depth of two it moves two in three cycles.
    if (SLOW_HEAD) begin
      `BZ_CHECK(stream_pops >= (STREAM_CYCLES - 10) / 2 - 1, "FIFO below one entry in two cycles")
    end else if (SHOW_DELAY == 2 && DEPTH == 2) begin
      `BZ_CHECK(stream_pops >= (STREAM_CYCLES - 10) * 2 / 3 - 1,
                "FIFO below two entries in three cycles")
    end else begin
      `BZ_CHECK(DEPTH == 1 || stream_pops == STREAM_CYCLES - 10, "FIFO below one entry per cycle")
    end
    `BZ_CHECK(pops > CYCLES / 10, "too little traffic")
    `BZ_CHECK(full_cycles > 0, "FIFO never filled")
    `BZ_CHECK(DEPTH == 1 || both_cycles > 0, "no cycle with push and pop together")
    `BZ_CHECK(resets > 0, "no reset under traffic")
    if (HEADS == 2) begin
      $display("double pops %0d", double_pops);
      `BZ_CHECK(double_pops > 0, "both shown entries never taken together")
    end
    `BZ_FINISH("tb_bz_fifo")
  end

endmodule
