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
    output logic                       o_avail,   // fields of a word can be read
    input  logic                       i_read,
    output logic                       o_rvalid,  // read fields, the cycle after the read
    output bz_ppu_meta_t               o_rmeta,
    input  logic                       i_depart,  // the oldest word leaves
    output glb_word_t                  o_data,    // data of the oldest word
    output logic         [COUNT_W-1:0] o_count
);

  localparam int RF_W = 64;
  localparam int RF_WORDS = 64;
  localparam int META_W = $bits(bz_ppu_meta_t);
  localparam int DATA_SLICES = GLB_WORD_W / RF_W;
  localparam int META_SLICES = (META_W + RF_W - 1) / RF_W;
  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int ROW_W = PTR_W - 1;

  typedef logic [META_SLICES*RF_W-1:0] meta_row_t;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // POINTERS
  // Consecutive entries alternate between two banks, so the two pushes of
  // one cycle always go to different banks. The fields of an entry are
  // read at the meta pointer when the finishing stage takes the entry, and
  // its data at the head pointer when the word leaves, so the entries
  // between the two pointers wait here and not in flops.
  logic      [  PTR_W-1:0]                 write_ptr_r;
  logic      [  PTR_W-1:0]                 meta_ptr_r;
  logic      [  PTR_W-1:0]                 head_ptr_r;
  logic      [  PTR_W-1:0]                 head_ptr_nxt;
  logic      [COUNT_W-1:0]                 count_r;
  logic      [COUNT_W-1:0]                 waiting_r;  // entries whose fields are not read
  logic      [        1:0]                 bank_write;
  logic      [        1:0][     ROW_W-1:0] bank_addr;
  logic      [        1:0][GLB_WORD_W-1:0] bank_data;
  meta_row_t [        1:0]                 bank_meta;
  logic      [  PTR_W-1:0]                 second_ptr;
  logic                                    first;  // the first push of the cycle is i_word[0]
  logic      [        1:0]                 pushes;

  assign first        = i_push[0];
  assign second_ptr   = write_ptr_r + PTR_W'(first);
  assign pushes       = 2'(i_push[0]) + 2'(i_push[1]);
  assign head_ptr_nxt = head_ptr_r + PTR_W'(i_depart);

  always_comb begin
    bank_write = '0;
    bank_addr  = '0;
    bank_data  = '0;
    bank_meta  = '0;
    if (i_push[0]) begin
      bank_write[write_ptr_r[0]] = 1'b1;
      bank_addr[write_ptr_r[0]]  = write_ptr_r[PTR_W-1:1];
      bank_data[write_ptr_r[0]]  = i_word[0].data;
      bank_meta[write_ptr_r[0]]  = meta_row_t'(i_word[0].meta);
    end
    if (i_push[1]) begin
      bank_write[second_ptr[0]] = 1'b1;
      bank_addr[second_ptr[0]]  = second_ptr[PTR_W-1:1];
      bank_data[second_ptr[0]]  = i_word[1].data;
      bank_meta[second_ptr[0]]  = meta_row_t'(i_word[1].meta);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      write_ptr_r <= '0;
      meta_ptr_r  <= '0;
      head_ptr_r  <= '0;
      count_r     <= '0;
      waiting_r   <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(pushes);
      meta_ptr_r  <= meta_ptr_r + PTR_W'(i_read);
      head_ptr_r  <= head_ptr_nxt;
      count_r     <= count_r + COUNT_W'(pushes) - COUNT_W'(i_depart);
      waiting_r   <= waiting_r + COUNT_W'(pushes) - COUNT_W'(i_read);
    end
  end

  // BANKS
  // The data macros are read in every cycle at the head the queue will
  // have after this cycle's departure, so the head's data is at the read
  // port whenever the word leaves. The read is dropped when it meets the
  // write of the same entry, which is written too late to leave in the
  // next cycle anyway.
  logic [1:0][GLB_WORD_W-1:0] bank_rdata;
  meta_row_t [1:0] bank_rmeta;

  // Enables are held low in reset, before the flops that drive them are known.
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic head_read;

    assign head_read = rst_n && head_ptr_nxt[0] == 1'(b) &&
        !(bank_write[b] && bank_addr[b] == head_ptr_nxt[PTR_W-1:1]);

    for (genvar s = 0; s < DATA_SLICES; s++) begin : gen_data
      bz_ram_rf_64x64 u_ram (
          .clk    (clk),
          .i_wen  (rst_n && bank_write[b]),
          .i_waddr(6'(bank_addr[b])),
          .i_wdata(bank_data[b][s*RF_W+:RF_W]),
          .i_wmask('1),
          .i_ren  (head_read),
          .i_raddr(6'(head_ptr_nxt[PTR_W-1:1])),
          .o_rdata(bank_rdata[b][s*RF_W+:RF_W])
      );
    end

    for (genvar s = 0; s < META_SLICES; s++) begin : gen_meta
      bz_ram_rf_64x64 u_ram (
          .clk    (clk),
          .i_wen  (rst_n && bank_write[b]),
          .i_waddr(6'(bank_addr[b])),
          .i_wdata(bank_meta[b][s*RF_W+:RF_W]),
          .i_wmask('1),
          .i_ren  (rst_n && i_read && meta_ptr_r[0] == 1'(b)),
          .i_raddr(6'(meta_ptr_r[PTR_W-1:1])),
          .o_rdata(bank_rmeta[b][s*RF_W+:RF_W])
      );
    end
  end

  // READ DATA
  logic returning_r;
  logic meta_bank_r;
  logic head_bank_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      returning_r <= 1'b0;
    end else begin
      returning_r <= i_read;
    end
  end

  always_ff @(posedge clk) begin
    meta_bank_r <= meta_ptr_r[0];
    head_bank_r <= head_ptr_nxt[0];
  end

  assign o_avail  = waiting_r != '0;
  assign o_rvalid = returning_r;
  assign o_rmeta  = bz_ppu_meta_t'(bank_rmeta[meta_bank_r][META_W-1:0]);
  assign o_data   = bank_rdata[head_bank_r];
  assign o_count  = count_r;

  // ASSERTIONS
  if (DEPTH % 2 != 0 || BANK_DEPTH > RF_WORDS || (1 << PTR_W) != DEPTH ||
      GLB_WORD_W % RF_W != 0) begin : gen_depth_check
    $error("bz_ppu_queue: DEPTH must be a power of two of at most 128");
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!clear_n)
      count_r + COUNT_W'(pushes) <= COUNT_W'(DEPTH) + COUNT_W'(i_depart));

  a_read_when_available :
  assert property (@(posedge clk) disable iff (!clear_n) i_read |-> waiting_r != '0);

  // A word leaves only after its fields have been read, and two cycles
  // after its push at the earliest, so its data is at the read port.
  a_depart_after_read :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_depart |-> count_r > waiting_r + COUNT_W'(returning_r));
`endif

endmodule
