// Psum scratchpad and registered chain adder of the PE.
module bz_pe_chain
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int CHAIN_W = IMG_W + P4_W - 1  // f * p4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_flush,
    // psum scratchpad
    input  logic                     i_book,
    output logic                     o_psum_space,
    input  logic                     i_stage_valid,
    input  lane_word_t               i_stage_data,
    // chain jobs, one per pass
    input  logic                     i_job_push,
    input  logic                     i_job_add_own,
    input  logic                     i_job_take_in,
    input  logic       [CHAIN_W-1:0] i_job_words,
    output logic                     o_job_space,
    // chain input, from above or from psum-in
    input  logic                     i_ps_valid,
    output logic                     o_ps_ready,
    input  lane_word_t               i_ps_data,
    // chain output
    output logic                     o_ps_valid,
    input  logic                     i_ps_ready,
    output lane_word_t               o_ps_data,
    // status
    output logic                     o_stage_read,
    output logic                     o_input_counted,
    output logic                     o_idle
);

  localparam int STAGE_W = $clog2(PSUM_SPAD_WORDS);
  localparam int STAGE_COUNT_W = STAGE_W + 1;
  localparam logic [STAGE_COUNT_W-1:0] STAGE_FULL = STAGE_COUNT_W'(PSUM_SPAD_WORDS);
  localparam int JOBS = 2;
  localparam int JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int INPUT_DEPTH = 2;

  typedef struct packed {
    logic               add_own;
    logic               take_in;
    logic [CHAIN_W-1:0] words;
  } job_t;

  // JOB QUEUE
  job_t job_r[JOBS];
  job_t job_nxt[JOBS];
  logic [JOB_COUNT_W-1:0] job_count_r;
  logic [JOB_COUNT_W-1:0] job_count_nxt;
  logic job_full_r;
  logic [CHAIN_W-1:0] sent_r;
  logic job_valid;
  logic job_pop;
  job_t job;

  assign job = job_r[0];
  assign job_valid = job_count_r != '0;
  assign o_job_space = !job_full_r;

  always_comb begin
    job_t pushed;

    pushed.add_own = i_job_add_own;
    pushed.take_in = i_job_take_in;
    pushed.words = i_job_words;

    job_nxt = job_r;
    job_count_nxt = job_count_r;
    if (job_pop) begin
      job_nxt[0] = job_r[1];
      job_count_nxt = job_count_nxt - 1'b1;
    end
    if (i_job_push) begin
      job_nxt[job_count_nxt[0]] = pushed;
      job_count_nxt = job_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      for (int i = 0; i < JOBS; i++) begin
        job_r[i] <= '0;
      end
      job_count_r <= '0;
      job_full_r  <= 1'b0;
    end else begin
      job_r       <= job_nxt;
      job_count_r <= job_count_nxt;
      job_full_r  <= job_count_nxt == JOB_COUNT_W'(JOBS);
    end
  end

  // PSUM SCRATCHPAD
  // A group books its word when its first MAC issues, so a finished sum
  // always finds a free word.
  lane_word_t stage_r[PSUM_SPAD_WORDS];
  logic [STAGE_W-1:0] stage_wr_r;
  logic [STAGE_W-1:0] stage_rd_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;
  logic [STAGE_COUNT_W-1:0] booked_r;
  logic stage_pop;

  assign o_psum_space = booked_r != STAGE_FULL;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      stage_wr_r    <= '0;
      stage_rd_r    <= '0;
      stage_count_r <= '0;
      booked_r      <= '0;
    end else begin
      stage_wr_r    <= stage_wr_r + STAGE_W'(i_stage_valid);
      stage_rd_r    <= stage_rd_r + STAGE_W'(stage_pop);
      stage_count_r <= stage_count_r + STAGE_COUNT_W'(i_stage_valid) - STAGE_COUNT_W'(stage_pop);
      booked_r      <= booked_r + STAGE_COUNT_W'(i_book) - STAGE_COUNT_W'(stage_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (i_stage_valid) begin
      stage_r[stage_wr_r] <= i_stage_data;
    end
  end

  // CHAIN INPUT
  // The FIFO shows room while it is held in reset, so its ready is masked
  // until the PE is out of reset and flush.
  logic in_valid;
  logic in_room;
  logic open_r;
  logic in_pop;
  lane_word_t in_data;
  logic [$clog2(INPUT_DEPTH+1)-1:0] in_count;

  bz_fifo #(
      .WIDTH(LANE_WORD_W),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk    (clk),
      .rst_n  (rst_n && !i_flush),
      .i_valid(i_ps_valid && open_r),
      .o_ready(in_room),
      .i_data (i_ps_data),
      .o_valid(in_valid),
      .i_ready(in_pop),
      .o_data (in_data),
      .o_count(in_count)
  );

  always_ff @(posedge clk) begin
    open_r <= rst_n && !i_flush;
  end

  assign o_ps_ready = in_room && open_r;

  // CHAIN ADDER
  logic out_valid_r;
  lane_word_t out_data_r;
  lane_word_t out_data_nxt;
  lane_word_t own;
  lane_word_t above;
  logic send;

  assign send = job_valid && (!out_valid_r || i_ps_ready) &&
      (!job.add_own || stage_count_r != '0) && (!job.take_in || in_valid);
  assign stage_pop = send && job.add_own;
  assign in_pop = send && job.take_in;
  assign job_pop = send && (sent_r + 1'b1 == job.words);

  assign own = job.add_own ? stage_r[stage_rd_r] : '0;
  assign above = job.take_in ? in_data : '0;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_data_nxt[l*PSUM_W+:PSUM_W] = own[l*PSUM_W+:PSUM_W] + above[l*PSUM_W+:PSUM_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      out_valid_r <= 1'b0;
      sent_r      <= '0;
    end else begin
      if (send) begin
        out_valid_r <= 1'b1;
        sent_r      <= job_pop ? '0 : sent_r + 1'b1;
      end else if (i_ps_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_data_r <= out_data_nxt;
    end
  end

  assign o_ps_valid = out_valid_r;
  assign o_ps_data = out_data_r;

  assign o_stage_read = stage_pop;
  assign o_input_counted = in_pop && job.add_own;
  assign o_idle = !job_valid && stage_count_r == '0 && booked_r == '0 &&
      in_count == '0 && !out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ps_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_ps_valid && !o_ps_ready |=> i_ps_valid && $stable(
      i_ps_data
  ));

  a_ps_closed_in_reset :
  assert property (@(posedge clk) !rst_n |=> !o_ps_ready);

  a_ps_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_ps_valid && !i_ps_ready |=> o_ps_valid && $stable(
      o_ps_data
  ));

  a_ps_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({i_ps_ready, o_ps_ready}));

  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) !(i_job_push && job_full_r));

  a_job_has_words :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) i_job_push |-> i_job_words != '0);

  a_stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      !(i_stage_valid && stage_count_r == STAGE_FULL));

  a_booking_bound :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      stage_count_r <= booked_r && booked_r <= STAGE_FULL);

  a_book_with_space :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) i_book |-> o_psum_space);

  a_own_words_of_job :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) job_valid |-> sent_r < job.words);
`endif

endmodule
