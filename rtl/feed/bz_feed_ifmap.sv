// Ifmap stream generator of the feeder.
module bz_feed_ifmap
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int QUEUE_DEPTH = 24
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           i_flush,
    input  logic           i_cmd_valid,
    output logic           o_cmd_ready,
    input  bz_ifmap_cmd_t  i_cmd,
    output logic           o_glb_valid,
    input  logic           i_glb_ready,
    output bz_glb_req_t    o_glb_req,
    input  logic           i_glb_rvalid,
    input  glb_word_t      i_glb_rdata,
    output logic           o_word_valid,
    input  logic           i_word_ready,
    output bz_ifmap_word_t o_word,
    output logic           o_idle
);

  localparam int WORD_W = $bits(bz_ifmap_word_t);
  localparam int META_W = WORD_W - GLB_WORD_W;
  localparam int HEADER_WORDS = 5;
  localparam int HEADER_W = $clog2(HEADER_WORDS);
  localparam logic [HEADER_W-1:0] MARK_SLOT = HEADER_W'(HEADER_WORDS - 1);
  localparam int DIGIT_W = 4;
  localparam int SETUP_STEPS = (GLB_ADDR_W + DIGIT_W - 1) / DIGIT_W;
  localparam int SETUP_W = $clog2(SETUP_STEPS + 1);
  localparam int SPAN_W = SETUP_STEPS * DIGIT_W;
  localparam logic [SETUP_W-1:0] SETUP_DONE = SETUP_W'(SETUP_STEPS);
  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_W = 4;  // bus words of a block, 1..8
  localparam int LEAD_W = 5;
  localparam int PSUM_WORDS_W = LEAD_W + P4_W;

  typedef enum logic [1:0] {
    IF_HEAD,
    IF_DATA,
    IF_DONE
  } if_state_e;

  // COMMAND REGISTER
  // One command is held at a time, from its header until its last item
  // issues and its marker has left the order queue, because the header
  // words take their data from it when they reach the head.
  logic          clear_n;
  logic          cmd_valid;
  logic          cmd_pop;
  bz_ifmap_cmd_t cmd;

  assign clear_n = rst_n && !i_flush;

  bz_slice #(
      .WIDTH($bits(bz_ifmap_cmd_t))
  ) u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_flush(i_flush),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd)
  );

  // PASS SHAPE
  logic      [1:0] weave_log;  // log2 of the channel groups woven by position
  logic      [2:0] weave_mask;
  logic            depthwise;
  logic            fc;
  logic      [1:0] ce_log;
  logic      [2:0] slot_mask;  // positions per fully connected bus word, minus one
  logic      [1:0] empty;
  logic            first_interval;
  logic            group_interval;  // interval of a group after the first
  logic            no_data;
  glb_addr_t       pitch;
  glb_addr_t       group_step;
  glb_addr_t       pair_step;

  always_comb begin
    weave_log = 2'd0;
    if (!cmd.interleaved && cmd.pass.mode == PE_MODE_CONV) begin
      unique case (cmd.pass.ce)
        CE_W'(2): weave_log = 2'd1;
        CE_W'(4): weave_log = 2'd2;
        CE_W'(8): weave_log = 2'd3;
        default:  weave_log = 2'd0;
      endcase
    end
  end

  always_comb begin
    unique case (cmd.pass.ce)
      CE_W'(2): ce_log = 2'd1;
      CE_W'(4): ce_log = 2'd2;
      CE_W'(8): ce_log = 2'd3;
      default:  ce_log = 2'd0;
    endcase
  end

  assign weave_mask = 3'((1 << weave_log) - 1);
  assign depthwise = cmd.pass.mode == PE_MODE_DW;
  assign fc = cmd.interleaved;
  assign slot_mask = 3'(7) >> ce_log;
  assign empty[0] = cmd.h_hi[0] < cmd.h_lo[0];
  assign empty[1] = cmd.h_hi[1] < cmd.h_lo[1];
  assign first_interval = !depthwise && empty[0];
  assign group_interval = depthwise || first_interval;
  assign no_data = (!fc && !depthwise && &empty) || cmd.words == '0 || cmd.g_hi < cmd.g_lo;
  assign pitch = GLB_ADDR_W'(cmd.pitch);
  assign group_step = GLB_ADDR_W'(cmd.group_pitch);
  assign pair_step = group_step << weave_log;

  // INTERVAL OFFSETS
  // (h_lo - h_first) * pitch is needed once per pass, so it is built from
  // shifted adds, one digit per cycle, while the header words go out. The
  // products are taken modulo the buffer size like every address.
  logic      [SETUP_W-1:0]              setup_r;
  glb_addr_t                            start_off_r[2];
  logic      [        1:0][ SPAN_W-1:0] span;
  logic      [        1:0][ SPAN_W-1:0] span_left;
  logic      [        1:0][DIGIT_W-1:0] digit;
  glb_addr_t                            digit_sum  [2];
  logic                                 setup_step;

  assign setup_step = cmd_valid && setup_r != SETUP_DONE;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      span[n]      = SPAN_W'(GLB_ADDR_W'(cmd.h_lo[n]) - GLB_ADDR_W'(cmd.h_first));
      span_left[n] = span[n] << (DIGIT_W * int'(setup_r));
      digit[n]     = span_left[n][SPAN_W-1-:DIGIT_W];
      digit_sum[n] = start_off_r[n] << DIGIT_W;
      for (int b = 0; b < DIGIT_W; b++) begin
        if (digit[n][b]) begin
          digit_sum[n] += pitch << b;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n || cmd_pop) begin
      setup_r        <= '0;
      start_off_r[0] <= '0;
      start_off_r[1] <= '0;
    end else if (setup_step) begin
      setup_r        <= setup_r + 1'b1;
      start_off_r[0] <= digit_sum[0];
      start_off_r[1] <= digit_sum[1];
    end
  end

  // BLOCK ORDER
  // A woven pass sends the ce bus words that one stored word of each group
  // covers back to back to each row, so every stored word is read once. A
  // PE then takes a whole block before the PE below it in the column gets
  // any of it, and runs up to S + 7 - 16 / ce pixels ahead. Block order is
  // used only when those pixels fit the 16 psum words, because otherwise
  // the column can deadlock. Other woven passes read each stored word ce
  // times in word order.
  logic                    block_mode_r;
  logic [       IMG_W-1:0] blocks_r;  // blocks per row, ceil(words / ce)
  logic [     COUNT_W-1:0] last_count_r;  // bus words of the last block
  logic [      LEAD_W-1:0] lead;
  logic [PSUM_WORDS_W-1:0] lead_words;
  logic [       IMG_W-1:0] words_rest;

  always_comb begin
    unique case (weave_log)
      2'd1: lead = LEAD_W'(cmd.pass.s) - LEAD_W'(1);
      2'd2: lead = LEAD_W'(cmd.pass.s) + LEAD_W'(3);
      2'd3: lead = LEAD_W'(cmd.pass.s) + LEAD_W'(5);
      default: lead = '0;
    endcase
    lead_words = '0;
    for (int b = 0; b < P4_W; b++) begin
      if (cmd.pass.p4[b]) begin
        lead_words += PSUM_WORDS_W'(lead) << b;
      end
    end
  end

  assign words_rest = cmd.words & IMG_W'(weave_mask);

  always_ff @(posedge clk) begin
    if (!clear_n || cmd_pop) begin
      block_mode_r <= 1'b0;
      blocks_r     <= '0;
      last_count_r <= '0;
    end else if (setup_step) begin
      block_mode_r <= weave_log != '0 && lead_words <= PSUM_WORDS_W'(PSUM_SPAD_WORDS);
      blocks_r     <= (cmd.words + IMG_W'(weave_mask)) >> weave_log;
      last_count_r <= (words_rest == '0) ? COUNT_W'(1) << weave_log : COUNT_W'(words_rest);
    end
  end

  // FULLY CONNECTED START
  // Pair g takes entries g ce onwards of every position, which start in
  // stored word (g ce) / 8 at entry (g ce) mod 8.
  logic      [GROUP_W+2:0] first_entry;
  glb_addr_t               fc_base_r;
  logic      [        2:0] fc_lane_r;

  assign first_entry = (GROUP_W + 3)'(cmd.g_lo) << ce_log;

  always_ff @(posedge clk) begin
    if (!clear_n || cmd_pop) begin
      fc_base_r <= '0;
      fc_lane_r <= '0;
    end else if (setup_step) begin
      fc_base_r <= cmd.base + GLB_ADDR_W'(first_entry >> 3);
      fc_lane_r <= first_entry[2:0];
    end
  end

  // SEQUENCE STATE
  if_state_e                state_r;
  logic      [HEADER_W-1:0] header_r;
  logic      [   IMG_W-1:0] word_r;  // bus word k
  logic      [   IMG_W-1:0] stored_r;  // stored word of k
  logic      [ GROUP_W-1:0] pair_r;
  glb_addr_t                pair_base_r;
  logic                     interval_r;
  logic      [   IMG_W-1:0] row_r;  // padded row h
  glb_addr_t                row_off_r;
  logic      [         2:0] sub_r;  // woven group of the current read
  glb_addr_t                sub_off_r;
  glb_addr_t                addr_r;
  logic      [         2:0] lane_r;  // first entry of the pair in its stored word
  logic      [   IMG_W-1:0] word_pos_r;  // first position of bus word k
  glb_addr_t                word_off_r;

  // Position after the current data item, whether or not it issues.
  logic                     last_item;
  logic      [   IMG_W-1:0] word_adv;
  logic      [   IMG_W-1:0] stored_adv;
  logic      [ GROUP_W-1:0] pair_adv;
  glb_addr_t                pair_base_adv;
  logic                     interval_adv;
  logic      [   IMG_W-1:0] row_adv;
  glb_addr_t                row_off_adv;
  logic      [         2:0] sub_adv;
  glb_addr_t                sub_off_adv;
  logic      [         2:0] lane_adv;
  logic      [   IMG_W-1:0] word_pos_adv;
  glb_addr_t                word_off_adv;
  logic      [         3:0] lane_sum;
  logic                     last_slot;
  logic                     fc_hold;
  glb_addr_t                addr_adv;
  glb_addr_t                addr_start;

  logic      [CREDIT_W-1:0] free;
  logic      [CREDIT_W-1:0] take;
  logic      [ COUNT_W-1:0] block_count;
  logic                     room;
  logic                     block_item;
  logic                     commit;
  logic                     hold;
  logic                     credit;
  logic                     item_valid;
  logic                     issue;
  logic                     in_data;
  logic                     is_read;
  logic                     woven_read;
  logic                     more_groups;
  logic                     last_row;
  logic                     last_pair;
  logic                     last_word;
  logic                     header_ok;
  logic                     mark_issue;
  logic                     pass_end;
  logic                     mark_out_r;  // the marker has left the order queue
  logic                     data_issue;

  assign in_data = row_r >= cmd.h_data_lo && row_r <= cmd.h_data_hi;
  assign is_read = fc || (in_data && stored_r < cmd.pitch);
  assign woven_read = weave_log != '0 && is_read;
  assign block_item = state_r == IF_DATA && block_mode_r;
  assign more_groups = (block_item || woven_read) && sub_r != weave_mask;
  assign commit = block_item && sub_r == weave_mask;
  assign last_slot = sub_r == slot_mask || row_r == cmd.pass.npos - 1'b1;
  assign fc_hold = fc && state_r == IF_DATA && !last_slot;
  assign hold = fc_hold || (!block_mode_r && state_r == IF_DATA && woven_read && more_groups);
  assign last_row = row_r == cmd.h_hi[depthwise?!last_pair : interval_r];
  assign last_pair = pair_r == cmd.g_hi;
  assign last_word = word_r == (block_mode_r ? blocks_r : cmd.words) - 1'b1;
  assign header_ok = header_r != MARK_SLOT || setup_r == SETUP_DONE;
  assign block_count = last_word ? last_count_r : COUNT_W'(1) << weave_log;

  // Read c of a block reserves the queue entry of bus word c, and a row with
  // fewer bus words than groups reserves only those.
  always_comb begin
    if (block_item) begin
      take = CREDIT_W'(COUNT_W'(sub_r) < block_count);
    end else begin
      take = CREDIT_W'(!hold);
    end
  end

  assign credit = take <= free && room;
  assign item_valid = cmd_valid && credit &&
      (state_r == IF_DATA || (state_r == IF_HEAD && header_ok));
  assign issue = (state_r == IF_DATA && is_read) ? item_valid && i_glb_ready : item_valid;
  assign mark_issue = issue && state_r == IF_HEAD && header_r == MARK_SLOT;
  assign data_issue = issue && state_r == IF_DATA;

  assign lane_sum = 4'(lane_r) + 4'(cmd.pass.ce);

  always_comb begin
    word_adv      = word_r;
    stored_adv    = stored_r;
    pair_adv      = pair_r;
    pair_base_adv = pair_base_r;
    interval_adv  = interval_r;
    row_adv       = row_r;
    row_off_adv   = row_off_r;
    sub_adv       = '0;
    sub_off_adv   = '0;
    lane_adv      = lane_r;
    word_pos_adv  = word_pos_r;
    word_off_adv  = word_off_r;
    last_item     = 1'b0;

    if (fc) begin
      // position slot, then pair, then bus word
      if (!last_slot) begin
        sub_adv     = sub_r + 1'b1;
        row_adv     = row_r + 1'b1;
        row_off_adv = row_off_r + pitch;
      end else if (!last_pair) begin
        pair_adv      = pair_r + 1'b1;
        pair_base_adv = pair_base_r + GLB_ADDR_W'(lane_sum[3]);
        lane_adv      = lane_sum[2:0];
        row_adv       = word_pos_r;
        row_off_adv   = word_off_r;
      end else begin
        pair_adv      = cmd.g_lo;
        pair_base_adv = fc_base_r;
        lane_adv      = fc_lane_r;
        word_adv      = word_r + 1'b1;
        word_pos_adv  = word_pos_r + IMG_W'(slot_mask) + 1'b1;
        word_off_adv  = word_off_r + (pitch << (2'd3 - ce_log));
        row_adv       = word_pos_adv;
        row_off_adv   = word_off_adv;
        last_item     = last_word;
      end
    end else if (more_groups) begin
      sub_adv     = sub_r + 1'b1;
      sub_off_adv = sub_off_r + group_step;
    end else if (!last_row) begin
      row_adv     = row_r + 1'b1;
      row_off_adv = row_off_r + pitch;
    end else if (!depthwise && !interval_r && !empty[1]) begin
      interval_adv = 1'b1;
      row_adv      = cmd.h_lo[1];
      row_off_adv  = start_off_r[1];
    end else if (!last_pair) begin
      interval_adv  = group_interval;
      row_adv       = cmd.h_lo[group_interval];
      row_off_adv   = start_off_r[group_interval];
      pair_adv      = pair_r + 1'b1;
      pair_base_adv = pair_base_r + pair_step;
    end else begin
      interval_adv = first_interval;
      row_adv = cmd.h_lo[first_interval];
      row_off_adv = start_off_r[first_interval];
      pair_adv = cmd.g_lo;
      pair_base_adv = cmd.base;
      word_adv = word_r + 1'b1;
      stored_adv    = block_mode_r ? word_r + 1'b1 :
          stored_r + IMG_W'((3'(word_r) & weave_mask) == weave_mask);
      last_item = last_word;
    end
  end

  assign addr_adv = fc ? pair_base_adv + row_off_adv :
      pair_base_adv + sub_off_adv + row_off_adv + GLB_ADDR_W'(stored_adv);
  assign addr_start = fc ? fc_base_r : cmd.base + start_off_r[first_interval];
  assign pass_end = (mark_issue && no_data) || (data_issue && last_item);
  assign cmd_pop = (pass_end || state_r == IF_DONE) && mark_out_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      state_r     <= IF_HEAD;
      header_r    <= '0;
      word_r      <= '0;
      stored_r    <= '0;
      pair_r      <= '0;
      pair_base_r <= '0;
      interval_r  <= 1'b0;
      row_r       <= '0;
      row_off_r   <= '0;
      sub_r       <= '0;
      sub_off_r   <= '0;
      addr_r      <= '0;
      lane_r      <= '0;
      word_pos_r  <= '0;
      word_off_r  <= '0;
    end else if (mark_issue) begin
      state_r     <= no_data ? IF_DONE : IF_DATA;
      header_r    <= '0;
      word_r      <= '0;
      stored_r    <= '0;
      pair_r      <= cmd.g_lo;
      pair_base_r <= fc ? fc_base_r : cmd.base;
      interval_r  <= first_interval;
      row_r       <= fc ? '0 : cmd.h_lo[first_interval];
      row_off_r   <= fc ? '0 : start_off_r[first_interval];
      sub_r       <= '0;
      sub_off_r   <= '0;
      addr_r      <= addr_start;
      lane_r      <= fc_lane_r;
      word_pos_r  <= '0;
      word_off_r  <= '0;
    end else if (issue && state_r == IF_HEAD) begin
      header_r <= header_r + 1'b1;
    end else if (state_r == IF_DONE && mark_out_r) begin
      state_r <= IF_HEAD;
    end else if (data_issue) begin
      state_r     <= !last_item ? IF_DATA : mark_out_r ? IF_HEAD : IF_DONE;
      word_r      <= word_adv;
      stored_r    <= stored_adv;
      pair_r      <= pair_adv;
      pair_base_r <= pair_base_adv;
      interval_r  <= interval_adv;
      row_r       <= row_adv;
      row_off_r   <= row_off_adv;
      sub_r       <= sub_adv;
      sub_off_r   <= sub_off_adv;
      addr_r      <= addr_adv;
      lane_r      <= lane_adv;
      word_pos_r  <= word_pos_adv;
      word_off_r  <= word_off_adv;
    end
  end

  // ITEM
  bz_ifmap_word_t item;
  logic           unused_item_data;

  always_comb begin
    item = '0;
    if (state_r == IF_HEAD) begin
      if (header_r == MARK_SLOT) begin
        item.kind = NOC_MARK;
        item.cfg  = CFG_PASS;
      end else begin
        item.kind = NOC_CFG;
        item.cfg  = noc_cfg_e'(header_r[1:0]);
      end
    end else begin
      item.kind    = NOC_DATA;
      item.row_tag = pair_r;
      item.col_grp = depthwise ? pair_r : '0;
      item.col_row = fc ? '0 : row_r;
    end
  end

  assign unused_item_data = ^item.data;

  assign o_glb_valid      = item_valid && state_r == IF_DATA && is_read;
  assign o_glb_req.we     = 1'b0;
  assign o_glb_req.addr   = addr_r;
  assign o_glb_req.wdata  = '0;

  // RETURN PATH
  logic           [WORD_W-1:0] out_word;
  logic                        pipe_empty;
  logic                        data_read;
  logic                        push_word;
  logic                        head_pop;
  logic           [META_W-1:0] head_meta;
  bz_ifmap_word_t              head_item;
  glb_word_t                   head_data;
  logic                        unused_head_tags;

  // The header words go through the order queue behind the last items of
  // the previous pass, and take their data from the command register when
  // they leave it.
  assign head_item = bz_ifmap_word_t'({head_meta, GLB_WORD_W'(0)});
  assign unused_head_tags = ^{head_item.row_tag, head_item.col_grp, head_item.col_row, head_item.data};

  always_comb begin
    head_data = '0;
    if (head_item.kind == NOC_CFG) begin
      unique case (head_item.cfg)
        CFG_PASS: head_data = GLB_WORD_W'(cmd.pass);
        CFG_ROWS: head_data = GLB_WORD_W'(cmd.rows_cfg);
        CFG_COLS_LO: head_data = cmd.cols_lo;
        default: head_data = cmd.cols_hi;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n || cmd_pop) begin
      mark_out_r <= 1'b0;
    end else if (head_pop && head_item.kind == NOC_MARK) begin
      mark_out_r <= 1'b1;
    end
  end

  assign data_read = state_r == IF_DATA && is_read;
  assign push_word = fc ? data_read && last_slot :
      !block_mode_r && data_read && woven_read && !more_groups;

  bz_feed_pipe #(
      .META_W(META_W),
      .DEPTH (QUEUE_DEPTH)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .i_flush(i_flush),
      .o_free(free),
      .o_room(room),
      .i_issue(issue),
      .i_take(take),
      .i_read(data_read),
      .i_hold(hold),
      .i_weave(push_word),
      .i_block(block_item),
      .i_commit(commit),
      .i_count(block_count),
      .i_fc(fc),
      .i_weave_log(fc ? ce_log : weave_log),
      .i_group(sub_r),
      .i_offset(fc ? lane_r : 3'((3'(word_r) & weave_mask) << (2'd3 - weave_log))),
      .i_meta(item[WORD_W-1:GLB_WORD_W]),
      .i_imm(head_data),
      .i_rvalid(i_glb_rvalid),
      .i_rdata(i_glb_rdata),
      .o_valid(o_word_valid),
      .i_ready(i_word_ready),
      .o_word(out_word),
      .o_empty(pipe_empty),
      .o_head_pop(head_pop),
      .o_head_meta(head_meta)
  );

  assign o_word = bz_ifmap_word_t'(out_word);
  assign o_idle = !cmd_valid && pipe_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_supported_ce :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_valid && !depthwise |-> cmd.pass.ce inside {1, 2, 4, 8});

  a_fc_words :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_valid && fc |-> !depthwise && cmd.pass.npos != '0 &&
      32'(cmd.words) == (32'(cmd.pass.npos) * 32'(cmd.pass.ce) + 7) / 8);

  a_fc_pair_in_word :
  assert property (@(posedge clk) disable iff (!clear_n)
      state_r == IF_DATA && fc |-> (32'(lane_r) & (32'(cmd.pass.ce) - 1)) == 0);

  a_depthwise_single_group :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_valid && depthwise |-> cmd.pass.ce == CE_W'(1));

  a_glb_valid_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && !i_glb_ready |=> o_glb_valid && $stable(
      o_glb_req
  ));

  a_word_valid_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));

  a_woven_reads_follow :
  assert property (@(posedge clk) disable iff (!clear_n)
      sub_r != '0 |-> state_r == IF_DATA && (block_mode_r || woven_read || fc));

  a_block_only_woven :
  assert property (@(posedge clk) disable iff (!clear_n) block_mode_r |-> weave_log != '0);

  a_read_only :
  assert property (@(posedge clk) disable iff (!clear_n) o_glb_valid |-> !o_glb_req.we);
`endif

endmodule
