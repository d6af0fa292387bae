// Global filter and ifmap stages of the NoC and the two psum engines.
module bz_noc
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic            i_filter_valid,
    output logic            o_filter_ready,
    input  bz_filter_word_t i_filter,

    input  logic           i_ifmap_valid,
    output logic           o_ifmap_ready,
    input  bz_ifmap_word_t i_ifmap,

    output logic            [ARRAY_ROWS-1:0] o_row_filter_valid,
    input  logic            [ARRAY_ROWS-1:0] i_row_filter_ready,
    output bz_filter_word_t                  o_row_filter,

    output logic           [ARRAY_ROWS-1:0] o_row_ifmap_valid,
    input  logic           [ARRAY_ROWS-1:0] i_row_ifmap_ready,
    output bz_ifmap_word_t                  o_row_ifmap,

    output logic       [ARRAY_COLS-1:0] o_col_psum_valid,
    input  logic       [ARRAY_COLS-1:0] i_col_psum_ready,
    output lane_word_t [ARRAY_COLS-1:0] o_col_psum,

    input  logic       [ARRAY_COLS-1:0] i_col_out_valid,
    output logic       [ARRAY_COLS-1:0] o_col_out_ready,
    input  lane_word_t [ARRAY_COLS-1:0] i_col_out,

    input  logic         i_psum_cmd_valid,
    output logic         o_psum_cmd_ready,
    input  bz_psum_cmd_t i_psum_cmd,

    output logic        o_glb_prd_valid,
    input  logic        i_glb_prd_ready,
    output bz_glb_req_t o_glb_prd_req,
    input  logic        i_glb_prd_rvalid,
    input  glb_word_t   i_glb_prd_rdata,

    output logic        o_glb_pwr_valid,
    input  logic        i_glb_pwr_ready,
    output bz_glb_req_t o_glb_pwr_req,

    output logic                           o_ppu_valid,
    input  logic                           i_ppu_ready,
    output bz_psum_word_t                  o_ppu,
    input  logic          [ARRAY_COLS-1:0] i_ppu_hold,

    input  logic i_flush,
    output logic o_idle
);

  localparam int FILTER_W = $bits(bz_filter_word_t);
  localparam int IFMAP_W = $bits(bz_ifmap_word_t);
  localparam int STAGE_DEPTH = 2;
  localparam int PAIR_W = IMG_W + P4_W;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // FILTER GLOBAL STAGE
  logic            [ARRAY_ROWS-1:0] filter_target;
  logic                             filter_push_ready;
  logic                             filter_head_valid;
  logic            [ARRAY_ROWS-1:0] filter_head_target;
  bz_filter_word_t                  filter_head;
  logic                             filter_fire;
  logic            [           1:0] unused_filter_count;

  always_comb begin
    filter_target = '1;
    if (i_filter.kind == NOC_DATA) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        filter_target[row] = (i_filter.row_tag == ROW_IDX_W'(row));
      end
    end
  end

  bz_fifo #(
      .WIDTH(ARRAY_ROWS + FILTER_W),
      .DEPTH(STAGE_DEPTH)
  ) u_filter_stage (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_filter_valid && clear_n),
      .o_ready(filter_push_ready),
      .i_data ({filter_target, i_filter}),
      .o_valid(filter_head_valid),
      .i_ready(filter_fire),
      .o_data ({filter_head_target, filter_head}),
      .o_count(unused_filter_count)
  );

  // The input readies are the queue flags alone, so that neither flush nor
  // reset reaches them. A word taken while either is asserted is dropped.
  assign o_filter_ready = filter_push_ready;

  // A row stage takes the head word when its own ready is high, and the word
  // leaves once every target has taken it. The row valids therefore come
  // from flops and never from the row readies. A word whose row tag names no
  // row is dropped.
  logic [ARRAY_ROWS-1:0] filter_sent_r;
  logic [ARRAY_ROWS-1:0] filter_offer;

  assign filter_offer = filter_head_valid ? filter_head_target & ~filter_sent_r : '0;
  assign filter_fire = filter_head_valid && ((filter_offer & ~i_row_filter_ready) == '0);
  assign o_row_filter_valid = filter_offer;
  assign o_row_filter = filter_head;

  always_ff @(posedge clk) begin
    if (!clear_n || filter_fire) begin
      filter_sent_r <= '0;
    end else begin
      filter_sent_r <= filter_sent_r | (filter_offer & i_row_filter_ready);
    end
  end

  // IFMAP SHADOW CONFIGURATION
  // The row stages commit their channel groups at the marker. This copy
  // follows the same words in stream order, so a data word is matched against
  // the groups that the row stages will hold when it reaches them.
  //
  // A depthwise word of padded row h can only match a row whose filter row r
  // has h = e U + r, so it goes only to rows with r = h modulo U. A row stage
  // spends a cycle on every word that matches none of its PEs and two on one
  // that does, so at U = 2 and R = 3 sending every row to all three stages
  // held the bus at 11 words per 16 cycles.
  bz_pass_cfg_t                                ifmap_pass_cfg;
  logic                                        unused_pass_bits;
  bz_rows_cfg_t                                ifmap_rows_cfg;
  logic                                        ifmap_push;
  logic                                        pend_dw_r;
  logic         [ ROW_CNT_W-1:0]               pend_rows_r;
  logic         [ARRAY_ROWS-1:0][ GROUP_W-1:0] pend_group_r;
  logic                                        shadow_dw_r;
  logic         [ ROW_CNT_W-1:0]               shadow_rows_r;
  logic         [ARRAY_ROWS-1:0][ GROUP_W-1:0] shadow_group_r;
  logic         [  STRIDE_W-1:0]               pend_u_r;
  logic         [ARRAY_ROWS-1:0][KERNEL_W-1:0] pend_r_r;
  logic         [  STRIDE_W-1:0]               shadow_u_r;
  logic         [ARRAY_ROWS-1:0][         1:0] shadow_phase_r;  // r modulo U
  logic         [           1:0]               word_phase;  // h modulo U

  assign ifmap_pass_cfg   = bz_pass_cfg_t'(i_ifmap.data[$bits(bz_pass_cfg_t)-1:0]);
  assign unused_pass_bits = ^ifmap_pass_cfg;
  assign ifmap_rows_cfg   = bz_rows_cfg_t'(i_ifmap.data[$bits(bz_rows_cfg_t)-1:0]);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pend_dw_r      <= 1'b0;
      pend_rows_r    <= '0;
      pend_group_r   <= '0;
      shadow_dw_r    <= 1'b0;
      shadow_rows_r  <= '0;
      shadow_group_r <= '0;
      pend_u_r       <= '0;
      pend_r_r       <= '0;
      shadow_u_r     <= '0;
      shadow_phase_r <= '0;
    end else if (ifmap_push) begin
      if (i_ifmap.kind == NOC_CFG && i_ifmap.cfg == CFG_PASS) begin
        pend_dw_r   <= (ifmap_pass_cfg.mode == PE_MODE_DW);
        pend_rows_r <= ifmap_pass_cfg.rows;
        pend_u_r    <= ifmap_pass_cfg.u;
      end
      if (i_ifmap.kind == NOC_CFG && i_ifmap.cfg == CFG_ROWS) begin
        for (int row = 0; row < ARRAY_ROWS; row++) begin
          pend_group_r[row] <= ifmap_rows_cfg[row].g;
          pend_r_r[row]     <= ifmap_rows_cfg[row].r;
        end
      end
      if (i_ifmap.kind == NOC_MARK) begin
        shadow_dw_r    <= pend_dw_r;
        shadow_rows_r  <= pend_rows_r;
        shadow_group_r <= pend_group_r;
        shadow_u_r     <= pend_u_r;
        for (int row = 0; row < ARRAY_ROWS; row++) begin
          shadow_phase_r[row] <= stride_phase(IMG_W'(pend_r_r[row]), pend_u_r);
        end
      end
    end
  end

  // Residue modulo a stride of 1 to 4. Base-4 digits are each 1 modulo 3,
  // so the residue modulo 3 is that of the digit sum.
  function automatic logic [1:0] stride_phase(logic [IMG_W-1:0] value, logic [STRIDE_W-1:0] u);
    logic [4:0] digits;
    logic [2:0] folded;
    logic [2:0] last;
    digits = '0;
    for (int d = 0; d < IMG_W / 2; d++) begin
      digits += 5'(value[2*d+:2]);
    end
    folded = 3'(digits[1:0]) + 3'(digits[3:2]) + 3'(digits[4]);
    last   = 3'(folded[1:0]) + 3'(folded[2]);
    unique case (u)
      STRIDE_W'(2): return {1'b0, value[0]};
      STRIDE_W'(3): return (last == 3'd3) ? 2'd0 : (last == 3'd4) ? 2'd1 : last[1:0];
      STRIDE_W'(4): return value[1:0];
      default: return 2'd0;
    endcase
  endfunction

  assign word_phase = stride_phase(i_ifmap.col_row, shadow_u_r);

  // IFMAP GLOBAL STAGE
  logic           [ARRAY_ROWS-1:0] ifmap_target;
  logic                            ifmap_push_ready;
  logic                            ifmap_head_valid;
  logic           [ARRAY_ROWS-1:0] ifmap_head_target;
  bz_ifmap_word_t                  ifmap_head;
  logic                            ifmap_fire;
  logic           [           1:0] unused_ifmap_count;

  always_comb begin
    ifmap_target = '1;
    if (i_ifmap.kind == NOC_DATA) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        ifmap_target[row] = (ROW_CNT_W'(row) < shadow_rows_r)
            && (shadow_dw_r ? shadow_phase_r[row] == word_phase
                            : shadow_group_r[row] == i_ifmap.row_tag);
      end
    end
  end

  assign ifmap_push = i_ifmap_valid && ifmap_push_ready && clear_n;

  bz_fifo #(
      .WIDTH(ARRAY_ROWS + IFMAP_W),
      .DEPTH(STAGE_DEPTH)
  ) u_ifmap_stage (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_ifmap_valid && clear_n),
      .o_ready(ifmap_push_ready),
      .i_data ({ifmap_target, i_ifmap}),
      .o_valid(ifmap_head_valid),
      .i_ready(ifmap_fire),
      .o_data ({ifmap_head_target, ifmap_head}),
      .o_count(unused_ifmap_count)
  );

  assign o_ifmap_ready = ifmap_push_ready;

  logic [ARRAY_ROWS-1:0] ifmap_sent_r;
  logic [ARRAY_ROWS-1:0] ifmap_offer;

  assign ifmap_offer = ifmap_head_valid ? ifmap_head_target & ~ifmap_sent_r : '0;
  assign ifmap_fire = ifmap_head_valid && ((ifmap_offer & ~i_row_ifmap_ready) == '0);
  assign o_row_ifmap_valid = ifmap_offer;
  assign o_row_ifmap = ifmap_head;

  always_ff @(posedge clk) begin
    if (!clear_n || ifmap_fire) begin
      ifmap_sent_r <= '0;
    end else begin
      ifmap_sent_r <= ifmap_sent_r | (ifmap_offer & i_row_ifmap_ready);
    end
  end

  // PSUM COMMANDS
  // Both engines get every command, so one is accepted only when both
  // queues have room. A command offered during a flush is dropped.
  logic                              psum_in_cmd_ready;
  logic                              psum_out_cmd_ready;
  logic                              psum_in_idle;
  logic                              psum_out_idle;
  logic                              psum_out_done;
  logic [ARRAY_COLS-1:0][PAIR_W-1:0] psum_out_pairs;

  assign o_psum_cmd_ready = psum_in_cmd_ready && psum_out_cmd_ready;

  // PSUM ENGINES
  bz_noc_psum_in #(
      .ARRAY_COLS(ARRAY_COLS)
  ) u_psum_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flush     (i_flush),
      .i_cmd_valid (i_psum_cmd_valid && psum_out_cmd_ready && clear_n),
      .o_cmd_ready (psum_in_cmd_ready),
      .i_cmd       (i_psum_cmd),
      .o_glb_valid (o_glb_prd_valid),
      .i_glb_ready (i_glb_prd_ready),
      .o_glb_req   (o_glb_prd_req),
      .i_glb_rvalid(i_glb_prd_rvalid),
      .i_glb_rdata (i_glb_prd_rdata),
      .o_col_valid (o_col_psum_valid),
      .i_col_ready (i_col_psum_ready),
      .o_col_data  (o_col_psum),
      .i_out_done  (psum_out_done),
      .i_out_pairs (psum_out_pairs),
      .o_idle      (psum_in_idle)
  );

  bz_noc_psum_out #(
      .ARRAY_COLS(ARRAY_COLS)
  ) u_psum_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_flush    (i_flush),
      .i_cmd_valid(i_psum_cmd_valid && psum_in_cmd_ready && clear_n),
      .o_cmd_ready(psum_out_cmd_ready),
      .i_cmd      (i_psum_cmd),
      .i_col_valid(i_col_out_valid),
      .o_col_ready(o_col_out_ready),
      .i_col_data (i_col_out),
      .o_glb_valid(o_glb_pwr_valid),
      .i_glb_ready(i_glb_pwr_ready),
      .o_glb_req  (o_glb_pwr_req),
      .o_ppu_valid(o_ppu_valid),
      .i_ppu_ready(i_ppu_ready),
      .o_ppu      (o_ppu),
      .i_ppu_hold (i_ppu_hold),
      .o_done     (psum_out_done),
      .o_pairs    (psum_out_pairs),
      .o_idle     (psum_out_idle)
  );

  // IDLE
  assign o_idle = !filter_head_valid && !ifmap_head_valid && psum_in_idle && psum_out_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_filter_input_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_filter_valid && !o_filter_ready |=> i_filter_valid && $stable(
      i_filter
  ));

  a_ifmap_input_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_ifmap_valid && !o_ifmap_ready |=> i_ifmap_valid && $stable(
      i_ifmap
  ));

  a_psum_cmd_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_psum_cmd_valid && !o_psum_cmd_ready |=> i_psum_cmd_valid && $stable(
      i_psum_cmd
  ));

  a_row_filter_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      (o_row_filter_valid & ~i_row_filter_ready) != '0 |=>
      ($past(
      o_row_filter_valid & ~i_row_filter_ready
  ) & ~o_row_filter_valid) == '0 && $stable(
      o_row_filter
  ));

  a_row_ifmap_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      (o_row_ifmap_valid & ~i_row_ifmap_ready) != '0 |=>
      ($past(
      o_row_ifmap_valid & ~i_row_ifmap_ready
  ) & ~o_row_ifmap_valid) == '0 && $stable(
      o_row_ifmap
  ));

  a_filter_data_one_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_head_valid && filter_head.kind == NOC_DATA |->
      filter_head_target == '0 || filter_head_target == ARRAY_ROWS'(1) << filter_head.row_tag);

  a_filter_control_every_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_head_valid && filter_head.kind != NOC_DATA |-> filter_head_target == '1);

  a_ifmap_control_every_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifmap_head_valid && ifmap_head.kind != NOC_DATA |-> ifmap_head_target == '1);

  // Each target takes a word exactly once.
  a_filter_taken_once :
  assert property (@(posedge clk) disable iff (!clear_n) (o_row_filter_valid & filter_sent_r) == '0);

  a_phase_digits :
  assert property (@(posedge clk) IMG_W % 2 == 0 && IMG_W <= 20);

  a_ifmap_taken_once :
  assert property (@(posedge clk) disable iff (!clear_n) (o_row_ifmap_valid & ifmap_sent_r) == '0);

  a_psum_engines_take_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_psum_cmd_valid && o_psum_cmd_ready |-> psum_in_cmd_ready && psum_out_cmd_ready);
`endif

endmodule
