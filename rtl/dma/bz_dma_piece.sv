// Walks the chunks of a DMA command from its queue and cuts them at AXI beat boundaries.
module bz_dma_piece
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter int USER_W = 1,
    parameter bit PAIR = 1'b0,  // a row end and the next row's start share an entry
    localparam int BEAT_W = $clog2(AXI_STRB_W),
    localparam int COUNT_W = BEAT_W + 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      i_flush,
    input  logic                      i_cmd_valid,        // held until o_cmd_ready
    output logic                      o_cmd_ready,
    input  bz_dma_cmd_t               i_cmd,
    input  logic        [ USER_W-1:0] i_user,
    output logic                      o_piece_valid,
    input  logic                      i_piece_ready,
    output logic        [ BEAT_W-1:0] o_piece_lo,         // first byte within the beat
    output logic        [COUNT_W-1:0] o_piece_count,      // 1..32 bytes
    output logic                      o_piece_beat_end,   // last piece of its beat
    output logic                      o_piece_row_first,
    output logic                      o_piece_row_last,
    output logic                      o_piece_step_last,  // ends an outer step
    output logic                      o_piece_cmd_first,
    output logic                      o_piece_cmd_last,
    output logic                      o_piece_pair,       // a second piece starts a row
    output logic        [ BEAT_W-1:0] o_piece_lo2,
    output logic        [COUNT_W-1:0] o_piece_count2,
    output logic        [ USER_W-1:0] o_piece_user,
    output logic                      o_idle
);

  // CHUNKS
  logic                  chunk_valid;
  logic                  chunk_ready;
  logic [AXI_ADDR_W-1:0] chunk_addr;
  logic [ DMA_LEN_W-1:0] chunk_len;
  logic                  chunk_row_first;
  logic                  chunk_row_last;
  logic                  chunk_step_last;
  logic                  chunk_cmd_first;
  logic                  chunk_cmd_last;
  logic                  chunk_next_contig;
  logic [    USER_W-1:0] chunk_user;
  logic [    BEAT_W-1:0] chunk_offset;  // chunk address within its beat
  logic                  unused_chunk_addr_high;
  logic                  walk_idle;

  bz_dma_agen #(
      .USER_W  (USER_W),
      .HOLD_CMD(1'b1)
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
      .o_chunk_row_first  (chunk_row_first),
      .o_chunk_row_last   (chunk_row_last),
      .o_chunk_step_last  (chunk_step_last),
      .o_chunk_cmd_first  (chunk_cmd_first),
      .o_chunk_cmd_last   (chunk_cmd_last),
      .o_chunk_next_contig(chunk_next_contig),
      .o_chunk_user       (chunk_user),
      .o_idle             (walk_idle)
  );

  assign chunk_offset = chunk_addr[BEAT_W-1:0];
  assign unused_chunk_addr_high = ^chunk_addr[AXI_ADDR_W-1:BEAT_W];

  logic                 inside_r;
  logic [DMA_LEN_W-1:0] left_r;

  logic                 piece_valid_r;
  logic [   BEAT_W-1:0] piece_lo_r;
  logic [  COUNT_W-1:0] piece_count_r;
  logic                 piece_beat_end_r;
  logic                 piece_row_first_r;
  logic                 piece_row_last_r;
  logic                 piece_step_last_r;
  logic                 piece_cmd_first_r;
  logic                 piece_cmd_last_r;
  logic                 piece_pair_r;
  logic [   BEAT_W-1:0] piece_lo2_r;
  logic [  COUNT_W-1:0] piece_count2_r;
  logic [   USER_W-1:0] piece_user_r;

  logic [   BEAT_W-1:0] lo;
  logic [DMA_LEN_W-1:0] left;
  logic [  COUNT_W-1:0] room;
  logic                 chunk_done;
  logic [  COUNT_W-1:0] count;
  logic                 load;
  logic [   BEAT_W-1:0] next_lo;
  logic [  COUNT_W-1:0] next_count;
  logic                 next_goes_on;
  logic                 share;
  logic                 merge;
  logic                 pair;

  // NEXT PIECE
  // After the first piece of a chunk every piece starts on a beat boundary.
  assign lo = inside_r ? '0 : chunk_offset;
  assign left = inside_r ? left_r : chunk_len;
  assign room = COUNT_W'(AXI_STRB_W) - COUNT_W'(lo);
  assign chunk_done = DMA_LEN_W'(room) >= left;
  assign count = chunk_done ? COUNT_W'(left) : room;

  assign load = chunk_valid && (!piece_valid_r || i_piece_ready);
  assign chunk_ready = load && chunk_done;

  // BEAT SHARED WITH THE NEXT CHUNK
  // When a chunk ends inside a beat and the next chunk of the command goes on
  // from there past the beat end, the next chunk's first piece joins this
  // entry, so a shared beat costs one entry. Every chunk of a command has the
  // same length. Inside a row the two pieces simply merge. At a row end the
  // second piece is kept apart for the realigner.
  assign next_lo = lo + BEAT_W'(left);
  assign next_count = COUNT_W'(AXI_STRB_W) - COUNT_W'(next_lo);
  assign next_goes_on = chunk_len > DMA_LEN_W'(next_count);
  assign share = PAIR && chunk_done && (count != room) && chunk_next_contig && next_goes_on;
  assign merge = share && !chunk_row_last;
  assign pair = share && chunk_row_last;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      inside_r <= 1'b0;
    end else if (load) begin
      inside_r <= !chunk_done || share;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      left_r <= share ? chunk_len - DMA_LEN_W'(next_count) : left - DMA_LEN_W'(count);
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
      piece_count_r     <= merge ? room : count;
      piece_beat_end_r  <= (count == room) || (chunk_done && !chunk_next_contig) || share;
      piece_row_first_r <= chunk_row_first && !inside_r;
      piece_row_last_r  <= chunk_row_last && chunk_done;
      piece_step_last_r <= chunk_step_last && chunk_done;
      piece_cmd_first_r <= chunk_cmd_first && !inside_r;
      piece_cmd_last_r  <= chunk_cmd_last && chunk_done;
      piece_pair_r      <= pair;
      piece_lo2_r       <= next_lo;
      piece_count2_r    <= next_count;
      piece_user_r      <= chunk_user;
    end
  end

  assign o_piece_valid     = piece_valid_r;
  assign o_piece_lo        = piece_lo_r;
  assign o_piece_count     = piece_count_r;
  assign o_piece_beat_end  = piece_beat_end_r;
  assign o_piece_row_first = piece_row_first_r;
  assign o_piece_row_last  = piece_row_last_r;
  assign o_piece_step_last = piece_step_last_r;
  assign o_piece_cmd_first = piece_cmd_first_r;
  assign o_piece_cmd_last  = piece_cmd_last_r;
  assign o_piece_pair      = piece_pair_r;
  assign o_piece_lo2       = piece_lo2_r;
  assign o_piece_count2    = piece_count2_r;
  assign o_piece_user      = piece_user_r;
  assign o_idle            = walk_idle && !piece_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_piece_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_piece_valid |-> o_piece_count != '0 &&
      32'(o_piece_lo) + 32'(o_piece_count) <= 32'(AXI_STRB_W));

  a_pair_fills_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_piece_valid && o_piece_pair |->
      32'(o_piece_lo) + 32'(o_piece_count) == 32'(o_piece_lo2) &&
      32'(o_piece_lo2) + 32'(o_piece_count2) == 32'(AXI_STRB_W) && o_piece_row_last &&
      !o_piece_cmd_last);

  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_piece_valid && !i_piece_ready |=> o_piece_valid && $stable(
      o_piece_lo
  ));
`endif

endmodule
