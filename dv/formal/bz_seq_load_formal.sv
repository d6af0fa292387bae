// Formal harness of the sequencer's parameter load against its ring and slice.
module bz_seq_load_formal
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_dma_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int GLB_BANKS = GLB_MAX_BANKS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             i_start,
    input logic                             i_accept,
    input bz_desc_t                         i_accept_desc,
    input bz_layer_t                        i_layer,
    input logic          [            11:0] i_c4,
    input logic          [            11:0] i_m4,
    input logic          [            11:0] i_blocks,
    input logic          [            13:0] i_pairs,
    input logic          [WBLK_WORDS_W-1:0] i_block_words,
    input glb_size_t                        i_block_stride,
    input glb_size_t                        i_ibuf_size,
    input logic                             i_idouble,
    input logic          [       IMG_W-1:0] i_pool_f,
    input glb_size_t                        i_conv_size,
    input logic                             i_rdouble,
    input logic          [  AXI_ADDR_W-1:0] i_out_tile_stride,
    input logic          [            11:0] i_early_blocks,
    input logic                             i_weight_split,
    input logic                             i_ifmap_split,
    input logic          [DMA_STRIDE_W-1:0] i_if_mat_stride,
    input logic          [DMA_STRIDE_W-1:0] i_weight_mat_stride,
    input logic          [DMA_STRIDE_W-1:0] i_out_mat_stride,
    input logic          [      SLOT_W-1:0] i_ring_slots,
    input logic                             i_walk_ready,
    input logic                             i_walk_done,
    input logic          [            15:0] i_tile,
    input logic                             i_last_product,
    input bz_seq_tile_t                     i_rows,
    input glb_size_t                        i_group_pitch,
    input logic          [  AXI_ADDR_W-1:0] i_row_offset,
    input logic                             i_ring_valid,
    input bz_ring_load_t                    i_ring_load,
    input logic                             i_store_reads_idle,
    input logic                             i_load_ready,
    input logic                             i_load_done,
    input logic                             i_read_valid,
    input logic          [SLOT_INDEX_W-1:0] i_read_slot,
    input logic                             i_pass_read,
    input logic                             i_mark_valid,
    input logic          [            21:0] i_mark_passes,
    input logic          [   SEQ_ROW_W-1:0] i_mark_rows,
    input glb_addr_t                        i_mark_obuf,
    input logic                             i_mark_last,
    input logic                             i_mark_product_end,
    input logic          [            21:0] i_ppu_done_count,
    input logic          [            15:0] i_pool_done_count,
    input logic                             i_store_ready
);

  // Encodings of the load states in bz_seq_load
  localparam logic [3:0] LOAD_IDLE = 4'd0;
  localparam logic [3:0] LOAD_HANDOVER = 4'd1;
  localparam logic [3:0] LOAD_PARAM = 4'd2;
  localparam logic [3:0] LOAD_WEIGHT = 4'd3;
  localparam logic [3:0] LOAD_TILE = 4'd4;
  localparam logic [3:0] LOAD_RING = 4'd9;
  localparam int INFLIGHT = 8;
  localparam int FLIGHT_COUNT_W = $clog2(INFLIGHT + 1);

  // DESIGN
  // The load unit and the slot ring as bz_seq connects them. Every other
  // input is free.
  logic                        ring_ready;
  logic                        issue_ready;
  logic                        alloc_ready;
  logic                        issue;
  logic                        issue_ring;
  logic        [   SLOT_W-1:0] alloc_slots;
  logic        [   SLOT_W-1:0] fill_slots;
  logic                        pass_first;
  logic                        issue_counted;
  logic        [   SLOT_W-1:0] alloc_slot;
  logic                        load_counted;
  logic        [GLB_BANKS-1:0] ring_full;
  logic                        ring_idle;
  logic                        walk_start;
  logic                        walk_next;
  logic                        handover;
  logic                        load_valid;
  bz_dma_cmd_t                 load_cmd;
  logic                        mark_ready;
  logic                        store_valid;
  bz_dma_cmd_t                 store_cmd;
  logic        [         15:0] tiles_done;
  logic                        layer_end;

  bz_seq_load u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_start            (i_start),
      .i_accept           (i_accept),
      .i_accept_desc      (i_accept_desc),
      .i_layer            (i_layer),
      .i_c4               (i_c4),
      .i_m4               (i_m4),
      .i_blocks           (i_blocks),
      .i_pairs            (i_pairs),
      .i_block_words      (i_block_words),
      .i_block_stride     (i_block_stride),
      .i_ibuf_size        (i_ibuf_size),
      .i_idouble          (i_idouble),
      .i_pool_f           (i_pool_f),
      .i_conv_size        (i_conv_size),
      .i_rdouble          (i_rdouble),
      .i_out_tile_stride  (i_out_tile_stride),
      .i_early_blocks     (i_early_blocks),
      .i_weight_split     (i_weight_split),
      .i_ifmap_split      (i_ifmap_split),
      .i_if_mat_stride    (i_if_mat_stride),
      .i_weight_mat_stride(i_weight_mat_stride),
      .i_out_mat_stride   (i_out_mat_stride),
      .i_ring_slots       (i_ring_slots),
      .i_walk_ready       (i_walk_ready),
      .o_walk_start       (walk_start),
      .i_walk_done        (i_walk_done),
      .o_walk_next        (walk_next),
      .i_tile             (i_tile),
      .i_last_product     (i_last_product),
      .i_rows             (i_rows),
      .i_group_pitch      (i_group_pitch),
      .i_row_offset       (i_row_offset),
      .i_ring_valid       (i_ring_valid),
      .o_ring_ready       (ring_ready),
      .i_ring_load        (i_ring_load),
      .i_issue_ready      (issue_ready),
      .i_alloc_ready      (alloc_ready),
      .o_issue            (issue),
      .o_issue_ring       (issue_ring),
      .o_alloc_slots      (alloc_slots),
      .o_fill_slots       (fill_slots),
      .o_pass_first       (pass_first),
      .o_issue_counted    (issue_counted),
      .i_store_reads_idle (i_store_reads_idle),
      .o_handover         (handover),
      .o_load_valid       (load_valid),
      .i_load_ready       (i_load_ready),
      .o_load_cmd         (load_cmd),
      .i_mark_valid       (i_mark_valid),
      .o_mark_ready       (mark_ready),
      .i_mark_passes      (i_mark_passes),
      .i_mark_rows        (i_mark_rows),
      .i_mark_obuf        (i_mark_obuf),
      .i_mark_last        (i_mark_last),
      .i_mark_product_end (i_mark_product_end),
      .i_ppu_done_count   (i_ppu_done_count),
      .i_pool_done_count  (i_pool_done_count),
      .o_store_valid      (store_valid),
      .i_store_ready      (i_store_ready),
      .o_store_cmd        (store_cmd),
      .o_tiles_done       (tiles_done),
      .o_layer_end        (layer_end)
  );

  bz_seq_ring #(
      .MAX_SLOTS(GLB_BANKS)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_start        (i_start),
      .i_slots        (i_ring_slots),
      .o_issue_ready  (issue_ready),
      .i_issue        (issue),
      .i_issue_ring   (issue_ring),
      .i_alloc_slots  (alloc_slots),
      .i_fill_slots   (fill_slots),
      .i_pass_first   (pass_first),
      .i_pass_slots   (i_ring_load.slots),
      .i_issue_counted(issue_counted),
      .o_alloc_ready  (alloc_ready),
      .o_alloc_slot   (alloc_slot),
      .i_load_done    (i_load_done),
      .o_load_counted (load_counted),
      .i_read_valid   (i_read_valid),
      .i_read_slot    (i_read_slot),
      .i_pass_read    (i_pass_read),
      .o_full         (ring_full),
      .o_idle         (ring_idle)
  );

  logic unused_outputs;

  assign unused_outputs = ^{ring_ready, alloc_slot, load_counted, ring_full, ring_idle, walk_start,
                            walk_next, handover, load_cmd, mark_ready, store_valid, store_cmd,
                            tiles_done, layer_end};

  // LAYER RULES
  // bz_seq starts a layer one cycle after it accepts it, and it accepts a
  // layer only after the previous layer's last store. The load unit is idle
  // by then, and the premise of this proof is that the DMA has taken every
  // load of the previous layer, so no load is offered at the start. That
  // premise is argued in the verification note and asserted in tb_bz_seq,
  // not proved here.
  logic started_r = 1'b0;  // formal runs start from this value
  logic out_of_reset_r;
  logic load_idle;
  logic load_handover;
  logic load_param;

  assign load_idle     = (u_load.load_state_r == LOAD_IDLE);
  assign load_handover = (u_load.load_state_r == LOAD_HANDOVER);
  assign load_param    = (u_load.load_state_r == LOAD_PARAM);

  always_ff @(posedge clk) begin
    started_r      <= 1'b1;
    out_of_reset_r <= rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!rst_n);
    end
    if (i_start) begin
      assume (rst_n && load_idle && !load_valid);
    end
  end

  // PROPERTIES
  // The load unit reaches LD_PARAM through LD_HANDOVER without offering a
  // load, and the ring's in-flight queue is cleared at the start, so the
  // parameter load goes in the first cycle of LD_PARAM.
  logic [FLIGHT_COUNT_W-1:0] flight_count;

  assign flight_count = u_ring.u_flight_q.count_r;

  always_comb begin
    if (rst_n && started_r) begin
      // The wait in LD_PARAM never happens
      assert (!load_param || (u_load.load_valid && u_load.load_ready));

      // Slice and in-flight queue
      if (out_of_reset_r) begin
        assert (u_load.u_load_out.ready_r == !u_load.u_load_out.valid_r);
      end
      assert (u_ring.u_flight_q.full_r == (flight_count == FLIGHT_COUNT_W'(INFLIGHT)));
      if (load_handover || load_param) begin
        assert (!u_load.u_load_out.valid_r && flight_count == '0);
      end
      if (load_param) begin
        assert (u_load.u_load_out.ready_r);
      end

      // The state after a tile's ring loads is one that next_tile names
      if (u_load.load_state_r == LOAD_RING) begin
        assert (u_load.ring_next_r == LOAD_IDLE || u_load.ring_next_r == LOAD_WEIGHT
                || u_load.ring_next_r == LOAD_TILE);
      end
    end
  end

endmodule
