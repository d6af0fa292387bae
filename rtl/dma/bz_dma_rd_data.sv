// Load data path: cuts read beats into pieces and assembles them into GLB words.
module bz_dma_rd_data
  import bz_pkg::*;
  import bz_dma_pkg::*;
  import bz_glb_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         i_flush,
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  bz_dma_cmd_t                  i_cmd,
    input  logic                         i_beat_valid,
    output logic                         o_beat_ready,      // also drains every beat while flushing
    input  logic        [AXI_DATA_W-1:0] i_beat_data,
    input  logic                         i_beat_err,
    output logic                         o_glb_load_valid,
    input  logic                         i_glb_load_ready,
    output bz_glb_req_t                  o_glb_load_req,
    output logic                         o_load_done,
    output logic                         o_load_part,       // an outer step of the load is written
    output logic                         o_idle
);

  localparam int BEAT_W = $clog2(AXI_STRB_W);
  localparam int COUNT_W = BEAT_W + 1;
  localparam int OUTQ_DEPTH = 2;

  typedef logic [2*GLB_WORD_W-1:0] word_pair_t;

  typedef struct packed {
    glb_addr_t  glb_addr;
    logic [4:0] glb_offset;
    logic       ring;
    glb_addr_t  ring_base;
    glb_addr_t  ring_last;
  } row_user_t;

  typedef struct packed {
    logic      write;  // clear for words of a failed command
    logic      done;   // last entry of the command
    logic      step;   // last entry of an outer step
    glb_addr_t addr;
    glb_word_t data;
  } out_entry_t;

  // UNUSED OUTPUTS
  logic      [$clog2(OUTQ_DEPTH+1)-1:0] unused_outq_count;

  // PIECES
  logic                                 piece_valid;
  logic                                 piece_ready;
  logic      [              BEAT_W-1:0] piece_lo;
  logic      [             COUNT_W-1:0] piece_count;
  logic                                 piece_beat_end;
  logic                                 piece_row_first;
  logic                                 piece_row_last;
  logic                                 piece_step_last;
  logic                                 piece_cmd_first;
  logic                                 piece_cmd_last;
  logic                                 piece_pair;
  logic      [              BEAT_W-1:0] piece_lo2;
  logic      [             COUNT_W-1:0] piece_count2;
  row_user_t                            piece_user;
  logic                                 pieces_idle;

  // Ring bounds travel with every chunk, so the realigner wraps the words
  // of a command while the walker already runs the next one.
  row_user_t                            cmd_user;

  always_comb begin
    cmd_user.glb_addr   = i_cmd.glb_addr;
    cmd_user.glb_offset = i_cmd.glb_offset;
    cmd_user.ring       = i_cmd.ring_size != '0;
    cmd_user.ring_base  = i_cmd.ring_base;
    cmd_user.ring_last  = GLB_ADDR_W'(i_cmd.ring_base + i_cmd.ring_size - 1'b1);
  end

  bz_dma_piece #(
      .USER_W($bits(row_user_t)),
      .PAIR  (1'b1)
  ) u_piece (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_flush          (i_flush),
      .i_cmd_valid      (i_cmd_valid),
      .o_cmd_ready      (o_cmd_ready),
      .i_cmd            (i_cmd),
      .i_user           (cmd_user),
      .o_piece_valid    (piece_valid),
      .i_piece_ready    (piece_ready),
      .o_piece_lo       (piece_lo),
      .o_piece_count    (piece_count),
      .o_piece_beat_end (piece_beat_end),
      .o_piece_row_first(piece_row_first),
      .o_piece_row_last (piece_row_last),
      .o_piece_step_last(piece_step_last),
      .o_piece_cmd_first(piece_cmd_first),
      .o_piece_cmd_last (piece_cmd_last),
      .o_piece_pair     (piece_pair),
      .o_piece_lo2      (piece_lo2),
      .o_piece_count2   (piece_count2),
      .o_piece_user     (piece_user),
      .o_idle           (pieces_idle)
  );

  // REALIGNMENT
  // A piece lands at byte fill of the word being assembled. Bytes that pass
  // the word boundary wrap to the low end of the rotated beat and start the
  // next word. A row that ends with such an overflow needs a second push,
  // which waits one cycle. Its data is already in the accumulator, so only
  // its address and flags are kept, and a piece that starts a row without
  // finishing a word can be taken in that cycle.
  //
  // An entry of two pieces (the end of a row and the start of the next) is
  // taken in one cycle when both need the same rotation, which holds when
  // the first ends exactly where the next row starts in its word, and
  // neither overflows nor finishes a second word. Otherwise the two are taken
  // one after the other.
  logic       [ BEAT_W-1:0] fill_r;
  glb_word_t                acc_r;
  glb_addr_t                glb_ptr_r;
  logic                     failed_r;
  logic                     half_r;  // first piece of a pair taken
  logic                     carry_valid_r;
  logic                     carry_write_r;
  logic                     carry_done_r;
  logic                     carry_step_r;
  glb_addr_t                carry_addr_r;

  logic                     outq_ready;
  logic                     outq_valid;
  out_entry_t               outq_head;
  logic                     outq_push;
  out_entry_t               outq_entry;
  logic                     take_piece;
  logic                     both;
  logic                     entry_done;
  logic                     beside_carry;
  logic       [ BEAT_W-1:0] lo;
  logic       [COUNT_W-1:0] count;
  logic                     row_first;
  logic                     row_last;
  logic                     step_last;
  logic                     cmd_first;
  logic                     cmd_last;
  logic       [   BEAT_W:0] data_end;
  logic       [ BEAT_W-1:0] offset;
  logic       [ BEAT_W-1:0] start;
  logic       [ BEAT_W-1:0] join_start;
  logic                     join_room;
  glb_word_t                acc_in;
  glb_addr_t                word_addr;
  logic                     failed;
  logic       [ BEAT_W-1:0] rotate;
  logic       [   BEAT_W:0] fill_end;
  logic       [   BEAT_W:0] second_end;
  glb_word_t                masked;
  glb_word_t                rotated;
  glb_word_t                current_part;
  glb_word_t                next_part;
  glb_word_t                second_part;
  glb_word_t                word;
  logic                     overflow;
  logic                     emit;
  glb_addr_t                next_addr;
  glb_addr_t                after_carry;

  function automatic glb_addr_t step(glb_addr_t addr, logic ring, glb_addr_t base, glb_addr_t last);
    return (ring && addr == last) ? base : addr + 1'b1;
  endfunction

  // Piece in hand
  assign lo = half_r ? piece_lo2 : piece_lo;
  assign count = half_r ? piece_count2 : piece_count;
  assign row_first = half_r || piece_row_first;
  assign row_last = !half_r && piece_row_last;
  assign step_last = !half_r && piece_step_last;
  assign cmd_first = !half_r && piece_cmd_first;
  assign cmd_last = !half_r && piece_cmd_last;
  assign data_end = piece_pair ? (BEAT_W + 1)'(AXI_STRB_W) : (BEAT_W + 1)'(lo) + count;
  assign offset = piece_user.glb_offset;

  assign start = row_first ? offset : fill_r;
  assign acc_in = row_first ? '0 : acc_r;
  assign word_addr = cmd_first ? piece_user.glb_addr : glb_ptr_r;
  assign failed = (failed_r && !cmd_first) || i_beat_err;
  assign rotate = start - lo;
  assign fill_end = (BEAT_W + 1)'(start) + count;
  assign overflow = fill_end > (BEAT_W + 1)'(AXI_STRB_W);
  assign emit = fill_end >= (BEAT_W + 1)'(AXI_STRB_W) || row_last;
  assign next_addr = step(word_addr, piece_user.ring, piece_user.ring_base, piece_user.ring_last);
  assign after_carry = step(next_addr, piece_user.ring, piece_user.ring_base, piece_user.ring_last);

  // Pair in one cycle
  assign join_start = offset - BEAT_W'(piece_count);
  assign join_room = (offset == '0 || (BEAT_W + 1)'(offset) >= piece_count) &&
      ((BEAT_W + 1)'(offset) + piece_count2 < (BEAT_W + 1)'(AXI_STRB_W));
  assign both = piece_pair && !half_r && join_room && (start == join_start);
  assign second_end = (BEAT_W + 1)'(offset) + piece_count2;

  assign beside_carry = row_first && !row_last &&
      ((BEAT_W + 1)'(offset) + count < (BEAT_W + 1)'(AXI_STRB_W));
  assign take_piece = !i_flush && piece_valid && i_beat_valid && outq_ready &&
      (!carry_valid_r || beside_carry);
  assign entry_done = !piece_pair || half_r || both;
  assign piece_ready = take_piece && entry_done;
  assign o_beat_ready = i_beat_valid && (i_flush || (take_piece && piece_beat_end && entry_done));

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      masked[b*8+:8] = ((b >= int'(lo)) && (b < int'(data_end))) ? i_beat_data[b*8+:8] : 8'h00;
    end
    rotated = GLB_WORD_W'(word_pair_t'({masked, masked} << {rotate, 3'b000}) >> GLB_WORD_W);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      current_part[b*8+:8] = ((b >= int'(start)) && (b < int'(fill_end))) ? rotated[b*8+:8] : 8'h00;
      next_part[b*8+:8] = (b < int'(fill_end[BEAT_W-1:0])) ? rotated[b*8+:8] : 8'h00;
      second_part[b*8+:8] = ((b >= int'(offset)) && (b < int'(second_end))) ? rotated[b*8+:8] :
          8'h00;
    end
    word = acc_in | current_part;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      carry_valid_r <= 1'b0;
      failed_r      <= 1'b0;
      half_r        <= 1'b0;
    end else if (take_piece) begin
      carry_valid_r <= row_last && overflow;
      failed_r      <= failed;
      half_r        <= !entry_done;
    end else if (outq_ready) begin
      carry_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_piece) begin
      fill_r <= both ? second_end[BEAT_W-1:0] : fill_end[BEAT_W-1:0];
      if (row_last && overflow) begin
        glb_ptr_r <= after_carry;
      end else if (emit) begin
        glb_ptr_r <= next_addr;
      end else begin
        glb_ptr_r <= word_addr;
      end
      if (both) begin
        acc_r <= second_part;
      end else if (overflow) begin
        acc_r <= next_part;
      end else if (emit) begin
        acc_r <= '0;
      end else begin
        acc_r <= word;
      end
      carry_write_r <= !failed;
      carry_done_r  <= cmd_last;
      carry_step_r  <= step_last;
      carry_addr_r  <= next_addr;
    end
  end

  always_comb begin
    if (carry_valid_r) begin
      outq_push        = outq_ready;
      outq_entry.write = carry_write_r;
      outq_entry.done  = carry_done_r;
      outq_entry.step  = carry_step_r;
      outq_entry.addr  = carry_addr_r;
      outq_entry.data  = acc_r;
    end else begin
      outq_push        = take_piece && emit;
      outq_entry.write = !failed;
      outq_entry.done  = cmd_last && !(row_last && overflow);
      outq_entry.step  = step_last && !(row_last && overflow);
      outq_entry.addr  = word_addr;
      outq_entry.data  = word;
    end
  end

  // GLB WRITES
  logic outq_pop;
  logic load_done_r;
  logic load_part_r;

  bz_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUTQ_DEPTH)
  ) u_outq (
      .clk    (clk),
      .rst_n  (rst_n && !i_flush),
      .i_valid(outq_push),
      .o_ready(outq_ready),
      .i_data (outq_entry),
      .o_valid(outq_valid),
      .i_ready(outq_pop),
      .o_data (outq_head),
      .o_count(unused_outq_count)
  );

  assign o_glb_load_valid     = rst_n && !i_flush && outq_valid && outq_head.write;
  assign o_glb_load_req.we    = 1'b1;
  assign o_glb_load_req.addr  = outq_head.addr;
  assign o_glb_load_req.wdata = outq_head.data;
  assign outq_pop             = outq_valid && (!outq_head.write || i_glb_load_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_done_r <= 1'b0;
      load_part_r <= 1'b0;
    end else begin
      load_done_r <= !i_flush && outq_pop && outq_head.done;
      load_part_r <= !i_flush && outq_pop && outq_head.step;
    end
  end

  assign o_load_done = load_done_r;
  assign o_load_part = load_part_r;

  // IDLE
  assign o_idle = pieces_idle && !carry_valid_r && !outq_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_piece_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) take_piece |-> i_beat_valid && piece_valid);

  a_no_push_beside_carry :
  assert property (@(posedge clk) disable iff (!rst_n) carry_valid_r && take_piece |-> !emit);

  a_done_ends_step :
  assert property (@(posedge clk) disable iff (!rst_n) outq_valid && outq_head.done |-> outq_head.step);

  a_pair_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) both |-> emit && !overflow);

  a_ring_start_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_cmd_valid && i_cmd.ring_size != '0 |->
      i_cmd.glb_addr >= i_cmd.ring_base &&
      32'(i_cmd.glb_addr) < 32'(i_cmd.ring_base) + 32'(i_cmd.ring_size));
`endif

endmodule
