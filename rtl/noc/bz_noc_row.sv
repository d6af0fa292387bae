// Row stage of the filter and ifmap buses, one per array row.
module bz_noc_row
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    parameter int ARRAY_COLS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [ROW_IDX_W-1:0] i_row,

    input  logic           i_ifmap_valid,
    output logic           o_ifmap_ready,
    input  bz_ifmap_word_t i_ifmap,

    input  logic            i_filter_valid,
    output logic            o_filter_ready,
    input  bz_filter_word_t i_filter,

    output logic       [ARRAY_COLS-1:0] o_pe_cfg_valid,
    input  logic       [ARRAY_COLS-1:0] i_pe_cfg_ready,
    output bz_pe_cfg_t [ARRAY_COLS-1:0] o_pe_cfg,

    output logic        [ARRAY_COLS-1:0] o_pe_if_valid,
    input  logic        [ARRAY_COLS-1:0] i_pe_if_ready,
    output ifmap_half_t                  o_pe_if_data,

    output logic        [ARRAY_COLS-1:0] o_pe_fcfg_valid,
    input  logic        [ARRAY_COLS-1:0] i_pe_fcfg_ready,
    output bz_pe_fcfg_t [ARRAY_COLS-1:0] o_pe_fcfg,

    output logic         [ARRAY_COLS-1:0] o_pe_flt_valid,
    input  logic         [ARRAY_COLS-1:0] i_pe_flt_ready,
    output filter_beat_t                  o_pe_flt_data,

    input  logic i_flush,
    output logic o_idle
);

  localparam int FILTER_W = $bits(bz_filter_word_t);
  localparam int IFMAP_W = $bits(bz_ifmap_word_t);
  localparam int STAGE_DEPTH = 2;
  localparam int HALF_COLS = MAX_COLS / 2;
  localparam int BEAT_W = $bits(filter_beat_t);
  localparam int BEATS = GLB_WORD_W / BEAT_W;
  localparam int BEAT_IDX_W = $clog2(BEATS);
  localparam int HALF_W = $bits(ifmap_half_t);

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // IFMAP INPUT QUEUE
  logic                 if_head_valid;
  bz_ifmap_word_t       if_head;
  logic                 if_pop;
  logic           [1:0] unused_if_count;

  bz_fifo #(
      .WIDTH(IFMAP_W),
      .DEPTH(STAGE_DEPTH)
  ) u_ifmap_queue (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_ifmap_valid),
      .o_ready(o_ifmap_ready),
      .i_data (i_ifmap),
      .o_valid(if_head_valid),
      .i_ready(if_pop),
      .o_data (if_head),
      .o_count(unused_if_count)
  );

  // IFMAP PENDING CONFIGURATION
  bz_pass_cfg_t                                head_pass_cfg;
  bz_rows_cfg_t                                head_rows_cfg;
  bz_cols_half_t                               head_cols_cfg;
  bz_pass_cfg_t                                pend_pass_r;
  logic          [   GROUP_W-1:0]              pend_group_r;
  logic          [  KERNEL_W-1:0]              pend_filter_row_r;
  logic          [ARRAY_COLS-1:0][GROUP_W-1:0] pend_dw_group_r;
  logic          [ARRAY_COLS-1:0][  IMG_W-1:0] pend_out_row_r;
  logic                                        if_take_cfg;

  assign head_pass_cfg = bz_pass_cfg_t'(if_head.data[$bits(bz_pass_cfg_t)-1:0]);
  assign head_rows_cfg = bz_rows_cfg_t'(if_head.data[$bits(bz_rows_cfg_t)-1:0]);
  assign head_cols_cfg = bz_cols_half_t'(if_head.data);
  assign if_take_cfg   = if_head_valid && if_head.kind == NOC_CFG;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pend_pass_r       <= '0;
      pend_group_r      <= '0;
      pend_filter_row_r <= '0;
      pend_dw_group_r   <= '0;
      pend_out_row_r    <= '0;
    end else if (if_take_cfg) begin
      case (if_head.cfg)
        CFG_PASS: pend_pass_r <= head_pass_cfg;
        CFG_ROWS: begin
          pend_group_r      <= head_rows_cfg[i_row].g;
          pend_filter_row_r <= head_rows_cfg[i_row].r;
        end
        CFG_COLS_LO: begin
          for (int col = 0; col < ARRAY_COLS && col < HALF_COLS; col++) begin
            pend_dw_group_r[col] <= head_cols_cfg[col].dg;
            pend_out_row_r[col]  <= head_cols_cfg[col].e;
          end
        end
        default: begin
          for (int col = HALF_COLS; col < ARRAY_COLS; col++) begin
            pend_dw_group_r[col] <= head_cols_cfg[col-HALF_COLS].dg;
            pend_out_row_r[col]  <= head_cols_cfg[col-HALF_COLS].e;
          end
        end
      endcase
    end
  end

  // IFMAP PE CONFIGURATION
  logic [ARRAY_COLS-1:0] pend_col_used;
  logic [ARRAY_COLS-1:0] pend_active;
  logic [ARRAY_COLS-1:0] pend_through;
  logic [ARRAY_COLS-1:0] pend_tail;
  logic                  pend_row_used;
  logic                  pend_row_tail;

  assign pend_row_used = ROW_CNT_W'(i_row) < pend_pass_r.rows;
  assign pend_row_tail = ROW_CNT_W'(i_row) + 1'b1 == pend_pass_r.rows;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      pend_col_used[col] = COL_CNT_W'(col) < pend_pass_r.cols;
      pend_active[col]   = pend_col_used[col] && pend_row_used;
      pend_through[col]  = pend_col_used[col] && !pend_row_used;
      pend_tail[col]     = pend_col_used[col] && pend_row_tail;
    end
  end

  // IFMAP COMMITTED CONFIGURATION
  // The column ID e * U + r is formed with shifts and adds when the marker
  // commits, as U is 1 to 4.
  bz_pass_cfg_t                               pass_r;
  logic                                       dw_r;
  logic         [   GROUP_W-1:0]              group_r;
  logic         [ARRAY_COLS-1:0]              active_r;
  logic         [ARRAY_COLS-1:0]              through_r;
  logic         [ARRAY_COLS-1:0]              tail_r;
  logic         [ARRAY_COLS-1:0][GROUP_W-1:0] col_group_r;
  logic         [ARRAY_COLS-1:0][  IMG_W-1:0] col_row_r;
  logic                                       pend_dw;
  logic                                       if_mark;

  assign pend_dw = pend_pass_r.mode == PE_MODE_DW;

  function automatic logic [IMG_W-1:0] padded_row(input logic [IMG_W-1:0] out_row,
                                                  input logic [STRIDE_W-1:0] stride,
                                                  input logic [KERNEL_W-1:0] filter_row);
    logic [IMG_W-1:0] sum;
    sum = IMG_W'(filter_row);
    if (stride[0]) sum = sum + out_row;
    if (stride[1]) sum = sum + {out_row[IMG_W-2:0], 1'b0};
    if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b00};
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pass_r      <= '0;
      dw_r        <= 1'b0;
      group_r     <= '0;
      active_r    <= '0;
      through_r   <= '0;
      tail_r      <= '0;
      col_group_r <= '0;
      col_row_r   <= '0;
    end else if (if_mark) begin
      pass_r    <= pend_pass_r;
      dw_r      <= pend_dw;
      group_r   <= pend_group_r;
      active_r  <= pend_active;
      through_r <= pend_through;
      tail_r    <= pend_tail;
      for (int col = 0; col < ARRAY_COLS; col++) begin
        col_group_r[col] <= pend_dw ? pend_dw_group_r[col] : '0;
        col_row_r[col]   <= padded_row(pend_out_row_r[col], pend_pass_r.u, pend_filter_row_r);
      end
    end
  end

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      o_pe_cfg[col].pass    = pass_r;
      o_pe_cfg[col].active  = active_r[col];
      o_pe_cfg[col].through = through_r[col];
      o_pe_cfg[col].tail    = tail_r[col];
    end
  end

  // IFMAP TARGETS
  logic                  if_data;
  logic                  row_match;
  logic [ARRAY_COLS-1:0] if_target;

  assign if_data   = if_head_valid && if_head.kind == NOC_DATA;
  assign row_match = dw_r || group_r == if_head.row_tag;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      if_target[col] = active_r[col] && row_match && col_row_r[col] == if_head.col_row
          && col_group_r[col] == if_head.col_grp;
    end
  end

  // IFMAP OFFER
  // The PE valids are the flags of this register, and a flag clears when its
  // PE is ready. The register takes the next marker or half only in a cycle
  // when no flag stays set, so the PE readies reach no PE input.
  logic        [  ARRAY_COLS-1:0] cfg_flag_r;
  logic        [  ARRAY_COLS-1:0] if_flag_r;
  ifmap_half_t                    if_out_r;
  logic                           if_half_r;
  logic        [2*ARRAY_COLS-1:0] if_kept;  // flags that stay set
  logic                           if_held;
  logic                           if_load;
  logic                           if_drop;

  assign if_kept = {cfg_flag_r & ~i_pe_cfg_ready, if_flag_r & ~i_pe_if_ready};
  assign if_held = if_kept != '0;
  assign if_mark = if_head_valid && if_head.kind == NOC_MARK && !if_held;
  assign if_load = if_data && if_target != '0 && !if_held;
  assign if_drop = if_data && if_target == '0;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      cfg_flag_r <= '0;
      if_flag_r  <= '0;
      if_half_r  <= 1'b0;
    end else begin
      cfg_flag_r <= if_mark ? '1 : cfg_flag_r & ~i_pe_cfg_ready;
      if_flag_r  <= if_load ? if_target : if_flag_r & ~i_pe_if_ready;
      if (if_load) begin
        if_half_r <= !if_half_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (if_load) begin
      if_out_r <= if_half_r ? if_head.data[HALF_W+:HALF_W] : if_head.data[0+:HALF_W];
    end
  end

  assign o_pe_cfg_valid = cfg_flag_r;
  assign o_pe_if_valid = if_flag_r;
  assign o_pe_if_data = if_out_r;

  // A word that matches no PE of the row is dropped.
  assign if_pop = if_take_cfg || if_mark || if_drop || (if_load && if_half_r);

  // FILTER INPUT QUEUE
  logic                  flt_head_valid;
  bz_filter_word_t       flt_head;
  logic                  flt_pop;
  logic            [1:0] unused_flt_count;

  bz_fifo #(
      .WIDTH(FILTER_W),
      .DEPTH(STAGE_DEPTH)
  ) u_filter_queue (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_filter_valid),
      .o_ready(o_filter_ready),
      .i_data (i_filter),
      .o_valid(flt_head_valid),
      .i_ready(flt_pop),
      .o_data (flt_head),
      .o_count(unused_flt_count)
  );

  // FILTER PENDING CONFIGURATION
  bz_filter_cfg_t flt_head_cfg;
  bz_filter_cfg_t flt_pend_r;
  logic           flt_take_cfg;

  assign flt_head_cfg = bz_filter_cfg_t'(flt_head.data[$bits(bz_filter_cfg_t)-1:0]);
  assign flt_take_cfg = flt_head_valid && flt_head.kind == NOC_CFG;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      flt_pend_r <= '0;
    end else if (flt_take_cfg) begin
      flt_pend_r <= flt_head_cfg;
    end
  end

  // FILTER COMMITTED CONFIGURATION
  logic [  ARRAY_COLS-1:0]             flt_pend_active;
  logic [  ARRAY_COLS-1:0]             flt_active_r;
  logic [  ARRAY_COLS-1:0][MBLK_W-1:0] flt_block_r;
  logic [WBLK_WORDS_W-1:0]             flt_words_r;
  logic                                flt_mark;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      flt_pend_active[col] = flt_pend_r.rows[i_row] && flt_pend_r.cols[col];
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      flt_active_r <= '0;
      flt_block_r  <= '0;
      flt_words_r  <= '0;
    end else if (flt_mark) begin
      flt_active_r <= flt_pend_active;
      flt_words_r  <= flt_pend_r.words;
      for (int col = 0; col < ARRAY_COLS; col++) begin
        flt_block_r[col] <= flt_pend_r.mb[col];
      end
    end
  end

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      o_pe_fcfg[col].active = flt_active_r[col];
      o_pe_fcfg[col].words  = flt_words_r;
    end
  end

  // FILTER TARGETS
  logic                  flt_data;
  logic [ARRAY_COLS-1:0] flt_target;

  assign flt_data = flt_head_valid && flt_head.kind == NOC_DATA;

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      flt_target[col] = flt_active_r[col] && flt_head.row_tag == i_row
          && flt_block_r[col] == flt_head.col_tag;
    end
  end

  // FILTER OFFER
  logic         [  ARRAY_COLS-1:0] fcfg_flag_r;
  logic         [  ARRAY_COLS-1:0] flt_flag_r;
  filter_beat_t                    flt_out_r;
  logic         [  BEAT_IDX_W-1:0] flt_beat_r;
  logic                            flt_last_beat;
  logic         [2*ARRAY_COLS-1:0] flt_kept;
  logic                            flt_held;
  logic                            flt_load;
  logic                            flt_drop;

  assign flt_kept = {fcfg_flag_r & ~i_pe_fcfg_ready, flt_flag_r & ~i_pe_flt_ready};
  assign flt_held = flt_kept != '0;
  assign flt_mark = flt_head_valid && flt_head.kind == NOC_MARK && !flt_held;
  assign flt_load = flt_data && flt_target != '0 && !flt_held;
  assign flt_drop = flt_data && flt_target == '0;
  assign flt_last_beat = flt_beat_r == BEAT_IDX_W'(BEATS - 1);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      fcfg_flag_r <= '0;
      flt_flag_r  <= '0;
      flt_beat_r  <= '0;
    end else begin
      fcfg_flag_r <= flt_mark ? '1 : fcfg_flag_r & ~i_pe_fcfg_ready;
      flt_flag_r  <= flt_load ? flt_target : flt_flag_r & ~i_pe_flt_ready;
      if (flt_load) begin
        flt_beat_r <= flt_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flt_load) begin
      flt_out_r <= flt_head.data[flt_beat_r*BEAT_W+:BEAT_W];
    end
  end

  assign o_pe_fcfg_valid = fcfg_flag_r;
  assign o_pe_flt_valid = flt_flag_r;
  assign o_pe_flt_data = flt_out_r;

  assign flt_pop = flt_take_cfg || flt_mark || flt_drop || (flt_load && flt_last_beat);

  // IDLE
  // Committed IDs are not work. A word being offered in halves or beats stays
  // at the head until its last one is loaded.
  assign o_idle = !if_head_valid && !flt_head_valid
      && {cfg_flag_r, if_flag_r, fcfg_flag_r, flt_flag_r} == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ARRAY_COLS-1:0][IMG_W-1:0] check_row_r;
  logic [ARRAY_COLS-1:0]            if_id_match;

  // Reference column IDs, formed with a multiply
  always_ff @(posedge clk) begin
    if (if_mark) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        check_row_r[col] <= IMG_W'(pend_out_row_r[col] * pend_pass_r.u + pend_filter_row_r);
      end
    end
  end

  always_comb begin
    for (int col = 0; col < ARRAY_COLS; col++) begin
      if_id_match[col] = active_r[col] && (dw_r || group_r == if_head.row_tag)
          && check_row_r[col] == if_head.col_row && (dw_r || if_head.col_grp == '0)
          && (!dw_r || col_group_r[col] == if_head.col_grp);
    end
  end

  // Targets at load
  a_if_targets_match_ids :
  assert property (@(posedge clk) disable iff (!clear_n) if_data |-> if_target == if_id_match);

  a_flt_targets_match_ids :
  assert property (@(posedge clk) disable iff (!clear_n)
      flt_data && flt_target != '0 |-> flt_head.row_tag == i_row
      && (flt_target & ~flt_active_r) == '0);

  a_if_load_sets_targets :
  assert property (@(posedge clk) disable iff (!clear_n) if_load |=> o_pe_if_valid == $past(
      if_target
  ) && o_pe_cfg_valid == '0);

  a_flt_load_sets_targets :
  assert property (@(posedge clk) disable iff (!clear_n) flt_load |=> o_pe_flt_valid == $past(
      flt_target
  ) && o_pe_fcfg_valid == '0);

  a_cfg_to_whole_row :
  assert property (@(posedge clk) disable iff (!clear_n)
      if_mark |=> o_pe_cfg_valid == '1 && o_pe_if_valid == '0);

  a_fcfg_to_whole_row :
  assert property (@(posedge clk) disable iff (!clear_n)
      flt_mark |=> o_pe_fcfg_valid == '1 && o_pe_flt_valid == '0);

  // A flag rises only at a load and falls only when its PE takes the offer.
  a_if_flags_rise_at_load :
  assert property (@(posedge clk) disable iff (!clear_n)
      !if_load && !if_mark |=> ({o_pe_cfg_valid, o_pe_if_valid} & ~$past(
      {o_pe_cfg_valid, o_pe_if_valid}
  )) == '0);

  a_if_flags_fall_at_take :
  assert property (@(posedge clk) disable iff (!clear_n) if_held |=> ($past(
      if_kept
  ) & ~{o_pe_cfg_valid, o_pe_if_valid}) == '0);

  a_flt_flags_rise_at_load :
  assert property (@(posedge clk) disable iff (!clear_n)
      !flt_load && !flt_mark |=> ({o_pe_fcfg_valid, o_pe_flt_valid} & ~$past(
      {o_pe_fcfg_valid, o_pe_flt_valid}
  )) == '0);

  a_flt_flags_fall_at_take :
  assert property (@(posedge clk) disable iff (!clear_n) flt_held |=> ($past(
      flt_kept
  ) & ~{o_pe_fcfg_valid, o_pe_flt_valid}) == '0);

  // Offers stay put while a flag is set
  a_if_offer_stable :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_if_valid != '0 && !if_load |=> $stable(
      o_pe_if_data
  ));

  a_cfg_offer_stable :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_cfg_valid != '0 && !if_mark |=> $stable(
      o_pe_cfg
  ));

  a_flt_offer_stable :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_flt_valid != '0 && !flt_load |=> $stable(
      o_pe_flt_data
  ));

  a_fcfg_offer_stable :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_fcfg_valid != '0 && !flt_mark |=> $stable(
      o_pe_fcfg
  ));

  a_if_no_load_while_held :
  assert property (@(posedge clk) disable iff (!clear_n) if_held |-> !if_load && !if_mark);

  a_flt_no_load_while_held :
  assert property (@(posedge clk) disable iff (!clear_n) flt_held |-> !flt_load && !flt_mark);

  // A pass's configuration before its data, and the last data of a pass
  // before the next configuration
  a_if_cfg_apart :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_cfg_valid == '0 || o_pe_if_valid == '0);

  a_flt_cfg_apart :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_pe_fcfg_valid == '0 || o_pe_flt_valid == '0);

  a_if_half_held :
  assert property (@(posedge clk) disable iff (!clear_n) if_half_r |-> if_data && $stable(if_head));

  a_flt_beat_held :
  assert property (@(posedge clk) disable iff (!clear_n) flt_beat_r != '0 |-> flt_data && $stable(
      flt_head
  ));

  a_ifmap_input_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_ifmap_valid && !o_ifmap_ready |=> i_ifmap_valid && $stable(
      i_ifmap
  ));

  a_filter_input_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_filter_valid && !o_filter_ready |=> i_filter_valid && $stable(
      i_filter
  ));

  a_idle_only_when_empty :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_idle |-> !if_half_r && flt_beat_r == '0 && o_pe_cfg_valid == '0 && o_pe_if_valid == '0
      && o_pe_fcfg_valid == '0 && o_pe_flt_valid == '0);
`endif

endmodule
