// Loop nest over products, tiles, horizontal passes, width tiles and vertical passes.
module bz_seq_pass
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_noc_pkg::*;
  import bz_ppu_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int COUNT_WIDTH = 12,
    parameter int PAIR_WIDTH  = 14,
    parameter int ROW_WIDTH   = 14,
    parameter int PASS_WIDTH  = 22,
    parameter int TILE_WIDTH  = 16,
    parameter int LOAD_WIDTH  = 24,
    parameter int PROD_WIDTH  = 12
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         i_start,
    // Only some descriptor fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bz_layer_t                    i_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [ COUNT_WIDTH-1:0] i_c4,
    // M4 is at most 1024, one bit below the count width.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [ COUNT_WIDTH-1:0] i_m4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [ COUNT_WIDTH-1:0] i_groups,
    input logic      [ COUNT_WIDTH-1:0] i_blocks,
    input logic      [WBLK_WORDS_W-1:0] i_block_words,
    input glb_size_t                    i_block_stride,
    input glb_size_t                    i_vpass_stride,
    input logic      [       IMG_W-1:0] i_ipitch,
    input logic      [       IMG_W-1:0] i_opitch,
    input logic      [       IMG_W-1:0] i_npos,
    input logic      [       IMG_W-1:0] i_if_words,
    input glb_size_t                    i_ibuf_size,
    input glb_size_t                    i_obuf_size,
    input logic                         i_idouble,
    input logic                         i_odouble,
    input logic      [       IMG_W-1:0] i_total_rows,
    input logic      [       IMG_W-1:0] i_pool_f,
    input logic      [       IMG_W-1:0] i_pool_pitch,
    input glb_size_t                    i_conv_size,
    input glb_size_t                    i_conv_pitch,
    input logic                         i_rdouble,
    input logic      [ COUNT_WIDTH-1:0] i_early_blocks,
    input logic                         i_weight_split,
    input logic                         i_ifmap_split,
    input logic      [  PROD_WIDTH-1:0] i_products_m1,   // B - 1 of a batched FC layer
    input logic      [      SLOT_W-1:0] i_ring_slots,    // S_ring with WSTREAM, else zero

    // PASS COMMANDS
    output logic o_push,
    input logic i_filter_ready,
    input logic i_ifmap_ready,
    input logic i_psum_ready,
    input logic i_ppu_ready,
    output logic o_push_ppu,
    output bz_filter_cmd_t o_filter_cmd,
    output bz_ifmap_cmd_t o_ifmap_cmd,
    output bz_psum_cmd_t o_psum_cmd,
    output bz_ppu_cmd_t o_ppu_cmd,
    output logic [TILE_WIDTH-1:0] o_tile,
    output logic [LOAD_WIDTH-1:0] o_filter_need,  // load completions before the weights are in
    output logic [LOAD_WIDTH-1:0] o_ifmap_need,  // and before the ifmap rows are in
    output logic [LOAD_WIDTH-1:0] o_ppu_need,  // and before the parameters and residual are in
    output logic [PAIR_WIDTH-1:0] o_vpass,
    input logic i_ring_ready,
    output logic o_push_ring,
    output bz_ring_load_t o_ring_load,

    // TILE MARKS
    output logic                       o_mark_valid,
    input  logic                       i_mark_ready,
    output logic      [PASS_WIDTH-1:0] o_mark_passes,      // PPU commands up to the end of the tile
    output logic      [ ROW_WIDTH-1:0] o_mark_rows,
    output glb_addr_t                  o_mark_obuf,
    output logic                       o_mark_last,
    output logic                       o_mark_product_end,

    output logic o_done
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_TILE,
    ST_TILE_WAIT,
    ST_GROUP_PITCH,
    ST_GROUP_PITCH_WAIT,
    ST_PAIR_STEP,
    ST_PAIR_STEP_WAIT,
    ST_OUT_PITCH,
    ST_OUT_PITCH_WAIT,
    ST_POOL_PITCH,
    ST_POOL_PITCH_WAIT,
    ST_TILE_SET,
    ST_VSTART,
    ST_WALK,
    ST_SPAN,
    ST_MERGE,
    ST_PUSH,
    ST_NEXT,
    ST_POOL,
    ST_MARK,
    ST_DONE
  } state_e;

  localparam int MUL_A_WIDTH = GLB_SIZE_W;
  localparam int MUL_B_WIDTH = ROW_WIDTH;
  localparam int COL_HALF = MAX_COLS / 2;

  /* verilator lint_off UNUSEDSIGNAL */
  bz_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  state_e state_r;

  // TILE STATE
  logic fc;
  logic [PROD_WIDTH-1:0] product_r;
  logic last_product;
  logic [ROW_WIDTH-1:0] tile_step;  // tile_h, or tile_w positions for FC
  logic [ROW_WIDTH-1:0] job_rows;  // jobs of one block, one for FC
  logic [TILE_WIDTH-1:0] tile_r;
  logic [ROW_WIDTH-1:0] p0_r;  // first tile row, pooled with POOL
  logic [ROW_WIDTH-1:0] e0_r;
  logic [ROW_WIDTH-1:0] h0_r;
  logic [ROW_WIDTH-1:0] tile_rows;
  logic top_pad;
  glb_size_t pool_pitch_r;  // pooled group pitch of the tile
  glb_addr_t rbuf_r;
  logic residual_loads;
  logic tile_busy;
  logic [ROW_WIDTH-1:0] rows_out;
  logic [ROW_WIDTH-1:0] span;
  logic [ROW_WIDTH-1:0] y_lo;
  logic [ROW_WIDTH-1:0] y_hi;
  // Only FC tiles, which have no group pitch, use the top bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_WIDTH-1:0] rows_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tile_last;
  glb_size_t group_pitch_r;
  glb_size_t pair_step_r;
  glb_size_t out_pitch_r;
  glb_size_t out_block_r;
  glb_addr_t ibuf_r;
  glb_addr_t obuf_r;
  logic [PASS_WIDTH-1:0] passes_r;
  logic [COUNT_WIDTH-1:0] early_loads;
  logic [COUNT_WIDTH-1:0] first_tile_loads;
  logic [COUNT_WIDTH-1:0] late_loads;
  logic [COUNT_WIDTH-1:0] last_block;

  // TILE PRODUCTS
  logic mul_start;
  logic [MUL_A_WIDTH-1:0] mul_a;
  logic [MUL_B_WIDTH-1:0] mul_b;
  logic mul_busy;
  logic [MUL_A_WIDTH-1:0] product;

  // LOOP COUNTERS
  logic [PAIR_WIDTH-1:0] vpass_r;
  logic [WEIGHT_OFFSET_W-1:0] vpass_offset_r;
  logic [IMG_W-1:0] width_pos_r;

  // PAIR ITERATOR
  logic [COUNT_WIDTH-1:0] pair_g_r;
  logic [COUNT_WIDTH-1:0] pair_stored_r;  // first stored group, g ce
  logic [KERNEL_W-1:0] pair_r_r;
  glb_size_t pair_addr_r;

  // JOB ITERATOR AND HORIZONTAL PASS START
  logic [ROW_WIDTH-1:0] job_e_r;
  logic [ROW_WIDTH-1:0] job_eu_r;
  logic [COUNT_WIDTH-1:0] job_b_r;
  logic [WEIGHT_OFFSET_W-1:0] job_waddr_r;
  glb_size_t job_gaddr_r;  // depthwise group in the tile buffer
  glb_size_t job_obase_r;
  glb_size_t job_oaddr_r;
  logic [COUNT_WIDTH-1:0] job_group_r;
  logic [ROW_WIDTH-1:0] start_e_r;
  logic [ROW_WIDTH-1:0] start_eu_r;
  logic [COUNT_WIDTH-1:0] start_b_r;
  logic [WEIGHT_OFFSET_W-1:0] start_waddr_r;
  glb_size_t start_gaddr_r;
  glb_size_t start_obase_r;
  glb_size_t start_oaddr_r;
  logic [COUNT_WIDTH-1:0] start_group_r;

  // PASS UNDER CONSTRUCTION
  logic [ROW_CNT_W-1:0] walk_r;
  logic begin_pass;
  logic next_pass;
  logic hpass_end;
  logic rewind_jobs;
  logic first_vpass;
  logic walk_done;
  logic [COUNT_WIDTH-1:0] pair_next_g;
  logic [COUNT_WIDTH-1:0] job_next_b;
  logic row_take;
  logic col_take;
  bz_rows_cfg_t rows_cfg_r;
  bz_col_cfg_t [MAX_COLS-1:0] cols_cfg_r;
  glb_addr_t out_first_r;  // output word of column 0
  glb_addr_t block_first_r;  // row 0 of column 0's block
  logic [GROUP_W-1:0] group_first_r;
  logic [MAX_COLS-1:0][MBLK_W-1:0] col_block_r;
  logic [MAX_ROWS-1:0] row_mask_r;
  logic [MAX_COLS-1:0] col_mask_r;
  logic [ROW_CNT_W-1:0] rows_used_r;
  logic [COL_CNT_W-1:0] cols_used_r;
  logic [GROUP_W-1:0] g_lo_r;
  logic [GROUP_W-1:0] g_hi_r;
  logic [COUNT_WIDTH-1:0] stored_hi_r;
  glb_size_t g_base_r;
  logic [KERNEL_W-1:0] r_min_r;
  logic [KERNEL_W-1:0] r_max_r;
  logic [ROW_WIDTH-1:0] e_first_r;
  logic [ROW_WIDTH-1:0] e_last_r;
  logic [ROW_WIDTH-1:0] eu_first_r;
  logic [ROW_WIDTH-1:0] eu_last_r;
  logic [COUNT_WIDTH-1:0] b_first_r;
  logic [WEIGHT_OFFSET_W-1:0] w_first_r;
  logic [COUNT_WIDTH-1:0] b_last_r;
  logic wrapped;
  logic last_vpass_r;
  logic depthwise;

  // ROW INTERVALS
  logic whole_tile;
  logic [IMG_W-1:0] low_lo_r;
  logic [IMG_W-1:0] low_hi_r;
  logic [IMG_W-1:0] high_lo_r;
  logic [IMG_W-1:0] high_hi_r;
  logic high_used_r;
  logic [1:0][IMG_W-1:0] h_lo_r;
  logic [1:0][IMG_W-1:0] h_hi_r;

  logic push_ready;
  logic [IMG_W-1:0] width_len;
  glb_addr_t weight_addr;
  glb_addr_t psum0;
  glb_addr_t psum1;
  // STREAMED WEIGHTS
  logic wstream;
  glb_size_t rows_words_r;  // rows Bw of the pass so far
  glb_size_t cols_words_r;  // columns Bw
  glb_size_t pass_words_r;  // rows cols Bw
  glb_size_t pass_words_nxt;
  logic [RING_SLOTS_W-1:0] pass_slots;
  logic [GLB_SIZE_W:0] ring_words;
  logic [GLB_SIZE_W:0] ring_pos_r;  // first word of the next pass in the ring
  logic [GLB_SIZE_W:0] ring_pos_nxt;
  logic tile_last_pass;

  logic [1:0] ce_log;  // ce is 1, 2, 4 or 8
  logic [F_P4_W-1:0] f_p4;
  logic [NPOS_CE_W-1:0] fc_entries;
  logic [IMG_W-1:0] fc_words;  // ceil(Nt ce / 8)

  // FC LOAD COUNTS
  logic [LOAD_WIDTH-1:0] fc_loads_r;  // loads up to the current tile's last
  logic [LOAD_WIDTH-1:0] fc_loads_base;
  logic [LOAD_WIDTH-1:0] fc_weight_need_r;
  logic [LOAD_WIDTH-1:0] fc_ifmap_need_r;

  assign desc = i_layer.desc;
  assign depthwise = (desc.opcode == OP_DWCONV);
  assign fc = (desc.opcode == OP_FC);
  assign wstream = fc && desc.flags.wstream;
  assign last_product = !fc || (product_r == i_products_m1);

  // A width tile of a fully connected layer runs through the tile walker as
  // Nt rows of one position each, so e0 is its first position and rows_out
  // its Nt.
  assign tile_step = fc ? ROW_WIDTH'(desc.tile_w) : ROW_WIDTH'(desc.tile_h);
  assign job_rows = fc ? ROW_WIDTH'(1) : rows_out;

  // Multiplies by p4 or U, both 1 to 4.
  function automatic glb_size_t times_small(glb_size_t value, logic [2:0] factor);
    case (factor)
      3'd2:    return value << 1;
      3'd3:    return (value << 1) + value;
      3'd4:    return value << 2;
      default: return value;
    endcase
  endfunction

  // TILE WINDOW
  bz_seq_tile #(
      .ROW_WIDTH(ROW_WIDTH)
  ) u_tile (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (state_r == ST_TILE),
      .i_p0         (p0_r),
      .i_total      (fc ? ROW_WIDTH'(desc.n) : ROW_WIDTH'(i_total_rows)),
      .i_e          (fc ? ROW_WIDTH'(desc.n) : ROW_WIDTH'(desc.e)),
      .i_h          (fc ? ROW_WIDTH'(desc.n) : ROW_WIDTH'(desc.h)),
      .i_tile_h     (tile_step),
      .i_u          (desc.u),
      .i_r          (desc.r),
      .i_pad_top    (desc.pad_top),
      .i_pool       (desc.flags.pool),
      .i_pool_window(desc.pool_window[1:0]),
      .i_pool_stride(desc.pool_stride),
      .i_pool_pad   (desc.pool_pad),
      .o_busy       (tile_busy),
      .o_e0         (e0_r),
      .o_h0         (h0_r),
      .o_rows_out   (rows_out),
      .o_span       (span),
      .o_y_lo       (y_lo),
      .o_y_hi       (y_hi),
      .o_rows_in    (rows_in),
      .o_tile_rows  (tile_rows),
      .o_top_pad    (top_pad),
      .o_last       (tile_last)
  );

  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    case (state_r)
      ST_GROUP_PITCH: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_WIDTH'(rows_in);
        mul_b     = MUL_B_WIDTH'(i_ipitch);
      end
      ST_PAIR_STEP: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_WIDTH'(group_pitch_r);
        mul_b     = MUL_B_WIDTH'(desc.ce);
      end
      ST_OUT_PITCH: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_WIDTH'(rows_out);
        mul_b     = MUL_B_WIDTH'(i_opitch);
      end
      ST_POOL_PITCH: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_WIDTH'(tile_rows);
        mul_b     = MUL_B_WIDTH'(i_pool_pitch);
      end
      default: ;
    endcase
  end

  bz_seq_mul #(
      .A_WIDTH(MUL_A_WIDTH),
      .B_WIDTH(MUL_B_WIDTH)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_product(product)
  );

  // WALK ENABLES
  assign row_take = (walk_r < desc.rows) && (pair_g_r < i_groups);
  assign col_take = (walk_r < desc.cols) && (job_b_r < i_blocks);

  // CONTROL
  assign push_ready = i_filter_ready && i_ifmap_ready && i_psum_ready
                   && (!last_vpass_r || i_ppu_ready) && (!wstream || i_ring_ready);
  assign o_push = (state_r == ST_PUSH) && push_ready;
  assign o_push_ppu = (o_push && last_vpass_r) || (state_r == ST_POOL && i_ppu_ready);
  assign o_mark_valid = (state_r == ST_MARK);
  assign o_done = (state_r == ST_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:             if (i_start) state_r <= ST_TILE;
        ST_TILE:             state_r <= ST_TILE_WAIT;
        ST_TILE_WAIT:        if (!tile_busy) state_r <= ST_GROUP_PITCH;
        ST_GROUP_PITCH:      state_r <= ST_GROUP_PITCH_WAIT;
        ST_GROUP_PITCH_WAIT: if (!mul_busy) state_r <= ST_PAIR_STEP;
        ST_PAIR_STEP:        state_r <= ST_PAIR_STEP_WAIT;
        ST_PAIR_STEP_WAIT:   if (!mul_busy) state_r <= ST_OUT_PITCH;
        ST_OUT_PITCH:        state_r <= ST_OUT_PITCH_WAIT;
        ST_OUT_PITCH_WAIT:   if (!mul_busy) state_r <= ST_POOL_PITCH;
        ST_POOL_PITCH:       state_r <= ST_POOL_PITCH_WAIT;
        ST_POOL_PITCH_WAIT:  if (!mul_busy) state_r <= ST_TILE_SET;
        ST_TILE_SET:         state_r <= ST_VSTART;
        ST_VSTART:           state_r <= ST_WALK;
        ST_WALK:             if (walk_done) state_r <= ST_SPAN;
        ST_SPAN:             state_r <= ST_MERGE;
        ST_MERGE:            state_r <= ST_PUSH;
        ST_PUSH:             if (push_ready) state_r <= ST_NEXT;
        ST_NEXT: begin
          if (next_pass) begin
            state_r <= ST_WALK;
          end else begin
            state_r <= desc.flags.pool ? ST_POOL : ST_MARK;
          end
        end
        ST_POOL:             if (i_ppu_ready) state_r <= ST_MARK;
        ST_MARK: begin
          if (i_mark_ready) begin
            state_r <= (tile_last && last_product) ? ST_DONE : ST_TILE;
          end
        end
        ST_DONE:             state_r <= ST_IDLE;
        default:             state_r <= ST_IDLE;
      endcase
    end
  end

  // TILE AND PRODUCT COUNTERS
  // Tiles are counted over the whole layer, so tile buffers keep alternating
  // from one product to the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_r    <= '0;
      p0_r      <= '0;
      passes_r  <= '0;
      product_r <= '0;
    end else if (state_r == ST_IDLE) begin
      tile_r    <= '0;
      p0_r      <= '0;
      passes_r  <= '0;
      product_r <= '0;
    end else begin
      if (o_push && last_vpass_r) begin
        passes_r <= passes_r + 1'b1;
      end
      if (state_r == ST_MARK && i_mark_ready) begin
        tile_r <= tile_r + 1'b1;
        p0_r   <= p0_r + tile_step;
        if (tile_last) begin
          p0_r      <= '0;
          product_r <= product_r + 1'b1;
        end
      end
    end
  end

  // TILE PITCHES AND BUFFERS
  always_ff @(posedge clk) begin
    if (state_r == ST_GROUP_PITCH_WAIT && !mul_busy) begin
      group_pitch_r <= GLB_SIZE_W'(product);
    end
    if (state_r == ST_PAIR_STEP_WAIT && !mul_busy) begin
      pair_step_r <= GLB_SIZE_W'(product);
    end
    // A pooled tile buffer keeps room for crows rows per group.
    if (state_r == ST_OUT_PITCH_WAIT && !mul_busy) begin
      out_pitch_r <= desc.flags.pool ? i_conv_pitch : GLB_SIZE_W'(product);
    end
    if (state_r == ST_POOL_PITCH_WAIT && !mul_busy) begin
      pool_pitch_r <= GLB_SIZE_W'(product);
    end
    if (state_r == ST_TILE_SET) begin
      out_block_r <= times_small(out_pitch_r, desc.p4);
      ibuf_r      <= desc.glb_ifmap.base[GLB_ADDR_W-1:0];
      obuf_r      <= desc.glb_out.base[GLB_ADDR_W-1:0];
      rbuf_r      <= desc.glb_resid.base[GLB_ADDR_W-1:0];
      if (i_rdouble && tile_r[0]) begin
        rbuf_r <= GLB_ADDR_W'(desc.glb_resid.base + DIM_W'(i_conv_size));
      end
      if (i_idouble && tile_r[0]) begin
        ibuf_r <= GLB_ADDR_W'(desc.glb_ifmap.base + DIM_W'(i_ibuf_size));
      end
      if (i_odouble && tile_r[0]) begin
        obuf_r <= GLB_ADDR_W'(desc.glb_out.base + DIM_W'(i_obuf_size));
      end
    end
  end

  // LOOP COUNTERS
  always_ff @(posedge clk) begin
    if (state_r == ST_TILE_SET) begin
      vpass_r        <= '0;
      vpass_offset_r <= '0;
      width_pos_r    <= '0;
    end else if (state_r == ST_NEXT) begin
      if (!last_vpass_r) begin
        vpass_r        <= vpass_r + 1'b1;
        vpass_offset_r <= vpass_offset_r + WEIGHT_OFFSET_W'(i_vpass_stride);
      end else begin
        vpass_r        <= '0;
        vpass_offset_r <= '0;
        if (width_pos_r + IMG_W'(desc.tile_w) < IMG_W'(desc.f)) begin
          width_pos_r <= width_pos_r + IMG_W'(desc.tile_w);
        end else begin
          width_pos_r <= '0;
        end
      end
    end
  end

  // HORIZONTAL PASS START
  // The job iterator ends a horizontal pass on the first job of the next
  // one, which becomes the start once the last width tile is done.
  always_ff @(posedge clk) begin
    if (state_r == ST_TILE_SET) begin
      start_e_r     <= '0;
      start_eu_r    <= '0;
      start_b_r     <= '0;
      start_waddr_r <= '0;
      start_gaddr_r <= '0;
      start_obase_r <= '0;
      start_oaddr_r <= '0;
      start_group_r <= '0;
    end else if (state_r == ST_NEXT && hpass_end) begin
      start_e_r     <= job_e_r;
      start_eu_r    <= job_eu_r;
      start_b_r     <= job_b_r;
      start_waddr_r <= job_waddr_r;
      start_gaddr_r <= job_gaddr_r;
      start_obase_r <= job_obase_r;
      start_oaddr_r <= job_oaddr_r;
      start_group_r <= job_group_r;
    end
  end

  // WALK
  // A pass after the first of a tile starts straight from ST_NEXT. The job
  // iterator is rewound to the start of the horizontal pass, except at its
  // end, where it already holds the start of the next one.
  assign hpass_end = last_vpass_r && (width_pos_r + IMG_W'(desc.tile_w) >= IMG_W'(desc.f));
  assign next_pass = (state_r == ST_NEXT) && (!hpass_end || job_b_r < i_blocks);
  assign begin_pass = (state_r == ST_VSTART) || next_pass;
  assign rewind_jobs = (state_r == ST_VSTART) || !hpass_end;
  assign first_vpass = (state_r == ST_VSTART) ? (vpass_r == '0) : last_vpass_r;

  // The walk ends on the step after which neither a pair nor a job is left.
  assign pair_next_g = (row_take && pair_r_r == desc.r - 1'b1) ? pair_g_r + 1'b1 : pair_g_r;
  assign job_next_b = (col_take && job_e_r == job_rows - 1'b1) ? job_b_r + 1'b1 : job_b_r;
  assign walk_done = !((walk_r + 1'b1 < desc.rows) && (pair_next_g < i_groups))
                  && !((walk_r + 1'b1 < desc.cols) && (job_next_b < i_blocks));

  always_ff @(posedge clk) begin
    if (begin_pass) begin
      rows_words_r <= '0;
      cols_words_r <= '0;
      pass_words_r <= '0;
      walk_r       <= '0;
      rows_cfg_r   <= '0;
      cols_cfg_r   <= '0;
      col_block_r  <= '0;
      row_mask_r   <= '0;
      col_mask_r   <= '0;
      if (rewind_jobs) begin
        job_e_r     <= start_e_r;
        job_eu_r    <= start_eu_r;
        job_b_r     <= start_b_r;
        job_waddr_r <= start_waddr_r;
        job_gaddr_r <= start_gaddr_r;
        job_obase_r <= start_obase_r;
        job_oaddr_r <= start_oaddr_r;
        job_group_r <= start_group_r;
      end
      if (first_vpass) begin
        pair_g_r      <= '0;
        pair_stored_r <= '0;
        pair_r_r      <= '0;
        pair_addr_r   <= '0;
      end
    end else if (state_r == ST_WALK) begin
      walk_r <= walk_r + 1'b1;
      pass_words_r <= pass_words_nxt;
      if (row_take) begin
        rows_words_r <= rows_words_r + GLB_SIZE_W'(i_block_words);
      end
      if (col_take) begin
        cols_words_r <= cols_words_r + GLB_SIZE_W'(i_block_words);
      end

      // pairs, r-minor
      if (row_take) begin
        rows_cfg_r[walk_r[ROW_IDX_W-1:0]].g <= GROUP_W'(pair_g_r);
        rows_cfg_r[walk_r[ROW_IDX_W-1:0]].r <= pair_r_r;
        row_mask_r[walk_r[ROW_IDX_W-1:0]]   <= 1'b1;
        rows_used_r                         <= walk_r + 1'b1;
        if (!depthwise) begin
          g_hi_r      <= GROUP_W'(pair_g_r);
          stored_hi_r <= pair_stored_r + COUNT_WIDTH'(desc.ce) - 1'b1;
        end
        if (walk_r == '0) begin
          if (!depthwise) begin
            g_lo_r   <= GROUP_W'(pair_g_r);
            g_base_r <= pair_addr_r;
          end
          r_min_r <= pair_r_r;
          r_max_r <= pair_r_r;
        end else begin
          if (pair_r_r < r_min_r) r_min_r <= pair_r_r;
          if (pair_r_r > r_max_r) r_max_r <= pair_r_r;
        end
        if (pair_r_r == desc.r - 1'b1) begin
          pair_r_r      <= '0;
          pair_g_r      <= pair_g_r + 1'b1;
          pair_stored_r <= pair_stored_r + COUNT_WIDTH'(desc.ce);
          pair_addr_r   <= pair_addr_r + pair_step_r;
        end else begin
          pair_r_r <= pair_r_r + 1'b1;
        end
      end

      // jobs, e-minor
      if (col_take) begin
        cols_cfg_r[walk_r[COL_IDX_W-1:0]].mb <= MBLK_W'(job_b_r);
        cols_cfg_r[walk_r[COL_IDX_W-1:0]].dg <= depthwise ? GROUP_W'(job_b_r) : '0;
        cols_cfg_r[walk_r[COL_IDX_W-1:0]].e <= fc ? '0 : IMG_W'(e0_r + job_e_r);
        col_block_r[walk_r[COL_IDX_W-1:0]] <= MBLK_W'(job_b_r);
        col_mask_r[walk_r[COL_IDX_W-1:0]] <= 1'b1;
        cols_used_r <= walk_r + 1'b1;
        e_last_r <= job_e_r;
        eu_last_r <= job_eu_r;
        if (walk_r == '0) begin
          e_first_r <= job_e_r;
          eu_first_r <= job_eu_r;
          b_first_r <= job_b_r;
          w_first_r <= job_waddr_r;
          out_first_r <= GLB_ADDR_W'(obuf_r + job_oaddr_r);
          block_first_r <= GLB_ADDR_W'(obuf_r + job_obase_r);
          group_first_r <= GROUP_W'(job_group_r);
        end
        b_last_r <= job_b_r;
        if (depthwise) begin
          g_hi_r      <= GROUP_W'(job_b_r);
          stored_hi_r <= job_b_r;
          if (walk_r == '0) begin
            g_lo_r   <= GROUP_W'(job_b_r);
            g_base_r <= job_gaddr_r;
          end
        end
        if (job_e_r == job_rows - 1'b1) begin
          job_e_r     <= '0;
          job_eu_r    <= '0;
          job_b_r     <= job_b_r + 1'b1;
          job_waddr_r <= job_waddr_r + WEIGHT_OFFSET_W'(i_block_stride);
          job_gaddr_r <= job_gaddr_r + pair_step_r;
          job_obase_r <= job_obase_r + out_block_r;
          job_oaddr_r <= job_obase_r + out_block_r;
          job_group_r <= job_group_r + COUNT_WIDTH'(desc.p4);
        end else begin
          job_e_r     <= job_e_r + 1'b1;
          job_eu_r    <= job_eu_r + ROW_WIDTH'(desc.u);
          job_oaddr_r <= job_oaddr_r + GLB_SIZE_W'(i_opitch);
        end
      end
    end
  end

  // ROW INTERVALS
  // Padded row e U + r is needed for every job row e and pair row r of the
  // pass. We send [first e, last e] x [r_min, r_max], which may include rows
  // no PE takes but never sends a row twice. A wrapping pass covers the tail
  // of the tile and then its head, so it needs two intervals unless they
  // meet or the pass holds a whole block.
  assign wrapped = (b_last_r != b_first_r);
  assign whole_tile = wrapped && ((b_last_r != b_first_r + 1'b1) || (e_last_r + 1'b1 >= e_first_r));

  always_ff @(posedge clk) begin
    if (state_r == ST_SPAN) begin
      last_vpass_r <= (pair_g_r == i_groups);
      high_used_r  <= wrapped && !whole_tile;
      high_lo_r    <= IMG_W'(h0_r + eu_first_r + ROW_WIDTH'(r_min_r));
      high_hi_r    <= IMG_W'(h0_r + span + ROW_WIDTH'(r_max_r));
      if (!wrapped) begin
        low_lo_r <= IMG_W'(h0_r + eu_first_r + ROW_WIDTH'(r_min_r));
        low_hi_r <= IMG_W'(h0_r + eu_last_r + ROW_WIDTH'(r_max_r));
      end else if (whole_tile) begin
        low_lo_r <= IMG_W'(h0_r + ROW_WIDTH'(r_min_r));
        low_hi_r <= IMG_W'(h0_r + span + ROW_WIDTH'(r_max_r));
      end else begin
        low_lo_r <= IMG_W'(h0_r + ROW_WIDTH'(r_min_r));
        low_hi_r <= IMG_W'(h0_r + eu_last_r + ROW_WIDTH'(r_max_r));
      end
    end
    if (state_r == ST_MERGE) begin
      h_lo_r[0] <= low_lo_r;
      h_hi_r[0] <= low_hi_r;
      h_lo_r[1] <= IMG_W'(1);
      h_hi_r[1] <= '0;
      if (high_used_r && low_hi_r + 1'b1 >= high_lo_r) begin
        h_hi_r[0] <= high_hi_r;
      end else if (high_used_r) begin
        h_lo_r[1] <= high_lo_r;
        h_hi_r[1] <= high_hi_r;
      end
    end
  end

  // COMMANDS
  assign width_len = fc ? IMG_W'(rows_out) :
      (IMG_W'(desc.f) - width_pos_r < IMG_W'(desc.tile_w)) ?
      IMG_W'(desc.f) - width_pos_r : IMG_W'(desc.tile_w);
  assign weight_addr = GLB_ADDR_W'(desc.glb_weight.base + DIM_W'(w_first_r) +
                                   DIM_W'(vpass_offset_r));
  assign psum0 = desc.glb_psum0.base[GLB_ADDR_W-1:0];
  assign psum1 = desc.glb_psum1.base[GLB_ADDR_W-1:0];

  // PASS PRODUCTS
  // The PEs take these products from the configuration instead of forming
  // them each.
  always_comb begin
    case (desc.ce)
      CE_W'(2): ce_log = 2'd1;
      CE_W'(4): ce_log = 2'd2;
      CE_W'(8): ce_log = 2'd3;
      default:  ce_log = 2'd0;
    endcase
  end

  assign f_p4 = F_P4_W'(times_small(GLB_SIZE_W'(width_len), desc.p4));
  assign fc_entries = NPOS_CE_W'(width_len) << ce_log;
  assign fc_words = IMG_W'((fc_entries + NPOS_CE_W'(ENTRIES_PER_WORD - 1)) >> $clog2(
      ENTRIES_PER_WORD
  ));

  always_comb begin
    o_ifmap_cmd                = '0;
    o_ifmap_cmd.pass.mode      = depthwise ? PE_MODE_DW : PE_MODE_CONV;
    o_ifmap_cmd.pass.w4        = desc.flags.w4;
    o_ifmap_cmd.pass.p4        = desc.p4;
    o_ifmap_cmd.pass.ce        = desc.ce;
    o_ifmap_cmd.pass.s         = desc.s;
    o_ifmap_cmd.pass.u         = desc.u;
    o_ifmap_cmd.pass.f         = width_len;
    o_ifmap_cmd.pass.npos      = i_npos;
    o_ifmap_cmd.pass.rows      = rows_used_r;
    o_ifmap_cmd.pass.cols      = cols_used_r;
    o_ifmap_cmd.pass.head_zero = (vpass_r == '0);
    o_ifmap_cmd.pass.npos_ce   = NPOS_CE_W'(i_npos) << ce_log;
    o_ifmap_cmd.pass.u_ce      = U_CE_W'(desc.u) << ce_log;
    o_ifmap_cmd.pass.s_ce      = S_CE_W'(desc.s) << ce_log;
    o_ifmap_cmd.pass.f_p4      = f_p4;
    o_ifmap_cmd.rows_cfg       = rows_cfg_r;
    for (int j = 0; j < COL_HALF; j++) begin
      o_ifmap_cmd.cols_lo[j] = cols_cfg_r[j];
      o_ifmap_cmd.cols_hi[j] = cols_cfg_r[j+COL_HALF];
    end
    o_ifmap_cmd.interleaved = (desc.opcode == OP_FC);
    o_ifmap_cmd.base        = GLB_ADDR_W'(ibuf_r + g_base_r);
    o_ifmap_cmd.pitch       = i_ipitch;
    o_ifmap_cmd.group_pitch = group_pitch_r;
    o_ifmap_cmd.g_lo        = g_lo_r;
    o_ifmap_cmd.g_hi        = g_hi_r;
    o_ifmap_cmd.h_lo        = h_lo_r;
    o_ifmap_cmd.h_hi        = h_hi_r;
    o_ifmap_cmd.h_first     = IMG_W'(y_lo + ROW_WIDTH'(desc.pad_top));
    o_ifmap_cmd.h_data_lo   = IMG_W'(y_lo + ROW_WIDTH'(desc.pad_top));
    o_ifmap_cmd.h_data_hi   = IMG_W'(y_hi + ROW_WIDTH'(desc.pad_top));
    o_ifmap_cmd.words       = i_if_words;

    // FC rows send the Nt positions of the tile buffer, ce entries of pair
    // g from each, so there are no padded rows or group pitch.
    if (fc) begin
      o_ifmap_cmd.pass.npos    = width_len;
      o_ifmap_cmd.pass.npos_ce = NPOS_CE_W'(width_len) << ce_log;
      o_ifmap_cmd.base         = ibuf_r;
      o_ifmap_cmd.group_pitch  = '0;
      o_ifmap_cmd.h_lo         = {IMG_W'(1), IMG_W'(0)};
      o_ifmap_cmd.h_hi         = '0;
      o_ifmap_cmd.h_first      = '0;
      o_ifmap_cmd.h_data_lo    = '0;
      o_ifmap_cmd.h_data_hi    = '0;
      o_ifmap_cmd.words        = fc_words;
    end
  end

  always_comb begin
    o_filter_cmd              = '0;
    o_filter_cmd.cfg.mb       = col_block_r;
    o_filter_cmd.cfg.cols     = col_mask_r;
    o_filter_cmd.cfg.rows     = row_mask_r;
    o_filter_cmd.cfg.words    = i_block_words;
    o_filter_cmd.mb_lo        = MBLK_W'(b_first_r);
    o_filter_cmd.blocks       = COL_CNT_W'(b_last_r - b_first_r + 1'b1);
    o_filter_cmd.addr         = weight_addr;
    o_filter_cmd.block_stride = i_block_stride;
    o_filter_cmd.rows         = rows_used_r;
    o_filter_cmd.words        = i_block_words;

    // A streamed pass sits in the ring as [blocks][rows][Bw] from its slot.
    if (wstream) begin
      o_filter_cmd.addr         = GLB_ADDR_W'(desc.glb_weight.base + DIM_W'(ring_pos_r));
      o_filter_cmd.block_stride = rows_words_r;
      o_filter_cmd.ring         = 1'b1;
      o_filter_cmd.ring_base    = desc.glb_weight.base[GLB_ADDR_W-1:0];
      o_filter_cmd.ring_slots   = i_ring_slots;
    end
  end

  always_comb begin
    o_psum_cmd         = '0;
    o_psum_cmd.rd_en   = (vpass_r != '0);
    o_psum_cmd.rd_base = vpass_r[0] ? psum0 : psum1;
    o_psum_cmd.wr_en   = !last_vpass_r;
    o_psum_cmd.wr_base = vpass_r[0] ? psum1 : psum0;
    o_psum_cmd.to_ppu  = last_vpass_r;
    o_psum_cmd.cols    = cols_used_r;
    o_psum_cmd.words   = f_p4;
  end

  // The PPU expands the column addresses from column 0 and the block base.
  // A pooled tile gets one more command after its last pass, which pools
  // the convolution part of the tile buffer into the part behind it.
  always_comb begin
    o_ppu_cmd = '0;
    if (state_r == ST_POOL) begin
      o_ppu_cmd.kind                 = PPU_POOL;
      o_ppu_cmd.pool.src_base        = obuf_r;
      o_ppu_cmd.pool.src_group_pitch = out_pitch_r;
      o_ppu_cmd.pool.src_rows        = IMG_W'(rows_out);
      o_ppu_cmd.pool.f               = IMG_W'(desc.f);
      o_ppu_cmd.pool.dst_base        = GLB_ADDR_W'(obuf_r + i_conv_size);
      o_ppu_cmd.pool.dst_group_pitch = pool_pitch_r;
      o_ppu_cmd.pool.dst_rows        = IMG_W'(tile_rows);
      o_ppu_cmd.pool.dst_f           = i_pool_f;
      o_ppu_cmd.pool.groups          = POOL_GROUPS_W'(i_m4);
      o_ppu_cmd.pool.top_pad         = top_pad;
      o_ppu_cmd.pool.window          = desc.pool_window[1:0];
      o_ppu_cmd.pool.stride          = desc.pool_stride;
      o_ppu_cmd.pool.pad             = desc.pool_pad;
      o_ppu_cmd.pool.avg             = desc.pool_avg;
    end else begin
      o_ppu_cmd.kind             = PPU_PASS;
      o_ppu_cmd.pass.cols        = cols_used_r;
      o_ppu_cmd.pass.p4          = desc.p4;
      o_ppu_cmd.pass.f           = width_len;
      o_ppu_cmd.pass.e_first     = IMG_W'(e_first_r);
      o_ppu_cmd.pass.rows        = IMG_W'(rows_out);
      o_ppu_cmd.pass.group_first = group_first_r;
      o_ppu_cmd.pass.out_addr    = out_first_r;
      o_ppu_cmd.pass.out_block   = block_first_r;
      o_ppu_cmd.pass.row_pitch   = i_opitch;
      o_ppu_cmd.pass.group_pitch = out_pitch_r;
      o_ppu_cmd.pass.param_base  = desc.glb_param.base[GLB_ADDR_W-1:0];
      o_ppu_cmd.pass.residual    = desc.flags.residual;
      o_ppu_cmd.pass.res_offset  = rbuf_r - obuf_r;
      o_ppu_cmd.pass.m           = desc.m;
      o_ppu_cmd.pass.clamp_lo    = desc.clamp_lo;
      o_ppu_cmd.pass.clamp_hi    = desc.clamp_hi;

      // FC output word (n, w) sits at the tile buffer plus n opitch + w, and
      // the pass starts at the word of its first group.
      if (fc) begin
        o_ppu_cmd.pass.fc          = 1'b1;
        o_ppu_cmd.pass.rows        = IMG_W'(1);
        o_ppu_cmd.pass.out_addr    = obuf_r + GLB_ADDR_W'(group_first_r >> 3);
        o_ppu_cmd.pass.out_block   = obuf_r + GLB_ADDR_W'(group_first_r >> 3);
        o_ppu_cmd.pass.group_pitch = '0;
      end
    end
  end

  // RING POSITIONS
  // The pass size grows by a row, a column or both per walk step, so
  // (r + 1) (c + 1) Bw is formed from r Bw and c Bw by adds. A pass starts
  // on the slot after the previous pass's last one, the first on slot 0.
  always_comb begin
    pass_words_nxt = pass_words_r;
    if (row_take) begin
      pass_words_nxt = pass_words_nxt + cols_words_r;
    end
    if (col_take) begin
      pass_words_nxt = pass_words_nxt + rows_words_r;
    end
    if (row_take && col_take) begin
      pass_words_nxt = pass_words_nxt + GLB_SIZE_W'(i_block_words);
    end
  end

  assign pass_slots = RING_SLOTS_W'((pass_words_r + GLB_SIZE_W'(GLB_BANK_WORDS - 1))
                                    >> GLB_BANK_ADDR_W);
  assign ring_words = (GLB_SIZE_W + 1)'(i_ring_slots) << GLB_BANK_ADDR_W;
  assign ring_pos_nxt = ring_pos_r + ((GLB_SIZE_W + 1)'(pass_slots) << GLB_BANK_ADDR_W);
  assign tile_last_pass = last_vpass_r && !(job_b_r < i_blocks);

  always_ff @(posedge clk) begin
    if (state_r == ST_IDLE) begin
      ring_pos_r <= '0;
    end else if (o_push && wstream) begin
      ring_pos_r <= (ring_pos_nxt >= ring_words) ? ring_pos_nxt - ring_words : ring_pos_nxt;
    end
  end

  assign o_push_ring = o_push && wstream;

  always_comb begin
    o_ring_load            = '0;
    o_ring_load.offset     = w_first_r + vpass_offset_r;
    o_ring_load.rows_words = rows_words_r;
    o_ring_load.blocks     = cols_used_r;
    o_ring_load.slot       = SLOT_INDEX_W'(ring_pos_r >> GLB_BANK_ADDR_W);
    o_ring_load.slots      = pass_slots;
    o_ring_load.tile_last  = tile_last_pass;
  end

  // FC LOAD ORDER
  // An FC layer loads the parameters, then for every product its weights
  // followed by each width tile's ifmap and residual. The counts are kept as
  // running sums, one step per tile.
  // With WSTREAM every pass loads its own weights after the loads of its
  // tile, and no product loads resident weights.
  assign fc_loads_base = fc_loads_r + ((p0_r == '0 && !wstream) ? LOAD_WIDTH'(1) : '0);

  always_ff @(posedge clk) begin
    if (state_r == ST_IDLE) begin
      fc_loads_r <= LOAD_WIDTH'(1);
    end else if (o_push && wstream) begin
      fc_loads_r <= fc_loads_r + 1'b1;
    end else if (state_r == ST_TILE) begin
      fc_loads_r      <= fc_loads_base + LOAD_WIDTH'(1) + LOAD_WIDTH'(desc.flags.residual);
      fc_ifmap_need_r <= fc_loads_base + LOAD_WIDTH'(1);
      if (p0_r == '0) begin
        fc_weight_need_r <= fc_loads_base;
      end
    end
  end

  // LOAD DEPENDENCIES
  // Load completions count the parameters, the early weight loads, the
  // loads of tile 0, the late weight loads and one load per later tile, in
  // the order bz_seq_load issues them.
  assign early_loads      = i_weight_split ? i_early_blocks : COUNT_WIDTH'(1);
  assign first_tile_loads = i_ifmap_split ? i_c4 : COUNT_WIDTH'(1);
  assign late_loads       = i_weight_split ? i_blocks - i_early_blocks : '0;
  assign last_block       = b_last_r;

  // With RESIDUAL each tile's ifmap load is followed by its residual load.
  assign residual_loads   = desc.flags.residual;

  always_comb begin
    if (fc) begin
      o_ifmap_need = fc_ifmap_need_r;
    end else if (tile_r != '0) begin
      o_ifmap_need = LOAD_WIDTH'(early_loads) + LOAD_WIDTH'(first_tile_loads)
                   + LOAD_WIDTH'(late_loads) + LOAD_WIDTH'(tile_r) + LOAD_WIDTH'(1)
                   + (residual_loads ? LOAD_WIDTH'(tile_r) : '0);
    end else if (i_ifmap_split) begin
      o_ifmap_need = LOAD_WIDTH'(early_loads) + LOAD_WIDTH'(stored_hi_r) + LOAD_WIDTH'(2);
    end else begin
      o_ifmap_need = LOAD_WIDTH'(early_loads) + LOAD_WIDTH'(2);
    end
  end

  always_comb begin
    if (wstream) begin
      o_filter_need = fc_loads_r + 1'b1;
    end else if (fc) begin
      o_filter_need = fc_weight_need_r;
    end else if (!i_weight_split) begin
      o_filter_need = LOAD_WIDTH'(2);
    end else if (last_block < i_early_blocks) begin
      o_filter_need = LOAD_WIDTH'(last_block) + LOAD_WIDTH'(2);
    end else begin
      o_filter_need = LOAD_WIDTH'(first_tile_loads) + LOAD_WIDTH'(last_block) + LOAD_WIDTH'(2)
                    + LOAD_WIDTH'(residual_loads);
    end
  end

  always_comb begin
    if (fc) begin
      o_ppu_need = residual_loads ? fc_ifmap_need_r + LOAD_WIDTH'(1) : LOAD_WIDTH'(1);
    end else if (!residual_loads) begin
      o_ppu_need = LOAD_WIDTH'(1);
    end else if (tile_r == '0) begin
      o_ppu_need = LOAD_WIDTH'(early_loads) + LOAD_WIDTH'(first_tile_loads) + LOAD_WIDTH'(2);
    end else begin
      o_ppu_need = LOAD_WIDTH'(early_loads) + LOAD_WIDTH'(first_tile_loads)
                 + LOAD_WIDTH'(late_loads) + LOAD_WIDTH'({tile_r, 1'b0}) + LOAD_WIDTH'(2);
    end
  end

  assign o_tile             = tile_r;
  assign o_vpass            = vpass_r;
  assign o_mark_passes      = passes_r;
  assign o_mark_rows        = desc.flags.pool ? tile_rows : rows_out;
  assign o_mark_obuf        = desc.flags.pool ? GLB_ADDR_W'(obuf_r + i_conv_size) : obuf_r;
  assign o_mark_last        = tile_last && last_product;
  assign o_mark_product_end = tile_last;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_blocks_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_push |-> b_last_r >= b_first_r && b_last_r - b_first_r < COUNT_WIDTH'(cols_used_r));

  a_pass_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_push |-> rows_used_r != '0 && cols_used_r != '0);

  a_pairs_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == ST_WALK |-> pair_g_r <= i_groups && pair_r_r < desc.r);

  a_jobs_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == ST_WALK |-> job_b_r <= i_blocks && job_e_r < rows_out);

  a_intervals_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_push && h_lo_r[1] <= h_hi_r[1] |-> h_hi_r[0] + 1'b1 < h_lo_r[1]);

  a_mark_after_ppu :
  assert property (@(posedge clk) disable iff (!rst_n) o_mark_valid |-> passes_r != '0);
`endif

endmodule
