// Feeder return path that merges GLB read data and immediate words in issue order.
module bz_feed_pipe
  import bz_pkg::*;
#(
    parameter int META_W = 16,
    parameter int DEPTH = 8,
    localparam int WORD_W = META_W + GLB_WORD_W,
    localparam int CREDIT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_flush,
    output logic      [CREDIT_W-1:0] o_free,       // queue entries not yet reserved
    input  logic                     i_issue,
    input  logic      [CREDIT_W-1:0] i_take,       // entries the item reserves
    input  logic                     i_read,
    input  logic                     i_hold,
    input  logic                     i_weave,
    input  logic                     i_block,      // part of a block of ce bus words
    input  logic                     i_commit,     // last read of its block
    input  logic      [         3:0] i_count,      // bus words of the block
    input  logic                     i_fc,         // fully connected position gather
    input  logic      [         1:0] i_weave_log,  // log2 of the woven groups
    input  logic      [         2:0] i_group,      // woven group of this read
    input  logic      [         2:0] i_offset,     // first stored entry it supplies
    input  logic      [  META_W-1:0] i_meta,
    input  glb_word_t                i_imm,
    input  logic                     i_rvalid,
    input  glb_word_t                i_rdata,
    output logic                     o_valid,
    input  logic                     i_ready,
    output logic      [  WORD_W-1:0] o_word,
    output logic                     o_empty
);

  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(DEPTH);

  typedef logic [ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] entries_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] take;
    logic                read;
    logic                hold;
    logic                weave;
    logic                block;
    logic                commit;
    logic [3:0]          count;
    logic                fc;
    logic [1:0]          weave_log;
    logic [2:0]          group;
    logic [2:0]          offset;
    logic [META_W-1:0]   meta;
  } stage_t;

  logic                     valid_r     [GLB_RD_LATENCY];
  stage_t                   stage_r     [GLB_RD_LATENCY];
  glb_word_t                imm_r       [GLB_RD_LATENCY];
  entries_t                 gather_r;
  logic      [CREDIT_W-1:0] credit_r;
  logic                     clear_n;
  logic                     push;
  logic                     pop;
  logic                     fifo_ready;
  logic      [CREDIT_W-1:0] queue_count;
  stage_t                   tail;
  entries_t                 gathered;
  glb_word_t                push_data;

  assign clear_n = rst_n && !i_flush;

  // DELAY LINE
  // Every item waits exactly the read latency, so immediates stay in order
  // with the reads around them.
  always_ff @(posedge clk) begin
    if (!clear_n) begin
      for (int s = 0; s < GLB_RD_LATENCY; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_issue;
      for (int s = 1; s < GLB_RD_LATENCY; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_issue) begin
      stage_r[0] <= '{
          take: i_take,
          read: i_read,
          hold: i_hold,
          weave: i_weave,
          block: i_block,
          commit: i_commit,
          count: i_count,
          fc: i_fc,
          weave_log: i_weave_log,
          group: i_group,
          offset: i_offset,
          meta: i_meta
      };
      imm_r[0] <= i_imm;
    end
    for (int s = 1; s < GLB_RD_LATENCY; s++) begin
      if (valid_r[s-1]) begin
        stage_r[s] <= stage_r[s-1];
        imm_r[s]   <= imm_r[s-1];
      end
    end
  end

  // MERGE
  // A woven word takes one read per channel group. Read c fills the entries
  // whose index is c modulo the group count, from consecutive positions of
  // its stored word, and the last read pushes the finished word. A fully
  // connected word takes one read per position instead, and read j fills
  // entries j ce to j ce + ce - 1. Its first read clears the rest, because
  // the last word of a row can hold fewer positions.
  entries_t read_entries;
  logic [2:0] group_mask;
  logic tail_valid;

  assign tail = stage_r[GLB_RD_LATENCY-1];
  assign tail_valid = valid_r[GLB_RD_LATENCY-1];
  assign read_entries = i_rdata;
  assign group_mask = 3'((1 << tail.weave_log) - 1);

  always_comb begin
    gathered = (tail.fc && tail.group == '0) ? '0 : gather_r;
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      if (tail.fc) begin
        if ((3'(e) >> tail.weave_log) == tail.group) begin
          gathered[e] = read_entries[tail.offset+(3'(e)&group_mask)];
        end
      end else if ((3'(e) & group_mask) == tail.group) begin
        gathered[e] = read_entries[tail.offset+3'(e>>tail.weave_log)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_valid && tail.hold) begin
      gather_r <= gathered;
    end
  end

  // BLOCKS
  // In block order one read of each of the ce groups covers ce bus words.
  // Read c scatters its eight positions into entry c (modulo ce) of every
  // bus word of the block, the last read completes them, and the words after
  // the first leave from a drain register one per cycle. A row outside the
  // data runs through the same steps with zero data.
  localparam int BLOCK_WORDS = ENTRIES_PER_WORD;

  entries_t                           block_source;
  entries_t [        BLOCK_WORDS-1:0] block_r;
  entries_t [        BLOCK_WORDS-1:0] block_words;
  entries_t [        BLOCK_WORDS-2:0] drain_r;
  logic     [$clog2(BLOCK_WORDS)-1:0] drain_left_r;
  logic     [             META_W-1:0] drain_meta_r;
  logic                               drain_push;
  logic                               commit;

  assign block_source = tail.read ? read_entries : '0;
  assign commit = tail_valid && tail.block && tail.commit;

  // Bus word m of a block holds position 8 m / ce + e / ce of group e mod ce
  // in entry e.
  always_comb begin
    block_words = block_r;
    for (int m = 0; m < BLOCK_WORDS; m++) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        if ((3'(e) & group_mask) == tail.group) begin
          block_words[m][e] = block_source[3'((m<<3>>tail.weave_log)+(e>>tail.weave_log))];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_valid && tail.block && !tail.commit) begin
      block_r <= block_words;
    end
  end

  assign drain_push = drain_left_r != '0;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      drain_left_r <= '0;
    end else if (commit) begin
      drain_left_r <= $bits(drain_left_r)'(tail.count - 1'b1);
    end else if (drain_push) begin
      drain_left_r <= drain_left_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      drain_r      <= block_words[BLOCK_WORDS-1:1];
      drain_meta_r <= tail.meta;
    end else if (drain_push) begin
      drain_r <= drain_r >> GLB_WORD_W;
    end
  end

  assign push = drain_push || commit || (tail_valid && !tail.block && !tail.hold);

  always_comb begin
    push_data = imm_r[GLB_RD_LATENCY-1];
    if (drain_push) begin
      push_data = drain_r[0];
    end else if (commit) begin
      push_data = block_words[0];
    end else if (tail.weave) begin
      push_data = gathered;
    end else if (tail.read) begin
      push_data = i_rdata;
    end
  end

  // OUTPUT QUEUE
  bz_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data ({drain_push ? drain_meta_r : tail.meta, push_data}),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_word),
      .o_count(queue_count)
  );

  assign pop = o_valid && i_ready;

  // CREDITS
  // An item reserves at issue the queue entry it will fill, so the GLB data
  // always finds room. The first items of a block reserve the entries of the
  // words that the block pushes later.
  always_ff @(posedge clk) begin
    if (!clear_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + (i_issue ? i_take : '0) - CREDIT_W'(pop);
    end
  end

  assign o_free = FULL_CREDIT - credit_r;
  always_comb begin
    o_empty = credit_r == '0;
    for (int s = 0; s < GLB_RD_LATENCY; s++) begin
      o_empty &= !valid_r[s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!clear_n) i_issue |-> i_take <= o_free);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!clear_n) credit_r <= FULL_CREDIT);

  // Credits cover the queue, every reserving item still in the delay line,
  // the block items waiting for their last read and the words left in the
  // drain.
  logic [CREDIT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] gathered_r;

  always_ff @(posedge clk) begin
    if (!clear_n || commit) begin
      gathered_r <= '0;
    end else if (tail_valid && tail.block) begin
      gathered_r <= gathered_r + tail.take;
    end
  end

  always_comb begin
    in_flight = queue_count + CREDIT_W'(drain_left_r) + gathered_r;
    for (int s = 0; s < GLB_RD_LATENCY; s++) begin
      in_flight += valid_r[s] ? stage_r[s].take : '0;
    end
  end

  a_credit_count :
  assert property (@(posedge clk) disable iff (!clear_n) credit_r == in_flight);

  // A block spaces its rows by ce issue slots and the next pass waits for
  // the drain, so the drain never meets another push.
  a_drain_alone :
  assert property (@(posedge clk) disable iff (!clear_n)
      drain_push |-> !(tail_valid && (tail.commit || (!tail.block && !tail.hold))));

  a_take_matches_push :
  assert property (@(posedge clk) disable iff (!clear_n)
      tail_valid && !tail.block |-> tail.take == CREDIT_W'(!tail.hold));

  a_block_takes :
  assert property (@(posedge clk) disable iff (!clear_n)
      commit |-> CREDIT_W'(tail.count) == gathered_r + tail.take);

  a_block_count :
  assert property (@(posedge clk) disable iff (!clear_n)
      commit |-> tail.count != '0 && 32'(tail.count) <= (1 << tail.weave_log));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!clear_n) push |-> fifo_ready);

  a_read_returns :
  assert property (@(posedge clk) disable iff (!clear_n)
      valid_r[GLB_RD_LATENCY-1] && tail.read |-> i_rvalid);

  // Reads issued before a flush still return, so the check waits them out.
  logic [GLB_RD_LATENCY-1:0] flush_history_r;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_history_r <= '1;
    end else begin
      flush_history_r <= {flush_history_r[GLB_RD_LATENCY-2:0], i_flush};
    end
  end

  a_no_stray_return :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_rvalid && flush_history_r == '0 |-> valid_r[GLB_RD_LATENCY-1] && tail.read);

  a_one_data_source :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_issue |-> !(i_hold && i_weave) && ((i_hold || i_weave) -> i_read) &&
      !(i_block && (i_hold || i_weave)) && (i_commit -> i_block));

  a_group_in_range :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_issue && (i_hold || i_weave || i_block) |->
      32'(i_group) < (i_fc ? 8 >> i_weave_log : 1 << i_weave_log));

  a_fc_not_block :
  assert property (@(posedge clk) disable iff (!clear_n) i_issue && i_fc |-> !i_block);
`endif

endmodule
