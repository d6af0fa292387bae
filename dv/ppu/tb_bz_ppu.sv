// Unit testbench of bz_ppu against a 64-bit model of the requantization.
`include "bz_tb_util.svh"

module tb_bz_ppu #(
    parameter int ARRAY_COLS = 16
);

  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;

  localparam int PPU_LANES = 8;
  localparam int GLB_WORDS = 1 << GLB_ADDR_W;
  localparam int PARAM_BASE = 6144;
  localparam int PARAM_AREA = 64;
  localparam int PARAM_AREAS = 4;
  localparam int OUT_AREA = 1024;
  localparam int RANDOM_COMMANDS = 150;
  localparam int FLUSH_COMMANDS = 20;
  localparam int RATE_COMMANDS = 6;
  localparam int MAX_READY_LOW = 8;

  logic          clk;
  logic          rst_n;

  // DUT
  logic          cmd_valid;
  logic          cmd_ready;
  bz_ppu_cmd_t   cmd;
  logic          done;
  logic          psum_valid;
  logic          psum_ready;
  bz_psum_word_t psum;
  logic          glb_rd_valid;
  logic          glb_rd_ready;
  bz_glb_req_t   glb_rd_req;
  logic          glb_rd_rvalid;
  glb_word_t     glb_rd_rdata;
  logic          glb_wr_valid;
  logic          glb_wr_ready;
  bz_glb_req_t   glb_wr_req;
  logic          flush;
  logic          idle;

  bz_ppu #(
      .PPU_LANES (PPU_LANES),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd          (cmd),
      .o_done         (done),
      .i_psum_valid   (psum_valid),
      .o_psum_ready   (psum_ready),
      .i_psum         (psum),
      .o_glb_rd_valid (glb_rd_valid),
      .i_glb_rd_ready (glb_rd_ready),
      .o_glb_rd_req   (glb_rd_req),
      .i_glb_rd_rvalid(glb_rd_rvalid),
      .i_glb_rd_rdata (glb_rd_rdata),
      .o_glb_wr_valid (glb_wr_valid),
      .i_glb_wr_ready (glb_wr_ready),
      .o_glb_wr_req   (glb_wr_req),
      .i_flush        (flush),
      .o_idle         (idle)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_ppu", 600000)

  // CORNER COUNTS
  typedef enum int {
    HIT_SHIFT_ZERO,
    HIT_SHIFT_MAX,
    HIT_TIE_DOWN,
    HIT_TIE_UP,
    HIT_SATURATE_HIGH,
    HIT_SATURATE_LOW,
    HIT_CLAMP_LOW,
    HIT_CLAMP_HIGH,
    HIT_ZERO_CHANNEL,
    HIT_IN_RANGE,
    HIT_GROUP_PAST_M4,
    HIT_COLUMN_SPLIT_AT_M4,
    HIT_COLUMN_PAST_M4,
    HIT_COMMAND_PAST_M4,
    HIT_COUNT
  } hit_e;

  int hits[HIT_COUNT];

  // REFERENCE ARITHMETIC
  // Written from the arithmetic rules with 64-bit integers and an explicit
  // remainder, independent of the bit-level rounding in the lanes.
  function automatic logic [7:0] requantize(logic [31:0] acc, logic [31:0] bias, logic [15:0] mult,
                                            int shift, logic [7:0] clamp_lo, logic [7:0] clamp_hi,
                                            bit zero);
    int     t;
    longint u;
    longint v;
    longint floor_value;
    longint remainder;
    longint half;
    int     y;
    if (zero) begin
      hits[HIT_ZERO_CHANNEL]++;
      return 8'd0;
    end
    t = int'(acc + bias);
    u = longint'(t) * longint'({16'd0, mult});
    if (shift == 0) hits[HIT_SHIFT_ZERO]++;
    if (shift == 47) hits[HIT_SHIFT_MAX]++;
    if (shift == 0) begin
      v = u;
    end else begin
      floor_value = u >>> shift;
      remainder = u - (floor_value <<< shift);
      half = longint'(1) <<< (shift - 1);
      v = floor_value;
      if (remainder > half || (remainder == half && floor_value[0])) v = floor_value + 1;
      if (remainder == half) hits[floor_value[0]?HIT_TIE_UP : HIT_TIE_DOWN]++;
    end
    if (v > 127) hits[HIT_SATURATE_HIGH]++;
    if (v < -128) hits[HIT_SATURATE_LOW]++;
    if (v > -128 && v < 127 && v != 0) hits[HIT_IN_RANGE]++;
    y = (v > 127) ? 127 : (v < -128) ? -128 : int'(v);
    if (y < int'($signed(clamp_lo))) begin
      y = int'($signed(clamp_lo));
      hits[HIT_CLAMP_LOW]++;
    end
    if (y > int'($signed(clamp_hi))) begin
      y = int'($signed(clamp_hi));
      hits[HIT_CLAMP_HIGH]++;
    end
    return 8'(y);
  endfunction

  // BEHAVIOURAL GLB
  glb_word_t mem           [     GLB_WORDS];
  int        ready_percent;
  int        rd_low_run;
  int        wr_low_run;
  logic      rd_ready_draw;
  logic      wr_ready_draw;
  logic      rd_pipe_valid [GLB_RD_LATENCY];
  glb_addr_t rd_pipe_addr  [GLB_RD_LATENCY];

  typedef struct {
    int        command;
    glb_word_t data;
  } expect_t;

  expect_t expected[int][$];
  int remaining[$];  // words still to be written per open command
  int param_reads[int][int];  // command, address: reads still due
  int loading[$];  // commands in load order
  int first_open;  // command index of remaining[0]
  int errors;
  int writes;
  int dones;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        for (int s = 0; s < GLB_RD_LATENCY; s++) begin
          rd_pipe_valid[s] <= 1'b0;
        end
        glb_rd_ready <= 1'b0;
        glb_wr_ready <= 1'b0;
        rd_low_run = 0;
        wr_low_run = 0;
      end else begin
        `BZ_CHECK(!glb_rd_valid || (!glb_rd_req.we && glb_rd_req.wdata == '0),
                  "write on the parameter read port")
        if (glb_rd_valid && glb_rd_ready) check_param_read(int'(glb_rd_req.addr));
        rd_pipe_valid[0] <= glb_rd_valid && glb_rd_ready;
        rd_pipe_addr[0]  <= glb_rd_req.addr;
        for (int s = 1; s < GLB_RD_LATENCY; s++) begin
          rd_pipe_valid[s] <= rd_pipe_valid[s-1];
          rd_pipe_addr[s]  <= rd_pipe_addr[s-1];
        end

        if (glb_wr_valid && glb_wr_ready) begin
          `BZ_CHECK(glb_wr_req.we, "write port request without we")
          if (!expected.exists(
                  int'(glb_wr_req.addr)
              ) || expected[int'(glb_wr_req.addr)].size() == 0) begin
            `BZ_CHECK(0, $sformatf("unexpected write to %0d", glb_wr_req.addr))
          end else begin
            `BZ_CHECK(glb_wr_req.wdata == expected[int'(glb_wr_req.addr)][0].data, $sformatf(
                      "word at %0d: got %h, want %h",
                      glb_wr_req.addr,
                      glb_wr_req.wdata,
                      expected[int'(glb_wr_req.addr)][0].data
                      ))
            remaining[expected[int'(glb_wr_req.addr)][0].command-first_open]--;
            void'(expected[int'(glb_wr_req.addr)].pop_front());
          end
          mem[glb_wr_req.addr] <= glb_wr_req.wdata;
          writes++;
        end

        if (done) begin
          `BZ_CHECK(remaining.size() != 0 && remaining[0] == 0,
                    "o_done before the last word of the command")
          `BZ_CHECK(!param_reads.exists(first_open),
                        $sformatf("o_done of command %0d before all its parameters were read",
                                  first_open))
          if (remaining.size() != 0) begin
            void'(remaining.pop_front());
            first_open++;
          end
          dones++;
        end

        // a port is never refused for more than eight cycles
        rd_ready_draw = ($urandom_range(99) < ready_percent) || rd_low_run >= MAX_READY_LOW;
        wr_ready_draw = ($urandom_range(99) < ready_percent) || wr_low_run >= MAX_READY_LOW;
        rd_low_run    = rd_ready_draw ? 0 : rd_low_run + 1;
        wr_low_run    = wr_ready_draw ? 0 : wr_low_run + 1;
        glb_rd_ready <= rd_ready_draw;
        glb_wr_ready <= wr_ready_draw;
      end
    end
  end

  // Every read belongs to the oldest command with reads still due, and only
  // groups below M4 may be read, each once.
  function automatic void check_param_read(int addr);
    while (loading.size() != 0) begin
      if (param_reads.exists(loading[0])) break;
      void'(loading.pop_front());
    end
    if (loading.size() == 0 || !param_reads[loading[0]].exists(addr)) begin
      `BZ_CHECK(0, $sformatf("parameter read at %0d not due", addr))
    end else begin
      param_reads[loading[0]][addr]--;
      if (param_reads[loading[0]][addr] == 0) param_reads[loading[0]].delete(addr);
      if (param_reads[loading[0]].size() == 0) param_reads.delete(loading[0]);
    end
  endfunction

  assign glb_rd_rvalid = rd_pipe_valid[GLB_RD_LATENCY-1];
  assign glb_rd_rdata  = mem[rd_pipe_addr[GLB_RD_LATENCY-1]];

  // COMMAND AND SUM GENERATION
  bz_psum_word_t psum_queue                                            [$];
  int            commands_made;
  int            sum_mode;  // 0 random, 1 long rows for the rate check

  function automatic logic [31:0] random_sum();
    unique case ($urandom_range(
        3
    ))
      0: return $urandom;
      1: return 32'($signed($urandom_range(600)) - 300);
      2: return {$urandom_range(1) != 0 ? 16'hffff : 16'h0000, 16'($urandom)};
      default:
      return $urandom_range(
          1
      ) != 0 ? 32'h7fff_ffff - $urandom_range(
          3
      ) : 32'h8000_0000 + $urandom_range(
          3
      );
    endcase
  endfunction

  function automatic glb_word_t random_param_word();
    glb_word_t word;
    logic [15:0] mult;
    logic [7:0] shift;
    word = '0;
    for (int l = 0; l < LANES; l++) begin
      unique case ($urandom_range(
          5
      ))
        0: begin
          mult  = 16'd1;
          shift = 8'($urandom_range(3));  // many exact halves
        end
        1: begin
          mult  = 16'($urandom);
          shift = 47;
        end
        2: begin
          mult  = 16'($urandom);
          shift = 0;
        end
        3: begin
          mult  = $urandom_range(1) != 0 ? 16'hffff : 16'($urandom_range(1));
          shift = 8'($urandom_range(47));
        end
        default: begin
          mult  = 16'($urandom);
          shift = 8'(16 + $urandom_range(14));
        end
      endcase
      word[l*64+:32]    = $urandom_range(3) == 0 ? 32'd0 : random_sum();
      word[l*64+32+:16] = mult;
      word[l*64+48+:8]  = shift;
    end
    return word;
  endfunction

  localparam int MAX_SUMS = 80 * MAX_P4 * LANES;
  logic [31:0] sums      [MAX_COLS][MAX_SUMS];
  int          sum_count;

  function automatic bz_ppu_cmd_t make_command();
    bz_ppu_cmd_t c;
    int area;
    int out_base;
    int words_per_row;
    int chain_words;
    int group_count;
    int sent[MAX_COLS];
    int open_cols;
    logic [COL_IDX_W-1:0] j;
    bz_psum_word_t word;
    expect_t item;
    int total_words;
    int m4;
    int blocks;
    int channel_block;
    int shape;
    int groups_in_range;

    c = '0;
    area = commands_made % PARAM_AREAS;
    c.cols = COL_CNT_W'((sum_mode == 1) ? ARRAY_COLS : $urandom_range(ARRAY_COLS, 1));
    c.p4 = P4_W'($urandom_range(MAX_P4, 1));
    c.f = IMG_W'((sum_mode == 1) ? 64 + $urandom_range(8) : $urandom_range(20, 1));
    words_per_row = (int'(c.f) + 7) / 8;
    c.group_pitch = glb_size_t'(words_per_row + $urandom_range(2));
    out_base = (commands_made % 4) * OUT_AREA;
    group_count = PARAM_AREA - int'(c.p4);
    c.clamp_lo = ($urandom_range(3) == 0) ? 8'($urandom) : 8'h80;
    c.clamp_hi = ($urandom_range(3) == 0) ? 8'($urandom) : 8'h7f;

    // output groups: free, last block cut by M4, or every group past M4
    shape = $urandom_range(9);
    if (shape < 4) begin
      c.m = DIM_W'(($urandom_range(1) != 0) ? 4 * PARAM_AREA : $urandom_range(4 * PARAM_AREA, 1));
      for (int col = 0; col < MAX_COLS; col++) begin
        c.group[col] = GROUP_W'($urandom_range(group_count));
      end
    end else if (shape < 9) begin
      // M4 not a multiple of p4 whenever p4 allows it
      m4 = int'(c.p4) * $urandom_range(PARAM_AREA / int'(c.p4) - 1) +
          ((c.p4 == 1) ? 1 : $urandom_range(int'(c.p4) - 1, 1));
      c.m = DIM_W'(4 * m4 - $urandom_range(3));
      blocks = (m4 + int'(c.p4) - 1) / int'(c.p4);
      for (int col = 0; col < MAX_COLS; col++) begin
        channel_block = ($urandom_range(1) != 0) ? blocks - 1 : $urandom_range(blocks - 1);
        c.group[col]  = GROUP_W'(channel_block * int'(c.p4));
      end
    end else begin
      c.m = DIM_W'($urandom_range(4, 1));
      for (int col = 0; col < MAX_COLS; col++) begin
        c.group[col] = GROUP_W'($urandom_range(group_count, 1));
      end
    end
    m4 = (int'(c.m) + 3) / 4;

    for (int col = 0; col < MAX_COLS; col++) begin
      c.param_addr[col] = GLB_ADDR_W'(PARAM_BASE + area * PARAM_AREA + int'(c.group[col]));
      c.out_addr[col]   = GLB_ADDR_W'(out_base + col * int'(c.p4) * int'(c.group_pitch));
    end
    for (int g = 0; g < PARAM_AREA; g++) begin
      mem[PARAM_BASE+area*PARAM_AREA+g] = random_param_word();
    end

    // expected parameter reads and output words, none for groups past M4
    total_words = 0;
    loading.push_back(commands_made);
    for (int col = 0; col < int'(c.cols); col++) begin
      chain_words = int'(c.f) * int'(c.p4);
      sum_count   = chain_words * LANES;
      for (int w = 0; w < sum_count; w++) begin
        sums[col][w] = random_sum();
      end
      groups_in_range = 0;
      for (int q = 0; q < int'(c.p4); q++) begin
        if (int'(c.group[col]) + q >= m4) begin
          hits[HIT_GROUP_PAST_M4]++;
          continue;
        end
        groups_in_range++;
        param_reads[commands_made][int'(c.param_addr[col])+q]++;
        for (int block = 0; block < words_per_row; block++) begin
          item.command = commands_made;
          item.data = '0;
          for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
            int x;
            int group;
            glb_word_t params;
            x = block * ENTRIES_PER_WORD + e;
            if (x < int'(c.f)) begin
              group  = int'(c.group[col]) + q;
              params = mem[int'(c.param_addr[col])+q];
              for (int l = 0; l < LANES; l++) begin
                logic [7:0] y;
                logic [31:0] acc;
                bit zero;
                acc = sums[col][(x*int'(c.p4)+q)*LANES+l];
                zero = 4 * group + l >= int'(c.m);
                y = requantize(
                    acc,
                    params[l*64+:32],
                    params[l*64+32+:16],
                    int'(params[l*64+48+:8]),
                    c.clamp_lo,
                    c.clamp_hi,
                    zero
                );
                item.data[(e*LANES+l)*8+:8] = y;
              end
            end
          end
          expected[int'(c.out_addr[col])+q*int'(c.group_pitch)+block].push_back(item);
          total_words++;
        end
      end
      if (groups_in_range == 0) hits[HIT_COLUMN_PAST_M4]++;
      if (groups_in_range != 0 && groups_in_range < int'(c.p4)) hits[HIT_COLUMN_SPLIT_AT_M4]++;
    end
    if (total_words == 0) hits[HIT_COMMAND_PAST_M4]++;
    remaining.push_back(total_words);

    // sum words, columns interleaved at random, pairs in each column's order
    open_cols = int'(c.cols);
    for (int col = 0; col < MAX_COLS; col++) sent[col] = 0;
    while (open_cols > 0) begin
      do j = COL_IDX_W'($urandom_range(int'(c.cols) - 1)); while (sent[j] == sum_count / LANES);
      word = '0;
      word.col = j;
      word.pair = sent[j] + 1 < sum_count / LANES;
      for (int half = 0; half < (word.pair ? 2 : 1); half++) begin
        for (int l = 0; l < LANES; l++) begin
          word.data[(half*LANES+l)*32+:32] = sums[j][(sent[j]+half)*LANES+l];
        end
      end
      if (!word.pair) word.data[255:128] = {4{32'hdead_beef}};
      sent[j] += word.pair ? 2 : 1;
      if (sent[j] == sum_count / LANES) open_cols--;
      psum_queue.push_back(word);
    end
    commands_made++;
    return c;
  endfunction

  // DRIVERS
  int   commands_left;
  int   psum_gap_percent;
  int   cmd_gap_percent;
  logic prime;  // present a command in the first cycle after reset

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || flush) begin
        cmd_valid  <= 1'b0;
        psum_valid <= 1'b0;
        if (!rst_n && prime) begin
          cmd_valid <= 1'b1;
          cmd       <= make_command();
          commands_left--;
        end
      end else begin
        if (!cmd_valid || cmd_ready) begin
          cmd_valid <= 1'b0;
          if (commands_left > 0 && $urandom_range(99) >= cmd_gap_percent) begin
            cmd_valid <= 1'b1;
            cmd       <= make_command();
            commands_left--;
          end
        end
        if (!psum_valid || psum_ready) begin
          psum_valid <= 1'b0;
          if (psum_queue.size() != 0 && $urandom_range(99) >= psum_gap_percent) begin
            psum_valid <= 1'b1;
            psum       <= psum_queue.pop_front();
          end
        end
      end
    end
  end

  // RATE MONITOR
  int accepts;
  int first_accept;
  int last_accept;
  int cycle;

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n && psum_valid && psum_ready) begin
        if (accepts == 0) first_accept = cycle;
        last_accept = cycle;
        accepts++;
      end
    end
  end

  // SEQUENCES
  function automatic void forget_traffic();
    expected.delete();
    remaining.delete();
    param_reads.delete();
    loading.delete();
    psum_queue.delete();
    first_open = commands_made;
  endfunction

  function automatic int open_words();
    int total;
    total = 0;
    foreach (remaining[i]) total += remaining[i];
    return total;
  endfunction

  task automatic drain(string phase);
    int wait_cycles;
    wait_cycles = 0;
    while ((commands_left != 0 || cmd_valid || psum_valid || psum_queue.size() != 0 ||
            remaining.size() != 0 || !idle) && wait_cycles < 300000) begin
      @(negedge clk);
      wait_cycles++;
    end
    `BZ_CHECK(wait_cycles < 300000, $sformatf("%s: did not drain, %0d words open", phase,
                                              open_words()))
    `BZ_CHECK(idle, {phase, ": o_idle low after the last command"})
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    writes = 0;
    dones = 0;
    cycle = 0;
    accepts = 0;
    commands_made = 0;
    first_open = 0;
    sum_mode = 0;
    for (int h = 0; h < HIT_COUNT; h++) hits[h] = 0;
    for (int a = 0; a < GLB_WORDS; a++) begin
      mem[a] = '0;
    end
    flush = 1'b0;
    prime = 1'b0;
    commands_left = 0;
    ready_percent = 75;
    psum_gap_percent = 20;
    cmd_gap_percent = 30;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random commands with backpressure on every port
    commands_left = RANDOM_COMMANDS;
    drain("random");
    $display("random: %0d commands, %0d words written", dones, writes);

    // flush in mid-traffic, then clean traffic
    commands_left = FLUSH_COMMANDS;
    repeat (400) @(negedge clk);
    flush = 1'b1;
    commands_left = 0;
    #0.1;
    `BZ_CHECK(!cmd_ready && !psum_ready, "PPU ready during flush")
    @(negedge clk);
    flush = 1'b0;
    forget_traffic();
    `BZ_CHECK(idle && !glb_wr_valid && !glb_rd_valid, "PPU busy after flush")
    commands_left = FLUSH_COMMANDS;
    drain("after flush");

    // reset in mid-traffic, a command in the first cycle after reset
    commands_left = FLUSH_COMMANDS;
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    commands_left = 0;
    #0.1;
    `BZ_CHECK(!cmd_ready && !psum_ready, "PPU ready during reset")
    repeat (2) @(negedge clk);
    forget_traffic();
    commands_left = FLUSH_COMMANDS;
    prime = 1'b1;
    @(negedge clk);
    prime = 1'b0;
    rst_n = 1'b1;
    #0.1;
    `BZ_CHECK(cmd_valid && cmd_ready, "command not taken in the first cycle after reset")
    `BZ_CHECK(!psum_ready, "sums taken before the parameters of their command are loaded")
    drain("after reset");

    // two chain words per cycle with long rows and no backpressure
    ready_percent = 100;
    psum_gap_percent = 0;
    cmd_gap_percent = 0;
    sum_mode = 1;
    accepts = 0;
    commands_left = RATE_COMMANDS;
    drain("rate");
    $display("rate: %0d sum words accepted in %0d cycles", accepts, last_accept - first_accept + 1);
    `BZ_CHECK(last_accept - first_accept + 1 == accepts, "PPU below two chain words per cycle")

    for (int h = 0; h < HIT_COUNT; h++) begin
      $display("corner %s: %0d", hit_e'(h), hits[h]);
      `BZ_CHECK(hits[h] != 0, $sformatf("corner %s never reached", hit_e'(h)))
    end

    `BZ_FINISH("tb_bz_ppu")
  end

endmodule
