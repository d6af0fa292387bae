// Pooling engine that reads a finished output tile and writes its pooled tile.
module bz_ppu_pool
  import bz_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int PPU_LANES = MAX_PPU_LANES
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_flush,
    input  logic               i_cmd_valid,
    output logic               o_cmd_ready,
    input  bz_ppu_pool_t       i_cmd,
    input  logic         [1:0] i_passes_open,  // pass commands taken and not done
    input  logic               i_pass_done,
    output logic               o_rd_valid,
    input  logic               i_rd_ready,
    output glb_addr_t          o_rd_addr,
    input  logic               i_rd_return,    // read data of this engine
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
  localparam int VALUE_W = POOL_VALUE_W;
  localparam int VFIFO_DEPTH = 3;
  localparam int CREDIT_W = 3;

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

  assign o_cmd_ready = !pending_valid_r;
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
  // a cycle without a read. Every window holds a row of the tile, so a read
  // marks the first and last row read of its word.
  typedef struct packed {
    logic read;
    logic first;  // first window row read
    logic last;   // last window row read
  } step_t;

  logic                            issuing_r;
  logic        [POOL_GROUPS_W-1:0] group_r;
  logic        [        IMG_W-1:0] out_row_r;
  logic        [      WORDS_W-1:0] word_r;
  logic        [POOL_WINDOW_W-1:0] tap_r;
  logic signed [        ROW_W-1:0] row_r;  // convolution row of this step
  logic signed [        ROW_W-1:0] window_row_r;  // convolution row of tap 0
  glb_addr_t                       group_addr_r;
  glb_addr_t                       window_addr_r;  // tap 0, word 0
  glb_addr_t                       word_addr_r;  // tap 0, this word
  glb_addr_t                       read_addr_r;
  logic        [     CREDIT_W-1:0] credits_used_r;  // vwords in flight or queued
  step_t                           step;
  logic                            step_go;
  logic                            last_tap;
  logic                            last_word;
  logic                            last_out_row;
  logic                            last_group;
  logic                            room;
  logic                            vpush;
  logic                            vpop;

  assign step.read    = row_r >= 0 && row_r < $signed({1'b0, cmd_r.src_rows});
  assign step.first   = tap_r == '0 || row_r == '0;
  assign last_tap     = tap_r == cmd_r.window - 1'b1;
  assign step.last    = last_tap || row_r + 1'b1 == $signed({1'b0, cmd_r.src_rows});
  assign last_word    = word_r == src_words - 1'b1;
  assign last_out_row = out_row_r == cmd_r.dst_rows - 1'b1;
  assign last_group   = group_r == cmd_r.groups - 1'b1;
  assign room         = credits_used_r < CREDIT_W'(VFIFO_DEPTH);
  assign o_rd_valid   = issuing_r && room && step.read;
  assign o_rd_addr    = read_addr_r;
  assign step_go      = issuing_r && room && (!step.read || i_rd_ready);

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

  // Reads return in order after a latency that the GLB does not fix, so
  // each read queues its step and its return takes the oldest.
  localparam int STEP_DEPTH = 8;

  step_t arrived;
  logic arrived_valid;
  logic step_ready;
  logic step_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(STEP_DEPTH+1)-1:0] step_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_fifo #(
      .WIDTH($bits(step_t)),
      .DEPTH(STEP_DEPTH)
  ) u_steps (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(o_rd_valid && i_rd_ready),
      .o_ready(step_ready),
      .i_data (step),
      .o_valid(step_valid),
      .i_ready(i_rd_return),
      .o_data (arrived),
      .o_count(step_count)
  );

  assign arrived_valid = i_rd_return;

  // COLUMN STAGE
  // Max keeps the largest element of the window rows, average their sum.
  // Every window holds at least one row of the tile. One adder per element
  // serves both, as the sum or as the difference whose sign picks the max.
  typedef struct packed {
    logic [ELEMENTS-1:0][VALUE_W-1:0] value;
    logic [1:0]                       rows;
  } vword_t;

  logic        [ELEMENTS-1:0][VALUE_W-1:0] column_r;
  logic        [         1:0]              rows_r;
  vword_t                                  column;
  logic signed [ VALUE_W-1:0]              element;
  logic signed [ VALUE_W-1:0]              previous;
  logic signed [ VALUE_W-1:0]              combined;  // previous + element, or previous - element

  always_comb begin
    column.rows = (arrived.first ? 2'd0 : rows_r) + 2'd1;
    for (int n = 0; n < ELEMENTS; n++) begin
      element  = VALUE_W'($signed(i_rd_rdata[n*8+:8]));
      previous = $signed(column_r[n]);
      combined = previous + (cmd_r.avg ? element : ~element) + VALUE_W'(!cmd_r.avg);
      if (arrived.first) begin
        column.value[n] = element;
      end else if (cmd_r.avg) begin
        column.value[n] = combined;
      end else begin
        column.value[n] = combined[VALUE_W-1] ? element : previous;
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
  // keep the queue from overflowing. The queue sits in register-file macros
  // with its head at the read port, where an entry shows two cycles after
  // its push, so three entries keep the full rate.
  vword_t vhead;
  logic vhead_valid;
  logic vfifo_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(VFIFO_DEPTH+1)-1:0] vfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_fifo_rf #(
      .WIDTH    ($bits(vword_t)),
      .DEPTH    (VFIFO_DEPTH),
      .FLOP_HEAD(1'b0)
  ) u_vfifo (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(vpush),
      .o_ready(vfifo_ready),
      .i_data (column),
      .o_valid(vhead_valid),
      .i_ready(vpop),
      .o_data (vhead),
      .o_count(vfifo_count)
  );

  // WINDOW AND WRITE STAGES
  bz_ppu_pool_window #(
      .PPU_LANES(PPU_LANES)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_flush          (i_flush),
      .i_init           (init_r),
      .i_f              (cmd_r.f),
      .i_dst_f          (cmd_r.dst_f),
      .i_dst_rows       (cmd_r.dst_rows),
      .i_groups         (cmd_r.groups),
      .i_dst_base       (cmd_r.dst_base),
      .i_dst_group_pitch(GLB_ADDR_W'(cmd_r.dst_group_pitch)),
      .i_window         (cmd_r.window),
      .i_two            (two),
      .i_pad            (cmd_r.pad),
      .i_avg            (cmd_r.avg),
      .i_src_words      (src_words),
      .i_dst_words      (dst_words),
      .i_vvalid         (vhead_valid),
      .o_vpop           (vpop),
      .i_vvalue         (vhead.value),
      .i_vrows          (vhead.rows),
      .o_wr_valid       (o_wr_valid),
      .i_wr_ready       (i_wr_ready),
      .o_wr_addr        (o_wr_addr),
      .o_wr_data        (o_wr_data),
      .o_done           (finish)
  );

  // The done pulse follows the last pooled write by a cycle, so the GLB
  // ready does not reach the sequencer through this unit.
  logic done_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
    end
  end

  assign o_done = done_r;
  assign o_idle = !pending_valid_r && !active_r && !done_r;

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
  assert property (@(posedge clk) disable iff (!clear_n) vpush |-> vfifo_ready);

  a_step_room :
  assert property (@(posedge clk) disable iff (!clear_n) o_rd_valid && i_rd_ready |-> step_ready);

  a_return_has_step :
  assert property (@(posedge clk) disable iff (!clear_n) i_rd_return |-> step_valid && arrived.read);

  a_read_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ));

  a_pass_count :
  assert property (@(posedge clk) disable iff (!clear_n)
      pending_valid_r && i_pass_done |-> pending_wait_r != '0 || active_r || start);
`endif

endmodule
