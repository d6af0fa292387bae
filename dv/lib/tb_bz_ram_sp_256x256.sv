// Random read and write test of bz_ram_sp_256x256 against a reference array.
`include "bz_tb_util.svh"

module tb_bz_ram_sp_256x256;

  localparam int WORDS = 256;
  localparam int BITS = 256;
  localparam int CYCLES = 30000;

  logic            clk;
  logic            ce;
  logic            we;
  logic [     7:0] addr;
  logic [BITS-1:0] wdata;
  logic [BITS-1:0] rdata;

  bz_ram_sp_256x256 u_dut (
      .clk    (clk),
      .i_ce   (ce),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_ram_sp_256x256", CYCLES + 1000)

  // REFERENCE
  logic [BITS-1:0] model[WORDS];
  logic written[WORDS];
  logic [BITS-1:0] expected;
  logic expected_known;  // last access was a read of a written word
  int errors;
  int checks;
  int hold_checks;
  int cycle;
  int write_percent;

  function automatic logic [BITS-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  initial begin
    `BZ_SEED
    errors = 0;
    checks = 0;
    hold_checks = 0;
    expected_known = 1'b0;
    write_percent = 50;
    for (int i = 0; i < WORDS; i++) written[i] = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Apply the access that this edge performed.
      if (ce && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
        expected_known = 1'b0;
      end else if (ce) begin
        expected = model[addr];
        expected_known = written[addr];
      end

      // Read data appears after the edge and holds while the RAM is idle.
      #0.5;
      if (expected_known) begin
        `BZ_CHECK(rdata == expected, $sformatf("read data mismatch at cycle %0d", cycle))
        checks++;
        if (!ce) hold_checks++;
      end

      if ($urandom_range(0, 499) == 0) write_percent = $urandom_range(5, 95);
      ce <= ($urandom_range(0, 3) != 0);
      we <= ($urandom_range(1, 100) <= write_percent);
      addr <= 8'($urandom);
      wdata <= random_word();
    end

    $display("read checks %0d, of which %0d while idle", checks, hold_checks);
    `BZ_CHECK(checks > CYCLES / 10, "too few reads of written words")
    `BZ_CHECK(hold_checks > 0, "read data never checked while idle")
    `BZ_FINISH("tb_bz_ram_sp_256x256")
  end

endmodule
