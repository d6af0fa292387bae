// Compares bz_rr_arb with a reference round-robin model under random requests.
`include "bz_tb_util.svh"

module tb_bz_rr_arb #(
    parameter int N = 5
);

  localparam int IDX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 30000;

  logic                 clk;
  logic                 rst_n;
  logic [        N-1:0] req;
  logic                 accept;
  logic [        N-1:0] grant;
  logic [IDX_WIDTH-1:0] grant_idx;

  bz_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_req      (req),
      .i_accept   (accept),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_rr_arb", CYCLES + 1000)

  // REFERENCE MODEL
  int errors;
  int cycle;
  int next_first;  // first index searched for the next winner
  int winner;
  int waited[N];
  int worst_wait;
  int accepts;
  int resets;
  int request_percent;

  function automatic int reference_winner(input logic [N-1:0] requests, input int first);
    for (int offset = 0; offset < N; offset++) begin
      if (requests[(first+offset)%N]) return (first + offset) % N;
    end
    return -1;
  endfunction

  initial begin
    `BZ_SEED
    errors = 0;
    accepts = 0;
    resets = 0;
    worst_wait = 0;
    next_first = 0;
    request_percent = 50;
    for (int i = 0; i < N; i++) waited[i] = 0;
    rst_n  = 1'b0;
    req    = '0;
    accept = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Inputs settle after the edge, so check the combinational grant before the next one.
      #0.5;
      if (rst_n) begin
        winner = reference_winner(req, next_first);
        `BZ_CHECK(winner < 0 ? grant == '0 : grant == (N'(1) << winner),
                  $sformatf("grant %b for requests %b, expected index %0d", grant, req, winner))
        `BZ_CHECK(winner < 0 || grant_idx == IDX_WIDTH'(winner),
                  $sformatf("grant index %0d, expected %0d", grant_idx, winner))
      end

      @(posedge clk);

      if (rst_n) begin
        if (accept && winner >= 0) begin
          next_first = (winner + 1) % N;
          accepts++;
        end
        for (int i = 0; i < N; i++) begin
          if (!req[i] || (accept && winner == i)) begin
            waited[i] = 0;
          end else if (accept) begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
            `BZ_CHECK(waited[i] < N, $sformatf("requester %0d passed over %0d times", i, waited[i]))
          end
        end
      end else begin
        next_first = 0;
        for (int i = 0; i < N; i++) waited[i] = 0;
      end

      if ($urandom_range(0, 299) == 0) request_percent = $urandom_range(5, 100);

      rst_n <= !(cycle < 4 || $urandom_range(0, 4999) == 0);
      if (!rst_n && cycle >= 4) resets++;

      // A requester keeps its request until it is granted and accepted.
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (accept && winner == i) || !rst_n) begin
          req[i] <= ($urandom_range(1, 100) <= request_percent);
        end
      end
      accept <= 1'b0;
      #0.25;
      accept <= (grant != '0) && ($urandom_range(0, 3) != 0);
    end

    $display("accepts %0d, worst wait %0d grants, resets %0d", accepts, worst_wait, resets);
    `BZ_CHECK(accepts > CYCLES / 4, "too little traffic")
    `BZ_CHECK(N == 1 || worst_wait == N - 1, "worst-case wait never reached")
    `BZ_CHECK(resets > 0, "no reset under traffic")
    `BZ_FINISH("tb_bz_rr_arb")
  end

endmodule
