// Per-layer quantities derived once from the descriptor over about a hundred cycles.
module bz_seq_layer
  import bz_pkg::*;
  import bz_desc_pkg::*;
#(
    parameter int COUNT_WIDTH = 12,
    parameter int PAIR_WIDTH  = 14
) (
    input logic clk,
    input logic rst_n,
    input logic i_start,
    // Only some descriptor fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bz_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_done,
    output logic [COUNT_WIDTH-1:0] o_c4,
    output logic [COUNT_WIDTH-1:0] o_m4,
    output logic [COUNT_WIDTH-1:0] o_groups,  // G = C4 / ce, 1 for DWCONV
    output logic [COUNT_WIDTH-1:0] o_blocks,  // MB = ceil(M4 / p4)
    output logic [PAIR_WIDTH-1:0] o_pairs,  // P = G R
    output logic [PAIR_WIDTH-1:0] o_vpasses,  // ceil(P / rows)
    output logic [WBLK_WORDS_W-1:0] o_block_words,  // Bw
    output glb_size_t o_block_stride,  // P Bw
    output glb_size_t o_vpass_stride,  // rows Bw
    output logic [IMG_W-1:0] o_ipitch,
    output logic [IMG_W-1:0] o_opitch,
    output logic [IMG_W-1:0] o_npos,
    output logic [IMG_W-1:0] o_if_words,
    output glb_size_t o_ibuf_size,
    output glb_size_t o_obuf_size,
    output logic o_idouble,
    output logic o_odouble,
    output logic [IMG_W-1:0] o_total_rows,  // tile rows of the layer, E or Ep
    output logic [IMG_W-1:0] o_pool_f,  // Fp
    output logic [IMG_W-1:0] o_pool_pitch,  // ceil(Fp / 8)
    output glb_size_t o_conv_size,  // convolution part of an output buffer
    output glb_size_t o_conv_pitch,  // crows opitch, the group pitch with POOL
    output logic o_rdouble,
    output logic [AXI_ADDR_W-1:0] o_out_tile_stride,
    output logic [COUNT_WIDTH-1:0] o_early_blocks,  // blocks of the first pass, 1 or 2
    output logic o_weight_split,  // one load per weight block
    output logic o_ifmap_split  // one load per group of tile 0
);

  localparam int MUL_A_WIDTH = AXI_ADDR_W;
  localparam int MUL_B_WIDTH = DIM_W;
  localparam int DIV_WIDTH = COUNT_WIDTH + 2;

  typedef enum logic [4:0] {
    STEP_GROUPS,
    STEP_BLOCKS,
    STEP_PAIRS,
    STEP_VPASSES,
    STEP_TAPS,
    STEP_BLOCK_SIZE,
    STEP_BLOCK_STRIDE,
    STEP_VPASS_STRIDE,
    STEP_SPAN,
    STEP_ENTRIES,
    STEP_WINDOW,
    STEP_IROWS,
    STEP_IBUF,
    STEP_OROWS,
    STEP_OBUF,
    STEP_PROWS,
    STEP_PBUF,
    STEP_OUT_STRIDE,
    STEP_FINISH,
    STEP_DONE
  } step_e;

  step_e                        step_r;
  logic                         waiting_r;
  logic                         done_r;
  logic                         is_div;
  logic                         launch;
  logic                         unit_busy;

  logic      [ MUL_A_WIDTH-1:0] mul_a;
  logic      [ MUL_B_WIDTH-1:0] mul_b;
  logic                         mul_busy;
  logic      [ MUL_A_WIDTH-1:0] product;
  logic      [   DIV_WIDTH-1:0] div_n;
  logic      [   DIV_WIDTH-1:0] div_d;
  logic                         div_busy;
  logic      [   DIV_WIDTH-1:0] quotient;
  logic      [   DIV_WIDTH-1:0] remainder;

  logic      [ COUNT_WIDTH-1:0] c4;
  logic      [ COUNT_WIDTH-1:0] m4;
  logic      [ COUNT_WIDTH-1:0] groups_r;
  logic      [ COUNT_WIDTH-1:0] blocks_r;
  logic      [  PAIR_WIDTH-1:0] pairs_r;
  logic      [  PAIR_WIDTH-1:0] vpasses_r;
  logic      [             7:0] taps_r;  // S ce
  logic      [            10:0] block_size_r;  // p4 S ce
  logic      [WBLK_WORDS_W-1:0] block_words;
  glb_size_t                    block_stride_r;
  glb_size_t                    vpass_stride_r;
  logic                         depthwise;
  logic      [       IMG_W-1:0] ipitch;
  logic      [       IMG_W-1:0] opitch;
  logic      [       IMG_W-1:0] npos_r;
  logic      [       IMG_W-1:0] if_words_r;
  logic      [       DIM_W-1:0] window_r;  // stored rows of a full tile
  logic      [ MUL_A_WIDTH-1:0] scratch_r;
  logic      [ MUL_A_WIDTH-1:0] ibuf_size_r;
  logic      [ MUL_A_WIDTH-1:0] obuf_size_r;
  logic                         idouble_r;
  logic                         odouble_r;
  logic      [       DIM_W-1:0] crows;  // convolution rows of a tile buffer
  logic      [       DIM_W-1:0] pool_e;
  logic      [       DIM_W-1:0] pool_f;
  logic      [       IMG_W-1:0] pool_pitch;
  logic      [ MUL_A_WIDTH-1:0] conv_pitch_r;
  logic      [ MUL_A_WIDTH-1:0] conv_size_r;
  logic                         rdouble_r;
  logic      [  AXI_ADDR_W-1:0] out_tile_stride_r;
  logic      [ MUL_A_WIDTH-1:0] window_sum;
  logic      [       DIM_W-1:0] first_rows;

  // CONSTANT SHAPES
  assign c4 = COUNT_WIDTH'((i_desc.c + 16'd3) >> 2);
  assign m4 = COUNT_WIDTH'((i_desc.m + 16'd3) >> 2);
  assign ipitch = IMG_W'((i_desc.w + DIM_W'(i_desc.pad_left) + 16'd7) >> 3);
  assign opitch = IMG_W'((i_desc.f + 16'd7) >> 3);
  // A depthwise block holds four bytes per tap.
  assign depthwise = (i_desc.opcode == OP_DWCONV);
  always_comb begin
    if (depthwise) begin
      block_words = WBLK_WORDS_W'((block_size_r + 11'd7) >> 3);
    end else if (i_desc.flags.w4) begin
      block_words = WBLK_WORDS_W'((block_size_r + 11'd3) >> 2);
    end else begin
      block_words = WBLK_WORDS_W'((block_size_r + 11'd1) >> 1);
    end
  end

  // POOLED SHAPE
  // A tile of tile_h pooled rows holds (tile_h - 1) stride + window
  // convolution rows. The stride is 1 or 2, so the divisions are shifts.
  always_comb begin
    if (!i_desc.flags.pool) begin
      crows = i_desc.tile_h;
    end else if (i_desc.pool_stride == 2'd2) begin
      crows = ((i_desc.tile_h - 1'b1) << 1) + DIM_W'(i_desc.pool_window);
    end else begin
      crows = i_desc.tile_h - 1'b1 + DIM_W'(i_desc.pool_window);
    end
  end

  assign pool_e = ((i_desc.pool_stride == 2'd2) ?
      (i_desc.e + DIM_W'({i_desc.pool_pad, 1'b0}) - DIM_W'(i_desc.pool_window)) >> 1 :
      i_desc.e + DIM_W'({i_desc.pool_pad, 1'b0}) - DIM_W'(i_desc.pool_window)) + 1'b1;
  assign pool_f = ((i_desc.pool_stride == 2'd2) ?
      (i_desc.f + DIM_W'({i_desc.pool_pad, 1'b0}) - DIM_W'(i_desc.pool_window)) >> 1 :
      i_desc.f + DIM_W'({i_desc.pool_pad, 1'b0}) - DIM_W'(i_desc.pool_window)) + 1'b1;
  assign pool_pitch = IMG_W'((pool_f + 16'd7) >> 3);

  // STEP OPERANDS
  always_comb begin
    is_div = 1'b0;
    mul_a  = '0;
    mul_b  = '0;
    div_n  = '0;
    div_d  = DIV_WIDTH'(1);
    case (step_r)
      STEP_GROUPS: begin
        is_div = 1'b1;
        div_n  = DIV_WIDTH'(c4);
        div_d  = DIV_WIDTH'(i_desc.ce);
      end
      STEP_BLOCKS: begin
        is_div = 1'b1;
        div_n  = DIV_WIDTH'(m4) + DIV_WIDTH'(i_desc.p4) - 1'b1;
        div_d  = DIV_WIDTH'(i_desc.p4);
      end
      STEP_PAIRS: begin
        mul_a = MUL_A_WIDTH'(groups_r);
        mul_b = MUL_B_WIDTH'(i_desc.r);
      end
      STEP_VPASSES: begin
        is_div = 1'b1;
        div_n  = DIV_WIDTH'(pairs_r) + DIV_WIDTH'(i_desc.rows) - 1'b1;
        div_d  = DIV_WIDTH'(i_desc.rows);
      end
      STEP_TAPS: begin
        mul_a = MUL_A_WIDTH'(i_desc.s);
        mul_b = MUL_B_WIDTH'(i_desc.ce);
      end
      STEP_BLOCK_SIZE: begin
        mul_a = MUL_A_WIDTH'(taps_r);
        mul_b = MUL_B_WIDTH'(i_desc.p4);
      end
      STEP_BLOCK_STRIDE: begin
        mul_a = MUL_A_WIDTH'(pairs_r);
        mul_b = MUL_B_WIDTH'(block_words);
      end
      STEP_VPASS_STRIDE: begin
        mul_a = MUL_A_WIDTH'(block_words);
        mul_b = MUL_B_WIDTH'(i_desc.rows);
      end
      STEP_SPAN: begin
        mul_a = MUL_A_WIDTH'(i_desc.f - 1'b1);
        mul_b = MUL_B_WIDTH'(i_desc.u);
      end
      STEP_ENTRIES: begin
        mul_a = MUL_A_WIDTH'(npos_r);
        mul_b = MUL_B_WIDTH'(i_desc.ce);
      end
      STEP_WINDOW: begin
        mul_a = MUL_A_WIDTH'(crows - 1'b1);
        mul_b = MUL_B_WIDTH'(i_desc.u);
      end
      STEP_IROWS: begin
        mul_a = MUL_A_WIDTH'(window_r);
        mul_b = MUL_B_WIDTH'(ipitch);
      end
      STEP_IBUF: begin
        mul_a = scratch_r;
        mul_b = MUL_B_WIDTH'(c4);
      end
      STEP_OROWS: begin
        mul_a = MUL_A_WIDTH'(crows);
        mul_b = MUL_B_WIDTH'(opitch);
      end
      STEP_OBUF: begin
        mul_a = conv_pitch_r;
        mul_b = MUL_B_WIDTH'(m4);
      end
      STEP_PROWS: begin
        mul_a = i_desc.flags.pool ? MUL_A_WIDTH'(i_desc.tile_h) : '0;
        mul_b = MUL_B_WIDTH'(pool_pitch);
      end
      STEP_PBUF: begin
        mul_a = scratch_r;
        mul_b = MUL_B_WIDTH'(m4);
      end
      STEP_OUT_STRIDE: begin
        mul_a = MUL_A_WIDTH'(i_desc.out_row_stride);
        mul_b = i_desc.tile_h;
      end
      default: ;
    endcase
  end

  // STEP CONTROL
  assign unit_busy = mul_busy || div_busy;
  assign launch    = !waiting_r && (step_r < STEP_FINISH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_r    <= STEP_DONE;
      waiting_r <= 1'b0;
    end else if (i_start) begin
      step_r    <= STEP_GROUPS;
      waiting_r <= 1'b0;
    end else if (launch) begin
      waiting_r <= 1'b1;
    end else if (waiting_r && !unit_busy) begin
      waiting_r <= 1'b0;
      step_r    <= step_e'(step_r + 1'b1);
    end else if (step_r == STEP_FINISH) begin
      step_r <= STEP_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      done_r <= 1'b0;
    end else if (step_r == STEP_FINISH) begin
      done_r <= 1'b1;
    end
  end

  assign o_done = done_r;

  bz_seq_mul #(
      .A_WIDTH(MUL_A_WIDTH),
      .B_WIDTH(MUL_B_WIDTH)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_start  (launch && !is_div),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_product(product)
  );

  bz_seq_div #(
      .WIDTH(DIV_WIDTH)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_start    (launch && is_div),
      .i_dividend (div_n),
      .i_divisor  (div_d),
      .o_busy     (div_busy),
      .o_quotient (quotient),
      .o_remainder(remainder)
  );

  // RESULTS
  assign window_sum = product + MUL_A_WIDTH'(i_desc.r);

  always_ff @(posedge clk) begin
    if (waiting_r && !unit_busy) begin
      case (step_r)
        STEP_GROUPS:       groups_r <= depthwise ? COUNT_WIDTH'(1) : COUNT_WIDTH'(quotient);
        STEP_BLOCKS:       blocks_r <= COUNT_WIDTH'(quotient);
        STEP_PAIRS:        pairs_r <= PAIR_WIDTH'(product);
        STEP_VPASSES:      vpasses_r <= PAIR_WIDTH'(quotient);
        STEP_TAPS:         taps_r <= 8'(product);
        STEP_BLOCK_SIZE:   block_size_r <= 11'(product);
        STEP_BLOCK_STRIDE: block_stride_r <= GLB_SIZE_W'(product);
        STEP_VPASS_STRIDE: vpass_stride_r <= GLB_SIZE_W'(product);
        STEP_SPAN:         npos_r <= IMG_W'(product) + IMG_W'(i_desc.s);
        STEP_ENTRIES:      if_words_r <= IMG_W'((product + 40'd7) >> 3);
        STEP_WINDOW: begin
          window_r <= (window_sum < MUL_A_WIDTH'(i_desc.h)) ? DIM_W'(window_sum) : i_desc.h;
        end
        STEP_IROWS:        scratch_r <= product;
        STEP_IBUF:         ibuf_size_r <= product;
        STEP_OROWS:        conv_pitch_r <= product;
        STEP_OBUF:         conv_size_r <= product;
        STEP_PROWS:        scratch_r <= product;
        STEP_PBUF:         obuf_size_r <= conv_size_r + product;
        STEP_OUT_STRIDE:   out_tile_stride_r <= product;
        default:           ;
      endcase
    end
  end

  // DOUBLE BUFFERING
  always_ff @(posedge clk) begin
    if (step_r == STEP_FINISH) begin
      idouble_r <= ({ibuf_size_r, 1'b0} <= (MUL_A_WIDTH + 1)'(i_desc.glb_ifmap.size));
      odouble_r <= ({obuf_size_r, 1'b0} <= (MUL_A_WIDTH + 1)'(i_desc.glb_out.size));
      rdouble_r <= ({conv_size_r, 1'b0} <= (MUL_A_WIDTH + 1)'(i_desc.glb_resid.size));
    end
  end

  // SPLIT LOADS
  // The first horizontal pass spans two blocks when it has more jobs than
  // tile 0 has rows. A pass over more blocks than that waits for the late
  // ones.
  assign first_rows = (crows < i_desc.e) ? crows : i_desc.e;
  assign o_early_blocks = (blocks_r > COUNT_WIDTH'(1) && DIM_W'(i_desc.cols) > first_rows) ?
      COUNT_WIDTH'(2) : COUNT_WIDTH'(1);

  // A load split at a 32-byte boundary reads exactly the beats of the
  // unsplit transfer, so weights and the first tile are split only where
  // every piece starts on such a boundary.
  assign o_weight_split = (i_desc.weight_addr_lo[4:0] == '0) && (blocks_r > COUNT_WIDTH'(1));
  assign o_ifmap_split  = (i_desc.ifmap_addr_lo[4:0] == '0) && (i_desc.if_group_stride[4:0] == '0)
                       && (c4 > COUNT_WIDTH'(1));

  // OUTPUTS
  assign o_c4 = c4;
  assign o_m4 = m4;
  assign o_groups = groups_r;
  assign o_blocks = blocks_r;
  assign o_pairs = pairs_r;
  assign o_vpasses = vpasses_r;
  assign o_block_words = block_words;
  assign o_block_stride = block_stride_r;
  assign o_vpass_stride = vpass_stride_r;
  assign o_ipitch = ipitch;
  assign o_opitch = opitch;
  assign o_npos = npos_r;
  assign o_if_words = if_words_r;
  assign o_ibuf_size = GLB_SIZE_W'(ibuf_size_r);
  assign o_obuf_size = GLB_SIZE_W'(obuf_size_r);
  assign o_idouble = idouble_r;
  assign o_odouble = odouble_r;
  assign o_total_rows = IMG_W'(i_desc.flags.pool ? pool_e : i_desc.e);
  assign o_pool_f = IMG_W'(pool_f);
  assign o_pool_pitch = pool_pitch;
  assign o_conv_size = GLB_SIZE_W'(conv_size_r);
  assign o_conv_pitch = GLB_SIZE_W'(conv_pitch_r);
  assign o_rdouble = rdouble_r;
  assign o_out_tile_stride = out_tile_stride_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_groups_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_r && !unit_busy && step_r == STEP_GROUPS |-> remainder == '0);

  a_block_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_done |-> o_block_words >= 1 && o_block_words <= 16);

  a_buffers_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_done |-> ibuf_size_r <= MUL_A_WIDTH'(i_desc.glb_ifmap.size)
              && obuf_size_r <= MUL_A_WIDTH'(i_desc.glb_out.size));
`endif

endmodule
