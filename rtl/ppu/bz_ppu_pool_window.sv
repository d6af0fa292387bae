// Window stage, average and write stage of the pooling engine.
module bz_ppu_pool_window
  import bz_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int PPU_LANES = MAX_PPU_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    input logic i_init,  // a command starts
    input logic [IMG_W-1:0] i_f,
    input logic [IMG_W-1:0] i_dst_f,
    input logic [IMG_W-1:0] i_dst_rows,
    input logic [POOL_GROUPS_W-1:0] i_groups,
    input glb_addr_t i_dst_base,
    input glb_addr_t i_dst_group_pitch,
    input logic [POOL_WINDOW_W-1:0] i_window,
    input logic i_two,  // stride 2
    input logic i_pad,
    input logic i_avg,
    input logic [IMG_W-$clog2(ENTRIES_PER_WORD):0] i_src_words,
    input logic [IMG_W-$clog2(ENTRIES_PER_WORD):0] i_dst_words,
    input logic i_vvalid,
    output logic o_vpop,
    input logic [ENTRIES_PER_WORD*LANES-1:0][POOL_VALUE_W-1:0] i_vvalue,
    input logic [1:0] i_vrows,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output glb_addr_t o_wr_addr,
    output glb_word_t o_wr_data,
    output logic o_done
);

  localparam int POS_W = $clog2(ENTRIES_PER_WORD);
  localparam int WORDS_W = IMG_W - POS_W + 1;
  localparam int VALUE_W = POOL_VALUE_W;
  localparam int SUM_W = 12;  // sum of up to nine INT8 elements
  localparam int SLOTS = 4;
  localparam int SLOT_COLS = SLOTS * ENTRIES_PER_WORD;
  localparam int REM_W = 4;  // remainder of a division by up to 9
  localparam int CHUNK = (PPU_LANES / LANES < ENTRIES_PER_WORD) ? PPU_LANES / LANES :
      ENTRIES_PER_WORD;  // output entries per cycle
  localparam int CHUNKS = ENTRIES_PER_WORD / CHUNK;
  localparam int CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int MAG_W = SUM_W - 1;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // WINDOW STAGE
  // Slot r holds column word v * stride - 1 + r of the row, so output word
  // v finds every window in slots 0 to 2 (stride 1) or 0 to 3 (stride 2).
  // Column words before the row or past its end are filled as padding.
  logic [SLOTS-1:0][ENTRIES_PER_WORD-1:0][LANES-1:0][VALUE_W-1:0] slot_value_r;
  logic [SLOTS-1:0][ENTRIES_PER_WORD-1:0] slot_inside_r;
  logic [2:0] filled_r;
  logic signed [WORDS_W:0] fill_index_r;
  logic signed [IMG_W+1:0] fill_left_r;  // f - 8 * index
  logic [1:0] window_rows_r;
  logic [WORDS_W-1:0] out_word_r;
  logic [IMG_W-1:0] out_left_r;  // dst_f - 8 * word
  logic [IMG_W-1:0] pool_row_r;
  logic [POOL_GROUPS_W-1:0] pool_group_r;
  glb_addr_t out_row_addr_r;
  glb_addr_t out_group_addr_r;
  logic producing_r;
  logic [2:0] needed;
  logic fill_pad;
  logic fill;
  logic step;  // one chunk of entries leaves the window stage
  logic produce;  // the last chunk of an output word leaves
  logic flow;
  logic [CHUNK_W-1:0] chunk_r;
  logic last_chunk;
  logic row_done;
  logic [ENTRIES_PER_WORD-1:0] fill_inside;

  assign needed     = i_two ? 3'd4 : 3'd3;
  assign fill_pad   = fill_index_r < 0 || fill_index_r >= $signed({1'b0, i_src_words});
  assign fill       = producing_r && filled_r < needed && (fill_pad || i_vvalid);
  assign o_vpop     = fill && !fill_pad;
  assign step       = producing_r && filled_r == needed && flow;
  assign last_chunk = chunk_r == CHUNK_W'(CHUNKS - 1);
  assign produce    = step && last_chunk;
  assign row_done   = out_word_r == i_dst_words - 1'b1;

  always_comb begin
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      fill_inside[e] = !fill_pad && fill_left_r > (IMG_W + 2)'(e);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      chunk_r <= '0;
    end else if (i_init || produce) begin
      chunk_r <= '0;
    end else if (step) begin
      chunk_r <= chunk_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      producing_r <= 1'b0;
    end else if (i_init) begin
      producing_r <= 1'b1;
    end else if (produce && row_done && pool_row_r == i_dst_rows - 1'b1 &&
                 pool_group_r == i_groups - 1'b1) begin
      producing_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (i_init || (produce && row_done)) begin
      filled_r     <= '0;
      fill_index_r <= -(WORDS_W + 1)'(1);
      fill_left_r  <= (IMG_W + 2)'(i_f) + (IMG_W + 2)'(ENTRIES_PER_WORD);
      out_word_r   <= '0;
      out_left_r   <= i_dst_f;
    end else if (produce) begin
      filled_r   <= filled_r - (i_two ? 3'd2 : 3'd1);
      out_word_r <= out_word_r + 1'b1;
      out_left_r <= out_left_r - IMG_W'(ENTRIES_PER_WORD);
      for (int r = 0; r < SLOTS; r++) begin
        if (i_two) begin
          slot_value_r[r]  <= (r + 2 < SLOTS) ? slot_value_r[(r+2)%SLOTS] : slot_value_r[r];
          slot_inside_r[r] <= (r + 2 < SLOTS) ? slot_inside_r[(r+2)%SLOTS] : slot_inside_r[r];
        end else begin
          slot_value_r[r]  <= (r + 1 < SLOTS) ? slot_value_r[(r+1)%SLOTS] : slot_value_r[r];
          slot_inside_r[r] <= (r + 1 < SLOTS) ? slot_inside_r[(r+1)%SLOTS] : slot_inside_r[r];
        end
      end
    end else if (fill) begin
      filled_r                     <= filled_r + 1'b1;
      fill_index_r                 <= fill_index_r + 1'b1;
      fill_left_r                  <= fill_left_r - (IMG_W + 2)'(ENTRIES_PER_WORD);
      slot_inside_r[filled_r[1:0]] <= fill_inside;
      slot_value_r[filled_r[1:0]]  <= i_vvalue;
    end
    if (o_vpop) begin
      window_rows_r <= i_vrows;
    end
  end

  // Output word addresses in group, row and word order.
  always_ff @(posedge clk) begin
    if (i_init) begin
      pool_row_r       <= '0;
      pool_group_r     <= '0;
      out_row_addr_r   <= i_dst_base;
      out_group_addr_r <= i_dst_base;
    end else if (produce && row_done) begin
      if (pool_row_r != i_dst_rows - 1'b1) begin
        pool_row_r     <= pool_row_r + 1'b1;
        out_row_addr_r <= out_row_addr_r + GLB_ADDR_W'(i_dst_words);
      end else begin
        pool_row_r       <= '0;
        pool_group_r     <= pool_group_r + 1'b1;
        out_row_addr_r   <= out_group_addr_r + i_dst_group_pitch;
        out_group_addr_r <= out_group_addr_r + i_dst_group_pitch;
      end
    end
  end

  // Window of output entry k: slot columns k * stride - pad + 8 to
  // k * stride - pad + 7 + window. A cycle takes the entries of one chunk,
  // whose windows lie in SPAN columns from chunk * CHUNK * stride + 7. The
  // span is picked first, with one select per chunk and stride, so that
  // the columns of each entry come from a few fixed places of the span and
  // not from a shifter over every slot column.
  localparam int SPAN = 2 * CHUNK + 2;

  logic signed [    CHUNK-1:0][  LANES-1:0][  SUM_W-1:0] win_sum;
  logic signed [    CHUNK-1:0][  LANES-1:0][        7:0] win_max;
  logic        [    CHUNK-1:0][        1:0]              win_cols;
  logic        [    CHUNK-1:0]                           win_valid;
  logic        [SLOT_COLS-1:0][  LANES-1:0][VALUE_W-1:0] flat_value;
  logic        [SLOT_COLS-1:0]                           flat_inside;
  logic        [     SPAN-1:0][  LANES-1:0][VALUE_W-1:0] span_value;
  logic        [     SPAN-1:0]                           span_inside;
  logic        [    LANES-1:0][VALUE_W-1:0]              tap_value;
  logic                                                  tap_inside;

  always_comb begin
    for (int r = 0; r < SLOTS; r++) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        flat_value[r*ENTRIES_PER_WORD+e]  = slot_value_r[r][e];
        flat_inside[r*ENTRIES_PER_WORD+e] = slot_inside_r[r][e];
      end
    end

    span_value  = '0;
    span_inside = '0;
    for (int ch = 0; ch < CHUNKS; ch++) begin
      for (int st = 1; st <= 2; st++) begin
        if (chunk_r == CHUNK_W'(ch) && i_two == (st == 2)) begin
          for (int w = 0; w < SPAN; w++) begin
            span_value[w]  = flat_value[ch*CHUNK*st+ENTRIES_PER_WORD-1+w];
            span_inside[w] = flat_inside[ch*CHUNK*st+ENTRIES_PER_WORD-1+w];
          end
        end
      end
    end

    for (int k = 0; k < CHUNK; k++) begin
      win_cols[k]  = '0;
      win_valid[k] = out_left_r > IMG_W'(int'(chunk_r) * CHUNK + k);
      for (int l = 0; l < LANES; l++) begin
        win_sum[k][l] = '0;
        win_max[k][l] = -8'sd128;
      end
      for (int u = 0; u < 3; u++) begin
        tap_value  = '0;
        tap_inside = 1'b0;
        for (int st = 1; st <= 2; st++) begin
          for (int pad = 0; pad <= 1; pad++) begin
            if (i_two == (st == 2) && i_pad == (pad == 1)) begin
              tap_value  = span_value[k*st-pad+1+u];
              tap_inside = span_inside[k*st-pad+1+u];
            end
          end
        end
        if (u < int'(i_window) && tap_inside) begin
          win_cols[k] = win_cols[k] + 1'b1;
          for (int l = 0; l < LANES; l++) begin
            win_sum[k][l] = win_sum[k][l] + SUM_W'($signed(tap_value[l]));
            if ($signed(tap_value[l][7:0]) > $signed(win_max[k][l])) begin
              win_max[k][l] = tap_value[l][7:0];
            end
          end
        end
      end
    end
  end

  // OUTPUT PIPELINE
  // Stage 1 holds the window results, stage 2 the first division step of
  // the average, stage 3 the rounded quotients, and the last stage drives
  // the write port.
  // Every stage moves only when the write stage can move.
  logic                                            s1_valid_r;
  logic                                            s1_last_r;
  logic        [CHUNK_W-1:0]                       s1_chunk_r;
  glb_addr_t                                       s1_addr_r;
  logic                                            s1_avg_r;
  logic signed [  CHUNK-1:0][LANES-1:0][SUM_W-1:0] s1_sum_r;
  logic        [  CHUNK-1:0][LANES-1:0][      7:0] s1_max_r;
  logic        [  CHUNK-1:0][      3:0]            s1_count_r;
  logic        [  CHUNK-1:0]                       s1_valid_entry_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s1_valid_r <= 1'b0;
    end else if (flow) begin
      s1_valid_r <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s1_last_r <= last_chunk && row_done && pool_row_r == i_dst_rows - 1'b1 &&
          pool_group_r == i_groups - 1'b1;
      s1_chunk_r <= chunk_r;
      s1_addr_r <= out_row_addr_r + GLB_ADDR_W'(out_word_r);
      s1_avg_r <= i_avg;
      s1_sum_r <= win_sum;
      s1_max_r <= win_max;
      s1_valid_entry_r <= win_valid;
      for (int k = 0; k < CHUNK; k++) begin
        s1_count_r[k] <= 4'(win_cols[k]) * 4'(window_rows_r);
      end
    end
  end

  // Average: the counts are 1, 2, 3, 4, 6 and 9, so the quotient takes at
  // most a shift and two divisions by three, each a chain of 2-bit
  // remainders. Stage 2 takes the first step and stage 3 the second one,
  // which only a count of 9 needs.
  function automatic logic [MAG_W+1:0] divide_by_three(logic [MAG_W-1:0] value);
    logic [MAG_W-1:0] quotient;
    logic [      2:0] partial;
    logic [      1:0] remainder;
    remainder = '0;
    for (int b = MAG_W - 1; b >= 0; b--) begin
      partial = {remainder, value[b]};
      quotient[b] = partial >= 3'd3;
      remainder = quotient[b] ? 2'(partial - 3'd3) : partial[1:0];
    end
    return {quotient, remainder};
  endfunction

  logic                                          s2_valid_r;
  logic                                          s2_last_r;
  glb_addr_t                                     s2_addr_r;
  logic                                          s2_avg_r;
  logic      [CHUNK_W-1:0]                       s2_chunk_r;
  logic      [  CHUNK-1:0][LANES-1:0][MAG_W-1:0] s2_part_r;  // quotient so far
  logic      [  CHUNK-1:0][LANES-1:0][REM_W-1:0] s2_rem_r;  // remainder so far
  logic      [  CHUNK-1:0][LANES-1:0]            s2_negative_r;
  logic      [  CHUNK-1:0][LANES-1:0][      7:0] s2_max_r;
  logic      [  CHUNK-1:0][      3:0]            s2_count_r;
  logic      [  CHUNK-1:0]                       s2_valid_entry_r;
  logic      [  CHUNK-1:0][LANES-1:0][MAG_W-1:0] magnitude;
  logic      [  CHUNK-1:0][LANES-1:0][MAG_W-1:0] part;
  logic      [  CHUNK-1:0][LANES-1:0][REM_W-1:0] rem;
  logic      [  CHUNK-1:0][LANES-1:0][MAG_W+1:0] third;

  always_comb begin
    for (int k = 0; k < CHUNK; k++) begin
      for (int l = 0; l < LANES; l++) begin
        magnitude[k][l] = s1_sum_r[k][l][SUM_W-1] ? MAG_W'(-s1_sum_r[k][l]) : MAG_W'(s1_sum_r[k][l]);
        third[k][l] =
            divide_by_three(s1_count_r[k] == 4'd6 ? magnitude[k][l] >> 1 : magnitude[k][l]);
        unique case (s1_count_r[k])
          4'd2: begin
            part[k][l] = magnitude[k][l] >> 1;
            rem[k][l]  = REM_W'(magnitude[k][l][0]);
          end
          4'd3, 4'd9: begin
            part[k][l] = third[k][l][MAG_W+1:2];
            rem[k][l]  = REM_W'(third[k][l][1:0]);
          end
          4'd4: begin
            part[k][l] = magnitude[k][l] >> 2;
            rem[k][l]  = REM_W'(magnitude[k][l][1:0]);
          end
          4'd6: begin
            part[k][l] = third[k][l][MAG_W+1:2];
            rem[k][l]  = REM_W'({third[k][l][1:0], magnitude[k][l][0]});
          end
          default: begin
            part[k][l] = magnitude[k][l];
            rem[k][l]  = '0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s2_valid_r <= 1'b0;
    end else if (flow) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s1_valid_r) begin
      s2_last_r        <= s1_last_r;
      s2_addr_r        <= s1_addr_r;
      s2_avg_r         <= s1_avg_r;
      s2_chunk_r       <= s1_chunk_r;
      s2_max_r         <= s1_max_r;
      s2_count_r       <= s1_count_r;
      s2_valid_entry_r <= s1_valid_entry_r;
      for (int k = 0; k < CHUNK; k++) begin
        for (int l = 0; l < LANES; l++) begin
          s2_part_r[k][l]     <= part[k][l];
          s2_rem_r[k][l]      <= rem[k][l];
          s2_negative_r[k][l] <= s1_sum_r[k][l][SUM_W-1];
        end
      end
    end
  end

  // Round half to even from the remainder, then restore the sign.
  logic                                        s3_valid_r;
  logic                                        s3_last_r;
  glb_addr_t                                   s3_addr_r;
  glb_word_t                                   s3_data_r;
  logic      [CHUNK-1:0][LANES-1:0][MAG_W+1:0] ninth;
  logic      [CHUNK-1:0][LANES-1:0][MAG_W-1:0] quotient;
  logic      [CHUNK-1:0][LANES-1:0][  REM_W:0] twice_remainder;
  logic      [CHUNK-1:0][LANES-1:0][MAG_W-1:0] rounded;
  logic      [CHUNK-1:0][LANES-1:0][      7:0] pooled;

  always_comb begin
    for (int k = 0; k < CHUNK; k++) begin
      for (int l = 0; l < LANES; l++) begin
        ninth[k][l] = divide_by_three(s2_part_r[k][l]);
        quotient[k][l] = s2_part_r[k][l];
        twice_remainder[k][l] = {s2_rem_r[k][l], 1'b0};
        if (s2_count_r[k] == 4'd9) begin
          quotient[k][l] = ninth[k][l][MAG_W+1:2];
          twice_remainder[k][l] = {
            REM_W'({ninth[k][l][1:0], 1'b0}) + REM_W'(ninth[k][l][1:0]) + s2_rem_r[k][l], 1'b0
          };
        end
        rounded[k][l] = quotient[k][l];
        if (twice_remainder[k][l] > (REM_W + 1)'(s2_count_r[k]) ||
            (twice_remainder[k][l] == (REM_W + 1)'(s2_count_r[k]) && quotient[k][l][0])) begin
          rounded[k][l] = quotient[k][l] + 1'b1;
        end
        if (!s2_valid_entry_r[k]) begin
          pooled[k][l] = '0;
        end else if (!s2_avg_r) begin
          pooled[k][l] = s2_max_r[k][l];
        end else if (s2_negative_r[k][l]) begin
          pooled[k][l] = 8'(-rounded[k][l]);
        end else begin
          pooled[k][l] = 8'(rounded[k][l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s3_valid_r <= 1'b0;
    end else if (flow) begin
      s3_valid_r <= s2_valid_r && s2_chunk_r == CHUNK_W'(CHUNKS - 1);
    end
  end

  // The word register collects the chunks of one output word.
  always_ff @(posedge clk) begin
    if (flow && s2_valid_r) begin
      s3_last_r <= s2_last_r;
      s3_addr_r <= s2_addr_r;
      for (int k = 0; k < CHUNK; k++) begin
        for (int l = 0; l < LANES; l++) begin
          s3_data_r[((int'(s2_chunk_r)*CHUNK+k)*LANES+l)*8+:8] <= pooled[k][l];
        end
      end
    end
  end

  assign flow       = !s3_valid_r || i_wr_ready;
  assign o_wr_valid = s3_valid_r;
  assign o_wr_addr  = s3_addr_r;
  assign o_wr_data  = s3_data_r;
  assign o_done     = s3_valid_r && i_wr_ready && s3_last_r;
  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_consumed :
  assert property (@(posedge clk) disable iff (!clear_n)
      produce && row_done |-> fill_index_r >= $signed(
      {1'b0, i_src_words}
  ) - 1);

  a_write_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_addr
  ) && $stable(
      o_wr_data
  ));

`endif

endmodule
