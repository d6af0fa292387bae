// Filter stream generator of the feeder.
module bz_feed_filter
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_cmd_valid,
    output logic                                 o_cmd_ready,
    input  bz_filter_cmd_t                       i_cmd,
    output logic                                 o_glb_valid,
    input  logic                                 i_glb_ready,
    output bz_glb_req_t                          o_glb_req,
    input  logic                                 i_glb_rvalid,
    input  glb_word_t                            i_glb_rdata,
    output logic                                 o_word_valid,
    input  logic                                 i_word_ready,
    output bz_filter_word_t                      o_word,
    output logic                                 o_pass_read,
    input  logic            [ GLB_MAX_BANKS-1:0] i_ring_full,
    output logic                                 o_ring_read_valid,
    output logic            [GLB_BANK_IDX_W-1:0] o_ring_read_slot,
    output logic                                 o_idle
);

  localparam int WORD_W = $bits(bz_filter_word_t);
  localparam int META_W = WORD_W - GLB_WORD_W;
  localparam int CFG_W = $bits(bz_filter_cfg_t);
  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    FLT_CFG,
    FLT_MARK,
    FLT_DATA,
    FLT_DONE
  } flt_state_e;

  // COMMAND REGISTER
  // One command is held at a time, until its last read issues and its
  // configuration word has left the order queue, because that word takes
  // its data from the command when it reaches the head.
  logic           clear_n;
  logic           cmd_valid;
  logic           cmd_pop;
  bz_filter_cmd_t cmd;

  assign clear_n = rst_n && !i_flush;

  bz_slice #(
      .WIDTH($bits(bz_filter_cmd_t))
  ) u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_flush(i_flush),
      .i_valid(i_cmd_valid),
      .o_ready(o_cmd_ready),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd)
  );

  // RING BOUNDS
  // A streamed pass wraps at the end of its ring. Every step is far smaller
  // than a ring of three banks, so one conditional subtract brings an
  // address back inside.
  glb_size_t ring_words;
  glb_size_t ring_end;

  assign ring_words = glb_size_t'(cmd.ring_slots) << GLB_BANK_ADDR_W;
  assign ring_end   = glb_size_t'(cmd.ring_base) + ring_words;

  function automatic glb_addr_t step_addr(glb_addr_t addr, glb_size_t step, logic ring,
                                          glb_size_t end_addr, glb_size_t size);
    glb_size_t sum;
    sum = glb_size_t'(addr) + step;
    if (ring && sum >= end_addr) begin
      sum = sum - size;
    end
    return GLB_ADDR_W'(sum);
  endfunction

  // SEQUENCE STATE
  flt_state_e                         state_r;
  flt_state_e                         state_nxt;
  logic            [   ROW_CNT_W-1:0] row_r;
  logic            [   ROW_CNT_W-1:0] row_nxt;
  logic            [   COL_CNT_W-1:0] block_r;
  logic            [   COL_CNT_W-1:0] block_nxt;
  logic            [WBLK_WORDS_W-1:0] word_r;
  logic            [WBLK_WORDS_W-1:0] word_nxt;
  glb_addr_t                          word_base_r;  // word k of row 0, block 0 or current block
  glb_addr_t                          word_base_nxt;
  glb_addr_t                          block_base_r;  // row 0 of the current block, word k or 0
  glb_addr_t                          block_base_nxt;
  glb_addr_t                          addr_r;
  glb_addr_t                          addr_nxt;
  glb_addr_t                          row_addr;
  glb_addr_t                          block_addr;
  glb_addr_t                          word_addr;
  logic                               credit;
  logic            [    CREDIT_W-1:0] free;
  logic                               item_valid;
  logic                               issue;
  logic                               last_row;
  logic                               last_block;
  logic                               last_word;
  logic                               last_issue;
  logic                               cfg_out_r;  // the configuration word has left the order queue
  logic                               pass_read_r;
  logic                               ring_ok_r;
  bz_filter_word_t                    item;

  assign item_valid = cmd_valid && credit && state_r != FLT_DONE &&
      (state_r != FLT_DATA || !cmd.ring || ring_ok_r);
  assign issue = (state_r == FLT_DATA) ? item_valid && i_glb_ready : item_valid;

  assign last_row = row_r == cmd.rows - 1'b1;
  assign last_block = block_r == cmd.blocks - 1'b1;
  assign last_word = word_r == cmd.words - 1'b1;
  assign row_addr = step_addr(addr_r, glb_size_t'(cmd.words), cmd.ring, ring_end, ring_words);
  assign block_addr = step_addr(block_base_r, cmd.block_stride, cmd.ring, ring_end, ring_words);
  assign word_addr = step_addr(word_base_r, glb_size_t'(1), cmd.ring, ring_end, ring_words);
  assign last_issue = issue && state_r == FLT_DATA && last_row && last_block && last_word;
  assign cmd_pop = (last_issue || state_r == FLT_DONE) && cfg_out_r;

  always_comb begin
    state_nxt      = state_r;
    row_nxt        = row_r;
    block_nxt      = block_r;
    word_nxt       = word_r;
    word_base_nxt  = word_base_r;
    block_base_nxt = block_base_r;
    addr_nxt       = addr_r;

    if (issue) begin
      unique case (state_r)
        FLT_CFG: state_nxt = FLT_MARK;

        FLT_MARK: begin
          state_nxt      = FLT_DATA;
          row_nxt        = '0;
          block_nxt      = '0;
          word_nxt       = '0;
          word_base_nxt  = cmd.addr;
          block_base_nxt = cmd.addr;
          addr_nxt       = cmd.addr;
        end

        // A resident pass runs word, block, row from the outside in. A
        // streamed pass runs block, word, row, so that it reads its ring
        // slots in order.
        default: begin
          if (!last_row) begin
            row_nxt  = row_r + 1'b1;
            addr_nxt = row_addr;
          end else if (cmd.ring && !last_word) begin
            row_nxt       = '0;
            word_nxt      = word_r + 1'b1;
            word_base_nxt = word_addr;
            addr_nxt      = word_addr;
          end else if (!last_block) begin
            row_nxt        = '0;
            block_nxt      = block_r + 1'b1;
            block_base_nxt = block_addr;
            addr_nxt       = block_addr;
            if (cmd.ring) begin
              word_nxt      = '0;
              word_base_nxt = block_addr;
            end
          end else if (!last_word) begin
            row_nxt        = '0;
            block_nxt      = '0;
            word_nxt       = word_r + 1'b1;
            word_base_nxt  = word_addr;
            block_base_nxt = word_addr;
            addr_nxt       = word_addr;
          end else begin
            state_nxt = cfg_out_r ? FLT_CFG : FLT_DONE;
          end
        end
      endcase
    end else if (state_r == FLT_DONE && cfg_out_r) begin
      state_nxt = FLT_CFG;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      state_r      <= FLT_CFG;
      row_r        <= '0;
      block_r      <= '0;
      word_r       <= '0;
      word_base_r  <= '0;
      block_base_r <= '0;
      addr_r       <= '0;
      pass_read_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      row_r        <= row_nxt;
      block_r      <= block_nxt;
      word_r       <= word_nxt;
      word_base_r  <= word_base_nxt;
      block_base_r <= block_base_nxt;
      addr_r       <= addr_nxt;
      pass_read_r  <= last_issue;
    end
  end

  // The sequencer frees the slots of a streamed pass on this pulse, one
  // cycle after the GLB took the pass's last read.
  assign o_pass_read = pass_read_r;

  // RING SLOTS
  // A streamed read waits for the full flag of its slot. The flag of the
  // next address is registered, so the sequencer's flags reach no output,
  // and a slot stays full while it is read.
  logic [GLB_BANK_IDX_W-1:0] slot_nxt;

  assign slot_nxt = addr_nxt[GLB_ADDR_W-1:GLB_BANK_ADDR_W] -
      cmd.ring_base[GLB_ADDR_W-1:GLB_BANK_ADDR_W];

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      ring_ok_r <= 1'b0;
    end else begin
      ring_ok_r <= i_ring_full[slot_nxt];
    end
  end

  // Every read below the current block has been granted.
  assign o_ring_read_valid = cmd_valid && cmd.ring && state_r == FLT_DATA;
  assign o_ring_read_slot = block_base_r[GLB_ADDR_W-1:GLB_BANK_ADDR_W] -
      cmd.ring_base[GLB_ADDR_W-1:GLB_BANK_ADDR_W];

  // ITEM
  always_comb begin
    item = '0;
    unique case (state_r)
      FLT_CFG:  item.kind = NOC_CFG;
      FLT_MARK: item.kind = NOC_MARK;
      default: begin
        item.kind    = NOC_DATA;
        item.row_tag = row_r[ROW_IDX_W-1:0];
        item.col_tag = cmd.mb_lo + MBLK_W'(block_r);
      end
    endcase
  end

  assign o_glb_valid     = item_valid && state_r == FLT_DATA;
  assign o_glb_req.we    = 1'b0;
  assign o_glb_req.addr  = addr_r;
  assign o_glb_req.wdata = '0;

  // RETURN PATH
  // The configuration word and marker of a pass go through the order queue
  // behind the reads of the pass before, so a pass change waits for no
  // read data.
  logic            [WORD_W-1:0] out_word;
  logic                         pipe_empty;
  logic                         room;
  logic                         head_pop;
  logic            [META_W-1:0] head_meta;
  bz_filter_word_t              head_item;
  glb_word_t                    head_data;
  logic                         unused_head_tags;

  assign credit = free != '0 && room;
  assign head_item = bz_filter_word_t'({head_meta, GLB_WORD_W'(0)});
  assign head_data = (head_item.kind == NOC_CFG) ? GLB_WORD_W'(cmd.cfg) : '0;
  assign unused_head_tags = ^{head_item.row_tag, head_item.col_tag, head_item.data, item.data};

  always_ff @(posedge clk) begin
    if (!clear_n || cmd_pop) begin
      cfg_out_r <= 1'b0;
    end else if (head_pop && head_item.kind == NOC_CFG) begin
      cfg_out_r <= 1'b1;
    end
  end

  bz_feed_pipe #(
      .META_W(META_W),
      .DEPTH (QUEUE_DEPTH),
      .WOVEN (1'b0)
  ) u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_flush    (i_flush),
      .o_free     (free),
      .o_room     (room),
      .i_issue    (issue),
      .i_take     (CREDIT_W'(1)),
      .i_read     (state_r == FLT_DATA),
      .i_hold     (1'b0),
      .i_weave    (1'b0),
      .i_block    (1'b0),
      .i_commit   (1'b0),
      .i_count    ('0),
      .i_fc       (1'b0),
      .i_weave_log('0),
      .i_group    ('0),
      .i_offset   ('0),
      .i_meta     (item[WORD_W-1:GLB_WORD_W]),
      .i_imm      (head_data),
      .i_rvalid   (i_glb_rvalid),
      .i_rdata    (i_glb_rdata),
      .o_valid    (o_word_valid),
      .i_ready    (i_word_ready),
      .o_word     (out_word),
      .o_empty    (pipe_empty),
      .o_head_pop (head_pop),
      .o_head_meta(head_meta)
  );

  assign o_word = bz_filter_word_t'(out_word);
  assign o_idle = !cmd_valid && pipe_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cfg_fits :
  assert property (@(posedge clk) CFG_W <= GLB_WORD_W);

  a_command_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_valid |-> cmd.rows != '0 && cmd.rows <= ROW_CNT_W'(MAX_ROWS) && cmd.words != '0 &&
      cmd.blocks != '0 && cmd.blocks <= COL_CNT_W'(MAX_COLS));

  a_glb_valid_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && !i_glb_ready |=> o_glb_valid && $stable(
      o_glb_req
  ));

  a_word_valid_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));

  a_ring_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      cmd_valid && cmd.ring |-> cmd.ring_slots >= RING_SLOTS_W'(3) &&
      ring_end <= glb_size_t'(GLB_MAX_BANKS * GLB_BANK_WORDS) &&
      cmd.addr >= cmd.ring_base && glb_size_t'(cmd.addr) < ring_end &&
      cmd.block_stride < ring_words);

  a_address_in_ring :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && cmd.ring |-> addr_r >= cmd.ring_base && glb_size_t'(addr_r) < ring_end);

  a_ring_read_slot_in_ring :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_ring_read_valid |-> RING_SLOTS_W'(o_ring_read_slot) < cmd.ring_slots);

  a_ring_read_when_full :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && cmd.ring |-> i_ring_full[addr_r[GLB_ADDR_W-1:GLB_BANK_ADDR_W]-
      cmd.ring_base[GLB_ADDR_W-1:GLB_BANK_ADDR_W]]);

  a_pass_read_once :
  assert property (@(posedge clk) disable iff (!clear_n)
      pass_read_r |-> state_r == FLT_CFG || state_r == FLT_DONE);

  a_config_data_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      head_pop && head_item.kind == NOC_CFG |-> cmd_valid && !cfg_out_r);

  a_read_only :
  assert property (@(posedge clk) disable iff (!clear_n) o_glb_valid |-> !o_glb_req.we);
`endif

endmodule
