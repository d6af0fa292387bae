// Post-processing unit that requantizes the final sums, writes INT8 output rows and pools tiles.
module bz_ppu
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int PPU_LANES = MAX_PPU_LANES,
    parameter int ARRAY_COLS = MAX_COLS,
    localparam int COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           i_cmd_valid,
    output logic                           o_cmd_ready,
    input  bz_ppu_cmd_t                    i_cmd,
    output logic                           o_done,
    output logic                           o_pool_done,
    input  logic                           i_psum_valid,
    output logic                           o_psum_ready,
    input  bz_psum_word_t                  i_psum,
    output logic          [ARRAY_COLS-1:0] o_psum_hold,      // FC columns not to be granted
    output logic                           o_glb_rd_valid,
    input  logic                           i_glb_rd_ready,
    output bz_glb_req_t                    o_glb_rd_req,
    input  logic                           i_glb_rd_rvalid,
    input  glb_word_t                      i_glb_rd_rdata,
    output logic                           o_glb_wr_valid,
    input  logic                           i_glb_wr_ready,
    output bz_glb_req_t                    o_glb_wr_req,
    input  logic                           i_flush,
    output logic                           o_idle
);

  localparam int ELEMENT_LANES = 2 * LANES;  // two chain words per cycle
  localparam int MULT_W = 16;
  localparam int SHIFT_W = 6;
  localparam int LANE_STAGES = 5;
  localparam int WRITE_DEPTH = 128;
  localparam int Q_W = PPU_Q_W;
  localparam int COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int FC_WORDS = ARRAY_COLS * MAX_P4 / ENTRIES_PER_WORD;  // words of one position
  localparam int WORD_INDEX_W = (FC_WORDS > 1) ? $clog2(FC_WORDS) : 1;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // COMMANDS
  // Passes go to the two slots of the intake and pooling commands to the
  // pooling engine, in command order. The readies come from flops and
  // rst_n, and a command offered in the cycle of i_flush is dropped.
  logic               pass_ready;
  logic               pool_ready;
  logic               pool_take;
  bz_ppu_pass_t [1:0] pass;
  logic         [1:0] slot_valid;
  logic               load_valid;
  logic               load_slot;
  logic               load_done;

  assign o_cmd_ready = rst_n && (i_cmd.kind == PPU_POOL ? pool_ready : pass_ready);

  // Read data of each reader, routed in READ PORT below
  logic param_return;
  logic res_return;
  logic pool_return;
  assign pool_take = i_cmd_valid && i_cmd.kind == PPU_POOL;

  // PARAMETERS
  logic                                            col_write;
  logic                                            col_write_slot;
  logic      [  COL_W-1:0]                         col_write_index;
  glb_addr_t                                       col_write_addr;
  logic      [GROUP_W-1:0]                         col_write_group;
  logic      [   P4_W-1:0]                         col_write_groups;
  logic                                            param_idle;
  logic                                            param_rd_valid;
  logic                                            param_rd_ready;
  glb_addr_t                                       param_rd_addr;
  logic                                            accept;
  logic                                            read_slot;
  logic      [  COL_W-1:0]                         read_col;
  logic      [        1:0][  Q_W-1:0]              read_group;
  logic      [        1:0][LANES-1:0][ PSUM_W-1:0] bias;
  logic      [        1:0][LANES-1:0][ MULT_W-1:0] mult;
  logic      [        1:0][LANES-1:0][SHIFT_W-1:0] shift;

  bz_ppu_param #(
      .ARRAY_COLS(ARRAY_COLS),
      .MULT_W    (MULT_W),
      .SHIFT_W   (SHIFT_W)
  ) u_param (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flush     (i_flush),
      .i_load_valid(load_valid),
      .i_load_slot (load_slot),
      .i_load      (pass[load_slot]),
      .o_load_done (load_done),
      .o_col_valid (col_write),
      .o_col_slot  (col_write_slot),
      .o_col_index (col_write_index),
      .o_col_addr  (col_write_addr),
      .o_col_group (col_write_group),
      .o_col_groups(col_write_groups),
      .o_glb_valid (param_rd_valid),
      .i_glb_ready (param_rd_ready),
      .o_glb_addr  (param_rd_addr),
      .i_return    (param_return),
      .i_glb_rdata (i_glb_rd_rdata),
      .i_rd_valid  (accept),
      .i_rd_slot   (read_slot),
      .i_rd_col    (read_col),
      .i_rd_group  (read_group),
      .o_bias      (bias),
      .o_mult      (mult),
      .o_shift     (shift),
      .o_idle      (param_idle)
  );

  // SUM INTAKE
  logic                       word_read;
  logic                       word_depart;
  logic                       fc_read;
  logic                       fc_done;
  logic                       fc_hold;
  logic                       emit_room;
  logic         [COUNT_W-1:0] reserved;
  logic         [  IMG_W-1:0] emit_position;
  bz_ppu_side_t               side_in;
  glb_word_t                  sum_data;

  bz_ppu_intake #(
      .ARRAY_COLS (ARRAY_COLS),
      .WRITE_DEPTH(WRITE_DEPTH),
      .FC_WORD_W  (WORD_INDEX_W)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_flush        (i_flush),
      .i_cmd_valid    (i_cmd_valid && i_cmd.kind == PPU_PASS),
      .o_cmd_ready    (pass_ready),
      .i_cmd          (i_cmd.pass),
      .o_pass         (pass),
      .o_slot_valid   (slot_valid),
      .i_done         (o_done),
      .o_load_valid   (load_valid),
      .o_load_slot    (load_slot),
      .i_load_done    (load_done),
      .i_col_valid    (col_write),
      .i_col_slot     (col_write_slot),
      .i_col_index    (col_write_index),
      .i_col_addr     (col_write_addr),
      .i_col_group    (col_write_group),
      .i_col_groups   (col_write_groups),
      .i_psum_valid   (i_psum_valid),
      .o_psum_ready   (o_psum_ready),
      .i_psum         (i_psum),
      .o_accept       (accept),
      .o_rd_slot      (read_slot),
      .o_rd_col       (read_col),
      .o_rd_group     (read_group),
      .i_pop          (word_depart),
      .i_emit         (fc_read),
      .i_fc_done      (fc_done),
      .i_fc_hold      (fc_hold),
      .o_emit_room    (emit_room),
      .o_reserved     (reserved),
      .i_emit_position(emit_position),
      .o_hold         (o_psum_hold),
      .o_side         (side_in),
      .o_data         (sum_data)
  );

  // ELEMENT LANES
  logic [ELEMENT_LANES-1:0]      lane_valid;
  logic [ELEMENT_LANES-1:0][7:0] lane_y;

  for (genvar e = 0; e < ELEMENT_LANES; e++) begin : gen_lane
    localparam int C = e / LANES;
    localparam int L = e % LANES;

    bz_ppu_lane #(
        .MULT_W (MULT_W),
        .SHIFT_W(SHIFT_W)
    ) u_lane (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_flush(i_flush),
        .i_valid(side_in.valid[C] && side_in.in_range[C]),
        .i_acc  (sum_data[e*PSUM_W+:PSUM_W]),
        .i_bias (bias[C][L]),
        .i_mult (mult[C][L]),
        .i_shift(shift[C][L]),
        .o_valid(lane_valid[e]),
        .o_y    (lane_y[e])
    );
  end

  // SIDEBAND
  // The staging place and output fields of each chain word travel beside
  // the lanes.
  bz_ppu_side_t side_r[LANE_STAGES];
  bz_ppu_side_t side_out;

  always_ff @(posedge clk) begin
    side_r[0] <= side_in;
    for (int s = 1; s < LANE_STAGES; s++) begin
      side_r[s] <= side_r[s-1];
    end
    if (!clear_n) begin
      for (int s = 0; s < LANE_STAGES; s++) begin
        side_r[s].valid <= '0;
        side_r[s].last  <= 1'b0;
      end
    end
  end

  assign side_out = side_r[LANE_STAGES-1];

  // FC POSITIONS
  logic                                fc_bank;
  logic         [PPU_STAGE_ADDR_W-1:0] fc_addr;
  bz_ppu_meta_t                        fc_word;
  logic                                fc_idle;

  bz_ppu_fc #(
      .FC_WORD_W(WORD_INDEX_W)
  ) u_fc (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_flush   (i_flush),
      .i_side    (side_out),
      .i_pass    (pass),
      .i_room    (emit_room),
      .o_read    (fc_read),
      .o_bank    (fc_bank),
      .o_addr    (fc_addr),
      .o_word    (fc_word),
      .o_done    (fc_done),
      .o_hold    (fc_hold),
      .o_position(emit_position),
      .o_idle    (fc_idle)
  );

  // OUTPUT WORDS
  logic         [        1:0][ENTRY_W-1:0] entry;
  logic         [COUNT_W-1:0]              queue_count;
  logic                                    word_avail;
  logic                                    word_rvalid;
  bz_ppu_meta_t                            word_meta;
  glb_word_t                               head_data;
  glb_addr_t    [        1:0]              res_offset;

  assign entry = lane_y;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      res_offset[k] = pass[k].res_offset;
    end
  end

  bz_ppu_pack #(
      .QUEUE_DEPTH(WRITE_DEPTH)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flush     (i_flush),
      .i_side      (side_out),
      .i_res_offset(res_offset),
      .i_entry_data(entry),
      .i_fc_read   (fc_read),
      .i_fc_bank   (fc_bank),
      .i_fc_addr   (fc_addr),
      .i_fc_word   (fc_word),
      .o_avail     (word_avail),
      .i_read      (word_read),
      .o_rvalid    (word_rvalid),
      .o_rmeta     (word_meta),
      .i_depart    (word_depart),
      .o_head_data (head_data),
      .o_count     (queue_count)
  );

  // RESIDUAL AND CLAMP
  logic                 res_rd_valid;
  logic                 res_rd_ready;
  glb_addr_t            res_rd_addr;
  logic                 elem_wr_valid;
  logic                 elem_wr_ready;
  glb_addr_t            elem_wr_addr;
  glb_word_t            elem_wr_data;
  logic                 finish_idle;
  logic      [1:0][7:0] clamp_lo;
  logic      [1:0][7:0] clamp_hi;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      clamp_lo[k] = pass[k].clamp_lo;
      clamp_hi[k] = pass[k].clamp_hi;
    end
  end

  bz_ppu_finish u_finish (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_flush    (i_flush),
      .i_avail    (word_avail),
      .o_read     (word_read),
      .i_rvalid   (word_rvalid),
      .i_rmeta    (word_meta),
      .o_depart   (word_depart),
      .i_head_data(head_data),
      .i_clamp_lo (clamp_lo),
      .i_clamp_hi (clamp_hi),
      .o_rd_valid (res_rd_valid),
      .i_rd_ready (res_rd_ready),
      .o_rd_addr  (res_rd_addr),
      .i_rd_return(res_return),
      .i_rd_rdata (i_glb_rd_rdata),
      .o_wr_valid (elem_wr_valid),
      .i_wr_ready (elem_wr_ready),
      .o_wr_addr  (elem_wr_addr),
      .o_wr_data  (elem_wr_data),
      .o_done     (o_done),
      .o_idle     (finish_idle)
  );

  // POOLING
  logic      pool_rd_valid;
  logic      pool_rd_ready;
  glb_addr_t pool_rd_addr;
  logic      pool_wr_valid;
  logic      pool_wr_ready;
  glb_addr_t pool_wr_addr;
  glb_word_t pool_wr_data;
  logic      pool_idle;

  bz_ppu_pool #(
      .PPU_LANES(PPU_LANES)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_flush      (i_flush),
      .i_cmd_valid  (pool_take),
      .o_cmd_ready  (pool_ready),
      .i_cmd        (i_cmd.pool),
      .i_passes_open(2'(slot_valid[0]) + 2'(slot_valid[1])),
      .i_pass_done  (o_done),
      .o_rd_valid   (pool_rd_valid),
      .i_rd_ready   (pool_rd_ready),
      .o_rd_addr    (pool_rd_addr),
      .i_rd_return  (pool_return),
      .i_rd_rdata   (i_glb_rd_rdata),
      .o_wr_valid   (pool_wr_valid),
      .i_wr_ready   (pool_wr_ready),
      .o_wr_addr    (pool_wr_addr),
      .o_wr_data    (pool_wr_data),
      .o_done       (o_pool_done),
      .o_idle       (pool_idle)
  );

  // READ PORT
  // Parameter, residual and pooling reads share the port in round-robin
  // order. The winner moves into the request register whenever the register
  // is empty or taken, so the port is driven from flops and a request stays
  // unchanged until its handshake.
  localparam int READERS = 3;

  logic      [READERS-1:0] rd_request;
  logic      [READERS-1:0] rd_grant;
  logic      [        1:0] rd_grant_idx;
  logic                    rd_load;
  logic                    rd_valid_r;
  logic      [        1:0] rd_reader_r;
  glb_addr_t               rd_addr_r;

  assign rd_request = {pool_rd_valid, res_rd_valid, param_rd_valid};
  assign rd_load    = !rd_valid_r || i_glb_rd_ready;

  bz_rr_arb #(
      .N(READERS)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (clear_n),
      .i_req      (rd_request),
      .i_accept   (rd_load && rd_request != '0),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_grant_idx)
  );

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      rd_valid_r <= 1'b0;
    end else if (rd_load) begin
      rd_valid_r <= rd_request != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load && rd_request != '0) begin
      rd_reader_r <= rd_grant_idx;
      unique case (rd_grant_idx)
        2'd1:    rd_addr_r <= res_rd_addr;
        2'd2:    rd_addr_r <= pool_rd_addr;
        default: rd_addr_r <= param_rd_addr;
      endcase
    end
  end

  assign o_glb_rd_valid     = rd_valid_r;
  assign o_glb_rd_req.we    = 1'b0;
  assign o_glb_rd_req.addr  = rd_addr_r;
  assign o_glb_rd_req.wdata = '0;
  assign param_rd_ready     = rd_load && rd_grant[0];
  assign res_rd_ready       = rd_load && rd_grant[1];
  assign pool_rd_ready      = rd_load && rd_grant[2];

  // Reads return in request order, at least GLB_RD_LATENCY cycles after the
  // handshake, so a queue of reader numbers routes the data. Reads still in
  // flight at a flush return after it and are dropped by count.
  localparam int RETURN_DEPTH = 8;
  localparam int INFLIGHT_W = $clog2(RETURN_DEPTH + 1);

  logic [INFLIGHT_W-1:0] inflight_r;
  logic [INFLIGHT_W-1:0] inflight_nxt;
  logic [INFLIGHT_W-1:0] drop_r;
  logic                  rd_issue;
  logic                  live_return;
  logic                  reader_valid;
  logic                  reader_ready;
  logic [           1:0] return_reader;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INFLIGHT_W-1:0] reader_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_issue     = o_glb_rd_valid && i_glb_rd_ready;
  assign inflight_nxt = inflight_r + INFLIGHT_W'(rd_issue) - INFLIGHT_W'(i_glb_rd_rvalid);
  assign live_return  = i_glb_rd_rvalid && drop_r == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_r <= '0;
      drop_r     <= '0;
    end else begin
      inflight_r <= inflight_nxt;
      if (i_flush) begin
        drop_r <= inflight_nxt;
      end else if (i_glb_rd_rvalid && drop_r != '0) begin
        drop_r <= drop_r - 1'b1;
      end
    end
  end

  bz_fifo #(
      .WIDTH(2),
      .DEPTH(RETURN_DEPTH)
  ) u_returns (
      .clk    (clk),
      .rst_n  (clear_n),
      .i_valid(rd_issue),
      .o_ready(reader_ready),
      .i_data (rd_reader_r),
      .o_valid(reader_valid),
      .i_ready(live_return),
      .o_data (return_reader),
      .o_count(reader_count)
  );

  assign param_return = live_return && return_reader == 2'd0;
  assign res_return   = live_return && return_reader == 2'd1;
  assign pool_return  = live_return && return_reader == 2'd2;

  // WRITE PORT
  // Output words go first so that the column tails do not wait for pooling.
  // A pooled word that is presented and not taken keeps the port until it
  // is taken, because a request may not change before its handshake.
  logic pool_wr_waiting_r;
  logic pool_wr_select;

  assign pool_wr_select = pool_wr_valid && (!elem_wr_valid || pool_wr_waiting_r);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      pool_wr_waiting_r <= 1'b0;
    end else begin
      pool_wr_waiting_r <= pool_wr_select && !i_glb_wr_ready;
    end
  end

  assign o_glb_wr_valid = elem_wr_valid || pool_wr_valid;
  assign o_glb_wr_req.we = 1'b1;
  assign o_glb_wr_req.addr = pool_wr_select ? pool_wr_addr : elem_wr_addr;
  assign o_glb_wr_req.wdata = pool_wr_select ? pool_wr_data : elem_wr_data;
  assign elem_wr_ready = i_glb_wr_ready && !pool_wr_select;
  assign pool_wr_ready = i_glb_wr_ready && pool_wr_select;

  assign o_idle = slot_valid == '0 && !rd_valid_r && param_idle && finish_idle &&
      pool_idle && fc_idle;

  // ASSERTIONS
  if (PPU_LANES < ELEMENT_LANES) begin : gen_lanes_check
    $error("bz_ppu: PPU_LANES must be at least two chain words of lanes");
  end

`ifndef SYNTHESIS
  a_reserved_covers_queue :
  assert property (@(posedge clk) disable iff (!clear_n) queue_count <= reserved);

  a_lanes_aligned :
  assert property (@(posedge clk) disable iff (!clear_n)
      lane_valid == {{LANES{side_out.valid[1] && side_out.in_range[1]}},
                     {LANES{side_out.valid[0] && side_out.in_range[0]}}});

  a_return_expected :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_glb_rd_rvalid |-> inflight_r != '0 && (drop_r != '0 || reader_valid));

  a_return_room :
  assert property (@(posedge clk) disable iff (!clear_n) rd_issue |-> reader_ready);

  a_read_grant_one :
  assert property (@(posedge clk) disable iff (!clear_n) $onehot0(rd_grant));

  a_write_request_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_wr_valid && !i_glb_wr_ready |=> o_glb_wr_valid && $stable(
      o_glb_wr_req
  ));

  a_read_request_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_rd_valid && !i_glb_rd_ready |=> o_glb_rd_valid && $stable(
      o_glb_rd_req
  ));

  a_write_port_known :
  assert property (@(posedge clk) disable iff (!clear_n) !$isunknown(o_glb_wr_valid));

`endif

endmodule
