// Write queue of finished output words in register-file macros.
module bz_ppu_queue
  import bz_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter  int DEPTH   = 128,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_flush,
    input  logic         [        1:0] i_push,
    input  bz_ppu_word_t [        1:0] i_word,
    output logic                       o_avail,   // a word can be read
    input  logic                       i_read,
    output logic                       o_rvalid,  // read data, the cycle after the read
    output bz_ppu_word_t               o_rword,
    output logic         [COUNT_W-1:0] o_count
);

  localparam int RF_W = 64;
  localparam int RF_WORDS = 64;
  localparam int WORD_W = $bits(bz_ppu_word_t);
  localparam int SLICES = (WORD_W + RF_W - 1) / RF_W;
  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int ROW_W = PTR_W - 1;

  typedef logic [SLICES*RF_W-1:0] row_t;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // POINTERS
  // Consecutive entries alternate between two banks, so the two pushes of
  // one cycle always go to different banks.
  logic [  PTR_W-1:0]            write_ptr_r;
  logic [  PTR_W-1:0]            read_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic [        1:0]            bank_write;
  logic [        1:0][ROW_W-1:0] bank_addr;
  row_t [        1:0]            bank_data;
  logic [  PTR_W-1:0]            second_ptr;
  logic                          first;  // the first push of the cycle is i_word[0]
  logic                          read;
  logic [        1:0]            pushes;

  assign first      = i_push[0];
  assign second_ptr = write_ptr_r + PTR_W'(first);
  assign pushes     = 2'(i_push[0]) + 2'(i_push[1]);

  always_comb begin
    bank_write = '0;
    bank_addr  = '0;
    bank_data  = '0;
    if (i_push[0]) begin
      bank_write[write_ptr_r[0]] = 1'b1;
      bank_addr[write_ptr_r[0]]  = write_ptr_r[PTR_W-1:1];
      bank_data[write_ptr_r[0]]  = row_t'(i_word[0]);
    end
    if (i_push[1]) begin
      bank_write[second_ptr[0]] = 1'b1;
      bank_addr[second_ptr[0]]  = second_ptr[PTR_W-1:1];
      bank_data[second_ptr[0]]  = row_t'(i_word[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(pushes);
      read_ptr_r  <= read_ptr_r + PTR_W'(read);
      count_r     <= count_r + COUNT_W'(pushes) - COUNT_W'(read);
    end
  end

  // BANKS
  row_t [1:0] bank_rdata;

  // Enables are held low in reset, before the flops that drive them are known.
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    for (genvar s = 0; s < SLICES; s++) begin : gen_slice
      bz_ram_rf_64x64 u_ram (
          .clk    (clk),
          .i_wen  (rst_n && bank_write[b]),
          .i_waddr(6'(bank_addr[b])),
          .i_wdata(bank_data[b][s*RF_W+:RF_W]),
          .i_wmask('1),
          .i_ren  (rst_n && read && read_ptr_r[0] == 1'(b)),
          .i_raddr(6'(read_ptr_r[PTR_W-1:1])),
          .o_rdata(bank_rdata[b][s*RF_W+:RF_W])
      );
    end
  end

  // READ DATA
  logic returning_r;
  logic return_bank_r;

  assign read = i_read;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      returning_r <= 1'b0;
    end else begin
      returning_r <= read;
    end
  end

  always_ff @(posedge clk) begin
    return_bank_r <= read_ptr_r[0];
  end

  assign o_avail  = count_r != '0;
  assign o_rvalid = returning_r;
  assign o_rword  = bz_ppu_word_t'(bank_rdata[return_bank_r][WORD_W-1:0]);
  assign o_count  = count_r;

  // ASSERTIONS
  if (DEPTH % 2 != 0 || BANK_DEPTH > RF_WORDS || (1 << PTR_W) != DEPTH) begin : gen_depth_check
    $error("bz_ppu_queue: DEPTH must be a power of two of at most 128");
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!clear_n)
      count_r + COUNT_W'(pushes) <= COUNT_W'(DEPTH) + COUNT_W'(read));

  a_read_when_available :
  assert property (@(posedge clk) disable iff (!clear_n) i_read |-> count_r != '0);
`endif

endmodule
