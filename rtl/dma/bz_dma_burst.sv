// Walks the chunks of a DMA command and merges them into INCR bursts inside 512-byte blocks.
module bz_dma_burst
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter int USER_W = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         i_flush,
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  bz_dma_cmd_t                  i_cmd,
    input  logic        [    USER_W-1:0] i_user,
    output logic                         o_burst_valid,
    input  logic                         i_burst_ready,
    output logic        [AXI_ADDR_W-1:0] o_burst_addr,      // first byte, not aligned
    output logic        [ AXI_LEN_W-1:0] o_burst_len,
    output logic                         o_burst_cmd_last,
    output logic        [    USER_W-1:0] o_burst_user,
    output logic                         o_idle
);

  // A 16-beat block is 512 bytes. Bursts never cross one, so they never cross 4 KiB.
  localparam int BLOCK_BYTES = AXI_MAX_BEATS * AXI_STRB_W;
  localparam int BLOCK_W = $clog2(BLOCK_BYTES);
  localparam int BEAT_W = $clog2(AXI_STRB_W);
  localparam int SEG_W = BLOCK_W + 1;

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // CHUNKS
  logic                  chunk_valid;
  logic                  chunk_ready;
  addr_t                 chunk_addr;
  logic  [DMA_LEN_W-1:0] chunk_len;
  logic                  chunk_cmd_last;
  logic                  chunk_next_contig;
  logic  [   USER_W-1:0] chunk_user;
  logic                  unused_chunk_row_first;
  logic                  unused_chunk_row_last;
  logic                  unused_chunk_step_last;
  logic                  unused_chunk_cmd_first;
  logic                  walk_idle;

  bz_dma_agen #(
      .USER_W(USER_W)
  ) u_agen (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_flush            (i_flush),
      .i_cmd_valid        (i_cmd_valid),
      .o_cmd_ready        (o_cmd_ready),
      .i_cmd              (i_cmd),
      .i_user             (i_user),
      .o_chunk_valid      (chunk_valid),
      .i_chunk_ready      (chunk_ready),
      .o_chunk_addr       (chunk_addr),
      .o_chunk_len        (chunk_len),
      .o_chunk_row_first  (unused_chunk_row_first),
      .o_chunk_row_last   (unused_chunk_row_last),
      .o_chunk_step_last  (unused_chunk_step_last),
      .o_chunk_cmd_first  (unused_chunk_cmd_first),
      .o_chunk_cmd_last   (chunk_cmd_last),
      .o_chunk_next_contig(chunk_next_contig),
      .o_chunk_user       (chunk_user),
      .o_idle             (walk_idle)
  );

  logic                  inside_r;  // part of the current chunk already taken
  addr_t                 pos_r;
  logic  [DMA_LEN_W-1:0] left_r;
  logic                  open_r;  // a burst is being extended
  addr_t                 start_r;

  logic                  burst_valid_r;
  addr_t                 burst_addr_r;
  logic  [AXI_LEN_W-1:0] burst_len_r;
  logic                  burst_cmd_last_r;
  logic  [   USER_W-1:0] burst_user_r;

  addr_t                 pos;
  logic  [DMA_LEN_W-1:0] left;
  logic  [    SEG_W-1:0] room;
  logic  [    SEG_W-1:0] seg_len;
  logic                  chunk_done;
  logic                  closes;
  addr_t                 start;
  logic  [  BLOCK_W-1:0] end_byte;
  logic  [AXI_LEN_W-1:0] len;
  logic  [   BEAT_W-1:0] unused_end_offset;
  logic                  out_free;
  logic                  step;

  // SEGMENT
  assign pos               = inside_r ? pos_r : chunk_addr;
  assign left              = inside_r ? left_r : chunk_len;
  assign room              = SEG_W'(BLOCK_BYTES) - SEG_W'(pos[BLOCK_W-1:0]);
  assign chunk_done        = DMA_LEN_W'(room) >= left;
  assign seg_len           = chunk_done ? SEG_W'(left) : room;
  assign closes            = !chunk_done || !chunk_next_contig || (seg_len == room);
  assign start             = open_r ? start_r : pos;
  assign end_byte          = BLOCK_W'(pos[BLOCK_W-1:0] + BLOCK_W'(seg_len - 1'b1));
  assign unused_end_offset = end_byte[BEAT_W-1:0];
  assign len               = AXI_LEN_W'(end_byte[BLOCK_W-1:BEAT_W] - start[BLOCK_W-1:BEAT_W]);

  assign out_free          = !burst_valid_r || i_burst_ready;
  assign step              = chunk_valid && (!closes || out_free);
  assign chunk_ready       = step && chunk_done;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      inside_r <= 1'b0;
      open_r   <= 1'b0;
    end else if (step) begin
      inside_r <= !chunk_done;
      open_r   <= !closes;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      pos_r   <= pos + addr_t'(seg_len);
      left_r  <= left - DMA_LEN_W'(seg_len);
      start_r <= start;
    end
  end

  // BURST OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      burst_valid_r <= 1'b0;
    end else if (step && closes) begin
      burst_valid_r <= 1'b1;
    end else if (i_burst_ready) begin
      burst_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step && closes) begin
      burst_addr_r     <= start;
      burst_len_r      <= len;
      burst_cmd_last_r <= chunk_done && chunk_cmd_last;
      burst_user_r     <= chunk_user;
    end
  end

  assign o_burst_valid    = burst_valid_r;
  assign o_burst_addr     = burst_addr_r;
  assign o_burst_len      = burst_len_r;
  assign o_burst_cmd_last = burst_cmd_last_r;
  assign o_burst_user     = burst_user_r;
  assign o_idle           = walk_idle && !inside_r && !open_r && !burst_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_burst_in_one_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && open_r |-> start_r[AXI_ADDR_W-1:BLOCK_W] == pos[AXI_ADDR_W-1:BLOCK_W]);

  a_len_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_burst_valid |-> o_burst_len < AXI_LEN_W'(AXI_MAX_BEATS));

  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_burst_valid |-> 32'(o_burst_addr[11:BEAT_W]) + 32'(o_burst_len) < 32'(AXI_BOUNDARY_BYTES / AXI_STRB_W));

  a_open_is_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      open_r && chunk_valid && !inside_r |-> chunk_addr == pos_r);

  a_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      o_burst_addr
  ));
`endif

endmodule
