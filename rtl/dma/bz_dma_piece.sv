// Cuts chunks at AXI beat boundaries into pieces for the byte realigners.
module bz_dma_piece
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter  int USER_W  = 1,
    localparam int BEAT_W  = $clog2(AXI_STRB_W),
    localparam int COUNT_W = BEAT_W + 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 i_flush,
    input  logic                 i_chunk_valid,
    output logic                 o_chunk_ready,
    input  logic [   BEAT_W-1:0] i_chunk_offset,       // chunk address within its beat
    input  logic [DMA_LEN_W-1:0] i_chunk_len,
    input  logic                 i_chunk_row_first,
    input  logic                 i_chunk_row_last,
    input  logic                 i_chunk_cmd_first,
    input  logic                 i_chunk_cmd_last,
    input  logic                 i_chunk_next_contig,
    input  logic [   USER_W-1:0] i_chunk_user,
    output logic                 o_piece_valid,
    input  logic                 i_piece_ready,
    output logic [   BEAT_W-1:0] o_piece_lo,           // first byte within the beat
    output logic [  COUNT_W-1:0] o_piece_count,        // 1..32 bytes
    output logic                 o_piece_beat_end,     // last piece of its beat
    output logic                 o_piece_row_first,
    output logic                 o_piece_row_last,
    output logic                 o_piece_cmd_first,
    output logic                 o_piece_cmd_last,
    output logic [   USER_W-1:0] o_piece_user
);

  logic                 inside_r;
  logic [DMA_LEN_W-1:0] left_r;

  logic                 piece_valid_r;
  logic [   BEAT_W-1:0] piece_lo_r;
  logic [  COUNT_W-1:0] piece_count_r;
  logic                 piece_beat_end_r;
  logic                 piece_row_first_r;
  logic                 piece_row_last_r;
  logic                 piece_cmd_first_r;
  logic                 piece_cmd_last_r;
  logic [   USER_W-1:0] piece_user_r;

  logic [   BEAT_W-1:0] lo;
  logic [DMA_LEN_W-1:0] left;
  logic [  COUNT_W-1:0] room;
  logic                 chunk_done;
  logic [  COUNT_W-1:0] count;
  logic                 load;

  // NEXT PIECE
  // After the first piece of a chunk every piece starts on a beat boundary.
  assign lo            = inside_r ? '0 : i_chunk_offset;
  assign left          = inside_r ? left_r : i_chunk_len;
  assign room          = COUNT_W'(AXI_STRB_W) - COUNT_W'(lo);
  assign chunk_done    = DMA_LEN_W'(room) >= left;
  assign count         = chunk_done ? COUNT_W'(left) : room;

  assign load          = i_chunk_valid && (!piece_valid_r || i_piece_ready);
  assign o_chunk_ready = load && chunk_done;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      inside_r <= 1'b0;
    end else if (load) begin
      inside_r <= !chunk_done;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      left_r <= left - DMA_LEN_W'(count);
    end
  end

  // PIECE REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      piece_valid_r <= 1'b0;
    end else if (load) begin
      piece_valid_r <= 1'b1;
    end else if (i_piece_ready) begin
      piece_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      piece_lo_r        <= lo;
      piece_count_r     <= count;
      piece_beat_end_r  <= (count == room) || (chunk_done && !i_chunk_next_contig);
      piece_row_first_r <= i_chunk_row_first && !inside_r;
      piece_row_last_r  <= i_chunk_row_last && chunk_done;
      piece_cmd_first_r <= i_chunk_cmd_first && !inside_r;
      piece_cmd_last_r  <= i_chunk_cmd_last && chunk_done;
      piece_user_r      <= i_chunk_user;
    end
  end

  assign o_piece_valid     = piece_valid_r;
  assign o_piece_lo        = piece_lo_r;
  assign o_piece_count     = piece_count_r;
  assign o_piece_beat_end  = piece_beat_end_r;
  assign o_piece_row_first = piece_row_first_r;
  assign o_piece_row_last  = piece_row_last_r;
  assign o_piece_cmd_first = piece_cmd_first_r;
  assign o_piece_cmd_last  = piece_cmd_last_r;
  assign o_piece_user      = piece_user_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_piece_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_piece_valid |-> o_piece_count != '0 &&
      32'(o_piece_lo) + 32'(o_piece_count) <= 32'(AXI_STRB_W));

  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_piece_valid && !i_piece_ready |=> o_piece_valid && $stable(
      o_piece_lo
  ));
`endif

endmodule
