// Random read and write test of bz_ram_rf_64x64 against a reference array.
`include "bz_tb_util.svh"

module tb_bz_ram_rf_64x64 #(
    parameter bit WRITE_MASK = 1'b0
);

  localparam int WORDS = 64;
  localparam int BITS = 64;
  localparam int CYCLES = 30000;

  logic            clk;
  logic            wen;
  logic [     5:0] waddr;
  logic [BITS-1:0] wdata;
  logic [BITS-1:0] wmask;
  logic            ren;
  logic [     5:0] raddr;
  logic [BITS-1:0] rdata;

  bz_ram_rf_64x64 #(
      .WRITE_MASK(WRITE_MASK)
  ) u_dut (
      .clk    (clk),
      .i_wen  (wen),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_ren  (ren),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_ram_rf_64x64", CYCLES + 1000)

  // REFERENCE
  logic [BITS-1:0] model[WORDS];
  logic [BITS-1:0] written[WORDS];  // bits written at least once
  logic [BITS-1:0] applied;
  logic [BITS-1:0] expected;
  logic check_now;
  int errors;
  int checks;
  int both_cycles;
  int partial_writes;
  int mask_kind;
  int cycle;

  initial begin
    `BZ_SEED
    errors = 0;
    checks = 0;
    both_cycles = 0;
    partial_writes = 0;
    for (int i = 0; i < WORDS; i++) written[i] = '0;
    wen   = 1'b0;
    ren   = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // A read sees the contents before a write to another word in the same cycle.
      // Bits never written are not compared.
      check_now = ren && written[raddr] != '0;
      expected  = model[raddr];
      if (ren && wen) both_cycles++;
      if (wen) begin
        applied        = WRITE_MASK ? wmask : '1;
        model[waddr]   = (model[waddr] & ~applied) | (wdata & applied);
        written[waddr] = written[waddr] | applied;
        if (applied != '1) partial_writes++;
      end

      #0.5;
      if (check_now) begin
        `BZ_CHECK((rdata & written[raddr]) == (expected & written[raddr]),
                  $sformatf("read data mismatch at cycle %0d", cycle))
        checks++;
      end

      wen   <= ($urandom_range(0, 1) != 0);
      ren   <= ($urandom_range(0, 2) != 0);
      waddr <= 6'($urandom);
      raddr <= 6'($urandom);
      wdata <= {$urandom, $urandom};
      // Whole words, single bytes and random bits
      mask_kind = $urandom_range(0, 2);
      case (mask_kind)
        0: wmask <= '1;
        1: wmask <= BITS'(8'hff) << (8 * $urandom_range(0, BITS / 8 - 1));
        default: wmask <= {$urandom, $urandom};
      endcase
      #0.1;
      // Same-word read and write is illegal at the wrapper, so move the read.
      if (wen && ren && raddr == waddr) raddr <= raddr + 1'b1;
    end

    $display("read checks %0d, read-and-write cycles %0d", checks, both_cycles);
    `BZ_CHECK(checks > CYCLES / 10, "too few reads of written words")
    `BZ_CHECK(both_cycles > CYCLES / 10, "too few cycles with both ports active")
    if (WRITE_MASK) begin
      `BZ_CHECK(partial_writes > CYCLES / 10, "too few masked writes")
    end
    `BZ_FINISH("tb_bz_ram_rf_64x64")
  end

endmodule
