// Formal harness of one NoC row stage, from its input stream to one of its PEs.
module bz_noc_formal_row
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_noc_formal_pkg::*;
#(
    parameter int ARRAY_COLS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,

    input logic            i_ifmap_valid,
    input bz_ifmap_word_t  i_ifmap,
    input logic            i_filter_valid,
    input bz_filter_word_t i_filter,

    input logic [ARRAY_COLS-1:0] i_pe_cfg_ready,
    input logic [ARRAY_COLS-1:0] i_pe_if_ready,
    input logic [ARRAY_COLS-1:0] i_pe_fcfg_ready,
    input logic [ARRAY_COLS-1:0] i_pe_flt_ready,

    input logic [ROW_IDX_W-1:0] i_row,  // row of the stage and tracked column, taken during reset
    input logic [COL_IDX_W-1:0] i_col,
    input logic [1:0] i_pick_ifmap,
    input logic [1:0] i_pick_filter
);

  localparam int BEAT_W = $bits(filter_beat_t);
  localparam int BEATS = GLB_WORD_W / BEAT_W;
  localparam int HALF_W = $bits(ifmap_half_t);
  localparam int BEAT_IDX_W = $clog2(BEATS);
  localparam int COL_SEL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
`ifdef BZ_FORMAL_FILTER
  localparam bit CHECK_IFMAP = 1'b0;
`else
  localparam bit CHECK_IFMAP = 1'b1;
`endif
`ifdef BZ_FORMAL_IFMAP
  localparam bit CHECK_FILTER = 1'b0;
`else
  localparam bit CHECK_FILTER = 1'b1;
`endif

  // DESIGN
  logic                          ifmap_ready;
  logic                          filter_ready;
  logic         [ARRAY_COLS-1:0] pe_cfg_valid;
  bz_pe_cfg_t   [ARRAY_COLS-1:0] pe_cfg;
  logic         [ARRAY_COLS-1:0] pe_if_valid;
  ifmap_half_t                   pe_if_data;
  logic         [ARRAY_COLS-1:0] pe_fcfg_valid;
  bz_pe_fcfg_t  [ARRAY_COLS-1:0] pe_fcfg;
  logic         [ARRAY_COLS-1:0] pe_flt_valid;
  filter_beat_t                  pe_flt_data;
  logic                          row_idle;
  logic         [ ROW_IDX_W-1:0] row_r;
  logic         [ COL_IDX_W-1:0] col_r;
  logic         [ COL_SEL_W-1:0] col_sel;  // in range by the assumption below

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_r <= i_row;
      col_r <= i_col;
    end
  end

  assign col_sel = col_r[COL_SEL_W-1:0];

  bz_noc_row #(
      .ARRAY_COLS(ARRAY_COLS)
  ) u_row (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_row          (row_r),
      .i_ifmap_valid  (i_ifmap_valid),
      .o_ifmap_ready  (ifmap_ready),
      .i_ifmap        (i_ifmap),
      .i_filter_valid (i_filter_valid),
      .o_filter_ready (filter_ready),
      .i_filter       (i_filter),
      .o_pe_cfg_valid (pe_cfg_valid),
      .i_pe_cfg_ready (i_pe_cfg_ready),
      .o_pe_cfg       (pe_cfg),
      .o_pe_if_valid  (pe_if_valid),
      .i_pe_if_ready  (i_pe_if_ready),
      .o_pe_if_data   (pe_if_data),
      .o_pe_fcfg_valid(pe_fcfg_valid),
      .i_pe_fcfg_ready(i_pe_fcfg_ready),
      .o_pe_fcfg      (pe_fcfg),
      .o_pe_flt_valid (pe_flt_valid),
      .i_pe_flt_ready (i_pe_flt_ready),
      .o_pe_flt_data  (pe_flt_data),
      .i_flush        (i_flush),
      .o_idle         (row_idle)
  );

  logic unused_outputs;

  assign unused_outputs = ^{pe_cfg, pe_fcfg, row_idle};

  // INPUT RULES
  // The global stage holds a word it offers until the row takes it, and
  // sends only defined kinds.
  logic clear_n;
  logic if_take;
  logic flt_take;

  always_comb begin
    assume (32'(i_col) < ARRAY_COLS);
  end

  // REFERENCE IDS
  if_ids_t  if_ids_r;
  flt_ids_t flt_ids_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      if_ids_r  <= '0;
      flt_ids_r <= '0;
    end else begin
      if (if_take) begin
        if_ids_r <= if_apply(if_ids_r, i_ifmap, row_r, col_r);
      end
      if (flt_take) begin
        flt_ids_r <= flt_apply(flt_ids_r, i_filter, row_r, col_r);
      end
    end
  end

  // TRACKED WORDS
  bz_noc_formal_source #(
      .IF_UNITS    (2),
      .IF_UNIT_W   (HALF_W),
      .FLT_UNITS   (BEATS),
      .FLT_UNIT_W  (BEAT_W),
      .CHECK_IFMAP (CHECK_IFMAP),
      .CHECK_FILTER(CHECK_FILTER)
  ) u_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_flush       (i_flush),
      .i_ifmap_valid (i_ifmap_valid),
      .i_ifmap_ready (ifmap_ready),
      .i_ifmap       (i_ifmap),
      .i_filter_valid(i_filter_valid),
      .i_filter_ready(filter_ready),
      .i_filter      (i_filter),
      .o_clear_n     (clear_n),
      .o_ifmap_take  (if_take),
      .o_filter_take (flt_take),
      .i_if_match    (if_match(if_ids_r, i_ifmap)),
      .i_pick_ifmap  (i_pick_ifmap),
      .i_if_deliver  (pe_if_valid[col_sel] && i_pe_if_ready[col_sel]),
      .i_if_unit     (pe_if_data),
      .i_if_queued   (u_row.if_head_valid || pe_if_valid[col_sel]),
      .i_flt_match   (flt_match(flt_ids_r, i_filter, row_r)),
      .i_pick_filter (i_pick_filter),
      .i_flt_deliver (pe_flt_valid[col_sel] && i_pe_flt_ready[col_sel]),
      .i_flt_unit    (pe_flt_data),
      .i_flt_queued  (u_row.flt_head_valid || pe_flt_valid[col_sel])
  );

  // OFFER RULES
  // An offer the tracked PE does not take stays with the same data, and no
  // data unit is offered to the row while a configuration is.
  logic         if_kept_r;
  logic         flt_kept_r;
  ifmap_half_t  if_last_r;
  filter_beat_t flt_last_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      if_kept_r  <= 1'b0;
      flt_kept_r <= 1'b0;
    end else begin
      if_kept_r  <= pe_if_valid[col_sel] && !i_pe_if_ready[col_sel];
      flt_kept_r <= pe_flt_valid[col_sel] && !i_pe_flt_ready[col_sel];
    end
    if_last_r  <= pe_if_data;
    flt_last_r <= pe_flt_data;
  end

  always_comb begin
    if (clear_n) begin
      if (CHECK_IFMAP) begin
        assert (!if_kept_r || (pe_if_valid[col_sel] && pe_if_data == if_last_r));
        assert (pe_if_valid == '0 || pe_cfg_valid == '0);
      end
      if (CHECK_FILTER) begin
        assert (!flt_kept_r || (pe_flt_valid[col_sel] && pe_flt_data == flt_last_r));
        assert (pe_flt_valid == '0 || pe_fcfg_valid == '0);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The stage's own IDs, advanced over the words still in its queue, are
  // the reference IDs, and a tracked word in the queue expects exactly what
  // the IDs in force when it reaches the head give it. A unit offered to the
  // tracked PE is the next one its tracker expects, and while the head word
  // is partly loaded the offer register holds its last loaded unit.
`ifdef FORMAL
  if_ids_t               if_row_ids;
  if_ids_t               if_head_ids;
  if_ids_t               if_tail_ids;
  bz_ifmap_word_t        if_head;
  bz_ifmap_word_t        if_next;
  logic            [1:0] if_count;
  flt_ids_t              flt_row_ids;
  flt_ids_t              flt_head_ids;
  flt_ids_t              flt_tail_ids;
  bz_filter_word_t       flt_head;
  bz_filter_word_t       flt_next;
  logic            [1:0] flt_count;

  always_comb begin
    if_count = u_row.u_ifmap_queue.count_r;
    if_head = u_row.u_ifmap_queue.slot_r[u_row.u_ifmap_queue.rd_ptr_r];
    if_next = u_row.u_ifmap_queue.slot_r[!u_row.u_ifmap_queue.rd_ptr_r];

    if_row_ids.pend_dw = u_row.pend_pass_r.mode == PE_MODE_DW;
    if_row_ids.pend_rows = u_row.pend_pass_r.rows;
    if_row_ids.pend_cols = u_row.pend_pass_r.cols;
    if_row_ids.pend_u = u_row.pend_pass_r.u;
    if_row_ids.pend_g = u_row.pend_group_r;
    if_row_ids.pend_r = u_row.pend_filter_row_r;
    if_row_ids.pend_dg = u_row.pend_dw_group_r[col_sel];
    if_row_ids.pend_e = u_row.pend_out_row_r[col_sel];
    if_row_ids.active = u_row.active_r[col_sel];
    if_row_ids.dw = u_row.dw_r;
    if_row_ids.g = u_row.group_r;
    if_row_ids.col_grp = u_row.col_group_r[col_sel];
    if_row_ids.col_row = u_row.col_row_r[col_sel];
    if_head_ids = if_apply(if_row_ids, if_head, row_r, col_r);
    if_tail_ids = (if_count == 2'd2) ? if_apply(if_head_ids, if_next, row_r, col_r) :
        (if_count == 2'd1) ? if_head_ids : if_row_ids;

    flt_count = u_row.u_filter_queue.count_r;
    flt_head = u_row.u_filter_queue.slot_r[u_row.u_filter_queue.rd_ptr_r];
    flt_next = u_row.u_filter_queue.slot_r[!u_row.u_filter_queue.rd_ptr_r];

    flt_row_ids.pend_active = u_row.flt_pend_r.rows[row_r] && u_row.flt_pend_r.cols[col_r];
    flt_row_ids.pend_mb = u_row.flt_pend_r.mb[col_r];
    flt_row_ids.active = u_row.flt_active_r[col_sel];
    flt_row_ids.mb = u_row.flt_block_r[col_sel];
    flt_head_ids = flt_apply(flt_row_ids, flt_head, row_r, col_r);
    flt_tail_ids = (flt_count == 2'd2) ? flt_apply(flt_head_ids, flt_next, row_r, col_r) :
        (flt_count == 2'd1) ? flt_head_ids : flt_row_ids;
  end

  // Marks of a queued word. Every data word has consistent marks in all its
  // units, and a tracked word is in the queue only while its tracker waits.
  function automatic logic if_marks_fit(bz_ifmap_word_t word, logic first_wait, logic second_wait);
    logic first;
    logic second;

    first  = word.data[0];
    second = word.data[1];
    return word.kind != NOC_DATA || (word.data[HALF_W] == first && word.data[HALF_W+1] == second
        && !(first && second) && (!(first || second) || (!word.data[2] && word.data[HALF_W+2]))
        && (!first || first_wait) && (!second || second_wait));
  endfunction

  function automatic logic flt_marks_fit(bz_filter_word_t word, logic first_wait,
                                         logic second_wait);
    logic fit;
    logic first;
    logic second;

    first  = word.data[0];
    second = word.data[1];
    fit    = !(first && second) && (!first || first_wait) && (!second || second_wait);
    for (int beat = 0; beat < BEATS; beat++) begin
      fit &= word.data[beat*BEAT_W] == first && word.data[beat*BEAT_W+1] == second;
      if (first || second) begin
        fit &= word.data[beat*BEAT_W+2+:2] == 2'(beat);
      end
    end
    return word.kind != NOC_DATA || fit;
  endfunction

  logic if_head_first;
  logic if_head_second;
  logic if_next_first;
  logic if_next_second;
  logic flt_head_first;
  logic flt_head_second;
  logic flt_next_first;
  logic flt_next_second;

  assign if_head_first   = if_count != '0 && if_head.kind == NOC_DATA && if_head.data[0];
  assign if_head_second  = if_count != '0 && if_head.kind == NOC_DATA && if_head.data[1];
  assign if_next_first   = if_count == 2'd2 && if_next.kind == NOC_DATA && if_next.data[0];
  assign if_next_second  = if_count == 2'd2 && if_next.kind == NOC_DATA && if_next.data[1];
  assign flt_head_first  = flt_count != '0 && flt_head.kind == NOC_DATA && flt_head.data[0];
  assign flt_head_second = flt_count != '0 && flt_head.kind == NOC_DATA && flt_head.data[1];
  assign flt_next_first  = flt_count == 2'd2 && flt_next.kind == NOC_DATA && flt_next.data[0];
  assign flt_next_second = flt_count == 2'd2 && flt_next.kind == NOC_DATA && flt_next.data[1];

  logic                  if_flag;
  logic                  if_out_first;
  logic                  if_out_second;
  logic                  if_out_index;
  logic                  flt_flag;
  logic                  flt_out_first;
  logic                  flt_out_second;
  logic [           1:0] flt_out_index;
  logic [BEAT_IDX_W-1:0] flt_loaded;  // beats of the head word taken by the tracked PE
  logic [BEAT_IDX_W-1:0] flt_last_loaded;

  assign if_flag         = u_row.if_flag_r[col_sel];
  assign if_out_first    = if_flag && u_row.if_out_r[0];
  assign if_out_second   = if_flag && u_row.if_out_r[1];
  assign if_out_index    = u_row.if_out_r[2];
  assign flt_flag        = u_row.flt_flag_r[col_sel];
  assign flt_out_first   = flt_flag && u_row.flt_out_r[0];
  assign flt_out_second  = flt_flag && u_row.flt_out_r[1];
  assign flt_out_index   = u_row.flt_out_r[3:2];
  assign flt_last_loaded = u_row.flt_beat_r - 1'b1;
  assign flt_loaded      = u_row.flt_beat_r - BEAT_IDX_W'(u_row.flt_beat_r != '0 && flt_flag);

  always_comb begin
    if (rst_n) begin
      assert (32'(col_r) < ARRAY_COLS);
    end
    if (clear_n) begin
      if (CHECK_IFMAP) begin
        assert (if_count <= 2'd2);
        assert (u_row.u_ifmap_queue.full_r == (if_count == 2'd2));
        assert (u_row.u_ifmap_queue.empty_r == (if_count == '0));
        assert ((u_row.u_ifmap_queue.wr_ptr_r == u_row.u_ifmap_queue.rd_ptr_r)
            == (if_count != 2'd1));
        assert (if_ids_r == if_tail_ids);
        assert (if_count == '0 || if_marks_fit(
            if_head, u_source.u_if_track.first_r == 2'd1, u_source.u_if_track.second_r == 2'd1
        ));
        assert (if_count != 2'd2 || if_marks_fit(
            if_next, u_source.u_if_track.first_r == 2'd1, u_source.u_if_track.second_r == 2'd1
        ));
        assert (!u_row.if_half_r || (if_count != '0 && if_head.kind == NOC_DATA
            && u_row.if_target != '0));
        assert (!u_row.if_half_r || (u_row.if_out_r == if_head.data[0+:HALF_W]
            && (u_row.if_flag_r & ~u_row.if_target) == '0));
        assert (u_row.if_half_r || !(if_out_first || if_out_second) || if_out_index);
        if (if_out_first) begin
          assert (u_source.u_if_track.first_owed && !u_row.if_out_r[1]
              && if_out_index == u_source.u_if_track.first_count_r);
          assert (!if_next_first && (u_row.if_half_r || !if_head_first));
        end
        if (if_out_second) begin
          assert (u_source.u_if_track.second_owed && !u_source.u_if_track.first_owed
              && if_out_index == u_source.u_if_track.second_count_r);
          assert (!if_next_second && (u_row.if_half_r || !if_head_second));
        end
        assert (u_source.u_if_track.first_r != 2'd3 && u_source.u_if_track.second_r != 2'd3);
        assert (u_source.u_if_track.second_r == 2'd0 || u_source.u_if_track.first_r != 2'd0);
        assert (!(if_head_second && if_next_first));
        assert (!(if_head_first && if_next_first) && !(if_head_second && if_next_second));
        if (u_source.u_if_track.first_owed) begin
          assert (if_head_first || if_next_first || if_out_first);
        end
        if (if_head_first) begin
          assert (u_source.u_if_track.first_expect_r == if_match(if_row_ids, if_head));
          assert (u_source.u_if_track.first_count_r == (u_source.u_if_track.first_expect_r ? u_row.if_half_r && !if_flag : 1'b0));
        end else begin
          assert (u_source.u_if_track.first_count_r == '0 || u_source.u_if_track.first_r != 2'd1
              || if_out_first);
        end
        if (if_next_first) begin
          assert (u_source.u_if_track.first_expect_r == if_match(if_head_ids, if_next));
        end
        if (u_source.u_if_track.second_owed) begin
          assert (if_head_second || if_next_second || if_out_second);
        end
        if (if_head_second) begin
          assert (u_source.u_if_track.second_expect_r == if_match(if_row_ids, if_head));
          assert (u_source.u_if_track.second_count_r == (u_source.u_if_track.second_expect_r ? u_row.if_half_r && !if_flag : 1'b0));
        end else begin
          assert (u_source.u_if_track.second_count_r == '0 || u_source.u_if_track.second_r != 2'd1
              || if_out_second);
        end
        if (if_next_second) begin
          assert (u_source.u_if_track.second_expect_r == if_match(if_head_ids, if_next));
        end
      end

      if (CHECK_FILTER) begin
        assert (flt_count <= 2'd2);
        assert (u_row.u_filter_queue.full_r == (flt_count == 2'd2));
        assert (u_row.u_filter_queue.empty_r == (flt_count == '0));
        assert ((u_row.u_filter_queue.wr_ptr_r == u_row.u_filter_queue.rd_ptr_r)
            == (flt_count != 2'd1));
        assert (flt_ids_r == flt_tail_ids);
        assert (flt_count == '0 || flt_marks_fit(
            flt_head, u_source.u_flt_track.first_r == 2'd1, u_source.u_flt_track.second_r == 2'd1
        ));
        assert (flt_count != 2'd2 || flt_marks_fit(
            flt_next, u_source.u_flt_track.first_r == 2'd1, u_source.u_flt_track.second_r == 2'd1
        ));
        assert (u_row.flt_beat_r == '0 || (flt_count != '0 && flt_head.kind == NOC_DATA
            && u_row.flt_target != '0));
        assert (u_row.flt_beat_r == '0 || (u_row.flt_out_r == flt_head.data[flt_last_loaded*BEAT_W+:BEAT_W]
            && (u_row.flt_flag_r & ~u_row.flt_target) == '0));
        assert (u_row.flt_beat_r != '0 || !(flt_out_first || flt_out_second)
            || flt_out_index == 2'(BEATS - 1));
        if (flt_out_first) begin
          assert (u_source.u_flt_track.first_owed && !u_row.flt_out_r[1]
              && flt_out_index == u_source.u_flt_track.first_count_r);
          assert (!flt_next_first && (u_row.flt_beat_r != '0 || !flt_head_first));
        end
        if (flt_out_second) begin
          assert (u_source.u_flt_track.second_owed && !u_source.u_flt_track.first_owed
              && flt_out_index == u_source.u_flt_track.second_count_r);
          assert (!flt_next_second && (u_row.flt_beat_r != '0 || !flt_head_second));
        end
        assert (u_source.u_flt_track.first_r != 2'd3 && u_source.u_flt_track.second_r != 2'd3);
        assert (u_source.u_flt_track.second_r == 2'd0 || u_source.u_flt_track.first_r != 2'd0);
        assert (!(flt_head_second && flt_next_first));
        assert (!(flt_head_first && flt_next_first) && !(flt_head_second && flt_next_second));
        if (u_source.u_flt_track.first_owed) begin
          assert (flt_head_first || flt_next_first || flt_out_first);
        end
        if (flt_head_first) begin
          assert (u_source.u_flt_track.first_expect_r == flt_match(flt_row_ids, flt_head, row_r));
          assert (u_source.u_flt_track.first_count_r == (u_source.u_flt_track.first_expect_r ? flt_loaded : '0));
        end else begin
          assert (u_source.u_flt_track.first_count_r == '0 || u_source.u_flt_track.first_r != 2'd1
              || flt_out_first);
        end
        if (flt_next_first) begin
          assert (u_source.u_flt_track.first_expect_r == flt_match(flt_head_ids, flt_next, row_r));
        end
        if (u_source.u_flt_track.second_owed) begin
          assert (flt_head_second || flt_next_second || flt_out_second);
        end
        if (flt_head_second) begin
          assert (u_source.u_flt_track.second_expect_r == flt_match(flt_row_ids, flt_head, row_r));
          assert (u_source.u_flt_track.second_count_r == (u_source.u_flt_track.second_expect_r ? flt_loaded : '0));
        end else begin
          assert (u_source.u_flt_track.second_count_r == '0 || u_source.u_flt_track.second_r != 2'd1
              || flt_out_second);
        end
        if (flt_next_second) begin
          assert (u_source.u_flt_track.second_expect_r == flt_match(flt_head_ids, flt_next, row_r));
        end
      end
    end
  end
`endif

endmodule
