// Loop counters of the PE that issue one MAC cycle per clock.
module bz_pe_ctrl
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int SLOT_W = $clog2(IFMAP_SPAD_ENTRIES),
    localparam int COUNT_W = SLOT_W + 1,
    localparam int WEIGHT_SLOT_W = $clog2(WEIGHT_SPAD_BYTES / LANES),  // 32-bit weight slots
    localparam int WORD_W = WEIGHT_SLOT_W - 1,
    localparam int LOADED_W = WORD_W + 1,
    localparam int CHAIN_W = IMG_W + P4_W - 1,  // f * p4
    localparam int CHANNEL_W = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_flush,
    input  logic                       i_head_row,
    // pass at the head of both queues
    input  logic                       i_cfg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tail flag concerns the array, not the loops.
    input  bz_pe_cfg_t                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [   SLOT_W-1:0] i_window_last,    // S * ce - 1
    input  logic       [  CHAIN_W-1:0] i_chain_words,
    input  logic                       i_fcfg_valid,
    input  logic       [ LOADED_W-1:0] i_weight_loaded,
    // resources
    input  logic       [  COUNT_W-1:0] i_window_count,
    input  logic                       i_psum_space,
    input  logic                       i_job_space,
    // issue
    output logic                       o_issue,
    output logic                       o_first,
    output logic                       o_last,
    output logic       [CHANNEL_W-1:0] o_channel,
    output logic                       o_weight_upper,
    output logic       [   SLOT_W-1:0] o_window_offset,
    output logic       [   WORD_W-1:0] o_weight_word,
    // pass progress
    output logic                       o_advance_pixel,
    output logic                       o_advance_pass,
    output logic                       o_pop,
    output logic                       o_job_push,
    output logic                       o_job_add_own,
    output logic                       o_job_take_in,
    output logic                       o_stall,
    output logic                       o_running
);

  logic running_r;
  logic [CHANNEL_W-1:0] channel_r;
  logic [SLOT_W-1:0] offset_r;
  logic [P4_W-1:0] group_r;
  logic [IMG_W-1:0] pixel_r;
  logic [WEIGHT_SLOT_W-1:0] weight_slot_r;

  logic pass_ready;
  logic active;
  logic through;
  logic [CHANNEL_W-1:0] channel_last;
  logic channel_end;
  logic offset_end;
  logic group_end;
  logic pixel_end;
  logic pass_end;
  logic window_ok;
  logic weight_ok;
  logic psum_ok;
  logic job_ok;
  logic issue;
  logic skip;

  // ISSUE CONDITIONS
  assign pass_ready = i_cfg_valid && i_fcfg_valid;
  assign active = i_cfg.active;
  assign through = i_cfg.through && !active;

  always_comb begin
    if (i_cfg.pass.mode == PE_MODE_DW) begin
      channel_last = CHANNEL_W'(0);
    end else if (i_cfg.pass.w4) begin
      channel_last = CHANNEL_W'(1);
    end else begin
      channel_last = CHANNEL_W'(3);
    end
  end

  assign o_first = offset_r == '0 && channel_r == '0;
  assign window_ok = COUNT_W'(offset_r) < i_window_count;
  assign weight_ok = LOADED_W'(weight_slot_r[WEIGHT_SLOT_W-1:1]) < i_weight_loaded;
  assign psum_ok = !o_first || i_psum_space;
  assign job_ok = running_r || i_job_space;
  assign issue = pass_ready && active && window_ok && weight_ok && psum_ok && job_ok;

  // A pass without MACs leaves the queues at once. A through pass first
  // books its forwarded words with the chain.
  assign skip = pass_ready && !active && (!through || i_job_space);

  // LOOP COUNTERS
  assign channel_end = channel_r == channel_last;
  assign offset_end = offset_r == i_window_last;
  assign group_end = group_r == i_cfg.pass.p4 - 1'b1;
  assign pixel_end = channel_end && offset_end && group_end;
  assign pass_end = pixel_end && pixel_r == i_cfg.pass.f - 1'b1;
  assign o_last = channel_end && offset_end;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      running_r <= 1'b0;
      channel_r <= '0;
      offset_r <= '0;
      group_r <= '0;
      pixel_r <= '0;
      weight_slot_r <= '0;
    end else if (issue) begin
      running_r <= !pass_end;
      channel_r <= channel_end ? '0 : channel_r + 1'b1;
      weight_slot_r <= pixel_end ? '0 : weight_slot_r + 1'b1;

      if (channel_end) begin
        offset_r <= offset_end ? '0 : offset_r + 1'b1;
      end

      if (o_last) begin
        group_r <= group_end ? '0 : group_r + 1'b1;
      end

      if (pixel_end) begin
        pixel_r <= pass_end ? '0 : pixel_r + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign o_issue = issue;
  assign o_channel = channel_r;
  assign o_weight_upper = weight_slot_r[0];
  assign o_window_offset = offset_r;
  assign o_weight_word = weight_slot_r[WEIGHT_SLOT_W-1:1];

  assign o_advance_pixel = issue && pixel_end && !pass_end;
  assign o_advance_pass = issue && pass_end;
  assign o_pop = o_advance_pass || skip;

  assign o_job_push = (issue && !running_r) || (skip && through);
  assign o_job_add_own = active;
  assign o_job_take_in = through || !(i_head_row && i_cfg.pass.head_zero);

  assign o_stall = pass_ready && active && !issue && (!window_ok || !psum_ok || !job_ok);
  assign o_running = running_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every pass sends exactly f * p4 chain words.
  logic [CHAIN_W-1:0] words_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      words_r <= '0;
    end else if (issue && o_last) begin
      words_r <= pass_end ? '0 : words_r + 1'b1;
    end
  end

  a_chain_count :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_advance_pass |-> words_r + 1'b1 == i_chain_words);

  a_chain_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      running_r |-> words_r < i_chain_words);

  a_pass_legal :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      pass_ready && active |->
      i_cfg.pass.p4 != '0 && i_cfg.pass.f != '0 &&
      (i_cfg.pass.mode != PE_MODE_DW || (i_cfg.pass.p4 == P4_W'(1) && !i_cfg.pass.w4)));

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_cfg_valid |-> !(i_cfg.active && i_cfg.through));

  a_no_issue_with_skip :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) !(issue && skip));

  a_running_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      running_r |-> pass_ready && active);
`endif

endmodule
