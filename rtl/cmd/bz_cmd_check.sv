// Multi-cycle legality check of one descriptor in rule order.
module bz_cmd_check
  import bz_pkg::*;
  import bz_desc_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_start,
    input  logic              i_cancel,
    input  bz_desc_t          i_desc,    // held stable from i_start to o_done
    output logic              o_busy,
    output logic              o_done,
    output logic              o_legal,
    output illegal_e          o_detail,
    output bz_layer_derived_t o_derived  // held from o_done until the next start
);

  localparam int SIZE_W = 17;  // region sizes, ends and minimums
  localparam logic [SIZE_W-1:0] SIZE_SAT = '1;
  localparam logic [SIZE_W-1:0] GLB_LIMIT = SIZE_W'(GLB_BANKS * GLB_BANK_WORDS);
  localparam int GROUPS_W = 11;  // C4, M4, G and MB, up to 1024
  localparam int A_W = 32;  // the output row stride is the widest operand
  localparam int B_W = 16;
  localparam int DIV_W = LAYER_PAIRS_W;
  localparam int PRODUCT_W = A_W + B_W;
  localparam int NUM_REGIONS = 7;
  localparam int SLOT_RANGE_W = SIZE_W + 1 - GLB_BANK_ADDR_W;

  typedef enum logic [4:0] {
    CHK_IDLE,
    CHK_DEC_A,
    CHK_DEC_B,
    CHK_DEC_C,
    CHK_RULES,
    CHK_DIV_G,
    CHK_DIV_MB,
    CHK_MUL_P,
    CHK_DIV_VP,
    CHK_MUL_IF_ROWS,
    CHK_MUL_IF,
    CHK_MUL_BSTRIDE,
    CHK_MUL_W,
    CHK_MUL_VSTRIDE,
    CHK_MUL_PSUM,
    CHK_MUL_OUT_ROWS,
    CHK_MUL_OUT,
    CHK_MUL_POOL_ROWS,
    CHK_MUL_POOL,
    CHK_MUL_TSTRIDE,
    CHK_MUL_PASS_ROWS,
    CHK_MUL_PASS,
    CHK_ENDS,
    CHK_REGION,
    CHK_OVERLAP
  } check_state_e;

  typedef enum logic [2:0] {
    REGION_IFMAP  = 3'd0,
    REGION_WEIGHT = 3'd1,
    REGION_PSUM0  = 3'd2,
    REGION_PSUM1  = 3'd3,
    REGION_PARAM  = 3'd4,
    REGION_RESID  = 3'd5,
    REGION_OUT    = 3'd6
  } region_e;

  function automatic logic [SIZE_W-1:0] saturate(input logic [PRODUCT_W-1:0] value);
    return (value > PRODUCT_W'(SIZE_SAT)) ? SIZE_SAT : value[SIZE_W-1:0];
  endfunction


  check_state_e state_r;
  check_state_e state_nxt;
  logic         done_r;
  logic         legal_r;
  illegal_e     detail_r;
  logic         launched_r;

  // Only the region, stride and folding fields are read here, the rest in
  // the decode stages.
  /* verilator lint_off UNUSEDSIGNAL */
  bz_desc_t     d;
  /* verilator lint_on UNUSEDSIGNAL */
  assign d = i_desc;

  // DECODE
  check_decode_t dec;

  bz_cmd_check_decode #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_decode (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_step_a(state_r == CHK_DEC_A),
      .i_step_b(state_r == CHK_DEC_B),
      .i_step_c(state_r == CHK_DEC_C),
      .i_desc  (i_desc),
      .o_decode(dec)
  );

  // ITERATIVE ARITHMETIC
  logic                          unit_start;
  logic                          unit_divide;
  logic      [          A_W-1:0] unit_a;
  logic      [          B_W-1:0] unit_b;
  logic                          unit_busy;
  logic                          unit_done;
  logic      [    PRODUCT_W-1:0] unit_result;
  logic      [          B_W-1:0] unit_remainder;
  logic                          arith_state;
  logic                          unit_finished;

  logic      [     GROUPS_W-1:0] groups_r;  // G = C4 / ce
  logic      [     GROUPS_W-1:0] blocks_r;  // MB = ceil(M4 / p4)
  logic      [       SIZE_W-1:0] pairs_r;  // P = G R
  logic      [       SIZE_W-1:0] partial_r;
  logic      [       SIZE_W-1:0] min_ifmap_r;
  logic      [       SIZE_W-1:0] min_weight_r;
  logic      [       SIZE_W-1:0] min_psum_r;
  logic      [       SIZE_W-1:0] min_out_r;
  logic      [       SIZE_W-1:0] min_pool_r;
  logic      [LAYER_PAIRS_W-1:0] vpasses_r;
  logic      [       SIZE_W-1:0] block_stride_r;
  glb_size_t                     vpass_stride_r;  // at most 16 words by 16 rows
  logic      [       SIZE_W-1:0] conv_pitch_r;
  logic      [   AXI_ADDR_W-1:0] tile_stride_r;
  logic      [       SIZE_W-1:0] pass_words_r;  // Wp
  logic      [        IMG_W-1:0] if_words_r;
  logic                          idouble_r;
  logic      [              1:0] ce_log;
  logic                          odouble_r;
  logic                          rdouble_r;
  logic      [         SIZE_W:0] out_total;
  logic      [       SIZE_W-1:0] min_out_total;

  assign arith_state = state_r inside {CHK_DIV_G, CHK_DIV_MB, CHK_MUL_P, CHK_DIV_VP,
      CHK_MUL_IF_ROWS, CHK_MUL_IF, CHK_MUL_BSTRIDE, CHK_MUL_W, CHK_MUL_VSTRIDE, CHK_MUL_PSUM,
      CHK_MUL_OUT_ROWS, CHK_MUL_OUT, CHK_MUL_POOL_ROWS, CHK_MUL_POOL, CHK_MUL_TSTRIDE,
      CHK_MUL_PASS_ROWS, CHK_MUL_PASS};
  // A cancelled operation may still be running, so a new one waits for the
  // unit and ignores a completion it did not launch.
  assign unit_start = arith_state && !launched_r && !unit_busy;
  assign unit_finished = unit_done && launched_r;

  always_comb begin
    unit_divide = 1'b0;
    unit_a = '0;
    unit_b = '0;
    unique case (state_r)
      CHK_DIV_G: begin
        unit_divide = 1'b1;
        unit_a = A_W'(dec.c4);
        unit_b = B_W'(d.ce);
      end
      CHK_DIV_MB: begin
        unit_divide = 1'b1;
        unit_a = A_W'(dec.m4) + A_W'(d.p4) - A_W'(1);
        unit_b = B_W'(d.p4);
      end
      // Depthwise pairs are filter rows only.
      CHK_MUL_P: begin
        unit_a = (d.opcode == OP_DWCONV) ? A_W'(1) : A_W'(groups_r);
        unit_b = B_W'(d.r);
      end
      CHK_DIV_VP: begin
        unit_divide = 1'b1;
        unit_a = A_W'(pairs_r) + A_W'(d.rows) - A_W'(1);
        unit_b = B_W'(d.rows);
      end
      CHK_MUL_IF_ROWS: begin
        unit_a = dec.is_fc ? A_W'(d.tile_w) : A_W'(dec.rows_in);
        unit_b = dec.is_fc ? B_W'(1) : B_W'(dec.c4);
      end
      CHK_MUL_IF: begin
        unit_a = A_W'(partial_r);
        unit_b = B_W'(dec.ipitch);
      end
      CHK_MUL_BSTRIDE: begin
        unit_a = A_W'(pairs_r);
        unit_b = B_W'(dec.bw);
      end
      CHK_MUL_W: begin
        unit_a = A_W'(block_stride_r);
        unit_b = B_W'(blocks_r);
      end
      CHK_MUL_VSTRIDE: begin
        unit_a = A_W'(dec.bw);
        unit_b = B_W'(d.rows);
      end
      CHK_MUL_PSUM: begin
        unit_a = A_W'(dec.psum_per_col);
        unit_b = B_W'(d.cols);
      end
      CHK_MUL_OUT_ROWS: begin
        unit_a = A_W'(dec.crows);
        unit_b = B_W'(dec.opitch);
      end
      CHK_MUL_OUT: begin
        unit_a = A_W'(conv_pitch_r);
        unit_b = dec.is_fc ? d.tile_w : B_W'(dec.m4);
      end
      CHK_MUL_POOL_ROWS: begin
        unit_a = A_W'(d.tile_h);
        unit_b = B_W'(dec.m4);
      end
      CHK_MUL_POOL: begin
        unit_a = A_W'(partial_r);
        unit_b = B_W'(dec.ppitch);
      end
      CHK_MUL_TSTRIDE: begin
        unit_a = dec.is_fc ? d.out_batch_stride : d.out_row_stride;
        unit_b = dec.is_fc ? d.tile_w : d.tile_h;
      end
      CHK_MUL_PASS_ROWS: begin
        unit_a = (pairs_r < SIZE_W'(d.rows)) ? A_W'(pairs_r) : A_W'(d.rows);
        unit_b = B_W'(dec.bw);
      end
      CHK_MUL_PASS: begin
        unit_a = A_W'(partial_r);
        unit_b = (blocks_r < GROUPS_W'(d.cols)) ? B_W'(blocks_r) : B_W'(d.cols);
      end
      default: ;
    endcase
  end

  bz_cmd_muldiv #(
      .A_W  (A_W),
      .B_W  (B_W),
      .DIV_W(DIV_W)
  ) u_muldiv (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_start    (unit_start),
      .i_divide   (unit_divide),
      .i_a        (unit_a),
      .i_b        (unit_b),
      .o_busy     (unit_busy),
      .o_done     (unit_done),
      .o_result   (unit_result),
      .o_remainder(unit_remainder)
  );

  logic [SIZE_W-1:0] unit_sat;
  logic              fc_cover_ok;

  assign unit_sat = saturate(unit_result);

  // Every output word of an FC pass must be complete within the pass.
  assign fc_cover_ok = !dec.is_fc || dec.cols_p4_whole || (blocks_r <= GROUPS_W'(d.cols));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launched_r     <= 1'b0;
      groups_r       <= '0;
      blocks_r       <= '0;
      pairs_r        <= '0;
      partial_r      <= '0;
      min_ifmap_r    <= '0;
      min_weight_r   <= '0;
      min_psum_r     <= '0;
      min_out_r      <= '0;
      min_pool_r     <= '0;
      vpasses_r      <= '0;
      block_stride_r <= '0;
      vpass_stride_r <= '0;
      conv_pitch_r   <= '0;
      tile_stride_r  <= '0;
      pass_words_r   <= '0;
    end else begin
      if (state_r == CHK_RULES) begin
        pass_words_r <= '0;
      end

      if (i_cancel || unit_finished) begin
        launched_r <= 1'b0;
      end else if (unit_start) begin
        launched_r <= 1'b1;
      end

      if (unit_finished) begin
        unique case (state_r)
          CHK_DIV_G:         groups_r <= GROUPS_W'(unit_result);
          CHK_DIV_MB:        blocks_r <= GROUPS_W'(unit_result);
          CHK_MUL_P:         pairs_r <= unit_sat;
          CHK_MUL_IF_ROWS:   partial_r <= unit_sat;
          CHK_MUL_IF:        min_ifmap_r <= unit_sat;
          CHK_DIV_VP:        vpasses_r <= LAYER_PAIRS_W'(unit_result);
          CHK_MUL_BSTRIDE:   block_stride_r <= unit_sat;
          CHK_MUL_W:         min_weight_r <= unit_sat;
          CHK_MUL_VSTRIDE:   vpass_stride_r <= GLB_SIZE_W'(unit_sat);
          CHK_MUL_PSUM:      min_psum_r <= unit_sat;
          CHK_MUL_OUT_ROWS:  conv_pitch_r <= unit_sat;
          CHK_MUL_OUT:       min_out_r <= unit_sat;
          CHK_MUL_POOL_ROWS: partial_r <= unit_sat;
          CHK_MUL_POOL:      min_pool_r <= d.flags.pool ? unit_sat : '0;
          CHK_MUL_TSTRIDE:   tile_stride_r <= AXI_ADDR_W'(unit_result);
          CHK_MUL_PASS_ROWS: partial_r <= unit_sat;
          CHK_MUL_PASS:      pass_words_r <= unit_sat;
          default:           ;
        endcase
      end
    end
  end

  // WEIGHT RING
  // A streamed weight region is whole banks, at least three, and one more
  // than the largest pass needs.
  logic [      SLOT_W-1:0] ring_slots;
  logic [SLOT_RANGE_W-1:0] pass_slots;
  logic                    ring_ok;

  assign ring_slots = d.glb_weight.size[GLB_SIZE_W-1:GLB_BANK_ADDR_W];
  assign pass_slots = SLOT_RANGE_W'(((SIZE_W + 1)'(pass_words_r) + (SIZE_W + 1)'(GLB_BANK_WORDS - 1))
      >> GLB_BANK_ADDR_W);
  assign ring_ok = (d.glb_weight.base[GLB_BANK_ADDR_W-1:0] == '0)
      && (d.glb_weight.size[GLB_BANK_ADDR_W-1:0] == '0)
      && (d.glb_weight.size[DIM_W-1:GLB_SIZE_W] == '0)
      && (ring_slots >= SLOT_W'(3)) && (SLOT_RANGE_W'(ring_slots) > pass_slots);

  // REGIONS
  glb_region_t [NUM_REGIONS-1:0]             region;
  logic        [NUM_REGIONS-1:0]             region_used;
  logic        [NUM_REGIONS-1:0][SIZE_W-1:0] region_min;
  logic        [NUM_REGIONS-1:0][SIZE_W-1:0] region_end_r;
  logic        [NUM_REGIONS-1:0]             region_short;
  logic                                      several_passes;

  assign region[REGION_IFMAP] = d.glb_ifmap;
  assign region[REGION_WEIGHT] = d.glb_weight;
  assign region[REGION_PSUM0] = d.glb_psum0;
  assign region[REGION_PSUM1] = d.glb_psum1;
  assign region[REGION_PARAM] = d.glb_param;
  assign region[REGION_RESID] = d.glb_resid;
  assign region[REGION_OUT] = d.glb_out;

  assign several_passes = pairs_r > SIZE_W'(d.rows);
  assign out_total = (SIZE_W + 1)'(min_out_r) + (SIZE_W + 1)'(min_pool_r);
  assign min_out_total = out_total[SIZE_W] ? SIZE_SAT : out_total[SIZE_W-1:0];

  always_comb begin
    region_used = '1;
    region_used[REGION_PSUM0] = several_passes;
    region_used[REGION_PSUM1] = several_passes;
    region_used[REGION_RESID] = d.flags.residual;

    region_min[REGION_IFMAP] = min_ifmap_r;
    region_min[REGION_WEIGHT] = min_weight_r;
    region_min[REGION_PSUM0] = min_psum_r;
    region_min[REGION_PSUM1] = min_psum_r;
    region_min[REGION_PARAM] = SIZE_W'(dec.m4);
    region_min[REGION_RESID] = min_out_r;
    region_min[REGION_OUT] = min_out_total;

    for (int i = 0; i < NUM_REGIONS; i++) begin
      region_short[i] = SIZE_W'(region[i].size) < region_min[i];
    end
    if (d.flags.wstream) begin
      region_short[REGION_WEIGHT] = !ring_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_end_r <= '0;
    end else if (state_r == CHK_ENDS) begin
      for (int i = 0; i < NUM_REGIONS; i++) begin
        region_end_r[i] <= SIZE_W'(region[i].base) + SIZE_W'(region[i].size);
      end
    end
  end

  // DERIVED QUANTITIES
  // A region that holds two tile buffers is double buffered. The residual
  // buffer has the size of the convolution part of an output buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if_words_r <= '0;
      idouble_r  <= 1'b0;
      odouble_r  <= 1'b0;
      rdouble_r  <= 1'b0;
    end else begin
      if (state_r == CHK_RULES) begin
        if_words_r <= IMG_W'(((15'(dec.npos) << ce_log) + 15'd7) >> 3);
      end
      if (state_r == CHK_ENDS) begin
        idouble_r <= (SIZE_W + 1)'(d.glb_ifmap.size) >= {min_ifmap_r, 1'b0};
        odouble_r <= (SIZE_W + 1)'(d.glb_out.size) >= {min_out_total, 1'b0};
        rdouble_r <= (SIZE_W + 1)'(d.glb_resid.size) >= {min_out_r, 1'b0};
      end
    end
  end

  always_comb begin
    case (d.ce)
      4'd2:    ce_log = 2'd1;
      4'd4:    ce_log = 2'd2;
      4'd8:    ce_log = 2'd3;
      default: ce_log = 2'd0;
    endcase
  end

  assign o_derived.c4 = LAYER_GROUPS_W'(dec.c4);
  assign o_derived.m4 = LAYER_GROUPS_W'(dec.m4);
  assign o_derived.groups          = (d.opcode == OP_DWCONV) ? LAYER_GROUPS_W'(1) : LAYER_GROUPS_W'(groups_r);
  assign o_derived.blocks = LAYER_GROUPS_W'(blocks_r);
  assign o_derived.pairs = LAYER_PAIRS_W'(pairs_r);
  assign o_derived.vpasses = vpasses_r;
  assign o_derived.block_words = WBLK_WORDS_W'(dec.bw);
  assign o_derived.block_stride = GLB_SIZE_W'(block_stride_r);
  assign o_derived.vpass_stride = vpass_stride_r;
  assign o_derived.ipitch = IMG_W'(dec.ipitch);
  assign o_derived.opitch = IMG_W'(dec.opitch);
  assign o_derived.npos = dec.npos;
  assign o_derived.if_words = if_words_r;
  assign o_derived.ibuf_size = GLB_SIZE_W'(min_ifmap_r);
  assign o_derived.obuf_size = GLB_SIZE_W'(min_out_total);
  assign o_derived.conv_size = GLB_SIZE_W'(min_out_r);
  assign o_derived.conv_pitch = GLB_SIZE_W'(conv_pitch_r);
  assign o_derived.total_rows = d.flags.pool ? IMG_W'(dec.pool_e) : IMG_W'(d.e);
  assign o_derived.pool_f = IMG_W'(dec.pool_f);
  assign o_derived.pool_pitch = IMG_W'(dec.ppitch);
  assign o_derived.first_rows = dec.first_rows;
  assign o_derived.idouble = idouble_r;
  assign o_derived.odouble = odouble_r;
  assign o_derived.rdouble = rdouble_r;
  assign o_derived.out_tile_stride = tile_stride_r;
  assign o_derived.ring_slots = d.flags.wstream ? SLOT_W'(ring_slots) : '0;

  logic region_ok;
  logic overlap_free;

  always_comb begin
    region_ok = 1'b1;
    for (int i = 0; i < NUM_REGIONS; i++) begin
      if (region_used[i] && ((region_end_r[i] > GLB_LIMIT) || region_short[i])) begin
        region_ok = 1'b0;
      end
    end
  end

  always_comb begin
    overlap_free = 1'b1;
    for (int i = 0; i < NUM_REGIONS; i++) begin
      for (int j = i + 1; j < NUM_REGIONS; j++) begin
        if (region_used[i] && region_used[j]
            && (SIZE_W'(region[i].base) < region_end_r[j])
            && (SIZE_W'(region[j].base) < region_end_r[i])) begin
          overlap_free = 1'b0;
        end
      end
    end
  end

  // SEQUENCE
  logic     finish;
  illegal_e finish_detail;

  always_comb begin
    state_nxt = state_r;
    finish = 1'b0;
    finish_detail = ILL_NONE;

    unique case (state_r)
      CHK_IDLE:          if (i_start) state_nxt = CHK_DEC_A;
      CHK_DEC_A:         state_nxt = CHK_DEC_B;
      CHK_DEC_B:         state_nxt = CHK_DEC_C;
      CHK_DEC_C:         state_nxt = CHK_RULES;
      CHK_RULES: begin
        if (!dec.opcode_ok) begin
          finish = 1'b1;
          finish_detail = ILL_OPCODE;
        end else if (!dec.reserved_ok) begin
          finish = 1'b1;
          finish_detail = ILL_RESERVED;
        end else if (dec.is_fence) begin
          finish = 1'b1;
        end else if (!dec.dim_ok) begin
          finish = 1'b1;
          finish_detail = ILL_DIM;
        end else if (!dec.shape_ok) begin
          finish = 1'b1;
          finish_detail = ILL_SHAPE;
        end else if (!dec.fold_ok || !dec.pool_fold_ok) begin
          finish = 1'b1;
          finish_detail = ILL_FOLD;
        end else begin
          state_nxt = CHK_DIV_MB;
        end
      end
      CHK_DIV_MB:        if (unit_finished) state_nxt = CHK_DIV_G;
      CHK_DIV_G: begin
        if (unit_finished) begin
          if ((unit_remainder != '0) || !fc_cover_ok) begin
            finish = 1'b1;
            finish_detail = ILL_FOLD;
          end else if (!dec.spad_ok) begin
            finish = 1'b1;
            finish_detail = ILL_SPAD;
          end else begin
            state_nxt = CHK_MUL_P;
          end
        end
      end
      CHK_MUL_P:         if (unit_finished) state_nxt = CHK_DIV_VP;
      CHK_DIV_VP:        if (unit_finished) state_nxt = CHK_MUL_IF_ROWS;
      CHK_MUL_IF_ROWS:   if (unit_finished) state_nxt = CHK_MUL_IF;
      CHK_MUL_IF:        if (unit_finished) state_nxt = CHK_MUL_BSTRIDE;
      CHK_MUL_BSTRIDE:   if (unit_finished) state_nxt = CHK_MUL_W;
      CHK_MUL_W:         if (unit_finished) state_nxt = CHK_MUL_VSTRIDE;
      CHK_MUL_VSTRIDE:   if (unit_finished) state_nxt = CHK_MUL_PSUM;
      CHK_MUL_PSUM:      if (unit_finished) state_nxt = CHK_MUL_OUT_ROWS;
      CHK_MUL_OUT_ROWS:  if (unit_finished) state_nxt = CHK_MUL_OUT;
      CHK_MUL_OUT:       if (unit_finished) state_nxt = CHK_MUL_POOL_ROWS;
      CHK_MUL_POOL_ROWS: if (unit_finished) state_nxt = CHK_MUL_POOL;
      CHK_MUL_POOL:      if (unit_finished) state_nxt = CHK_MUL_TSTRIDE;
      CHK_MUL_TSTRIDE:   if (unit_finished) state_nxt = dec.is_fc ? CHK_MUL_PASS_ROWS : CHK_ENDS;
      CHK_MUL_PASS_ROWS: if (unit_finished) state_nxt = CHK_MUL_PASS;
      CHK_MUL_PASS:      if (unit_finished) state_nxt = CHK_ENDS;
      CHK_ENDS:          state_nxt = CHK_REGION;
      CHK_REGION: begin
        if (!region_ok) begin
          finish = 1'b1;
          finish_detail = ILL_REGION;
        end else begin
          state_nxt = CHK_OVERLAP;
        end
      end
      CHK_OVERLAP: begin
        finish = 1'b1;
        finish_detail = overlap_free ? ILL_NONE : ILL_OVERLAP;
      end
      default:           state_nxt = CHK_IDLE;
    endcase

    if (finish) begin
      state_nxt = CHK_IDLE;
    end
    if (i_cancel) begin
      state_nxt = CHK_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r  <= CHK_IDLE;
      done_r   <= 1'b0;
      legal_r  <= 1'b0;
      detail_r <= ILL_NONE;
    end else begin
      state_r <= state_nxt;
      done_r  <= finish && !i_cancel;
      if (finish) begin
        legal_r  <= finish_detail == ILL_NONE;
        detail_r <= finish_detail;
      end
    end
  end

  assign o_busy   = state_r != CHK_IDLE;
  assign o_done   = done_r;
  assign o_legal  = legal_r;
  assign o_detail = detail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> state_r == CHK_IDLE);

  a_unit_idle_on_launch :
  assert property (@(posedge clk) disable iff (!rst_n) unit_start |-> !unit_busy);

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) o_busy && !i_cancel && $past(
      o_busy
  ) |-> $stable(
      i_desc
  ));

  a_bw_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == CHK_MUL_W |-> dec.bw >= 5'd1 && dec.bw <= 5'd16);
`endif

endmodule
