// Synchronous flop FIFO of any depth with a registered full flag.
module bz_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 2,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam logic [PTR_WIDTH-1:0] LAST_SLOT = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] slot_r[DEPTH];
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic full_r;
  logic empty_r;
  logic push;
  logic pop;

  // HANDSHAKE
  assign o_ready = !full_r;
  assign o_valid = !empty_r;
  assign o_data = slot_r[rd_ptr_r];
  assign o_count = count_r;

  assign push = i_valid && !full_r;
  assign pop = i_ready && !empty_r;

  // POINTERS
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
    end

    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= (count_nxt == FULL_COUNT);
      empty_r  <= (count_nxt == '0);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      slot_r[wr_ptr_r] <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((2 ** COUNT_WIDTH) - 1 > DEPTH) begin : gen_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_r <= FULL_COUNT);
  end

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_r == (count_r == FULL_COUNT));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty_r == (count_r == '0));

  if ((2 ** PTR_WIDTH) > DEPTH) begin : gen_pointer_range
    a_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_r <= LAST_SLOT && rd_ptr_r <= LAST_SLOT);
  end

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr_r == rd_ptr_r) == (empty_r || full_r));

  logic stalled;
  assign stalled = o_valid && !i_ready;

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> o_valid && $stable(o_data));
`endif

endmodule
