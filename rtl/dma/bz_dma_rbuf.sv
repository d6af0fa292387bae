// Read data buffer of 512 AXI beats on two-port register-file macros.
module bz_dma_rbuf
  import bz_pkg::*;
#(
    localparam int DEPTH   = AXI_MAX_READS * AXI_MAX_BEATS,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = PTR_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  i_valid,  // the writer holds a credit for every beat
    input  logic [AXI_DATA_W-1:0] i_data,
    input  logic                  i_err,
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [AXI_DATA_W-1:0] o_data,
    output logic                  o_err,
    output logic                  o_empty
);

  localparam int MACRO_W = 64;
  localparam int MACRO_WORDS = 64;
  localparam int COLS = AXI_DATA_W / MACRO_W;
  localparam int ROWS = DEPTH / MACRO_WORDS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int WORD_W = $clog2(MACRO_WORDS);

  logic [     PTR_W-1:0] wr_ptr_r;
  logic [     PTR_W-1:0] rd_ptr_r;
  logic [   COUNT_W-1:0] stored_r;  // written and not yet read from the macros
  logic                  fetch_r;  // macro read data arrives this cycle
  logic [     ROW_W-1:0] fetch_row_r;
  logic                  fetch_err_r;
  logic                  err_r                                                 [DEPTH];

  logic [AXI_DATA_W-1:0] row_rdata                                             [ ROWS];
  logic                  fetch;
  logic                  pop;

  // OUTPUT QUEUE
  // Two registers hide the macro read latency at one beat per cycle.
  logic [AXI_DATA_W-1:0] queue_data_r                                          [    2];
  logic                  queue_err_r                                           [    2];
  logic                  queue_head_r;
  logic [           1:0] queue_count_r;

  assign o_valid = queue_count_r != '0;
  assign o_data  = queue_data_r[queue_head_r];
  assign o_err   = queue_err_r[queue_head_r];
  assign pop     = o_valid && i_ready;
  assign fetch   = (stored_r != '0) && (32'(queue_count_r) + 32'(fetch_r) < 32'd2 + 32'(pop));
  assign o_empty = (stored_r == '0) && !fetch_r && (queue_count_r == '0);

  // MACROS
  for (genvar r = 0; r < ROWS; r++) begin : gen_row
    for (genvar c = 0; c < COLS; c++) begin : gen_col
      bz_ram_rf_64x64 u_ram (
          .clk    (clk),
          .i_wen  (i_valid && (wr_ptr_r[PTR_W-1:WORD_W] == ROW_W'(r))),
          .i_waddr(wr_ptr_r[WORD_W-1:0]),
          .i_wdata(i_data[c*MACRO_W+:MACRO_W]),
          .i_ren  (fetch && (rd_ptr_r[PTR_W-1:WORD_W] == ROW_W'(r))),
          .i_raddr(rd_ptr_r[WORD_W-1:0]),
          .o_rdata(row_rdata[r][c*MACRO_W+:MACRO_W])
      );
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      stored_r      <= '0;
      fetch_r       <= 1'b0;
      queue_head_r  <= 1'b0;
      queue_count_r <= '0;
    end else begin
      wr_ptr_r      <= wr_ptr_r + PTR_W'(i_valid);
      rd_ptr_r      <= rd_ptr_r + PTR_W'(fetch);
      stored_r      <= stored_r + COUNT_W'(i_valid) - COUNT_W'(fetch);
      fetch_r       <= fetch;
      queue_head_r  <= queue_head_r ^ pop;
      queue_count_r <= queue_count_r + 2'(fetch_r) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (i_valid) begin
      err_r[wr_ptr_r] <= i_err;
    end
    if (fetch) begin
      fetch_row_r <= rd_ptr_r[PTR_W-1:WORD_W];
      fetch_err_r <= err_r[rd_ptr_r];
    end
    if (fetch_r) begin
      queue_data_r[queue_head_r^queue_count_r[0]] <= row_rdata[fetch_row_r];
      queue_err_r[queue_head_r^queue_count_r[0]]  <= fetch_err_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid |-> 32'(stored_r) + 32'(fetch_r) + 32'(queue_count_r) < 32'(DEPTH));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_r <= 2'd2);
`endif

endmodule
