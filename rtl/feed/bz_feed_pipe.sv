// Feeder return path that merges GLB read data and immediate words in issue order.
module bz_feed_pipe
  import bz_pkg::*;
#(
    parameter int META_W = 16,
    parameter int DEPTH = 16,
    parameter int ORDER_DEPTH = 8,
    parameter bit WOVEN = 1'b1,  // gathers and blocks
    localparam int WORD_W = META_W + GLB_WORD_W,
    localparam int CREDIT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_flush,
    output logic      [CREDIT_W-1:0] o_free,       // queue entries not yet reserved
    output logic                     o_room,       // the order queue takes an item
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
    input  glb_word_t                i_imm,        // data of the item at the head without a read
    input  logic                     i_rvalid,
    input  glb_word_t                i_rdata,
    output logic                     o_valid,
    input  logic                     i_ready,
    output logic      [  WORD_W-1:0] o_word,
    output logic                     o_empty,
    output logic                     o_head_pop,
    output logic      [  META_W-1:0] o_head_meta
);

  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(DEPTH);
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int FLIGHT_W = ORDER_COUNT_W + 2;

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

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // ORDER QUEUE
  // Every item waits here in issue order, in one register-file macro. Reads leave with their GLB data, which returns in
  // order but after a varying delay, and items without a read leave as soon
  // as they reach the head. The three queues of the pipe keep their heads at
  // the macro read port, where an item shows two cycles after its push. The
  // GLB returns no read earlier than that, so a stream of reads alone still
  // finds every read at the head when its data arrives.
  stage_t                     order_in;
  stage_t                     queued;
  stage_t                     tail;
  logic                       order_push;
  logic                       order_valid;
  logic                       order_pop;
  logic   [ORDER_COUNT_W-1:0] order_count;

  assign order_in = '{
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
  assign order_push = i_issue;

  bz_fifo_rf #(
      .WIDTH    ($bits(stage_t)),
      .DEPTH    (ORDER_DEPTH),
      .FLOP_HEAD(1'b0)
  ) u_order (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(order_push),
      .o_ready(o_room),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (queued),
      .o_count(order_count)
  );

  // A plain stream ties the fields it never sets, so that the gather and
  // block logic behind the macro is removed in synthesis.
  always_comb begin
    tail = queued;
    if (!WOVEN) begin
      tail.hold      = 1'b0;
      tail.weave     = 1'b0;
      tail.block     = 1'b0;
      tail.commit    = 1'b0;
      tail.count     = '0;
      tail.fc        = 1'b0;
      tail.weave_log = '0;
      tail.group     = '0;
      tail.offset    = '0;
    end
  end

  // RETURNED DATA
  // Reads issued before a flush still return, so their data is dropped by
  // count. A return that finds its read at the head is used at once, and
  // one that arrives behind items still waiting is kept in the return queue.
  // At most ORDER_DEPTH reads are queued, so the return queue never fills.
  logic      [FLIGHT_W-1:0] pending_r;  // reads since the last flush, not returned
  logic      [FLIGHT_W-1:0] stale_r;  // reads from before the last flush, not returned
  logic                     fresh;
  logic                     issued_read;
  logic                     return_valid;
  logic                     return_held;  // the return queue holds data, shown or not
  glb_word_t                return_data;
  logic                     return_push;
  logic                     return_pop;
  logic                     return_ready;
  logic                     data_valid;
  glb_word_t                data;
  logic                     head_push;
  logic                     drain_push;
  logic                     tail_valid;

  assign fresh = i_rvalid && stale_r == '0;
  assign issued_read = i_issue && i_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      stale_r   <= '0;
    end else if (i_flush) begin
      pending_r <= '0;
      stale_r   <= stale_r + pending_r + FLIGHT_W'(issued_read) - FLIGHT_W'(i_rvalid);
    end else begin
      pending_r <= pending_r + FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);
      stale_r   <= stale_r - FLIGHT_W'(i_rvalid && !fresh);
    end
  end

  // A return that arrives while older data is still in the return queue
  // waits behind it, even in the cycle where that data is not shown yet.
  assign data_valid = return_valid || (fresh && !return_held);
  assign data = return_valid ? return_data : i_rdata;
  assign return_push = fresh && !(return_pop && !return_held);

  logic [ORDER_COUNT_W-1:0] return_count;

  assign return_held = return_count != '0;

  bz_fifo_rf #(
      .WIDTH    (GLB_WORD_W),
      .DEPTH    (ORDER_DEPTH),
      .FLOP_HEAD(1'b0)
  ) u_return (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(return_push),
      .o_ready(return_ready),
      .i_data (i_rdata),
      .o_valid(return_valid),
      .i_ready(return_pop && return_valid),
      .o_data (return_data),
      .o_count(return_count)
  );

  // HEAD
  // An item that pushes on its own waits while the drain of a block still
  // pushes, because the queue takes one word per cycle.
  assign head_push   = !tail.block && !tail.hold;
  assign tail_valid  = order_valid && (!tail.read || data_valid) && !(head_push && drain_push);
  assign order_pop   = tail_valid;
  assign return_pop  = tail_valid && tail.read;

  assign o_head_pop  = order_pop;
  assign o_head_meta = tail.meta;

  // MERGE
  // A woven word takes one read per channel group. Read c fills the entries
  // whose index is c modulo the group count, from consecutive positions of
  // its stored word, and the last read pushes the finished word. A fully
  // connected word takes one read per position instead, and read j fills
  // entries j ce to j ce + ce - 1. Its first read clears the rest, because
  // the last word of a row can hold fewer positions.
  entries_t       read_entries;
  entries_t       gather_r;
  entries_t       gathered;
  logic     [2:0] group_mask;

  assign read_entries = data;
  assign group_mask   = 3'((1 << tail.weave_log) - 1);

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
  // Bus word m of a block holds position 8 m / ce + e / ce of group e mod ce
  // in entry e, so read c scatters its eight positions over every word of
  // the block. Entry e of word m is kept in lane (e + m) mod 8 at address m,
  // which puts the eight positions of a read in eight different lanes for
  // every woven ce, so each lane memory takes one write per read. After
  // the last read the words are read back one per cycle, all lanes at one
  // address, and rotated into place. The two halves of the lanes take
  // alternate blocks, so the next row writes while this one drains. A row
  // outside the data runs through the same steps with zero data.
  localparam int ENTRY_LANES = ENTRIES_PER_WORD;
  localparam int LANE_W = ENTRY_W;
  localparam int INDEX_W = $clog2(ENTRY_LANES);
  localparam int LEFT_W = $clog2(ENTRY_LANES + 1);

  entries_t                                block_source;
  logic                                    commit;
  logic                                    block_half_r;  // lane half of the block being written
  logic                                    drain_half_r;
  logic     [    INDEX_W-1:0]              drain_word_r;
  logic     [     LEFT_W-1:0]              drain_left_r;  // words of the block still to read
  logic     [     META_W-1:0]              drain_meta_r;
  logic                                    drain_read;
  logic                                    drain_busy;
  logic                                    read_valid_r;  // a block word leaves the lanes
  logic     [    INDEX_W-1:0]              read_word_r;
  logic     [     META_W-1:0]              read_meta_r;
  entries_t                                lane_wdata;
  logic     [ENTRY_LANES-1:0][INDEX_W-1:0] lane_word;
  entries_t                                lane_rdata;
  entries_t                                block_word;

  assign block_source = tail.read ? read_entries : '0;
  assign commit = tail_valid && tail.block && tail.commit;
  assign drain_read = drain_left_r != '0;
  assign drain_busy = drain_read || read_valid_r;
  assign drain_push = drain_busy;

  // Position p of read c belongs to word p / (8 / ce), entry c + (p mod (8 /
  // ce)) ce.
  always_comb begin
    logic [INDEX_W-1:0] word;
    logic [INDEX_W-1:0] entry;
    for (int lane = 0; lane < ENTRY_LANES; lane++) begin
      lane_wdata[lane] = '0;
      lane_word[lane]  = '0;
      for (int p = 0; p < ENTRY_LANES; p++) begin
        word  = INDEX_W'(p >> (2'd3 - tail.weave_log));
        entry = tail.group + INDEX_W'((p & ((8 >> tail.weave_log) - 1)) << tail.weave_log);
        if (entry + word == INDEX_W'(lane)) begin
          lane_wdata[lane] = block_source[p];
          lane_word[lane]  = word;
        end
      end
    end
  end

  if (WOVEN) begin : gen_lanes
    for (genvar lane = 0; lane < ENTRY_LANES; lane++) begin : gen_lane
      logic [63:0] rdata;
      logic        unused_rdata_high;

      bz_ram_rf_64x64 u_ram (
          .clk    (clk),
          .i_wen  (clear_n && tail_valid && tail.block),
          .i_waddr({2'b00, block_half_r, lane_word[lane]}),
          .i_wdata(64'(lane_wdata[lane])),
          .i_wmask('1),
          .i_ren  (clear_n && drain_read),
          .i_raddr({2'b00, drain_half_r, drain_word_r}),
          .o_rdata(rdata)
      );

      assign lane_rdata[lane]  = rdata[LANE_W-1:0];
      assign unused_rdata_high = ^rdata[63:LANE_W];
    end
  end else begin : gen_no_lanes
    logic unused_lane_bits;

    assign lane_rdata = '0;
    assign unused_lane_bits = ^{drain_half_r, lane_wdata, lane_word};
  end

  always_comb begin
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      block_word[e] = lane_rdata[INDEX_W'(e)+read_word_r];
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      block_half_r <= 1'b0;
      drain_half_r <= 1'b1;
      drain_word_r <= '0;
      drain_left_r <= '0;
      read_valid_r <= 1'b0;
      read_word_r  <= '0;
    end else begin
      read_valid_r <= drain_read;
      read_word_r  <= drain_word_r;
      if (commit) begin
        block_half_r <= !block_half_r;
        drain_half_r <= block_half_r;
        drain_word_r <= '0;
        drain_left_r <= LEFT_W'(tail.count);
      end else if (drain_read) begin
        drain_word_r <= drain_word_r + 1'b1;
        drain_left_r <= drain_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      drain_meta_r <= tail.meta;
    end
    if (drain_read) begin
      read_meta_r <= drain_meta_r;
    end
  end

  // OUTPUT QUEUE
  // The head waits while a block drains, so one source pushes in a cycle.
  logic                push;
  logic                pop;
  logic                queue_ready;
  logic [  WORD_W-1:0] push_word;
  logic [CREDIT_W-1:0] queue_count;
  logic [CREDIT_W-1:0] credit_r;

  assign push = read_valid_r || (tail_valid && head_push);

  always_comb begin
    if (read_valid_r) begin
      push_word = {read_meta_r, block_word};
    end else if (tail.weave) begin
      push_word = {tail.meta, gathered};
    end else if (tail.read) begin
      push_word = {tail.meta, data};
    end else begin
      push_word = {tail.meta, i_imm};
    end
  end

  bz_fifo_rf #(
      .WIDTH    (WORD_W),
      .DEPTH    (DEPTH),
      .FLOP_HEAD(1'b0)
  ) u_queue (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(push),
      .o_ready(queue_ready),
      .i_data (push_word),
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

  assign o_free  = FULL_CREDIT - credit_r;
  assign o_empty = credit_r == '0 && order_count == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!clear_n) i_issue |-> i_take <= o_free);

  a_issue_with_room :
  assert property (@(posedge clk) disable iff (!clear_n) i_issue |-> o_room);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!clear_n) credit_r <= FULL_CREDIT);

  // Credits cover the queue, every reserving item still in the order queue,
  // the block items waiting for their last read and the words left in the
  // drain.
  logic [CREDIT_W-1:0] gathered_r;
  logic [CREDIT_W-1:0] queued_takes;

  always_ff @(posedge clk) begin
    if (!clear_n || commit) begin
      gathered_r <= '0;
    end else if (tail_valid && tail.block) begin
      gathered_r <= gathered_r + tail.take;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      queued_takes <= '0;
    end else begin
      queued_takes <= queued_takes + (order_push ? i_take : '0) - (order_pop ? tail.take : '0);
    end
  end

  a_credit_count :
  assert property (@(posedge clk) disable iff (!clear_n)
      credit_r == queue_count + CREDIT_W'(drain_left_r) + CREDIT_W'(read_valid_r) + gathered_r +
      queued_takes);

  // A block spaces its rows by ce items, so a commit finds at most the last
  // read of the previous block still to issue.
  a_drain_before_commit :
  assert property (@(posedge clk) disable iff (!clear_n) commit |-> drain_left_r <= LEFT_W'(1));

  a_one_push_source :
  assert property (@(posedge clk) disable iff (!clear_n)
      32'(read_valid_r) + 32'(tail_valid && head_push) <= 1);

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
  assert property (@(posedge clk) disable iff (!clear_n) push |-> queue_ready);

  a_return_has_room :
  assert property (@(posedge clk) disable iff (!clear_n) return_push |-> return_ready);

  a_plain_items :
  assert property (@(posedge clk) disable iff (!clear_n)
      order_push && !WOVEN |-> !i_hold && !i_weave && !i_block && !i_fc);

  a_plain_queued :
  assert property (@(posedge clk) disable iff (!clear_n) order_valid && !WOVEN |-> queued == tail);

  a_return_bound :
  assert property (@(posedge clk) disable iff (!clear_n) return_count <= order_count);

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_rvalid |-> pending_r + stale_r != '0);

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
