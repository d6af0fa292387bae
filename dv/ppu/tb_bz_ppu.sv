// Unit testbench of bz_ppu against a model of the requantization, residual add and pooling.
`include "bz_tb_util.svh"

module tb_bz_ppu #(
    parameter int ARRAY_COLS = 16,
    parameter int PPU_LANES  = 32
);

  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;

  localparam int GLB_WORDS = 1 << GLB_ADDR_W;
  localparam int OUT_AREA = 1024;  // tile buffers at 0, 1024, 2048 and 3072
  localparam int OUT_AREAS = 4;
  localparam int RES_BASE = 4096;  // residual tiles at 4096, 4608, 5120 and 5632
  localparam int RES_AREA = 512;
  localparam int RES_AREAS = 4;
  localparam int PARAM_BASE = 6144;
  localparam int PARAM_AREA = 64;
  localparam int PARAM_AREAS = 4;
  localparam int RANDOM_TILES = 60;
  localparam int FLUSH_TILES = 8;
  localparam int SWEEP_TILES = 6;
  localparam int RATE_COMMANDS = 6;
  localparam int LEAD_TILES = 10;
  localparam int MAX_READY_LOW = 8;

  logic                           clk;
  logic                           rst_n;

  // DUT
  logic                           cmd_valid;
  logic                           cmd_ready;
  bz_ppu_cmd_t                    cmd;
  logic                           done;
  logic                           pool_done;
  logic                           psum_valid;
  logic                           psum_ready;
  bz_psum_word_t                  psum;
  logic          [ARRAY_COLS-1:0] psum_hold;
  logic                           glb_rd_valid;
  logic                           glb_rd_ready;
  bz_glb_req_t                    glb_rd_req;
  logic                           glb_rd_rvalid;
  glb_word_t                      glb_rd_rdata;
  logic                           glb_wr_valid;
  logic                           glb_wr_ready;
  bz_glb_req_t                    glb_wr_req;
  logic                           flush;
  logic                           idle;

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
      .o_pool_done    (pool_done),
      .i_psum_valid   (psum_valid),
      .o_psum_ready   (psum_ready),
      .i_psum         (psum),
      .o_psum_hold    (psum_hold),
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
    HIT_COMMAND_PAST_M4,
    HIT_JOB_WRAP,
    HIT_RESIDUAL_HIGH,
    HIT_RESIDUAL_LOW,
    HIT_RESIDUAL_IN_RANGE,
    HIT_POOL_TOP_PAD,
    HIT_POOL_BOTTOM_CLIP,
    HIT_POOL_RIGHT_PAD,
    HIT_POOL_AVG_TIE_DOWN,
    HIT_POOL_AVG_TIE_UP,
    HIT_POOL_AVG_NEGATIVE,
    HIT_POOL_AFTER_PASSES,
    HIT_FC_PASSES,
    HIT_FC_ONE_PASS,
    HIT_FC_EDGE_WORD,
    HIT_FC_ZERO_LANES,
    HIT_FC_LEAD,
    HIT_FC_HELD,
    HIT_FC_RESIDUAL,
    HIT_FC_AFTER_CONV,
    HIT_COUNT
  } hit_e;

  int hits[HIT_COUNT];
  int pool_modes[16];  // window 2/3, stride 1/2, pad 0/1, max/average

  // REFERENCE ARITHMETIC
  // Written from the arithmetic rules with 64-bit integers and explicit
  // remainders, independent of the bit-level rounding in the lanes and of
  // the reciprocal table of the pooling engine.
  function automatic int requantize(logic [31:0] acc, logic [31:0] bias, logic [15:0] mult,
                                    int shift);
    int     t;
    longint u;
    longint v;
    longint floor_value;
    longint remainder;
    longint half;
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
    return (v > 127) ? 127 : (v < -128) ? -128 : int'(v);
  endfunction

  function automatic logic [7:0] finish_element(
      int y, bit residual, logic [7:0] res, logic [7:0] clamp_lo, logic [7:0] clamp_hi, bit zero);
    if (zero) begin
      hits[HIT_ZERO_CHANNEL]++;
      return 8'd0;
    end
    if (residual) begin
      y = y + int'($signed(res));
      if (y > 127) begin
        y = 127;
        hits[HIT_RESIDUAL_HIGH]++;
      end else if (y < -128) begin
        y = -128;
        hits[HIT_RESIDUAL_LOW]++;
      end else begin
        hits[HIT_RESIDUAL_IN_RANGE]++;
      end
    end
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

  // Average of n elements with sum s, rounded half to even.
  function automatic int pool_average(int s, int n);
    int magnitude;
    int quotient;
    int remainder;
    magnitude = (s < 0) ? -s : s;
    quotient  = magnitude / n;
    remainder = magnitude % n;
    if (2 * remainder > n || (2 * remainder == n && quotient % 2 == 1)) quotient++;
    if (2 * remainder == n)
      hits[(quotient%2==0&&magnitude/n%2==1)?HIT_POOL_AVG_TIE_UP : HIT_POOL_AVG_TIE_DOWN]++;
    if (s < 0 && quotient != 0) hits[HIT_POOL_AVG_NEGATIVE]++;
    return (s < 0) ? -quotient : quotient;
  endfunction

  // BEHAVIOURAL GLB
  glb_word_t mem                                                                 [GLB_WORDS];
  int        ready_percent;
  int        rd_low_run;
  int        wr_low_run;
  logic      rd_ready_draw;
  logic      wr_ready_draw;
  int        rd_extra_max;  // read latency beyond GLB_RD_LATENCY, drawn per read
  int        glb_cycle;
  int        last_due;

  // Reads return in order, each GLB_RD_LATENCY to GLB_RD_LATENCY +
  // rd_extra_max edges after its handshake, with the data of that edge.
  typedef struct {
    glb_word_t data;
    int        due;
  } read_t;

  read_t rd_pending[$];

  typedef struct {
    int        command;
    bit        pooled;
    glb_word_t data;
  } expect_t;

  expect_t expected[int][$];
  int remaining[$];  // words still to be written per open pass command
  int pool_remaining[$];  // words still to be written per open pooling command
  int param_reads[int][int];  // command, address: reads still due
  int other_reads[int];  // address: residual and pooling reads still due
  int loading[$];  // pass commands in load order
  int pass_res_area[$];  // residual area of every open pass, or -1
  int pool_area[$];  // tile buffer of every open pooling command
  int res_area_users[RES_AREAS];
  int area_pools[OUT_AREAS];
  int first_open;  // command index of remaining[0]
  int first_pool_open;
  int errors;
  int writes;
  int pooled_writes;
  int dones;
  int pool_dones;

  initial begin
    forever begin
      @(posedge clk);
      glb_cycle++;
      if (!rst_n) begin
        rd_pending.delete();
        glb_rd_rvalid <= 1'b0;
        last_due = 0;
        glb_rd_ready <= 1'b0;
        glb_wr_ready <= 1'b0;
        rd_low_run = 0;
        wr_low_run = 0;
      end else begin
        `BZ_CHECK(!glb_rd_valid || (!glb_rd_req.we && glb_rd_req.wdata == '0),
                  "write on the read port")
        if (glb_rd_valid && glb_rd_ready) begin
          read_t item;
          check_read(int'(glb_rd_req.addr));
          item.data = mem[glb_rd_req.addr];
          item.due  = glb_cycle + GLB_RD_LATENCY + $urandom_range(rd_extra_max);
          if (item.due <= last_due) item.due = last_due + 1;
          last_due = item.due;
          rd_pending.push_back(item);
        end
        glb_rd_rvalid <= 1'b0;
        if (rd_pending.size() != 0 && rd_pending[0].due == glb_cycle + 1) begin
          glb_rd_rvalid <= 1'b1;
          glb_rd_rdata  <= rd_pending[0].data;
          void'(rd_pending.pop_front());
        end

        if (glb_wr_valid && glb_wr_ready) begin
          `BZ_CHECK(glb_wr_req.we, "write port request without we")
          if (!expected.exists(
                  int'(glb_wr_req.addr)
              ) || expected[int'(glb_wr_req.addr)].size() == 0) begin
            `BZ_CHECK(0, $sformatf("unexpected write to %0d", glb_wr_req.addr))
          end else begin
            expect_t item;
            item = expected[int'(glb_wr_req.addr)][0];
            `BZ_CHECK(glb_wr_req.wdata == item.data, $sformatf(
                      "%s word at %0d: got %h, want %h",
                      item.pooled ? "pooled" : "output",
                      glb_wr_req.addr,
                      glb_wr_req.wdata,
                      item.data
                      ))
            if (item.pooled) begin
              pool_remaining[item.command-first_pool_open]--;
              pooled_writes++;
            end else begin
              remaining[item.command-first_open]--;
            end
            void'(expected[int'(glb_wr_req.addr)].pop_front());
          end
          mem[glb_wr_req.addr] <= glb_wr_req.wdata;
          writes++;
        end

        if (done) begin
          `BZ_CHECK(remaining.size() != 0 && remaining[0] == 0,
                    "o_done before the last word of the pass")
          `BZ_CHECK(!param_reads.exists(first_open),
                        $sformatf("o_done of pass %0d before all its parameters were read",
                                  first_open))
          if (remaining.size() != 0) begin
            void'(remaining.pop_front());
            if (pass_res_area[0] >= 0) res_area_users[pass_res_area[0]]--;
            void'(pass_res_area.pop_front());
            first_open++;
          end
          dones++;
        end

        if (pool_done) begin
          `BZ_CHECK(pool_remaining.size() != 0 && pool_remaining[0] == 0,
                    "o_pool_done before the last pooled word")
          if (pool_remaining.size() != 0) begin
            void'(pool_remaining.pop_front());
            area_pools[pool_area[0]]--;
            void'(pool_area.pop_front());
            first_pool_open++;
          end
          pool_dones++;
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

  // A parameter read belongs to the oldest pass with reads still due, and
  // only groups below M4 are read, each once. Residual and pooling reads are
  // counted per address and must all happen, each once.
  function automatic void check_read(int addr);
    if (addr >= PARAM_BASE) begin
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
    end else if (!other_reads.exists(addr)) begin
      `BZ_CHECK(0, $sformatf("read at %0d not due", addr))
    end else begin
      other_reads[addr]--;
      if (other_reads[addr] == 0) other_reads.delete(addr);
    end
  endfunction


  // STIMULUS VALUES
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

  // Activations with many equal values, so that max ties and exact halves
  // of the average occur.
  function automatic logic [7:0] random_activation();
    unique case ($urandom_range(
        3
    ))
      0: return 8'($urandom);
      1: return 8'($signed($urandom_range(8)) - 4);
      2: return $urandom_range(1) != 0 ? 8'h7f : 8'h80;
      default: return 8'($signed($urandom_range(40)) - 20);
    endcase
  endfunction

  // TILE GENERATION
  // A tile is the set of pass commands that covers every job (output row,
  // channel block) of one output tile, as the sequencer walks it, followed
  // by a pooling command when the layer pools. The testbench keeps the
  // expected tile bytes, so the pooled words come from the model alone.
  bz_ppu_cmd_t cmd_queue                                                              [$];

  int          tiles_made;
  int          commands_made;  // pass commands
  int          pools_made;
  int          sum_mode;  // 0 random, 1 long rows for the rate check, 2 long FC tiles
  int          force_mode;  // pooling mode of every tile, or -1
  bit          last_tile_conv;

  localparam int MAX_SUMS = 80 * MAX_P4 * LANES;
  localparam int MAX_TILE_GROUPS = 16;
  localparam int MAX_TILE_ROWS = 16;
  localparam int MAX_TILE_F = 80;
  localparam int FC_LEAD = 6;  // positions a column runs ahead of the slowest

  logic [31:0] sums[MAX_COLS][MAX_SUMS];

  // The sum words of one pass, a queue per column. The psum-out model draws
  // the column of each word when it grants it.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class pass_words;
    bit fc;
    int p4;
    int cols;
    int left;  // words not granted yet
    int sent[MAX_COLS];  // chain words granted per column
    bz_psum_word_t words[MAX_COLS][$];
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  pass_words pass_queue[$];
  logic [7:0] tile[MAX_TILE_GROUPS][MAX_TILE_ROWS][MAX_TILE_F][LANES];

  typedef struct {
    int p4;
    int m;
    int m4;
    int rows;
    int f;
    int row_pitch;
    int group_pitch;
    int out_base;
    int param_base;
    bit residual;
    int res_area;
    int res_offset;
    logic [7:0] clamp_lo;
    logic [7:0] clamp_hi;
  } layer_t;

  // Fields that every pass command of a layer shares.
  function automatic bz_ppu_cmd_t pass_command(layer_t layer);
    bz_ppu_cmd_t c;
    c = '0;
    c.kind = PPU_PASS;
    c.pass.p4 = P4_W'(layer.p4);
    c.pass.f = IMG_W'(layer.f);
    c.pass.row_pitch = IMG_W'(layer.row_pitch);
    c.pass.param_base = GLB_ADDR_W'(layer.param_base);
    c.pass.residual = layer.residual;
    c.pass.res_offset = GLB_ADDR_W'(layer.res_offset);
    c.pass.m = DIM_W'(layer.m);
    c.pass.clamp_lo = layer.clamp_lo;
    c.pass.clamp_hi = layer.clamp_hi;
    return c;
  endfunction

  // Sum words of one column, two chain words each, in the column's order.
  function automatic void queue_column(pass_words pass, logic [COL_IDX_W-1:0] col, int chain_words);
    bz_psum_word_t word;
    for (int k = 0; k < chain_words; k += 2) begin
      word = '0;
      word.col = col;
      word.pair = k + 1 < chain_words;
      for (int half = 0; half < (word.pair ? 2 : 1); half++) begin
        for (int l = 0; l < LANES; l++) begin
          word.data[(half*LANES+l)*32+:32] = sums[col][(k+half)*LANES+l];
        end
      end
      if (!word.pair) word.data[255:128] = {4{32'hdead_beef}};
      pass.words[col].push_back(word);
      pass.left++;
    end
  endfunction

  function automatic void queue_pass(bit fc, int p4, int cols, int chain_words);
    pass_words pass;
    pass = new();
    pass.fc = fc;
    pass.p4 = p4;
    pass.cols = cols;
    for (int col = 0; col < cols; col++) queue_column(pass, COL_IDX_W'(col), chain_words);
    pass_queue.push_back(pass);
  endfunction

  function automatic void fill_residual(layer_t layer);
    for (int a = 0; a < RES_AREA; a++) begin
      for (int b = 0; b < GLB_WORD_BYTES; b++) begin
        mem[layer.out_base+layer.res_offset+a][b*8+:8] = random_activation();
      end
    end
  endfunction

  // One pass: columns take jobs first_job, first_job + 1 and so on.
  function automatic void make_pass(layer_t layer, int first_job, int cols,
                                    int first_group_override);
    bz_ppu_cmd_t c;
    int total_words;
    int words_per_row;
    int job;
    int e;
    int group;
    int col_addr;
    int sum_count;
    int groups_in_range;
    expect_t item;

    c = pass_command(layer);
    c.pass.cols = COL_CNT_W'(cols);
    c.pass.e_first = IMG_W'(first_job % layer.rows);
    c.pass.rows = IMG_W'(layer.rows);
    c.pass.group_first = GROUP_W'((first_job / layer.rows) * layer.p4 + first_group_override);
    c.pass.group_pitch = glb_size_t'(layer.group_pitch);
    c.pass.out_block = GLB_ADDR_W'(layer.out_base + int'(c.pass.group_first) * layer.group_pitch);
    c.pass.out_addr = GLB_ADDR_W'(int'(c.pass.out_block) + int'(c.pass.e_first) * layer.row_pitch);
    words_per_row = (layer.f + 7) / 8;

    total_words = 0;
    loading.push_back(commands_made);
    sum_count = layer.f * layer.p4 * LANES;
    for (int col = 0; col < cols; col++) begin
      job = first_job + col;
      e = job % layer.rows;
      group = (job / layer.rows) * layer.p4 + first_group_override;
      if (col > 0 && e == 0) hits[HIT_JOB_WRAP]++;
      col_addr = layer.out_base + group * layer.group_pitch + e * layer.row_pitch;
      for (int w = 0; w < sum_count; w++) begin
        sums[col][w] = random_sum();
      end
      groups_in_range = 0;
      for (int q = 0; q < layer.p4; q++) begin
        glb_word_t params;
        if (group + q >= layer.m4) begin
          hits[HIT_GROUP_PAST_M4]++;
          continue;
        end
        groups_in_range++;
        param_reads[commands_made][layer.param_base+group+q]++;
        params = mem[layer.param_base+group+q];
        for (int block = 0; block < words_per_row; block++) begin
          item.command = commands_made;
          item.pooled = 1'b0;
          item.data = '0;
          if (layer.residual) other_reads[col_addr+q*layer.group_pitch+block+layer.res_offset]++;
          for (int n = 0; n < ENTRIES_PER_WORD; n++) begin
            int x;
            x = block * ENTRIES_PER_WORD + n;
            if (x < layer.f) begin
              for (int l = 0; l < LANES; l++) begin
                int y;
                logic [7:0] res;
                y = requantize(
                    sums[col][(x*layer.p4+q)*LANES+l],
                    params[l*64+:32],
                    params[l*64+32+:16],
                    int'(params[l*64+48+:8])
                );
                res = mem[col_addr+q*layer.group_pitch+block+layer.res_offset][(n*LANES+l)*8+:8];
                item.data[(n*LANES+l)*8+:8] = finish_element(
                    y,
                    layer.residual,
                    res,
                    layer.clamp_lo,
                    layer.clamp_hi,
                    4 * (group + q) + l >= layer.m
                );
                if (group + q < MAX_TILE_GROUPS && e < MAX_TILE_ROWS && x < MAX_TILE_F) begin
                  tile[group+q][e][x][l] = item.data[(n*LANES+l)*8+:8];
                end
              end
            end
          end
          expected[col_addr+q*layer.group_pitch+block].push_back(item);
          total_words++;
        end
      end
      if (groups_in_range != 0 && groups_in_range < layer.p4) hits[HIT_COLUMN_SPLIT_AT_M4]++;
    end
    if (total_words == 0) hits[HIT_COMMAND_PAST_M4]++;
    remaining.push_back(total_words);
    pass_res_area.push_back(layer.residual ? layer.res_area : -1);
    if (layer.residual) res_area_users[layer.res_area]++;

    queue_pass(1'b0, layer.p4, cols, sum_count / LANES);
    commands_made++;
    cmd_queue.push_back(c);
  endfunction

  // One FC pass: column j holds output-channel block first_block + j, and
  // output word w of position n holds groups 8 w to 8 w + 7.
  function automatic void make_fc_pass(layer_t layer, int first_block, int cols);
    bz_ppu_cmd_t c;
    int group_first;
    int group_end;
    int total_words;
    int sum_count;
    expect_t item;

    group_first = first_block * layer.p4;
    group_end   = group_first + cols * layer.p4;
    if (group_end > layer.m4) group_end = layer.m4;
    c = pass_command(layer);
    c.pass.fc = 1'b1;
    c.pass.cols = COL_CNT_W'(cols);
    c.pass.rows = IMG_W'(1);
    c.pass.group_first = GROUP_W'(group_first);
    c.pass.out_addr = GLB_ADDR_W'(layer.out_base + group_first / 8);
    c.pass.out_block = c.pass.out_addr;

    loading.push_back(commands_made);
    sum_count = layer.f * layer.p4 * LANES;
    for (int col = 0; col < cols; col++) begin
      for (int w = 0; w < sum_count; w++) begin
        sums[col][w] = random_sum();
      end
      for (int q = 0; q < layer.p4; q++) begin
        if (group_first + col * layer.p4 + q < layer.m4) begin
          param_reads[commands_made][layer.param_base+group_first+col*layer.p4+q]++;
        end
      end
    end

    total_words = 0;
    for (int n = 0; n < layer.f; n++) begin
      for (int w = group_first / 8; w <= (group_end - 1) / 8; w++) begin
        int addr;
        addr = layer.out_base + n * layer.row_pitch + w;
        item.command = commands_made;
        item.pooled = 1'b0;
        item.data = '0;
        if (layer.residual) other_reads[addr+layer.res_offset]++;
        for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
          int g;
          logic [COL_IDX_W-1:0] col;
          int q;
          glb_word_t params;
          g = 8 * w + e;
          if (g >= layer.m4) begin
            hits[HIT_FC_EDGE_WORD]++;
            continue;
          end
          col = COL_IDX_W'((g - group_first) / layer.p4);
          q = (g - group_first) % layer.p4;
          params = mem[layer.param_base+g];
          for (int l = 0; l < LANES; l++) begin
            int y;
            y = requantize(
                sums[col][(n*layer.p4+q)*LANES+l],
                params[l*64+:32],
                params[l*64+32+:16],
                int'(params[l*64+48+:8])
            );
            if (4 * g + l >= layer.m) hits[HIT_FC_ZERO_LANES]++;
            item.data[(e*LANES+l)*8+:8] = finish_element(
                y,
                layer.residual,
                mem[addr+layer.res_offset][(e*LANES+l)*8+:8],
                layer.clamp_lo,
                layer.clamp_hi,
                4 * g + l >= layer.m
            );
          end
        end
        expected[addr].push_back(item);
        total_words++;
      end
    end
    remaining.push_back(total_words);
    pass_res_area.push_back(layer.residual ? layer.res_area : -1);
    if (layer.residual) res_area_users[layer.res_area]++;
    hits[HIT_FC_PASSES]++;
    if (layer.residual) hits[HIT_FC_RESIDUAL]++;
    if (last_tile_conv) hits[HIT_FC_AFTER_CONV]++;

    queue_pass(1'b1, layer.p4, cols, sum_count / LANES);
    commands_made++;
    cmd_queue.push_back(c);
  endfunction

  // An FC width tile: the horizontal passes over every output-channel block.
  // Either cols p4 is a multiple of 8, or one pass holds every block.
  function automatic void make_fc_tile(layer_t layer);
    int blocks;
    int cols;
    int choices[$];

    layer.p4 = $urandom_range(MAX_P4, 1);
    for (int k = 1; k <= ARRAY_COLS; k++) begin
      if (k * layer.p4 % 8 == 0) choices.push_back(k);
    end
    if (choices.size() != 0 && $urandom_range(2) != 0) begin
      cols = choices[$urandom_range(choices.size()-1)];
      layer.m = $urandom_range(4 * 40, 1);
    end else begin
      cols = ARRAY_COLS;
      layer.m = $urandom_range(4 * ARRAY_COLS * layer.p4, 1);
      hits[HIT_FC_ONE_PASS]++;
    end
    layer.m4 = (layer.m + 3) / 4;
    if (sum_mode == 2) begin
      layer.f = $urandom_range(40, 24);
    end else begin
      layer.f = $urandom_range(($urandom_range(3) == 0) ? 40 : 12, 1);
    end
    layer.row_pitch = (layer.m4 + 7) / 8;
    if (layer.residual) fill_residual(layer);
    blocks = (layer.m4 + layer.p4 - 1) / layer.p4;
    for (int b = 0; b < blocks; b += cols) begin
      make_fc_pass(layer, b, (blocks - b < cols) ? blocks - b : cols);
    end
  endfunction

  // Pooling of the tile in the layer's buffer into the words after it.
  function automatic void make_pool(layer_t layer, int window, int stride, int pad, bit avg,
                                    bit top_pad, int out_rows, bit after_passes);
    bz_ppu_cmd_t c;
    int out_f;
    int out_pitch;
    int total_words;
    logic [3:0] mode;
    expect_t item;

    out_f = (layer.f + 2 * pad - window) / stride + 1;
    out_pitch = (out_f + 7) / 8;
    c = '0;
    c.kind = PPU_POOL;
    c.pool.src_base = GLB_ADDR_W'(layer.out_base);
    c.pool.src_group_pitch = glb_size_t'(layer.group_pitch);
    c.pool.src_rows = IMG_W'(layer.rows);
    c.pool.f = IMG_W'(layer.f);
    c.pool.dst_base = GLB_ADDR_W'(layer.out_base + layer.m4 * layer.group_pitch);
    c.pool.dst_group_pitch = glb_size_t'(out_rows * out_pitch + $urandom_range(1));
    c.pool.dst_rows = IMG_W'(out_rows);
    c.pool.dst_f = IMG_W'(out_f);
    c.pool.groups = POOL_GROUPS_W'(layer.m4);
    c.pool.top_pad = top_pad;
    c.pool.window = POOL_WINDOW_W'(window);
    c.pool.stride = POOL_STRIDE_W'(stride);
    c.pool.pad = 1'(pad);
    c.pool.avg = avg;
    mode = 4'((window - 2) * 8 + (stride - 1) * 4 + pad * 2 + int'(avg));
    if ($test$plusargs("verbose")) begin
      $display(
          "pool %0d: window %0d stride %0d pad %0d avg %0d top %0d rows %0d f %0d out %0dx%0d m4 %0d dst %0d pitch %0d after %0d",
          pools_made, window, stride, pad, avg, top_pad, layer.rows, layer.f, out_rows, out_f,
          layer.m4, layer.out_base + layer.m4 * layer.group_pitch, layer.group_pitch, after_passes);
    end
    pool_modes[mode]++;
    if (top_pad) hits[HIT_POOL_TOP_PAD]++;
    if (after_passes) hits[HIT_POOL_AFTER_PASSES]++;
    if ((out_rows - 1) * stride - int'(top_pad) + window > layer.rows) hits[HIT_POOL_BOTTOM_CLIP]++;
    if ((out_f - 1) * stride - pad + window > layer.f) hits[HIT_POOL_RIGHT_PAD]++;

    total_words = 0;
    for (int g = 0; g < layer.m4; g++) begin
      for (int i = 0; i < out_rows; i++) begin
        for (int t = 0; t < window; t++) begin
          int row;
          row = i * stride - int'(top_pad) + t;
          if (row >= 0 && row < layer.rows) begin
            for (int w = 0; w < layer.row_pitch; w++) begin
              other_reads[layer.out_base+g*layer.group_pitch+row*layer.row_pitch+w]++;
            end
          end
        end
        for (int w = 0; w < out_pitch; w++) begin
          item.command = pools_made;
          item.pooled = 1'b1;
          item.data = '0;
          for (int n = 0; n < ENTRIES_PER_WORD; n++) begin
            int x;
            x = w * ENTRIES_PER_WORD + n;
            if (x < out_f) begin
              for (int l = 0; l < LANES; l++) begin
                int best;
                int total;
                int count;
                best  = -128;
                total = 0;
                count = 0;
                for (int t = 0; t < window; t++) begin
                  for (int u = 0; u < window; u++) begin
                    int row;
                    int column;
                    int value;
                    row = i * stride - int'(top_pad) + t;
                    column = x * stride - pad + u;
                    if (row >= 0 && row < layer.rows && column >= 0 && column < layer.f) begin
                      value = int'($signed(tile[g][row][column][l]));
                      if (value > best) best = value;
                      total += value;
                      count++;
                    end
                  end
                end
                `BZ_CHECK(count != 0, $sformatf(
                          "testbench drew an empty pooling window w%0d s%0d p%0d t%0d f%0d rows%0d out_rows%0d i%0d x%0d",
                          window,
                          stride,
                          pad,
                          top_pad,
                          layer.f,
                          layer.rows,
                          out_rows,
                          i,
                          x
                          ))
                item.data[(n*LANES+l)*8+:8] = avg ? 8'(pool_average(total, count)) : 8'(best);
              end
            end
          end
          expected[int'(c.pool.dst_base)+g*int'(c.pool.dst_group_pitch)+i*out_pitch+w].push_back(
              item);
          total_words++;
        end
      end
    end
    pool_remaining.push_back(total_words);
    pool_area.push_back(layer.out_base / OUT_AREA);
    area_pools[layer.out_base/OUT_AREA]++;
    pools_made++;
    cmd_queue.push_back(c);
  endfunction

  function automatic void make_tile();
    layer_t layer;
    int area;
    int blocks;
    int jobs;
    int job;
    int cols;
    int shape;
    bit pool;
    int window;
    int stride;
    int pad;
    bit top_pad;
    int out_rows;
    int crows;
    int min_rows;
    bit avg;

    // A tile buffer is not rewritten while its pooling is open, and a residual
    // tile is not rewritten while a pass still reads it, as the sequencer
    // guarantees. Three commands at most are open, so a free buffer exists.
    area = tiles_made % OUT_AREAS;
    while (area_pools[area] != 0) area = (area + 1) % OUT_AREAS;
    layer.res_area = tiles_made % RES_AREAS;
    while (res_area_users[layer.res_area] != 0) layer.res_area = (layer.res_area + 1) % RES_AREAS;
    layer.out_base   = area * OUT_AREA;
    layer.param_base = PARAM_BASE + (tiles_made % PARAM_AREAS) * PARAM_AREA;
    for (int g = 0; g < PARAM_AREA; g++) begin
      mem[layer.param_base+g] = random_param_word();
    end
    layer.clamp_lo = ($urandom_range(3) == 0) ? 8'($urandom) : 8'h80;
    layer.clamp_hi = ($urandom_range(3) == 0) ? 8'($urandom) : 8'h7f;

    if (sum_mode == 2 || (sum_mode == 0 && force_mode < 0 && $urandom_range(3) == 0)) begin
      layer.residual   = $urandom_range(2) == 0;
      layer.res_offset = RES_BASE + layer.res_area * RES_AREA - layer.out_base;
      make_fc_tile(layer);
      last_tile_conv = 1'b0;
      tiles_made++;
      return;
    end
    last_tile_conv = 1'b1;

    if (sum_mode == 1) begin
      // every column ends a long row in the same cycles
      layer.p4 = MAX_P4;
      layer.m = 4 * MAX_P4;
      layer.rows = ARRAY_COLS;
      layer.f = 64 + $urandom_range(8);
      layer.residual = 1'b0;
      pool = 1'b0;
    end else begin
      layer.p4 = $urandom_range(MAX_P4, 1);
      shape = (force_mode >= 0) ? 1 : $urandom_range(9);
      if (shape == 0) begin
        layer.m = $urandom_range(4, 1);  // every column of the override pass past M4
      end else begin
        layer.m = $urandom_range(4 * 12, 1);
      end
      layer.f = $urandom_range(($urandom_range(3) == 0) ? 40 : 20, 1);
      pool = ($urandom_range(2) == 0 || force_mode >= 0) && shape != 0;
      layer.residual = !pool && $urandom_range(2) == 0;
      layer.rows = $urandom_range(6, 1);
      if (pool) begin
        window = $urandom_range(3, 2);
        stride = $urandom_range(2, 1);
        pad = $urandom_range(1);
        avg = $urandom_range(1) != 0;
        if (force_mode >= 0) begin
          window = force_mode / 8 + 2;
          stride = force_mode / 4 % 2 + 1;
          pad = force_mode / 2 % 2;
          avg = force_mode % 2 != 0;
        end
        if (layer.f + 2 * pad < window) layer.f = window;
        out_rows = $urandom_range(4, 1);
        top_pad = pad == 1 && $urandom_range(1) == 0;
        crows = (out_rows - 1) * stride + window;
        min_rows = (out_rows - 1) * stride - int'(top_pad) + 1;
        if (min_rows < 1) min_rows = 1;
        layer.rows = $urandom_range(crows - int'(top_pad), min_rows);
      end
    end
    layer.m4 = (layer.m + 3) / 4;
    layer.row_pitch = (layer.f + 7) / 8;
    layer.group_pitch = layer.rows * layer.row_pitch + ((sum_mode == 1) ? 0 : $urandom_range(1));
    layer.res_offset = RES_BASE + layer.res_area * RES_AREA - layer.out_base;
    if (layer.residual) fill_residual(layer);

    blocks = (layer.m4 + layer.p4 - 1) / layer.p4;
    jobs   = blocks * layer.rows;
    if (shape == 0 && sum_mode == 0) begin
      // a pass whose groups all lie at or above M4
      make_pass(layer, 0, $urandom_range(ARRAY_COLS, 1), $urandom_range(8, layer.m4));
    end else if (pool && $urandom_range(
            1
        ) == 0 && remaining.size() == 0 && pool_remaining.size() == 0) begin
      // the tile is already in the buffer, written while nothing else is open
      for (int g = 0; g < layer.m4; g++) begin
        for (int e = 0; e < layer.rows; e++) begin
          for (int w = 0; w < layer.row_pitch; w++) begin
            glb_word_t word;
            word = '0;
            for (int n = 0; n < ENTRIES_PER_WORD; n++) begin
              for (int l = 0; l < LANES; l++) begin
                if (w * ENTRIES_PER_WORD + n < layer.f) begin
                  tile[g][e][w*ENTRIES_PER_WORD+n][l] = random_activation();
                  word[(n*LANES+l)*8+:8] = tile[g][e][w*ENTRIES_PER_WORD+n][l];
                end
              end
            end
            mem[layer.out_base+g*layer.group_pitch+e*layer.row_pitch+w] = word;
          end
        end
      end
      make_pool(layer, window, stride, pad, avg, top_pad, out_rows, 1'b0);
    end else begin
      job = 0;
      while (job < jobs) begin
        cols = (sum_mode == 1) ? ARRAY_COLS : $urandom_range(ARRAY_COLS, 1);
        if (cols > jobs - job) cols = jobs - job;
        make_pass(layer, job, cols, 0);
        job += cols;
      end
      if (pool) make_pool(layer, window, stride, pad, avg, top_pad, out_rows, 1'b1);
    end
    tiles_made++;
  endfunction

  function automatic bz_ppu_cmd_t next_command();
    if (cmd_queue.size() == 0) begin
      make_tile();
      tiles_left--;
    end
    return cmd_queue.pop_front();
  endfunction

  // PSUM-OUT MODEL
  // As in the psum-out engine, a word is granted into a two-entry slice
  // only while the slice holds at most one word, and an FC column whose
  // o_psum_hold bit is set is not granted. An FC column is drawn among those
  // within fc_lead positions of the slowest open column, and half the time,
  // or always with fc_greedy, the one furthest ahead goes on.
  int            fc_lead;
  bit            fc_greedy;
  bit            ignore_hold;  // +ignore_hold, to show that the lead check can fire
  bz_psum_word_t slice                                                              [$];

  function automatic int pick_column(pass_words pass, logic [ARRAY_COLS-1:0] hold);
    int slowest;
    int lead;
    int choice;
    int ahead;
    int candidates[$];

    if (!pass.fc) begin
      for (int col = 0; col < pass.cols; col++) begin
        if (pass.words[col].size() != 0) candidates.push_back(col);
      end
      return candidates[$urandom_range(candidates.size()-1)];
    end

    slowest = MAX_SUMS;
    for (int col = 0; col < pass.cols; col++) begin
      if (pass.words[col].size() != 0 && pass.sent[col] / pass.p4 < slowest) begin
        slowest = pass.sent[col] / pass.p4;
      end
    end
    lead  = fc_greedy ? fc_lead : $urandom_range(fc_lead);
    ahead = -1;
    for (int col = 0; col < pass.cols; col++) begin
      if (pass.words[col].size() != 0 && pass.sent[col] / pass.p4 <= slowest + lead) begin
        if (ahead < 0 || pass.sent[col] > pass.sent[ahead]) ahead = col;
        if (ignore_hold || !hold[col]) candidates.push_back(col);
      end
    end
    if (hold[ahead]) hits[HIT_FC_HELD]++;
    if (candidates.size() == 0) return -1;
    choice = candidates[$urandom_range(candidates.size()-1)];
    if (fc_greedy || $urandom_range(1) == 0) begin
      foreach (candidates[k]) begin
        if (pass.sent[candidates[k]] > pass.sent[choice]) choice = candidates[k];
      end
    end
    if (pass.sent[choice] / pass.p4 >= slowest + 3) hits[HIT_FC_LEAD]++;
    return choice;
  endfunction

  function automatic bit grant_word(logic [ARRAY_COLS-1:0] hold, output bz_psum_word_t word);
    pass_words pass;
    int col;
    while (pass_queue.size() != 0 && pass_queue[0].left == 0) void'(pass_queue.pop_front());
    if (pass_queue.size() == 0) return 1'b0;
    pass = pass_queue[0];
    col  = pick_column(pass, hold);
    if (col < 0) return 1'b0;
    word = pass.words[col].pop_front();
    pass.sent[col] += word.pair ? 2 : 1;
    pass.left--;
    return 1'b1;
  endfunction

  function automatic int words_left();
    int total;
    total = 0;
    foreach (pass_queue[k]) total += pass_queue[k].left;
    return total;
  endfunction

  // DRIVERS
  int   tiles_left;
  int   psum_gap_percent;
  int   cmd_gap_percent;
  logic prime;  // present a command and its first sums in the first cycle after reset or flush

  initial begin
    bz_psum_word_t word;
    forever begin
      @(posedge clk);
      if (!rst_n || flush) begin
        cmd_valid  <= 1'b0;
        psum_valid <= 1'b0;
        slice.delete();
        if (prime) begin
          cmd_valid <= 1'b1;
          cmd       <= next_command();
          if (grant_word('0, word)) begin
            slice.push_back(word);
            psum_valid <= 1'b1;
            psum       <= word;
          end
        end
      end else begin
        if (!cmd_valid || cmd_ready) begin
          cmd_valid <= 1'b0;
          if ((tiles_left > 0 || cmd_queue.size() != 0) && $urandom_range(
                  99
              ) >= cmd_gap_percent) begin
            cmd_valid <= 1'b1;
            cmd       <= next_command();
          end
        end
        if (slice.size() <= 1 && $urandom_range(99) >= psum_gap_percent) begin
          if (grant_word(psum_hold, word)) slice.push_back(word);
        end
        if (psum_valid && psum_ready) void'(slice.pop_front());
        psum_valid <= slice.size() != 0;
        if (slice.size() != 0) psum <= slice[0];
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
    pool_remaining.delete();
    param_reads.delete();
    other_reads.delete();
    loading.delete();
    pass_queue.delete();
    cmd_queue.delete();
    pass_res_area.delete();
    pool_area.delete();
    for (int a = 0; a < RES_AREAS; a++) res_area_users[a] = 0;
    for (int a = 0; a < OUT_AREAS; a++) area_pools[a] = 0;
    first_open = commands_made;
    first_pool_open = pools_made;
  endfunction

  function automatic int open_words();
    int total;
    total = 0;
    foreach (remaining[i]) total += remaining[i];
    foreach (pool_remaining[i]) total += pool_remaining[i];
    return total;
  endfunction

  task automatic drain(string phase);
    int wait_cycles;
    wait_cycles = 0;
    while ((tiles_left != 0 || cmd_queue.size() != 0 || cmd_valid || psum_valid ||
            words_left() != 0 || remaining.size() != 0 || pool_remaining.size() != 0 ||
            !idle) && wait_cycles < 300000) begin
      @(negedge clk);
      wait_cycles++;
    end
    `BZ_CHECK(wait_cycles < 300000, $sformatf("%s: did not drain, %0d words open", phase,
                                              open_words()))
    `BZ_CHECK(idle, {phase, ": o_idle low after the last command"})
    `BZ_CHECK(other_reads.size() == 0, $sformatf("%s: %0d residual or pooling words never read",
                                                 phase, other_reads.size()))
  endtask

  // A command and its first sums are offered in the first cycle after a
  // flush or a reset, then clean tiles follow.
  task automatic restart(string what);
    forget_traffic();
    tiles_left = FLUSH_TILES;
    prime = 1'b1;
    @(negedge clk);
    prime = 1'b0;
    flush = 1'b0;
    rst_n = 1'b1;
    #0.1;
    `BZ_CHECK(cmd_valid && cmd_ready, {"command not taken in the first cycle after ", what})
    `BZ_CHECK(!psum_valid || !psum_ready,
              "sums taken before the parameters of their command are loaded")
    drain({"after ", what});
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    writes = 0;
    pooled_writes = 0;
    dones = 0;
    pool_dones = 0;
    cycle = 0;
    accepts = 0;
    tiles_made = 0;
    commands_made = 0;
    pools_made = 0;
    first_open = 0;
    first_pool_open = 0;
    sum_mode = 0;
    force_mode = -1;
    fc_lead = FC_LEAD;
    fc_greedy = 1'b0;
    ignore_hold = $test$plusargs("ignore_hold");
    forget_traffic();
    for (int h = 0; h < HIT_COUNT; h++) hits[h] = 0;
    for (int m = 0; m < 16; m++) pool_modes[m] = 0;
    for (int a = 0; a < GLB_WORDS; a++) begin
      mem[a] = '0;
    end
    flush = 1'b0;
    prime = 1'b0;
    tiles_left = 0;
    ready_percent = 75;
    rd_extra_max = 2;
    glb_cycle = 0;
    last_due = 0;
    psum_gap_percent = 20;
    cmd_gap_percent = 30;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random tiles with backpressure on every port
    tiles_left = RANDOM_TILES;
    drain("random");
    $display("random: %0d passes, %0d pooled tiles, %0d words written, %0d pooled", dones,
             pool_dones, writes, pooled_writes);

    // every pooling mode, on tiles written by passes and on tiles already in the buffer
    for (int m = 0; m < 16; m++) begin
      force_mode = m;
      for (int t = 0; t < SWEEP_TILES; t++) begin
        tiles_left = 1;
        drain("pooling sweep");
      end
    end
    force_mode = -1;
    $display("sweep: %0d passes, %0d pooled tiles, %0d pooled words", dones, pool_dones,
             pooled_writes);

    // flush in mid-traffic, a command and its first sums in the first cycle
    // after the flush, then clean traffic
    tiles_left = FLUSH_TILES;
    repeat (400) @(negedge clk);
    flush = 1'b1;
    tiles_left = 0;
    @(negedge clk);
    `BZ_CHECK(idle && !glb_wr_valid && !glb_rd_valid && !done && !pool_done, "PPU busy after flush")
    restart("flush");

    // reset in mid-traffic, a command in the first cycle after reset
    tiles_left = FLUSH_TILES;
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    tiles_left = 0;
    #0.1;
    `BZ_CHECK(!cmd_ready && !psum_ready, "PPU ready during reset")
    repeat (2) @(negedge clk);
    restart("reset");

    // FC columns that race ahead until the staging bound holds them
    sum_mode = 2;
    fc_lead = MAX_SUMS;
    fc_greedy = 1'b1;
    psum_gap_percent = 0;
    hits[HIT_FC_HELD] = 0;
    tiles_left = LEAD_TILES;
    drain("FC lead");
    $display("FC lead: %0d grants refused by the hold", hits[HIT_FC_HELD]);
    fc_lead = FC_LEAD;
    fc_greedy = 1'b0;

    // two chain words per cycle with long rows and no backpressure
    ready_percent = 100;
    psum_gap_percent = 0;
    cmd_gap_percent = 0;
    sum_mode = 1;
    accepts = 0;
    tiles_left = RATE_COMMANDS;
    drain("rate");
    $display("rate: %0d sum words accepted in %0d cycles", accepts, last_accept - first_accept + 1);
    `BZ_CHECK(last_accept - first_accept + 1 == accepts, "PPU below two chain words per cycle")

    for (int h = 0; h < HIT_COUNT; h++) begin
      $display("corner %s: %0d", hit_e'(h), hits[h]);
      `BZ_CHECK(hits[h] != 0, $sformatf("corner %s never reached", hit_e'(h)))
    end
    for (int m = 0; m < 16; m++) begin
      $display("pooling window %0d stride %0d pad %0d %s: %0d", m / 8 + 2, m / 4 % 2 + 1,
               m / 2 % 2, (m % 2) != 0 ? "average" : "max", pool_modes[m]);
      `BZ_CHECK(pool_modes[m] != 0, "pooling mode never run")
    end

    `BZ_FINISH("tb_bz_ppu")
  end

endmodule
