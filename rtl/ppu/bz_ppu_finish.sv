// Residual add, clamp and channel mask of finished output words.
module bz_ppu_finish
  import bz_pkg::*;
  import bz_ppu_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    i_flush,
    input  logic                    i_avail,      // the write queue holds a word not taken
    output logic                    o_read,
    input  logic                    i_rvalid,     // queue read fields
    input  bz_ppu_meta_t            i_rmeta,
    output logic                    o_depart,     // the oldest queued word leaves
    input  glb_word_t               i_head_data,  // data of the oldest queued word
    input  logic         [1:0][7:0] i_clamp_lo,   // per command slot
    input  logic         [1:0][7:0] i_clamp_hi,
    output logic                    o_rd_valid,
    input  logic                    i_rd_ready,
    output glb_addr_t               o_rd_addr,
    input  logic                    i_rd_return,  // read data of this stage
    input  glb_word_t               i_rd_rdata,
    output logic                    o_wr_valid,
    input  logic                    i_wr_ready,
    output glb_addr_t               o_wr_addr,
    output glb_word_t               o_wr_data,
    output logic                    o_done,
    output logic                    o_idle
);

  localparam int HOLD_DEPTH = 4;
  localparam int PTR_W = $clog2(HOLD_DEPTH);
  localparam int COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int POS_W = $clog2(ENTRIES_PER_WORD);
  localparam int RF_W = 64;
  localparam int RF_SLICES = GLB_WORD_W / RF_W;
  localparam logic signed [8:0] INT8_MAX = 9'sd127;
  localparam logic signed [8:0] INT8_MIN = -9'sd128;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // HOLD QUEUE
  // The fields of the queued words are taken into the hold entries while
  // there is room, counted without this cycle's departure to keep the write
  // port's ready out of the queue's field read. Their data stays in the
  // write queue until the word leaves. A scan pointer issues the residual
  // read of each entry in order, and the head leaves once it has been
  // scanned and its residual is in the residual macros. Reads return in
  // order, so each read queues its entry and its return takes the oldest.
  bz_ppu_meta_t hold_r[HOLD_DEPTH];
  logic [HOLD_DEPTH-1:0] res_valid_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [PTR_W-1:0] scan_ptr_r;
  logic [PTR_W-1:0] tag_r[HOLD_DEPTH];
  logic [PTR_W-1:0] tag_write_r;
  logic [PTR_W-1:0] tag_read_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] scanned_r;  // entries from the head whose read is issued or not needed
  logic [COUNT_W-1:0] pending_r;  // residual reads in flight
  logic [PTR_W-1:0] return_tag;
  logic returned_r;  // a residual was written in the last cycle
  logic [PTR_W-1:0] returned_tag_r;
  logic issued;
  logic take;
  logic scan;
  logic scan_valid;
  logic scan_needs;
  logic returned;
  logic head_ready;
  logic pop;
  // The head and the scanned entry each use part of the fields.
  /* verilator lint_off UNUSEDSIGNAL */
  bz_ppu_meta_t head;
  bz_ppu_meta_t scan_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take       = i_rvalid;
  assign o_read     = i_avail && count_r + COUNT_W'(take) < COUNT_W'(HOLD_DEPTH);
  assign scan_word  = hold_r[scan_ptr_r];
  assign scan_valid = scanned_r != count_r;
  assign scan_needs = scan_word.write && scan_word.residual;
  assign o_rd_valid = scan_valid && scan_needs;
  assign o_rd_addr  = scan_word.res_addr;
  assign scan       = scan_valid && (!scan_needs || i_rd_ready);
  assign issued     = o_rd_valid && i_rd_ready;
  assign returned   = i_rd_return;
  assign return_tag = tag_r[tag_read_r];

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      scan_ptr_r  <= '0;
      count_r     <= '0;
      scanned_r   <= '0;
      pending_r   <= '0;
      tag_write_r <= '0;
      tag_read_r  <= '0;
      res_valid_r <= '0;
      returned_r  <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(take);
      read_ptr_r  <= read_ptr_nxt;
      scan_ptr_r  <= scan_ptr_r + PTR_W'(scan);
      count_r     <= count_r + COUNT_W'(take) - COUNT_W'(pop);
      scanned_r   <= scanned_r + COUNT_W'(scan) - COUNT_W'(pop);
      pending_r   <= pending_r + COUNT_W'(issued) - COUNT_W'(returned);
      tag_write_r <= tag_write_r + PTR_W'(issued);
      tag_read_r  <= tag_read_r + PTR_W'(returned);
      returned_r  <= returned;
      for (int h = 0; h < HOLD_DEPTH; h++) begin
        if (take && write_ptr_r == PTR_W'(h)) begin
          res_valid_r[h] <= !(i_rmeta.write && i_rmeta.residual);
        end else if (returned && return_tag == PTR_W'(h)) begin
          res_valid_r[h] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issued) begin
      tag_r[tag_write_r] <= scan_ptr_r;
    end
    if (take) begin
      hold_r[write_ptr_r] <= i_rmeta;
    end
    returned_tag_r <= return_tag;
  end

  // RESIDUAL WORDS
  // A returning residual word is written at its entry's address, and the
  // macros are read in every cycle at the head that follows this cycle's
  // departure. A residual written in the last cycle is not yet at the read
  // port, so its entry waits one more cycle.
  logic      read_res;
  glb_word_t residual;

  assign read_ptr_nxt = read_ptr_r + PTR_W'(pop);
  assign read_res     = rst_n && !(returned && return_tag == read_ptr_nxt);

  // Enables are held low in reset, before the flops that drive them are known.
  for (genvar s = 0; s < RF_SLICES; s++) begin : gen_residual
    bz_ram_rf_64x64 u_ram (
        .clk    (clk),
        .i_wen  (rst_n && returned),
        .i_waddr(6'(return_tag)),
        .i_wdata(i_rd_rdata[s*RF_W+:RF_W]),
        .i_wmask('1),
        .i_ren  (read_res),
        .i_raddr(6'(read_ptr_nxt)),
        .o_rdata(residual[s*RF_W+:RF_W])
    );
  end

  // Every read holds an entry, so the hold limits the reads in flight to
  // four.
  assign head = hold_r[read_ptr_r];
  assign head_ready = scanned_r != '0 && res_valid_r[read_ptr_r] &&
      !(returned_r && returned_tag_r == read_ptr_r);
  assign o_depart = pop;

  // RESIDUAL ADD
  glb_word_t         sum;
  logic signed [8:0] total;

  always_comb begin
    for (int b = 0; b < GLB_WORD_BYTES; b++) begin
      total = 9'($signed(i_head_data[b*8+:8])) + 9'($signed(residual[b*8+:8]));
      if (!head.residual) begin
        sum[b*8+:8] = i_head_data[b*8+:8];
      end else if (total > INT8_MAX) begin
        sum[b*8+:8] = 8'(INT8_MAX);
      end else if (total < INT8_MIN) begin
        sum[b*8+:8] = 8'(INT8_MIN);
      end else begin
        sum[b*8+:8] = total[7:0];
      end
    end
  end

  // CLAMP STAGE
  // The head is clamped and masked on its way into the write register.
  logic              out_valid_r;
  logic              out_write_r;
  logic              out_last_r;
  glb_addr_t         out_addr_r;
  glb_word_t         out_data_r;
  logic              out_taken;
  logic              done_r;
  glb_word_t         finished;
  logic signed [7:0] bounded;
  logic signed [7:0] low;
  logic signed [7:0] high;
  logic              masked;

  assign out_taken = !out_valid_r || !out_write_r || i_wr_ready;
  assign pop       = head_ready && out_taken;

  always_comb begin
    low  = $signed(i_clamp_lo[head.slot]);
    high = $signed(i_clamp_hi[head.slot]);
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      for (int l = 0; l < LANES; l++) begin
        bounded = $signed(sum[(e*LANES+l)*8+:8]);
        if (bounded < low) begin
          bounded = low;
        end
        if (bounded > high) begin
          bounded = high;
        end
        masked = head.zero[l] && (!head.zero_fill || POS_W'(e) == head.fill);
        if (masked || POS_W'(e) > head.fill) begin
          bounded = '0;
        end
        finished[(e*LANES+l)*8+:8] = bounded;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      out_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      if (pop) begin
        out_valid_r <= 1'b1;
      end else if (out_taken) begin
        out_valid_r <= 1'b0;
      end
      done_r <= out_valid_r && out_last_r && (!out_write_r || i_wr_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_write_r <= head.write;
      out_last_r  <= head.last;
      out_addr_r  <= head.addr;
      out_data_r  <= finished;
    end
  end

  // The done pulse follows the last write by a cycle, so the GLB ready does
  // not reach the sequencer through this unit.
  assign o_wr_valid = out_valid_r && out_write_r;
  assign o_wr_addr  = out_addr_r;
  assign o_wr_data  = out_data_r;
  assign o_done     = done_r;
  assign o_idle     = !out_valid_r && count_r == '0 && pending_r == '0;

  // ASSERTIONS
  if ((1 << PTR_W) != HOLD_DEPTH) begin : gen_depth_check
    $error("bz_ppu_finish: HOLD_DEPTH must be a power of two");
  end

`ifndef SYNTHESIS
  a_scan_behind_write :
  assert property (@(posedge clk) disable iff (!clear_n) scanned_r <= count_r);

  a_return_has_word :
  assert property (@(posedge clk) disable iff (!clear_n)
      returned |-> pending_r != '0 && count_r != '0 && !res_valid_r[return_tag]);

  a_residual_not_read_while_written :
  assert property (@(posedge clk) disable iff (!clear_n)
      pop && head.write && head.residual |-> !(returned_r && returned_tag_r == read_ptr_r));

  a_read_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_addr
  ) && $stable(
      o_wr_data
  ));

  a_marker_is_last :
  assert property (@(posedge clk) disable iff (!clear_n)
      out_valid_r && !out_write_r |-> out_last_r);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!clear_n) done_r |-> $past(
      out_valid_r && out_last_r
  ));
`endif

endmodule
