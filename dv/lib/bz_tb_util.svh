`ifndef BZ_TB_UTIL_SVH
`define BZ_TB_UTIL_SVH

// Expects an int named errors in the enclosing scope.
`define BZ_CHECK(COND, MSG) \
  if (!(COND)) begin \
    errors++; \
    $display("FAIL at %0t: %s", $time, MSG); \
    if (errors >= 20) begin \
      $display("FAIL too many errors"); \
      $fatal(1); \
    end \
  end

// Seeds $urandom from +seed=N (default 1) so every run is reproducible.
`define BZ_SEED \
  begin \
    int unsigned seed_value; \
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1; \
    $display("seed %0d", seed_value); \
    void'($urandom(seed_value)); \
  end

// Prints the verdict line and ends the run with a matching exit status.
`define BZ_FINISH(NAME) \
  begin \
    if (errors == 0) begin \
      $display("PASS %s", NAME); \
      $finish; \
    end else begin \
      $display("FAIL %s: %0d errors", NAME, errors); \
      $fatal(1); \
    end \
  end

// Ends a run that stops making progress.
`define BZ_WATCHDOG(NAME, CYCLES) \
  initial begin \
    repeat (CYCLES) @(posedge clk); \
    $display("FAIL %s: watchdog after %0d cycles", NAME, CYCLES); \
    $fatal(1); \
  end

`endif
