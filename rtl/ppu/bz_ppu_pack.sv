// Output word assembly and write queue of the PPU element path.
module bz_ppu_pack
  import bz_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int ARRAY_COLS = MAX_COLS,
    parameter int QUEUE_DEPTH = 8,
    localparam int COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1,
    localparam int Q_W = $clog2(MAX_P4),
    localparam int POS_W = $clog2(ENTRIES_PER_WORD),
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    input logic [1:0] i_valid,  // chain word 0, chain word 1, output group below M4
    input logic [COL_W-1:0] i_col,
    input logic [1:0][Q_W-1:0] i_group,
    input logic [1:0][POS_W-1:0] i_pos,  // pixel within the output word
    input logic [1:0] i_complete,  // last pixel of the word or the row
    input logic [1:0][GLB_ADDR_W-1:0] i_addr,
    input logic [1:0][GLB_ADDR_W-1:0] i_res_addr,
    input logic [1:0][LANES-1:0] i_zero,
    input logic i_slot,
    input logic i_residual,
    input logic i_last,  // last chain word of the command
    input logic [1:0][ENTRY_W-1:0] i_entry,
    output logic o_valid,
    input logic i_ready,
    output bz_ppu_word_t o_word,
    output logic o_pop,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // STAGING
  // The macros have no write mask, so each (column, group) collects its
  // eight pixels here and leaves as one whole word.
  logic [ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] staging_r[ARRAY_COLS] [MAX_P4];
  logic [ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] current  [         2];
  logic [ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] finished [         2];
  logic                                     chained;

  // The second chain word can close a word whose earlier pixel came with the
  // first chain word in the same cycle.
  assign chained = i_valid[0] && !i_complete[0] && i_group[1] == i_group[0];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      current[c] = staging_r[i_col][i_group[c]];
    end
    if (chained) begin
      current[1][i_pos[0]] = i_entry[0];
    end

    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        if (POS_W'(e) < i_pos[c]) begin
          finished[c][e] = current[c][e];
        end else if (POS_W'(e) == i_pos[c]) begin
          finished[c][e] = i_entry[c];
        end else begin
          finished[c][e] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (i_valid[c]) begin
        staging_r[i_col][i_group[c]][i_pos[c]] <= i_entry[c];
      end
    end
  end

  // WRITE QUEUE
  // Two words can finish in one cycle and one leaves, so the queue takes two
  // pushes. The caller reserves room before it accepts the sums. The depth
  // is a power of two so that the pointers wrap on their own. When the last
  // chain word of a command writes nothing, a done marker is queued in its
  // place, so o_done still follows the command's last write.
  bz_ppu_word_t               queue_r     [QUEUE_DEPTH];
  logic   [  PTR_W-1:0] write_ptr_r;
  logic   [  PTR_W-1:0] read_ptr_r;
  logic   [COUNT_W-1:0] count_r;
  logic   [        1:0] push;
  logic                 marker;
  logic                 first_push;
  bz_ppu_word_t               pushed      [          2];
  logic   [  PTR_W-1:0] second_ptr;
  logic                 queue_valid;
  logic                 queue_pop;
  logic                 slice_ready;

  assign push[0]    = i_valid[0] && i_complete[0];
  assign push[1]    = i_valid[1] && i_complete[1];
  assign marker     = i_last && push == '0;
  assign first_push = push[0] || marker;
  assign queue_pop  = queue_valid && slice_ready;
  assign o_pop      = queue_pop;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      pushed[c].write    = 1'b1;
      pushed[c].last     = i_last;
      pushed[c].slot     = i_slot;
      pushed[c].residual = i_residual;
      pushed[c].zero     = i_zero[c];
      pushed[c].fill     = i_pos[c];
      pushed[c].addr     = i_addr[c];
      pushed[c].res_addr = i_res_addr[c];
      pushed[c].data     = finished[c];
    end
    pushed[0].write = push[0];
    pushed[0].last  = i_last && !push[1];
    second_ptr = write_ptr_r + PTR_W'(first_push);
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(first_push) + PTR_W'(push[1]);
      read_ptr_r  <= read_ptr_r + PTR_W'(queue_pop);
      count_r     <= count_r + COUNT_W'(first_push) + COUNT_W'(push[1]) - COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (first_push) begin
      queue_r[write_ptr_r] <= pushed[0];
    end
    if (push[1]) begin
      queue_r[second_ptr] <= pushed[1];
    end
  end

  assign queue_valid = count_r != '0;

  // OUTPUT SLICE
  // The finishing stage is driven from flops, because the queue read
  // multiplexer and its pointer fanout leave no time for the read port
  // arbitration after it.
  bz_skid #(
      .WIDTH($bits(bz_ppu_word_t))
  ) u_slice (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(queue_valid),
      .o_ready(slice_ready),
      .i_data (queue_r[read_ptr_r]),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_word)
  );

  assign o_count = count_r;

  // ASSERTIONS
  if ((1 << PTR_W) != QUEUE_DEPTH) begin : gen_depth_check
    $error("bz_ppu_pack: QUEUE_DEPTH must be a power of two");
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!clear_n)
      count_r + COUNT_W'(first_push) + COUNT_W'(push[1]) <= COUNT_W'(QUEUE_DEPTH) + COUNT_W'(queue_pop));

  a_marker_is_last :
  assert property (@(posedge clk) disable iff (!clear_n) o_valid && !o_word.write |-> o_word.last);
`endif

endmodule
