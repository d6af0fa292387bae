// Post-processing unit that requantizes the final sums, writes INT8 output rows and pools tiles.
module bz_ppu
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int PPU_LANES = MAX_PPU_LANES,
    parameter int ARRAY_COLS = MAX_COLS,
    localparam int COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          i_cmd_valid,
    output logic          o_cmd_ready,
    input  bz_ppu_cmd_t   i_cmd,
    output logic          o_done,
    output logic          o_pool_done,
    input  logic          i_psum_valid,
    output logic          o_psum_ready,
    input  bz_psum_word_t i_psum,
    output logic          o_glb_rd_valid,
    input  logic          i_glb_rd_ready,
    output bz_glb_req_t   o_glb_rd_req,
    input  logic          i_glb_rd_rvalid,
    input  glb_word_t     i_glb_rd_rdata,
    output logic          o_glb_wr_valid,
    input  logic          i_glb_wr_ready,
    output bz_glb_req_t   o_glb_wr_req,
    input  logic          i_flush,
    output logic          o_idle
);

  localparam int ELEMENT_LANES = 2 * LANES;  // two chain words per cycle
  localparam int MULT_W = 16;
  localparam int SHIFT_W = 6;
  localparam int LANE_STAGES = 5;
  localparam int WRITE_DEPTH = 128;
  localparam int Q_W = $clog2(MAX_P4);
  localparam int POS_W = $clog2(ENTRIES_PER_WORD);
  localparam int COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ACCEPT_LIMIT = COUNT_W'(WRITE_DEPTH - 2);

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMAND SLOTS
  // Two slots alternate, so the parameters of one pass load while the sums
  // of the other are processed. A slot is released by its o_done. Pooling
  // commands go to the pooling engine in command order.
  bz_ppu_pass_t       cmd_r                                                   [2];
  logic         [1:0] slot_valid_r;
  logic         [1:0] slot_valid_nxt;
  logic         [1:0] slot_loaded_r;
  logic         [1:0] slot_loaded_nxt;
  logic         [1:0] slot_summed_r;  // every sum taken, words still draining
  logic         [1:0] slot_summed_nxt;
  logic               fill_slot_r;
  logic               load_slot_r;
  logic               sum_slot_r;
  logic               sum_slot_nxt;
  logic               free_slot_r;
  logic               cmd_take;
  logic               pool_take;
  logic               pool_ready;
  logic               load_done;
  logic               sum_end;
  logic               accept;  // psum word taken

  assign o_cmd_ready = clear_n && (i_cmd.kind == PPU_POOL ? pool_ready : !slot_valid_r[fill_slot_r]);
  assign cmd_take = i_cmd_valid && o_cmd_ready && i_cmd.kind == PPU_PASS;
  assign pool_take = i_cmd_valid && i_cmd.kind == PPU_POOL;

  always_comb begin
    slot_valid_nxt  = slot_valid_r;
    slot_loaded_nxt = slot_loaded_r;
    slot_summed_nxt = slot_summed_r;
    if (cmd_take) begin
      slot_valid_nxt[fill_slot_r]  = 1'b1;
      slot_loaded_nxt[fill_slot_r] = 1'b0;
      slot_summed_nxt[fill_slot_r] = 1'b0;
    end
    if (sum_end) begin
      slot_summed_nxt[sum_slot_r] = 1'b1;
    end
    if (load_done) begin
      slot_loaded_nxt[load_slot_r] = 1'b1;
    end
    if (o_done) begin
      slot_valid_nxt[free_slot_r]  = 1'b0;
      slot_loaded_nxt[free_slot_r] = 1'b0;
    end
    sum_slot_nxt = sum_slot_r ^ sum_end;
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      slot_valid_r  <= '0;
      slot_loaded_r <= '0;
      slot_summed_r <= '0;
      fill_slot_r   <= 1'b0;
      load_slot_r   <= 1'b0;
      sum_slot_r    <= 1'b0;
      free_slot_r   <= 1'b0;
    end else begin
      slot_valid_r  <= slot_valid_nxt;
      slot_loaded_r <= slot_loaded_nxt;
      slot_summed_r <= slot_summed_nxt;
      fill_slot_r   <= fill_slot_r ^ cmd_take;
      load_slot_r   <= load_slot_r ^ load_done;
      sum_slot_r    <= sum_slot_nxt;
      free_slot_r   <= free_slot_r ^ o_done;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_r[fill_slot_r] <= i_cmd.pass;
    end
  end

  // COLUMN TABLE
  // The loader walks the columns of a pass and stores each column's output
  // and residual word, first group and number of groups below M4. Groups at
  // or above M4 are summed and dropped.
  glb_addr_t               col_addr_r         [2][ARRAY_COLS];
  glb_addr_t               col_res_addr_r     [2][ARRAY_COLS];
  logic      [GROUP_W-1:0] col_group_r        [2][ARRAY_COLS];
  logic      [   P4_W-1:0] real_groups_r      [2][ARRAY_COLS];
  logic                    col_write;
  logic                    col_write_slot;
  logic      [  COL_W-1:0] col_write_index;
  glb_addr_t               col_write_addr;
  glb_addr_t               col_write_res_addr;
  logic      [GROUP_W-1:0] col_write_group;
  logic      [   P4_W-1:0] col_write_groups;

  always_ff @(posedge clk) begin
    if (col_write) begin
      col_addr_r[col_write_slot][col_write_index]     <= col_write_addr;
      col_res_addr_r[col_write_slot][col_write_index] <= col_write_res_addr;
      col_group_r[col_write_slot][col_write_index]    <= col_write_group;
      real_groups_r[col_write_slot][col_write_index]  <= col_write_groups;
    end
  end

  // PARAMETERS
  logic                                          param_idle;
  logic                                          param_rd_valid;
  logic                                          param_rd_ready;
  glb_addr_t                                     param_rd_addr;
  logic      [COL_W-1:0]                         read_col;
  logic      [      1:0][  Q_W-1:0]              read_group;
  logic      [      1:0][LANES-1:0][ PSUM_W-1:0] bias;
  logic      [      1:0][LANES-1:0][ MULT_W-1:0] mult;
  logic      [      1:0][LANES-1:0][SHIFT_W-1:0] shift;

  bz_ppu_param #(
      .ARRAY_COLS(ARRAY_COLS),
      .MULT_W    (MULT_W),
      .SHIFT_W   (SHIFT_W)
  ) u_param (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_flush       (i_flush),
      .i_load_valid  (slot_valid_r[load_slot_r] && !slot_loaded_r[load_slot_r]),
      .i_load_slot   (load_slot_r),
      .i_load        (cmd_r[load_slot_r]),
      .o_load_done   (load_done),
      .o_col_valid   (col_write),
      .o_col_slot    (col_write_slot),
      .o_col_index   (col_write_index),
      .o_col_addr    (col_write_addr),
      .o_col_res_addr(col_write_res_addr),
      .o_col_group   (col_write_group),
      .o_col_groups  (col_write_groups),
      .o_glb_valid   (param_rd_valid),
      .i_glb_ready   (param_rd_ready),
      .o_glb_addr    (param_rd_addr),
      .i_glb_rdata   (i_glb_rd_rdata),
      .i_rd_valid    (accept),
      .i_rd_slot     (sum_slot_r),
      .i_rd_col      (read_col),
      .i_rd_group    (read_group),
      .o_bias        (bias),
      .o_mult        (mult),
      .o_shift       (shift),
      .o_idle        (param_idle)
  );

  // SUM INTAKE
  // The psum words pass a register slice first, so that the column counter
  // lookup starts from flops and not from the psum-out engine's outputs. The
  // slice takes words only while the current pass has its parameters, so no
  // sum waits in it for a parameter load.
  logic          psum_valid;
  logic          psum_slice_ready;
  logic          ready_r;  // the intake takes a psum word this cycle
  bz_psum_word_t psum;

  bz_skid #(
      .WIDTH($bits(bz_psum_word_t))
  ) u_psum_slice (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(i_psum_valid && slot_loaded_r[sum_slot_r]),
      .o_ready(psum_slice_ready),
      .i_data (i_psum),
      .o_valid(psum_valid),
      .i_ready(ready_r),
      .o_data (psum)
  );

  assign o_psum_ready = psum_slice_ready && slot_loaded_r[sum_slot_r] && clear_n;

  // Each column keeps its own (pixel, group) position because the columns'
  // words arrive interleaved in any order.
  logic [     IMG_W-1:0]            col_x_r                                    [ARRAY_COLS];
  logic [       Q_W-1:0]            col_q_r                                    [ARRAY_COLS];
  logic [ARRAY_COLS-1:0]            col_done_r;
  logic [ARRAY_COLS-1:0]            col_done_nxt;
  logic [ARRAY_COLS-1:0]            cols_used;
  logic [     COL_W-1:0]            col;
  logic [           1:0][IMG_W-1:0] pixel;
  logic [           1:0][  Q_W-1:0] group;
  logic [     IMG_W-1:0]            next_x;
  logic [       Q_W-1:0]            next_q;
  logic [           1:0]            row_end;
  logic [           1:0]            complete;
  logic                             col_end;
  logic [   COUNT_W-1:0]            completions;
  logic [       Q_W-1:0]            last_q;
  logic [     IMG_W-1:0]            last_x;
  logic [     IMG_W-1:0]            before_last_x;
  logic [           1:0]            step;  // pixel advances after chain word c
  logic [           1:0]            at_last;
  logic [           1:0]            at_seven;
  logic [      P4_W-1:0]            col_groups;
  logic [           1:0]            in_range;  // output group below M4
  logic [           1:0]            writes;
  logic                             marker;  // column end without a write

  assign last_q = Q_W'(cmd_r[sum_slot_r].p4 - 1'b1);
  assign last_x = cmd_r[sum_slot_r].f - 1'b1;
  assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(2);
  assign accept = psum_valid && ready_r;
  assign col    = COL_W'(psum.col);

  // The second chain word and the next position are derived from the first
  // without chained increments, to keep this stage to one 12-bit adder.
  always_comb begin
    pixel[0] = col_x_r[col];
    group[0] = col_q_r[col];
    step[0]  = group[0] == last_q;
    group[1] = step[0] ? '0 : group[0] + 1'b1;
    step[1]  = psum.pair && group[1] == last_q;
    pixel[1] = pixel[0] + IMG_W'(step[0]);
    next_x   = pixel[0] + IMG_W'(step[0]) + IMG_W'(step[1]);
    next_q   = group[1];
    if (psum.pair) begin
      next_q = step[1] ? '0 : group[1] + 1'b1;
    end

    at_last[0]  = pixel[0] == last_x;
    at_last[1]  = step[0] ? pixel[0] == before_last_x : at_last[0];
    at_seven[0] = pixel[0][POS_W-1:0] == '1;
    at_seven[1] = step[0] ? pixel[0][POS_W-1:0] == POS_W'(ENTRIES_PER_WORD - 2) : at_seven[0];
    for (int c = 0; c < 2; c++) begin
      row_end[c]  = at_last[c] && group[c] == last_q;
      complete[c] = at_seven[c] || at_last[c];
    end
    col_end = psum.pair ? row_end[1] : row_end[0];

    col_groups = real_groups_r[sum_slot_r][col];
    for (int c = 0; c < 2; c++) begin
      in_range[c] = P4_W'(group[c]) < col_groups;
    end
    writes[0] = complete[0] && in_range[0];
    writes[1] = psum.pair && complete[1] && in_range[1];
    marker = col_end && writes == '0;
    completions = COUNT_W'(writes[0]) + COUNT_W'(writes[1]) + COUNT_W'(marker);

    for (int j = 0; j < ARRAY_COLS; j++) begin
      cols_used[j] = COL_CNT_W'(j) < cmd_r[sum_slot_r].cols;
    end
    col_done_nxt = col_done_r;
    if (accept && col_end) begin
      col_done_nxt[col] = 1'b1;
    end
  end

  assign sum_end = accept && ((col_done_nxt | ~cols_used) == '1);

  always_ff @(posedge clk) begin
    if (!clear_n || sum_end) begin
      for (int j = 0; j < ARRAY_COLS; j++) begin
        col_x_r[j] <= '0;
        col_q_r[j] <= '0;
      end
      col_done_r <= '0;
    end else begin
      if (accept) begin
        col_x_r[col] <= next_x;
        col_q_r[col] <= next_q;
      end
      col_done_r <= col_done_nxt;
    end
  end

  assign read_col   = col;
  assign read_group = group;

  // WRITE CREDITS
  // Room in the write queue is reserved for every word a sum word can
  // finish before the sum word is accepted, so the pipeline never stalls.
  // A column's last sum word that writes nothing also reserves an entry,
  // because the command's done marker takes one when that word ends the
  // command. Whether it does is known a cycle later, and the entry is
  // returned then if not. This keeps the column reduction of sum_end out of
  // the credit adder.
  logic [COUNT_W-1:0] reserved_r;
  logic [COUNT_W-1:0] reserved_nxt;
  logic               write_pop;
  logic               unused_marker;

  assign reserved_nxt = reserved_r + (accept ? completions : '0) - COUNT_W'(write_pop) -
      COUNT_W'(unused_marker);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      reserved_r <= '0;
      ready_r    <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      ready_r    <= slot_valid_nxt[sum_slot_nxt] && slot_loaded_nxt[sum_slot_nxt] &&
          !slot_summed_nxt[sum_slot_nxt] && reserved_nxt <= ACCEPT_LIMIT;
    end
  end


  // PARAMETER READ STAGE
  logic                             s1_valid_r;
  logic                             s1_slot_r;
  logic                             s1_pair_r;
  logic                             s1_last_r;
  logic      [COL_W-1:0]            s1_col_r;
  logic      [      1:0][IMG_W-1:0] s1_pixel_r;
  logic      [      1:0][  Q_W-1:0] s1_group_r;
  logic      [      1:0]            s1_complete_r;
  logic      [      1:0]            s1_in_range_r;
  logic                             s1_marker_r;
  glb_word_t                        s1_data_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_slot_r     <= sum_slot_r;
      s1_pair_r     <= psum.pair;
      s1_last_r     <= sum_end;
      s1_col_r      <= col;
      s1_pixel_r    <= pixel;
      s1_group_r    <= group;
      s1_complete_r <= complete;
      s1_in_range_r <= in_range;
      s1_marker_r   <= marker;
      s1_data_r     <= psum.data;
    end
  end

  assign unused_marker = s1_valid_r && s1_marker_r && !s1_last_r;

  // Output and residual address and channel mask of each chain word.
  glb_addr_t                       group_pitch;
  logic      [1:0][GLB_ADDR_W-1:0] s1_addr;
  logic      [1:0][GLB_ADDR_W-1:0] s1_res_addr;
  logic      [1:0][     LANES-1:0] s1_zero;
  logic      [1:0][   GROUP_W-1:0] out_group;
  glb_addr_t                       word_offset [2];

  assign group_pitch = GLB_ADDR_W'(cmd_r[s1_slot_r].group_pitch);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      word_offset[c] = (s1_group_r[c][1] ? group_pitch << 1 : '0) +
          (s1_group_r[c][0] ? group_pitch : '0) + GLB_ADDR_W'(s1_pixel_r[c][IMG_W-1:POS_W]);
      s1_addr[c] = col_addr_r[s1_slot_r][s1_col_r] + word_offset[c];
      s1_res_addr[c] = col_res_addr_r[s1_slot_r][s1_col_r] + word_offset[c];
      out_group[c] = col_group_r[s1_slot_r][s1_col_r] + GROUP_W'(s1_group_r[c]);
      for (int l = 0; l < LANES; l++) begin
        s1_zero[c][l] = DIM_W'({out_group[c], 2'(l)}) >= cmd_r[s1_slot_r].m;
      end
    end
  end

  // ELEMENT LANES
  logic [ELEMENT_LANES-1:0]      lane_valid;
  logic [ELEMENT_LANES-1:0][7:0] lane_y;

  for (genvar e = 0; e < ELEMENT_LANES; e++) begin : gen_lane
    localparam int C = e / LANES;
    localparam int L = e % LANES;

    bz_ppu_lane #(
        .MULT_W (MULT_W),
        .SHIFT_W(SHIFT_W)
    ) u_lane (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_flush(i_flush),
        .i_valid(s1_valid_r && (C == 0 || s1_pair_r) && s1_in_range_r[C]),
        .i_acc  (s1_data_r[e*PSUM_W+:PSUM_W]),
        .i_bias (bias[C][L]),
        .i_mult (mult[C][L]),
        .i_shift(shift[C][L]),
        .o_valid(lane_valid[e]),
        .o_y    (lane_y[e])
    );
  end

  // SIDEBAND
  typedef struct packed {
    logic [1:0]                 valid;
    logic                       last;
    logic [1:0]                 in_range;
    logic [COL_W-1:0]           col;
    logic [1:0][Q_W-1:0]        group;
    logic [1:0][POS_W-1:0]      pos;
    logic [1:0]                 half;
    logic [1:0]                 complete;
    logic [1:0][GLB_ADDR_W-1:0] addr;
    logic [1:0][GLB_ADDR_W-1:0] res_addr;
    logic [1:0][LANES-1:0]      zero;
    logic                       slot;
    logic                       residual;
  } side_t;

  side_t side_in;
  side_t side_r  [LANE_STAGES];

  always_comb begin
    side_in.valid    = {s1_valid_r && s1_pair_r, s1_valid_r};
    side_in.last     = s1_valid_r && s1_last_r;
    side_in.in_range = s1_in_range_r;
    side_in.col      = s1_col_r;
    side_in.group    = s1_group_r;
    side_in.pos[0]   = s1_pixel_r[0][POS_W-1:0];
    side_in.pos[1]   = s1_pixel_r[1][POS_W-1:0];
    side_in.half[0]  = s1_pixel_r[0][POS_W];
    side_in.half[1]  = s1_pixel_r[1][POS_W];
    side_in.complete = s1_complete_r;
    side_in.addr     = s1_addr;
    side_in.res_addr = s1_res_addr;
    side_in.zero     = s1_zero;
    side_in.slot     = s1_slot_r;
    side_in.residual = cmd_r[s1_slot_r].residual;
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      for (int s = 0; s < LANE_STAGES; s++) begin
        side_r[s].valid <= '0;
        side_r[s].last  <= 1'b0;
      end
    end else begin
      side_r[0].valid <= side_in.valid;
      side_r[0].last  <= side_in.last;
      for (int s = 1; s < LANE_STAGES; s++) begin
        side_r[s].valid <= side_r[s-1].valid;
        side_r[s].last  <= side_r[s-1].last;
      end
    end
  end

  always_ff @(posedge clk) begin
    side_r[0].col      <= side_in.col;
    side_r[0].group    <= side_in.group;
    side_r[0].pos      <= side_in.pos;
    side_r[0].half     <= side_in.half;
    side_r[0].complete <= side_in.complete;
    side_r[0].in_range <= side_in.in_range;
    side_r[0].addr     <= side_in.addr;
    side_r[0].res_addr <= side_in.res_addr;
    side_r[0].zero     <= side_in.zero;
    side_r[0].slot     <= side_in.slot;
    side_r[0].residual <= side_in.residual;
    for (int s = 1; s < LANE_STAGES; s++) begin
      side_r[s].col      <= side_r[s-1].col;
      side_r[s].group    <= side_r[s-1].group;
      side_r[s].pos      <= side_r[s-1].pos;
      side_r[s].half     <= side_r[s-1].half;
      side_r[s].complete <= side_r[s-1].complete;
      side_r[s].in_range <= side_r[s-1].in_range;
      side_r[s].addr     <= side_r[s-1].addr;
      side_r[s].res_addr <= side_r[s-1].res_addr;
      side_r[s].zero     <= side_r[s-1].zero;
      side_r[s].slot     <= side_r[s-1].slot;
      side_r[s].residual <= side_r[s-1].residual;
    end
  end

  // OUTPUT WORDS
  side_t                                   side_out;
  logic         [        1:0][ENTRY_W-1:0] entry;
  logic         [COUNT_W-1:0]              queue_count;
  logic                                    word_valid;
  logic                                    word_ready;
  bz_ppu_word_t                            word;

  assign side_out = side_r[LANE_STAGES-1];
  assign entry = lane_y;

  bz_ppu_pack #(
      .ARRAY_COLS (ARRAY_COLS),
      .QUEUE_DEPTH(WRITE_DEPTH)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_flush   (i_flush),
      .i_valid   (side_out.valid & side_out.in_range),
      .i_col     (side_out.col),
      .i_group   (side_out.group),
      .i_pos     (side_out.pos),
      .i_half    (side_out.half),
      .i_complete(side_out.complete),
      .i_addr    (side_out.addr),
      .i_res_addr(side_out.res_addr),
      .i_zero    (side_out.zero),
      .i_slot    (side_out.slot),
      .i_residual(side_out.residual),
      .i_last    (side_out.last),
      .i_entry   (entry),
      .o_valid   (word_valid),
      .i_ready   (word_ready),
      .o_word    (word),
      .o_pop     (write_pop),
      .o_count   (queue_count)
  );

  // RESIDUAL AND CLAMP
  logic                 res_rd_valid;
  logic                 res_rd_ready;
  glb_addr_t            res_rd_addr;
  logic                 elem_wr_valid;
  logic                 elem_wr_ready;
  glb_addr_t            elem_wr_addr;
  glb_word_t            elem_wr_data;
  logic                 finish_idle;
  logic      [1:0][7:0] clamp_lo;
  logic      [1:0][7:0] clamp_hi;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      clamp_lo[k] = cmd_r[k].clamp_lo;
      clamp_hi[k] = cmd_r[k].clamp_hi;
    end
  end

  bz_ppu_finish u_finish (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_flush   (i_flush),
      .i_valid   (word_valid),
      .o_ready   (word_ready),
      .i_word    (word),
      .i_clamp_lo(clamp_lo),
      .i_clamp_hi(clamp_hi),
      .o_rd_valid(res_rd_valid),
      .i_rd_ready(res_rd_ready),
      .o_rd_addr (res_rd_addr),
      .i_rd_rdata(i_glb_rd_rdata),
      .o_wr_valid(elem_wr_valid),
      .i_wr_ready(elem_wr_ready),
      .o_wr_addr (elem_wr_addr),
      .o_wr_data (elem_wr_data),
      .o_done    (o_done),
      .o_idle    (finish_idle)
  );

  // POOLING
  logic      pool_rd_valid;
  logic      pool_rd_ready;
  glb_addr_t pool_rd_addr;
  logic      pool_wr_valid;
  logic      pool_wr_ready;
  glb_addr_t pool_wr_addr;
  glb_word_t pool_wr_data;
  logic      pool_idle;

  bz_ppu_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_flush      (i_flush),
      .i_cmd_valid  (pool_take),
      .o_cmd_ready  (pool_ready),
      .i_cmd        (i_cmd.pool),
      .i_passes_open(2'(slot_valid_r[0]) + 2'(slot_valid_r[1])),
      .i_pass_done  (o_done),
      .o_rd_valid   (pool_rd_valid),
      .i_rd_ready   (pool_rd_ready),
      .o_rd_addr    (pool_rd_addr),
      .i_rd_rdata   (i_glb_rd_rdata),
      .o_wr_valid   (pool_wr_valid),
      .i_wr_ready   (pool_wr_ready),
      .o_wr_addr    (pool_wr_addr),
      .o_wr_data    (pool_wr_data),
      .o_done       (o_pool_done),
      .o_idle       (pool_idle)
  );

  // READ PORT
  // Parameter, residual and pooling reads share the port in round-robin
  // order. Each reader tracks its own returns through the fixed latency.
  localparam int READERS = 3;

  logic      [READERS-1:0] rd_request;
  logic      [READERS-1:0] rd_grant;
  logic      [        1:0] rd_grant_idx;
  glb_addr_t               rd_addr;

  assign rd_request = {pool_rd_valid, res_rd_valid, param_rd_valid};

  bz_rr_arb #(
      .N(READERS)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (clear_n),
      .i_req      (rd_request),
      .i_accept   (o_glb_rd_valid && i_glb_rd_ready),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_grant_idx)
  );

  always_comb begin
    unique case (rd_grant_idx)
      2'd1:    rd_addr = res_rd_addr;
      2'd2:    rd_addr = pool_rd_addr;
      default: rd_addr = param_rd_addr;
    endcase
  end

  assign o_glb_rd_valid     = rd_request != '0;
  assign o_glb_rd_req.we    = 1'b0;
  assign o_glb_rd_req.addr  = rd_addr;
  assign o_glb_rd_req.wdata = '0;
  assign param_rd_ready     = i_glb_rd_ready && rd_grant[0];
  assign res_rd_ready       = i_glb_rd_ready && rd_grant[1];
  assign pool_rd_ready      = i_glb_rd_ready && rd_grant[2];

  // WRITE PORT
  // Output words go first so that the column tails never wait for pooling.
  assign o_glb_wr_valid     = elem_wr_valid || pool_wr_valid;
  assign o_glb_wr_req.we    = 1'b1;
  assign o_glb_wr_req.addr  = elem_wr_valid ? elem_wr_addr : pool_wr_addr;
  assign o_glb_wr_req.wdata = elem_wr_valid ? elem_wr_data : pool_wr_data;
  assign elem_wr_ready      = i_glb_wr_ready;
  assign pool_wr_ready      = i_glb_wr_ready && !elem_wr_valid;

  assign o_idle             = slot_valid_r == '0 && param_idle && finish_idle && pool_idle;

  // ASSERTIONS
  if (PPU_LANES < ELEMENT_LANES) begin : gen_lanes_check
    $error("bz_ppu: PPU_LANES must be at least two chain words of lanes");
  end

`ifndef SYNTHESIS
  a_psum_for_used_column :
  assert property (@(posedge clk) disable iff (!clear_n)
      accept |-> 32'(psum.col) < ARRAY_COLS && cols_used[col] && !col_done_r[col]);

  a_sums_after_parameters :
  assert property (@(posedge clk) disable iff (!clear_n)
      accept |-> slot_valid_r[sum_slot_r] && slot_loaded_r[sum_slot_r] &&
      !slot_summed_r[sum_slot_r]);

  a_reserved_covers_queue :
  assert property (@(posedge clk) disable iff (!clear_n) queue_count <= reserved_r);

  a_lanes_aligned :
  assert property (@(posedge clk) disable iff (!clear_n)
      lane_valid == {{LANES{side_out.valid[1] && side_out.in_range[1]}},
                     {LANES{side_out.valid[0] && side_out.in_range[0]}}});

  a_marker_credit_kept :
  assert property (@(posedge clk) disable iff (!clear_n) unused_marker |-> reserved_r != '0);

  for (genvar c = 0; c < 2; c++) begin : gen_range_check
    a_in_range_below_m4 :
    assert property (@(posedge clk) disable iff (!clear_n)
        s1_valid_r && (c == 0 || s1_pair_r) |->
        s1_in_range_r[c] == (DIM_W'({out_group[c], 2'b00}) < cmd_r[s1_slot_r].m));
  end

  a_done_frees_valid_slot :
  assert property (@(posedge clk) disable iff (!clear_n) o_done |-> slot_valid_r[free_slot_r]);

  a_command_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_take |-> i_cmd.pass.cols != '0 && i_cmd.pass.cols <= COL_CNT_W'(ARRAY_COLS) &&
      i_cmd.pass.p4 != '0 && i_cmd.pass.p4 <= P4_W'(MAX_P4) && i_cmd.pass.f != '0 &&
      i_cmd.pass.rows != '0);

  logic [GLB_RD_LATENCY-1:0] reads_in_flight_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      reads_in_flight_r <= '0;
    end else begin
      reads_in_flight_r <= {
        reads_in_flight_r[GLB_RD_LATENCY-2:0], o_glb_rd_valid && i_glb_rd_ready
      };
    end
  end

  a_read_returns :
  assert property (@(posedge clk) disable iff (!clear_n)
      reads_in_flight_r[GLB_RD_LATENCY-1] |-> i_glb_rd_rvalid);

  a_read_grant_one :
  assert property (@(posedge clk) disable iff (!clear_n) $onehot0(rd_grant));

  a_write_port_known :
  assert property (@(posedge clk) disable iff (!clear_n) !$isunknown(o_glb_wr_valid));

`endif

endmodule
