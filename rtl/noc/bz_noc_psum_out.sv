// Psum-out engine that pairs the column tails' chain words for the GLB or the PPU.
module bz_noc_psum_out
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

    input  logic       [ARRAY_COLS-1:0] i_col_valid,
    output logic       [ARRAY_COLS-1:0] o_col_ready,
    input  lane_word_t [ARRAY_COLS-1:0] i_col_data,

    output logic        o_glb_valid,
    input  logic        i_glb_ready,
    output bz_glb_req_t o_glb_req,

    output logic          o_ppu_valid,
    input  logic          i_ppu_ready,
    output bz_psum_word_t o_ppu,

    input logic [ARRAY_COLS-1:0] i_ppu_hold,

    output logic                              o_done,
    output logic [ARRAY_COLS-1:0][PAIR_W-1:0] o_pairs,

    output logic o_idle
);

  localparam int CMD_W = $bits(bz_psum_cmd_t);
  localparam int CMD_DEPTH = 2;
  localparam int COL_DEPTH = 4;  // chain words buffered per column tail
  localparam int PTR_W = $clog2(COL_DEPTH);
  localparam int COUNT_W = $clog2(COL_DEPTH + 1);
  localparam int WORDS_W = IMG_W + P4_W;
  localparam int COL_IDX_BITS = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam int WORD_W = $bits(lane_word_t);
  localparam int OUT_W = COL_IDX_BITS + 1 + GLB_ADDR_W + 2 * WORD_W;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMAND QUEUE
  logic                cmd_head_valid;
  bz_psum_cmd_t        cmd_head;
  logic                cmd_take;
  logic         [ 1:0] unused_cmd_count;
  logic         [13:0] unused_cmd_bits;

  assign unused_cmd_bits = {cmd_head.rd_en, cmd_head.rd_base};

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
  // A command is taken only in a cycle with none current, so the column
  // readies of a new command are computed from its fields alone.
  logic                                  cur_valid_r;
  logic                                  cur_write_r;
  logic                                  cur_ppu_r;
  logic [ COL_CNT_W-1:0]                 cur_cols_r;
  logic [   WORDS_W-1:0]                 cur_words_r;
  logic [    PAIR_W-1:0]                 cur_pairs_r;
  logic [ARRAY_COLS-1:0]                 col_finished;
  logic                                  cur_done;
  logic [ARRAY_COLS-1:0][    PAIR_W-1:0] done_r;
  logic [ARRAY_COLS-1:0][GLB_ADDR_W-1:0] addr_r;
  logic [ARRAY_COLS-1:0]                 grant;
  logic                                  issue;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      col_finished[col] = COL_CNT_W'(col) >= cur_cols_r || done_r[col] == cur_pairs_r;
    end
  end

  assign cur_done = cur_valid_r && col_finished == '1;
  assign cmd_take = cmd_head_valid && !cur_valid_r;
  assign o_done   = cur_done;
  assign o_pairs  = done_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      cur_valid_r <= 1'b0;
      cur_write_r <= 1'b0;
      cur_ppu_r   <= 1'b0;
      cur_cols_r  <= '0;
      cur_words_r <= '0;
      cur_pairs_r <= '0;
      addr_r      <= '0;
    end else if (cmd_take) begin
      cur_valid_r <= 1'b1;
      cur_write_r <= cmd_head.wr_en;
      cur_ppu_r   <= cmd_head.to_ppu;
      cur_cols_r  <= cmd_head.cols;
      cur_words_r <= cmd_head.words;
      cur_pairs_r <= PAIR_W'((cmd_head.words + 1'b1) >> 1);
      for (int col = 0; col < ARRAY_COLS; col++) begin
        addr_r[col] <= cmd_head.wr_base + GLB_ADDR_W'(col);
      end
    end else begin
      if (cur_done) begin
        cur_valid_r <= 1'b0;
      end
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (issue && grant[col]) begin
          addr_r[col] <= addr_r[col] + GLB_ADDR_W'(cur_cols_r);
        end
      end
    end
  end

  // COLUMN BUFFERS
  logic [ARRAY_COLS-1:0]             pair_ready;
  logic [ARRAY_COLS-1:0]             pair_full;
  logic [ARRAY_COLS-1:0][WORD_W-1:0] first_word;
  logic [ARRAY_COLS-1:0][WORD_W-1:0] second_word;
  logic [ARRAY_COLS-1:0]             col_empty;

  for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col
    lane_word_t               slot_r    [COL_DEPTH];
    logic       [  PTR_W-1:0] wr_ptr_r;
    logic       [  PTR_W-1:0] rd_ptr_r;
    logic       [COUNT_W-1:0] count_r;
    logic       [COUNT_W-1:0] count_nxt;
    logic       [WORDS_W-1:0] taken_r;
    logic       [WORDS_W-1:0] taken_nxt;
    logic                     ready_r;
    logic                     push;
    logic                     pop;
    logic       [COUNT_W-1:0] pop_words;

    assign push = i_col_valid[col] && ready_r;
    assign pop = issue && grant[col];
    assign pop_words = pop ? (pair_full[col] ? COUNT_W'(2) : COUNT_W'(1)) : '0;
    assign count_nxt = count_r + COUNT_W'(push) - pop_words;
    assign taken_nxt = cmd_take ? '0 : taken_r + WORDS_W'(push);

    assign pair_full[col] = count_r >= COUNT_W'(2);
    assign pair_ready[col] = pair_full[col] || (count_r == COUNT_W'(1) && taken_r == cur_words_r);
    assign first_word[col] = slot_r[rd_ptr_r];
    assign second_word[col] = pair_full[col] ? slot_r[rd_ptr_r+1'b1] : '0;
    assign col_empty[col] = count_r == '0;
    assign o_col_ready[col] = ready_r;

    always_ff @(posedge clk) begin
      if (!clear_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        count_r  <= '0;
        taken_r  <= '0;
        ready_r  <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(push);
        rd_ptr_r <= rd_ptr_r + PTR_W'(pop_words);
        count_r  <= count_nxt;
        taken_r  <= taken_nxt;
        if (cmd_take) begin
          ready_r <= COL_CNT_W'(col) < cmd_head.cols && cmd_head.words != '0;
        end else begin
          ready_r <= cur_valid_r && COL_CNT_W'(col) < cur_cols_r && taken_nxt < cur_words_r
              && count_nxt < COUNT_W'(COL_DEPTH);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        slot_r[wr_ptr_r] <= i_col_data[col];
      end
    end
  end

  // ARBITRATION
  // The PPU holds a column whose fully connected positions run too far
  // ahead of the others. The hold only masks requests, so a held column
  // keeps its words and the slice may still pass the two it already holds.
  logic [  ARRAY_COLS-1:0] grant_req;
  logic [COL_IDX_BITS-1:0] grant_idx;
  logic                    out_ready;

  assign grant_req = pair_ready & ~(cur_ppu_r ? i_ppu_hold : '0);

  bz_rr_arb #(
      .N(ARRAY_COLS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (clear_n),
      .i_req      (grant_req),
      .i_accept   (issue),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign issue = (grant_req != '0) && out_ready;

  // OUTPUT SLICE
  logic                          out_valid;
  logic                          out_handshake;
  logic       [COL_IDX_BITS-1:0] out_col;
  logic                          out_pair;
  glb_addr_t                     out_addr;
  lane_word_t                    out_second;
  lane_word_t                    out_first;

  bz_skid #(
      .WIDTH(OUT_W)
  ) u_out_slice (
      .clk(clk),
      .rst_n(clear_n),
      .i_valid(issue),
      .o_ready(out_ready),
      .i_data({
        grant_idx,
        pair_full[grant_idx],
        addr_r[grant_idx],
        second_word[grant_idx],
        first_word[grant_idx]
      }),
      .o_valid(out_valid),
      .i_ready(out_handshake),
      .o_data({out_col, out_pair, out_addr, out_second, out_first})
  );

  // The final pass goes to the PPU even when a GLB write is also asked for.
  // A pass with neither destination drops its sums.
  assign o_ppu_valid = out_valid && cur_ppu_r;
  assign o_glb_valid = out_valid && !cur_ppu_r && cur_write_r;
  assign out_handshake = cur_ppu_r ? i_ppu_ready : (cur_write_r ? i_glb_ready : 1'b1);

  assign o_ppu.col = COL_IDX_W'(out_col);
  assign o_ppu.pair = out_pair;
  assign o_ppu.data = {out_second, out_first};

  assign o_glb_req.we = 1'b1;
  assign o_glb_req.addr = out_addr;
  assign o_glb_req.wdata = {out_second, out_first};

  // PAIRS DONE
  always_ff @(posedge clk) begin
    if (!clear_n || cur_done) begin
      done_r <= '0;
    end else if (out_valid && out_handshake) begin
      done_r[out_col] <= done_r[out_col] + 1'b1;
    end
  end

  // IDLE
  assign o_idle = !cmd_head_valid && !cur_valid_r && !out_valid && col_empty == '1;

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

  a_ppu_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_ppu_valid && !i_ppu_ready |=> o_ppu_valid && $stable(
      o_ppu
  ));

  a_held_column_not_granted :
  assert property (@(posedge clk) disable iff (!clear_n)
      issue && cur_ppu_r |-> (grant & i_ppu_hold) == '0);

  a_command_steady_while_output :
  assert property (@(posedge clk) disable iff (!clear_n) out_valid |-> cur_valid_r);

  for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!clear_n)
        gen_col[col].count_r <= COUNT_W'(COL_DEPTH));

    a_taken_bound :
    assert property (@(posedge clk) disable iff (!clear_n)
        cur_valid_r |-> gen_col[col].taken_r <= cur_words_r);

    a_done_bound :
    assert property (@(posedge clk) disable iff (!clear_n)
        cur_valid_r |-> done_r[col] <= cur_pairs_r);

    a_push_in_command :
    assert property (@(posedge clk) disable iff (!clear_n)
        gen_col[col].push |-> cur_valid_r && COL_CNT_W'(col) < cur_cols_r);
  end
`endif

endmodule
