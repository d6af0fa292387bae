// Drives all eight GLB ports at random against a reference memory.
`include "bz_tb_util.svh"

module tb_bz_glb
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int GLB_BANKS = 32
);

  localparam int WORDS = GLB_BANKS * GLB_BANK_WORDS;
  localparam int CYCLES = 40000;
  localparam int RESET_CYCLE = 21000;

  logic                          clk;
  logic                          rst_n;
  logic          [GLB_PORTS-1:0] req_valid;
  logic          [GLB_PORTS-1:0] req_ready;
  bz_glb_req_t   [GLB_PORTS-1:0] req;
  logic          [GLB_PORTS-1:0] rvalid;
  glb_word_t     [GLB_PORTS-1:0] rdata;
  bz_count_inc_t                 count;
  logic                          unused_count_bits;

  bz_glb #(
      .GLB_BANKS(GLB_BANKS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req      (req),
      .o_rvalid   (rvalid),
      .o_rdata    (rdata),
      .o_count    (count)
  );

  assign unused_count_bits = ^count;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_glb", CYCLES + 1000)

  // REFERENCE STATE
  typedef struct {
    int        due;
    glb_word_t data;
    logic      known;
  } expect_t;

  glb_word_t memory             [    WORDS];
  logic      written            [    WORDS];
  expect_t   pending            [GLB_PORTS] [$];
  int        waited             [GLB_PORTS];

  int        errors;
  int        cycle;
  int        reads_checked;
  int        writes_done;
  int        worst_wait;
  int        hot_bank           [        2];
  int        load_percent;
  int        grants_prev;
  int        stalls_prev;
  int        first_cycle_grants;
  logic      counts_valid;

  function automatic glb_word_t random_word();
    glb_word_t word;
    for (int i = 0; i < GLB_WORD_W / 32; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  function automatic glb_addr_t random_addr();
    int bank;
    int choice = $urandom_range(0, 99);
    if (choice < 60) bank = hot_bank[0];
    else if (choice < 85) bank = hot_bank[1];
    else bank = $urandom_range(0, GLB_BANKS - 1);
    return glb_addr_t'(bank * GLB_BANK_WORDS + $urandom_range(0, 15));
  endfunction

  task automatic new_request(input int p);
    req_valid[p] = ($urandom_range(1, 100) <= load_percent);
    req[p].we    = $urandom_range(0, 2) == 0;
    req[p].addr  = random_addr();
    req[p].wdata = random_word();
  endtask

  // STIMULUS AND CHECKS
  // Inputs change on the falling edge and are sampled just after, so the
  // sampled ready is the one seen at the next rising edge.
  initial begin
    logic [GLB_PORTS-1:0] accepted;
    logic [GLB_BANKS-1:0] bank_used;
    int grants;
    int stalls;
    int bank;

    `BZ_SEED
    errors = 0;
    reads_checked = 0;
    writes_done = 0;
    worst_wait = 0;
    first_cycle_grants = 0;
    counts_valid = 1'b0;
    load_percent = 70;
    hot_bank[0] = 0;
    hot_bank[1] = GLB_BANKS - 1;
    foreach (written[i]) written[i] = 1'b0;
    foreach (waited[p]) waited[p] = 0;
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    accepted = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset at the start and once under traffic
      rst_n = !(cycle < 4 || (cycle >= RESET_CYCLE && cycle < RESET_CYCLE + 3));

      if ($urandom_range(0, 499) == 0) begin
        hot_bank[0]  = $urandom_range(0, GLB_BANKS - 1);
        hot_bank[1]  = $urandom_range(0, GLB_BANKS - 1);
        load_percent = $urandom_range(20, 100);
      end

      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n || accepted[p] || !req_valid[p]) new_request(p);
      end
      #0.1;

      // Read returns
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n) begin
          pending[p].delete();
        end else if (pending[p].size() > 0 && pending[p][0].due == cycle) begin
          expect_t head;
          head = pending[p].pop_front();
          `BZ_CHECK(rvalid[p], $sformatf("port %0d: no read data at the fixed latency", p))
          if (rvalid[p] && head.known) begin
            reads_checked++;
            `BZ_CHECK(rdata[p] == head.data, $sformatf("port %0d: read data mismatch", p))
          end
        end else if (cycle > 5 && !(cycle >= RESET_CYCLE && cycle <= RESET_CYCLE + 3)) begin
          `BZ_CHECK(!rvalid[p], $sformatf("port %0d: unexpected read data", p))
        end
      end

      // Counters report the previous cycle
      if (counts_valid && rst_n) begin
        `BZ_CHECK(int'(count.glb) == 32 * grants_prev, $sformatf("glb count %0d, expected %0d",
                                                                 count.glb, 32 * grants_prev))
        `BZ_CHECK(int'(count.stall_glb) == stalls_prev, $sformatf("stall count %0d, expected %0d",
                                                                  count.stall_glb, stalls_prev))
      end

      // Handshakes of the coming edge
      accepted = '0;
      bank_used = '0;
      grants = 0;
      stalls = 0;
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n) begin
          `BZ_CHECK(!req_ready[p], $sformatf("port %0d ready during reset", p))
          waited[p] = 0;
          continue;
        end
        `BZ_CHECK(!req_ready[p] || req_valid[p], $sformatf("port %0d ready without a request", p))
        if (req_valid[p] && req_ready[p]) begin
          bank = int'(req[p].addr) / GLB_BANK_WORDS;
          `BZ_CHECK(!bank_used[bank], $sformatf("bank %0d granted twice in one cycle", bank))
          bank_used[bank] = 1'b1;
          accepted[p] = 1'b1;
          grants++;
          waited[p] = 0;
          if (cycle == 4) first_cycle_grants++;
          if (req[p].we) begin
            memory[int'(req[p].addr)]  = req[p].wdata;
            written[int'(req[p].addr)] = 1'b1;
            writes_done++;
          end else begin
            pending[p].push_back('{cycle + GLB_RD_LATENCY, memory[int'(req[p].addr)],
                                 written[int'(req[p].addr)]});
          end
        end else if (req_valid[p]) begin
          stalls++;
          waited[p]++;
          if (waited[p] > worst_wait) worst_wait = waited[p];
          `BZ_CHECK(waited[p] < GLB_PORTS, $sformatf("port %0d waited %0d cycles", p, waited[p]))
        end
      end
      grants_prev  = grants;
      stalls_prev  = stalls;
      counts_valid = rst_n;
    end

    $display("reads checked %0d, writes %0d, worst wait %0d cycles", reads_checked, writes_done,
             worst_wait);
    `BZ_CHECK(reads_checked > CYCLES / 2, "too few reads checked")
    `BZ_CHECK(worst_wait == GLB_PORTS - 1, "the worst-case wait was never reached")
    `BZ_CHECK(first_cycle_grants > 0, "no access in the first cycle after reset")
    `BZ_FINISH("tb_bz_glb")
  end

endmodule
