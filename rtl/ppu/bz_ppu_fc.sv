// Position tracking and word emitter of FC passes.
module bz_ppu_fc
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int FC_WORD_W = 3,
    localparam int FC_SLOT_W = PPU_FC_SLOT_W,
    localparam int STAGE_ADDR_W = PPU_STAGE_ADDR_W,
    localparam int WORD_INDEX_W = FC_WORD_W,
    localparam int POS_W = PPU_POS_W
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    /* verilator lint_off UNUSEDSIGNAL */
    input bz_ppu_side_t i_side,  // chain words at the staging write
    /* verilator lint_on UNUSEDSIGNAL */
    input bz_ppu_pass_t [1:0] i_pass,
    input logic i_room,
    output logic o_read,
    output logic o_bank,
    output logic [STAGE_ADDR_W-1:0] o_addr,
    output bz_ppu_meta_t o_word,
    output logic o_done,  // last word of the pass read
    output logic o_hold,
    output logic [IMG_W-1:0] o_position,  // oldest position not emitted
    output logic o_idle
);

  localparam int POSITIONS = 1 << FC_SLOT_W;
  localparam int BACKLOG = 2;  // positions complete and not emitted before the intake waits
  localparam int M4_W = DIM_W - 1;
  localparam int WORD_W = M4_W - POS_W;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  logic                      fc;
  logic [1:0]                valid;
  logic [1:0]                finish;  // last group of its position
  logic [1:0][FC_SLOT_W-1:0] position;
  logic                      slot;

  assign fc       = i_side.fc;
  assign valid    = i_side.valid;
  assign finish   = i_side.finish;
  assign position = i_side.position;
  assign slot     = i_side.slot;

  // PASS SHAPE
  // Taken from the slot of the FC chain words, so it is ready by the time
  // the first position is complete. Passes do not overlap here.
  logic                         slot_r;
  logic      [   COL_CNT_W-1:0] cols_r;
  logic      [       IMG_W-1:0] last_position_r;
  logic      [WORD_INDEX_W-1:0] last_word_r;  // words of a position minus one
  logic                         edge_r;  // the last word holds group M4 - 1
  logic      [       POS_W-1:0] edge_fill_r;
  logic      [       LANES-1:0] edge_zero_r;
  logic      [       IMG_W-1:0] pitch_r;
  glb_addr_t                    res_offset_r;
  logic                         residual_r;
  logic      [        M4_W-1:0] m4;
  logic      [        M4_W-1:0] group_end;
  logic      [        M4_W-1:0] pass_groups;
  logic      [        M4_W-1:0] last_group;
  logic      [      WORD_W-1:0] first_word;
  logic                         take;

  assign take = fc && valid[0];
  assign m4 = M4_W'(((DIM_W + 1)'(i_pass[slot].m) + (DIM_W + 1)'(3)) >> 2);
  assign first_word = WORD_W'(i_pass[slot].group_first[GROUP_W-1:POS_W]);

  always_comb begin
    pass_groups = '0;
    for (int b = 0; b < P4_W; b++) begin
      if (i_pass[slot].p4[b]) begin
        pass_groups = pass_groups + (M4_W'(i_pass[slot].cols) << b);
      end
    end
    group_end  = M4_W'(i_pass[slot].group_first) + pass_groups;
    last_group = (group_end < m4 ? group_end : m4) - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slot_r          <= slot;
      cols_r          <= i_pass[slot].cols;
      last_position_r <= i_pass[slot].f - 1'b1;
      last_word_r     <= WORD_INDEX_W'((last_group >> POS_W) - M4_W'(first_word));
      edge_r          <= group_end >= m4;
      edge_fill_r     <= POS_W'(m4 - 1'b1);
      for (int l = 0; l < LANES; l++) begin
        edge_zero_r[l] <= 2'(l) > 2'(i_pass[slot].m - 1'b1);
      end
      pitch_r      <= i_pass[slot].row_pitch;
      res_offset_r <= i_pass[slot].res_offset;
      residual_r   <= i_pass[slot].residual;
    end
  end

  // POSITION COUNTS
  // A column has finished position n when the chain word of its last group
  // is staged. The position is complete when every column of the pass has
  // finished it. Each column finishes its positions in order, so positions
  // complete in order, at most two per cycle.
  logic [COL_CNT_W-1:0] count_r                           [POSITIONS];
  logic [COL_CNT_W-1:0] count_sum                         [POSITIONS];
  logic [POSITIONS-1:0] completes;
  logic [    IMG_W-1:0] complete_r;  // positions complete
  logic [          1:0] completions;
  logic                 counting;
  logic [COL_CNT_W-1:0] cols_now;

  // The shape registers load with the first chain word, so the column
  // count comes from the slot in that cycle.
  assign cols_now = take ? i_pass[slot].cols : cols_r;

  always_comb begin
    completions = '0;
    for (int p = 0; p < POSITIONS; p++) begin
      count_sum[p] = count_r[p];
      for (int c = 0; c < 2; c++) begin
        if (fc && valid[c] && finish[c] && position[c] == FC_SLOT_W'(p)) begin
          count_sum[p] = count_sum[p] + 1'b1;
        end
      end
      completes[p] = count_sum[p] == cols_now;
      completions  = completions + 2'(completes[p]);
    end
  end

  assign counting = completions != '0;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      for (int p = 0; p < POSITIONS; p++) begin
        count_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < POSITIONS; p++) begin
        count_r[p] <= completes[p] ? '0 : count_sum[p];
      end
    end
  end

  // EMITTER
  // Every complete position is read out of the staging one word per cycle,
  // while the write queue has room.
  logic      [       IMG_W-1:0] emit_position_r;
  logic      [WORD_INDEX_W-1:0] emit_word_r;
  glb_addr_t                    emit_base_r;  // word 0 of the position
  logic                         ready;
  logic                         last_word;
  logic                         last;
  glb_addr_t                    word_addr;

  assign ready     = emit_position_r != complete_r;
  assign o_read    = ready && i_room;
  assign last_word = emit_word_r == last_word_r;
  assign last      = last_word && emit_position_r == last_position_r;
  assign word_addr = emit_base_r + GLB_ADDR_W'(emit_word_r);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      complete_r      <= '0;
      emit_position_r <= '0;
      emit_word_r     <= '0;
    end else begin
      if (o_read && last) begin
        complete_r      <= '0;
        emit_position_r <= '0;
        emit_word_r     <= '0;
      end else begin
        complete_r <= complete_r + IMG_W'(completions);
        if (o_read) begin
          emit_word_r <= last_word ? '0 : emit_word_r + 1'b1;
          if (last_word) begin
            emit_position_r <= emit_position_r + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && complete_r == '0 && emit_position_r == '0) begin
      emit_base_r <= i_pass[slot].out_addr;
    end else if (o_read && last_word) begin
      emit_base_r <= emit_base_r + GLB_ADDR_W'(pitch_r);
    end
  end

  always_comb begin
    o_word           = '0;
    o_word.write     = 1'b1;
    o_word.last      = last;
    o_word.slot      = slot_r;
    o_word.residual  = residual_r;
    o_word.zero_fill = 1'b1;
    o_word.fill      = POS_W'(ENTRIES_PER_WORD - 1);
    if (edge_r && last_word) begin
      o_word.zero = edge_zero_r;
      o_word.fill = edge_fill_r;
    end
    o_word.addr     = word_addr;
    o_word.res_addr = word_addr + res_offset_r;
  end

  assign o_bank     = emit_position_r[0];
  assign o_addr     = STAGE_ADDR_W'({emit_position_r[FC_SLOT_W-1:1], emit_word_r});
  assign o_done     = o_read && last;
  assign o_hold     = complete_r - emit_position_r >= IMG_W'(BACKLOG);
  assign o_position = emit_position_r;
  assign o_idle     = complete_r == '0 && emit_position_r == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Positions complete in order, so the completing slots follow complete_r.
  a_complete_in_order :
  assert property (@(posedge clk) disable iff (!clear_n)
      counting |-> completes[FC_SLOT_W'(complete_r)] &&
      (completions == 2'd1 || completes[FC_SLOT_W'(complete_r+1'b1)]));

  // The shape registers load in the cycle of the first chain word.
  a_complete_within_pass :
  assert property (@(posedge clk) disable iff (!clear_n)
      counting |-> 32'(complete_r) + 32'(completions) <=
      (take ? 32'(i_pass[slot].f) : 32'(last_position_r) + 1));

  a_emit_after_complete :
  assert property (@(posedge clk) disable iff (!clear_n) o_read |-> emit_position_r < complete_r);

  a_words_per_position :
  assert property (@(posedge clk) disable iff (!clear_n)
      take |-> 32'(last_group >> POS_W) - 32'(first_word) < (1 << WORD_INDEX_W));

  a_one_slot_per_pass :
  assert property (@(posedge clk) disable iff (!clear_n) take && !o_idle |-> slot == slot_r);
`endif

endmodule
