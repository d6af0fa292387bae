// Ifmap scratchpad of the PE, a 16-entry circular FIFO read as a sliding window.
module bz_pe_ifmap
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int SLOT_W = $clog2(IFMAP_SPAD_ENTRIES),
    localparam int COUNT_W = SLOT_W + 1,
    localparam int PASS_ENTRIES_W = IMG_W + CE_W - 1,  // npos * ce
    localparam int UCE_W = STRIDE_W + CE_W - 1,  // U * ce
    localparam int QUEUE_SLOTS = 2,
    localparam int QUEUE_COUNT_W = 2,
    localparam int KEPT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    // ifmap port
    input logic i_if_valid,
    output logic o_if_ready,
    input ifmap_half_t i_if_data,
    // pass queue, slot 0 is the pass in compute
    input logic [QUEUE_COUNT_W-1:0] i_pass_count,
    input logic [QUEUE_SLOTS-1:0][PASS_ENTRIES_W-1:0] i_pass_entries,  // zero when not active
    input logic i_pass_pop,
    // window
    input logic i_advance_pixel,
    input logic i_advance_pass,
    input logic [UCE_W-1:0] i_u_ce,
    input logic [SLOT_W-1:0] i_rd_offset,
    output logic [ENTRY_W-1:0] o_rd_entry,
    output logic [COUNT_W-1:0] o_window_count,
    // status
    output logic [KEPT_W-1:0] o_kept,
    output logic o_busy
);

  // Entry pointers run in a wider space than the FIFO so that the window
  // start can pass the write pointer when U is larger than S.
  localparam int PTR_W = 8;
  localparam int HALF_CNT_W = PASS_ENTRIES_W - 1;
  localparam int ENTRIES_PER_HALF = 4;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(IFMAP_SPAD_ENTRIES);

  logic [ENTRY_W-1:0] entry_r[IFMAP_SPAD_ENTRIES];

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] pass_base_r;
  logic [PTR_W-1:0] pass_base_nxt;
  logic [PTR_W-1:0] pass_end;
  logic [PTR_W-1:0] fill;

  logic [QUEUE_COUNT_W-1:0] taken_r;
  logic [QUEUE_COUNT_W-1:0] taken_nxt;
  logic busy_r;
  logic busy_nxt;
  logic [PASS_ENTRIES_W-1:0] left_entries_r;
  logic [PASS_ENTRIES_W-1:0] left_entries_nxt;
  logic [HALF_CNT_W-1:0] left_halves_r;
  logic [HALF_CNT_W-1:0] left_halves_nxt;
  logic [PASS_ENTRIES_W-1:0] take_entries;
  logic [HALF_CNT_W-1:0] take_halves;

  logic ready_r;
  logic ready_nxt;
  logic [COUNT_W-1:0] window_r;
  logic [COUNT_W-1:0] window_nxt;
  logic accept;
  logic finish;
  logic take;
  logic pop_taken;
  logic [KEPT_W-1:0] kept;
  logic [SLOT_W-1:0] rd_slot;

  assign o_if_ready = ready_r;
  assign o_window_count = window_r;
  assign o_kept = accept ? kept : '0;
  assign o_busy = busy_r;

  // ARRIVAL
  // Each pass of the queue is taken in order. A pass keeps its first
  // npos * ce entries and drops the rest of its last word.
  assign accept = i_if_valid && ready_r;
  assign finish = accept && left_halves_r == HALF_CNT_W'(1);
  assign take = (!busy_r || finish) && (taken_r < i_pass_count);
  assign take_entries = i_pass_entries[taken_r[0]];
  assign take_halves = HALF_CNT_W'((take_entries + PASS_ENTRIES_W'(7)) >> 3) << 1;
  assign pop_taken = i_pass_pop && (taken_r != '0 || take);

  always_comb begin
    kept = KEPT_W'(ENTRIES_PER_HALF);
    if (left_entries_r < PASS_ENTRIES_W'(ENTRIES_PER_HALF)) begin
      kept = KEPT_W'(left_entries_r);
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    left_entries_nxt = left_entries_r;
    left_halves_nxt = left_halves_r;

    if (accept) begin
      left_entries_nxt = left_entries_r - PASS_ENTRIES_W'(kept);
      left_halves_nxt  = left_halves_r - 1'b1;
    end

    if (finish) begin
      busy_nxt = 1'b0;
    end

    if (take) begin
      busy_nxt = take_halves != '0;
      left_entries_nxt = take_entries;
      left_halves_nxt = take_halves;
    end

    taken_nxt = taken_r + QUEUE_COUNT_W'(take) - QUEUE_COUNT_W'(pop_taken);
  end

  // POINTERS
  assign pass_end = pass_base_r + PTR_W'(i_pass_entries[0]);

  always_comb begin
    wr_ptr_nxt = wr_ptr_r + PTR_W'(o_kept);
    head_nxt = head_r;
    pass_base_nxt = pass_base_r;

    if (i_advance_pass) begin
      head_nxt = pass_end;
      pass_base_nxt = pass_end;
    end else if (i_advance_pixel) begin
      head_nxt = head_r + PTR_W'(i_u_ce);
    end
  end

  // The window start may run ahead of the writes, in which case no entry is
  // held and the entries that arrive below it are never read.
  assign fill = wr_ptr_nxt - head_nxt;

  always_comb begin
    if (fill[PTR_W-1]) begin
      window_nxt = '0;
    end else begin
      window_nxt = COUNT_W'(fill);
    end
    ready_nxt = busy_nxt && (window_nxt <= DEPTH - COUNT_W'(ENTRIES_PER_HALF));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      wr_ptr_r       <= '0;
      head_r         <= '0;
      pass_base_r    <= '0;
      taken_r        <= '0;
      busy_r         <= 1'b0;
      left_entries_r <= '0;
      left_halves_r  <= '0;
      ready_r        <= 1'b0;
      window_r       <= '0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      head_r         <= head_nxt;
      pass_base_r    <= pass_base_nxt;
      taken_r        <= taken_nxt;
      busy_r         <= busy_nxt;
      left_entries_r <= left_entries_nxt;
      left_halves_r  <= left_halves_nxt;
      ready_r        <= ready_nxt;
      window_r       <= window_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES_PER_HALF; k++) begin
      if (accept && KEPT_W'(k) < kept) begin
        entry_r[SLOT_W'(wr_ptr_r)+SLOT_W'(k)] <= i_if_data[k*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign rd_slot = SLOT_W'(head_r) + i_rd_offset;
  assign o_rd_entry = entry_r[rd_slot];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_if_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_if_valid && !ready_r |=> i_if_valid && $stable(
      i_if_data
  ));

  a_if_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready_r));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      fill[PTR_W-1] || fill <= PTR_W'(IFMAP_SPAD_ENTRIES));

  a_window_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) window_r <= DEPTH);

  // A pass leaves compute only after its arrival has been taken, unless it
  // expects no ifmap at all.
  a_pop_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      i_pass_pop && taken_r == '0 |-> i_pass_entries[0] == '0);

  a_taken_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) taken_r <= i_pass_count);
`endif

endmodule
