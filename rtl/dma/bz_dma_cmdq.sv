// Command queue on register-file macros with a single output register.
module bz_dma_cmdq #(
    parameter  int WIDTH   = 64,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int MACRO_W = 64;
  localparam int MACRO_WORDS = 64;
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PTR_W = $clog2(MACRO_WORDS);
  localparam int STORED_W = PTR_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [COLS*MACRO_W-1:0] wdata;
  logic [COLS*MACRO_W-1:0] rdata;
  logic [       PTR_W-1:0] wr_ptr_r;
  logic [       PTR_W-1:0] rd_ptr_r;
  logic [    STORED_W-1:0] stored_r;  // entries in the macros, read not yet issued
  logic                    fetch_r;  // macro read data arrives this cycle
  logic [     COUNT_W-1:0] count_r;
  logic                    full_r;
  logic                    out_valid_r;
  logic [       WIDTH-1:0] out_data_r;

  logic                    push;
  logic                    pop;
  logic                    out_free;
  logic                    bypass;
  logic                    store;
  logic                    fetch;
  logic [     COUNT_W-1:0] count_nxt;

  // HANDSHAKE
  // Commands are taken at most every other cycle, so one output register
  // is enough. An entry reaches it from the macros one cycle after the read,
  // or straight from the input when the macros hold nothing older.
  assign o_ready = !full_r;
  assign o_valid = out_valid_r;
  assign o_data = out_data_r;
  assign o_count = count_r;

  assign push = i_valid && !full_r;
  assign pop = out_valid_r && i_ready;
  assign out_free = (!out_valid_r || pop) && !fetch_r;
  assign bypass = push && (stored_r == '0) && out_free;
  assign store = push && !bypass;
  assign fetch = (stored_r != '0) && out_free;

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
        .i_raddr(rd_ptr_r),
        .o_rdata(rdata[c*MACRO_W+:MACRO_W])
    );
  end

  if (COLS * MACRO_W > WIDTH) begin : gen_spare_bits
    logic unused_rdata_high;
    assign unused_rdata_high = ^rdata[COLS*MACRO_W-1:WIDTH];
  end

  // POINTERS
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      stored_r    <= '0;
      fetch_r     <= 1'b0;
      count_r     <= '0;
      full_r      <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(store);
      rd_ptr_r <= rd_ptr_r + PTR_W'(fetch);
      stored_r <= stored_r + STORED_W'(store) - STORED_W'(fetch);
      fetch_r  <= fetch;
      count_r  <= count_nxt;
      full_r   <= count_nxt == FULL_COUNT;
      if (fetch_r || bypass) begin
        out_valid_r <= 1'b1;
      end else if (pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (fetch_r) begin
      out_data_r <= rdata[WIDTH-1:0];
    end else if (bypass) begin
      out_data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_depth_fits :
  assert property (@(posedge clk) DEPTH >= 1 && DEPTH <= MACRO_WORDS);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_r) == 32'(stored_r) + 32'(fetch_r) + 32'(out_valid_r));

  a_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_r |-> !out_valid_r || pop);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
