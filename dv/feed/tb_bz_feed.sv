// Unit testbench of bz_feed against a word-sequence model of both streams.
`include "bz_tb_util.svh"

module tb_bz_feed;

  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;

  localparam int GLB_WORDS = 1 << GLB_ADDR_W;
  localparam int RANDOM_COMMANDS = 400;
  localparam int FLUSH_COMMANDS = 60;
  localparam int RATE_COMMANDS = 40;
  localparam int MAX_READY_LOW = 8;

  logic                                 clk;
  logic                                 rst_n;

  // DUT
  logic                                 filter_cmd_valid;
  logic                                 filter_cmd_ready;
  bz_filter_cmd_t                       filter_cmd;
  logic                                 ifmap_cmd_valid;
  logic                                 ifmap_cmd_ready;
  bz_ifmap_cmd_t                        ifmap_cmd;
  logic                                 glb_if_valid;
  logic                                 glb_if_ready;
  bz_glb_req_t                          glb_if_req;
  logic                                 glb_if_rvalid;
  glb_word_t                            glb_if_rdata;
  logic                                 glb_flt_valid;
  logic                                 glb_flt_ready;
  bz_glb_req_t                          glb_flt_req;
  logic                                 glb_flt_rvalid;
  glb_word_t                            glb_flt_rdata;
  logic                                 filter_valid;
  logic                                 filter_ready;
  bz_filter_word_t                      filter_word;
  logic                                 ifmap_valid;
  logic                                 ifmap_ready;
  bz_ifmap_word_t                       ifmap_word;
  logic                                 flush;
  logic                                 idle;
  logic                                 filter_pass_read;
  logic            [ GLB_MAX_BANKS-1:0] ring_full;
  logic                                 ring_read_valid;
  logic            [GLB_BANK_IDX_W-1:0] ring_read_slot;

  bz_feed u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_cmd_valid(filter_cmd_valid),
      .o_filter_cmd_ready(filter_cmd_ready),
      .i_filter_cmd      (filter_cmd),
      .i_ifmap_cmd_valid (ifmap_cmd_valid),
      .o_ifmap_cmd_ready (ifmap_cmd_ready),
      .i_ifmap_cmd       (ifmap_cmd),
      .o_glb_if_valid    (glb_if_valid),
      .i_glb_if_ready    (glb_if_ready),
      .o_glb_if_req      (glb_if_req),
      .i_glb_if_rvalid   (glb_if_rvalid),
      .i_glb_if_rdata    (glb_if_rdata),
      .o_glb_flt_valid   (glb_flt_valid),
      .i_glb_flt_ready   (glb_flt_ready),
      .o_glb_flt_req     (glb_flt_req),
      .i_glb_flt_rvalid  (glb_flt_rvalid),
      .i_glb_flt_rdata   (glb_flt_rdata),
      .o_filter_valid    (filter_valid),
      .i_filter_ready    (filter_ready),
      .o_filter          (filter_word),
      .o_ifmap_valid     (ifmap_valid),
      .i_ifmap_ready     (ifmap_ready),
      .o_ifmap           (ifmap_word),
      .o_filter_pass_read(filter_pass_read),
      .i_ring_full       (ring_full),
      .o_ring_read_valid (ring_read_valid),
      .o_ring_read_slot  (ring_read_slot),
      .i_flush           (flush),
      .o_idle            (idle)
  );

  // CLOCK
  // Reset is low from time zero, so that no check sees the random start state.
  initial begin
    rst_n = 1'b0;
    clk   = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_feed", 400000)

  // BEHAVIOURAL GLB
  glb_word_t mem                                                                  [GLB_WORDS];
  int        ready_percent;
  int        if_low_run;
  int        flt_low_run;
  logic      if_ready_draw;
  logic      flt_ready_draw;
  int        extra_latency;  // reads return up to this many cycles late, in order
  int        ring_percent;  // chance per cycle that an empty slot turns full

  // A read taken at clock edge k is returned for the edge given by due,
  // at least GLB_RD_LATENCY later and after the read before it.
  typedef struct {
    glb_addr_t addr;
    int        due;
  } glb_read_t;

  glb_read_t if_reads [$];
  glb_read_t flt_reads[$];
  int        glb_edge;

  function automatic void take_read(ref glb_read_t reads[$], input glb_addr_t addr);
    glb_read_t read;
    read.addr = addr;
    read.due  = glb_edge + GLB_RD_LATENCY + $urandom_range(extra_latency);
    if (reads.size() != 0 && read.due <= reads[$].due) read.due = reads[$].due + 1;
    reads.push_back(read);
  endfunction

  function automatic glb_word_t random_word();
    glb_word_t word;
    for (int i = 0; i < GLB_WORD_W / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction


  initial begin
    forever begin
      @(posedge clk);
      glb_edge++;
      if (!rst_n) begin
        ring_full <= '0;
        if_reads.delete();
        flt_reads.delete();
        glb_if_rvalid  <= 1'b0;
        glb_flt_rvalid <= 1'b0;
        glb_if_ready   <= 1'b0;
        glb_flt_ready  <= 1'b0;
        if_low_run  = 0;
        flt_low_run = 0;
      end else begin
        `BZ_CHECK(!glb_if_valid || (!glb_if_req.we && glb_if_req.wdata == '0),
                  "write on the ifmap read port")
        `BZ_CHECK(!glb_flt_valid || (!glb_flt_req.we && glb_flt_req.wdata == '0),
                  "write on the filter read port")
        if (glb_if_valid && glb_if_ready) ifmap_reads++;
        check_pass_read();
        if (glb_if_valid && glb_if_ready) take_read(if_reads, glb_if_req.addr);
        if (glb_flt_valid && glb_flt_ready) take_read(flt_reads, glb_flt_req.addr);
        glb_if_rvalid  <= 1'b0;
        glb_flt_rvalid <= 1'b0;
        if (if_reads.size() != 0 && if_reads[0].due == glb_edge + 1) begin
          glb_if_rvalid <= 1'b1;
          glb_if_rdata  <= mem[if_reads.pop_front().addr];
        end
        if (flt_reads.size() != 0 && flt_reads[0].due == glb_edge + 1) begin
          glb_flt_rvalid <= 1'b1;
          glb_flt_rdata  <= mem[flt_reads.pop_front().addr];
        end
        // a port is never refused for more than eight cycles
        if_ready_draw  = ($urandom_range(99) < ready_percent) || if_low_run >= MAX_READY_LOW;
        flt_ready_draw = ($urandom_range(99) < ready_percent) || flt_low_run >= MAX_READY_LOW;
        if_low_run     = if_ready_draw ? 0 : if_low_run + 1;
        flt_low_run    = flt_ready_draw ? 0 : flt_low_run + 1;
        glb_if_ready  <= if_ready_draw;
        glb_flt_ready <= flt_ready_draw;

        // Slot flags rise at random and are cleared by the pass-read pulse,
        // after the last read of the pass, so no slot clears while it is read.
        for (int slot = 0; slot < GLB_MAX_BANKS; slot++) begin
          if (filter_pass_read) ring_full[slot] <= 1'b0;
          else if ($urandom_range(99) < ring_percent) ring_full[slot] <= 1'b1;
        end
      end
    end
  end


  // COMMAND GENERATION
  bit short_filter;  // draws only short resident filter passes

  function automatic bz_filter_cmd_t random_filter_cmd();
    bz_filter_cmd_t cmd;
    int ring_words;
    cmd = '0;
    for (int j = 0; j < MAX_COLS; j++) begin
      cmd.cfg.mb[j] = MBLK_W'($urandom);
    end
    cmd.cfg.cols = MAX_COLS'($urandom);
    cmd.cfg.rows = MAX_ROWS'($urandom);
    cmd.rows = ROW_CNT_W'($urandom_range(MAX_ROWS, 1));
    cmd.words = WBLK_WORDS_W'($urandom_range(16, 1));
    cmd.cfg.words = cmd.words;
    cmd.blocks =
        COL_CNT_W'(($urandom_range(3) == 0) ? $urandom_range(MAX_COLS, 1) : $urandom_range(2, 1));
    // depthwise passes: up to three rows, one word, one or two blocks
    if (short_filter) begin
      cmd.rows = ROW_CNT_W'($urandom_range(3, 1));
      cmd.words = 1;
      cmd.cfg.words = cmd.words;
      cmd.blocks = COL_CNT_W'($urandom_range(2, 1));
    end
    cmd.mb_lo = MBLK_W'($urandom);
    cmd.addr = GLB_ADDR_W'($urandom);
    cmd.block_stride = glb_size_t'($urandom_range(600, 1));

    // streamed weights, some rings ending at the top of the buffer
    if (!short_filter && $urandom_range(2) == 0) begin
      cmd.ring = 1'b1;
      cmd.ring_slots = RING_SLOTS_W'($urandom_range(8, 3));
      cmd.ring_base = GLB_ADDR_W'(($urandom_range(3) == 0) ? GLB_MAX_BANKS - int'(cmd.ring_slots) :
                                  $urandom_range(GLB_MAX_BANKS - int'(cmd.ring_slots))) <<
          GLB_BANK_ADDR_W;
      ring_words = int'(cmd.ring_slots) * GLB_BANK_WORDS;
      cmd.addr = cmd.ring_base + GLB_ADDR_W'(($urandom_range(1) == 0) ? ring_words - $urandom_range(
                                             40, 1) : $urandom_range(ring_words - 1));
      cmd.block_stride = glb_size_t'(int'(cmd.rows) * int'(cmd.words));
    end
    return cmd;
  endfunction

  // A nonzero fc_ce draws only fully connected passes with that ce.
  int fc_ce;

  // verilator lint_off UNUSEDSIGNAL
  function automatic bz_ifmap_cmd_t random_ifmap_cmd();
    bz_ifmap_cmd_t cmd;
    glb_word_t random_bits;
    int kind;
    int stored_rows;
    cmd = '0;
    random_bits = random_word();
    cmd.pass = random_bits[$bits(bz_pass_cfg_t)-1:0];
    random_bits = random_word();
    cmd.rows_cfg = random_bits[$bits(bz_rows_cfg_t)-1:0];
    cmd.cols_lo = random_word();
    cmd.cols_hi = random_word();

    // convolution with one or woven groups, depthwise, or fully connected
    kind = (fc_ce != 0) ? 3 : $urandom_range(3);
    cmd.interleaved = kind == 3;
    cmd.pass.mode = (kind == 2) ? PE_MODE_DW : PE_MODE_CONV;
    cmd.pass.ce =
        CE_W'((kind == 1) ? 1 << $urandom_range(3, 1) : (kind == 3) ? 1 << $urandom_range(3) : 1);

    cmd.base = GLB_ADDR_W'($urandom);
    cmd.pitch = IMG_W'($urandom_range(4, 1));
    cmd.h_first = IMG_W'($urandom_range(3));
    cmd.h_data_lo = cmd.h_first + IMG_W'($urandom_range(2));
    stored_rows = $urandom_range(12, 1);
    cmd.h_data_hi = cmd.h_data_lo + IMG_W'(stored_rows - 1);
    cmd.group_pitch = glb_size_t'((stored_rows + $urandom_range(3)) * cmd.pitch);
    cmd.g_lo = GROUP_W'($urandom_range(5));
    cmd.g_hi = cmd.g_lo + GROUP_W'($urandom_range(3));
    for (int n = 0; n < 2; n++) begin
      cmd.h_lo[n] = IMG_W'($urandom_range(16, 1));
      cmd.h_hi[n] = ($urandom_range(7) == 0) ? cmd.h_lo[n] - 1'b1 :
          cmd.h_lo[n] + IMG_W'($urandom_range(5));
    end
    cmd.words = IMG_W'($urandom_range(((kind == 1) ? int'(cmd.pass.ce) : 2) * cmd.pitch + 1, 1));

    // A depthwise group's rows lie inside the tile's interval 1, the first
    // group starting at h_lo[0] and the last ending at h_hi[0].
    if (kind == 2) begin
      int first;
      int last;
      cmd.h_lo[1] = IMG_W'($urandom_range(16, 1));
      cmd.h_hi[1] = cmd.h_lo[1] + IMG_W'($urandom_range(8));
      first = $urandom_range(int'(cmd.h_hi[1]), int'(cmd.h_lo[1]));
      last = $urandom_range(int'(cmd.h_hi[1]), int'(cmd.h_lo[1]));
      if (cmd.g_lo == cmd.g_hi && first > last) begin
        int swap = first;
        first = last;
        last  = swap;
      end
      cmd.h_lo[0] = IMG_W'(first);
      cmd.h_hi[0] = IMG_W'(last);
    end

    // a fully connected row holds the pass's entries of every position
    if (kind == 3) begin
      if (fc_ce != 0) begin
        cmd.pass.ce = CE_W'(fc_ce);
        cmd.g_hi = cmd.g_lo + GROUP_W'($urandom_range(MAX_ROWS - 1));
      end
      cmd.pass.npos =
          IMG_W'(($urandom_range(3) == 0) ? $urandom_range(3, 1) : $urandom_range(40, 1));
      cmd.words = IMG_W'((int'(cmd.pass.npos) * int'(cmd.pass.ce) + 7) / 8);
      cmd.pitch = IMG_W'(((int'(cmd.g_hi) + 1) * int'(cmd.pass.ce) + 7) / 8 + $urandom_range(1));
    end

    // woven passes draw a legal window and channel-group count, because the
    // order they are sent in depends on both
    if (kind == 1) begin
      cmd.pass.p4 = P4_W'($urandom_range(MAX_P4, 1));
      cmd.pass.s = KERNEL_W'($urandom_range(
          (12 / int'(cmd.pass.ce) + 1 < 16 / int'(cmd.pass.ce)) ?
          12 / int'(cmd.pass.ce) + 1 : 16 / int'(cmd.pass.ce),
          1
      ));
    end
    return cmd;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CORNER COUNTS
  typedef enum int {
    HIT_SEVERAL_BLOCKS,
    HIT_WOVEN_WORD,
    HIT_BLOCK_WORD,
    HIT_PARTIAL_BLOCK,
    HIT_FC_ROW,
    HIT_FC_PARTIAL_WORD,
    HIT_FC_PAIR_INSIDE_WORD,
    HIT_RING_WRAP,
    HIT_RING_READ,
    HIT_PASS_READ,
    HIT_DEPTHWISE_ROW,
    HIT_PADDING_ROW,
    HIT_PAST_ROW_END,
    HIT_EMPTY_INTERVAL,
    HIT_DEPTHWISE_FIRST,
    HIT_DEPTHWISE_MIDDLE,
    HIT_COUNT
  } hit_e;

  int              hits               [HIT_COUNT];

  // REFERENCE SEQUENCES
  bz_filter_word_t filter_expect      [        $];
  bz_ifmap_word_t  ifmap_expect       [        $];
  int              filter_cost;
  int              ifmap_cost;
  int              ifmap_reads;
  int              ifmap_reads_expect;

  // A woven pass is sent in blocks of ce bus words per row when the pixels
  // a PE can run ahead of its column neighbour, p4 (S + 7 - 16 / ce), fit
  // the 16 psum words.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit block_order(bz_ifmap_cmd_t cmd);
    int ce;
    ce = int'(cmd.pass.ce);
    if (cmd.interleaved || cmd.pass.mode != PE_MODE_CONV || !(ce inside {2, 4, 8})) return 0;
    return int'(cmd.pass.p4) * (int'(cmd.pass.s) + 7 - 16 / ce) <= 16;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic void expect_filter(bz_filter_cmd_t cmd);
    bz_filter_word_t word;
    word = '0;
    word.kind = NOC_CFG;
    word.data = GLB_WORD_W'(cmd.cfg);
    filter_expect.push_back(word);
    word = '0;
    word.kind = NOC_MARK;
    filter_expect.push_back(word);
    // A pass takes its two header items and one cycle to reload the command.
    // The command is held until its configuration word leaves the order
    // queue, two cycles after its first read issues at the earliest, so a
    // pass of one read takes as long as one of two.
    filter_cost += 3 + ((cmd.rows == 1 && cmd.blocks == 1 && cmd.words == 1) ? 1 : 0);
    if (cmd.blocks > 1) hits[HIT_SEVERAL_BLOCKS]++;
    filter_pass_reads.push_back(int'(cmd.words) * int'(cmd.blocks) * int'(cmd.rows));
    filter_pass_cmds.push_back(cmd);
    // A streamed pass is read block by block, a resident one word by word.
    for (int outer = 0; outer < (cmd.ring ? int'(cmd.blocks) : int'(cmd.words)); outer++) begin
      for (int middle = 0; middle < (cmd.ring ? int'(cmd.words) : int'(cmd.blocks)); middle++) begin
        for (int i = 0; i < int'(cmd.rows); i++) begin
          int k;
          int b;
          int offset;
          int ring_words;
          glb_addr_t addr;
          k = cmd.ring ? middle : outer;
          b = cmd.ring ? outer : middle;
          offset = int'(cmd.addr) + b * int'(cmd.block_stride) + i * int'(cmd.words) + k;
          addr = GLB_ADDR_W'(offset);
          if (cmd.ring) begin
            ring_words = int'(cmd.ring_slots) * GLB_BANK_WORDS;
            offset -= int'(cmd.ring_base);
            if (offset >= ring_words) hits[HIT_RING_WRAP]++;
            addr = GLB_ADDR_W'(int'(cmd.ring_base) + offset % ring_words);
          end
          word = '0;
          word.kind = NOC_DATA;
          word.row_tag = ROW_IDX_W'(i);
          word.col_tag = cmd.mb_lo + MBLK_W'(b);
          word.data = mem[addr];
          filter_expect.push_back(word);
          filter_cost++;
        end
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ENTRY_W-1:0] stored_entry(bz_ifmap_cmd_t cmd, int group, int h,
                                                      int position);
    int word_index;
    glb_addr_t addr;
    word_index = position / ENTRIES_PER_WORD;
    if (h < int'(cmd.h_data_lo) || h > int'(cmd.h_data_hi) || word_index >= int'(cmd.pitch)) begin
      return '0;
    end
    addr = GLB_ADDR_W'(int'(cmd.base) + group * int'(cmd.group_pitch) +
                       (h - int'(cmd.h_first)) * int'(cmd.pitch) + word_index);
    return mem[addr][(position%ENTRIES_PER_WORD)*ENTRY_W+:ENTRY_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A pass keeps its command until its marker has left the order queue. The
  // marker leaves two cycles after it issues and the generator sees that in
  // the next cycle, so the command is released three cycles after the marker.
  function automatic void expect_ifmap_pass(bz_ifmap_cmd_t cmd);
    int pass_start;
    pass_start = ifmap_cost;
    expect_ifmap(cmd);
    if (ifmap_cost - pass_start < 6 + 3) ifmap_cost = pass_start + 6 + 3;
  endfunction

  function automatic void expect_ifmap(bz_ifmap_cmd_t cmd);
    bz_ifmap_word_t word;
    logic woven;
    int ce;
    int position;
    int blocks;
    woven = !cmd.interleaved && cmd.pass.mode == PE_MODE_CONV;
    ce = woven ? int'(cmd.pass.ce) : 1;

    for (int i = 0; i < 4; i++) begin
      word = '0;
      word.kind = NOC_CFG;
      word.cfg = noc_cfg_e'(i);
      word.data = (i == 0) ? GLB_WORD_W'(cmd.pass) : (i == 1) ? GLB_WORD_W'(cmd.rows_cfg) :
          (i == 2) ? cmd.cols_lo : cmd.cols_hi;
      ifmap_expect.push_back(word);
    end
    word = '0;
    word.kind = NOC_MARK;
    ifmap_expect.push_back(word);
    // The header follows the previous pass through the order queue, and the
    // command register is reloaded in one idle cycle.
    ifmap_cost += 5 + 1;
    if (cmd.pass.mode != PE_MODE_DW && (cmd.h_hi[0] < cmd.h_lo[0] || cmd.h_hi[1] < cmd.h_lo[1]))
      hits[HIT_EMPTY_INTERVAL]++;

    if (cmd.interleaved) begin
      expect_fc(cmd);
      return;
    end

    blocks = block_order(cmd) ? (int'(cmd.words) + ce - 1) / ce : int'(cmd.words);
    for (int j = 0; j < blocks; j++) begin
      for (int g = int'(cmd.g_lo); g <= int'(cmd.g_hi); g++) begin
        for (int n = 0; n < 2; n++) begin
          int lo = int'(cmd.h_lo[n]);
          int hi = int'(cmd.h_hi[n]);
          // a depthwise group has one interval of its own
          if (cmd.pass.mode == PE_MODE_DW) begin
            lo = int'(cmd.h_lo[g==int'(cmd.g_lo)?0 : 1]);
            hi = (n == 1) ? lo - 1 : int'(cmd.h_hi[g==int'(cmd.g_hi)?0 : 1]);
            if (n == 0 && g == int'(cmd.g_lo) && g != int'(cmd.g_hi)) hits[HIT_DEPTHWISE_FIRST]++;
            if (n == 0 && g != int'(cmd.g_lo) && g != int'(cmd.g_hi)) hits[HIT_DEPTHWISE_MIDDLE]++;
          end
          for (int h = lo; h <= hi; h++) begin
            int first;
            int last;
            bit data_row;
            first = block_order(cmd) ? j * ce : j;
            last  = block_order(cmd) ? j * ce + ce - 1 : j;
            if (last >= int'(cmd.words)) last = int'(cmd.words) - 1;
            data_row = h >= int'(cmd.h_data_lo) && h <= int'(cmd.h_data_hi);
            for (int k = first; k <= last; k++) begin
              word         = '0;
              word.kind    = NOC_DATA;
              word.row_tag = GROUP_W'(g);
              word.col_grp = (cmd.pass.mode == PE_MODE_DW) ? GROUP_W'(g) : '0;
              word.col_row = IMG_W'(h);
              for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
                position = (k * ENTRIES_PER_WORD + e) / ce;
                word.data[e*ENTRY_W+:ENTRY_W] = stored_entry(
                    cmd, (g - int'(cmd.g_lo)) * ce + (k * ENTRIES_PER_WORD + e) % ce, h, position);
              end
              ifmap_expect.push_back(word);
              if (!data_row) begin
                hits[HIT_PADDING_ROW]++;
              end else if (k / ce >= int'(cmd.pitch)) begin
                hits[HIT_PAST_ROW_END]++;
              end else if (block_order(cmd)) begin
                hits[HIT_BLOCK_WORD]++;
              end else if (ce > 1) begin
                hits[HIT_WOVEN_WORD]++;
              end else if (cmd.pass.mode == PE_MODE_DW) begin
                hits[HIT_DEPTHWISE_ROW]++;
              end
              if (!block_order(cmd)) begin
                ifmap_cost += (data_row && k / ce < int'(cmd.pitch)) ? ce : 1;
                ifmap_reads_expect += (data_row && k / ce < int'(cmd.pitch)) ? ce : 0;
              end
            end
            // A block row takes ce issue slots and reads each group once.
            if (block_order(cmd)) begin
              ifmap_cost += ce;
              ifmap_reads_expect += (data_row && j < int'(cmd.pitch)) ? ce : 0;
              if (last - first + 1 < ce) hits[HIT_PARTIAL_BLOCK]++;
            end
          end
        end
      end
    end
    // The next pass waits for the drain of the last block, whose words are
    // read back from the lane memories one cycle after its last read.
    if (block_order(cmd) && blocks != 0) begin
      ifmap_cost += int'(cmd.words) - (blocks - 1) * ce + 1;
    end
  endfunction

  // Every row gets the tile's positions, ce entries of its pair each, in
  // bus words of 8 / ce positions, word k to every row before word k + 1.
  // verilator lint_off UNUSEDSIGNAL
  function automatic void expect_fc(bz_ifmap_cmd_t cmd);
    bz_ifmap_word_t word;
    int ce;
    int npos;
    int per_word;
    ce = int'(cmd.pass.ce);
    npos = int'(cmd.pass.npos);
    per_word = ENTRIES_PER_WORD / ce;
    for (int k = 0; k < int'(cmd.words); k++) begin
      for (int g = int'(cmd.g_lo); g <= int'(cmd.g_hi); g++) begin
        int positions;
        word         = '0;
        word.kind    = NOC_DATA;
        word.row_tag = GROUP_W'(g);
        for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
          int position;
          int entry;
          glb_addr_t addr;
          position = (k * ENTRIES_PER_WORD + e) / ce;
          entry = g * ce + (k * ENTRIES_PER_WORD + e) % ce;
          if (position < npos) begin
            addr = GLB_ADDR_W'(int'(cmd.base) + position * int'(cmd.pitch) +
                               entry / ENTRIES_PER_WORD);
            word.data[e*ENTRY_W+:ENTRY_W] = mem[addr][(entry%ENTRIES_PER_WORD)*ENTRY_W+:ENTRY_W];
          end
        end
        ifmap_expect.push_back(word);
        positions = npos - k * per_word;
        if (positions > per_word) positions = per_word;
        ifmap_cost += positions;
        ifmap_reads_expect += positions;
        hits[HIT_FC_ROW]++;
        if (positions < per_word) hits[HIT_FC_PARTIAL_WORD]++;
        if ((g * ce) % ENTRIES_PER_WORD != 0) hits[HIT_FC_PAIR_INSIDE_WORD]++;
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // PASS READ PULSE
  logic           checking;

  // The pulse of a filter command follows the GLB handshake of its last
  // read by exactly one cycle.
  int             filter_pass_reads [$];  // reads of every accepted command, in order
  bz_filter_cmd_t filter_pass_cmds  [$];
  int             filter_reads_done;
  logic           pass_read_due;

  // A streamed read needs the full flag of its slot, and the reported slot
  // must never lie above a slot that is still read. The order is checked
  // for passes that leave a slot of the ring unused, so ring positions do
  // not alias.
  // verilator lint_off UNUSEDSIGNAL
  function automatic void check_ring_read(bz_filter_cmd_t cmd, glb_addr_t addr);
    int slots;
    int first;
    int slot;
    int reported;
    slots = int'(cmd.ring_slots);
    first = (int'(cmd.addr) - int'(cmd.ring_base)) / GLB_BANK_WORDS;
    slot = (int'(addr) - int'(cmd.ring_base)) / GLB_BANK_WORDS;
    reported = int'(ring_read_slot);
    `BZ_CHECK(ring_full[slot], $sformatf("filter read of ring slot %0d before it is full", slot))
    `BZ_CHECK(ring_read_valid, "streamed read without a reported slot")
    if (int'(cmd.blocks) * int'(cmd.block_stride) <= (slots - 1) * GLB_BANK_WORDS) begin
      `BZ_CHECK((slot - first + slots) % slots >= (reported - first + slots) % slots,
                $sformatf("read of ring slot %0d below the reported slot %0d", slot, reported))
      hits[HIT_RING_READ]++;
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  task automatic check_pass_read();
    if (!checking) begin
      pass_read_due = 1'b0;
      return;
    end
    `BZ_CHECK(filter_pass_read == pass_read_due, $sformatf("pass-read pulse is %0b, expected %0b",
                                                           filter_pass_read, pass_read_due))
    if (filter_pass_read) hits[HIT_PASS_READ]++;
    pass_read_due = 1'b0;
    if (glb_flt_valid && glb_flt_ready) begin
      if (filter_pass_reads.size() == 0) begin
        `BZ_CHECK(0, "filter read without a command")
      end else begin
        if (filter_pass_cmds[0].ring) check_ring_read(filter_pass_cmds[0], glb_flt_req.addr);
        filter_reads_done++;
        if (filter_reads_done == filter_pass_reads[0]) begin
          pass_read_due = 1'b1;
          filter_reads_done = 0;
          void'(filter_pass_reads.pop_front());
          void'(filter_pass_cmds.pop_front());
        end
      end
    end
  endtask

  // COMMAND DRIVERS
  bz_filter_cmd_t filter_queue                                               [$];
  bz_ifmap_cmd_t  ifmap_queue                                                [$];
  int             command_gap_percent;
  logic           prime;  // present a command in the first cycle after reset

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      filter_cmd_valid <= 1'b0;
      ifmap_cmd_valid  <= 1'b0;
      if (!rst_n && prime) begin
        filter_cmd_valid <= 1'b1;
        filter_cmd       <= filter_queue.pop_front();
        ifmap_cmd_valid  <= 1'b1;
        ifmap_cmd        <= ifmap_queue.pop_front();
      end
    end else begin
      if (filter_cmd_valid && filter_cmd_ready) begin
        expect_filter(filter_cmd);
      end
      if (ifmap_cmd_valid && ifmap_cmd_ready) begin
        expect_ifmap_pass(ifmap_cmd);
      end

      if (!filter_cmd_valid || filter_cmd_ready) begin
        filter_cmd_valid <= 1'b0;
        if (filter_queue.size() != 0 && $urandom_range(99) >= command_gap_percent) begin
          filter_cmd_valid <= 1'b1;
          filter_cmd       <= filter_queue.pop_front();
        end
      end
      if (!ifmap_cmd_valid || ifmap_cmd_ready) begin
        ifmap_cmd_valid <= 1'b0;
        if (ifmap_queue.size() != 0 && $urandom_range(99) >= command_gap_percent) begin
          ifmap_cmd_valid <= 1'b1;
          ifmap_cmd       <= ifmap_queue.pop_front();
        end
      end
    end
  end

  // SINK AND CHECK
  int errors;
  int sink_percent;
  int filter_words;
  int ifmap_words;
  int filter_first;
  int filter_last;
  int ifmap_first;
  int ifmap_last;
  int cycle;

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        filter_ready <= 1'b0;
        ifmap_ready  <= 1'b0;
      end else begin
        if (checking && filter_valid && filter_ready) begin
          if (filter_expect.size() == 0) begin
            `BZ_CHECK(0, "filter word without a command")
          end else begin
            `BZ_CHECK(filter_word == filter_expect[0], $sformatf(
                      "filter word %0d: got kind %0d row %0d col %0d data %h, want kind %0d row %0d col %0d data %h",
                      filter_words,
                      filter_word.kind,
                      filter_word.row_tag,
                      filter_word.col_tag,
                      filter_word.data,
                      filter_expect[0].kind,
                      filter_expect[0].row_tag,
                      filter_expect[0].col_tag,
                      filter_expect[0].data
                      ))
            void'(filter_expect.pop_front());
          end
          if (filter_words == 0) filter_first = cycle;
          filter_last = cycle;
          filter_words++;
        end
        if (checking && ifmap_valid && ifmap_ready) begin
          if (ifmap_expect.size() == 0) begin
            `BZ_CHECK(0, "ifmap word without a command")
          end else begin
            `BZ_CHECK(ifmap_word == ifmap_expect[0], $sformatf(
                      "ifmap word %0d: got kind %0d cfg %0d g %0d grp %0d h %0d data %h, want kind %0d cfg %0d g %0d grp %0d h %0d data %h",
                      ifmap_words,
                      ifmap_word.kind,
                      ifmap_word.cfg,
                      ifmap_word.row_tag,
                      ifmap_word.col_grp,
                      ifmap_word.col_row,
                      ifmap_word.data,
                      ifmap_expect[0].kind,
                      ifmap_expect[0].cfg,
                      ifmap_expect[0].row_tag,
                      ifmap_expect[0].col_grp,
                      ifmap_expect[0].col_row,
                      ifmap_expect[0].data
                      ))
            void'(ifmap_expect.pop_front());
          end
          if (ifmap_words == 0) ifmap_first = cycle;
          ifmap_last = cycle;
          ifmap_words++;
        end
        filter_ready <= $urandom_range(99) < sink_percent;
        ifmap_ready  <= $urandom_range(99) < sink_percent;
      end
    end
  end

  // SEQUENCES
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    filter_expect.delete();
    ifmap_expect.delete();
    filter_pass_reads.delete();
    filter_pass_cmds.delete();
    filter_reads_done = 0;
    rst_n = 1'b1;
  endtask

  task automatic queue_commands(int count);
    for (int c = 0; c < count; c++) begin
      filter_queue.push_back(random_filter_cmd());
      ifmap_queue.push_back(random_ifmap_cmd());
    end
  endtask

  task automatic drain(string phase);
    int wait_cycles;
    wait_cycles = 0;
    while ((filter_queue.size() != 0 || ifmap_queue.size() != 0 || filter_cmd_valid ||
            ifmap_cmd_valid || filter_expect.size() != 0 || ifmap_expect.size() != 0 ||
            !idle) && wait_cycles < 200000) begin
      @(posedge clk);
      wait_cycles++;
    end
    `BZ_CHECK(wait_cycles < 200000, {phase, ": streams did not drain"})
    `BZ_CHECK(idle, {phase, ": o_idle low after the last word"})
    `BZ_CHECK(ifmap_reads == ifmap_reads_expect, $sformatf("%s: %0d ifmap reads, expected %0d",
                                                           phase, ifmap_reads, ifmap_reads_expect))
    $display("%s: %0d ifmap reads", phase, ifmap_reads);
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    cycle = 0;
    checking = 1'b1;
    pass_read_due = 1'b0;
    filter_reads_done = 0;
    fc_ce = 0;
    glb_edge = 0;
    extra_latency = 4;
    for (int h = 0; h < HIT_COUNT; h++) hits[h] = 0;
    for (int a = 0; a < GLB_WORDS; a++) begin
      mem[a] = random_word();
    end
    flush = 1'b0;
    prime = 1'b0;
    ready_percent = 70;
    sink_percent = 70;
    ring_percent = 20;
    command_gap_percent = 30;
    apply_reset();

    // random traffic with GLB and sink backpressure
    queue_commands(RANDOM_COMMANDS);
    drain("random");
    $display("random traffic: %0d filter and %0d ifmap words", filter_words, ifmap_words);

    // flush in mid-traffic, then clean traffic
    queue_commands(FLUSH_COMMANDS);
    repeat (300) @(negedge clk);
    // A command offered in the flush cycle is dropped by the feeder and by
    // the driver alike.
    checking = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    filter_queue.delete();
    ifmap_queue.delete();
    filter_expect.delete();
    ifmap_expect.delete();
    filter_pass_reads.delete();
    filter_pass_cmds.delete();
    filter_reads_done = 0;
    ifmap_reads = 0;
    ifmap_reads_expect = 0;
    `BZ_CHECK(idle && !filter_valid && !ifmap_valid, "stream still busy after flush")
    `BZ_CHECK(filter_cmd_ready && ifmap_cmd_ready,
              "command ready low in the first cycle after flush")
    checking = 1'b1;
    queue_commands(FLUSH_COMMANDS);
    drain("after flush");

    // reset in mid-traffic, a command in the first cycle after reset
    queue_commands(FLUSH_COMMANDS);
    repeat (200) @(negedge clk);
    checking = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    `BZ_CHECK(!filter_cmd_ready && !ifmap_cmd_ready, "command ready during reset")
    @(negedge clk);
    filter_queue.delete();
    ifmap_queue.delete();
    filter_expect.delete();
    ifmap_expect.delete();
    filter_pass_reads.delete();
    filter_pass_cmds.delete();
    filter_reads_done = 0;
    ifmap_reads = 0;
    ifmap_reads_expect = 0;
    checking = 1'b1;
    command_gap_percent = 0;
    queue_commands(FLUSH_COMMANDS);
    prime = 1'b1;
    @(negedge clk);
    prime = 1'b0;
    rst_n = 1'b1;
    #0.1;
    `BZ_CHECK(filter_cmd_valid && ifmap_cmd_valid, "no command in the first cycle after reset")
    `BZ_CHECK(!filter_cmd_ready && !ifmap_cmd_ready, "command ready in the first cycle after reset")
    @(negedge clk);
    `BZ_CHECK(filter_cmd_ready && ifmap_cmd_ready,
              "command not taken in the second cycle after reset")
    drain("after reset");

    // rate with an always-ready GLB and sink and queued commands
    ready_percent = 100;
    extra_latency = 0;
    sink_percent  = 100;
    ring_percent  = 100;
    repeat (4) @(negedge clk);
    filter_words = 0;
    ifmap_words  = 0;
    filter_cost  = 0;
    // The first word of the window is a header word and the last one a read,
    // which spends the read latency once.
    ifmap_cost   = GLB_RD_LATENCY;
    queue_commands(RATE_COMMANDS);
    drain("rate");
    $display(
        "rate: filter %0d words in %0d cycles (%0d issue slots), ifmap %0d words in %0d cycles (%0d issue slots)",
        filter_words, filter_last - filter_first + 1, filter_cost, ifmap_words,
        ifmap_last - ifmap_first + 1, ifmap_cost);
    `BZ_CHECK(filter_last - filter_first + 1 <= filter_cost,
              "filter stream below one word per cycle")
    `BZ_CHECK(ifmap_last - ifmap_first + 1 <= ifmap_cost, "ifmap stream below its issue rate")

    // short filter passes back to back, whose pass changes wait for no read
    repeat (4) @(negedge clk);
    filter_words = 0;
    ifmap_words  = 0;
    filter_cost  = 0;
    ifmap_cost   = GLB_RD_LATENCY;
    short_filter = 1'b1;
    queue_commands(RATE_COMMANDS);
    drain("filter pass change");
    short_filter = 1'b0;
    $display("filter pass change: %0d words in %0d cycles (%0d issue slots)", filter_words,
             filter_last - filter_first + 1, filter_cost);
    `BZ_CHECK(filter_last - filter_first + 1 <= filter_cost,
              "short filter passes slower than their header, reload and reads")

    // fully connected rows with ce = 8, one bus word per cycle
    repeat (4) @(negedge clk);
    filter_words = 0;
    ifmap_words  = 0;
    filter_cost  = 0;
    // The first word of the window is a header word and the last one a read,
    // which spends the read latency once.
    ifmap_cost   = GLB_RD_LATENCY;
    fc_ce        = MAX_CE;
    queue_commands(RATE_COMMANDS);
    drain("fc rate");
    fc_ce = 0;
    $display("fc rate: ifmap %0d words in %0d cycles (%0d issue slots)", ifmap_words,
             ifmap_last - ifmap_first + 1, ifmap_cost);
    `BZ_CHECK(ifmap_last - ifmap_first + 1 <= ifmap_cost,
              "fully connected ifmap stream below one word per cycle")

    for (int h = 0; h < HIT_COUNT; h++) begin
      $display("corner %s: %0d", hit_e'(h), hits[h]);
      `BZ_CHECK(hits[h] != 0, $sformatf("corner %s never reached", hit_e'(h)))
    end

    `BZ_FINISH("tb_bz_feed")
  end

endmodule
