// Psum-in and psum-out test of bz_noc against a GLB model and column models.
`include "bz_tb_util.svh"

// Helpers take whole ints and structs and use only some of their bits. The
// models update their own bookkeeping at once inside clocked processes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module tb_bz_noc_psum
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
);

  localparam int RANDOM_GROUPS = 30;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int GLB_WORDS = 1 << GLB_ADDR_W;
  localparam int RATE_WORDS = 64;
  localparam int RATE_PASSES = 3;

  typedef struct {
    bit rd_en;
    bit wr_en;
    bit to_ppu;
    int cols;
    int words;
    int rd_base;
    int wr_base;
  } pass_t;

  logic clk;
  logic rst_n;
  logic flush;
  int   errors;

  // The models check from several processes through this one function.
  function automatic void check(bit condition, string message);
    `BZ_CHECK(condition, message)
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_noc_psum", WATCHDOG_CYCLES)

  // DUT

  logic            [ARRAY_COLS-1:0] head_valid;
  logic            [ARRAY_COLS-1:0] head_ready;
  lane_word_t      [ARRAY_COLS-1:0] head_data;
  logic            [ARRAY_COLS-1:0] tail_valid;
  logic            [ARRAY_COLS-1:0] tail_ready;
  lane_word_t      [ARRAY_COLS-1:0] tail_data;
  logic                             cmd_valid;
  logic                             cmd_ready;
  bz_psum_cmd_t                     cmd;
  logic                             prd_valid;
  logic                             prd_ready;
  bz_glb_req_t                      prd_req;
  logic                             prd_rvalid;
  glb_word_t                        prd_rdata;
  logic                             pwr_valid;
  logic                             pwr_ready;
  bz_glb_req_t                      pwr_req;
  logic                             ppu_valid;
  logic                             ppu_ready;
  bz_psum_word_t                    ppu;
  logic            [ARRAY_COLS-1:0] ppu_hold;
  logic                             noc_idle;

  logic                             unused_filter_ready;
  logic                             unused_ifmap_ready;
  logic            [ARRAY_ROWS-1:0] unused_row_filter_valid;
  bz_filter_word_t                  unused_row_filter;
  logic            [ARRAY_ROWS-1:0] unused_row_ifmap_valid;
  bz_ifmap_word_t                   unused_row_ifmap;

  bz_noc #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_noc (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_valid    (1'b0),
      .o_filter_ready    (unused_filter_ready),
      .i_filter          ('0),
      .i_ifmap_valid     (1'b0),
      .o_ifmap_ready     (unused_ifmap_ready),
      .i_ifmap           ('0),
      .o_row_filter_valid(unused_row_filter_valid),
      .i_row_filter_ready('1),
      .o_row_filter      (unused_row_filter),
      .o_row_ifmap_valid (unused_row_ifmap_valid),
      .i_row_ifmap_ready ('1),
      .o_row_ifmap       (unused_row_ifmap),
      .o_col_psum_valid  (head_valid),
      .i_col_psum_ready  (head_ready),
      .o_col_psum        (head_data),
      .i_col_out_valid   (tail_valid),
      .o_col_out_ready   (tail_ready),
      .i_col_out         (tail_data),
      .i_psum_cmd_valid  (cmd_valid),
      .o_psum_cmd_ready  (cmd_ready),
      .i_psum_cmd        (cmd),
      .o_glb_prd_valid   (prd_valid),
      .i_glb_prd_ready   (prd_ready),
      .o_glb_prd_req     (prd_req),
      .i_glb_prd_rvalid  (prd_rvalid),
      .i_glb_prd_rdata   (prd_rdata),
      .o_glb_pwr_valid   (pwr_valid),
      .i_glb_pwr_ready   (pwr_ready),
      .o_glb_pwr_req     (pwr_req),
      .o_ppu_valid       (ppu_valid),
      .i_ppu_ready       (ppu_ready),
      .o_ppu             (ppu),
      .i_ppu_hold        (ppu_hold),
      .i_flush           (flush),
      .o_idle            (noc_idle)
  );

  // EXPECTED VALUES

  // Every pass adds a random contribution to each chain word, so a word read
  // from a stale buffer or delivered twice breaks the sums below.
  pass_t      passes       [         $];
  lane_word_t contribution [longint];
  lane_word_t expected_in  [longint];
  glb_word_t  expected_wr  [longint]    [$];
  glb_word_t  expected_ppu [ARRAY_COLS] [$];
  logic       expected_pair[ARRAY_COLS] [$];

  function automatic longint key(int pass_index, int col, int word);
    return (longint'(pass_index) << 32) | (longint'(col) << 20) | longint'(word);
  endfunction

  function automatic lane_word_t random_lane_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Queues one vertical pass group of the same columns and chain length.
  function automatic void add_group(int vertical, int cols, int words, int final_dest);
    int         buffer_base[         2];
    int         pairs;
    lane_word_t sum        [ARRAY_COLS] [$];
    pairs = (words + 1) / 2;
    buffer_base[0] = $urandom_range(0, GLB_WORDS / 2 - 1 - ARRAY_COLS * 64);
    buffer_base[1] = $urandom_range(GLB_WORDS / 2, GLB_WORDS - 1 - ARRAY_COLS * 64);
    for (int col = 0; col < ARRAY_COLS; col++) begin
      for (int word = 0; word < words; word++) sum[col].push_back('0);
    end

    for (int step = 0; step < vertical; step++) begin
      pass_t pass;
      int    index;
      bit    last;
      index        = passes.size();
      last         = step == vertical - 1;
      pass.rd_en   = step != 0;
      pass.rd_base = buffer_base[(step+1)%2];
      pass.wr_base = buffer_base[step%2];
      pass.cols    = cols;
      pass.words   = words;
      pass.to_ppu  = last && final_dest == 0;
      pass.wr_en   = !last || final_dest == 1 || (final_dest == 0 && $urandom_range(1) == 0);
      if (last && final_dest == 2) pass.wr_en = 0;
      passes.push_back(pass);

      for (int col = 0; col < cols; col++) begin
        for (int word = 0; word < words; word++) begin
          lane_word_t part;
          part = random_lane_word();
          contribution[key(index, col, word)] = part;
          if (pass.rd_en) expected_in[key(index, col, word)] = sum[col][word];
          sum[col][word] = (pass.rd_en ? sum[col][word] : '0) + part;
        end
        for (int pair = 0; pair < pairs; pair++) begin
          glb_word_t data;
          bit        full;
          full = 2 * pair + 1 < words;
          data = {full ? sum[col][2*pair+1] : lane_word_t'(0), sum[col][2*pair]};
          if (pass.to_ppu) begin
            expected_ppu[col].push_back(data);
            expected_pair[col].push_back(full);
          end else if (pass.wr_en) begin
            expected_wr[longint'(int'(pass.wr_base+pair*cols+col))].push_back(data);
          end
        end
      end
    end
  endfunction

  function automatic void clear_expected();
    expected_wr.delete();
    for (int col = 0; col < ARRAY_COLS; col++) begin
      expected_ppu[col].delete();
      expected_pair[col].delete();
    end
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    foreach (expected_wr[address]) total += expected_wr[address].size();
    for (int col = 0; col < ARRAY_COLS; col++) total += expected_ppu[col].size();
    return total;
  endfunction

  // COMMAND DRIVER

  int cmd_next;
  int cmd_percent;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cmd_valid <= 1'b0;
      cmd_next = passes.size();
    end else begin
      if (cmd_valid && cmd_ready) cmd_valid <= 1'b0;
      if ((!cmd_valid || cmd_ready) && cmd_next < passes.size() && $urandom_range(
              99
          ) < cmd_percent) begin
        cmd.rd_en   <= passes[cmd_next].rd_en;
        cmd.rd_base <= GLB_ADDR_W'(passes[cmd_next].rd_base);
        cmd.wr_en   <= passes[cmd_next].wr_en;
        cmd.wr_base <= GLB_ADDR_W'(passes[cmd_next].wr_base);
        cmd.to_ppu  <= passes[cmd_next].to_ppu;
        cmd.cols    <= COL_CNT_W'(passes[cmd_next].cols);
        cmd.words   <= (IMG_W + P4_W)'(passes[cmd_next].words);
        cmd_valid   <= 1'b1;
        cmd_next++;
      end
    end
  end

  // PPU HOLD
  // Each column's hold toggles at random. A held column may still deliver
  // the two words already in the output slice, and no more until the hold
  // drops.
  int hold_percent;
  int held_words[ARRAY_COLS];
  int held_pending;  // column cycles held with three or more PPU words due

  function automatic void check_hold(int col);
    if (!ppu_hold[col]) held_words[col] = 0;
    else if (expected_ppu[col].size() > 2) held_pending++;
    if (ppu_valid && ppu_ready && int'(ppu.col) == col && ppu_hold[col] && rst_n && !flush) begin
      held_words[col]++;
      check(held_words[col] <= 2, $sformatf(
            "PPU column %0d delivered %0d words while held", col, held_words[col]));
    end
  endfunction

  always @(posedge clk) begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      check_hold(col);
      if (hold_percent == 0) ppu_hold[col] <= 1'b0;
      else if ($urandom_range(99) < hold_percent) ppu_hold[col] <= !ppu_hold[col];
    end
  end

  // GLB MODEL

  // Reads see the memory before a write of the same cycle.
  glb_word_t memory[GLB_WORDS];
  logic [GLB_RD_LATENCY-1:0] return_valid;
  glb_word_t return_data[GLB_RD_LATENCY];
  int read_percent;
  int write_percent;
  int ppu_percent;
  longint read_pairs;
  longint out_pairs;
  longint cycle;
  int phase;
  int seen_phase;
  longint phase_reads;
  longint phase_outs;
  longint read_first;
  longint read_last;
  longint out_first;
  longint out_last;

  assign prd_rvalid = return_valid[GLB_RD_LATENCY-1];
  assign prd_rdata  = return_data[GLB_RD_LATENCY-1];

  always @(posedge clk) begin
    cycle++;
    if (phase != seen_phase) begin
      seen_phase  = phase;
      phase_reads = 0;
      phase_outs  = 0;
    end
    if (prd_valid && prd_ready) begin
      if (phase_reads == 0) read_first = cycle;
      read_last = cycle;
      phase_reads++;
    end
    if ((pwr_valid && pwr_ready) || (ppu_valid && ppu_ready)) begin
      if (phase_outs == 0) out_first = cycle;
      out_last = cycle;
      phase_outs++;
    end

    prd_ready <= $urandom_range(99) < read_percent;
    pwr_ready <= $urandom_range(99) < write_percent;
    ppu_ready <= $urandom_range(99) < ppu_percent;
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= {return_valid[GLB_RD_LATENCY-2:0], prd_valid && prd_ready};
    end
    return_data[0] <= memory[prd_req.addr];
    for (int stage = 1; stage < GLB_RD_LATENCY; stage++) begin
      return_data[stage] <= return_data[stage-1];
    end

    if (rst_n && !flush) begin
      if (prd_valid && prd_ready) begin
        read_pairs++;
        check(!prd_req.we, "write on the psum read port");
      end
      if (pwr_valid && pwr_ready) begin
        longint address;
        address = longint'(pwr_req.addr);
        out_pairs++;
        memory[pwr_req.addr] <= pwr_req.wdata;
        check(pwr_req.we, "read on the psum write port");
        if (!expected_wr.exists(address)) begin
          check(0, $sformatf("unexpected psum write to %0d", address));
        end else begin
          check(
              pwr_req.wdata == expected_wr[address][0], $sformatf(
              "psum write to %0d: %h, expected %h", address, pwr_req.wdata, expected_wr[address][0]
              ));
          void'(expected_wr[address].pop_front());
          if (expected_wr[address].size() == 0) expected_wr.delete(address);
        end
      end
      if (ppu_valid && ppu_ready) begin
        int col;
        col = int'(ppu.col);
        out_pairs++;
        if (col >= ARRAY_COLS || expected_ppu[col].size() == 0) begin
          check(0, $sformatf("unexpected PPU word for column %0d", col));
        end else begin
          check(ppu.data == expected_ppu[col][0] && ppu.pair == expected_pair[col][0], $sformatf(
                "PPU column %0d: %h pair %0d, expected %h pair %0d",
                col,
                ppu.data,
                ppu.pair,
                expected_ppu[col][0],
                expected_pair[col][0]
                ));
          void'(expected_ppu[col].pop_front());
          void'(expected_pair[col].pop_front());
        end
      end
    end
  end

  // COLUMN MODELS

  // Each column runs the passes in order. A pass that reads adds its own
  // contribution to the word from psum-in, otherwise it starts from zero.
  lane_word_t head_queue   [ARRAY_COLS] [$];
  int         model_pass   [ARRAY_COLS];
  int         model_word   [ARRAY_COLS];
  int         head_percent;
  int         tail_percent;

  always @(posedge clk) begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      head_ready[col] <= $urandom_range(99) < head_percent;
    end

    if (!rst_n || flush) begin
      tail_valid <= '0;
      for (int col = 0; col < ARRAY_COLS; col++) begin
        head_queue[col].delete();
        model_pass[col] = passes.size();
        model_word[col] = 0;
      end
    end else begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (head_valid[col] && head_ready[col]) head_queue[col].push_back(head_data[col]);
        if (tail_valid[col] && tail_ready[col]) tail_valid[col] <= 1'b0;

        // Passes without this column produce nothing in it.
        while (model_pass[col] < passes.size()
               && (col >= passes[model_pass[col]].cols
                   || model_word[col] == passes[model_pass[col]].words)) begin
          model_pass[col]++;
          model_word[col] = 0;
        end

        if ((!tail_valid[col] || tail_ready[col]) && model_pass[col] < passes.size()
            && $urandom_range(
                99
            ) < tail_percent) begin
          pass_t      pass;
          lane_word_t start;
          longint     index;
          bit         ready;
          pass  = passes[model_pass[col]];
          index = key(model_pass[col], col, model_word[col]);
          ready = !pass.rd_en || head_queue[col].size() != 0;
          if (ready) begin
            start = '0;
            if (pass.rd_en) begin
              start = head_queue[col].pop_front();
              check(start == expected_in[index], $sformatf(
                    "column %0d pass %0d word %0d: psum-in %h, expected %h",
                    col,
                    model_pass[col],
                    model_word[col],
                    start,
                    expected_in[index]
                    ));
            end
            tail_data[col]  <= start + contribution[index];
            tail_valid[col] <= 1'b1;
            model_word[col]++;
          end
        end
      end
    end
  end

  // SEQUENCE

  task automatic wait_drained(string what);
    int waited;
    waited = 0;
    while ((cmd_next < passes.size() || cmd_valid || outstanding() != 0 || !noc_idle)
           && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    `BZ_CHECK(outstanding() == 0, $sformatf("%s: %0d pairs missing", what, outstanding()))
    `BZ_CHECK(noc_idle, $sformatf("%s: bz_noc not idle", what))
    for (int col = 0; col < ARRAY_COLS; col++) begin
      `BZ_CHECK(head_queue[col].size() == 0, $sformatf(
                "%s: column %0d got %0d psum-in words too many", what, col, head_queue[col].size()))
    end
  endtask

  task automatic restart();
    clear_expected();
  endtask

  task automatic random_group();
    add_group($urandom_range(1, 4), $urandom_range(1, ARRAY_COLS), $urandom_range(1, 12),
              $urandom_range(9) == 0 ? 2 : $urandom_range(1) == 0 ? 0 : 1);
  endtask

  task automatic set_rates(int percent_low);
    cmd_percent   = $urandom_range(percent_low, 100);
    read_percent  = $urandom_range(percent_low, 100);
    write_percent = $urandom_range(percent_low, 100);
    ppu_percent   = $urandom_range(percent_low, 100);
    head_percent  = $urandom_range(percent_low, 100);
    tail_percent  = $urandom_range(percent_low, 100);
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    cycle = 0;
    phase = 0;
    seen_phase = 0;
    phase_reads = 0;
    phase_outs = 0;
    read_pairs = 0;
    out_pairs = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    cmd_valid = 1'b0;
    hold_percent = 0;
    held_pending = 0;
    ppu_hold = '0;
    cmd = '0;
    restart();
    set_rates(100);
    for (int word = 0; word < GLB_WORDS; word++) begin
      memory[word] = {random_lane_word(), random_lane_word()};
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // RANDOM GROUPS UNDER BACKPRESSURE AND PPU HOLDS
    hold_percent = 5;
    for (int group = 0; group < RANDOM_GROUPS; group++) begin
      set_rates(20);
      random_group();
      if (group % 3 == 2) begin
        wait_drained($sformatf("groups to %0d", group));
        restart();
      end
    end
    wait_drained("random groups");
    restart();
    hold_percent = 0;
    $display(
        "random groups: %0d reads and %0d output pairs, %0d held column cycles with PPU words due",
        read_pairs, out_pairs, held_pending);
    `BZ_CHECK(held_pending > 0, "no column held while PPU words were due")

    // FLUSH AND RESET IN MID-TRAFFIC
    // Reads issued before a flush still return from the GLB and must be
    // dropped. A reset clears the GLB model's return pipe as well.
    for (int trial = 0; trial < 6; trial++) begin
      bit use_reset;
      use_reset = trial % 2 == 1;
      set_rates(40);
      random_group();
      random_group();
      repeat ($urandom_range(5, 80)) @(posedge clk);
      @(posedge clk);
      if (use_reset) rst_n <= 1'b0;
      else flush <= 1'b1;
      repeat (use_reset ? 3 : 1) @(posedge clk);
      rst_n <= 1'b1;
      flush <= 1'b0;
      restart();
      @(posedge clk);
      `BZ_CHECK(noc_idle, $sformatf("bz_noc not idle after a %s", use_reset ? "reset" : "flush"))
      random_group();
      wait_drained($sformatf("group after interruption %0d", trial));
      restart();
    end

    // THROUGHPUT
    begin
      real read_rate;
      real out_rate;
      set_rates(100);
      repeat (4) @(posedge clk);
      phase++;
      @(posedge clk);
      add_group(RATE_PASSES, ARRAY_COLS, RATE_WORDS, 0);
      wait_drained("throughput");
      read_rate = 2.0 * real'(phase_reads) / real'(read_last - read_first + 1);
      out_rate  = 2.0 * real'(phase_outs) / real'(out_last - out_first + 1);
      $display("psum-in: %0d pairs in %0d cycles, %.2f words per cycle", phase_reads,
               read_last - read_first + 1, read_rate);
      $display("psum-out: %0d pairs in %0d cycles, %.2f words per cycle", phase_outs,
               out_last - out_first + 1, out_rate);
      if (ARRAY_COLS >= 4) begin
        `BZ_CHECK(out_rate >= 1.8, $sformatf("psum-out rate %.2f below two words per cycle",
                                             out_rate))
        `BZ_CHECK(read_rate >= 1.8, $sformatf("psum-in rate %.2f below two words per cycle",
                                              read_rate))
      end
    end

    `BZ_FINISH("tb_bz_noc_psum")
  end

endmodule
