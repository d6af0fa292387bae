// Feeder return path that merges GLB read data and immediate words in issue order.
module bz_feed_pipe
  import bz_pkg::*;
#(
    parameter int META_W = 16,
    parameter int DEPTH = 8,
    localparam int WORD_W = META_W + GLB_WORD_W,
    localparam int CREDIT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   i_flush,
    output logic                   o_credit,
    input  logic                   i_issue,
    input  logic                   i_read,
    input  logic                   i_hold,
    input  logic                   i_weave,
    input  logic      [       1:0] i_weave_log,  // log2 of the woven groups
    input  logic      [       2:0] i_group,      // woven group of this read
    input  logic      [       2:0] i_offset,     // first stored entry it supplies
    input  logic      [META_W-1:0] i_meta,
    input  glb_word_t              i_imm,
    input  logic                   i_rvalid,
    input  glb_word_t              i_rdata,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic      [WORD_W-1:0] o_word,
    output logic                   o_empty
);

  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(DEPTH);

  typedef logic [ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] entries_t;

  typedef struct packed {
    logic              read;
    logic              hold;
    logic              weave;
    logic [1:0]        weave_log;
    logic [2:0]        group;
    logic [2:0]        offset;
    logic [META_W-1:0] meta;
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
          read: i_read,
          hold: i_hold,
          weave: i_weave,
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
  // its stored word, and the last read pushes the finished word.
  entries_t read_entries;
  logic [2:0] group_mask;

  assign tail = stage_r[GLB_RD_LATENCY-1];
  assign read_entries = i_rdata;
  assign group_mask = 3'((1 << tail.weave_log) - 1);
  assign push = valid_r[GLB_RD_LATENCY-1] && !tail.hold;

  always_comb begin
    gathered = gather_r;
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      if ((3'(e) & group_mask) == tail.group) begin
        gathered[e] = read_entries[tail.offset+3'(e>>tail.weave_log)];
      end
    end
  end

  always_comb begin
    push_data = imm_r[GLB_RD_LATENCY-1];
    if (tail.weave) begin
      push_data = gathered;
    end else if (tail.read) begin
      push_data = i_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[GLB_RD_LATENCY-1] && tail.hold) begin
      gather_r <= gathered;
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
      .i_data ({tail.meta, push_data}),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_word),
      .o_count(queue_count)
  );

  assign pop = o_valid && i_ready;

  // CREDITS
  // One credit per queue entry, taken at issue by every item that will push.
  always_ff @(posedge clk) begin
    if (!clear_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(i_issue && !i_hold) - CREDIT_W'(pop);
    end
  end

  assign o_credit = credit_r != FULL_CREDIT;
  always_comb begin
    o_empty = credit_r == '0;
    for (int s = 0; s < GLB_RD_LATENCY; s++) begin
      o_empty &= !valid_r[s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!clear_n) i_issue |-> o_credit);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!clear_n) credit_r <= FULL_CREDIT);

  // Credits cover the queue and every pushing item still in the delay line.
  logic [CREDIT_W-1:0] in_flight;
  always_comb begin
    in_flight = queue_count;
    for (int s = 0; s < GLB_RD_LATENCY; s++) begin
      in_flight += CREDIT_W'(valid_r[s] && !stage_r[s].hold);
    end
  end

  a_credit_count :
  assert property (@(posedge clk) disable iff (!clear_n) credit_r == in_flight);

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
      i_issue |-> !(i_hold && i_weave) && ((i_hold || i_weave) -> i_read));

  a_group_in_range :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_issue && (i_hold || i_weave) |-> 32'(i_group) < (1 << i_weave_log));
`endif

endmodule
