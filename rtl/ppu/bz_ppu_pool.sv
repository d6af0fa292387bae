// Pooling engine that reads a finished output tile and writes its pooled tile.
module bz_ppu_pool
  import bz_pkg::*;
  import bz_ppu_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_flush,
    input  logic               i_cmd_valid,
    output logic               o_cmd_ready,
    input  bz_ppu_pool_t       i_cmd,
    input  logic [1:0]         i_passes_open,  // pass commands taken and not done
    input  logic               i_pass_done,
    output logic               o_rd_valid,
    input  logic               i_rd_ready,
    output glb_addr_t          o_rd_addr,
    input  glb_word_t          i_rd_rdata,
    output logic               o_wr_valid,
    input  logic               i_wr_ready,
    output glb_addr_t          o_wr_addr,
    output glb_word_t          o_wr_data,
    output logic               o_done,
    output logic               o_idle
);

  localparam int POS_W = $clog2(ENTRIES_PER_WORD);
  localparam int WORDS_W = IMG_W - POS_W + 1;  // words per row, 1..256
  localparam int ROW_W = IMG_W + 1;  // signed row index
  localparam int ELEMENTS = ENTRIES_PER_WORD * LANES;
  localparam int VALUE_W = 10;  // sum of up to three INT8 rows
  localparam int SUM_W = 12;  // sum of up to nine INT8 elements
  localparam int SLOTS = 4;
  localparam int SLOT_COLS = SLOTS * ENTRIES_PER_WORD;
  localparam int VFIFO_DEPTH = 2;
  localparam int CREDIT_W = 3;
  localparam int RECIP_SHIFT = 13;
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int MAG_W = SUM_W - 1;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMANDS
  // One command waits for the passes of its tile while another is pooled.
  bz_ppu_pool_t       pending_r;
  logic               pending_valid_r;
  logic         [1:0] pending_wait_r;  // passes still to finish
  bz_ppu_pool_t       cmd_r;
  logic               active_r;
  logic               start;
  logic               init_r;  // first cycle of a command in cmd_r
  logic               finish;
  logic         [1:0] passes_left;

  assign o_cmd_ready = !pending_valid_r && clear_n;
  assign passes_left = pending_wait_r - 2'(i_pass_done);
  assign start = pending_valid_r && pending_wait_r == '0 && !active_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pending_valid_r <= 1'b0;
      pending_wait_r  <= '0;
      active_r        <= 1'b0;
    end else begin
      if (i_cmd_valid && o_cmd_ready) begin
        pending_valid_r <= 1'b1;
        pending_wait_r  <= i_passes_open - 2'(i_pass_done);
      end else if (start) begin
        pending_valid_r <= 1'b0;
      end else if (pending_valid_r && pending_wait_r != '0) begin
        pending_wait_r <= passes_left;
      end
      if (start) begin
        active_r <= 1'b1;
      end else if (finish) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      init_r <= 1'b0;
    end else begin
      init_r <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (i_cmd_valid && o_cmd_ready) begin
      pending_r <= i_cmd;
    end
    if (start) begin
      cmd_r <= pending_r;
    end
  end

  // ROW GEOMETRY
  logic      [WORDS_W-1:0] src_words;  // words per convolution row
  logic      [WORDS_W-1:0] dst_words;  // words per pooled row
  glb_addr_t               row_step;  // stride rows of the convolution tile
  logic                    two;  // stride 2

  assign src_words = WORDS_W'((cmd_r.f + IMG_W'(ENTRIES_PER_WORD - 1)) >> POS_W);
  assign dst_words = WORDS_W'((cmd_r.dst_f + IMG_W'(ENTRIES_PER_WORD - 1)) >> POS_W);
  assign two       = cmd_r.stride == POOL_STRIDE_W'(2);
  assign row_step  = two ? GLB_ADDR_W'(src_words) << 1 : GLB_ADDR_W'(src_words);

  // READ SEQUENCE
  // For every group, pooled row and word of the row, the window rows are
  // read one per cycle. Rows above or below the tile are padding and take
  // a cycle without a read.
  typedef struct packed {
    logic read;
    logic first;  // first window row
    logic last;   // last window row
  } step_t;

  logic                     issuing_r;
  logic [POOL_GROUPS_W-1:0] group_r;
  logic [        IMG_W-1:0] out_row_r;
  logic [      WORDS_W-1:0] word_r;
  logic [POOL_WINDOW_W-1:0] tap_r;
  logic signed [ROW_W-1:0]  row_r;  // convolution row of this step
  logic signed [ROW_W-1:0]  window_row_r;  // convolution row of tap 0
  glb_addr_t                group_addr_r;
  glb_addr_t                window_addr_r;  // tap 0, word 0
  glb_addr_t                word_addr_r;  // tap 0, this word
  glb_addr_t                read_addr_r;
  logic [     CREDIT_W-1:0] credits_used_r;  // vwords in flight or queued
  step_t                    step;
  logic                     step_go;
  logic                     last_tap;
  logic                     last_word;
  logic                     last_out_row;
  logic                     last_group;
  logic                     room;
  logic                     vpush;
  logic                     vpop;

  assign step.read  = row_r >= 0 && row_r < $signed({1'b0, cmd_r.src_rows});
  assign step.first = tap_r == '0;
  assign step.last  = tap_r == cmd_r.window - 1'b1;
  assign last_tap   = step.last;
  assign last_word  = word_r == src_words - 1'b1;
  assign last_out_row = out_row_r == cmd_r.dst_rows - 1'b1;
  assign last_group = group_r == cmd_r.groups - 1'b1;
  assign room       = credits_used_r < CREDIT_W'(VFIFO_DEPTH);
  assign o_rd_valid = issuing_r && room && step.read;
  assign o_rd_addr  = read_addr_r;
  assign step_go    = issuing_r && room && (!step.read || i_rd_ready);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      issuing_r      <= 1'b0;
      credits_used_r <= '0;
    end else begin
      if (init_r) begin
        issuing_r <= 1'b1;
      end else if (step_go && last_tap && last_word && last_out_row && last_group) begin
        issuing_r <= 1'b0;
      end
      credits_used_r <= credits_used_r + CREDIT_W'(step_go && last_tap) - CREDIT_W'(vpop);
    end
  end

  glb_addr_t top_offset;  // one row up for a padded first window

  assign top_offset = cmd_r.top_pad ? GLB_ADDR_W'(src_words) : '0;

  always_ff @(posedge clk) begin
    if (init_r) begin
      group_r       <= '0;
      out_row_r     <= '0;
      word_r        <= '0;
      tap_r         <= '0;
      row_r         <= cmd_r.top_pad ? -ROW_W'(1) : '0;
      window_row_r  <= cmd_r.top_pad ? -ROW_W'(1) : '0;
      group_addr_r  <= cmd_r.src_base;
      window_addr_r <= cmd_r.src_base - top_offset;
      word_addr_r   <= cmd_r.src_base - top_offset;
      read_addr_r   <= cmd_r.src_base - top_offset;
    end else if (step_go) begin
      if (!last_tap) begin
        tap_r       <= tap_r + 1'b1;
        row_r       <= row_r + 1'b1;
        read_addr_r <= read_addr_r + GLB_ADDR_W'(src_words);
      end else if (!last_word) begin
        tap_r       <= '0;
        word_r      <= word_r + 1'b1;
        row_r       <= window_row_r;
        word_addr_r <= word_addr_r + 1'b1;
        read_addr_r <= word_addr_r + 1'b1;
      end else if (!last_out_row) begin
        tap_r         <= '0;
        word_r        <= '0;
        out_row_r     <= out_row_r + 1'b1;
        row_r         <= window_row_r + (two ? ROW_W'(2) : ROW_W'(1));
        window_row_r  <= window_row_r + (two ? ROW_W'(2) : ROW_W'(1));
        window_addr_r <= window_addr_r + row_step;
        word_addr_r   <= window_addr_r + row_step;
        read_addr_r   <= window_addr_r + row_step;
      end else begin
        tap_r         <= '0;
        word_r        <= '0;
        out_row_r     <= '0;
        group_r       <= group_r + 1'b1;
        row_r         <= cmd_r.top_pad ? -ROW_W'(1) : '0;
        window_row_r  <= cmd_r.top_pad ? -ROW_W'(1) : '0;
        group_addr_r  <= group_addr_r + GLB_ADDR_W'(cmd_r.src_group_pitch);
        window_addr_r <= group_addr_r + GLB_ADDR_W'(cmd_r.src_group_pitch) - top_offset;
        word_addr_r   <= group_addr_r + GLB_ADDR_W'(cmd_r.src_group_pitch) - top_offset;
        read_addr_r   <= group_addr_r + GLB_ADDR_W'(cmd_r.src_group_pitch) - top_offset;
      end
    end
  end

  // Steps without a read go through the same latency, so the window rows
  // of a word reach the column stage in order.
  logic  [GLB_RD_LATENCY-1:0] step_valid_r;
  step_t                      step_r      [GLB_RD_LATENCY];

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      step_valid_r <= '0;
    end else begin
      step_valid_r <= {step_valid_r[GLB_RD_LATENCY-2:0], step_go};
    end
  end

  always_ff @(posedge clk) begin
    step_r[0] <= step;
    for (int s = 1; s < GLB_RD_LATENCY; s++) begin
      step_r[s] <= step_r[s-1];
    end
  end

  // COLUMN STAGE
  // Max keeps the largest element of the window rows, average their sum.
  // Every window holds at least one row of the tile.
  typedef struct packed {
    logic [ELEMENTS-1:0][VALUE_W-1:0] value;
    logic [1:0]                       rows;
  } vword_t;

  step_t                              arrived;
  logic                               arrived_valid;
  logic [ELEMENTS-1:0][VALUE_W-1:0]   column_r;
  logic [1:0]                         rows_r;
  vword_t                             column;
  logic signed [VALUE_W-1:0]          element;
  logic signed [VALUE_W-1:0]          previous;

  assign arrived       = step_r[GLB_RD_LATENCY-1];
  assign arrived_valid = step_valid_r[GLB_RD_LATENCY-1];

  always_comb begin
    column.rows = (arrived.first ? 2'd0 : rows_r) + 2'(arrived.read);
    for (int n = 0; n < ELEMENTS; n++) begin
      element  = VALUE_W'($signed(i_rd_rdata[n*8+:8]));
      previous = $signed(column_r[n]);
      if (!arrived.read) begin
        column.value[n] = arrived.first ? (cmd_r.avg ? '0 : -VALUE_W'(128)) : previous;
      end else if (arrived.first) begin
        column.value[n] = element;
      end else if (cmd_r.avg) begin
        column.value[n] = previous + element;
      end else begin
        column.value[n] = (element > previous) ? element : previous;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrived_valid) begin
      column_r <= column.value;
      rows_r   <= column.rows;
    end
  end

  assign vpush = arrived_valid && arrived.last;

  // Column words wait here for the window stage. Credits taken at issue
  // keep the queue from overflowing.
  vword_t                      vfifo_r     [VFIFO_DEPTH];
  logic                        vfifo_wr_r;
  logic                        vfifo_rd_r;
  logic   [$clog2(VFIFO_DEPTH+1)-1:0] vfifo_count_r;
  vword_t                      vhead;
  logic                        vhead_valid;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      vfifo_wr_r    <= 1'b0;
      vfifo_rd_r    <= 1'b0;
      vfifo_count_r <= '0;
    end else begin
      vfifo_wr_r    <= vfifo_wr_r ^ vpush;
      vfifo_rd_r    <= vfifo_rd_r ^ vpop;
      vfifo_count_r <= vfifo_count_r + 2'(vpush) - 2'(vpop);
    end
  end

  always_ff @(posedge clk) begin
    if (vpush) begin
      vfifo_r[vfifo_wr_r] <= column;
    end
  end

  assign vhead       = vfifo_r[vfifo_rd_r];
  assign vhead_valid = vfifo_count_r != '0;

  // WINDOW STAGE
  // Slot r holds column word v * stride - 1 + r of the row, so output word
  // v finds every window in slots 0 to 2 (stride 1) or 0 to 3 (stride 2).
  // Column words before the row or past its end are filled as padding.
  logic [SLOTS-1:0][ENTRIES_PER_WORD-1:0][LANES-1:0][VALUE_W-1:0] slot_value_r;
  logic [SLOTS-1:0][ENTRIES_PER_WORD-1:0]                         slot_inside_r;
  logic [        2:0]                                             filled_r;
  logic signed [WORDS_W:0]                                        fill_index_r;
  logic signed [IMG_W+1:0]                                        fill_left_r;  // f - 8 * index
  logic [        1:0]                                             window_rows_r;
  logic [    WORDS_W-1:0]                                         out_word_r;
  logic [      IMG_W-1:0]                                         out_left_r;  // dst_f - 8 * word
  logic [      IMG_W-1:0]                                         pool_row_r;
  logic [POOL_GROUPS_W-1:0]                                       pool_group_r;
  glb_addr_t                                                      out_row_addr_r;
  glb_addr_t                                                      out_group_addr_r;
  logic                                                           producing_r;
  logic [        2:0]                                             needed;
  logic                                                           fill_pad;
  logic                                                           fill;
  logic                                                           produce;
  logic                                                           flow;
  logic                                                           row_done;
  logic [ENTRIES_PER_WORD-1:0]                                    fill_inside;

  assign needed   = two ? 3'd4 : 3'd3;
  assign fill_pad = fill_index_r < 0 || fill_index_r >= $signed({1'b0, src_words});
  assign fill     = producing_r && filled_r < needed && (fill_pad || vhead_valid);
  assign vpop     = fill && !fill_pad;
  assign produce  = producing_r && filled_r == needed && flow;
  assign row_done = out_word_r == dst_words - 1'b1;

  always_comb begin
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      fill_inside[e] = !fill_pad && fill_left_r > (IMG_W + 2)'(e);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      producing_r <= 1'b0;
    end else if (init_r) begin
      producing_r <= 1'b1;
    end else if (produce && row_done && pool_row_r == cmd_r.dst_rows - 1'b1 &&
                 pool_group_r == cmd_r.groups - 1'b1) begin
      producing_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (init_r || (produce && row_done)) begin
      filled_r     <= '0;
      fill_index_r <= -(WORDS_W + 1)'(1);
      fill_left_r  <= (IMG_W + 2)'(cmd_r.f) + (IMG_W + 2)'(ENTRIES_PER_WORD);
      out_word_r   <= '0;
      out_left_r   <= cmd_r.dst_f;
    end else if (produce) begin
      filled_r     <= filled_r - (two ? 3'd2 : 3'd1);
      out_word_r   <= out_word_r + 1'b1;
      out_left_r   <= out_left_r - IMG_W'(ENTRIES_PER_WORD);
      for (int r = 0; r < SLOTS; r++) begin
        if (two) begin
          slot_value_r[r]  <= (r + 2 < SLOTS) ? slot_value_r[(r+2)%SLOTS] : slot_value_r[r];
          slot_inside_r[r] <= (r + 2 < SLOTS) ? slot_inside_r[(r+2)%SLOTS] : slot_inside_r[r];
        end else begin
          slot_value_r[r]  <= (r + 1 < SLOTS) ? slot_value_r[(r+1)%SLOTS] : slot_value_r[r];
          slot_inside_r[r] <= (r + 1 < SLOTS) ? slot_inside_r[(r+1)%SLOTS] : slot_inside_r[r];
        end
      end
    end else if (fill) begin
      filled_r     <= filled_r + 1'b1;
      fill_index_r <= fill_index_r + 1'b1;
      fill_left_r  <= fill_left_r - (IMG_W + 2)'(ENTRIES_PER_WORD);
      slot_inside_r[filled_r[1:0]] <= fill_inside;
      slot_value_r[filled_r[1:0]]  <= vhead.value;
    end
    if (vpop) begin
      window_rows_r <= vhead.rows;
    end
  end

  // Output word addresses in group, row and word order.
  always_ff @(posedge clk) begin
    if (init_r) begin
      pool_row_r       <= '0;
      pool_group_r     <= '0;
      out_row_addr_r   <= cmd_r.dst_base;
      out_group_addr_r <= cmd_r.dst_base;
    end else if (produce && row_done) begin
      if (pool_row_r != cmd_r.dst_rows - 1'b1) begin
        pool_row_r     <= pool_row_r + 1'b1;
        out_row_addr_r <= out_row_addr_r + GLB_ADDR_W'(dst_words);
      end else begin
        pool_row_r       <= '0;
        pool_group_r     <= pool_group_r + 1'b1;
        out_row_addr_r   <= out_group_addr_r + GLB_ADDR_W'(cmd_r.dst_group_pitch);
        out_group_addr_r <= out_group_addr_r + GLB_ADDR_W'(cmd_r.dst_group_pitch);
      end
    end
  end

  // Window of output entry k: slot columns k * stride - pad + 8 to
  // k * stride - pad + 7 + window.
  logic signed [ENTRIES_PER_WORD-1:0][LANES-1:0][SUM_W-1:0] win_sum;
  logic signed [ENTRIES_PER_WORD-1:0][LANES-1:0][7:0]       win_max;
  logic        [ENTRIES_PER_WORD-1:0][1:0]                  win_cols;
  logic        [ENTRIES_PER_WORD-1:0]                       win_valid;
  logic [SLOT_COLS-1:0][LANES-1:0][VALUE_W-1:0]             flat_value;
  logic [SLOT_COLS-1:0]                                     flat_inside;
  int                                                       first_col;

  always_comb begin
    for (int r = 0; r < SLOTS; r++) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        flat_value[r*ENTRIES_PER_WORD+e]  = slot_value_r[r][e];
        flat_inside[r*ENTRIES_PER_WORD+e] = slot_inside_r[r][e];
      end
    end
    for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
      first_col = k * (two ? 2 : 1) - (cmd_r.pad ? 1 : 0) + ENTRIES_PER_WORD;
      win_cols[k] = '0;
      win_valid[k] = out_left_r > IMG_W'(k);
      for (int l = 0; l < LANES; l++) begin
        win_sum[k][l] = '0;
        win_max[k][l] = -8'sd128;
      end
      for (int u = 0; u < 3; u++) begin
        if (u < int'(cmd_r.window) && flat_inside[first_col+u]) begin
          win_cols[k] = win_cols[k] + 1'b1;
          for (int l = 0; l < LANES; l++) begin
            win_sum[k][l] = win_sum[k][l] + SUM_W'($signed(flat_value[first_col+u][l]));
            if ($signed(flat_value[first_col+u][l][7:0]) > $signed(win_max[k][l])) begin
              win_max[k][l] = flat_value[first_col+u][l][7:0];
            end
          end
        end
      end
    end
  end

  // OUTPUT PIPELINE
  // Stage 1 holds the window results, stage 2 the reciprocal products,
  // stage 3 the rounded quotients, and the last stage drives the write port.
  // Every stage moves only when the write stage can move.
  logic                                                      s1_valid_r;
  logic                                                      s1_last_r;
  glb_addr_t                                                 s1_addr_r;
  logic                                                      s1_avg_r;
  logic signed [ENTRIES_PER_WORD-1:0][LANES-1:0][SUM_W-1:0]  s1_sum_r;
  logic        [ENTRIES_PER_WORD-1:0][LANES-1:0][7:0]        s1_max_r;
  logic        [ENTRIES_PER_WORD-1:0][3:0]                   s1_count_r;
  logic        [ENTRIES_PER_WORD-1:0]                        s1_valid_entry_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s1_valid_r <= 1'b0;
    end else if (flow) begin
      s1_valid_r <= produce;
    end
  end

  always_ff @(posedge clk) begin
    if (produce) begin
      s1_last_r        <= row_done && pool_row_r == cmd_r.dst_rows - 1'b1 &&
          pool_group_r == cmd_r.groups - 1'b1;
      s1_addr_r        <= out_row_addr_r + GLB_ADDR_W'(out_word_r);
      s1_avg_r         <= cmd_r.avg;
      s1_sum_r         <= win_sum;
      s1_max_r         <= win_max;
      s1_valid_entry_r <= win_valid;
      for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
        s1_count_r[k] <= 4'(win_cols[k]) * 4'(window_rows_r);
      end
    end
  end

  // Average: the magnitude times a reciprocal of the count gives the exact
  // floor quotient for every magnitude up to 9 * 128.
  function automatic logic [RECIP_W-1:0] reciprocal(logic [3:0] count);
    unique case (count)
      4'd1: return RECIP_W'(8192);
      4'd2: return RECIP_W'(4096);
      4'd3: return RECIP_W'(2731);
      4'd4: return RECIP_W'(2048);
      4'd6: return RECIP_W'(1366);
      default: return RECIP_W'(911);
    endcase
  endfunction

  logic                                                        s2_valid_r;
  logic                                                        s2_last_r;
  glb_addr_t                                                   s2_addr_r;
  logic                                                        s2_avg_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W+RECIP_W-1:0]   s2_product_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W-1:0]           s2_mag_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0]                      s2_negative_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][7:0]                 s2_max_r;
  logic [ENTRIES_PER_WORD-1:0][3:0]                            s2_count_r;
  logic [ENTRIES_PER_WORD-1:0]                                 s2_valid_entry_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W-1:0]           magnitude;

  always_comb begin
    for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
      for (int l = 0; l < LANES; l++) begin
        magnitude[k][l] = s1_sum_r[k][l][SUM_W-1] ? MAG_W'(-s1_sum_r[k][l]) : MAG_W'(s1_sum_r[k][l]);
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
      s2_max_r         <= s1_max_r;
      s2_count_r       <= s1_count_r;
      s2_valid_entry_r <= s1_valid_entry_r;
      for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
        for (int l = 0; l < LANES; l++) begin
          s2_mag_r[k][l]      <= magnitude[k][l];
          s2_negative_r[k][l] <= s1_sum_r[k][l][SUM_W-1];
          s2_product_r[k][l]  <= (MAG_W + RECIP_W)'(magnitude[k][l]) *
              (MAG_W + RECIP_W)'(reciprocal(s1_count_r[k]));
        end
      end
    end
  end

  // Round half to even from the remainder, then restore the sign.
  logic                                                s3_valid_r;
  logic                                                s3_last_r;
  glb_addr_t                                           s3_addr_r;
  glb_word_t                                           s3_data_r;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W-1:0]   quotient;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W+3:0]   twice_remainder;
  logic [ENTRIES_PER_WORD-1:0][LANES-1:0][MAG_W-1:0]   rounded;
  glb_word_t                                           pooled;

  always_comb begin
    for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
      for (int l = 0; l < LANES; l++) begin
        quotient[k][l] = MAG_W'(s2_product_r[k][l] >> RECIP_SHIFT);
        twice_remainder[k][l] = ((MAG_W + 4)'(s2_mag_r[k][l]) -
            (MAG_W + 4)'(quotient[k][l]) * (MAG_W + 4)'(s2_count_r[k])) << 1;
        rounded[k][l] = quotient[k][l];
        if (twice_remainder[k][l] > (MAG_W + 4)'(s2_count_r[k]) ||
            (twice_remainder[k][l] == (MAG_W + 4)'(s2_count_r[k]) && quotient[k][l][0])) begin
          rounded[k][l] = quotient[k][l] + 1'b1;
        end
        if (!s2_valid_entry_r[k]) begin
          pooled[(k*LANES+l)*8+:8] = '0;
        end else if (!s2_avg_r) begin
          pooled[(k*LANES+l)*8+:8] = s2_max_r[k][l];
        end else if (s2_negative_r[k][l]) begin
          pooled[(k*LANES+l)*8+:8] = 8'(-rounded[k][l]);
        end else begin
          pooled[(k*LANES+l)*8+:8] = 8'(rounded[k][l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      s3_valid_r <= 1'b0;
    end else if (flow) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (flow && s2_valid_r) begin
      s3_last_r <= s2_last_r;
      s3_addr_r <= s2_addr_r;
      s3_data_r <= pooled;
    end
  end

  assign flow       = !s3_valid_r || i_wr_ready;
  assign o_wr_valid = s3_valid_r;
  assign o_wr_addr  = s3_addr_r;
  assign o_wr_data  = s3_data_r;
  assign finish     = s3_valid_r && i_wr_ready && s3_last_r;
  assign o_done     = finish;
  assign o_idle     = !pending_valid_r && !active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_cmd_valid && o_cmd_ready |-> i_cmd.groups != '0 && i_cmd.dst_rows != '0 &&
      i_cmd.dst_f != '0 && i_cmd.f != '0 && i_cmd.src_rows != '0 &&
      (i_cmd.window == 2'd2 || i_cmd.window == 2'd3) &&
      (i_cmd.stride == 2'd1 || i_cmd.stride == 2'd2));

  a_window_has_rows :
  assert property (@(posedge clk) disable iff (!clear_n) vpush |-> column.rows != '0);

  a_vfifo_room :
  assert property (@(posedge clk) disable iff (!clear_n)
      vpush |-> vfifo_count_r < 2'(VFIFO_DEPTH) || vpop);

  a_row_consumed :
  assert property (@(posedge clk) disable iff (!clear_n)
      produce && row_done |-> fill_index_r >= $signed({1'b0, src_words}) - 1);

  a_read_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(o_rd_addr));

  a_write_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(o_wr_addr) && $stable(o_wr_data));

  a_pass_count :
  assert property (@(posedge clk) disable iff (!clear_n)
      pending_valid_r && i_pass_done |-> pending_wait_r != '0 || active_r || start);
`endif

endmodule
