// Idle output of the PE array under random words, flushes and resets.
`include "bz_tb_util.svh"

module tb_bz_arr_idle
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 2,
    parameter int ARRAY_COLS = 2
);

  localparam int CYCLES = 6000;

  // No configuration is ever sent, so every row word matches no PE and leaves
  // its two-deep row queue within two cycles. The registered idle adds two,
  // which gives the array four cycles with no valid to show idle.
  localparam int QUIET_CYCLES = 4;

  logic                             clk;
  logic                             rst_n;
  logic                             flush;
  logic            [ARRAY_ROWS-1:0] filter_valid;
  logic            [ARRAY_ROWS-1:0] filter_ready;
  bz_filter_word_t                  filter;
  logic            [ARRAY_ROWS-1:0] ifmap_valid;
  logic            [ARRAY_ROWS-1:0] ifmap_ready;
  bz_ifmap_word_t                   ifmap;
  logic            [ARRAY_COLS-1:0] psum_valid;
  logic            [ARRAY_COLS-1:0] psum_ready;
  lane_word_t      [ARRAY_COLS-1:0] psum;
  logic            [ARRAY_COLS-1:0] unused_out_valid;
  lane_word_t      [ARRAY_COLS-1:0] unused_out_data;
  logic                             idle;
  bz_count_inc_t                    unused_count;
  int                               errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_arr_idle", CYCLES + 100)

  bz_arr #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_row_filter_valid(filter_valid),
      .o_row_filter_ready(filter_ready),
      .i_row_filter      (filter),
      .i_row_ifmap_valid (ifmap_valid),
      .o_row_ifmap_ready (ifmap_ready),
      .i_row_ifmap       (ifmap),
      .i_col_psum_valid  (psum_valid),
      .o_col_psum_ready  (psum_ready),
      .i_col_psum        (psum),
      .o_col_out_valid   (unused_out_valid),
      .i_col_out_ready   ('1),
      .o_col_out         (unused_out_data),
      .i_flush           (flush),
      .o_idle            (idle),
      .o_count           (unused_count)
  );

  // STIMULUS AND CHECKS
  // On each falling edge the idle of the new cycle is checked against the
  // cycles before, and then the inputs of the new cycle are driven. A psum
  // word enters the chain input of a head PE and stays there until a flush or
  // reset, because no PE has a pass to send it on.
  logic [ARRAY_ROWS-1:0] filter_took;
  logic [ARRAY_ROWS-1:0] ifmap_took;
  logic [ARRAY_COLS-1:0] psum_took;
  int                    held;
  int                    quiet;
  logic                  cleared;
  logic                  flush_last;
  logic                  taken;
  logic                  busy;
  int                    busy_checks;
  int                    idle_checks;
  int                    clear_checks;
  int                    clearing_cycles;

  task automatic check_cycle(input int cycle);
    if (cleared) begin
      `BZ_CHECK(idle, $sformatf("cycle %0d: not idle after a flush or reset", cycle))
      clear_checks++;
    end else begin
      if (taken || held != 0) begin
        `BZ_CHECK(!idle, $sformatf("cycle %0d: idle while holding work (%0d psum words)", cycle,
                                   held))
        busy_checks++;
      end
      if (held == 0 && quiet >= QUIET_CYCLES) begin
        `BZ_CHECK(idle, $sformatf("cycle %0d: not idle after %0d quiet cycles", cycle, quiet))
        idle_checks++;
      end
    end
  endtask

  // Every bit of an input word is random.
  logic [$bits(bz_filter_word_t)-1:0] filter_bits;
  logic [ $bits(bz_ifmap_word_t)-1:0] ifmap_bits;
  logic [            LANE_WORD_W-1:0] psum_bits;

  // A valid is held until its word is taken. Across a reset its sender drops
  // it or keeps offering it, at random. A flush clears the senders at the
  // edge that ends its cycle, as in bz_noc, so they offer nothing in the
  // cycle after it.
  task automatic drive_cycle();
    logic drop;

    drop = !rst_n && $urandom_range(1) == 0;
    filter_valid &= ~(filter_took |{ARRAY_ROWS{drop}});
    ifmap_valid &= ~(ifmap_took |{ARRAY_ROWS{drop}});
    psum_valid &= ~(psum_took |{ARRAY_COLS{drop}});

    flush_last = flush;
    if (flush_last) begin
      filter_valid = '0;
      ifmap_valid  = '0;
      psum_valid   = '0;
    end

    if ($urandom_range(19) == 0) begin
      busy = !busy;
    end
    if (busy && !flush_last) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        if ($urandom_range(3) == 0) filter_valid[row] = 1'b1;
        if ($urandom_range(3) == 0) ifmap_valid[row] = 1'b1;
      end
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if ($urandom_range(59) == 0) psum_valid[col] = 1'b1;
      end
    end

    // The row words are data words, shared by the rows, so they change only
    // when no row offers one.
    if (filter_valid == '0) begin
      foreach (filter_bits[i]) filter_bits[i] = 1'($urandom_range(1));
      filter = filter_bits;
      filter.kind = NOC_DATA;
    end
    if (ifmap_valid == '0) begin
      foreach (ifmap_bits[i]) ifmap_bits[i] = 1'($urandom_range(1));
      ifmap = ifmap_bits;
      ifmap.kind = NOC_DATA;
    end
    for (int col = 0; col < ARRAY_COLS; col++) begin
      if (!psum_valid[col]) begin
        foreach (psum_bits[i]) psum_bits[i] = 1'($urandom_range(1));
        psum[col] = psum_bits;
      end
    end

    if (!rst_n) begin
      rst_n = $urandom_range(2) == 0;
    end else begin
      rst_n = $urandom_range(299) != 0;
    end
    flush = rst_n && $urandom_range(49) == 0;
  endtask

  // Readies and idle come from flops, so after the inputs change on the
  // falling edge they show this cycle's transfers. The array applies a flush
  // one cycle after its port, so a word taken in the cycle of the port's
  // flush is work until the next edge.
  task automatic account_cycle();
    logic clearing;

    clearing = !rst_n || flush_last;
    if (flush_last) begin
      clearing_cycles++;
    end
    filter_took = filter_valid & filter_ready;
    ifmap_took = ifmap_valid & ifmap_ready;
    psum_took = psum_valid & psum_ready;
    taken = !clearing && (filter_took != '0 || ifmap_took != '0 || psum_took != '0);
    cleared = clearing;

    if (clearing) begin
      held  = 0;
      quiet = QUIET_CYCLES;
    end else begin
      held += $countones(psum_took);
      quiet = (filter_valid != '0 || ifmap_valid != '0 || psum_valid != '0) ? 0 : quiet + 1;
    end
  endtask

  initial begin
    `BZ_SEED
    errors          = 0;
    held            = 0;
    quiet           = 0;
    cleared         = 1'b1;
    flush_last      = 1'b0;
    taken           = 1'b0;
    busy            = 1'b0;
    busy_checks     = 0;
    idle_checks     = 0;
    clear_checks    = 0;
    clearing_cycles = 0;
    filter_took     = '0;
    ifmap_took      = '0;
    psum_took       = '0;
    rst_n           = 1'b0;
    flush           = 1'b0;
    filter_valid    = '0;
    ifmap_valid     = '0;
    psum_valid      = '0;
    filter          = '0;
    ifmap           = '0;
    psum            = '0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      check_cycle(cycle);
      drive_cycle();
      account_cycle();
      @(negedge clk);
    end

    $display("%0d busy, %0d idle and %0d flush or reset checks, %0d cycles of a row flush",
             busy_checks, idle_checks, clear_checks, clearing_cycles);
    `BZ_CHECK(busy_checks > 500 && idle_checks > 500 && clear_checks > 50 && clearing_cycles > 50,
              "too few cycles of some kind were checked")
    `BZ_FINISH("tb_bz_arr_idle")
  end

endmodule
