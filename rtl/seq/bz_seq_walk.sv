// Tile walker over the tiles of a layer, with the products of each tile.
module bz_seq_walk
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int TILE_WIDTH = 16,
    parameter int PROD_WIDTH = 12,
    parameter int A_WIDTH    = 14,
    parameter int STEPS      = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    // Only the shape, tiling and pooling fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bz_layer_t                  i_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [     IMG_W-1:0] i_total_rows,  // E, or Ep with POOL
    input logic      [PROD_WIDTH-1:0] i_products_m1, // B - 1 of a batched FC layer

    // TILE SEQUENCE
    input  logic i_clear,  // back to tile 0 of product 0
    input  logic i_next,   // on to the next tile
    input  logic i_start,  // work out the current tile and its products
    output logic o_done,   // pulse as the last product is taken

    // PRODUCTS
    // Operands of step k may use the tile and the products of earlier steps.
    input  logic [STEPS-1:0][  A_WIDTH-1:0] i_mul_a,
    input  logic [STEPS-1:0][SEQ_ROW_W-1:0] i_mul_b,
    output logic [STEPS-1:0][  A_WIDTH-1:0] o_product,

    output logic         [TILE_WIDTH-1:0] o_tile,          // counted over the whole layer
    output logic         [ SEQ_ROW_W-1:0] o_p0,            // first tile row, pooled with POOL
    output logic                          o_last_product,
    output bz_seq_tile_t                  o_rows
);

  localparam int STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;

  typedef enum logic [1:0] {
    WK_IDLE,
    WK_WINDOW,
    WK_MUL,
    WK_MUL_WAIT
  } walk_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  bz_desc_t                                  desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      fc;
  logic        [ SEQ_ROW_W-1:0]              tile_step;
  walk_state_e                               state_r;
  logic        [    STEP_W-1:0]              step_r;
  logic                                      step_last;
  logic        [TILE_WIDTH-1:0]              tile_r;
  logic        [ SEQ_ROW_W-1:0]              p0_r;
  logic        [PROD_WIDTH-1:0]              product_r;
  logic                                      window_busy;
  logic                                      mul_start;
  logic                                      mul_busy;
  logic        [   A_WIDTH-1:0]              mul_product;
  logic        [     STEPS-1:0][A_WIDTH-1:0] tile_products_r;

  assign desc = i_layer.desc;
  assign fc = (desc.opcode == OP_FC);

  // A width tile of a fully connected layer runs through the window as Nt
  // rows of one position each, so e0 is its first position and rows_out
  // its Nt.
  assign tile_step = fc ? SEQ_ROW_W'(desc.tile_w) : SEQ_ROW_W'(desc.tile_h);
  assign o_last_product = !fc || (product_r == i_products_m1);
  assign o_tile = tile_r;
  assign o_p0 = p0_r;

  // TILE AND PRODUCT COUNTERS
  // Tiles are counted over the whole layer, so tile buffers keep alternating
  // from one product to the next.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      tile_r    <= '0;
      p0_r      <= '0;
      product_r <= '0;
    end else if (i_next) begin
      tile_r <= tile_r + 1'b1;
      p0_r   <= p0_r + tile_step;
      if (o_rows.last) begin
        p0_r      <= '0;
        product_r <= product_r + 1'b1;
      end
    end
  end

  // TILE WINDOW
  bz_seq_tile #(
      .ROW_WIDTH(SEQ_ROW_W)
  ) u_tile (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (i_start),
      .i_p0         (p0_r),
      .i_total      (fc ? SEQ_ROW_W'(desc.n) : SEQ_ROW_W'(i_total_rows)),
      .i_e          (fc ? SEQ_ROW_W'(desc.n) : SEQ_ROW_W'(desc.e)),
      .i_h          (fc ? SEQ_ROW_W'(desc.n) : SEQ_ROW_W'(desc.h)),
      .i_tile_h     (tile_step),
      .i_u          (desc.u),
      .i_r          (desc.r),
      .i_pad_top    (desc.pad_top),
      .i_pool       (desc.flags.pool),
      .i_pool_window(desc.pool_window[1:0]),
      .i_pool_stride(desc.pool_stride),
      .i_pool_pad   (desc.pool_pad),
      .o_busy       (window_busy),
      .o_e0         (o_rows.e0),
      .o_h0         (o_rows.h0),
      .o_rows_out   (o_rows.rows_out),
      .o_span       (o_rows.span),
      .o_y_lo       (o_rows.y_lo),
      .o_y_hi       (o_rows.y_hi),
      .o_rows_in    (o_rows.rows_in),
      .o_tile_rows  (o_rows.tile_rows),
      .o_top_pad    (o_rows.top_pad),
      .o_last       (o_rows.last)
  );

  // PRODUCT STEPS
  // Each step starts the multiplier for one cycle and waits for it, as the
  // window does before the first step.
  assign step_last = (step_r == STEP_W'(STEPS - 1));
  assign mul_start = (state_r == WK_MUL);
  assign o_done = (state_r == WK_MUL_WAIT) && !mul_busy && step_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= WK_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        WK_IDLE: begin
          if (i_start) begin
            state_r <= WK_WINDOW;
          end
        end
        WK_WINDOW: begin
          if (!window_busy) begin
            state_r <= WK_MUL;
            step_r  <= '0;
          end
        end
        WK_MUL:  state_r <= WK_MUL_WAIT;
        WK_MUL_WAIT: begin
          if (!mul_busy) begin
            state_r <= step_last ? WK_IDLE : WK_MUL;
            step_r  <= step_last ? '0 : step_r + 1'b1;
          end
        end
        default: state_r <= WK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == WK_MUL_WAIT && !mul_busy) begin
      tile_products_r[step_r] <= mul_product;
    end
  end

  assign o_product = tile_products_r;

  bz_seq_mul #(
      .A_WIDTH(A_WIDTH),
      .B_WIDTH(SEQ_ROW_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_start  (mul_start),
      .i_a      (i_mul_a[step_r]),
      .i_b      (i_mul_b[step_r]),
      .o_busy   (mul_busy),
      .o_product(mul_product)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> state_r == WK_IDLE);

  a_next_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_next |-> state_r == WK_IDLE && !i_start);

  a_step_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(step_r) < STEPS);
`endif

endmodule
