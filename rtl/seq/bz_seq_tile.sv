// Convolution rows, padded rows and stored ifmap rows of one output-row tile.
module bz_seq_tile
  import bz_pkg::*;
#(
    parameter int ROW_WIDTH = 14
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 i_start,
    input  logic [ROW_WIDTH-1:0] i_p0,           // first tile row, pooled with POOL
    input  logic [ROW_WIDTH-1:0] i_total,        // tile rows of the layer, E or Ep
    input  logic [ROW_WIDTH-1:0] i_e,
    input  logic [ROW_WIDTH-1:0] i_h,
    input  logic [ROW_WIDTH-1:0] i_tile_h,
    input  logic [ STRIDE_W-1:0] i_u,
    input  logic [ KERNEL_W-1:0] i_r,
    input  logic [    PAD_W-1:0] i_pad_top,
    input  logic                 i_pool,
    input  logic [          1:0] i_pool_window,
    input  logic [          1:0] i_pool_stride,
    input  logic                 i_pool_pad,
    output logic                 o_busy,
    output logic [ROW_WIDTH-1:0] o_e0,           // first convolution row
    output logic [ROW_WIDTH-1:0] o_h0,           // its padded row, e0 * U
    output logic [ROW_WIDTH-1:0] o_rows_out,     // convolution rows Et
    output logic [ROW_WIDTH-1:0] o_span,         // (Et - 1) * U
    output logic [ROW_WIDTH-1:0] o_y_lo,         // first stored image row
    output logic [ROW_WIDTH-1:0] o_y_hi,         // last stored image row
    output logic [ROW_WIDTH-1:0] o_rows_in,      // stored rows
    output logic [ROW_WIDTH-1:0] o_tile_rows,    // rows of the tile, pooled with POOL
    output logic                 o_top_pad,      // first pooling window starts above row 0
    output logic                 o_last          // tile ends at the last row
);

  localparam int STAGES = 7;

  logic [   STAGES-1:0] stage_r;
  logic [ROW_WIDTH-1:0] p0_r;
  logic [ROW_WIDTH-1:0] remaining;
  logic [ROW_WIDTH-1:0] tile_rows_r;
  logic                 last_r;
  logic [ROW_WIDTH-1:0] start_r;
  logic [ROW_WIDTH-1:0] start_nxt;
  logic [ROW_WIDTH-1:0] end_nxt;
  logic [ROW_WIDTH-1:0] end_raw_r;
  logic [ROW_WIDTH-1:0] end_r;
  logic [ROW_WIDTH-1:0] e0_r;
  logic                 top_pad_r;
  logic [ROW_WIDTH-1:0] h0_r;
  logic [ROW_WIDTH-1:0] rows_out_r;
  logic [ROW_WIDTH-1:0] y_lo_r;
  logic [ROW_WIDTH-1:0] span_r;
  logic [ROW_WIDTH-1:0] y_hi_r;
  logic [ROW_WIDTH-1:0] y_end;
  logic [ROW_WIDTH-1:0] rows_in_r;
  logic [ROW_WIDTH-1:0] below;  // kernel rows under the first one, less the top padding

  // Multiplies by U, 1 to 4.
  function automatic logic [ROW_WIDTH-1:0] times_u(logic [ROW_WIDTH-1:0] value,
                                                   logic [STRIDE_W-1:0] factor);
    case (factor)
      3'd2:    return value << 1;
      3'd3:    return (value << 1) + value;
      3'd4:    return value << 2;
      default: return value;
    endcase
  endfunction

  assign o_busy      = (stage_r != '0);
  assign o_e0        = e0_r;
  assign o_h0        = h0_r;
  assign o_rows_out  = rows_out_r;
  assign o_span      = span_r;
  assign o_y_lo      = y_lo_r;
  assign o_y_hi      = y_hi_r;
  assign o_rows_in   = rows_in_r;
  assign o_tile_rows = tile_rows_r;
  assign o_top_pad   = top_pad_r;
  assign o_last      = last_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_start};
    end
  end

  // STAGE 0
  always_ff @(posedge clk) begin
    if (i_start) begin
      p0_r <= i_p0;
    end
  end

  // STAGE 1
  assign remaining = i_total - p0_r;

  always_ff @(posedge clk) begin
    if (stage_r[0]) begin
      if (remaining <= i_tile_h) begin
        tile_rows_r <= remaining;
        last_r      <= 1'b1;
      end else begin
        tile_rows_r <= i_tile_h;
        last_r      <= 1'b0;
      end
    end
  end

  // STAGE 2
  // A pooled tile covers convolution rows p0 stride - pad to
  // (p0 + q - 1) stride - pad + window - 1, before the clip to the image.
  assign start_nxt = (i_pool && i_pool_stride == 2'd2) ? p0_r << 1 : p0_r;
  assign end_nxt = !i_pool ? p0_r + tile_rows_r - 1'b1 :
      (i_pool_stride == 2'd2) ? ((p0_r + tile_rows_r - 1'b1) << 1) + ROW_WIDTH'(i_pool_window) - 1'b1 :
      p0_r + tile_rows_r + ROW_WIDTH'(i_pool_window) - ROW_WIDTH'(2);

  always_ff @(posedge clk) begin
    if (stage_r[1]) begin
      start_r   <= start_nxt;
      end_raw_r <= end_nxt;
    end
  end

  // STAGE 3
  always_ff @(posedge clk) begin
    if (stage_r[2]) begin
      top_pad_r <= i_pool && i_pool_pad && (start_r == '0);
      if (i_pool && i_pool_pad) begin
        e0_r <= (start_r != '0) ? start_r - 1'b1 : '0;
      end else begin
        e0_r <= start_r;
      end
      end_r <= (i_pool && i_pool_pad) ? end_raw_r - 1'b1 : end_raw_r;
    end
  end

  // STAGE 4
  always_ff @(posedge clk) begin
    if (stage_r[3]) begin
      rows_out_r <= ((end_r < i_e) ? end_r : i_e - 1'b1) - e0_r + 1'b1;
      h0_r       <= times_u(e0_r, i_u);
    end
  end

  // STAGE 5
  always_ff @(posedge clk) begin
    if (stage_r[4]) begin
      span_r <= times_u(rows_out_r - 1'b1, i_u);
      y_lo_r <= (h0_r > ROW_WIDTH'(i_pad_top)) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;
    end
  end

  // STAGE 6
  // Padding is below the kernel size, so the last kernel row of every
  // output row lies at or below the top padding and y_end never wraps.
  assign below = ROW_WIDTH'(i_r) - 1'b1 - ROW_WIDTH'(i_pad_top);
  assign y_end = h0_r + span_r + below;

  always_ff @(posedge clk) begin
    if (stage_r[5]) begin
      y_hi_r <= (y_end < i_h) ? y_end : i_h - 1'b1;
    end
  end

  // STAGE 7
  always_ff @(posedge clk) begin
    if (stage_r[6]) begin
      rows_in_r <= y_hi_r - y_lo_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !o_busy);

  a_tile_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) stage_r[1] |-> tile_rows_r != '0);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_r[6] |-> y_hi_r >= y_lo_r && rows_out_r != '0 && e0_r < i_e);
`endif

endmodule
