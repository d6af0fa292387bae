// Output rows, padded rows and stored ifmap rows of one output-row tile.
module bz_seq_tile
  import bz_pkg::*;
#(
    parameter int ROW_WIDTH = 14
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 i_start,
    input  logic [ROW_WIDTH-1:0] i_e0,        // first output row of the tile
    input  logic [ROW_WIDTH-1:0] i_h0,        // its padded row, e0 * U
    input  logic [ROW_WIDTH-1:0] i_e,
    input  logic [ROW_WIDTH-1:0] i_h,
    input  logic [ROW_WIDTH-1:0] i_tile_h,
    input  logic [ STRIDE_W-1:0] i_u,
    input  logic [ KERNEL_W-1:0] i_r,
    input  logic [    PAD_W-1:0] i_pad_top,
    output logic                 o_busy,
    output logic [ROW_WIDTH-1:0] o_rows_out,  // output rows Et
    output logic [ROW_WIDTH-1:0] o_span,      // (Et - 1) * U
    output logic [ROW_WIDTH-1:0] o_y_lo,      // first stored image row
    output logic [ROW_WIDTH-1:0] o_y_hi,      // last stored image row
    output logic [ROW_WIDTH-1:0] o_rows_in,   // stored rows
    output logic                 o_last       // tile ends at row E
);

  localparam int STAGES = 4;

  logic [   STAGES-1:0] stage_r;
  logic [ROW_WIDTH-1:0] e0_r;
  logic [ROW_WIDTH-1:0] h0_r;
  logic [ROW_WIDTH-1:0] remaining;
  logic [ROW_WIDTH-1:0] rows_out_r;
  logic [ROW_WIDTH-1:0] span_r;
  logic [ROW_WIDTH-1:0] span_nxt;
  logic [ROW_WIDTH-1:0] y_lo_r;
  logic [ROW_WIDTH-1:0] y_hi_r;
  logic [ROW_WIDTH-1:0] y_end;
  logic [ROW_WIDTH-1:0] rows_in_r;
  logic [ROW_WIDTH-1:0] below;  // kernel rows under the first one, less the top padding
  logic                 last_r;

  assign o_busy     = (stage_r != '0);
  assign o_rows_out = rows_out_r;
  assign o_span     = span_r;
  assign o_y_lo     = y_lo_r;
  assign o_y_hi     = y_hi_r;
  assign o_rows_in  = rows_in_r;
  assign o_last     = last_r;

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
      e0_r <= i_e0;
      h0_r <= i_h0;
    end
  end

  // STAGE 1
  assign remaining = i_e - e0_r;

  always_ff @(posedge clk) begin
    if (stage_r[0]) begin
      if (remaining <= i_tile_h) begin
        rows_out_r <= remaining;
        last_r     <= 1'b1;
      end else begin
        rows_out_r <= i_tile_h;
        last_r     <= 1'b0;
      end
      y_lo_r <= (h0_r > ROW_WIDTH'(i_pad_top)) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;
    end
  end

  // STAGE 2
  always_comb begin
    case (i_u)
      3'd2:    span_nxt = (rows_out_r - 1'b1) << 1;
      3'd3:    span_nxt = ((rows_out_r - 1'b1) << 1) + (rows_out_r - 1'b1);
      3'd4:    span_nxt = (rows_out_r - 1'b1) << 2;
      default: span_nxt = rows_out_r - 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage_r[1]) begin
      span_r <= span_nxt;
    end
  end

  // STAGE 3
  // Padding is below the kernel size, so the last kernel row of every
  // output row lies at or below the top padding and y_end never wraps.
  assign below = ROW_WIDTH'(i_r) - 1'b1 - ROW_WIDTH'(i_pad_top);
  assign y_end = h0_r + span_r + below;

  always_ff @(posedge clk) begin
    if (stage_r[2]) begin
      y_hi_r <= (y_end < i_h) ? y_end : i_h - 1'b1;
    end
  end

  // STAGE 4
  always_ff @(posedge clk) begin
    if (stage_r[3]) begin
      rows_in_r <= y_hi_r - y_lo_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !o_busy);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) stage_r[3] |-> y_hi_r >= y_lo_r);
`endif

endmodule
