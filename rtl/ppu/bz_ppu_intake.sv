// Pass slots, column table and psum intake of the PPU element path.
module bz_ppu_intake
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int ARRAY_COLS = MAX_COLS,
    parameter int WRITE_DEPTH = 128,
    parameter int FC_WORD_W = 3,
    localparam int COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1,
    localparam int Q_W = PPU_Q_W,
    localparam int COUNT_W = $clog2(WRITE_DEPTH + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    i_flush,
    input  logic                                    i_cmd_valid,
    output logic                                    o_cmd_ready,
    input  bz_ppu_pass_t                            i_cmd,
    output bz_ppu_pass_t  [           1:0]          o_pass,
    output logic          [           1:0]          o_slot_valid,
    input  logic                                    i_done,
    output logic                                    o_load_valid,
    output logic                                    o_load_slot,
    input  logic                                    i_load_done,
    input  logic                                    i_col_valid,
    input  logic                                    i_col_slot,
    input  logic          [     COL_W-1:0]          i_col_index,
    input  glb_addr_t                               i_col_addr,
    input  logic          [   GROUP_W-1:0]          i_col_group,
    input  logic          [      P4_W-1:0]          i_col_groups,
    input  logic                                    i_psum_valid,
    output logic                                    o_psum_ready,
    input  bz_psum_word_t                           i_psum,
    output logic                                    o_accept,
    output logic                                    o_rd_slot,
    output logic          [     COL_W-1:0]          o_rd_col,
    output logic          [           1:0][Q_W-1:0] o_rd_group,
    input  logic                                    i_pop,
    input  logic                                    i_emit,
    input  logic                                    i_fc_done,
    input  logic                                    i_fc_hold,
    output logic                                    o_emit_room,
    output logic          [   COUNT_W-1:0]          o_reserved,
    input  logic          [     IMG_W-1:0]          i_emit_position,
    output logic          [ARRAY_COLS-1:0]          o_hold,
    output bz_ppu_side_t                            o_side,
    output glb_word_t                               o_data
);

  localparam int WORD_INDEX_W = FC_WORD_W;
  localparam logic [COUNT_W-1:0] ACCEPT_LIMIT = COUNT_W'(WRITE_DEPTH - 2);

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMAND SLOTS
  // Two slots alternate, so the parameters of one pass load while the sums
  // of the other are processed. A slot is released by its o_done.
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
  logic               sum_end;
  logic               accept;  // psum word taken

  assign o_cmd_ready = !slot_valid_r[fill_slot_r];
  assign cmd_take    = i_cmd_valid && o_cmd_ready;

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
    if (i_load_done) begin
      slot_loaded_nxt[load_slot_r] = 1'b1;
    end
    if (i_done) begin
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
      load_slot_r   <= load_slot_r ^ i_load_done;
      sum_slot_r    <= sum_slot_nxt;
      free_slot_r   <= free_slot_r ^ i_done;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_r[fill_slot_r] <= i_cmd;
    end
  end

  assign o_pass[0]    = cmd_r[0];
  assign o_pass[1]    = cmd_r[1];
  assign o_slot_valid = slot_valid_r;
  assign o_load_valid = slot_valid_r[load_slot_r] && !slot_loaded_r[load_slot_r];
  assign o_load_slot  = load_slot_r;

  // COLUMN TABLE
  // The loader walks the columns of a pass and stores each column's output
  // word, first group and number of groups below M4. Groups at or above M4
  // are summed and dropped.
  glb_addr_t               col_addr_r   [2][ARRAY_COLS];
  logic      [GROUP_W-1:0] col_group_r  [2][ARRAY_COLS];
  logic      [   P4_W-1:0] real_groups_r[2][ARRAY_COLS];

  always_ff @(posedge clk) begin
    if (i_col_valid) begin
      col_addr_r[i_col_slot][i_col_index]    <= i_col_addr;
      col_group_r[i_col_slot][i_col_index]   <= i_col_group;
      real_groups_r[i_col_slot][i_col_index] <= i_col_groups;
    end
  end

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

  // The ready comes from flops and rst_n only. A word offered in the cycle
  // of i_flush is dropped by both sides.
  assign o_psum_ready = rst_n && psum_slice_ready && slot_loaded_r[sum_slot_r];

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
  logic                             sum_fc;

  assign sum_fc = cmd_r[sum_slot_r].fc;
  assign last_q = Q_W'(cmd_r[sum_slot_r].p4 - 1'b1);
  assign last_x = cmd_r[sum_slot_r].f - 1'b1;
  assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(2);
  assign accept = psum_valid && ready_r;
  assign col = COL_W'(psum.col);

  // The second chain word and the next position are derived from the first
  // without chained increments, to keep this stage to one 12-bit adder.
  // FC words are assembled per position by the emitter, so they finish no
  // word here.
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

    at_last[0] = pixel[0] == last_x;
    at_last[1] = step[0] ? pixel[0] == before_last_x : at_last[0];
    at_seven[0] = pixel[0][PPU_POS_W-1:0] == '1;
    at_seven[1] = step[0] ? pixel[0][PPU_POS_W-1:0] == PPU_POS_W'(ENTRIES_PER_WORD - 2) : at_seven[0];
    for (int c = 0; c < 2; c++) begin
      row_end[c]  = at_last[c] && group[c] == last_q;
      complete[c] = !sum_fc && (at_seven[c] || at_last[c]);
    end
    col_end = psum.pair ? row_end[1] : row_end[0];

    col_groups = real_groups_r[sum_slot_r][col];
    for (int c = 0; c < 2; c++) begin
      in_range[c] = P4_W'(group[c]) < col_groups;
    end
    writes[0] = complete[0] && in_range[0];
    writes[1] = psum.pair && complete[1] && in_range[1];
    marker = !sum_fc && col_end && writes == '0;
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

  // FC COLUMN LEAD
  // The staging holds FC_POSITIONS positions from the oldest one not yet
  // emitted, so a column that runs ahead is held at the psum-out engine.
  // Up to four psum words of a column can be past its grant and not yet
  // counted here (two in the psum-out slice, two in the slice above), which
  // at p4 = 1 is eight positions, so the hold starts that far below the
  // limit.
  localparam int FC_POSITIONS = 1 << PPU_FC_SLOT_W;
  localparam int IN_FLIGHT = 8;  // chain words between a grant and the counters
  localparam int HOLD_LEAD = FC_POSITIONS - IN_FLIGHT;

  logic        [ARRAY_COLS-1:0]            hold_r;
  logic        [ARRAY_COLS-1:0]            hold_nxt;
  logic        [ARRAY_COLS-1:0][IMG_W-1:0] position_nxt;
  logic signed [       IMG_W:0]            lead         [ARRAY_COLS];  // negative between passes

  always_comb begin
    for (int j = 0; j < ARRAY_COLS; j++) begin
      position_nxt[j] = col_x_r[j];
      if (sum_end) begin
        position_nxt[j] = '0;
      end else if (accept && col == COL_W'(j)) begin
        position_nxt[j] = next_x;
      end
      lead[j] = $signed({1'b0, position_nxt[j]}) - $signed({1'b0, i_emit_position});
      hold_nxt[j] = sum_fc && lead[j] > $signed((IMG_W + 1)'(HOLD_LEAD));
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign o_hold     = hold_r;
  assign o_accept   = accept;
  assign o_rd_slot  = sum_slot_r;
  assign o_rd_col   = col;
  assign o_rd_group = group;

  // WRITE CREDITS
  // Room in the write queue is reserved for every word a sum word can
  // finish before the sum word is accepted, so the pipeline never stalls.
  // A column's last sum word that writes nothing also reserves an entry,
  // because the command's done marker takes one when that word ends the
  // command. Whether it does is known a cycle later, and the entry is
  // returned then if not. This keeps the column reduction of sum_end out of
  // the credit adder. The FC emitter reserves its words one at a time.
  logic [COUNT_W-1:0] reserved_r;
  logic [COUNT_W-1:0] reserved_nxt;
  logic               unused_marker;
  logic               started_r;  // the summing pass has taken a word
  logic               started_nxt;
  logic               fc_open_r;  // an FC pass is not fully emitted
  logic               fc_open_nxt;
  logic               next_fc;

  assign reserved_nxt = reserved_r + (accept ? completions : '0) + COUNT_W'(i_emit) -
      COUNT_W'(i_pop) - COUNT_W'(unused_marker);
  assign started_nxt = (started_r || accept) && !sum_end;
  assign fc_open_nxt = (fc_open_r || (accept && sum_fc)) && !i_fc_done;
  assign next_fc = cmd_r[sum_slot_nxt].fc;

  // A pass starts only after an FC pass before it has been emitted, so the
  // staging never holds positions of two passes.
  always_ff @(posedge clk) begin
    if (!clear_n) begin
      reserved_r <= '0;
      started_r  <= 1'b0;
      fc_open_r  <= 1'b0;
      ready_r    <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      started_r <= started_nxt;
      fc_open_r <= fc_open_nxt;
      ready_r    <= slot_valid_nxt[sum_slot_nxt] && slot_loaded_nxt[sum_slot_nxt] &&
          !slot_summed_nxt[sum_slot_nxt] && reserved_nxt <= ACCEPT_LIMIT &&
          (started_nxt || !fc_open_nxt) && !(next_fc && i_fc_hold);
    end
  end

  assign o_emit_room = reserved_r < ACCEPT_LIMIT;
  assign o_reserved  = reserved_r;

  // PARAMETER READ STAGE
  logic                             s1_valid_r;
  logic                             s1_slot_r;
  logic                             s1_pair_r;
  logic                             s1_last_r;
  logic      [COL_W-1:0]            s1_col_r;
  logic      [      1:0][IMG_W-1:0] s1_pixel_r;
  logic      [      1:0][  Q_W-1:0] s1_group_r;
  logic      [      1:0]            s1_complete_r;
  logic      [      1:0]            s1_finish_r;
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
      s1_finish_r   <= {step[1], step[0]};
      s1_in_range_r <= in_range;
      s1_marker_r   <= marker;
      s1_data_r     <= psum.data;
    end
  end

  assign unused_marker = s1_valid_r && s1_marker_r && !s1_last_r;

  // Output address, channel mask and staging place of each chain word. A
  // convolution word is staged per (column, group) and an FC word per
  // position, in the bank of the position's parity.
  glb_addr_t                            group_pitch;
  logic         [1:0][     GROUP_W-1:0] out_group;
  logic         [1:0][WORD_INDEX_W-1:0] word_index;
  glb_addr_t                            word_offset [2];
  /* verilator lint_off UNUSEDSIGNAL */
  bz_ppu_pass_t                         s1_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s1_cmd      = cmd_r[s1_slot_r];
  assign group_pitch = GLB_ADDR_W'(s1_cmd.group_pitch);

  always_comb begin
    o_side          = '0;
    o_side.valid    = {s1_valid_r && s1_pair_r, s1_valid_r};
    o_side.last     = s1_valid_r && s1_last_r && !s1_cmd.fc;
    o_side.in_range = s1_in_range_r;
    o_side.complete = s1_complete_r;
    o_side.finish   = s1_finish_r;
    o_side.slot     = s1_slot_r;
    o_side.residual = s1_cmd.residual;
    o_side.fc       = s1_cmd.fc;
    for (int c = 0; c < 2; c++) begin
      word_offset[c] = (s1_group_r[c][1] ? group_pitch << 1 : '0) +
          (s1_group_r[c][0] ? group_pitch : '0) + GLB_ADDR_W'(s1_pixel_r[c][IMG_W-1:PPU_POS_W]);
      out_group[c] = col_group_r[s1_slot_r][s1_col_r] + GROUP_W'(s1_group_r[c]);
      word_index[c] = WORD_INDEX_W'(out_group[c][GROUP_W-1:PPU_POS_W] -
                                    s1_cmd.group_first[GROUP_W-1:PPU_POS_W]);
      o_side.position[c] = s1_pixel_r[c][PPU_FC_SLOT_W-1:0];
      o_side.addr[c] = col_addr_r[s1_slot_r][s1_col_r] + word_offset[c];
      for (int l = 0; l < LANES; l++) begin
        o_side.zero[c][l] = DIM_W'({out_group[c], 2'(l)}) >= s1_cmd.m;
      end

      if (s1_cmd.fc) begin
        o_side.bank[c] = s1_pixel_r[c][0];
        o_side.stage_addr[c] = PPU_STAGE_ADDR_W'({s1_pixel_r[c][PPU_FC_SLOT_W-1:1], word_index[c]});
        o_side.rotate[c] = '0;
        o_side.entry[c] = out_group[c][PPU_POS_W-1:0];
      end else begin
        o_side.bank[c] = s1_group_r[c][0];
        o_side.stage_addr[c] = PPU_STAGE_ADDR_W'({
          s1_col_r, s1_group_r[c][Q_W-1:1], s1_pixel_r[c][PPU_POS_W]
        });
        o_side.rotate[c] = s1_group_r[c];
        o_side.entry[c] = s1_pixel_r[c][PPU_POS_W-1:0];
      end
    end
  end

  assign o_data = s1_data_r;

  // ASSERTIONS
  if (COL_W + Q_W > PPU_STAGE_ADDR_W || PPU_FC_SLOT_W - 1 + WORD_INDEX_W > PPU_STAGE_ADDR_W ||
      WORD_INDEX_W < 1) begin : gen_stage_check
    $error("bz_ppu_intake: staging address does not fit the macros");
  end

`ifndef SYNTHESIS
  a_psum_for_used_column :
  assert property (@(posedge clk) disable iff (!clear_n)
      accept |-> 32'(psum.col) < ARRAY_COLS && cols_used[col] && !col_done_r[col]);

  a_sums_after_parameters :
  assert property (@(posedge clk) disable iff (!clear_n)
      accept |-> slot_valid_r[sum_slot_r] && slot_loaded_r[sum_slot_r] &&
      !slot_summed_r[sum_slot_r]);

  a_marker_credit_kept :
  assert property (@(posedge clk) disable iff (!clear_n) unused_marker |-> reserved_r != '0);

  a_fc_pass_alone :
  assert property (@(posedge clk) disable iff (!clear_n) accept && !started_r |-> !fc_open_r);

  for (genvar c = 0; c < 2; c++) begin : gen_range_check
    a_in_range_below_m4 :
    assert property (@(posedge clk) disable iff (!clear_n)
        s1_valid_r && (c == 0 || s1_pair_r) |->
        s1_in_range_r[c] == (DIM_W'({out_group[c], 2'b00}) < s1_cmd.m));

    a_fc_word_in_pass :
    assert property (@(posedge clk) disable iff (!clear_n)
        s1_valid_r && s1_cmd.fc && (c == 0 || s1_pair_r) && s1_in_range_r[c] |->
        32'(out_group[c][GROUP_W-1:PPU_POS_W] - s1_cmd.group_first[GROUP_W-1:PPU_POS_W]) <
        (1 << WORD_INDEX_W));
  end

  // Every FC chain word stays within the staging of the oldest position
  // not yet emitted.
  for (genvar c = 0; c < 2; c++) begin : gen_lead_check
    a_fc_lead_within_staging :
    assert property (@(posedge clk) disable iff (!clear_n)
        s1_valid_r && s1_cmd.fc && (c == 0 || s1_pair_r) |->
        32'(s1_pixel_r[c] - i_emit_position) < FC_POSITIONS);
  end

  a_done_frees_valid_slot :
  assert property (@(posedge clk) disable iff (!clear_n) i_done |-> slot_valid_r[free_slot_r]);

  a_command_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_take |-> i_cmd.cols != '0 && i_cmd.cols <= COL_CNT_W'(ARRAY_COLS) &&
      i_cmd.p4 != '0 && i_cmd.p4 <= P4_W'(MAX_P4) && i_cmd.f != '0 && i_cmd.rows != '0);

  a_fc_command_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_take && i_cmd.fc |-> i_cmd.rows == IMG_W'(1) && i_cmd.group_first[PPU_POS_W-1:0] == '0);
`endif

endmodule
