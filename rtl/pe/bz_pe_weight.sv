// Weight scratchpad of the PE with its filter configuration queue and loader.
module bz_pe_weight
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int ADDR_W = $clog2(WEIGHT_SPAD_WORDS),
    localparam int LOADED_W = ADDR_W + 1,
    localparam int QUEUE_COUNT_W = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             i_flush,
    // filter configuration
    input  logic                             i_fcfg_valid,
    output logic                             o_fcfg_ready,
    input  bz_pe_fcfg_t                      i_fcfg,
    // filter beats
    input  logic                             i_flt_valid,
    output logic                             o_flt_ready,
    input  filter_beat_t                     i_flt_data,
    // pass in compute
    output logic                             o_head_valid,
    output logic                             o_head_active,
    output logic         [ WBLK_WORDS_W-1:0] o_head_words,
    output logic         [     LOADED_W-1:0] o_head_loaded,
    input  logic                             i_pop,
    // compute reads
    input  logic                             i_rd_en,
    input  logic         [       ADDR_W-1:0] i_rd_word,
    output filter_beat_t                     o_rd_data,
    // status
    output logic                             o_beat,
    output logic                             o_busy,
    output logic         [QUEUE_COUNT_W-1:0] o_count
);

  localparam int SLOTS = 2;
  localparam int BEATS_PER_WORD = GLB_WORD_W / $bits(filter_beat_t);
  localparam int HALF_WORDS = WEIGHT_HALF_BYTES / GLB_WORD_BYTES;  // 8
  localparam logic [LOADED_W-1:0] ALL_LOADED = LOADED_W'(WEIGHT_SPAD_WORDS);

  typedef struct packed {
    logic                    active;
    logic [WBLK_WORDS_W-1:0] words;
    logic                    whole;   // uses both halves
    logic                    upper;   // upper half of a small block
  } block_t;

  block_t slot_r[SLOTS];
  block_t slot_nxt[SLOTS];
  block_t pushed;
  logic [QUEUE_COUNT_W-1:0] count_r;
  logic [QUEUE_COUNT_W-1:0] count_nxt;
  logic upper_next_r;
  logic upper_next_nxt;
  logic fcfg_ready_r;
  logic push;

  logic [QUEUE_COUNT_W-1:0] taken_r;
  logic [QUEUE_COUNT_W-1:0] taken_nxt;
  logic busy_r;
  logic busy_nxt;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr_nxt;
  logic [LOADED_W-1:0] loaded_r;
  logic [LOADED_W-1:0] loaded_nxt;
  logic [LOADED_W-1:0] total_r;
  logic [LOADED_W-1:0] total_nxt;
  logic flt_ready_r;
  logic flt_ready_nxt;
  logic beat;
  logic finish;
  logic take;
  logic take_clear;
  logic pop_taken;
  block_t take_block;
  logic [ADDR_W-1:0] rd_addr;

  // CONFIGURATION QUEUE
  // Small blocks alternate between the halves. A block of more than 256
  // bytes takes the whole scratchpad.
  assign push = i_fcfg_valid && fcfg_ready_r;
  assign o_fcfg_ready = fcfg_ready_r;

  always_comb begin
    pushed.active  = i_fcfg.active;
    pushed.words   = i_fcfg.words;
    pushed.whole   = i_fcfg.words > WBLK_WORDS_W'(HALF_WORDS);
    pushed.upper   = upper_next_r && !pushed.whole;

    upper_next_nxt = upper_next_r;
    if (push && i_fcfg.active && !pushed.whole) begin
      upper_next_nxt = !upper_next_r;
    end

    slot_nxt  = slot_r;
    count_nxt = count_r;
    if (i_pop) begin
      slot_nxt[0] = slot_r[1];
      count_nxt   = count_nxt - 1'b1;
    end
    if (push) begin
      slot_nxt[count_nxt[0]] = pushed;
      count_nxt = count_nxt + 1'b1;
    end
  end

  // LOADER
  // A block starts to load once the pass in compute no longer needs any
  // word it overlaps. Two small blocks in the queue always sit in opposite
  // halves, so only a whole-scratchpad block has to wait.
  assign take_block = slot_r[taken_r[0]];
  assign take_clear = (taken_r == '0) || !slot_r[0].active ||
      (!slot_r[0].whole && !take_block.whole);
  assign beat = i_flt_valid && flt_ready_r;
  assign finish = beat && (loaded_r + 1'b1 == total_r);
  assign take = (!busy_r || finish) && (taken_r < count_r) && take_clear;
  assign pop_taken = i_pop && (taken_r != '0 || take);

  always_comb begin
    busy_nxt = busy_r;
    wr_addr_nxt = wr_addr_r;
    loaded_nxt = loaded_r;
    total_nxt = total_r;

    if (beat) begin
      wr_addr_nxt = wr_addr_r + 1'b1;
      loaded_nxt  = loaded_r + 1'b1;
    end

    if (finish) begin
      busy_nxt = 1'b0;
    end

    if (take) begin
      busy_nxt = take_block.active;
      wr_addr_nxt = {take_block.upper, {(ADDR_W - 1) {1'b0}}};
      loaded_nxt = '0;
      total_nxt = LOADED_W'(take_block.words) * LOADED_W'(BEATS_PER_WORD);
    end

    taken_nxt = taken_r + QUEUE_COUNT_W'(take) - QUEUE_COUNT_W'(pop_taken);
    flt_ready_nxt = busy_nxt && !i_flush;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_r[i] <= '0;
      end
      count_r      <= '0;
      upper_next_r <= 1'b0;
      fcfg_ready_r <= 1'b0;
      taken_r      <= '0;
      busy_r       <= 1'b0;
      wr_addr_r    <= '0;
      loaded_r     <= '0;
      total_r      <= '0;
      flt_ready_r  <= 1'b0;
    end else begin
      slot_r       <= slot_nxt;
      count_r      <= count_nxt;
      upper_next_r <= upper_next_nxt;
      fcfg_ready_r <= count_nxt < QUEUE_COUNT_W'(SLOTS);
      taken_r      <= taken_nxt;
      busy_r       <= busy_nxt;
      wr_addr_r    <= wr_addr_nxt;
      loaded_r     <= loaded_nxt;
      total_r      <= total_nxt;
      flt_ready_r  <= flt_ready_nxt;
    end
  end

  assign o_flt_ready = flt_ready_r;

  // PASS IN COMPUTE
  // The head block is complete once the loader has moved past it.
  always_comb begin
    if (taken_r == '0) begin
      o_head_loaded = '0;
    end else if (busy_r && taken_r == QUEUE_COUNT_W'(1)) begin
      o_head_loaded = loaded_r;
    end else begin
      o_head_loaded = ALL_LOADED;
    end
  end

  assign o_head_valid = count_r != '0;
  assign o_head_active = slot_r[0].active;
  assign o_head_words = slot_r[0].words;
  assign rd_addr = {slot_r[0].upper, {(ADDR_W - 1) {1'b0}}} + i_rd_word;

  // SCRATCHPAD
  bz_ram_rf_64x64 u_ram (
      .clk    (clk),
      .i_wen  (beat),
      .i_waddr(wr_addr_r),
      .i_wdata(i_flt_data),
      .i_wmask('1),
      .i_ren  (i_rd_en),
      .i_raddr(rd_addr),
      .o_rdata(o_rd_data)
  );

  assign o_beat  = beat;
  assign o_busy  = busy_r;
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fcfg_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_fcfg_valid && !fcfg_ready_r |=> i_fcfg_valid && $stable(
      i_fcfg
  ));

  a_flt_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_flt_valid && !flt_ready_r |=> i_flt_valid && $stable(
      i_flt_data
  ));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fcfg_ready_r, flt_ready_r}));

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) count_r <= QUEUE_COUNT_W'(SLOTS));

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) i_pop |-> count_r != '0);

  a_block_words_legal :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      push && i_fcfg.active |-> i_fcfg.words != '0 && i_fcfg.words <= 5'(2 * HALF_WORDS));

  a_no_read_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      !(i_rd_en && beat && rd_addr == wr_addr_r));

  a_read_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_rd_en |-> o_head_valid && o_head_active && LOADED_W'(i_rd_word) < o_head_loaded);

  a_small_blocks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      count_r == QUEUE_COUNT_W'(SLOTS) && slot_r[0].active && slot_r[1].active && !slot_r[0].whole &&
      !slot_r[1].whole |-> slot_r[0].upper != slot_r[1].upper);

  a_pop_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_pop && taken_r == '0 |-> !slot_r[0].active);
`endif

endmodule
