// Formal harness of the filter and ifmap multicast through the global and row stages.
module bz_noc_formal
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_ROWS = 2,
    parameter int ARRAY_COLS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,

    input logic            i_filter_valid,
    input bz_filter_word_t i_filter,
    input logic            i_ifmap_valid,
    input bz_ifmap_word_t  i_ifmap,

    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] i_pe_cfg_ready,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] i_pe_if_ready,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] i_pe_fcfg_ready,
    input logic [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] i_pe_flt_ready,

    input logic [ROW_IDX_W-1:0] i_row,         // tracked PE, taken during reset
    input logic [COL_IDX_W-1:0] i_col,
    input logic [          1:0] i_pick_ifmap,  // first and second tracked word
    input logic [          1:0] i_pick_filter
);

  localparam int BEAT_W = $bits(filter_beat_t);
  localparam int BEATS = GLB_WORD_W / BEAT_W;
  localparam int HALF_W = $bits(ifmap_half_t);
  localparam int HALF_COLS = MAX_COLS / 2;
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
  localparam int ROW_SEL_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1;
  localparam int COL_SEL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;

  // DESIGN
  logic                                             filter_ready;
  logic                                             ifmap_ready;
  logic            [ARRAY_ROWS-1:0]                 row_filter_valid;
  logic            [ARRAY_ROWS-1:0]                 row_filter_ready;
  bz_filter_word_t                                  row_filter;
  logic            [ARRAY_ROWS-1:0]                 row_ifmap_valid;
  logic            [ARRAY_ROWS-1:0]                 row_ifmap_ready;
  bz_ifmap_word_t                                   row_ifmap;
  logic                                             noc_idle;

  logic            [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_cfg_valid;
  bz_pe_cfg_t      [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_cfg;
  logic            [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_if_valid;
  ifmap_half_t     [ARRAY_ROWS-1:0]                 pe_if_data;
  logic            [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_fcfg_valid;
  bz_pe_fcfg_t     [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_fcfg;
  logic            [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] pe_flt_valid;
  filter_beat_t    [ARRAY_ROWS-1:0]                 pe_flt_data;
  logic            [ARRAY_ROWS-1:0]                 row_idle;

  // Psum engine outputs, unused here
  logic            [ARRAY_COLS-1:0]                 col_psum_valid;
  lane_word_t      [ARRAY_COLS-1:0]                 col_psum;
  logic            [ARRAY_COLS-1:0]                 col_out_ready;
  logic                                             psum_cmd_ready;
  logic                                             glb_prd_valid;
  bz_glb_req_t                                      glb_prd_req;
  logic                                             glb_pwr_valid;
  bz_glb_req_t                                      glb_pwr_req;
  logic                                             ppu_valid;
  bz_psum_word_t                                    ppu;
  logic                                             unused_outputs;

  assign unused_outputs = ^{col_psum_valid, col_psum, col_out_ready, psum_cmd_ready, glb_prd_valid, glb_prd_req, glb_pwr_valid, glb_pwr_req, ppu_valid, ppu, noc_idle, row_idle, pe_cfg_valid, pe_cfg, pe_fcfg_valid, pe_fcfg};

  // The psum engines share the module but none of the multicast logic, so
  // their inputs are tied off and their outputs left open.
  bz_noc #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_noc (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_valid    (i_filter_valid),
      .o_filter_ready    (filter_ready),
      .i_filter          (i_filter),
      .i_ifmap_valid     (i_ifmap_valid),
      .o_ifmap_ready     (ifmap_ready),
      .i_ifmap           (i_ifmap),
      .o_row_filter_valid(row_filter_valid),
      .i_row_filter_ready(row_filter_ready),
      .o_row_filter      (row_filter),
      .o_row_ifmap_valid (row_ifmap_valid),
      .i_row_ifmap_ready (row_ifmap_ready),
      .o_row_ifmap       (row_ifmap),
      .o_col_psum_valid  (col_psum_valid),
      .i_col_psum_ready  ('0),
      .o_col_psum        (col_psum),
      .i_col_out_valid   ('0),
      .o_col_out_ready   (col_out_ready),
      .i_col_out         ('0),
      .i_psum_cmd_valid  (1'b0),
      .o_psum_cmd_ready  (psum_cmd_ready),
      .i_psum_cmd        ('0),
      .o_glb_prd_valid   (glb_prd_valid),
      .i_glb_prd_ready   (1'b0),
      .o_glb_prd_req     (glb_prd_req),
      .i_glb_prd_rvalid  (1'b0),
      .i_glb_prd_rdata   ('0),
      .o_glb_pwr_valid   (glb_pwr_valid),
      .i_glb_pwr_ready   (1'b0),
      .o_glb_pwr_req     (glb_pwr_req),
      .o_ppu_valid       (ppu_valid),
      .i_ppu_ready       (1'b0),
      .o_ppu             (ppu),
      .i_ppu_hold        ('0),
      .i_flush           (i_flush),
      .o_idle            (noc_idle)
  );

  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row
    bz_noc_row #(
        .ARRAY_COLS(ARRAY_COLS)
    ) u_row (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_row          (ROW_IDX_W'(row)),
        .i_ifmap_valid  (row_ifmap_valid[row]),
        .o_ifmap_ready  (row_ifmap_ready[row]),
        .i_ifmap        (row_ifmap),
        .i_filter_valid (row_filter_valid[row]),
        .o_filter_ready (row_filter_ready[row]),
        .i_filter       (row_filter),
        .o_pe_cfg_valid (pe_cfg_valid[row]),
        .i_pe_cfg_ready (i_pe_cfg_ready[row]),
        .o_pe_cfg       (pe_cfg[row]),
        .o_pe_if_valid  (pe_if_valid[row]),
        .i_pe_if_ready  (i_pe_if_ready[row]),
        .o_pe_if_data   (pe_if_data[row]),
        .o_pe_fcfg_valid(pe_fcfg_valid[row]),
        .i_pe_fcfg_ready(i_pe_fcfg_ready[row]),
        .o_pe_fcfg      (pe_fcfg[row]),
        .o_pe_flt_valid (pe_flt_valid[row]),
        .i_pe_flt_ready (i_pe_flt_ready[row]),
        .o_pe_flt_data  (pe_flt_data[row]),
        .i_flush        (i_flush),
        .o_idle         (row_idle[row])
    );
  end

  // TRACKED PE
  logic [ROW_IDX_W-1:0] row_r;
  logic [COL_IDX_W-1:0] col_r;
  logic [ROW_SEL_W-1:0] row_sel;  // in range by the assumption below
  logic [COL_SEL_W-1:0] col_sel;

  assign row_sel = row_r[ROW_SEL_W-1:0];
  assign col_sel = col_r[COL_SEL_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_r <= i_row;
      col_r <= i_col;
    end
  end

  // FEEDER RULES AND TRACKED WORDS
  logic clear_n;
  logic filter_take;
  logic ifmap_take;
  logic if_match;
  logic flt_match;
  logic if_queued;
  logic flt_queued;

  always_comb begin
    assume (32'(i_row) < ARRAY_ROWS && 32'(i_col) < ARRAY_COLS);
  end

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
      .o_ifmap_take  (ifmap_take),
      .o_filter_take (filter_take),
      .i_if_match    (if_match),
      .i_pick_ifmap  (i_pick_ifmap),
      .i_if_deliver  (pe_if_valid[row_sel][col_sel] && i_pe_if_ready[row_sel][col_sel]),
      .i_if_unit     (pe_if_data[row_sel]),
      .i_if_queued   (if_queued),
      .i_flt_match   (flt_match),
      .i_pick_filter (i_pick_filter),
      .i_flt_deliver (pe_flt_valid[row_sel][col_sel] && i_pe_flt_ready[row_sel][col_sel]),
      .i_flt_unit    (pe_flt_data[row_sel]),
      .i_flt_queued  (flt_queued)
  );

  // REFERENCE CONFIGURATION
  // The tracked PE's IDs as the bus words program them, pending until the
  // marker and committed at it, in the order the feeder sends them.
  bz_pass_cfg_t                   if_pass;
  bz_rows_cfg_t                   if_rows;
  bz_cols_half_t                  if_cols;
  bz_filter_cfg_t                 flt_cfg;
  logic                           pend_dw_r;
  logic           [ROW_CNT_W-1:0] pend_rows_r;
  logic           [COL_CNT_W-1:0] pend_cols_r;
  logic           [ STRIDE_W-1:0] pend_u_r;
  logic           [  GROUP_W-1:0] pend_g_r;
  logic           [ KERNEL_W-1:0] pend_r_r;
  logic           [  GROUP_W-1:0] pend_dg_r;
  logic           [    IMG_W-1:0] pend_e_r;
  logic                           pend_flt_active_r;
  logic           [   MBLK_W-1:0] pend_mb_r;
  logic                           if_active_r;
  logic                           if_dw_r;
  logic           [  GROUP_W-1:0] if_g_r;
  logic           [  GROUP_W-1:0] if_col_grp_r;
  logic           [    IMG_W-1:0] if_col_row_r;
  logic                           flt_active_r;
  logic           [   MBLK_W-1:0] flt_mb_r;
  logic           [    IMG_W-1:0] pend_col_row;

  assign if_pass = bz_pass_cfg_t'(i_ifmap.data[$bits(bz_pass_cfg_t)-1:0]);
  assign if_rows = bz_rows_cfg_t'(i_ifmap.data[$bits(bz_rows_cfg_t)-1:0]);
  assign if_cols = bz_cols_half_t'(i_ifmap.data);
  assign flt_cfg = bz_filter_cfg_t'(i_filter.data[$bits(bz_filter_cfg_t)-1:0]);
  assign pend_col_row = IMG_W'(pend_e_r * pend_u_r + IMG_W'(pend_r_r));

  logic unused_cfg_bits;

  assign unused_cfg_bits = ^{if_pass, flt_cfg};

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pend_dw_r         <= 1'b0;
      pend_rows_r       <= '0;
      pend_cols_r       <= '0;
      pend_u_r          <= '0;
      pend_g_r          <= '0;
      pend_r_r          <= '0;
      pend_dg_r         <= '0;
      pend_e_r          <= '0;
      pend_flt_active_r <= 1'b0;
      pend_mb_r         <= '0;
      if_active_r       <= 1'b0;
      if_dw_r           <= 1'b0;
      if_g_r            <= '0;
      if_col_grp_r      <= '0;
      if_col_row_r      <= '0;
      flt_active_r      <= 1'b0;
      flt_mb_r          <= '0;
    end else begin
      if (ifmap_take && i_ifmap.kind == NOC_CFG) begin
        case (i_ifmap.cfg)
          CFG_PASS: begin
            pend_dw_r   <= if_pass.mode == PE_MODE_DW;
            pend_rows_r <= if_pass.rows;
            pend_cols_r <= if_pass.cols;
            pend_u_r    <= if_pass.u;
          end
          CFG_ROWS: begin
            pend_g_r <= if_rows[row_r].g;
            pend_r_r <= if_rows[row_r].r;
          end
          CFG_COLS_LO: begin
            if (col_r < COL_IDX_W'(HALF_COLS)) begin
              pend_dg_r <= if_cols[col_r[2:0]].dg;
              pend_e_r  <= if_cols[col_r[2:0]].e;
            end
          end
          default: begin
            if (col_r >= COL_IDX_W'(HALF_COLS)) begin
              pend_dg_r <= if_cols[col_r[2:0]].dg;
              pend_e_r  <= if_cols[col_r[2:0]].e;
            end
          end
        endcase
      end
      if (ifmap_take && i_ifmap.kind == NOC_MARK) begin
        if_active_r  <= ROW_CNT_W'(row_r) < pend_rows_r && COL_CNT_W'(col_r) < pend_cols_r;
        if_dw_r      <= pend_dw_r;
        if_g_r       <= pend_g_r;
        if_col_grp_r <= pend_dw_r ? pend_dg_r : '0;
        if_col_row_r <= pend_col_row;
      end

      if (filter_take && i_filter.kind == NOC_CFG) begin
        pend_flt_active_r <= flt_cfg.rows[row_r] && flt_cfg.cols[col_r];
        pend_mb_r         <= flt_cfg.mb[col_r];
      end
      if (filter_take && i_filter.kind == NOC_MARK) begin
        flt_active_r <= pend_flt_active_r;
        flt_mb_r     <= pend_mb_r;
      end
    end
  end

  assign if_match = if_active_r && (if_dw_r || i_ifmap.row_tag == if_g_r)
      && i_ifmap.col_grp == if_col_grp_r && i_ifmap.col_row == if_col_row_r;
  assign flt_match = flt_active_r && i_filter.row_tag == row_r && i_filter.col_tag == flt_mb_r;

  // QUEUED WORDS
  // The stages still hold a word for the tracked PE while the global queue or
  // the PE's row queue is not empty, or while the row offers the PE a unit.
  logic [ARRAY_ROWS-1:0] row_if_queued;
  logic [ARRAY_ROWS-1:0] row_flt_queued;

  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row_queued
    assign row_if_queued[row]  = gen_row[row].u_row.if_head_valid || pe_if_valid[row][col_sel];
    assign row_flt_queued[row] = gen_row[row].u_row.flt_head_valid || pe_flt_valid[row][col_sel];
  end

  assign if_queued  = u_noc.ifmap_head_valid || row_if_queued[row_sel];
  assign flt_queued = u_noc.filter_head_valid || row_flt_queued[row_sel];

endmodule
