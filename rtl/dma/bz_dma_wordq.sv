// GLB word queue on register-file macros whose two oldest words are visible at once.
module bz_dma_wordq
  import bz_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter  int DEPTH   = 10,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    i_valid,   // the reader holds room for every word
    input  glb_word_t               i_data,
    output glb_word_t               o_first,
    output glb_word_t               o_second,
    output logic      [        1:0] o_shown,   // words in o_first and o_second
    input  logic      [        1:0] i_pop,     // words retired from the front, at most o_shown
    output logic      [COUNT_W-1:0] o_count
);

  localparam int MACRO_W = 64;
  localparam int MACRO_WORDS = 64;
  localparam int COLS = GLB_WORD_W / MACRO_W;
  localparam int PTR_W = $clog2(MACRO_WORDS);
  localparam int STORED_W = PTR_W + 1;

  logic      [   PTR_W-1:0] wr_ptr_r;
  logic      [   PTR_W-1:0] rd_ptr_r;
  logic      [STORED_W-1:0] stored_r;  // words in the macros, read not yet issued
  logic                     fetch_r;  // macro read data arrives this cycle
  glb_word_t                shown_r                                                         [2];
  logic                     head_r;
  logic      [         1:0] shown_count_r;
  glb_word_t                rdata;

  logic                     bypass;
  logic                     store;
  logic                     fetch;
  logic      [         2:0] kept;  // shown words left after the pops, with the one arriving
  logic                     tail_slot;
  logic                     bypass_slot;

  // A word skips the macros while they hold nothing older and a shown slot
  // is free for it, so the window refills in the cycle after it empties.
  assign kept   = 3'(shown_count_r) + 3'(fetch_r) - 3'(i_pop);
  assign bypass = i_valid && (stored_r == '0) && (kept < 3'd2);
  assign store  = i_valid && !bypass;
  assign fetch  = (stored_r != '0) && (kept < 3'd2);

  // MACROS
  for (genvar c = 0; c < COLS; c++) begin : gen_col
    bz_ram_rf_64x64 u_ram (
        .clk    (clk),
        .i_wen  (store),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_data[c*MACRO_W+:MACRO_W]),
        .i_wmask('1),
        .i_ren  (fetch),
        .i_raddr(rd_ptr_r),
        .o_rdata(rdata[c*MACRO_W+:MACRO_W])
    );
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      stored_r      <= '0;
      fetch_r       <= 1'b0;
      head_r        <= 1'b0;
      shown_count_r <= '0;
    end else begin
      wr_ptr_r      <= wr_ptr_r + PTR_W'(store);
      rd_ptr_r      <= rd_ptr_r + PTR_W'(fetch);
      stored_r      <= stored_r + STORED_W'(store) - STORED_W'(fetch);
      fetch_r       <= fetch;
      head_r        <= head_r ^ i_pop[0];
      shown_count_r <= 2'(kept) + 2'(bypass);
    end
  end

  // SHOWN WORDS
  // Arrivals land behind the words already shown, the read data first.
  assign tail_slot   = head_r ^ shown_count_r[0];
  assign bypass_slot = tail_slot ^ fetch_r;

  always_ff @(posedge clk) begin
    if (fetch_r) begin
      shown_r[tail_slot] <= rdata;
    end
    if (bypass) begin
      shown_r[bypass_slot] <= i_data;
    end
  end

  assign o_first  = shown_r[head_r];
  assign o_second = shown_r[!head_r];
  assign o_shown  = shown_count_r;
  assign o_count  = COUNT_W'(stored_r) + COUNT_W'(fetch_r) + COUNT_W'(shown_count_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_depth_fits :
  assert property (@(posedge clk) DEPTH <= MACRO_WORDS);

  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) i_pop <= shown_count_r);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> 32'(o_count) < DEPTH);

  a_shown_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shown_count_r <= 2'd2);
`endif

endmodule
