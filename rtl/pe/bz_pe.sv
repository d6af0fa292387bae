// Processing element with four MAC lanes, three scratchpads and a chain adder.
module bz_pe
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int EV_MACS_W = 4,
    localparam int EV_RF_W = 7,
    localparam int EV_ARRAY_W = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [ ROW_IDX_W-1:0] i_row,
    /* verilator lint_off UNUSEDSIGNAL */
    // The column index is part of the array's port map and not needed here.
    input  logic         [ COL_IDX_W-1:0] i_col,
    /* verilator lint_on UNUSEDSIGNAL */
    // pass configuration
    input  logic                          i_cfg_valid,
    output logic                          o_cfg_ready,
    input  bz_pe_cfg_t                    i_cfg,
    // ifmap halves
    input  logic                          i_if_valid,
    output logic                          o_if_ready,
    input  ifmap_half_t                   i_if_data,
    // filter configuration and beats
    input  logic                          i_fcfg_valid,
    output logic                          o_fcfg_ready,
    input  bz_pe_fcfg_t                   i_fcfg,
    input  logic                          i_flt_valid,
    output logic                          o_flt_ready,
    input  filter_beat_t                  i_flt_data,
    // chain
    input  logic                          i_ps_valid,
    output logic                          o_ps_ready,
    input  lane_word_t                    i_ps_data,
    output logic                          o_ps_valid,
    input  logic                          i_ps_ready,
    output lane_word_t                    o_ps_data,
    // control and events
    input  logic                          i_flush,
    output logic                          o_idle,
    output logic         [ EV_MACS_W-1:0] o_ev_macs,
    output logic         [   EV_RF_W-1:0] o_ev_rf_bytes,
    output logic         [EV_ARRAY_W-1:0] o_ev_array_bytes,
    output logic                          o_ev_stall
);

  localparam int SLOTS = 2;
  localparam int SLOT_W = $clog2(IFMAP_SPAD_ENTRIES);
  localparam int COUNT_W = SLOT_W + 1;
  localparam int PASS_ENTRIES_W = IMG_W + CE_W - 1;
  localparam int UCE_W = STRIDE_W + CE_W - 1;
  localparam int CHAIN_W = IMG_W + P4_W - 1;
  localparam int WORD_W = $clog2(WEIGHT_SPAD_WORDS);
  localparam int LOADED_W = WORD_W + 1;
  localparam int BEATS_PER_WORD = GLB_WORD_W / $bits(filter_beat_t);
  localparam int QUEUE_COUNT_W = 2;
  localparam int KEPT_W = 3;
  localparam int CHANNEL_W = 2;

  // PASS QUEUE
  // The queue holds the pass in compute and the next one. The loops read
  // the products that the sequencer put into the configuration.
  bz_pe_cfg_t cfg_r[SLOTS];
  bz_pe_cfg_t cfg_nxt[SLOTS];
  logic [SLOTS-1:0][PASS_ENTRIES_W-1:0] entries;
  logic [QUEUE_COUNT_W-1:0] cfg_count_r;
  logic [QUEUE_COUNT_W-1:0] cfg_count_nxt;
  logic cfg_ready_r;
  logic cfg_push;
  logic pop;
  logic [SLOT_W-1:0] window_last;
  logic [CHAIN_W-1:0] chain_words;
  logic [UCE_W-1:0] u_ce;

  assign cfg_push = i_cfg_valid && cfg_ready_r;
  assign o_cfg_ready = cfg_ready_r;

  always_comb begin
    cfg_nxt = cfg_r;
    cfg_count_nxt = cfg_count_r;

    if (pop) begin
      cfg_nxt[0] = cfg_r[1];
      cfg_count_nxt = cfg_count_nxt - 1'b1;
    end

    if (cfg_push) begin
      cfg_nxt[cfg_count_nxt[0]] = i_cfg;
      cfg_count_nxt = cfg_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      cfg_count_r <= '0;
      cfg_ready_r <= 1'b0;
    end else begin
      cfg_count_r <= cfg_count_nxt;
      cfg_ready_r <= cfg_count_nxt < QUEUE_COUNT_W'(SLOTS);
    end
  end

  always_ff @(posedge clk) begin
    cfg_r <= cfg_nxt;
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      entries[slot] = cfg_r[slot].active ? PASS_ENTRIES_W'(cfg_r[slot].pass.npos_ce) : '0;
    end
  end

  assign window_last = SLOT_W'(cfg_r[0].pass.s_ce - 1'b1);
  assign chain_words = CHAIN_W'(cfg_r[0].pass.f_p4);
  assign u_ce = UCE_W'(cfg_r[0].pass.u_ce);

  // IFMAP SCRATCHPAD
  logic issue;
  logic advance_pixel;
  logic advance_pass;
  logic [SLOT_W-1:0] window_offset;
  logic [ENTRY_W-1:0] entry;
  logic [COUNT_W-1:0] window_count;
  logic [KEPT_W-1:0] kept;
  logic if_busy;

  bz_pe_ifmap u_ifmap (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_flush        (i_flush),
      .i_if_valid     (i_if_valid),
      .o_if_ready     (o_if_ready),
      .i_if_data      (i_if_data),
      .i_pass_count   (cfg_count_r),
      .i_pass_entries (entries),
      .i_pass_pop     (pop),
      .i_advance_pixel(advance_pixel),
      .i_advance_pass (advance_pass),
      .i_u_ce         (u_ce),
      .i_rd_offset    (window_offset),
      .o_rd_entry     (entry),
      .o_window_count (window_count),
      .o_kept         (kept),
      .o_busy         (if_busy)
  );

  // WEIGHT SCRATCHPAD
  logic weight_valid;
  logic weight_active;
  logic [WBLK_WORDS_W-1:0] weight_words;
  logic [LOADED_W-1:0] weight_loaded;
  logic [WORD_W-1:0] weight_word;
  filter_beat_t weight_data;
  logic weight_beat;
  logic weight_busy;
  logic [QUEUE_COUNT_W-1:0] weight_count;

  bz_pe_weight u_weight (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_flush      (i_flush),
      .i_fcfg_valid (i_fcfg_valid),
      .o_fcfg_ready (o_fcfg_ready),
      .i_fcfg       (i_fcfg),
      .i_flt_valid  (i_flt_valid),
      .o_flt_ready  (o_flt_ready),
      .i_flt_data   (i_flt_data),
      .o_head_valid (weight_valid),
      .o_head_active(weight_active),
      .o_head_words (weight_words),
      .o_head_loaded(weight_loaded),
      .i_pop        (pop),
      .i_rd_en      (issue),
      .i_rd_word    (weight_word),
      .o_rd_data    (weight_data),
      .o_beat       (weight_beat),
      .o_busy       (weight_busy),
      .o_count      (weight_count)
  );

  // LOOP CONTROL
  logic first;
  logic last;
  logic [CHANNEL_W-1:0] channel;
  logic weight_upper;
  logic psum_space;
  logic job_space;
  logic job_push;
  logic job_add_own;
  logic job_take_in;
  logic stall;
  logic running;

  bz_pe_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_flush        (i_flush),
      .i_head_row     (i_row == '0),
      .i_cfg_valid    (cfg_count_r != '0),
      .i_cfg          (cfg_r[0]),
      .i_window_last  (window_last),
      .i_chain_words  (chain_words),
      .i_fcfg_valid   (weight_valid),
      .i_weight_loaded(weight_loaded),
      .i_window_count (window_count),
      .i_psum_space   (psum_space),
      .i_job_space    (job_space),
      .o_issue        (issue),
      .o_first        (first),
      .o_last         (last),
      .o_channel      (channel),
      .o_weight_upper (weight_upper),
      .o_window_offset(window_offset),
      .o_weight_word  (weight_word),
      .o_advance_pixel(advance_pixel),
      .o_advance_pass (advance_pass),
      .o_pop          (pop),
      .o_job_push     (job_push),
      .o_job_add_own  (job_add_own),
      .o_job_take_in  (job_take_in),
      .o_stall        (stall),
      .o_running      (running)
  );

  // MAC LANES
  logic depthwise;
  logic stage_valid;
  lane_word_t stage_data;
  logic mac_busy;

  assign depthwise = cfg_r[0].pass.mode == PE_MODE_DW;

  bz_pe_mac u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_flush       (i_flush),
      .i_issue       (issue),
      .i_first       (first),
      .i_last        (last),
      .i_channel     (channel),
      .i_weight_upper(weight_upper),
      .i_depthwise   (depthwise),
      .i_w4          (cfg_r[0].pass.w4),
      .i_entry       (entry),
      .i_weight      (weight_data),
      .o_stage_valid (stage_valid),
      .o_stage_data  (stage_data),
      .o_busy        (mac_busy)
  );

  // CHAIN
  logic stage_read;
  logic input_counted;
  logic chain_idle;

  bz_pe_chain u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_flush        (i_flush),
      .i_book         (issue && first),
      .o_psum_space   (psum_space),
      .i_stage_valid  (stage_valid),
      .i_stage_data   (stage_data),
      .i_job_push     (job_push),
      .i_job_add_own  (job_add_own),
      .i_job_take_in  (job_take_in),
      .i_job_words    (chain_words),
      .o_job_space    (job_space),
      .i_ps_valid     (i_ps_valid),
      .o_ps_ready     (o_ps_ready),
      .i_ps_data      (i_ps_data),
      .o_ps_valid     (o_ps_valid),
      .i_ps_ready     (i_ps_ready),
      .o_ps_data      (o_ps_data),
      .o_stage_read   (stage_read),
      .o_input_counted(input_counted),
      .o_idle         (chain_idle)
  );

  // EVENTS
  // Counts follow the counter definitions of the interface and are
  // registered, so they trail the events by one cycle.
  logic [EV_MACS_W-1:0] ev_macs_nxt;
  logic [EV_RF_W-1:0] ev_rf_nxt;
  logic [EV_ARRAY_W-1:0] ev_array_nxt;
  logic [EV_MACS_W-1:0] ev_macs_r;
  logic [EV_RF_W-1:0] ev_rf_r;
  logic [EV_ARRAY_W-1:0] ev_array_r;
  logic ev_stall_r;
  logic [EV_RF_W-1:0] if_bytes;
  logic if_accept;

  assign if_accept = i_if_valid && o_if_ready;

  always_comb begin
    if (depthwise) begin
      if_bytes = EV_RF_W'(4);
    end else if (cfg_r[0].pass.w4) begin
      if_bytes = EV_RF_W'(2);
    end else begin
      if_bytes = EV_RF_W'(1);
    end

    ev_macs_nxt = '0;
    ev_rf_nxt   = '0;
    if (issue) begin
      ev_macs_nxt = (cfg_r[0].pass.w4 && !depthwise) ? EV_MACS_W'(8) : EV_MACS_W'(4);
      ev_rf_nxt   = if_bytes + EV_RF_W'(LANES);
    end
    ev_rf_nxt = ev_rf_nxt + (weight_beat ? EV_RF_W'(8) : '0) + (EV_RF_W'(kept) << 2) +
        (stage_valid ? EV_RF_W'(16) : '0) + (stage_read ? EV_RF_W'(16) : '0);

    ev_array_nxt = (weight_beat ? EV_ARRAY_W'(8) : '0) + (if_accept ? EV_ARRAY_W'(16) : '0) +
        (input_counted ? EV_ARRAY_W'(16) : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_macs_r  <= '0;
      ev_rf_r    <= '0;
      ev_array_r <= '0;
      ev_stall_r <= 1'b0;
    end else begin
      ev_macs_r  <= ev_macs_nxt;
      ev_rf_r    <= ev_rf_nxt;
      ev_array_r <= ev_array_nxt;
      ev_stall_r <= stall;
    end
  end

  assign o_ev_macs = ev_macs_r;
  assign o_ev_rf_bytes = ev_rf_r;
  assign o_ev_array_bytes = ev_array_r;
  assign o_ev_stall = ev_stall_r;

  assign o_idle = cfg_count_r == '0 && weight_count == '0 && !if_busy && !weight_busy &&
      !mac_busy && chain_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cfg_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_cfg_valid && !cfg_ready_r |=> i_cfg_valid && $stable(
      i_cfg
  ));

  a_cfg_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_ready_r));

  a_cfg_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) cfg_count_r <= QUEUE_COUNT_W'(SLOTS));

  a_pop_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      pop |-> cfg_count_r != '0 && weight_valid);

  // The k-th ifmap and filter configurations describe the same pass.
  a_cfg_pairs_agree :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      cfg_count_r != '0 && weight_valid |-> cfg_r[0].active == weight_active);

  a_ifmap_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      issue |-> COUNT_W'(window_offset) < window_count);

  a_weights_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      issue |-> LOADED_W'(weight_word) < LOADED_W'(weight_words) * LOADED_W'(BEATS_PER_WORD));

  a_window_fits :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      cfg_push && i_cfg.active |->
      i_cfg.pass.s * i_cfg.pass.ce <= 8'(IFMAP_SPAD_ENTRIES) &&
      i_cfg.pass.npos == (i_cfg.pass.f - 1'b1) * IMG_W'(i_cfg.pass.u) + IMG_W'(i_cfg.pass.s));

  // The products come from the sequencer, so they are checked against the
  // fields they are formed from.
  a_products_match :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      cfg_push && (i_cfg.active || i_cfg.through) |->
      32'(i_cfg.pass.f_p4) == 32'(i_cfg.pass.f) * 32'(i_cfg.pass.p4) &&
      (!i_cfg.active || (
      32'(i_cfg.pass.npos_ce) == 32'(i_cfg.pass.npos) * 32'(i_cfg.pass.ce) &&
      32'(i_cfg.pass.u_ce) == 32'(i_cfg.pass.u) * 32'(i_cfg.pass.ce) &&
      32'(i_cfg.pass.s_ce) == 32'(i_cfg.pass.s) * 32'(i_cfg.pass.ce))));

  a_stall_only_running :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      stall |-> cfg_count_r != '0 && cfg_r[0].active && !issue);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_idle |-> !o_ps_valid && !running);
`endif

endmodule
