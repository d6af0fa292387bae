// Formal harness of the sequencer's tile marks against the PPU release gate.
module bz_seq_pass_formal
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic i_start,
    input bz_layer_t i_layer,
    input logic [11:0] i_c4,
    input logic [11:0] i_m4,
    input logic [11:0] i_groups,
    input logic [11:0] i_blocks,
    input logic [WBLK_WORDS_W-1:0] i_block_words,
    input glb_size_t i_block_stride,
    input glb_size_t i_vpass_stride,
    input logic [IMG_W-1:0] i_ipitch,
    input logic [IMG_W-1:0] i_opitch,
    input logic [IMG_W-1:0] i_npos,
    input logic [IMG_W-1:0] i_if_words,
    input glb_size_t i_ibuf_size,
    input glb_size_t i_obuf_size,
    input logic i_idouble,
    input logic i_odouble,
    input logic [IMG_W-1:0] i_pool_f,
    input glb_size_t i_conv_size,
    input glb_size_t i_conv_pitch,
    input logic i_rdouble,
    input logic [11:0] i_early_blocks,
    input logic i_weight_split,
    input logic i_ifmap_split,
    input logic [SLOT_W-1:0] i_ring_slots,
    input logic i_tile_valid,
    input bz_seq_walk_t i_tile,
    input logic i_ring_ready,
    input logic i_filter_cmd_ready,
    input logic i_ifmap_cmd_ready,
    input logic i_psum_cmd_ready,
    input logic i_ppu_cmd_ready,
    input logic [23:0] i_loads_done,
    input logic [11:0] i_head_parts,
    input logic i_mark_take,  // the store side takes the oldest mark
    input logic i_read_done  // a store read of a taken mark ends
);

  localparam int COUNT_WIDTH = 12;
  localparam int PAIR_WIDTH = 14;
  localparam int PASS_WIDTH = 22;
  localparam int TILE_WIDTH = 16;
  localparam int LOAD_WIDTH = 24;
  localparam int CMD_DEPTH = 2;
  localparam int MARK_DEPTH = 4;
  localparam int MARK_WIDTH = PASS_WIDTH + SEQ_ROW_W + GLB_ADDR_W + 2;
  localparam int MARK_COUNT_W = $clog2(MARK_DEPTH + 1);

  // Encodings of ST_IDLE, ST_NEXT and ST_MARK in bz_seq_pass
  localparam logic [3:0] PASS_IDLE = 4'd0;
  localparam logic [3:0] PASS_NEXT = 4'd8;
  localparam logic [3:0] PASS_MARK = 4'd10;

  // DESIGN
  // The pass generator, its command queues and the mark queue as bz_seq
  // connects them. The walker, the loads and the store side are free
  // inputs under the rules below.
  logic                              push;
  logic                              push_ppu;
  logic                              filter_space;
  logic                              ifmap_space;
  logic                              psum_space;
  logic                              ppu_space;
  bz_filter_cmd_t                    gen_filter;
  bz_ifmap_cmd_t                     gen_ifmap;
  bz_psum_cmd_t                      gen_psum;
  bz_ppu_cmd_t                       gen_ppu;
  logic           [  TILE_WIDTH-1:0] gen_tile;
  logic           [  LOAD_WIDTH-1:0] gen_filter_need;
  logic           [  LOAD_WIDTH-1:0] gen_ifmap_need;
  logic           [  LOAD_WIDTH-1:0] gen_ppu_need;
  logic           [ COUNT_WIDTH-1:0] gen_filter_part;
  logic           [ COUNT_WIDTH-1:0] gen_ifmap_part;
  logic           [  PAIR_WIDTH-1:0] gen_vpass;
  logic                              push_ring;
  bz_ring_load_t                     gen_ring;
  logic                              tile_ready;
  logic                              mark_valid;
  logic                              mark_ready;
  logic           [  MARK_WIDTH-1:0] mark_in;
  logic                              gen_done;
  logic           [  PASS_WIDTH-1:0] mark_passes;
  logic           [   SEQ_ROW_W-1:0] mark_rows;
  glb_addr_t                         mark_obuf;
  logic                              mark_last;
  logic                              mark_product_end;
  logic                              queued_valid;
  logic           [MARK_COUNT_W-1:0] mark_count;
  logic           [  MARK_WIDTH-1:0] mark_head;
  logic                              ppu_valid;
  bz_filter_cmd_t                    filter_cmd;
  bz_ifmap_cmd_t                     ifmap_cmd;
  bz_psum_cmd_t                      psum_cmd;
  bz_ppu_cmd_t                       ppu_cmd;
  logic                              filter_valid;
  logic                              ifmap_valid;
  logic                              psum_valid;
  logic                              queues_empty;
  logic           [  TILE_WIDTH-1:0] stores_read_r;

  bz_seq_pass #(
      .ARRAY_ROWS (ARRAY_ROWS),
      .ARRAY_COLS (ARRAY_COLS),
      .COUNT_WIDTH(COUNT_WIDTH),
      .PAIR_WIDTH (PAIR_WIDTH),
      .ROW_WIDTH  (SEQ_ROW_W),
      .PASS_WIDTH (PASS_WIDTH),
      .TILE_WIDTH (TILE_WIDTH),
      .LOAD_WIDTH (LOAD_WIDTH)
  ) u_pass (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_start           (i_start),
      .i_layer           (i_layer),
      .i_c4              (i_c4),
      .i_m4              (i_m4),
      .i_groups          (i_groups),
      .i_blocks          (i_blocks),
      .i_block_words     (i_block_words),
      .i_block_stride    (i_block_stride),
      .i_vpass_stride    (i_vpass_stride),
      .i_ipitch          (i_ipitch),
      .i_opitch          (i_opitch),
      .i_npos            (i_npos),
      .i_if_words        (i_if_words),
      .i_ibuf_size       (i_ibuf_size),
      .i_obuf_size       (i_obuf_size),
      .i_idouble         (i_idouble),
      .i_odouble         (i_odouble),
      .i_pool_f          (i_pool_f),
      .i_conv_size       (i_conv_size),
      .i_conv_pitch      (i_conv_pitch),
      .i_rdouble         (i_rdouble),
      .i_early_blocks    (i_early_blocks),
      .i_weight_split    (i_weight_split),
      .i_ifmap_split     (i_ifmap_split),
      .i_ring_slots      (i_ring_slots),
      .i_tile_valid      (i_tile_valid),
      .o_tile_ready      (tile_ready),
      .i_tile            (i_tile),
      .o_push            (push),
      .i_filter_ready    (filter_space),
      .i_ifmap_ready     (ifmap_space),
      .i_psum_ready      (psum_space),
      .i_ppu_ready       (ppu_space),
      .o_push_ppu        (push_ppu),
      .o_filter_cmd      (gen_filter),
      .o_ifmap_cmd       (gen_ifmap),
      .o_psum_cmd        (gen_psum),
      .o_ppu_cmd         (gen_ppu),
      .o_tile            (gen_tile),
      .o_filter_need     (gen_filter_need),
      .o_ifmap_need      (gen_ifmap_need),
      .o_ppu_need        (gen_ppu_need),
      .o_filter_part     (gen_filter_part),
      .o_ifmap_part      (gen_ifmap_part),
      .o_vpass           (gen_vpass),
      .i_ring_ready      (i_ring_ready),
      .o_push_ring       (push_ring),
      .o_ring_load       (gen_ring),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_passes     (mark_passes),
      .o_mark_rows       (mark_rows),
      .o_mark_obuf       (mark_obuf),
      .o_mark_last       (mark_last),
      .o_mark_product_end(mark_product_end),
      .o_done            (gen_done)
  );

  bz_seq_queue #(
      .TILE_WIDTH(TILE_WIDTH),
      .LOAD_WIDTH(LOAD_WIDTH),
      .PART_WIDTH(COUNT_WIDTH),
      .CMD_DEPTH (CMD_DEPTH)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_push            (push),
      .i_push_ppu        (push_ppu),
      .o_filter_space    (filter_space),
      .o_ifmap_space     (ifmap_space),
      .o_psum_space      (psum_space),
      .o_ppu_space       (ppu_space),
      .i_filter_cmd      (gen_filter),
      .i_filter_need     (gen_filter_need),
      .i_filter_part     (gen_filter_part),
      .i_ifmap_cmd       (gen_ifmap),
      .i_ifmap_need      (gen_ifmap_need),
      .i_ifmap_part      (gen_ifmap_part),
      .i_psum_cmd        (gen_psum),
      .i_ppu_cmd         (gen_ppu),
      .i_ppu_need        (gen_ppu_need),
      .i_ppu_tile        (gen_tile),
      .i_loads_done      (i_loads_done),
      .i_head_parts      (i_head_parts),
      .i_stores_read     (stores_read_r),
      .i_odouble         (i_odouble),
      .o_filter_cmd_valid(filter_valid),
      .i_filter_cmd_ready(i_filter_cmd_ready),
      .o_filter_cmd      (filter_cmd),
      .o_ifmap_cmd_valid (ifmap_valid),
      .i_ifmap_cmd_ready (i_ifmap_cmd_ready),
      .o_ifmap_cmd       (ifmap_cmd),
      .o_psum_cmd_valid  (psum_valid),
      .i_psum_cmd_ready  (i_psum_cmd_ready),
      .o_psum_cmd        (psum_cmd),
      .o_ppu_cmd_valid   (ppu_valid),
      .i_ppu_cmd_ready   (i_ppu_cmd_ready),
      .o_ppu_cmd         (ppu_cmd),
      .o_empty           (queues_empty)
  );

  assign mark_in = {mark_passes, mark_rows, mark_obuf, mark_last, mark_product_end};

  bz_fifo #(
      .WIDTH(MARK_WIDTH),
      .DEPTH(MARK_DEPTH)
  ) u_mark_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(mark_valid),
      .o_ready(mark_ready),
      .i_data (mark_in),
      .o_valid(queued_valid),
      .i_ready(i_mark_take),
      .o_data (mark_head),
      .o_count(mark_count)
  );

  logic unused_outputs;

  assign unused_outputs = ^{tile_ready, gen_done, push_ring, gen_ring, gen_vpass, mark_head,
                            filter_cmd, ifmap_cmd, psum_cmd, ppu_cmd, filter_valid, ifmap_valid,
                            psum_valid};

  // STORE SIDE
  // The store unit takes the oldest mark when it likes and ends the GLB
  // reads of taken marks in order, so the count of reads never passes the
  // count of marks taken. bz_seq clears its count at the layer handover,
  // before the walker gives the layer its first tile, and the harness
  // clears it at the start.
  logic                  pass_idle;
  logic                  mark_pop;
  logic [TILE_WIDTH-1:0] taken_r;

  assign pass_idle = (u_pass.state_r == PASS_IDLE);
  assign mark_pop  = queued_valid && i_mark_take;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      taken_r       <= '0;
      stores_read_r <= '0;
    end else begin
      if (mark_pop) begin
        taken_r <= taken_r + 1'b1;
      end
      if (i_read_done && stores_read_r != taken_r) begin
        stores_read_r <= stores_read_r + 1'b1;
      end
    end
  end

  // LAYER RULES
  // bz_seq starts a layer one cycle after it accepts it, which follows the
  // previous layer's last store, so the pass generator is idle and every
  // mark and PPU command has left. The layer, its derived counts and the
  // tile are left free in every cycle, as no property depends on them.
  logic started_r = 1'b0;  // formal runs start from this value

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!rst_n);
    end
    if (i_start) begin
      assume (rst_n && pass_idle && queues_empty && !queued_valid);
    end
  end

  // QUEUE STATE
  // The tile of each PPU command in its queue, read from the slots, and
  // the flags of both queues, whose own assertions are left out of the
  // formal build.
  localparam int PASS_BODY_W = $bits(bz_ppu_pass_t);
  localparam int POOL_BODY_W = $bits(bz_ppu_pool_t);
  localparam int PPU_BODY_W = (PASS_BODY_W > POOL_BODY_W) ? PASS_BODY_W : POOL_BODY_W;
  localparam int PPU_ENTRY_W = TILE_WIDTH + LOAD_WIDTH + $bits(bz_ppu_kind_e) + PPU_BODY_W;

  logic [           1:0] ppu_count;
  logic                  ppu_rd_ptr;
  logic [TILE_WIDTH-1:0] ppu_tile_head;
  logic [TILE_WIDTH-1:0] ppu_tile_next;
  logic [TILE_WIDTH-1:0] ppu_tile_last;

  assign ppu_count = u_queue.u_ppu_q.count_r;
  assign ppu_rd_ptr = u_queue.u_ppu_q.rd_ptr_r;
  assign ppu_tile_head = u_queue.u_ppu_q.slot_r[ppu_rd_ptr][PPU_ENTRY_W-1-:TILE_WIDTH];
  assign ppu_tile_next = u_queue.u_ppu_q.slot_r[!ppu_rd_ptr][PPU_ENTRY_W-1-:TILE_WIDTH];
  assign ppu_tile_last = (ppu_count == 2'd2) ? ppu_tile_next : ppu_tile_head;

  // PPU COMMANDS OF THE CURRENT TILE
  logic tile_has_ppu_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start || (mark_valid && mark_ready)) begin
      tile_has_ppu_r <= 1'b0;
    end else if (push_ppu) begin
      tile_has_ppu_r <= 1'b1;
    end
  end

  // PROPERTIES
  // Tile T is the pass generator's tile, and every tile before it has had
  // at least one PPU command. A command of tile t leaves the queue only
  // while t is at most one tile ahead of the store reads s, so every tile
  // whose commands have all left is at most two ahead of s. At the mark of
  // tile T the queue holds only tiles T - 1 and T, so s is at least T - 3,
  // and at most three marks wait, one fewer than the queue holds.
  logic [TILE_WIDTH-1:0] marks_queued;  // T less the marks taken
  logic [TILE_WIDTH-1:0] reads_ahead;  // T less s
  logic [TILE_WIDTH-1:0] head_ahead;  // T less the oldest queued tile
  logic [TILE_WIDTH-1:0] last_ahead;  // T less the newest queued tile
  logic                  pass_mark;
  logic                  pass_next;
  logic                  last_vpass;

  assign marks_queued = gen_tile - taken_r;
  assign reads_ahead  = gen_tile - stores_read_r;
  assign head_ahead   = gen_tile - ppu_tile_head;
  assign last_ahead   = gen_tile - ppu_tile_last;
  assign pass_mark    = (u_pass.state_r == PASS_MARK);
  assign pass_next    = (u_pass.state_r == PASS_NEXT);
  assign last_vpass   = u_pass.last_vpass;

  always_comb begin
    if (rst_n && started_r) begin
      // The mark wait of bz_seq_pass never happens
      assert (!mark_valid || mark_ready);

      // Queue flags
      assert (u_mark_q.count_r <= MARK_COUNT_W'(MARK_DEPTH));
      assert (u_mark_q.full_r == (u_mark_q.count_r == MARK_COUNT_W'(MARK_DEPTH)));
      assert (u_mark_q.empty_r == (u_mark_q.count_r == '0));
      assert (ppu_count <= 2'd2);
      assert (u_queue.u_ppu_q.full_r == (ppu_count == 2'd2));
      assert (u_queue.u_ppu_q.empty_r == (ppu_count == '0));
      assert ((u_queue.u_ppu_q.wr_ptr_r != ppu_rd_ptr) == (ppu_count == 2'd1));
      assert (ppu_count == '0 || ppu_tile_head == u_queue.ppu_head.tile);

      if (pass_idle) begin
        assert (!tile_has_ppu_r);
      end else begin
        // Marks and reads, s <= taken <= T
        assert (marks_queued == TILE_WIDTH'(mark_count));
        assert (reads_ahead <= TILE_WIDTH'(4));
        assert (marks_queued <= reads_ahead);

        // Tiles in the PPU queue
        if (ppu_count == '0) begin
          assert (reads_ahead <= (tile_has_ppu_r ? TILE_WIDTH'(1) : TILE_WIDTH'(2)));
        end else begin
          assert (last_ahead == (tile_has_ppu_r ? '0 : TILE_WIDTH'(1)));
          assert (head_ahead - last_ahead <= TILE_WIDTH'(1));
          assert (reads_ahead <= head_ahead + TILE_WIDTH'(2));
        end

        // A tile reaches its mark after a PPU command
        if (pass_mark || (pass_next && last_vpass)) begin
          assert (tile_has_ppu_r);
        end
      end
    end
  end

`ifdef BZ_FORMAL_REACH
  // The bound is reached: a mark arrives with three marks queued and the
  // PPU queue full, after a command left it one tile ahead of the reads.
  // Yosys covers run slowly at this depth, so the reach task asserts the
  // opposite and passes on its counterexample.
  always_comb begin
    if (rst_n && started_r) begin
      reach_three_marks :
      assert (!(mark_valid && mark_count == MARK_COUNT_W'(3) && ppu_count == 2'd2));
    end
  end
`endif

endmodule
