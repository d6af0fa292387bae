// Decode stages of the legality check: field rules and small products.
module bz_cmd_check_decode
  import bz_pkg::*;
  import bz_desc_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          i_step_a,
    input  logic          i_step_b,
    input  logic          i_step_c,
    input  bz_desc_t      i_desc,
    output check_decode_t o_decode
);

  localparam int GROUPS_W = LAYER_GROUPS_W;

  // Products by a factor of at most four bits (strides, p4, ce and S).
  function automatic logic [20:0] shift_add(input logic [16:0] value, input logic [3:0] factor);
    logic [20:0] wide;
    wide = 21'(value);
    return (factor[0] ? wide : '0) + (factor[1] ? wide << 1 : '0)
        + (factor[2] ? wide << 2 : '0) + (factor[3] ? wide << 3 : '0);
  endfunction

  bz_desc_t d;
  assign d = i_desc;

  // STAGE A
  logic                       a_opcode_ok;
  logic                       a_is_fence;
  logic                       a_reserved_ok;
  logic                       a_dim_ok;
  logic                       a_fold_ok;
  logic signed [        17:0] a_num_e;
  logic signed [        17:0] a_num_f;
  logic signed [        16:0] a_e_m1;
  logic signed [        16:0] a_f_m1;
  logic        [GROUPS_W-1:0] a_c4;
  logic        [GROUPS_W-1:0] a_m4;
  logic        [        16:0] a_tile_h_m1;
  logic signed [        17:0] a_pool_num_e;  // E + 2 pad - window
  logic signed [        17:0] a_pool_num_f;
  logic        [         6:0] a_p4_s;
  logic        [         7:0] a_ce_s;
  logic        [         8:0] a_ipitch;
  logic        [         8:0] a_opitch;
  logic                       a_is_fc;
  logic                       a_cols_p4_whole;  // cols p4 is a multiple of 8

  logic                       opcode_known;
  logic                       fence_clean;
  logic                       reserved_zero;
  logic                       dim_ok;
  logic                       fold_ok;
  logic        [         2:0] cols_p4_low;

  assign cols_p4_low = 3'(shift_add(17'(d.cols), 4'(d.p4)));
  assign opcode_known = d.opcode inside {OP_CONV, OP_DWCONV, OP_FC, OP_FENCE};
  assign reserved_zero = (d.reserved_w15 == '0) && (d.reserved_w8 == '0) && (d.reserved_w6b == '0) && (d.reserved_w6a == '0)
      && (d.reserved_w6p == 1'b0) && (d.reserved_w5 == '0) && (d.reserved_w4 == '0)
      && (d.flags.reserved == '0) && (d.reserved_w0 == '0)
      && ((d.opcode == OP_FC)
          || ({d.out_mat_stride, d.weight_mat_stride, d.if_mat_stride} == '0));
  assign fence_clean = (d[DESC_W-1:32] == '0) && (d[31:17] == '0) && (d[15:8] == '0);


  always_comb begin
    dim_ok = (d.c >= 16'd1) && (d.c <= 16'(MAX_CHANNELS))
        && (d.m >= 16'd1) && (d.m <= 16'(MAX_CHANNELS))
        && (d.h >= 16'd1) && (d.h <= 16'(MAX_IMAGE))
        && (d.w >= 16'd1) && (d.w <= 16'(MAX_IMAGE))
        && (d.n >= 16'd1)
        && (d.r >= 4'd1) && (d.r <= 4'(MAX_KERNEL))
        && (d.s >= 4'd1) && (d.s <= 4'(MAX_KERNEL))
        && (d.u >= 3'd1) && (d.u <= 3'(MAX_STRIDE))
        && (d.pad_top <= 4'd7) && (d.pad_bottom <= 4'd7)
        && (d.pad_left <= 4'd7) && (d.pad_right <= 4'd7)
        && (d.pad_top < d.r) && (d.pad_bottom < d.r)
        && (d.pad_left < d.s) && (d.pad_right < d.s);

    // Batched products and streamed weights belong to FC only.
    if (d.opcode != OP_FC) begin
      dim_ok = dim_ok && (d.b1 == '0) && !d.flags.wstream;
    end

    // Pooling follows convolutions only and never a residual add.
    if (d.flags.pool) begin
      dim_ok = dim_ok && (d.opcode inside {OP_CONV, OP_DWCONV}) && !d.flags.residual
          && (d.pool_window inside {4'd2, 4'd3}) && (d.pool_stride inside {2'd1, 2'd2});
    end

    if (d.opcode inside {OP_CONV, OP_DWCONV}) begin
      dim_ok = dim_ok && (d.n == 16'd1);
    end
    if (d.opcode == OP_DWCONV) begin
      dim_ok = dim_ok && (d.m == d.c) && !d.flags.w4;
    end
    if (d.opcode == OP_FC) begin
      dim_ok = dim_ok && (d.h == 16'd1) && (d.w == 16'd1) && (d.e == 16'd1) && (d.f == 16'd1)
          && (d.r == 4'd1) && (d.s == 4'd1) && (d.u == 3'd1)
          && ({d.pad_top, d.pad_bottom, d.pad_left, d.pad_right} == '0);
    end
  end

  always_comb begin
    fold_ok = (d.p4 >= 3'd1) && (d.p4 <= 3'(MAX_P4))
        && (d.ce inside {4'd1, 4'd2, 4'd4, 4'd8})
        && (d.rows >= 5'd1) && (32'(d.rows) <= ARRAY_ROWS)
        && (d.cols >= 5'd1) && (32'(d.cols) <= ARRAY_COLS)
        && (d.tile_h >= 16'd1);
    if (!d.flags.pool) begin
      fold_ok = fold_ok && (d.tile_h <= d.e);
    end
    if (d.opcode == OP_DWCONV) begin
      fold_ok = fold_ok && (d.p4 == 3'd1) && (d.ce == 4'd1);
    end
    if (d.opcode == OP_FC) begin
      fold_ok = fold_ok && (d.tile_h == 16'd1) && (d.tile_w >= 16'd1) && (d.tile_w <= d.n);
    end else begin
      fold_ok = fold_ok && (d.tile_w == d.f);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_opcode_ok     <= 1'b0;
      a_is_fence      <= 1'b0;
      a_reserved_ok   <= 1'b0;
      a_dim_ok        <= 1'b0;
      a_fold_ok       <= 1'b0;
      a_num_e         <= '0;
      a_num_f         <= '0;
      a_e_m1          <= '0;
      a_f_m1          <= '0;
      a_c4            <= '0;
      a_m4            <= '0;
      a_tile_h_m1     <= '0;
      a_pool_num_e    <= '0;
      a_pool_num_f    <= '0;
      a_p4_s          <= '0;
      a_ce_s          <= '0;
      a_ipitch        <= '0;
      a_opitch        <= '0;
      a_is_fc         <= 1'b0;
      a_cols_p4_whole <= 1'b0;
    end else if (i_step_a) begin
      a_opcode_ok     <= opcode_known;
      a_is_fence      <= d.opcode == OP_FENCE;
      a_reserved_ok   <= reserved_zero && ((d.opcode != OP_FENCE) || fence_clean);
      a_dim_ok        <= dim_ok;
      a_fold_ok       <= fold_ok;
      a_num_e         <= 18'(d.h) + 18'(d.pad_top) + 18'(d.pad_bottom) - 18'(d.r);
      a_num_f         <= 18'(d.w) + 18'(d.pad_left) + 18'(d.pad_right) - 18'(d.s);
      a_e_m1          <= 17'(d.e) - 17'sd1;
      a_f_m1          <= 17'(d.f) - 17'sd1;
      a_c4            <= GROUPS_W'((17'(d.c) + 17'd3) >> 2);
      a_m4            <= GROUPS_W'((17'(d.m) + 17'd3) >> 2);
      a_tile_h_m1     <= 17'(d.tile_h) - 17'd1;
      a_pool_num_e    <= 18'(d.e) + 18'({d.pool_pad, 1'b0}) - 18'(d.pool_window);
      a_pool_num_f    <= 18'(d.f) + 18'({d.pool_pad, 1'b0}) - 18'(d.pool_window);
      a_p4_s          <= 7'(shift_add(17'(d.s), 4'(d.p4)));
      a_ce_s          <= 8'(shift_add(17'(d.s), d.ce));
      a_is_fc         <= d.opcode == OP_FC;
      a_cols_p4_whole <= cols_p4_low == 3'd0;
      // An FC position is a row of C4 entries and an output position a row of M4.
      if (d.opcode == OP_FC) begin
        a_ipitch <= 9'((17'(d.c) + 17'd31) >> 5);
        a_opitch <= 9'((17'(d.m) + 17'd31) >> 5);
      end else begin
        a_ipitch <= 9'((17'(d.pad_left) + 17'(d.w) + 17'd7) >> 3);
        a_opitch <= 9'((17'(d.f) + 17'd7) >> 3);
      end
    end
  end

  // STAGE B
  logic [17:0] b_prod_e;
  logic [17:0] b_prod_f;
  logic [19:0] b_rows_raw;
  logic [10:0] b_p4_s_ce;
  logic [ 7:0] b_ce_s_m1;
  logic [19:0] b_tile_w_p4;
  logic [16:0] b_pool_e;  // Ep
  logic [16:0] b_pool_f;  // Fp
  logic        b_pool_fits;  // E and F cover one window
  logic [16:0] b_crows;  // convolution rows of a tile buffer
  logic [16:0] pool_crows;

  // With POOL a tile of tile_h pooled rows holds (tile_h - 1) stride + window
  // convolution rows.
  assign pool_crows = d.flags.pool ?
      ((d.pool_stride == 2'd2) ? a_tile_h_m1 << 1 : a_tile_h_m1) + 17'(d.pool_window) :
      a_tile_h_m1 + 17'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_prod_e    <= '0;
      b_prod_f    <= '0;
      b_rows_raw  <= '0;
      b_p4_s_ce   <= '0;
      b_ce_s_m1   <= '0;
      b_tile_w_p4 <= '0;
      b_pool_e    <= '0;
      b_pool_f    <= '0;
      b_pool_fits <= 1'b0;
      b_crows     <= '0;
    end else if (i_step_b) begin
      b_prod_e <= 18'(shift_add(a_e_m1[16:0], 4'(d.u)));
      b_prod_f <= 18'(shift_add(a_f_m1[16:0], 4'(d.u)));
      b_rows_raw <= 20'(shift_add(pool_crows - 17'd1, 4'(d.u))) + 20'(d.r);
      b_p4_s_ce <= 11'(shift_add(17'(a_p4_s), d.ce));
      b_ce_s_m1 <= a_ce_s - 8'(d.ce);
      b_tile_w_p4 <= 20'(shift_add(17'(d.tile_w), 4'(d.p4)));
      b_pool_e <= ((d.pool_stride == 2'd2) ? 17'(a_pool_num_e >>> 1) : 17'(a_pool_num_e)) + 17'd1;
      b_pool_f <= ((d.pool_stride == 2'd2) ? 17'(a_pool_num_f >>> 1) : 17'(a_pool_num_f)) + 17'd1;
      b_pool_fits <= !a_pool_num_e[17] && !a_pool_num_f[17];
      b_crows <= pool_crows;
    end
  end

  // STAGE C
  logic               c_shape_ok;
  logic               c_spad_ok;
  logic        [11:0] c_rows_in;
  logic        [ 4:0] c_bw;
  logic        [12:0] c_psum_per_col;
  logic               c_pool_fold_ok;
  logic        [ 8:0] c_ppitch;
  logic        [11:0] c_npos;  // (F - 1) U + S
  logic        [11:0] c_first_rows;

  logic signed [18:0] rest_e;
  logic signed [18:0] rest_f;
  logic               shape_ok;
  logic        [11:0] rows_in;

  // E - 1 is the floor of num_e / U exactly when num_e - (E - 1) U lies in [0, U).
  assign rest_e = 19'(a_num_e) - $signed({1'b0, b_prod_e});
  assign rest_f = 19'(a_num_f) - $signed({1'b0, b_prod_f});
  assign shape_ok = !a_num_e[17] && !a_num_f[17] && !a_e_m1[16] && !a_f_m1[16]
      && !rest_e[18] && !rest_f[18] && (rest_e[17:0] < 18'(d.u)) && (rest_f[17:0] < 18'(d.u));
  assign rows_in = (b_rows_raw < 20'(d.h)) ? 12'(b_rows_raw) : 12'(d.h);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_shape_ok     <= 1'b0;
      c_spad_ok      <= 1'b0;
      c_rows_in      <= '0;
      c_bw           <= '0;
      c_psum_per_col <= '0;
      c_pool_fold_ok <= 1'b0;
      c_ppitch       <= '0;
      c_npos         <= '0;
      c_first_rows   <= '0;
    end else if (i_step_c) begin
      c_npos <= (d.opcode == OP_FC) ? 12'(d.tile_w) : 12'(b_prod_f) + 12'(d.s);
      c_first_rows <= (b_crows < 17'(d.e)) ? 12'(b_crows) : 12'(d.e);
      c_shape_ok <= shape_ok && (!d.flags.pool || b_pool_fits);
      c_pool_fold_ok <= !d.flags.pool || (17'(d.tile_h) <= b_pool_e);
      c_ppitch <= 9'((b_pool_f + 17'd7) >> 3);
      c_spad_ok <= (b_p4_s_ce <= (d.flags.w4 ? 11'd64 : 11'd32)) && (b_ce_s_m1 <= 8'd12)
          && (a_ce_s <= 8'd16);
      c_rows_in <= rows_in;
      // A depthwise block holds four bytes per tap.
      if (d.opcode == OP_DWCONV) begin
        c_bw <= 5'((b_p4_s_ce + 11'd7) >> 3);
      end else if (d.flags.w4) begin
        c_bw <= 5'((b_p4_s_ce + 11'd3) >> 2);
      end else begin
        c_bw <= 5'((b_p4_s_ce + 11'd1) >> 1);
      end
      c_psum_per_col <= 13'((b_tile_w_p4 + 20'd1) >> 1);
    end
  end

  // OUTPUTS
  assign o_decode.opcode_ok = a_opcode_ok;
  assign o_decode.is_fence = a_is_fence;
  assign o_decode.reserved_ok = a_reserved_ok;
  assign o_decode.dim_ok = a_dim_ok;
  assign o_decode.fold_ok = a_fold_ok;
  assign o_decode.is_fc = a_is_fc;
  assign o_decode.cols_p4_whole = a_cols_p4_whole;
  assign o_decode.c4 = a_c4;
  assign o_decode.m4 = a_m4;
  assign o_decode.ipitch = a_ipitch;
  assign o_decode.opitch = a_opitch;
  assign o_decode.crows = b_crows;
  assign o_decode.pool_e = b_pool_e;
  assign o_decode.pool_f = b_pool_f;
  assign o_decode.shape_ok = c_shape_ok;
  assign o_decode.spad_ok = c_spad_ok;
  assign o_decode.rows_in = c_rows_in;
  assign o_decode.bw = c_bw;
  assign o_decode.psum_per_col = c_psum_per_col;
  assign o_decode.pool_fold_ok = c_pool_fold_ok;
  assign o_decode.ppitch = c_ppitch;
  assign o_decode.npos = c_npos;
  assign o_decode.first_rows = c_first_rows;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({i_step_a, i_step_b, i_step_c}));

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (i_step_b || i_step_c) |-> $stable(i_desc));
`endif

endmodule
