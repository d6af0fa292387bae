// Event counters of the PE array across resets with no traffic.
`include "bz_tb_util.svh"

module tb_bz_arr_reset
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 2,
    parameter int ARRAY_COLS = 2
);

  localparam int RESETS = 4;
  localparam int IDLE_CYCLES = 40;

  logic                           clk;
  logic                           rst_n;
  logic                           flush;
  logic          [ARRAY_COLS-1:0] out_ready;
  logic          [ARRAY_COLS-1:0] out_valid;
  lane_word_t    [ARRAY_COLS-1:0] unused_out_data;
  logic          [ARRAY_ROWS-1:0] unused_filter_ready;
  logic          [ARRAY_ROWS-1:0] unused_ifmap_ready;
  logic          [ARRAY_COLS-1:0] unused_psum_ready;
  logic                           idle;
  bz_count_inc_t                  count;
  int                             errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_arr_reset", RESETS * (IDLE_CYCLES + 20) + 100)

  bz_arr #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_row_filter_valid('0),
      .o_row_filter_ready(unused_filter_ready),
      .i_row_filter      ('0),
      .i_row_ifmap_valid ('0),
      .o_row_ifmap_ready (unused_ifmap_ready),
      .i_row_ifmap       ('0),
      .i_col_psum_valid  ('0),
      .o_col_psum_ready  (unused_psum_ready),
      .i_col_psum        ('0),
      .o_col_out_valid   (out_valid),
      .i_col_out_ready   (out_ready),
      .o_col_out         (unused_out_data),
      .i_flush           (flush),
      .o_idle            (idle),
      .o_count           (count)
  );

  // OWN EVENT COUNT
  // No word enters the array, so no MAC, RF access, array byte or stall can
  // happen, and every increment must be zero from the first cycle out of reset.
  int out_words;
  int checked;

  task automatic check_cycle(input int cycle);
    `BZ_CHECK(out_valid == '0, $sformatf("cycle %0d: column output without input", cycle))
    `BZ_CHECK(count.array == '0, $sformatf("cycle %0d: ARRAY increment %0d after %0d output words",
                                           cycle, count.array, out_words))
    `BZ_CHECK(count.macs == '0, $sformatf("cycle %0d: MACS increment %0d", cycle, count.macs))
    `BZ_CHECK(count.rf == '0, $sformatf("cycle %0d: RF increment %0d", cycle, count.rf))
    `BZ_CHECK(count.stall_pe == '0, $sformatf("cycle %0d: STALL_PE increment %0d", cycle,
                                              count.stall_pe))
    `BZ_CHECK(count == '0, $sformatf("cycle %0d: counter increments %h", cycle, count))
    `BZ_CHECK(idle, $sformatf("cycle %0d: array not idle", cycle))
    checked++;
  endtask

  initial begin
    `BZ_SEED
    errors    = 0;
    out_words = 0;
    checked   = 0;
    rst_n     = 1'b0;
    flush     = 1'b0;
    out_ready = '0;

    for (int round = 0; round < RESETS; round++) begin
      rst_n = 1'b0;
      repeat (2 + $urandom_range(3)) @(negedge clk);
      rst_n = 1'b1;

      // Outputs are sampled on the falling edge before the inputs change, so
      // the first check sees what the first rising edge out of reset counts.
      for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
        out_words += $countones(out_valid & out_ready);
        check_cycle(cycle);
        out_ready = ARRAY_COLS'($urandom());
        flush     = ($urandom_range(15) == 0);
        @(negedge clk);
      end
    end

    $display("%0d cycles checked over %0d resets", checked, RESETS);
    `BZ_CHECK(checked == RESETS * IDLE_CYCLES, "not every cycle was checked")
    `BZ_FINISH("tb_bz_arr_reset")
  end

endmodule
