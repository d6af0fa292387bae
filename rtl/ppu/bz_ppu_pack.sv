// Output word assembly and write queue of the PPU element path.
module bz_ppu_pack
  import bz_pkg::*;
  import bz_ppu_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8,
    localparam int Q_W = PPU_Q_W,
    localparam int STAGE_ADDR_W = PPU_STAGE_ADDR_W,
    localparam int POS_W = PPU_POS_W,
    localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    /* verilator lint_off UNUSEDSIGNAL */
    input bz_ppu_side_t i_side,  // chain words at the lane outputs
    /* verilator lint_on UNUSEDSIGNAL */
    input glb_addr_t [1:0] i_res_offset,  // per command slot
    input logic [1:0][ENTRY_W-1:0] i_entry_data,
    input logic i_fc_read,  // FC emitter reads a whole staged word
    input logic i_fc_bank,
    input logic [STAGE_ADDR_W-1:0] i_fc_addr,
    input bz_ppu_meta_t i_fc_word,
    output logic o_avail,
    input logic i_read,
    output logic o_rvalid,
    output bz_ppu_meta_t o_rmeta,
    input logic i_depart,
    output glb_word_t o_head_data,
    output logic [COUNT_W-1:0] o_count
);

  // STAGING
  // The GLB macros have no write mask, so each output word collects its
  // eight entries here and leaves as one whole word. A convolution word is
  // staged per (column, group), in the bank of the group's parity, so the
  // chain words of one psum word, which have consecutive groups unless p4 is
  // odd, use different banks. The macro of an entry is rotated by the group,
  // which keeps the groups p4 - 1 and 0 of p4 = 3 in different macros of
  // their shared bank. Each (column, group) has two buffers, for even and
  // odd words of its row, so a finished word is read while the next one
  // starts. An FC word is staged per position, in the bank of the position's
  // parity, and leaves through the emitter's read.
  localparam int RF_W = 64;
  localparam int RF_ADDR_W = STAGE_ADDR_W;
  localparam int MACROS = ENTRIES_PER_WORD / 2;
  localparam int MACRO_W = $clog2(MACROS);

  logic [1:0]                   valid;  // chain word with an output group below M4
  logic                         fc;
  logic [1:0]                   bank;
  logic [1:0][STAGE_ADDR_W-1:0] stage_addr;
  logic [1:0][         Q_W-1:0] rotate;
  logic [1:0][       POS_W-1:0] entry;
  logic [1:0]                   complete;
  logic                         last;

  assign valid      = i_side.valid & i_side.in_range;
  assign fc         = i_side.fc;
  assign bank       = i_side.bank;
  assign stage_addr = i_side.stage_addr;
  assign rotate     = i_side.rotate;
  assign entry      = i_side.entry;
  assign complete   = i_side.complete;
  assign last       = i_side.last;

  logic                                     chained;
  logic [1:0]                               stores;  // entry is kept for a later pixel
  logic [1:0]                               reads;  // finished word has entries in the macros
  logic [1:0][  MACRO_W-1:0]                macro;
  logic [1:0][   MACROS-1:0]                bank_wen;
  logic [1:0][   MACROS-1:0][RF_ADDR_W-1:0] bank_waddr;
  logic [1:0][   MACROS-1:0][     RF_W-1:0] bank_wdata;
  logic [1:0][   MACROS-1:0][     RF_W-1:0] bank_wmask;
  logic [1:0]                               bank_ren;
  logic [1:0][RF_ADDR_W-1:0]                bank_raddr;
  logic [1:0][   MACROS-1:0][     RF_W-1:0] bank_rdata;

  // The second chain word can close a word whose earlier pixel came with the
  // first chain word in the same cycle. Entries of a word that finishes in
  // this cycle are not stored but forwarded.
  assign chained = !fc && valid == 2'b11 && !complete[0] && bank[1] == bank[0] &&
      stage_addr[1] == stage_addr[0];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      macro[c] = MACRO_W'(entry[c][POS_W-1:1]) + MACRO_W'(rotate[c]);
      reads[c] = valid[c] && complete[c] && entry[c] != '0;
    end
    stores[0]  = valid[0] && !complete[0] && !(chained && complete[1]);
    stores[1]  = valid[1] && !complete[1];

    bank_wen   = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_wmask = '0;
    for (int c = 0; c < 2; c++) begin
      if (stores[c]) begin
        bank_wen[bank[c]][macro[c]]                                 = 1'b1;
        bank_waddr[bank[c]][macro[c]]                               = stage_addr[c];
        bank_wdata[bank[c]][macro[c]][entry[c][0]*ENTRY_W+:ENTRY_W] = i_entry_data[c];
        bank_wmask[bank[c]][macro[c]][entry[c][0]*ENTRY_W+:ENTRY_W] = '1;
      end
    end

    bank_ren   = '0;
    bank_raddr = '0;
    for (int c = 0; c < 2; c++) begin
      if (reads[c]) begin
        bank_ren[bank[c]]   = 1'b1;
        bank_raddr[bank[c]] = stage_addr[c];
      end
    end
    if (i_fc_read) begin
      bank_ren[i_fc_bank]   = 1'b1;
      bank_raddr[i_fc_bank] = i_fc_addr;
    end
  end

  // Enables are held low in reset, before the flops that drive them are known.
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    for (genvar m = 0; m < MACROS; m++) begin : gen_macro
      bz_ram_rf_64x64 #(
          .WRITE_MASK(1'b1)
      ) u_ram (
          .clk    (clk),
          .i_wen  (rst_n && bank_wen[b][m]),
          .i_waddr(bank_waddr[b][m]),
          .i_wdata(bank_wdata[b][m]),
          .i_wmask(bank_wmask[b][m]),
          .i_ren  (rst_n && bank_ren[b]),
          .i_raddr(bank_raddr[b]),
          .o_rdata(bank_rdata[b][m])
      );
    end
  end

  // FINISHED WORDS
  // The macros return the stored entries a cycle later, where they meet the
  // entries that arrived with the finishing chain word.
  logic [                 1:0]                                    done_r;
  logic [                 1:0]                                    read_r;
  logic [                 1:0]                                    bank_r;
  logic [                 1:0][             Q_W-1:0]              rotate_r;
  logic [                 1:0][           POS_W-1:0]              pos_r;
  logic [                 1:0][         ENTRY_W-1:0]              entry_r;
  logic                                                           chained_r;
  logic [         ENTRY_W-1:0]                                    chained_entry_r;
  logic                                                           fc_read_r;
  logic                                                           fc_bank_r;
  logic [                 1:0][ENTRIES_PER_WORD-1:0][ENTRY_W-1:0] finished;
  logic [ENTRIES_PER_WORD-1:0][         ENTRY_W-1:0]              fc_finished;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      done_r    <= '0;
      fc_read_r <= 1'b0;
    end else begin
      done_r    <= valid & complete;
      fc_read_r <= i_fc_read;
    end
  end

  always_ff @(posedge clk) begin
    read_r          <= reads;
    bank_r          <= bank;
    chained_r       <= chained;
    chained_entry_r <= i_entry_data[0];
    fc_bank_r       <= i_fc_bank;
    for (int c = 0; c < 2; c++) begin
      rotate_r[c] <= rotate[c];
      pos_r[c]    <= entry[c];
      entry_r[c]  <= i_entry_data[c];
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        finished[c][e] = '0;
        if (read_r[c]) begin
          finished[c][e] = bank_rdata[bank_r[c]][MACRO_W'(e/2)+MACRO_W'(rotate_r[c])][(e%2)*ENTRY_W+:ENTRY_W];
        end
        if (POS_W'(e) == pos_r[c]) begin
          finished[c][e] = entry_r[c];
        end
        if (c == 1 && chained_r && POS_W'(e) == pos_r[0]) begin
          finished[c][e] = chained_entry_r;
        end
      end
    end
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      fc_finished[e] = bank_rdata[fc_bank_r][e/2][(e%2)*ENTRY_W+:ENTRY_W];
    end
  end

  // WRITE QUEUE
  // Two words can finish in one cycle and one leaves, so the queue takes two
  // pushes. The caller reserves room before it accepts the sums. When the
  // last chain word of a command writes nothing, a done marker is queued in
  // its place, so o_done still follows the command's last write. An FC word
  // takes the first push.
  logic         [1:0] push;
  logic               marker_r;
  bz_ppu_word_t [1:0] pushed;
  bz_ppu_meta_t [1:0] pushed_r;
  bz_ppu_meta_t       fc_word_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      marker_r <= 1'b0;
    end else begin
      marker_r <= last && (valid & complete) == '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      pushed_r[c].write     <= 1'b1;
      pushed_r[c].last      <= last;
      pushed_r[c].slot      <= i_side.slot;
      pushed_r[c].residual  <= i_side.residual;
      pushed_r[c].zero      <= i_side.zero[c];
      pushed_r[c].zero_fill <= 1'b0;
      pushed_r[c].fill      <= entry[c];
      pushed_r[c].addr      <= i_side.addr[c];
      pushed_r[c].res_addr  <= i_side.addr[c] + i_res_offset[i_side.slot];
    end
    pushed_r[0].write <= valid[0] && complete[0];
    pushed_r[0].last  <= last && !(valid[1] && complete[1]);
    fc_word_r         <= i_fc_word;
  end

  assign push = {done_r[1], done_r[0] || marker_r || fc_read_r};

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      pushed[c].meta = pushed_r[c];
      pushed[c].data = finished[c];
    end
    if (fc_read_r) begin
      pushed[0].meta = fc_word_r;
      pushed[0].data = fc_finished;
    end
  end

  bz_ppu_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_flush (i_flush),
      .i_push  (push),
      .i_word  (pushed),
      .o_avail (o_avail),
      .i_read  (i_read),
      .o_rvalid(o_rvalid),
      .o_rmeta (o_rmeta),
      .i_depart(i_depart),
      .o_data  (o_head_data),
      .o_count (o_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_store_ports_free :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      stores == 2'b11 && bank[0] == bank[1] |-> macro[0] != macro[1] ||
      (stage_addr[0] == stage_addr[1] && entry[0][0] != entry[1][0]));

  a_read_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      reads == 2'b11 |-> bank[0] != bank[1]);

  a_fc_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_fc_read |-> reads == '0 && !last && (valid & complete) == '0 && !marker_r);

  a_fc_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      fc_read_r |-> done_r == '0 && !marker_r);

  a_marker_is_last :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) o_rvalid && !o_rmeta.write |-> o_rmeta.last);
`endif

endmodule
