// FIFO on two-port register-file macros, with its head in flops or at the macro output.
module bz_fifo_rf #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32,
    parameter bit FLOP_HEAD = 1'b1,  // flop output queue, else the macro read port
    parameter int OUT_DEPTH = 2,  // entries of the flop output queue, 1 or 2
    parameter int HEADS = 1,  // entries shown at once, 2 needs both output entries
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic [      HEADS-1:0] o_valid,  // bit i: entry i shown
    input  logic [      HEADS-1:0] i_ready,  // bit i: entry i taken, only with the ones below
    output logic [HEADS*WIDTH-1:0] o_data,   // oldest entry in the low bits
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int MACRO_W = 64;
  localparam int MACRO_WORDS = 64;
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PTR_W = $clog2(MACRO_WORDS);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [COLS*MACRO_W-1:0] wdata;
  logic [COLS*MACRO_W-1:0] rdata;
  logic [       PTR_W-1:0] wr_ptr_r;
  logic [       PTR_W-1:0] rd_ptr_r;
  logic [ COUNT_WIDTH-1:0] count_r;
  logic [ COUNT_WIDTH-1:0] count_nxt;
  logic                    full_r;
  logic                    push;
  logic                    pop;
  logic [             1:0] pops;
  logic                    store;
  logic                    fetch;
  logic [       PTR_W-1:0] raddr;

  // HANDSHAKE
  assign o_ready = !full_r;
  assign o_count = count_r;
  assign push    = i_valid && !full_r;
  assign pop     = o_valid[0] && i_ready[0];

  if (HEADS == 2) begin : gen_two_pops
    assign pops = 2'(pop) + 2'(pop && o_valid[1] && i_ready[1]);
  end else begin : gen_one_pop
    assign pops = 2'(pop);
  end

  // MACROS
  assign wdata = (COLS * MACRO_W)'(i_data);

  for (genvar c = 0; c < COLS; c++) begin : gen_col
    bz_ram_rf_64x64 u_ram (
        .clk    (clk),
        .i_wen  (store),
        .i_waddr(wr_ptr_r),
        .i_wdata(wdata[c*MACRO_W+:MACRO_W]),
        .i_wmask('1),
        .i_ren  (fetch),
        .i_raddr(raddr),
        .o_rdata(rdata[c*MACRO_W+:MACRO_W])
    );
  end

  if (COLS * MACRO_W > WIDTH) begin : gen_spare_bits
    logic unused_rdata_high;
    assign unused_rdata_high = ^rdata[COLS*MACRO_W-1:WIDTH];
  end

  // COUNT
  assign count_nxt = count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pops);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
      full_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      full_r  <= count_nxt == FULL_COUNT;
    end
  end

  if (FLOP_HEAD) begin : gen_flop_head
    localparam int STORED_W = PTR_W + 1;

    logic [STORED_W-1:0] stored_r;  // entries in the macros, read not yet issued
    logic fetch_r;  // macro read data arrives this cycle
    logic [WIDTH-1:0] queue_data_r[2];  // slot 1 unused with one output entry
    logic queue_head_r;
    logic [1:0] queue_count_r;
    logic [2:0] kept;  // queued after this cycle's pops, the read data included
    logic room;
    logic bypass;
    logic tail_slot;
    logic bypass_slot;

    assign raddr  = rd_ptr_r;

    // An entry goes straight to the output queue while the macros hold
    // nothing older, and into the macros otherwise. It may arrive together
    // with the read data of the macros, so the queue never runs empty while
    // an entry is stored and o_valid follows the count.
    assign kept   = 3'(queue_count_r) + 3'(fetch_r) - 3'(pops);
    assign room   = kept < 3'(OUT_DEPTH);
    assign bypass = push && (stored_r == '0) && room;
    assign store  = push && !bypass;
    assign fetch  = (stored_r != '0) && room;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_r      <= '0;
        rd_ptr_r      <= '0;
        stored_r      <= '0;
        fetch_r       <= 1'b0;
        queue_head_r  <= 1'b0;
        queue_count_r <= '0;
      end else begin
        wr_ptr_r      <= wr_ptr_r + PTR_W'(store);
        rd_ptr_r      <= rd_ptr_r + PTR_W'(fetch);
        stored_r      <= stored_r + STORED_W'(store) - STORED_W'(fetch);
        fetch_r       <= fetch;
        queue_head_r  <= (OUT_DEPTH == 2) && (queue_head_r ^ pops[0]);
        queue_count_r <= 2'(kept) + 2'(bypass);
      end
    end

    // OUTPUT QUEUE
    // Arrivals land behind the entries already queued, the read data first.
    assign tail_slot   = (OUT_DEPTH == 2) && (queue_head_r ^ queue_count_r[0]);
    assign bypass_slot = (OUT_DEPTH == 2) && (tail_slot ^ fetch_r);

    always_ff @(posedge clk) begin
      if (fetch_r) begin
        queue_data_r[tail_slot] <= rdata[WIDTH-1:0];
      end
      if (bypass) begin
        queue_data_r[bypass_slot] <= i_data;
      end
    end

    if (HEADS == 2) begin : gen_two_heads
      assign o_valid = {queue_count_r == 2'd2, queue_count_r != '0};
      assign o_data  = {queue_data_r[!queue_head_r], queue_data_r[queue_head_r]};
    end else begin : gen_one_head
      assign o_valid = queue_count_r != '0;
      assign o_data  = queue_data_r[queue_head_r];
    end

`ifndef SYNTHESIS
    a_out_depth :
    assert property (@(posedge clk) (OUT_DEPTH == 1 || OUT_DEPTH == 2) &&
        (HEADS == 1 || (HEADS == 2 && OUT_DEPTH == 2)));

    // With one output entry, or after a pop of two, the next head shows two
    // cycles after the pop.
    if (OUT_DEPTH == 2 && HEADS == 1) begin : gen_valid_check
      a_valid_follows_count :
      assert property (@(posedge clk) disable iff (!rst_n) o_valid[0] == (count_r != '0));
    end

    a_arrival_room :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(kept) <= OUT_DEPTH);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_r) <= OUT_DEPTH);

    a_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(count_r) == 32'(stored_r) + 32'(fetch_r) + 32'(queue_count_r));
`endif
  end else begin : gen_macro_head
    logic fresh_r;  // the youngest entry was written in the last cycle

    // Every entry is written to the macros, and the head is read in every
    // cycle at the address it will have after this cycle's pop. An entry
    // written in one cycle is read in the next and shows in the one after,
    // so the head needs no flops, and the full rate needs a depth of three.
    // The read is dropped when it meets the write of the same word, which
    // happens only when the FIFO is empty after this cycle.
    assign o_valid = HEADS'(count_r > COUNT_WIDTH'(fresh_r));
    assign o_data  = (HEADS * WIDTH)'(rdata[WIDTH-1:0]);
    assign raddr   = rd_ptr_r + PTR_W'(pop);
    assign store   = push;
    assign fetch   = !(push && raddr == wr_ptr_r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        fresh_r  <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(push);
        rd_ptr_r <= raddr;
        fresh_r  <= push;
      end
    end

`ifndef SYNTHESIS
    a_one_head :
    assert property (@(posedge clk) HEADS == 1);

    a_valid_lags_count :
    assert property (@(posedge clk) disable iff (!rst_n) o_valid == (count_r > COUNT_WIDTH'(fresh_r)));

    a_pointer_distance :
    assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_depth_fits :
  assert property (@(posedge clk) DEPTH >= 2 && DEPTH <= MACRO_WORDS);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full_r == (count_r == FULL_COUNT));

  logic stalled;
  assign stalled = o_valid[0] && !i_ready[0];

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> o_valid[0] && $stable(
      o_data[WIDTH-1:0]
  ));

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) i_ready[HEADS-1] |-> i_ready[0]);
`endif

endmodule
