// Psum-in engine that reads chain word pairs from the GLB for the column heads.
module bz_noc_psum_in
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_COLS = 16,
    localparam int PAIR_W = IMG_W + P4_W
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,

    input  logic         i_cmd_valid,
    output logic         o_cmd_ready,
    input  bz_psum_cmd_t i_cmd,

    output logic        o_glb_valid,
    input  logic        i_glb_ready,
    output bz_glb_req_t o_glb_req,
    input  logic        i_glb_rvalid,
    input  glb_word_t   i_glb_rdata,

    output logic       [ARRAY_COLS-1:0] o_col_valid,
    input  logic       [ARRAY_COLS-1:0] i_col_ready,
    output lane_word_t [ARRAY_COLS-1:0] o_col_data,

    input logic                              i_out_done,
    input logic [ARRAY_COLS-1:0][PAIR_W-1:0] i_out_pairs,

    output logic o_idle
);

  localparam int CMD_W = $bits(bz_psum_cmd_t);
  localparam int CMD_DEPTH = 2;
  localparam int COL_DEPTH = 2;  // pairs buffered per column head
  localparam int CREDIT_W = $clog2(COL_DEPTH + 1);
  localparam int COL_IDX_BITS = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam int LEAD_W = 4;
  localparam int REQ_W = COL_IDX_BITS + 1 + GLB_ADDR_W;
  localparam int SLOT_W = 1 + GLB_WORD_W;
  localparam int WORD_W = $bits(lane_word_t);

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMAND QUEUE
  logic                cmd_head_valid;
  bz_psum_cmd_t        cmd_head;
  logic                cmd_take;
  logic         [ 1:0] unused_cmd_count;
  logic         [14:0] unused_cmd_bits;

  assign unused_cmd_bits = {cmd_head.wr_en, cmd_head.wr_base, cmd_head.to_ppu};

  bz_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_queue (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_head_valid),
      .i_ready(cmd_take),
      .o_data (cmd_head),
      .o_count(unused_cmd_count)
  );

  // CURRENT COMMAND
  logic                                  cur_valid_r;
  logic                                  cur_read_r;
  logic [ COL_CNT_W-1:0]                 cur_cols_r;
  logic [    PAIR_W-1:0]                 cur_pairs_r;
  logic [    PAIR_W-1:0]                 cur_last_pair_r;
  logic                                  cur_odd_r;
  logic [ARRAY_COLS-1:0]                 col_done;
  logic                                  cur_done;
  logic [ARRAY_COLS-1:0][    PAIR_W-1:0] pair_r;
  logic [ARRAY_COLS-1:0][GLB_ADDR_W-1:0] addr_r;
  logic [    PAIR_W-1:0]                 head_pairs;

  assign head_pairs = PAIR_W'((cmd_head.words + 1'b1) >> 1);

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      col_done[col] = COL_CNT_W'(col) >= cur_cols_r || pair_r[col] == cur_pairs_r;
    end
  end

  assign cur_done = cur_valid_r && (!cur_read_r || col_done == '1);
  assign cmd_take = cmd_head_valid && (!cur_valid_r || cur_done);

  // ISSUE ORDER AND INTERLOCK
  // lead_r counts commands this engine has started minus commands the
  // psum-out engine has finished. At 2 the out engine is still writing the
  // pass that this one reads, so the pair counts decide.
  logic signed [      LEAD_W-1:0] lead_r;
  logic        [  ARRAY_COLS-1:0] interlock_ok;
  logic        [  ARRAY_COLS-1:0] eligible;
  logic        [    CREDIT_W-1:0] credit_r     [ARRAY_COLS];
  logic        [  ARRAY_COLS-1:0] grant;
  logic        [COL_IDX_BITS-1:0] grant_idx;
  logic                           req_ready;
  logic                           issue;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      interlock_ok[col] = (lead_r <= LEAD_W'(1))
          || (lead_r == LEAD_W'(2) && pair_r[col] < i_out_pairs[col]);
      eligible[col] = cur_valid_r && cur_read_r && !col_done[col] && credit_r[col] != '0
          && interlock_ok[col];
    end
  end

  bz_rr_arb #(
      .N(ARRAY_COLS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (clear_n),
      .i_req      (eligible),
      .i_accept   (issue),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign issue = (eligible != '0) && req_ready;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      lead_r <= '0;
    end else begin
      lead_r <= lead_r + LEAD_W'(cmd_take) - LEAD_W'(i_out_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      cur_valid_r     <= 1'b0;
      cur_read_r      <= 1'b0;
      cur_cols_r      <= '0;
      cur_pairs_r     <= '0;
      cur_last_pair_r <= '0;
      cur_odd_r       <= 1'b0;
      pair_r          <= '0;
      addr_r          <= '0;
    end else if (cmd_take) begin
      cur_valid_r     <= 1'b1;
      cur_read_r      <= cmd_head.rd_en;
      cur_cols_r      <= cmd_head.cols;
      cur_pairs_r     <= head_pairs;
      cur_last_pair_r <= head_pairs - 1'b1;
      cur_odd_r       <= cmd_head.words[0];
      pair_r          <= '0;
      for (int col = 0; col < ARRAY_COLS; col++) begin
        addr_r[col] <= cmd_head.rd_base + GLB_ADDR_W'(col);
      end
    end else begin
      if (cur_done) begin
        cur_valid_r <= 1'b0;
      end
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (issue && grant[col]) begin
          pair_r[col] <= pair_r[col] + 1'b1;
          addr_r[col] <= addr_r[col] + GLB_ADDR_W'(cur_cols_r);
        end
      end
    end
  end

  // REQUEST SLICE
  logic      [COL_IDX_BITS-1:0] req_col;
  logic                         req_pair;
  glb_addr_t                    req_addr;
  logic                         glb_handshake;

  bz_skid #(
      .WIDTH(REQ_W)
  ) u_req_slice (
      .clk(clk),
      .rst_n(clear_n),
      .i_valid(issue),
      .o_ready(req_ready),
      .i_data({grant_idx, !(cur_odd_r && pair_r[grant_idx] == cur_last_pair_r), addr_r[grant_idx]}),
      .o_valid(o_glb_valid),
      .i_ready(i_glb_ready),
      .o_data({req_col, req_pair, req_addr})
  );

  assign o_glb_req.we    = 1'b0;
  assign o_glb_req.addr  = req_addr;
  assign o_glb_req.wdata = '0;
  assign glb_handshake   = o_glb_valid && i_glb_ready;

  // RETURN TAGS
  // Returns come back in request order, so the tags wait in a queue popped
  // by i_glb_rvalid. The queue is cleared by a flush while reads issued
  // before it can still return, and those are dropped by count.
  localparam int INFLIGHT_W = $clog2(GLB_PORT_READS + 1);
  localparam int TAG_W = COL_IDX_BITS + 1;

  logic [  INFLIGHT_W-1:0] inflight_r;
  logic [  INFLIGHT_W-1:0] inflight_nxt;
  logic [  INFLIGHT_W-1:0] stale_r;
  logic                    tag_room;
  logic                    tag_valid;
  logic                    tag_pair;
  logic [COL_IDX_BITS-1:0] tag_col;
  logic                    return_keep;
  logic [  INFLIGHT_W-1:0] unused_tag_count;

  assign inflight_nxt = inflight_r + INFLIGHT_W'(glb_handshake) - INFLIGHT_W'(i_glb_rvalid);
  assign return_keep  = i_glb_rvalid && stale_r == '0 && !i_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_r <= '0;
      stale_r    <= '0;
    end else begin
      inflight_r <= inflight_nxt;
      if (i_flush) begin
        stale_r <= inflight_nxt;
      end else if (i_glb_rvalid && stale_r != '0) begin
        stale_r <= stale_r - 1'b1;
      end
    end
  end

  bz_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(GLB_PORT_READS)
  ) u_tags (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(glb_handshake),
      .o_ready(tag_room),
      .i_data ({req_col, req_pair}),
      .o_valid(tag_valid),
      .i_ready(return_keep),
      .o_data ({tag_col, tag_pair}),
      .o_count(unused_tag_count)
  );

  // COLUMN BUFFERS
  logic [ARRAY_COLS-1:0]             slot_push;
  logic [ARRAY_COLS-1:0]             slot_room;
  logic [ARRAY_COLS-1:0]             slot_pop;
  logic [ARRAY_COLS-1:0]             half_r;
  logic [ARRAY_COLS-1:0][SLOT_W-1:0] slot_head;

  for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col
    logic            head_pair;
    glb_word_t       head_data;
    logic            col_handshake;
    logic      [1:0] unused_slot_count;

    assign slot_push[col] = return_keep && tag_col == COL_IDX_BITS'(col);

    bz_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(COL_DEPTH)
    ) u_slots (
        .clk    (clk),
        .rst_n  (clear_n),
        .i_valid(slot_push[col]),
        .o_ready(slot_room[col]),
        .i_data ({tag_pair, i_glb_rdata}),
        .o_valid(o_col_valid[col]),
        .i_ready(slot_pop[col]),
        .o_data (slot_head[col]),
        .o_count(unused_slot_count)
    );

    assign {head_pair, head_data} = slot_head[col];
    assign o_col_data[col] = half_r[col] ? head_data[WORD_W+:WORD_W] : head_data[0+:WORD_W];
    assign col_handshake = o_col_valid[col] && i_col_ready[col];
    assign slot_pop[col] = col_handshake && (half_r[col] || !head_pair);

    always_ff @(posedge clk) begin
      if (!clear_n) begin
        half_r[col]   <= 1'b0;
        credit_r[col] <= CREDIT_W'(COL_DEPTH);
      end else begin
        if (col_handshake) begin
          half_r[col] <= !half_r[col] && head_pair;
        end
        credit_r[col] <= credit_r[col] - CREDIT_W'(issue && grant[col]) + CREDIT_W'(slot_pop[col]);
      end
    end
  end

  // IDLE
  logic [ARRAY_COLS-1:0] credit_full;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      credit_full[col] = credit_r[col] == CREDIT_W'(COL_DEPTH);
    end
  end

  assign o_idle = !cmd_head_valid && !cur_valid_r && !o_glb_valid && credit_full == '1;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));

  a_glb_req_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && !i_glb_ready |=> o_glb_valid && $stable(
      o_glb_req
  ));

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_glb_rvalid |-> inflight_r != '0);

  a_return_tagged :
  assert property (@(posedge clk) disable iff (!clear_n) return_keep |-> tag_valid);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!clear_n) glb_handshake |-> tag_room);

  a_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stale_r <= inflight_r);

  a_return_has_room :
  assert property (@(posedge clk) disable iff (!clear_n) (slot_push & ~slot_room) == '0);

  a_lead_range :
  assert property (@(posedge clk) disable iff (!clear_n)
      lead_r >= -LEAD_W'(CMD_DEPTH + 1) && lead_r <= LEAD_W'(CMD_DEPTH + 2));

  a_interlock :
  assert property (@(posedge clk) disable iff (!clear_n)
      issue |-> lead_r < 2 || (lead_r == 2 && pair_r[grant_idx] < i_out_pairs[grant_idx]));

  for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col_check
    a_credit_range :
    assert property (@(posedge clk) disable iff (!clear_n) credit_r[col] <= CREDIT_W'(COL_DEPTH));

    a_col_output_held :
    assert property (@(posedge clk) disable iff (!clear_n)
        o_col_valid[col] && !i_col_ready[col] |=> o_col_valid[col] && $stable(
        o_col_data[col]
    ));

    a_pair_bound :
    assert property (@(posedge clk) disable iff (!clear_n)
        cur_valid_r |-> pair_r[col] <= cur_pairs_r);
  end
`endif

endmodule
