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
  logic                          flush;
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
      .i_flush    (flush),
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
    int        issued;
    glb_word_t data;
    logic      known;
  } expect_t;

  localparam int DRAIN_CYCLE = 12000;
  localparam int DRAIN_LENGTH = 60;
  localparam int LATENCY_BOUND = 48;
  localparam int STREAM_CYCLE = 30000;
  localparam int STREAM_LENGTH = 400;
  localparam int STREAM_WARMUP = 48;
  localparam int STREAM_PORTS = GLB_BANKS < GLB_PORTS ? GLB_BANKS : GLB_PORTS;

  glb_word_t memory                                                                 [    WORDS];
  logic      written                                                                [    WORDS];
  int        last_write_cycle                                                       [    WORDS];
  int        last_write_port                                                        [    WORDS];
  expect_t   pending                                                                [GLB_PORTS] [$];
  int        blocked                                                                [GLB_PORTS];

  int        errors;
  int        cycle;
  int        reads_checked;
  int        close_reads;  // read of a word another port wrote a few cycles earlier
  int        writes_done;
  int        worst_latency;
  int        worst_blocked;
  int        hot_bank                                                               [        2];
  int        load_percent;
  int        handshakes;
  int        counted;
  int        stall_total;
  int        first_cycle_accepts;
  int        drains_checked;
  int        stream_accepts                                                         [GLB_PORTS];
  logic      quiet;
  logic      stream;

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

  // Only the three writer ports write. While streaming, each of the first
  // ports requests every cycle in a bank of its own.
  task automatic new_request(input int p);
    req_valid[p] = !quiet && ($urandom_range(1, 100) <= load_percent);
    req[p].we    = GLB_WRITE_PORTS[p] && ($urandom_range(0, 1) == 0);
    req[p].addr  = random_addr();
    req[p].wdata = req[p].we ? random_word() : '0;
    if (stream) begin
      req_valid[p] = p < STREAM_PORTS;
      req[p].addr  = glb_addr_t'(p * GLB_BANK_WORDS + $urandom_range(0, 15));
    end
  endtask

  // STIMULUS AND CHECKS
  // Inputs change on the falling edge and are sampled just after, so the
  // sampled ready is the one seen at the next rising edge. Accesses to one
  // word are performed in handshake order, except those with handshakes in
  // the same cycle, whose order is free.
  initial begin
    logic [GLB_PORTS-1:0] accepted;
    logic                 in_reset;

    `BZ_SEED
    errors = 0;
    reads_checked = 0;
    close_reads = 0;
    writes_done = 0;
    worst_latency = 0;
    worst_blocked = 0;
    handshakes = 0;
    counted = 0;
    stall_total = 0;
    first_cycle_accepts = 0;
    drains_checked = 0;
    quiet = 1'b0;
    stream = 1'b0;
    flush = 1'b0;
    load_percent = 70;
    hot_bank[0] = 0;
    hot_bank[1] = GLB_BANKS - 1;
    foreach (written[i]) begin
      written[i] = 1'b0;
      last_write_cycle[i] = -100;
      last_write_port[i] = -1;
    end
    foreach (blocked[p]) blocked[p] = 0;
    foreach (stream_accepts[p]) stream_accepts[p] = 0;
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    accepted = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset at the start and once under traffic
      in_reset = cycle < 4 || (cycle >= RESET_CYCLE && cycle < RESET_CYCLE + 3);
      rst_n = !in_reset;

      // Two quiet spells, after which every handshake has been counted
      quiet = (cycle >= DRAIN_CYCLE && cycle < DRAIN_CYCLE + DRAIN_LENGTH) ||
          cycle >= CYCLES - DRAIN_LENGTH;
      stream = cycle >= STREAM_CYCLE && cycle < STREAM_CYCLE + STREAM_LENGTH;

      // Requests withdrawn in a quiet spell are covered by a flush
      flush = quiet;

      if ($urandom_range(0, 499) == 0) begin
        hot_bank[0]  = $urandom_range(0, GLB_BANKS - 1);
        hot_bank[1]  = $urandom_range(0, GLB_BANKS - 1);
        load_percent = $urandom_range(20, 100);
      end

      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n || accepted[p] || !req_valid[p] || quiet) new_request(p);
      end
      #0.1;

      // Read returns, in request order per port
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n) begin
          pending[p].delete();
        end else if (rvalid[p]) begin
          `BZ_CHECK(pending[p].size() > 0, $sformatf("port %0d: read data with no read pending", p))
          if (pending[p].size() > 0) begin
            expect_t head;
            int latency;
            head = pending[p].pop_front();
            latency = cycle - head.issued;
            if (latency > worst_latency) worst_latency = latency;
            `BZ_CHECK(latency > GLB_RD_LATENCY,
                      $sformatf("port %0d: read data %0d cycles after the handshake", p, latency))
            if (head.known) begin
              reads_checked++;
              `BZ_CHECK(rdata[p] == head.data, $sformatf("port %0d: read data mismatch", p))
            end
          end
        end
        if (rst_n && pending[p].size() > 0) begin
          `BZ_CHECK(cycle - pending[p][0].issued <= LATENCY_BOUND,
                    $sformatf("port %0d: read pending for %0d cycles", p,
                              cycle - pending[p][0].issued))
        end
      end

      // Counters report the previous cycle
      if (rst_n && cycle > 0) begin
        counted += int'(count.glb) / 32;
        stall_total += int'(count.stall_glb);
        `BZ_CHECK(int'(count.glb) % 32 == 0 && int'(count.glb) <= 32 * GLB_BANKS,
                  $sformatf("glb count %0d", count.glb))
        `BZ_CHECK(int'(count.stall_glb) <= GLB_PORTS, $sformatf("stall count %0d", count.stall_glb))
      end
      if (cycle == DRAIN_CYCLE + DRAIN_LENGTH - 1 || cycle == CYCLES - 1) begin
        `BZ_CHECK(counted == handshakes, $sformatf("%0d accesses counted for %0d handshakes",
                                                   counted, handshakes))
        drains_checked++;
      end

      // Handshakes of the coming edge
      accepted = '0;
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (!rst_n) begin
          `BZ_CHECK(!req_ready[p], $sformatf("port %0d ready during reset", p))
          blocked[p] = 0;
          continue;
        end
        if (req_valid[p] && req_ready[p]) begin
          accepted[p] = 1'b1;
          blocked[p]  = 0;
          if (cycle == RESET_CYCLE + 3) first_cycle_accepts++;
          if (stream && cycle >= STREAM_CYCLE + STREAM_WARMUP) stream_accepts[p]++;
        end else if (req_valid[p]) begin
          blocked[p]++;
          if (blocked[p] > worst_blocked) worst_blocked = blocked[p];
          `BZ_CHECK(blocked[p] <= LATENCY_BOUND, $sformatf("port %0d refused %0d cycles", p,
                                                           blocked[p]))
        end
      end

      // Reads see the memory before this cycle's writes, and a word touched
      // by two ports in this cycle is unknown to them
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (accepted[p] && !req[p].we) begin
          int   addr;
          logic clash;
          addr  = int'(req[p].addr);
          clash = 1'b0;
          for (int q = 0; q < GLB_PORTS; q++) begin
            if (q != p && accepted[q] && req[q].we && int'(req[q].addr) == addr) clash = 1'b1;
          end
          if (written[addr] && !clash && last_write_port[addr] != p &&
              cycle - last_write_cycle[addr] <= 4) begin
            close_reads++;
          end
          pending[p].push_back('{cycle, memory[addr], written[addr] && !clash});
          handshakes++;
        end
      end
      for (int p = 0; p < GLB_PORTS; p++) begin
        if (accepted[p] && req[p].we) begin
          int   addr;
          logic clash;
          addr  = int'(req[p].addr);
          clash = 1'b0;
          for (int q = 0; q < GLB_PORTS; q++) begin
            if (q != p && accepted[q] && req[q].we && int'(req[q].addr) == addr) clash = 1'b1;
          end
          memory[addr] = req[p].wdata;
          written[addr] = !clash;
          last_write_cycle[addr] = cycle;
          last_write_port[addr] = p;
          writes_done++;
          handshakes++;
        end
      end

      // Accesses lost to the reset under traffic were never granted, so a
      // word written shortly before it is unknown afterwards
      if (!rst_n) begin
        handshakes = 0;
        counted = 0;
        foreach (written[i]) begin
          if (cycle - last_write_cycle[i] <= LATENCY_BOUND) written[i] = 1'b0;
        end
      end
    end

    $display("reads checked %0d (%0d soon after another port's write), writes %0d", reads_checked,
             close_reads, writes_done);
    $display("worst read latency %0d cycles, longest refusal %0d cycles, %0d stalled heads",
             worst_latency, worst_blocked, stall_total);
    `BZ_CHECK(reads_checked > CYCLES / 2, "too few reads checked")
    `BZ_CHECK(close_reads > 1000, "too few reads right behind another port's write")
    `BZ_CHECK(worst_blocked > 0 && stall_total > 0, "no port was ever held back")
    `BZ_CHECK(first_cycle_accepts > 0, "no access in the first cycle after reset")
    `BZ_CHECK(drains_checked == 2, "access count not checked")
    for (int p = 0; p < STREAM_PORTS; p++) begin
      `BZ_CHECK(stream_accepts[p] == STREAM_LENGTH - STREAM_WARMUP, $sformatf(
                "port %0d: %0d requests taken in %0d streaming cycles",
                p,
                stream_accepts[p],
                STREAM_LENGTH - STREAM_WARMUP
                ))
    end
    $display("streaming: %0d ports, one request per cycle each checked over %0d cycles",
             STREAM_PORTS, STREAM_LENGTH - STREAM_WARMUP);
    `BZ_FINISH("tb_bz_glb")
  end

endmodule
